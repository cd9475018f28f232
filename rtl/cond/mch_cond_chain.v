// One conditioner chain: DC removal by a leaky integrator with two checkpoints of its estimate,
// the 2x2 IQ correction, saturation and settle blanking, then the power meter on the output.
// The AGC loop sits beside it and sees the output power of every slot.
module mch_cond_chain (
    clk,
    rst_n,
    chain_en,
    chain_cfg,
    chain_hold,
    chain_dc_hold,
    chain_dc_checkpoint,
    chain_dc_load,
    chain_preset_valid,
    chain_preset_gain,
    chain_in_valid,
    chain_in_data,
    chain_out_data,
    chain_out_blank,
    chain_out_raw,
    chain_out_offset,
    chain_gain,
    chain_stat
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire chain_en;
  // Bits outside the defined fields of the conditioner words have no effect.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_COND_CFG_W-1:0] chain_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire chain_hold;
  input wire chain_dc_hold;
  input wire chain_dc_checkpoint;
  input wire chain_dc_load;
  input wire chain_preset_valid;
  input wire [MCH_GAIN_W-1:0] chain_preset_gain;
  input wire chain_in_valid;
  input wire [MCH_SAMPLE_W-1:0] chain_in_data;
  output wire [MCH_SAMPLE_W-1:0] chain_out_data;
  output wire chain_out_blank;
  output wire [MCH_SAMPLE_W-1:0] chain_out_raw;
  output wire [MCH_COND_OFFSET_W-1:0] chain_out_offset;
  output wire [MCH_GAIN_W-1:0] chain_gain;
  output wire [MCH_COND_STAT_W-1:0] chain_stat;

  localparam integer XW = MCH_ADC_W;
  localparam integer DW = MCH_COND_DC_ACC_W;
  localparam integer YW = MCH_COND_Y_W;
  localparam integer CW = MCH_COND_COEF_W;
  localparam integer PW = MCH_COND_PROD_W;
  localparam integer QW = MCH_COND_SQ_W;
  localparam integer AW = MCH_COND_ACC_W;

  // configuration fields, registered so that no register path reaches the datapath directly
  wire [31:0] cfg_ctrl = chain_cfg[MCH_COND_CTRL*32+:32];
  wire [31:0] cfg_iq_a = chain_cfg[MCH_COND_IQ_A*32+:32];
  wire [31:0] cfg_iq_b = chain_cfg[MCH_COND_IQ_B*32+:32];
  wire iq_en = cfg_ctrl[MCH_COND_CTRL_IQ_EN];

  wire [31:0] cfg_target = chain_cfg[MCH_COND_AGC_TARGET*32+:32];
  wire [31:0] cfg_timing = chain_cfg[MCH_COND_AGC_TIMING*32+:32];

  reg dc_en_q;
  reg [MCH_COND_DC_SHIFT_W-1:0] dc_shift_q;
  reg agc_en_q;
  reg meter_en_q;
  reg [MCH_GAIN_W-1:0] manual_q;
  reg [MCH_COND_TARGET_W-1:0] target_q;
  reg [MCH_COND_DEADBAND_W-1:0] deadband_q;
  reg [MCH_COND_MAXSTEP_W-1:0] maxstep_q;
  reg [MCH_COND_PERIOD_W-1:0] period_q;
  reg [MCH_COND_LATENCY_W-1:0] latency_q;
  reg [MCH_COND_SETTLE_W-1:0] settle_q;
  reg [MCH_COND_METER_LOG2_W-1:0] meter_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_en_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_AGC_EN];
      meter_en_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_METER_EN];
      manual_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W];
      target_q <= MCH_COND_RESET_AGC_TARGET[MCH_COND_TARGET_LSB+:MCH_COND_TARGET_W];
      deadband_q <= MCH_COND_RESET_AGC_TARGET[MCH_COND_DEADBAND_LSB+:MCH_COND_DEADBAND_W];
      maxstep_q <= MCH_COND_RESET_AGC_TARGET[MCH_COND_MAXSTEP_LSB+:MCH_COND_MAXSTEP_W];
      period_q <= MCH_COND_RESET_AGC_TIMING[MCH_COND_PERIOD_LSB+:MCH_COND_PERIOD_W];
      latency_q <= MCH_COND_RESET_AGC_TIMING[MCH_COND_LATENCY_LSB+:MCH_COND_LATENCY_W];
      settle_q <= MCH_COND_RESET_AGC_SETTLE[MCH_COND_SETTLE_LSB+:MCH_COND_SETTLE_W];
      meter_q <= MCH_COND_RESET_METER[MCH_COND_METER_LOG2_LSB+:MCH_COND_METER_LOG2_W];
    end else begin
      agc_en_q <= cfg_ctrl[MCH_COND_CTRL_AGC_EN];
      meter_en_q <= cfg_ctrl[MCH_COND_CTRL_METER_EN];
      manual_q <= cfg_ctrl[MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W];
      target_q <= cfg_target[MCH_COND_TARGET_LSB+:MCH_COND_TARGET_W];
      deadband_q <= cfg_target[MCH_COND_DEADBAND_LSB+:MCH_COND_DEADBAND_W];
      maxstep_q <= cfg_target[MCH_COND_MAXSTEP_LSB+:MCH_COND_MAXSTEP_W];
      period_q <= cfg_timing[MCH_COND_PERIOD_LSB+:MCH_COND_PERIOD_W];
      latency_q <= cfg_timing[MCH_COND_LATENCY_LSB+:MCH_COND_LATENCY_W];
      settle_q <= chain_cfg[MCH_COND_AGC_SETTLE*32+MCH_COND_SETTLE_LSB+:MCH_COND_SETTLE_W];
      meter_q <= chain_cfg[MCH_COND_METER*32+MCH_COND_METER_LOG2_LSB+:MCH_COND_METER_LOG2_W];
    end
  end

  // DC removal
  reg valid_s2;
  reg [DW-1:0] acc_i_q;
  reg [DW-1:0] acc_q_q;
  reg [DW-1:0] checkpoint1_i_q;
  reg [DW-1:0] checkpoint1_q_q;
  reg [DW-1:0] checkpoint0_i_q;
  reg [DW-1:0] checkpoint0_q_q;
  reg [YW-1:0] y_i_s2;
  reg [YW-1:0] y_q_s2;

  wire [XW-1:0] x_i = chain_in_data[0+:XW];
  wire [XW-1:0] x_q = chain_in_data[XW+:XW];
  // The shifted estimate always fits in YW bits, so its top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DW-1:0] dc_i_full = $signed(acc_i_q) >>> dc_shift_q;
  wire [DW-1:0] dc_q_full = $signed(acc_q_q) >>> dc_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [YW-1:0] dc_i = dc_en_q ? dc_i_full[YW-1:0] : {YW{1'b0}};
  wire [YW-1:0] dc_q = dc_en_q ? dc_q_full[YW-1:0] : {YW{1'b0}};
  wire [YW-1:0] xe_i = {{(YW - XW) {x_i[XW-1]}}, x_i};
  wire [YW-1:0] xe_q = {{(YW - XW) {x_q[XW-1]}}, x_q};

  // The load of an older estimate enters through the adder's operands, whose selects come from
  // registers, so the accumulator's path through the shifter gains no mux. The subtrahend skips
  // the DC_EN gate because the accumulator is cleared while DC_EN is low.
  wire [DW-1:0] older_i = chain_dc_checkpoint ? checkpoint1_i_q : checkpoint0_i_q;
  wire [DW-1:0] older_q = chain_dc_checkpoint ? checkpoint1_q_q : checkpoint0_q_q;
  wire [DW-1:0] base_i = chain_dc_load ? older_i : acc_i_q;
  wire [DW-1:0] base_q = chain_dc_load ? older_q : acc_q_q;
  wire [XW-1:0] add_i = chain_dc_load ? {XW{1'b0}} : x_i;
  wire [XW-1:0] add_q = chain_dc_load ? {XW{1'b0}} : x_q;
  wire [YW-1:0] sub_i = chain_dc_load ? {YW{1'b0}} : dc_i_full[YW-1:0];
  wire [YW-1:0] sub_q = chain_dc_load ? {YW{1'b0}} : dc_q_full[YW-1:0];
  wire [DW-1:0] xa_i = {{(DW - XW) {add_i[XW-1]}}, add_i};
  wire [DW-1:0] xa_q = {{(DW - XW) {add_q[XW-1]}}, add_q};
  wire [DW-1:0] da_i = {{(DW - YW) {sub_i[YW-1]}}, sub_i};
  wire [DW-1:0] da_q = {{(DW - YW) {sub_q[YW-1]}}, sub_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      acc_i_q <= {DW{1'b0}};
      acc_q_q <= {DW{1'b0}};
      checkpoint1_i_q <= {DW{1'b0}};
      checkpoint1_q_q <= {DW{1'b0}};
      checkpoint0_i_q <= {DW{1'b0}};
      checkpoint0_q_q <= {DW{1'b0}};
      y_i_s2 <= {YW{1'b0}};
      y_q_s2 <= {YW{1'b0}};
    end else begin
      valid_s2 <= chain_in_valid;

      if (!dc_en_q || !chain_en) begin
        acc_i_q <= {DW{1'b0}};
        acc_q_q <= {DW{1'b0}};
        checkpoint1_i_q <= {DW{1'b0}};
        checkpoint1_q_q <= {DW{1'b0}};
        checkpoint0_i_q <= {DW{1'b0}};
        checkpoint0_q_q <= {DW{1'b0}};
      end else begin
        // checkpoint, then the estimate
        if (chain_in_valid && chain_dc_checkpoint) begin
          checkpoint1_i_q <= acc_i_q;
          checkpoint1_q_q <= acc_q_q;
          checkpoint0_i_q <= checkpoint1_i_q;
          checkpoint0_q_q <= checkpoint1_q_q;
        end
        if (chain_in_valid && !chain_dc_hold) begin
          acc_i_q <= base_i + xa_i - da_i;
          acc_q_q <= base_q + xa_q - da_q;
        end
      end

      if (chain_in_valid) begin
        y_i_s2 <= xe_i - dc_i;
        y_q_s2 <= xe_q - dc_q;
      end
    end
  end

  // IQ products
  reg [CW-1:0] a11_q;
  reg [CW-1:0] a12_q;
  reg [CW-1:0] a21_q;
  reg [CW-1:0] a22_q;

  // DC fields and coefficients registered ahead of their logic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_en_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_DC_EN];
      dc_shift_q <= MCH_COND_RESET_DC[MCH_COND_DC_SHIFT_LSB+:MCH_COND_DC_SHIFT_W];
      a11_q <= MCH_COND_COEF_ONE;
      a12_q <= {CW{1'b0}};
      a21_q <= {CW{1'b0}};
      a22_q <= MCH_COND_COEF_ONE;
    end else begin
      dc_en_q <= cfg_ctrl[MCH_COND_CTRL_DC_EN];
      dc_shift_q <= chain_cfg[MCH_COND_DC*32+MCH_COND_DC_SHIFT_LSB+:MCH_COND_DC_SHIFT_W];
      a11_q <= iq_en ? cfg_iq_a[MCH_COND_IQ_LO_LSB+:CW] : MCH_COND_COEF_ONE;
      a12_q <= iq_en ? cfg_iq_a[MCH_COND_IQ_HI_LSB+:CW] : {CW{1'b0}};
      a21_q <= iq_en ? cfg_iq_b[MCH_COND_IQ_LO_LSB+:CW] : {CW{1'b0}};
      a22_q <= iq_en ? cfg_iq_b[MCH_COND_IQ_HI_LSB+:CW] : MCH_COND_COEF_ONE;
    end
  end

  reg valid_s3;
  reg [PW-1:0] p11_s3;
  reg [PW-1:0] p12_s3;
  reg [PW-1:0] p21_s3;
  reg [PW-1:0] p22_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      p11_s3   <= {PW{1'b0}};
      p12_s3   <= {PW{1'b0}};
      p21_s3   <= {PW{1'b0}};
      p22_s3   <= {PW{1'b0}};
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        p11_s3 <= $signed(y_i_s2) * $signed(a11_q);
        p12_s3 <= $signed(y_q_s2) * $signed(a12_q);
        p21_s3 <= $signed(y_i_s2) * $signed(a21_q);
        p22_s3 <= $signed(y_q_s2) * $signed(a22_q);
      end
    end
  end

  // sums and rounding
  localparam integer SumW = PW + 1;
  localparam integer RoundW = SumW - MCH_COND_COEF_FRAC;

  reg valid_s4;
  reg [RoundW-1:0] r_i_s4;
  reg [RoundW-1:0] r_q_s4;

  wire [SumW-1:0] half = {
    {(SumW - MCH_COND_COEF_FRAC) {1'b0}}, 1'b1, {(MCH_COND_COEF_FRAC - 1) {1'b0}}
  };
  // The fraction bits of the rounded sums are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SumW-1:0] sum_i = {p11_s3[PW-1], p11_s3} + {p12_s3[PW-1], p12_s3} + half;
  wire [SumW-1:0] sum_q = {p21_s3[PW-1], p21_s3} + {p22_s3[PW-1], p22_s3} + half;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      r_i_s4   <= {RoundW{1'b0}};
      r_q_s4   <= {RoundW{1'b0}};
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        r_i_s4 <= sum_i[SumW-1:MCH_COND_COEF_FRAC];
        r_q_s4 <= sum_q[SumW-1:MCH_COND_COEF_FRAC];
      end
    end
  end

  // saturation and blanking
  function automatic [XW-1:0] sat12(input [RoundW-1:0] v);
    begin
      if ($signed(v) > $signed({{(RoundW - XW + 1) {1'b0}}, {(XW - 1) {1'b1}}})) begin
        sat12 = {1'b0, {(XW - 1) {1'b1}}};
      end else if ($signed(v) < $signed({{(RoundW - XW + 1) {1'b1}}, {(XW - 1) {1'b0}}})) begin
        sat12 = {1'b1, {(XW - 1) {1'b0}}};
      end else begin
        sat12 = v[XW-1:0];
      end
    end
  endfunction

  wire agc_blank;
  wire agc_blanking;
  wire [MCH_COND_GAIN_STEPS_W-1:0] agc_steps;
  wire [MCH_COND_OFFSET_W-1:0] agc_offset;

  reg valid_s5;
  reg [XW-1:0] out_i_s5;
  reg [XW-1:0] out_q_s5;
  reg out_blank_s5;
  reg [XW-1:0] raw_i_s5;
  reg [XW-1:0] raw_q_s5;
  reg [MCH_COND_OFFSET_W-1:0] offset_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      out_i_s5 <= {XW{1'b0}};
      out_q_s5 <= {XW{1'b0}};
      out_blank_s5 <= 1'b0;
      raw_i_s5 <= {XW{1'b0}};
      raw_q_s5 <= {XW{1'b0}};
      offset_s5 <= {MCH_COND_OFFSET_W{1'b0}};
    end else begin
      valid_s5 <= valid_s4;
      if (valid_s4) begin
        if (!chain_en || agc_blank) begin
          out_i_s5 <= {XW{1'b0}};
          out_q_s5 <= {XW{1'b0}};
        end else begin
          out_i_s5 <= sat12(r_i_s4);
          out_q_s5 <= sat12(r_q_s4);
        end
        out_blank_s5 <= chain_en & agc_blank;

        // unblanked copy for the coarse detector
        if (!chain_en) begin
          raw_i_s5 <= {XW{1'b0}};
          raw_q_s5 <= {XW{1'b0}};
        end else begin
          raw_i_s5 <= sat12(r_i_s4);
          raw_q_s5 <= sat12(r_q_s4);
        end
        offset_s5 <= agc_offset;
      end
    end
  end

  // output power products
  reg valid_s6;
  reg [QW-1:0] sq_i_s6;
  reg [QW-1:0] sq_q_s6;
  reg [QW-1:0] sq_iq_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      sq_i_s6  <= {QW{1'b0}};
      sq_q_s6  <= {QW{1'b0}};
      sq_iq_s6 <= {QW{1'b0}};
    end else begin
      valid_s6 <= valid_s5;
      if (valid_s5) begin
        sq_i_s6  <= $signed(out_i_s5) * $signed(out_i_s5);
        sq_q_s6  <= $signed(out_q_s5) * $signed(out_q_s5);
        sq_iq_s6 <= $signed(out_i_s5) * $signed(out_q_s5);
      end
    end
  end

  wire [QW:0] pow = {1'b0, sq_i_s6} + {1'b0, sq_q_s6};

  // power meter
  wire [4:0] meter_log = (meter_q < MCH_COND_METER_MIN[4:0]) ? MCH_COND_METER_MIN[4:0]
                       : ((meter_q > MCH_COND_METER_MAX[4:0]) ? MCH_COND_METER_MAX[4:0]
                                                               : meter_q);
  reg [MCH_COND_WIN_W-1:0] win_count_q;
  reg win_end_q;
  reg [AW-1:0] m_pwr_q;
  reg [AW-1:0] m_i2_q;
  reg [AW-1:0] m_q2_q;
  reg [AW-1:0] m_iq_q;
  reg snap_q;
  reg [AW-1:0] snap_pwr_q;
  reg [AW-1:0] snap_i2_q;
  reg [AW-1:0] snap_q2_q;
  reg [AW-1:0] snap_iq_q;
  reg [31:0] stat_pwr_q;
  reg [31:0] stat_i2_q;
  reg [31:0] stat_q2_q;
  reg [31:0] stat_iq_q;

  wire [MCH_COND_WIN_W-1:0] win_last = ({{(MCH_COND_WIN_W - 1) {1'b0}}, 1'b1} << meter_log) - 1'b1;
  wire [AW-1:0] pwr_next = m_pwr_q + {{(AW - QW - 1) {1'b0}}, pow};
  wire [AW-1:0] i2_next = m_i2_q + {{(AW - QW) {1'b0}}, sq_i_s6};
  wire [AW-1:0] q2_next = m_q2_q + {{(AW - QW) {1'b0}}, sq_q_s6};
  wire [AW-1:0] iq_next = m_iq_q + {{(AW - QW) {sq_iq_s6[QW-1]}}, sq_iq_s6};
  wire [4:0] meter_shift = meter_log - MCH_COND_METER_MIN[4:0];
  // The means fit in 32 bits, so the top bits of the shifted sums are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] pwr_shifted = snap_pwr_q >> meter_shift;
  wire [AW-1:0] i2_shifted = snap_i2_q >> meter_shift;
  wire [AW-1:0] q2_shifted = snap_q2_q >> meter_shift;
  wire [AW-1:0] iq_shifted = $signed(snap_iq_q) >>> meter_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= {MCH_COND_WIN_W{1'b0}};
      win_end_q <= 1'b0;
      m_pwr_q <= {AW{1'b0}};
      m_i2_q <= {AW{1'b0}};
      m_q2_q <= {AW{1'b0}};
      m_iq_q <= {AW{1'b0}};
      snap_q <= 1'b0;
      snap_pwr_q <= {AW{1'b0}};
      snap_i2_q <= {AW{1'b0}};
      snap_q2_q <= {AW{1'b0}};
      snap_iq_q <= {AW{1'b0}};
      stat_pwr_q <= 32'd0;
      stat_i2_q <= 32'd0;
      stat_q2_q <= 32'd0;
      stat_iq_q <= 32'd0;
    end else begin
      snap_q <= 1'b0;
      if (!meter_en_q) begin
        win_count_q <= {MCH_COND_WIN_W{1'b0}};
        win_end_q <= 1'b0;
        m_pwr_q <= {AW{1'b0}};
        m_i2_q <= {AW{1'b0}};
        m_q2_q <= {AW{1'b0}};
        m_iq_q <= {AW{1'b0}};
      end else begin
        if (valid_s5) begin
          win_end_q   <= (win_count_q >= win_last);
          win_count_q <= (win_count_q >= win_last) ? {MCH_COND_WIN_W{1'b0}} : win_count_q + 1'b1;
        end
        if (valid_s6) begin
          if (win_end_q) begin
            snap_q <= 1'b1;
            snap_pwr_q <= pwr_next;
            snap_i2_q <= i2_next;
            snap_q2_q <= q2_next;
            snap_iq_q <= iq_next;
            m_pwr_q <= {AW{1'b0}};
            m_i2_q <= {AW{1'b0}};
            m_q2_q <= {AW{1'b0}};
            m_iq_q <= {AW{1'b0}};
          end else begin
            m_pwr_q <= pwr_next;
            m_i2_q  <= i2_next;
            m_q2_q  <= q2_next;
            m_iq_q  <= iq_next;
          end
        end
      end
      if (snap_q) begin
        stat_pwr_q <= pwr_shifted[31:0];
        stat_i2_q  <= i2_shifted[31:0];
        stat_q2_q  <= q2_shifted[31:0];
        stat_iq_q  <= iq_shifted[31:0];
      end
    end
  end

  // AGC loop
  mch_cond_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .agc_event(valid_s4),
      .agc_chain_en(chain_en),
      .agc_en(agc_en_q),
      .agc_manual(manual_q),
      .agc_period(period_q),
      .agc_latency(latency_q),
      .agc_settle(settle_q),
      .agc_target(target_q),
      .agc_deadband(deadband_q),
      .agc_maxstep(maxstep_q),
      .agc_hold(chain_hold),
      .agc_preset_valid(chain_preset_valid),
      .agc_preset_gain(chain_preset_gain),
      .agc_pow_valid(valid_s6),
      .agc_pow(pow),
      .agc_gain(chain_gain),
      .agc_blank(agc_blank),
      .agc_blanking(agc_blanking),
      .agc_steps(agc_steps),
      .agc_offset(agc_offset)
  );

  assign chain_out_data = {out_q_s5, out_i_s5};
  assign chain_out_blank = out_blank_s5;
  assign chain_out_raw = {raw_q_s5, raw_i_s5};
  assign chain_out_offset = offset_s5;
  // read-only words GAIN, PWR, I2, Q2, IQ
  reg [31:0] gain_word;

  always @(*) begin
    gain_word = 32'd0;
    gain_word[0+:MCH_GAIN_W] = chain_gain;
    gain_word[MCH_COND_GAIN_HOLD_BIT] = chain_hold;
    gain_word[MCH_COND_GAIN_BLANK_BIT] = agc_blanking;
    gain_word[MCH_COND_GAIN_STEPS_LSB+:MCH_COND_GAIN_STEPS_W] = agc_steps;
  end

  assign chain_stat = {stat_iq_q, stat_q2_q, stat_i2_q, stat_pwr_q, gain_word};

endmodule
