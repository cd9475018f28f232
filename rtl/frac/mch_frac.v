// Fractional offset estimator: angles of the three accumulated lags from one pipelined
// CORDIC, less the pre-compensation phase of each lag, then the lag-N/4 angle unwraps the
// other two and a weighted sum gives the offset in spacings. A decision walks through a
// fixed schedule, so the result leaves exactly MCH_ACQ_FRAC_LATENCY cycles after it came.
module mch_frac (
    clk,
    rst_n,
    frac_in_valid,
    frac_in_ctx,
    frac_in_found,
    frac_in_timing,
    frac_in_peak,
    frac_in_lags,
    frac_in_flags,
    frac_in_cfg,
    frac_dec_valid,
    frac_dec_ctx,
    frac_dec_status,
    frac_dec_timing,
    frac_dec_peak,
    frac_dec_frac,
    frac_dec_flags
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire frac_in_valid;
  input wire [MCH_CTX_W-1:0] frac_in_ctx;
  input wire frac_in_found;
  input wire [MCH_TIME_W-1:0] frac_in_timing;
  input wire [MCH_PEAK_W-1:0] frac_in_peak;
  input wire [3*2*MCH_LAGACC_W-1:0] frac_in_lags;
  input wire [MCH_FLAGS_W-1:0] frac_in_flags;
  input wire [MCH_FCFG_W-1:0] frac_in_cfg;
  output wire frac_dec_valid;
  output wire [MCH_CTX_W-1:0] frac_dec_ctx;
  output wire [MCH_STATUS_W-1:0] frac_dec_status;
  output wire [MCH_TIME_W-1:0] frac_dec_timing;
  output wire [MCH_PEAK_W-1:0] frac_dec_peak;
  output wire [MCH_FRAC_W-1:0] frac_dec_frac;
  output wire [MCH_FLAGS_W-1:0] frac_dec_flags;

  localparam integer StepW = 6;
  localparam integer AngleW = MCH_ACQ_ANGLE_W;
  localparam integer HalfW = 16;
  localparam integer PartialW = 2 * (HalfW + 1);
  localparam integer EW = MCH_ACQ_E_W;
  localparam integer AccW = 30;
  localparam integer LagW = 2 * MCH_LAGACC_W;
  localparam [StepW-1:0] LastStep = 6'd33;

  // schedule
  reg busy_q;
  reg [StepW-1:0] step_q;

  // held decision
  reg [MCH_CTX_W-1:0] ctx_q;
  reg found_q;
  reg [MCH_TIME_W-1:0] timing_q;
  reg [MCH_PEAK_W-1:0] peak_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [3*LagW-1:0] lags_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_FLAGS_W-1:0] flags_q;

  // context fields
  reg [MCH_NLOG2_W-1:0] nlog2_q;
  reg [MCH_ACQ_SIZE_W-1:0] size_q;
  reg [MCH_CP_W-1:0] cp_q;
  reg [MCH_PAIRS_W-1:0] pairs_less_q;
  reg [MCH_SPACING_W-1:0] spacing_q;
  reg [31:0] start_q;
  reg [31:0] dopp_q;
  reg [31:0] ramp_q;
  reg [MCH_ACQ_WEIGHT_W-1:0] weight1_q;
  reg [MCH_ACQ_WEIGHT_W-1:0] weight2_q;
  reg [MCH_ACQ_WEIGHT_W-1:0] weight3_q;
  reg [MCH_ACQ_WEIGHT_W+1:0] weight_sum_q;
  reg [MCH_ACQ_SIZE_W-1:0] symbol_len_q;

  // pre-compensation frequency and phases
  reg [MCH_ACQ_DELTA_POS_W-1:0] pass_len_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_DELTA_POS_W+2:0] pass_span_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] pos_q;
  reg [31:0] dt_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PartialW-1:0] pp_hh_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PartialW-1:0] pp_hl_q;
  reg signed [PartialW-1:0] pp_lh_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PartialW-1:0] pp_ll_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PartialW:0] pp_mid_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [32:0] low_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] high_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] freq_q;
  reg [AngleW-1:0] phase1_q;
  reg [AngleW-1:0] phase2_q;
  reg [AngleW-1:0] phase3_q;

  // angles and combination
  reg cordic_valid;
  reg [MCH_LAGACC_W-1:0] cordic_x;
  reg [MCH_LAGACC_W-1:0] cordic_y;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cordic_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AngleW-1:0] cordic_angle;
  reg [AngleW-1:0] angle1_q;
  reg [AngleW-1:0] angle2_q;
  reg [AngleW-1:0] angle3_q;
  reg [AngleW-1:0] resid2_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AngleW-1:0] resid3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [EW-1:0] est1_q;
  reg signed [EW-1:0] delta2_q;
  reg signed [EW-1:0] third_in_q;
  // The schedule keeps only the bits it needs of the held lags, products and sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [EW+HalfW:0] third_prod_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [EW-1:0] delta3_q;
  reg signed [AccW-1:0] term1_q;
  reg signed [AccW-1:0] term2_q;
  reg signed [AccW-1:0] term3_q;
  reg signed [AccW-1:0] sum12_q;
  reg signed [AccW-1:0] acc_q;
  reg [MCH_FRAC_W-1:0] frac_q;
  reg dec_valid_q;

  wire signed [HalfW:0] ramp_high;
  wire signed [HalfW:0] ramp_low;
  wire signed [HalfW:0] dt_high;
  wire signed [HalfW:0] dt_low;

  // schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= {StepW{1'b0}};
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= 1'b0;
      if (frac_in_valid) begin
        busy_q <= 1'b1;
        step_q <= {{(StepW - 1) {1'b0}}, 1'b1};
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == LastStep - 1'b1) begin
          busy_q <= 1'b0;
          dec_valid_q <= 1'b1;
        end
      end
    end
  end

  // step 0: hold the decision
  always @(posedge clk) begin
    if (frac_in_valid) begin
      ctx_q <= frac_in_ctx;
      found_q <= frac_in_found;
      timing_q <= frac_in_timing;
      peak_q <= frac_in_peak;
      lags_q <= frac_in_lags;
      flags_q <= frac_in_flags;
    end
  end

  // step 1: the window's fields, passed by the double correlator with the decision
  reg  [ MCH_FCFG_W-1:0] cfg_q;
  wire [MCH_PAIRS_W-1:0] cfg_pairs = cfg_q[MCH_FCFG_PAIRS_LSB+:MCH_PAIRS_W];

  always @(posedge clk) begin
    if (frac_in_valid) begin
      cfg_q <= frac_in_cfg;
    end
  end

  always @(posedge clk) begin
    if (busy_q && step_q == 6'd1) begin
      nlog2_q <= cfg_q[MCH_FCFG_NLOG2_LSB+:MCH_NLOG2_W];
      size_q <= {{(MCH_ACQ_SIZE_W - 1) {1'b0}}, 1'b1} << cfg_q[MCH_FCFG_NLOG2_LSB+:MCH_NLOG2_W];
      cp_q <= cfg_q[MCH_FCFG_CP_LSB+:MCH_CP_W];
      if (cfg_pairs == 0) begin
        pairs_less_q <= 3'd0;
      end else if (cfg_pairs > 3'd5) begin
        pairs_less_q <= 3'd4;
      end else begin
        pairs_less_q <= cfg_pairs - 1'b1;
      end
      spacing_q <= cfg_q[MCH_FCFG_SPACING_LSB+:MCH_SPACING_W];
      start_q <= cfg_q[MCH_FCFG_START_LSB+:32];
      dopp_q <= cfg_q[MCH_FCFG_DOPP_LSB+:32];
      ramp_q <= cfg_q[MCH_FCFG_RAMP_LSB+:32];
      weight1_q <= cfg_q[MCH_FCFG_WEIGHTS_LSB+:MCH_ACQ_WEIGHT_W];
      weight2_q <= cfg_q[MCH_FCFG_WEIGHTS_LSB+8+:MCH_ACQ_WEIGHT_W];
      weight3_q <= cfg_q[MCH_FCFG_WEIGHTS_LSB+16+:MCH_ACQ_WEIGHT_W];
    end
  end

  // steps 2 .. 13: tm, ramp product and the lag phases
  assign ramp_high = {ramp_q[31], ramp_q[31:16]};
  assign ramp_low = {1'b0, ramp_q[15:0]};
  assign dt_high = {dt_q[31], dt_q[31:16]};
  assign dt_low = {1'b0, dt_q[15:0]};

  always @(posedge clk) begin
    if (busy_q) begin
      case (step_q)
        6'd2: begin
          symbol_len_q <= size_q + {2'b00, cp_q};
          weight_sum_q <= {2'b00, weight1_q} + {2'b00, weight2_q} + {2'b00, weight3_q};
          pos_q <= timing_q[31:0] + {{(32 - MCH_ACQ_SIZE_W) {1'b0}}, size_q} - 1'b1;
        end
        6'd3: begin
          pass_len_q <= spacing_q * symbol_len_q;
        end
        6'd4: begin
          pass_span_q <= pass_len_q * pairs_less_q;
        end
        6'd5: begin
          pos_q <= pos_q - {{(32 - MCH_ACQ_DELTA_POS_W - 2) {1'b0}}, pass_span_q[MCH_ACQ_DELTA_POS_W+2:1]};
        end
        6'd6: begin
          dt_q <= pos_q - start_q;
        end
        6'd7: begin
          pp_hh_q <= ramp_high * dt_high;
          pp_hl_q <= ramp_high * dt_low;
          pp_lh_q <= ramp_low * dt_high;
          pp_ll_q <= ramp_low * dt_low;
        end
        6'd8: begin
          pp_mid_q <= {pp_hl_q[PartialW-1], pp_hl_q} + {pp_lh_q[PartialW-1], pp_lh_q};
        end
        6'd9: begin
          low_sum_q <= {1'b0, pp_ll_q[31:0]} + {1'b0, pp_mid_q[15:0], 16'd0};
        end
        6'd10: begin
          high_sum_q <= pp_hh_q[31:0] + {{13{pp_mid_q[PartialW]}}, pp_mid_q[PartialW:16]} +
              {31'd0, low_sum_q[32]};
        end
        6'd11: begin
          freq_q <= dopp_q + {high_sum_q[23:0], low_sum_q[31:24]};
        end
        6'd12: begin
          phase1_q <= freq_q << (nlog2_q - 4'd2);
          phase2_q <= freq_q << (nlog2_q - 4'd1);
        end
        6'd13: begin
          phase3_q <= phase1_q + phase2_q;
        end
        default: begin
        end
      endcase
    end
  end

  // steps 1 .. 3: the three lags into the CORDIC, angles back in steps 22 .. 24
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid <= 1'b0;
    end else begin
      cordic_valid <= frac_in_valid || (busy_q && (step_q == 6'd1 || step_q == 6'd2));
    end
  end

  always @(posedge clk) begin
    if (frac_in_valid) begin
      cordic_x <= frac_in_lags[0+:MCH_LAGACC_W];
      cordic_y <= frac_in_lags[MCH_LAGACC_W+:MCH_LAGACC_W];
    end else if (step_q == 6'd1) begin
      cordic_x <= lags_q[LagW+:MCH_LAGACC_W];
      cordic_y <= lags_q[LagW+MCH_LAGACC_W+:MCH_LAGACC_W];
    end else begin
      cordic_x <= lags_q[2*LagW+:MCH_LAGACC_W];
      cordic_y <= lags_q[2*LagW+MCH_LAGACC_W+:MCH_LAGACC_W];
    end
  end

  mch_frac_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cordic_in_valid(cordic_valid),
      .cordic_in_x(cordic_x),
      .cordic_in_y(cordic_y),
      .cordic_out_valid(cordic_out_valid),
      .cordic_out_angle(cordic_angle)
  );

  // steps 22 .. 32: residual angles, unwrapping and the weighted sum
  always @(posedge clk) begin
    if (busy_q) begin
      case (step_q)
        6'd22: angle1_q <= cordic_angle - phase1_q;
        6'd23: angle2_q <= cordic_angle - phase2_q;
        6'd24: angle3_q <= cordic_angle - phase3_q;
        6'd25: begin
          resid2_q <= {angle1_q[AngleW-2:0], 1'b0} - angle2_q;
          resid3_q <= {angle1_q[AngleW-2:0], 1'b0} + angle1_q - angle3_q;
        end
        6'd26: begin
          est1_q <= $signed(angle1_q[AngleW-1:AngleW-EW]);
          delta2_q <= -$signed({resid2_q[AngleW-1], resid2_q[AngleW-1:AngleW-EW+1]});
          third_in_q <= $signed(resid3_q[AngleW-1:AngleW-EW]);
        end
        6'd27: begin
          third_prod_q <= third_in_q * $signed({1'b0, MCH_ACQ_THIRD[HalfW-1:0]});
        end
        6'd28: begin
          delta3_q <= -$signed(third_prod_q[EW+HalfW-1:HalfW]);
        end
        6'd29: begin
          term1_q <= est1_q * $signed({1'b0, weight_sum_q});
          term2_q <= delta2_q * $signed({1'b0, weight2_q});
          term3_q <= delta3_q * $signed({1'b0, weight3_q});
        end
        6'd30: sum12_q <= term1_q + term2_q;
        6'd31: acc_q <= sum12_q + term3_q;
        6'd32: frac_q <= frac_round(acc_q);
        default: begin
        end
      endcase
    end
  end

  // ((acc >> 8) + 4) >> 3, wrapped into [-2, 2)
  function [MCH_FRAC_W-1:0] frac_round;
    /* verilator lint_off UNUSEDSIGNAL */
    input [AccW-1:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [AccW-9:0] scaled;
    begin
      scaled = value[AccW-1:8] + {{(AccW - 11) {1'b0}}, 3'd4};
      frac_round = {scaled[MCH_FRAC_W+1], scaled[MCH_FRAC_W+1:3]};
    end
  endfunction

  assign frac_dec_valid = dec_valid_q;
  assign frac_dec_ctx = ctx_q;
  assign frac_dec_status = found_q ? MCH_STATUS_OK : MCH_STATUS_TIMEOUT;
  assign frac_dec_timing = timing_q;
  assign frac_dec_peak = peak_q;
  assign frac_dec_frac = found_q ? frac_q : {MCH_FRAC_W{1'b0}};
  assign frac_dec_flags = flags_q;

endmodule
