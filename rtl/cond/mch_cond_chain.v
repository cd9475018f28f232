// One conditioner chain: DC removal by a leaky integrator, the 2x2 IQ correction, saturation
// and settle blanking, then the power meter on the output. The AGC loop sits beside it and
// sees the output power of every slot.
module mch_cond_chain (
    clk,
    rst_n,
    chain_en,
    chain_cfg,
    chain_hold,
    chain_preset_valid,
    chain_preset_gain,
    chain_in_valid,
    chain_in_data,
    chain_out_data,
    chain_out_blank,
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
  input wire chain_preset_valid;
  input wire [MCH_GAIN_W-1:0] chain_preset_gain;
  input wire chain_in_valid;
  input wire [MCH_SAMPLE_W-1:0] chain_in_data;
  output wire [MCH_SAMPLE_W-1:0] chain_out_data;
  output wire chain_out_blank;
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

  reg dc_en_q;
  reg [3:0] dc_shift_q;
  reg agc_en_q;
  reg meter_en_q;
  reg [MCH_GAIN_W-1:0] manual_q;
  reg [31:0] target_q;
  reg [31:0] timing_q;
  reg [15:0] settle_q;
  reg [4:0] meter_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_en_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_AGC_EN];
      meter_en_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_METER_EN];
      manual_q <= MCH_COND_RESET_CTRL[MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W];
      target_q <= MCH_COND_RESET_AGC_TARGET;
      timing_q <= MCH_COND_RESET_AGC_TIMING;
      settle_q <= MCH_COND_RESET_AGC_SETTLE[15:0];
      meter_q <= MCH_COND_RESET_METER[4:0];
    end else begin
      agc_en_q <= cfg_ctrl[MCH_COND_CTRL_AGC_EN];
      meter_en_q <= cfg_ctrl[MCH_COND_CTRL_METER_EN];
      manual_q <= cfg_ctrl[MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W];
      target_q <= chain_cfg[MCH_COND_AGC_TARGET*32+:32];
      timing_q <= chain_cfg[MCH_COND_AGC_TIMING*32+:32];
      settle_q <= chain_cfg[MCH_COND_AGC_SETTLE*32+:16];
      meter_q <= chain_cfg[MCH_COND_METER*32+:5];
    end
  end


  // DC removal
  reg s2_valid_q;
  reg [DW-1:0] acc_i_q;
  reg [DW-1:0] acc_q_q;
  reg [YW-1:0] y_i_q;
  reg [YW-1:0] y_q_q;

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
  wire [DW-1:0] xa_i = {{(DW - XW) {x_i[XW-1]}}, x_i};
  wire [DW-1:0] xa_q = {{(DW - XW) {x_q[XW-1]}}, x_q};
  wire [DW-1:0] da_i = {{(DW - YW) {dc_i[YW-1]}}, dc_i};
  wire [DW-1:0] da_q = {{(DW - YW) {dc_q[YW-1]}}, dc_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      acc_i_q <= {DW{1'b0}};
      acc_q_q <= {DW{1'b0}};
      y_i_q <= {YW{1'b0}};
      y_q_q <= {YW{1'b0}};
    end else begin
      s2_valid_q <= chain_in_valid;
      if (!dc_en_q || !chain_en) begin
        acc_i_q <= {DW{1'b0}};
        acc_q_q <= {DW{1'b0}};
      end else if (chain_in_valid && !chain_hold) begin
        acc_i_q <= acc_i_q + xa_i - da_i;
        acc_q_q <= acc_q_q + xa_q - da_q;
      end
      if (chain_in_valid) begin
        y_i_q <= xe_i - dc_i;
        y_q_q <= xe_q - dc_q;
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
      dc_shift_q <= MCH_COND_RESET_DC[3:0];
      a11_q <= MCH_COND_COEF_ONE;
      a12_q <= {CW{1'b0}};
      a21_q <= {CW{1'b0}};
      a22_q <= MCH_COND_COEF_ONE;
    end else begin
      dc_en_q <= cfg_ctrl[MCH_COND_CTRL_DC_EN];
      dc_shift_q <= chain_cfg[MCH_COND_DC*32+:4];
      a11_q <= iq_en ? cfg_iq_a[15:0] : MCH_COND_COEF_ONE;
      a12_q <= iq_en ? cfg_iq_a[31:16] : {CW{1'b0}};
      a21_q <= iq_en ? cfg_iq_b[15:0] : {CW{1'b0}};
      a22_q <= iq_en ? cfg_iq_b[31:16] : MCH_COND_COEF_ONE;
    end
  end

  reg s3_valid_q;
  reg [PW-1:0] p11_q;
  reg [PW-1:0] p12_q;
  reg [PW-1:0] p21_q;
  reg [PW-1:0] p22_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      p11_q <= {PW{1'b0}};
      p12_q <= {PW{1'b0}};
      p21_q <= {PW{1'b0}};
      p22_q <= {PW{1'b0}};
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        p11_q <= $signed(y_i_q) * $signed(a11_q);
        p12_q <= $signed(y_q_q) * $signed(a12_q);
        p21_q <= $signed(y_i_q) * $signed(a21_q);
        p22_q <= $signed(y_q_q) * $signed(a22_q);
      end
    end
  end

  // sums and rounding
  localparam integer SumW = PW + 1;
  localparam integer RoundW = SumW - MCH_COND_COEF_FRAC;

  reg s4_valid_q;
  reg [RoundW-1:0] r_i_q;
  reg [RoundW-1:0] r_q_q;

  wire [SumW-1:0] half = {
    {(SumW - MCH_COND_COEF_FRAC) {1'b0}}, 1'b1, {(MCH_COND_COEF_FRAC - 1) {1'b0}}
  };
  // The fraction bits of the rounded sums are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SumW-1:0] sum_i = {p11_q[PW-1], p11_q} + {p12_q[PW-1], p12_q} + half;
  wire [SumW-1:0] sum_q = {p21_q[PW-1], p21_q} + {p22_q[PW-1], p22_q} + half;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      r_i_q <= {RoundW{1'b0}};
      r_q_q <= {RoundW{1'b0}};
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        r_i_q <= sum_i[SumW-1:MCH_COND_COEF_FRAC];
        r_q_q <= sum_q[SumW-1:MCH_COND_COEF_FRAC];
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
  wire [15:0] agc_steps;

  reg s5_valid_q;
  reg [XW-1:0] o_i_q;
  reg [XW-1:0] o_q_q;
  reg o_blank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
      o_i_q <= {XW{1'b0}};
      o_q_q <= {XW{1'b0}};
      o_blank_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        if (!chain_en || agc_blank) begin
          o_i_q <= {XW{1'b0}};
          o_q_q <= {XW{1'b0}};
        end else begin
          o_i_q <= sat12(r_i_q);
          o_q_q <= sat12(r_q_q);
        end
        o_blank_q <= chain_en & agc_blank;
      end
    end
  end

  // output power products
  reg s6_valid_q;
  reg [QW-1:0] sq_i_q;
  reg [QW-1:0] sq_q_q;
  reg [QW-1:0] sq_iq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
      sq_i_q <= {QW{1'b0}};
      sq_q_q <= {QW{1'b0}};
      sq_iq_q <= {QW{1'b0}};
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        sq_i_q  <= $signed(o_i_q) * $signed(o_i_q);
        sq_q_q  <= $signed(o_q_q) * $signed(o_q_q);
        sq_iq_q <= $signed(o_i_q) * $signed(o_q_q);
      end
    end
  end

  wire [QW:0] pow = {1'b0, sq_i_q} + {1'b0, sq_q_q};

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
  wire [AW-1:0] i2_next = m_i2_q + {{(AW - QW) {1'b0}}, sq_i_q};
  wire [AW-1:0] q2_next = m_q2_q + {{(AW - QW) {1'b0}}, sq_q_q};
  wire [AW-1:0] iq_next = m_iq_q + {{(AW - QW) {sq_iq_q[QW-1]}}, sq_iq_q};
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
        if (s5_valid_q) begin
          win_end_q   <= (win_count_q >= win_last);
          win_count_q <= (win_count_q >= win_last) ? {MCH_COND_WIN_W{1'b0}} : win_count_q + 1'b1;
        end
        if (s6_valid_q) begin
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
      .agc_event(s4_valid_q),
      .agc_en(agc_en_q),
      .agc_manual(manual_q),
      .agc_period(timing_q[15:0]),
      .agc_latency(timing_q[31:16]),
      .agc_settle(settle_q),
      .agc_target(target_q[15:0]),
      .agc_deadband(target_q[23:16]),
      .agc_maxstep(target_q[31:24]),
      .agc_hold(chain_hold),
      .agc_preset_valid(chain_preset_valid),
      .agc_preset_gain(chain_preset_gain),
      .agc_pow_valid(s6_valid_q),
      .agc_pow(pow),
      .agc_gain(chain_gain),
      .agc_blank(agc_blank),
      .agc_blanking(agc_blanking),
      .agc_steps(agc_steps)
  );

  assign chain_out_data = {o_q_q, o_i_q};
  assign chain_out_blank = o_blank_q;
  assign chain_stat = {
    stat_iq_q,
    stat_q2_q,
    stat_i2_q,
    stat_pwr_q,
    agc_steps,
    6'd0,
    agc_blanking,
    chain_hold,
    chain_gain
  };

endmodule
