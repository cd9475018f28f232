// AGC loop of one conditioner chain. Every event happens at an output slot: the period count,
// gain steps, presets and the settle blanking that follows a step. The power of each settled
// sample is summed over the period and turned into a gain step in the log domain.
module mch_cond_agc (
    clk,
    rst_n,
    agc_event,
    agc_chain_en,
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
    agc_steps,
    agc_offset
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire agc_event;
  input wire agc_chain_en;
  input wire agc_en;
  input wire [MCH_GAIN_W-1:0] agc_manual;
  input wire [MCH_COND_PERIOD_W-1:0] agc_period;
  input wire [MCH_COND_LATENCY_W-1:0] agc_latency;
  input wire [MCH_COND_SETTLE_W-1:0] agc_settle;
  input wire [MCH_COND_TARGET_W-1:0] agc_target;
  input wire [MCH_COND_DEADBAND_W-1:0] agc_deadband;
  input wire [MCH_COND_MAXSTEP_W-1:0] agc_maxstep;
  input wire agc_hold;
  input wire agc_preset_valid;
  input wire [MCH_GAIN_W-1:0] agc_preset_gain;
  input wire agc_pow_valid;
  input wire [MCH_COND_SQ_W:0] agc_pow;
  output wire [MCH_GAIN_W-1:0] agc_gain;
  output wire agc_blank;
  output wire agc_blanking;
  output wire [MCH_COND_GAIN_STEPS_W-1:0] agc_steps;
  output wire [MCH_COND_OFFSET_W-1:0] agc_offset;

  localparam integer SW = MCH_COND_SINCE_W;
  localparam integer AW = MCH_COND_ACC_W;
  localparam integer LW = MCH_COND_LOG_W;
  localparam integer EW = MCH_COND_ERR_W;
  localparam integer RW = EW + 3;
  localparam integer CW = MCH_COND_PERIOD_W;
  localparam integer STW = MCH_GAIN_W + 2;
  localparam integer MW = MCH_COND_LOG_FRAC;
  localparam integer LSW = 6;
  localparam integer LCW = 4;
  localparam integer DEAD_SHIFT = 3;
  localparam [CW-1:0] PERIOD_MIN = MCH_COND_PERIOD_MIN[CW-1:0];
  localparam [CW-1:0] UPDATE_SLOT = MCH_COND_UPDATE_SLOT[CW-1:0];
  localparam [RW-1:0] ROUND_HALF = {{(RW - MW) {1'b0}}, 1'b1, {(MW - 1) {1'b0}}};
  localparam integer SUM_TOP_I = AW - 1;
  localparam integer CNT_TOP_I = CW - 1;
  localparam [LSW-1:0] SUM_TOP = SUM_TOP_I[LSW-1:0];
  localparam [LCW-1:0] CNT_TOP = CNT_TOP_I[LCW-1:0];

  // leading ones of the period sum and count
  function automatic [LSW-1:0] lead_sum(input [AW-1:0] x);
    integer i;
    begin
      lead_sum = {LSW{1'b0}};
      for (i = 0; i < AW; i = i + 1) begin
        if (x[i]) lead_sum = i[LSW-1:0];
      end
    end
  endfunction

  function automatic [LCW-1:0] lead_cnt(input [CW-1:0] x);
    integer i;
    begin
      lead_cnt = {LCW{1'b0}};
      for (i = 0; i < CW; i = i + 1) begin
        if (x[i]) lead_cnt = i[LCW-1:0];
      end
    end
  endfunction

  // slot state
  reg [CW-1:0] pcount_q;
  reg [SW-1:0] since_q;
  reg [MCH_GAIN_W-1:0] gain_q;
  reg preset_pend_q;
  reg [MCH_GAIN_W-1:0] preset_val_q;
  reg dec_valid_q;
  reg [STW-1:0] dec_step_q;
  reg [MCH_COND_GAIN_STEPS_W-1:0] steps_q;
  reg blanking_q;
  reg [SW-1:0] settle_end_q;

  wire [CW-1:0] period = (agc_period < PERIOD_MIN) ? PERIOD_MIN : agc_period;
  wire period_end = (pcount_q == period - 1'b1);
  wire update_slot = (pcount_q == UPDATE_SLOT);

  // gain decision for this slot
  wire [STW-1:0] gain_sum = {2'b00, gain_q} + dec_step_q;
  wire [MCH_GAIN_W-1:0] upd_gain = gain_sum[STW-1] ? {MCH_GAIN_W{1'b0}}
      : (gain_sum[MCH_GAIN_W] ? {MCH_GAIN_W{1'b1}} : gain_sum[MCH_GAIN_W-1:0]);
  wire preset_go = preset_pend_q & agc_en;
  wire manual_go = ~agc_en & (agc_manual != gain_q);
  wire update_go = agc_en & update_slot & dec_valid_q & ~agc_hold & (upd_gain != gain_q);
  wire [MCH_GAIN_W-1:0] new_gain = preset_go ? preset_val_q : (manual_go ? agc_manual : upd_gain);
  wire step_now = (preset_go & (preset_val_q != gain_q)) | manual_go | (~preset_go & update_go);
  wire [SW-1:0] since_inc = (since_q == {SW{1'b1}}) ? since_q : since_q + 1'b1;
  wire [SW-1:0] since_this = step_now ? {SW{1'b0}} : since_inc;
  wire [SW-1:0] latency_ext = {{(SW - MCH_COND_LATENCY_W) {1'b0}}, agc_latency};
  wire in_settle = (since_this >= latency_ext) & (since_this < settle_end_q);
  wire counted = (pcount_q >= UPDATE_SLOT) & (since_this >= settle_end_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcount_q <= {CW{1'b0}};
      since_q <= {SW{1'b1}};
      gain_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W];
      preset_pend_q <= 1'b0;
      preset_val_q <= {MCH_GAIN_W{1'b0}};
      steps_q <= {MCH_COND_GAIN_STEPS_W{1'b0}};
      blanking_q <= 1'b0;
      settle_end_q <= {SW{1'b0}};
    end else begin
      settle_end_q <= latency_ext + {{(SW - MCH_COND_SETTLE_W) {1'b0}}, agc_settle};
      if (agc_preset_valid && agc_en) begin
        preset_pend_q <= 1'b1;
        preset_val_q  <= agc_preset_gain;
      end else if (agc_event && preset_go) begin
        preset_pend_q <= 1'b0;
      end else if (!agc_en) begin
        preset_pend_q <= 1'b0;
      end
      if (!agc_en) begin
        pcount_q <= {CW{1'b0}};
      end else if (agc_event) begin
        pcount_q <= period_end ? {CW{1'b0}} : pcount_q + 1'b1;
      end
      if (agc_event) begin
        since_q <= since_this;
        blanking_q <= in_settle;
        if (preset_go || manual_go || update_go) begin
          gain_q <= new_gain;
        end
        if (step_now) begin
          steps_q <= steps_q + 1'b1;
        end
      end
    end
  end

  // period sums, aligned with the power of each output sample
  reg [1:0] counted_q;
  reg [1:0] end_q;
  reg [AW-1:0] sum_q;
  reg [CW-1:0] cnt_q;
  reg go_s1;
  reg [AW-1:0] sum_s1;
  reg [CW-1:0] cnt_s1;

  wire [AW-1:0] pow_ext = {{(AW - MCH_COND_SQ_W - 1) {1'b0}}, agc_pow};
  wire [AW-1:0] sum_next = sum_q + (counted_q[1] ? pow_ext : {AW{1'b0}});
  wire [CW-1:0] cnt_next = cnt_q + {{(CW - 1) {1'b0}}, counted_q[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= 2'b00;
      end_q <= 2'b00;
      sum_q <= {AW{1'b0}};
      cnt_q <= {CW{1'b0}};
      go_s1 <= 1'b0;
      sum_s1 <= {AW{1'b0}};
      cnt_s1 <= {CW{1'b0}};
    end else begin
      counted_q <= {counted_q[0], agc_event & counted};
      end_q <= {end_q[0], agc_event & period_end & agc_en};
      go_s1 <= 1'b0;
      if (agc_pow_valid) begin
        if (end_q[1]) begin
          go_s1  <= 1'b1;
          sum_s1 <= sum_next;
          cnt_s1 <= cnt_next;
          sum_q  <= {AW{1'b0}};
          cnt_q  <= {CW{1'b0}};
        end else begin
          sum_q <= sum_next;
          cnt_q <= cnt_next;
        end
      end
      if (!agc_en) begin
        sum_q <= {AW{1'b0}};
        cnt_q <= {CW{1'b0}};
      end
    end
  end

  // log-domain error and step
  reg go_s2;
  reg go_s3;
  reg go_s4;
  reg go_s5;
  reg go_s6;
  reg [AW-1:0] sum_s2;
  reg [CW-1:0] cnt_s2;
  reg [LSW-1:0] lead_sum_s2;
  reg [LCW-1:0] lead_cnt_s2;
  reg [LW-1:0] log_sum_s3;
  reg [LW-1:0] log_cnt_s3;
  reg [LW:0] level_s4;
  reg [EW-1:0] err_s5;
  reg [RW-MW-1:0] raw_s6;
  reg dead_s6;
  reg [4:0] zero_q;

  // Only the eight bits below the leading one are kept as the mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] sum_norm = sum_s2 << (SUM_TOP - lead_sum_s2);
  wire [CW-1:0] cnt_norm = cnt_s2 << (CNT_TOP - lead_cnt_s2);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EW-1:0] err_abs = err_s5[EW-1] ? ({EW{1'b0}} - err_s5) : err_s5;
  wire [EW-1:0] dead_ext = {
    {(EW - MCH_COND_DEADBAND_W - DEAD_SHIFT) {1'b0}}, agc_deadband, {DEAD_SHIFT{1'b0}}
  };
  wire [RW-1:0] err_ext = {{(RW - EW) {err_s5[EW-1]}}, err_s5};
  wire [RW-1:0] err_div = $signed(err_ext) >>> 6;

  // The low eight bits of the scaled error are the rounding fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-1:0] raw_sum = (err_ext << 2) + (err_ext << 1) + err_div + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-MW-1:0] step_full = raw_s6;
  wire [RW-MW-1:0] max_pos = {{(RW - MW - MCH_COND_MAXSTEP_W) {1'b0}}, agc_maxstep};
  wire [RW-MW-1:0] max_neg = {(RW - MW) {1'b0}} - max_pos;
  // A clamped step always fits in STW bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-MW-1:0] step_clamped = ($signed(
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
      go_s2 <= 1'b0;
      go_s3 <= 1'b0;
      go_s4 <= 1'b0;
      go_s5 <= 1'b0;
      go_s6 <= 1'b0;
      sum_s2 <= {AW{1'b0}};
      cnt_s2 <= {CW{1'b0}};
      lead_sum_s2 <= {LSW{1'b0}};
      lead_cnt_s2 <= {LCW{1'b0}};
      log_sum_s3 <= {LW{1'b0}};
      log_cnt_s3 <= {LW{1'b0}};
      level_s4 <= {(LW + 1) {1'b0}};
      err_s5 <= {EW{1'b0}};
      raw_s6 <= {(RW - MW) {1'b0}};
      dead_s6 <= 1'b0;
      zero_q <= {5{1'b0}};
      dec_valid_q <= 1'b0;
      dec_step_q <= {STW{1'b0}};
    end else begin
      // leading ones
      go_s2 <= go_s1;
      sum_s2 <= sum_s1;
      cnt_s2 <= cnt_s1;
      lead_sum_s2 <= lead_sum(sum_s1);
      lead_cnt_s2 <= lead_cnt(cnt_s1);
      zero_q <= {zero_q[3:0], go_s1 & (cnt_s1 == {CW{1'b0}})};

      // logarithms, level, error
      go_s3 <= go_s2;
      log_sum_s3 <= {lead_sum_s2, sum_norm[AW-2-:MW]};
      log_cnt_s3 <= {{(LSW - LCW) {1'b0}}, lead_cnt_s2, cnt_norm[CW-2-:MW]};
      go_s4 <= go_s3;
      level_s4 <= {1'b0, log_sum_s3} - {1'b0, log_cnt_s3};
      go_s5 <= go_s4;
      err_s5 <= {2'b00, agc_target} - {{(EW - LW - 1) {level_s4[LW]}}, level_s4};

      // step in gain codes
      go_s6 <= go_s5;
      raw_s6 <= raw_sum[RW-1:MW];
      dead_s6 <= (err_abs <= dead_ext);
      if (go_s6) begin
        dec_valid_q <= 1'b1;
        dec_step_q  <= (dead_s6 || zero_q[4]) ? {STW{1'b0}} : step_clamped[STW-1:0];
      end else if ((agc_event && update_slot) || !agc_en) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

  // loop offset: the loop's own steps, counted at the start of the blanking for a step up and
  // after it for a step down, so the detector never compensates a settle sample upwards
  localparam integer OW = MCH_COND_OFFSET_W;

  reg [OW-1:0] offset_q;
  reg [OW-1:0] pending_q;

  wire [OW-1:0] update_delta = {{(OW - MCH_GAIN_W) {1'b0}}, new_gain}
                               - {{(OW - MCH_GAIN_W) {1'b0}}, gain_q};
  wire update_step = step_now & ~preset_go & ~manual_go;
  wire level_step = step_now & (preset_go | manual_go);
  wire [OW-1:0] pending_this = level_step ? {OW{1'b0}}
                             : (update_step ? pending_q + update_delta : pending_q);
  wire pending_up = ~pending_this[OW-1] & (pending_this != {OW{1'b0}});
  wire reached = ((since_this == latency_ext) & pending_up) | (since_this == settle_end_q);
  wire [OW-1:0] offset_this = reached ? offset_q + pending_this : offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q  <= {OW{1'b0}};
      pending_q <= {OW{1'b0}};
    end else if (!agc_chain_en) begin
      offset_q  <= {OW{1'b0}};
      pending_q <= {OW{1'b0}};
    end else if (agc_event) begin
      offset_q  <= offset_this;
      pending_q <= reached ? {OW{1'b0}} : pending_this;
    end
  end

  assign agc_offset = agc_chain_en ? offset_this : {OW{1'b0}};
  assign agc_gain = gain_q;
  assign agc_blank = agc_event & in_settle;
  assign agc_blanking = blanking_q;
  assign agc_steps = steps_q;

endmodule
