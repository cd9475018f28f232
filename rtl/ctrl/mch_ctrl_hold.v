// AGC hold per context slot, the gain preset for the next window, and the conditioner's DC
// snapshot time, window close and DC hold. A bound burst's hold ends at its last written
// sample: the end time is computed once at binding and compared with the sample time in two
// registered 32-bit halves per slot.
module mch_ctrl_hold (
    clk,
    rst_n,
    hold_set,
    hold_clear,
    hold_mask,
    hold_bind_valid,
    hold_bind_slot,
    hold_bind_timing,
    hold_win_n,
    hold_win_sym,
    hold_win_len,
    hold_now_valid,
    hold_now,
    hold_preset_load,
    hold_preset_slot,
    hold_preset_mask,
    hold_preset_gain,
    hold_chain,
    hold_preset_valid,
    hold_preset_gain_out,
    hold_arm_valid,
    hold_arm_open,
    hold_arm_time,
    hold_close,
    hold_dc_snap_valid,
    hold_dc_snap_time,
    hold_dc_snap_old,
    hold_dc_close,
    hold_dc_hold
);

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_CTX_NUM-1:0] hold_set;
  input wire [MCH_CTX_NUM-1:0] hold_clear;
  input wire [MCH_CTX_NUM*MCH_CHAINS-1:0] hold_mask;
  input wire hold_bind_valid;
  input wire [MCH_CTX_W-1:0] hold_bind_slot;
  input wire [MCH_TIME_W-1:0] hold_bind_timing;
  input wire [MCH_BIN_W:0] hold_win_n;
  input wire [MCH_BIN_W:0] hold_win_sym;
  input wire [MCH_SYM_W:0] hold_win_len;
  input wire hold_now_valid;
  input wire [MCH_TIME_W-1:0] hold_now;
  input wire hold_preset_load;
  input wire [MCH_CTX_W-1:0] hold_preset_slot;
  input wire [MCH_CHAINS-1:0] hold_preset_mask;
  input wire [MCH_GAIN_W-1:0] hold_preset_gain;
  output wire [MCH_CHAINS-1:0] hold_chain;
  output wire [MCH_CHAINS-1:0] hold_preset_valid;
  output wire [MCH_GAIN_W-1:0] hold_preset_gain_out;
  input wire hold_arm_valid;
  input wire [MCH_TIME_W-1:0] hold_arm_open;
  input wire [MCH_TIME_W-1:0] hold_arm_time;
  input wire hold_close;
  output wire hold_dc_snap_valid;
  output wire [MCH_TIME_W-1:0] hold_dc_snap_time;
  output wire hold_dc_snap_old;
  output wire hold_dc_close;
  output wire hold_dc_hold;

  localparam integer LEN_W = MCH_BIN_W + 1;
  localparam integer PROD_W = LEN_W + MCH_SYM_W + 1;

  integer k;
  integer ch;

  // end time pipeline
  reg [2:0] bind_pipe_q;
  reg [MCH_CTX_W-1:0] bind_slot_q[0:2];
  reg [MCH_TIME_W-1:0] bind_timing_q[0:2];
  reg [LEN_W-1:0] bind_n_q[0:1];
  reg [MCH_SYM_W:0] mul_a_q;
  reg [LEN_W-1:0] mul_b_q;
  reg [PROD_W-1:0] prod_q;
  reg [32:0] end_lo_q;

  // A bound slot cannot be cleared before its end time is written: it is not ARMED any more
  // and cannot be DONE for four cycles, so the pipeline needs no cancel.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_pipe_q <= 3'b000;
    end else begin
      bind_pipe_q <= {bind_pipe_q[1:0], hold_bind_valid};
    end
  end

  always @(posedge clk) begin
    if (hold_bind_valid) begin
      bind_slot_q[0] <= hold_bind_slot;
      bind_timing_q[0] <= hold_bind_timing;
      bind_n_q[0] <= hold_win_n;
      mul_a_q <= hold_win_len;
      mul_b_q <= hold_win_sym;
    end
    bind_slot_q[1] <= bind_slot_q[0];
    bind_slot_q[2] <= bind_slot_q[1];
    bind_timing_q[1] <= bind_timing_q[0];
    bind_timing_q[2] <= bind_timing_q[1];
    bind_n_q[1] <= bind_n_q[0];
    prod_q <= mul_a_q * mul_b_q;
    end_lo_q <= {1'b0, bind_timing_q[1][31:0]} + {{(33 - PROD_W) {1'b0}}, prod_q} + {20'd0, bind_n_q[1]};
  end

  wire end_write = bind_pipe_q[2];
  wire [31:0] end_hi = bind_timing_q[2][63:32] + {31'd0, end_lo_q[32]};

  // per-slot end times
  reg [MCH_TIME_W-1:0] end_q[0:MCH_CTX_NUM-1];
  reg [MCH_CTX_NUM-1:0] end_valid_q;

  always @(posedge clk) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      if (end_write & (bind_slot_q[2] == k[MCH_CTX_W-1:0])) begin
        end_q[k] <= {end_hi, end_lo_q[31:0]};
      end
    end
  end

  // sample time compare
  reg now_valid_q;
  reg [MCH_TIME_W-1:0] now_q;
  reg [MCH_CTX_NUM-1:0] cmp_lo_q;
  reg [MCH_CTX_NUM-1:0] cmp_hi_gt_q;
  reg [MCH_CTX_NUM-1:0] cmp_hi_eq_q;
  reg [MCH_CTX_NUM-1:0] cmp_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_valid_q <= 1'b0;
      cmp_valid_q <= {MCH_CTX_NUM{1'b0}};
    end else begin
      now_valid_q <= hold_now_valid;
      cmp_valid_q <= {MCH_CTX_NUM{now_valid_q}} & end_valid_q & ~hold_clear;
    end
  end

  always @(posedge clk) begin
    now_q <= hold_now;
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      cmp_lo_q[k] <= now_q[31:0] >= end_q[k][31:0];
      cmp_hi_gt_q[k] <= now_q[63:32] > end_q[k][63:32];
      cmp_hi_eq_q[k] <= now_q[63:32] == end_q[k][63:32];
    end
  end

  wire [MCH_CTX_NUM-1:0] release_now = cmp_valid_q & (cmp_hi_gt_q | (cmp_hi_eq_q & cmp_lo_q));

  // hold bits
  reg  [MCH_CTX_NUM-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {MCH_CTX_NUM{1'b0}};
      end_valid_q <= {MCH_CTX_NUM{1'b0}};
    end else begin
      for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
        if (hold_clear[k]) begin
          hold_q[k] <= 1'b0;
          end_valid_q[k] <= 1'b0;
        end else begin
          if (hold_set[k]) begin
            hold_q[k] <= 1'b1;
          end else if (release_now[k]) begin
            hold_q[k] <= 1'b0;
          end
          if (end_write & (bind_slot_q[2] == k[MCH_CTX_W-1:0])) begin
            end_valid_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // DC bits of bound bursts. They run from the binding to the end time whatever happens to the
  // slot, because an aborted burst's samples keep arriving until then; a new binding of the slot
  // restarts its end compare.
  reg [MCH_CTX_NUM-1:0] dc_q;
  reg [MCH_CTX_NUM-1:0] dc_end_q;
  reg [MCH_CTX_NUM-1:0] dc_cmp_valid_q;
  reg [MCH_CTX_NUM-1:0] bind_now;

  always @(*) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      bind_now[k] = hold_bind_valid & (hold_bind_slot == k[MCH_CTX_W-1:0]);
    end
  end

  wire [MCH_CTX_NUM-1:0] dc_release = dc_cmp_valid_q & (cmp_hi_gt_q | (cmp_hi_eq_q & cmp_lo_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_q <= {MCH_CTX_NUM{1'b0}};
      dc_end_q <= {MCH_CTX_NUM{1'b0}};
      dc_cmp_valid_q <= {MCH_CTX_NUM{1'b0}};
    end else begin
      dc_cmp_valid_q <= {MCH_CTX_NUM{now_valid_q}} & dc_end_q & ~bind_now & ~dc_release;
      for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
        if (bind_now[k]) begin
          dc_q[k] <= 1'b1;
          dc_end_q[k] <= 1'b0;
        end else begin
          if (dc_release[k]) begin
            dc_q[k] <= 1'b0;
            dc_end_q[k] <= 1'b0;
          end
          if (end_write & (bind_slot_q[2] == k[MCH_CTX_W-1:0])) begin
            dc_end_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // chain holds and gain preset
  reg [MCH_CHAINS-1:0] preset_pend_q;
  reg [ MCH_CTX_W-1:0] hold_preset_slot_q;
  reg [MCH_GAIN_W-1:0] preset_gain_q;
  reg [MCH_CHAINS-1:0] preset_valid_q;
  reg [MCH_CHAINS-1:0] chain_q;
  reg [MCH_CHAINS-1:0] other_hold;
  reg [MCH_CHAINS-1:0] any_hold;

  always @(*) begin
    any_hold   = {MCH_CHAINS{1'b0}};
    other_hold = {MCH_CHAINS{1'b0}};
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin
        if (hold_q[k] & hold_mask[k*MCH_CHAINS+ch]) begin
          any_hold[ch] = 1'b1;
          if (hold_preset_slot_q != k[MCH_CTX_W-1:0]) begin
            other_hold[ch] = 1'b1;
          end
        end
      end
    end
  end

  wire [MCH_CHAINS-1:0] preset_fire = preset_pend_q & ~other_hold;

  // clears by ctx code, zero past the last slot
  wire [MCH_CTX_CODES-1:0] clear_of_ctx = {{(MCH_CTX_CODES - MCH_CTX_NUM) {1'b0}}, hold_clear};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= {MCH_CHAINS{1'b0}};
      preset_pend_q <= {MCH_CHAINS{1'b0}};
      hold_preset_slot_q <= {MCH_CTX_W{1'b0}};
      preset_gain_q <= {MCH_GAIN_W{1'b0}};
      preset_valid_q <= {MCH_CHAINS{1'b0}};
    end else begin
      chain_q <= any_hold;
      preset_valid_q <= hold_preset_load ? {MCH_CHAINS{1'b0}} : preset_fire;
      if (hold_preset_load) begin
        preset_pend_q <= hold_preset_mask;
        hold_preset_slot_q <= hold_preset_slot;
        preset_gain_q <= hold_preset_gain;
      end else if (clear_of_ctx[hold_preset_slot_q]) begin
        preset_pend_q <= {MCH_CHAINS{1'b0}};
      end else begin
        preset_pend_q <= preset_pend_q & ~preset_fire;
      end
    end
  end

  // DC snapshot time max(open - 2(N + CP) - 32, T + 32) in halves over three cycles, marked old
  // when the second term wins, and the window close and DC hold two cycles after the decision,
  // so that the conditioner's freeze hands over with no gap
  localparam [32:0] SNAP_AHEAD = {1'b0, MCH_DC_SNAP_AHEAD[31:0]};

  reg [2:0] snap_step_q;
  reg [32:0] back_lo_q;
  reg [32:0] floor_lo_q;
  reg [31:0] open_hi_q;
  reg [31:0] arm_hi_q;
  reg [32:0] back_hi_q;
  reg [31:0] floor_hi_q;
  reg [31:0] back_lo_s2_q;
  reg [31:0] floor_lo_s2_q;
  reg [MCH_TIME_W-1:0] snap_time_q;
  reg snap_old_q;
  reg [1:0] close_q;
  reg dc_hold_q;

  // The DC hold runs on for MCH_DC_TAIL samples after each end time, because a burst timed
  // early inside its CP still has that many samples to come.
  reg [MCH_DC_TAIL_W-1:0] tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_step_q <= 3'b000;
      close_q <= 2'b00;
      dc_hold_q <= 1'b0;
      tail_q <= {MCH_DC_TAIL_W{1'b0}};
    end else begin
      snap_step_q <= {snap_step_q[1:0], hold_arm_valid};
      close_q <= {close_q[0], hold_close};
      dc_hold_q <= (|dc_q) | (tail_q != {MCH_DC_TAIL_W{1'b0}});
      if (|dc_release) begin
        tail_q <= MCH_DC_TAIL[MCH_DC_TAIL_W-1:0];
      end else if (hold_now_valid && tail_q != {MCH_DC_TAIL_W{1'b0}}) begin
        tail_q <= tail_q - 1'b1;
      end
    end
  end

  // A negative first term loses to the second, which is at least 32.
  wire back_neg = back_hi_q[32];
  wire back_wins = ~back_neg & ({back_hi_q[31:0], back_lo_s2_q} > {floor_hi_q, floor_lo_s2_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_old_q <= 1'b0;
    end else if (snap_step_q[1]) begin
      snap_old_q <= ~back_wins;
    end
  end

  always @(posedge clk) begin
    if (hold_arm_valid) begin
      back_lo_q <= {1'b0, hold_arm_open[31:0]} - {{(32 - LEN_W) {1'b0}}, hold_win_sym, 1'b0}
          - SNAP_AHEAD;
      floor_lo_q <= {1'b0, hold_arm_time[31:0]} + SNAP_AHEAD;
      open_hi_q <= hold_arm_open[63:32];
      arm_hi_q <= hold_arm_time[63:32];
    end
    if (snap_step_q[0]) begin
      back_hi_q <= {1'b0, open_hi_q} - {32'd0, back_lo_q[32]};
      floor_hi_q <= arm_hi_q + {31'd0, floor_lo_q[32]};
      back_lo_s2_q <= back_lo_q[31:0];
      floor_lo_s2_q <= floor_lo_q[31:0];
    end
    if (snap_step_q[1]) begin
      snap_time_q <= back_wins ? {back_hi_q[31:0], back_lo_s2_q} : {floor_hi_q, floor_lo_s2_q};
    end
  end

  assign hold_dc_snap_valid = snap_step_q[2];
  assign hold_dc_snap_time = snap_time_q;
  assign hold_dc_snap_old = snap_old_q;
  assign hold_dc_close = close_q[1];
  assign hold_dc_hold = dc_hold_q;

  assign hold_chain = chain_q;
  assign hold_preset_valid = preset_valid_q;
  assign hold_preset_gain_out = preset_gain_q;

endmodule
