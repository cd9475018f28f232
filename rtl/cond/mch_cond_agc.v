// AGC loop of one conditioner chain. Every event happens at an output slot: the period count,
// gain steps, presets and the settle blanking that follows a step. The power of each settled
// sample is summed over the period and turned into a gain step in the log domain.
module mch_cond_agc (
    clk,
    rst_n,
    agc_event,
    agc_en,
    agc_manual,
    agc_period,
    agc_latency,
    agc_settle,
    agc_target,
    agc_deadband,
    agc_maxstep,
    agc_hold,
    agc_preset_valid,
    agc_preset_gain,
    agc_pow_valid,
    agc_pow,
    agc_gain,
    agc_blank,
    agc_blanking,
    agc_steps
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire agc_event;
  input wire agc_en;
  input wire [MCH_GAIN_W-1:0] agc_manual;
  input wire [15:0] agc_period;
  input wire [15:0] agc_latency;
  input wire [15:0] agc_settle;
  input wire [15:0] agc_target;
  input wire [7:0] agc_deadband;
  input wire [7:0] agc_maxstep;
  input wire agc_hold;
  input wire agc_preset_valid;
  input wire [MCH_GAIN_W-1:0] agc_preset_gain;
  input wire agc_pow_valid;
  input wire [MCH_COND_SQ_W:0] agc_pow;
  output wire [MCH_GAIN_W-1:0] agc_gain;
  output wire agc_blank;
  output wire agc_blanking;
  output wire [15:0] agc_steps;

  localparam integer SW = MCH_COND_SINCE_W;
  localparam integer AW = MCH_COND_ACC_W;
  localparam integer LW = MCH_COND_LOG_W;
  localparam integer EW = MCH_COND_ERR_W;
  localparam integer RW = EW + 3;

  // leading one of a 40-bit word
  function automatic [5:0] lead40(input [AW-1:0] x);
    integer i;
    begin
      lead40 = 6'd0;
      for (i = 0; i < AW; i = i + 1) begin
        if (x[i]) lead40 = i[5:0];
      end
    end
  endfunction

  function automatic [3:0] lead16(input [15:0] x);
    integer i;
    begin
      lead16 = 4'd0;
      for (i = 0; i < 16; i = i + 1) begin
        if (x[i]) lead16 = i[3:0];
      end
    end
  endfunction

  // slot state
  reg [15:0] pcount_q;
  reg [SW-1:0] since_q;
  reg [MCH_GAIN_W-1:0] gain_q;
  reg preset_pend_q;
  reg [MCH_GAIN_W-1:0] preset_val_q;
  reg dec_valid_q;
  reg [9:0] dec_step_q;
  reg [15:0] steps_q;
  reg blanking_q;
  reg [SW-1:0] settle_end_q;

  wire [15:0] period = (agc_period < MCH_COND_PERIOD_MIN[15:0]) ? MCH_COND_PERIOD_MIN[15:0] : agc_period;
  wire period_end = (pcount_q == period - 16'd1);
  wire update_slot = (pcount_q == MCH_COND_UPDATE_SLOT[15:0]);

  // gain decision for this slot
  wire [9:0] gain_sum = {2'b00, gain_q} + dec_step_q;
  wire [MCH_GAIN_W-1:0] upd_gain = gain_sum[9] ? {MCH_GAIN_W{1'b0}}
                                 : (gain_sum[8] ? {MCH_GAIN_W{1'b1}} : gain_sum[7:0]);
  wire preset_go = preset_pend_q & agc_en;
  wire manual_go = ~agc_en & (agc_manual != gain_q);
  wire update_go = agc_en & update_slot & dec_valid_q & ~agc_hold & (upd_gain != gain_q);
  wire [MCH_GAIN_W-1:0] new_gain = preset_go ? preset_val_q : (manual_go ? agc_manual : upd_gain);
  wire step_now = (preset_go & (preset_val_q != gain_q)) | manual_go | (~preset_go & update_go);
  wire [SW-1:0] since_inc = (since_q == {SW{1'b1}}) ? since_q : since_q + 1'b1;
  wire [SW-1:0] since_this = step_now ? {SW{1'b0}} : since_inc;
  wire [SW-1:0] latency_ext = {{(SW - 16) {1'b0}}, agc_latency};
  wire in_settle = (since_this >= latency_ext) & (since_this < settle_end_q);
  wire counted = (pcount_q >= MCH_COND_UPDATE_SLOT[15:0]) & (since_this >= settle_end_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcount_q <= 16'd0;
      since_q <= {SW{1'b1}};
      gain_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W];
      preset_pend_q <= 1'b0;
      preset_val_q <= {MCH_GAIN_W{1'b0}};
      steps_q <= 16'd0;
      blanking_q <= 1'b0;
      settle_end_q <= {SW{1'b0}};
    end else begin
      settle_end_q <= latency_ext + {{(SW - 16) {1'b0}}, agc_settle};
      if (agc_preset_valid) begin
        preset_pend_q <= 1'b1;
        preset_val_q  <= agc_preset_gain;
      end else if (agc_event && preset_go) begin
        preset_pend_q <= 1'b0;
      end else if (!agc_en) begin
        preset_pend_q <= 1'b0;
      end
      if (!agc_en) begin
        pcount_q <= 16'd0;
      end else if (agc_event) begin
        pcount_q <= period_end ? 16'd0 : pcount_q + 16'd1;
      end
      if (agc_event) begin
        since_q <= since_this;
        blanking_q <= in_settle;
        if (preset_go || manual_go || update_go) begin
          gain_q <= new_gain;
        end
        if (step_now) begin
          steps_q <= steps_q + 16'd1;
        end
      end
    end
  end

  // period sums, aligned with the power of each output sample
  reg [1:0] counted_q;
  reg [1:0] end_q;
  reg [AW-1:0] sum_q;
  reg [15:0] cnt_q;
  reg go1_q;
  reg [AW-1:0] sum1_q;
  reg [15:0] cnt1_q;

  wire [AW-1:0] pow_ext = {{(AW - MCH_COND_SQ_W - 1) {1'b0}}, agc_pow};
  wire [AW-1:0] sum_next = sum_q + (counted_q[1] ? pow_ext : {AW{1'b0}});
  wire [15:0] cnt_next = cnt_q + {15'd0, counted_q[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= 2'b00;
      end_q <= 2'b00;
      sum_q <= {AW{1'b0}};
      cnt_q <= 16'd0;
      go1_q <= 1'b0;
      sum1_q <= {AW{1'b0}};
      cnt1_q <= 16'd0;
    end else begin
      counted_q <= {counted_q[0], agc_event & counted};
      end_q <= {end_q[0], agc_event & period_end & agc_en};
      go1_q <= 1'b0;
      if (agc_pow_valid) begin
        if (end_q[1]) begin
          go1_q  <= 1'b1;
          sum1_q <= sum_next;
          cnt1_q <= cnt_next;
          sum_q  <= {AW{1'b0}};
          cnt_q  <= 16'd0;
        end else begin
          sum_q <= sum_next;
          cnt_q <= cnt_next;
        end
      end
      if (!agc_en) begin
        sum_q <= {AW{1'b0}};
        cnt_q <= 16'd0;
      end
    end
  end

  // log-domain error and step
  reg go2_q;
  reg go3_q;
  reg go4_q;
  reg go5_q;
  reg go6_q;
  reg [AW-1:0] sum2_q;
  reg [15:0] cnt2_q;
  reg [5:0] lead_sum_q;
  reg [3:0] lead_cnt_q;
  reg [LW-1:0] log_sum_q;
  reg [LW-1:0] log_cnt_q;
  reg [LW:0] level_q;
  reg [EW-1:0] err_q;
  reg [RW-9:0] raw_q;
  reg dead_q;
  reg [4:0] zero_q;

  // Only the eight bits below the leading one are kept as the mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] sum_norm = sum2_q << (6'd39 - lead_sum_q);
  wire [15:0] cnt_norm = cnt2_q << (4'd15 - lead_cnt_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EW-1:0] err_abs = err_q[EW-1] ? ({EW{1'b0}} - err_q) : err_q;
  wire [EW-1:0] dead_ext = {{(EW - 11) {1'b0}}, agc_deadband, 3'b000};
  wire [RW-1:0] err_ext = {{(RW - EW) {err_q[EW-1]}}, err_q};
  wire [RW-1:0] err_div = $signed(err_ext) >>> 6;

  // The low eight bits of the scaled error are the rounding fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-1:0] raw_sum = (err_ext << 2) + (err_ext << 1) + err_div + 21'd128;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-9:0] step_full = raw_q;
  wire [RW-9:0] max_pos = {{(RW - 16) {1'b0}}, agc_maxstep};
  wire [RW-9:0] max_neg = {(RW - 8) {1'b0}} - max_pos;
  // A clamped step always fits in ten bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-9:0] step_clamped = ($signed(
      step_full
  ) > $signed(
      max_pos
  )) ? max_pos : (($signed(
      step_full
  ) < $signed(
      max_neg
  )) ? max_neg : step_full);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go2_q <= 1'b0;
      go3_q <= 1'b0;
      go4_q <= 1'b0;
      go5_q <= 1'b0;
      go6_q <= 1'b0;
      sum2_q <= {AW{1'b0}};
      cnt2_q <= 16'd0;
      lead_sum_q <= 6'd0;
      lead_cnt_q <= 4'd0;
      log_sum_q <= {LW{1'b0}};
      log_cnt_q <= {LW{1'b0}};
      level_q <= {(LW + 1) {1'b0}};
      err_q <= {EW{1'b0}};
      raw_q <= {(RW - 8) {1'b0}};
      dead_q <= 1'b0;
      zero_q <= 5'd0;
      dec_valid_q <= 1'b0;
      dec_step_q <= 10'd0;
    end else begin
      // leading ones
      go2_q <= go1_q;
      sum2_q <= sum1_q;
      cnt2_q <= cnt1_q;
      lead_sum_q <= lead40(sum1_q);
      lead_cnt_q <= lead16(cnt1_q);
      zero_q <= {zero_q[3:0], go1_q & (cnt1_q == 16'd0)};

      // logarithms, level, error
      go3_q <= go2_q;
      log_sum_q <= {lead_sum_q, sum_norm[AW-2-:8]};
      log_cnt_q <= {2'b00, lead_cnt_q, cnt_norm[14-:8]};
      go4_q <= go3_q;
      level_q <= {1'b0, log_sum_q} - {1'b0, log_cnt_q};
      go5_q <= go4_q;
      err_q <= {2'b00, agc_target} - {{(EW - LW - 1) {level_q[LW]}}, level_q};

      // step in gain codes
      go6_q <= go5_q;
      raw_q <= raw_sum[RW-1:8];
      dead_q <= (err_abs <= dead_ext);
      if (go6_q) begin
        dec_valid_q <= 1'b1;
        dec_step_q  <= (dead_q || zero_q[4]) ? 10'd0 : step_clamped[9:0];
      end else if ((agc_event && update_slot) || !agc_en) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

  assign agc_gain = gain_q;
  assign agc_blank = agc_event & in_settle;
  assign agc_blanking = blanking_q;
  assign agc_steps = steps_q;

endmodule
