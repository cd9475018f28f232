// Running sums of the coarse detector: three lag correlations, the N-sample energy and the
// N/2-sample energy, combined over the four chains. Every sample adds its new products and
// subtracts the products recomputed from the taps that leave each window, so the sums stay
// exact; the first sample of a configuration starts them from zero.
module mch_cdet_corr (
    clk,
    rst_n,
    corr_in_valid,
    corr_in_first,
    corr_in_time,
    corr_in_data,
    corr_in_taps,
    corr_out_valid,
    corr_out_first,
    corr_out_time,
    corr_out_lags,
    corr_out_full,
    corr_out_half
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer Lags = 3;
  localparam integer Depth = 7;

  // taps of an entry, by lag
  localparam integer TapQuarter = 0;
  localparam integer TapHalf = 1;
  localparam integer TapFull = 3;

  // squares of one chain
  localparam integer SqNewI = 0;
  localparam integer SqNewQ = 1;
  localparam integer SqHalfI = 2;
  localparam integer SqHalfQ = 3;
  localparam integer SqFullI = 4;
  localparam integer SqFullQ = 5;
  localparam integer Squares = 6;

  // sums: real and imaginary part of each lag, then the two energies
  localparam integer SumRe = 0;
  localparam integer SumIm = 1;
  localparam integer SumFull = 2 * Lags;
  localparam integer SumHalf = 2 * Lags + 1;
  localparam integer Sums = 2 * Lags + 2;

  input wire clk;
  input wire rst_n;
  input wire corr_in_valid;
  input wire corr_in_first;
  input wire [MCH_TIME_W-1:0] corr_in_time;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] corr_in_data;
  input wire [MCH_CHAINS*MCH_ACQ_TAP_ENTRY_W-1:0] corr_in_taps;
  output wire corr_out_valid;
  output wire corr_out_first;
  output wire [MCH_TIME_W-1:0] corr_out_time;
  output wire [Lags*2*MCH_ACQ_ACC_W-1:0] corr_out_lags;
  output wire [MCH_ACQ_ACC_W-1:0] corr_out_full;
  output wire [MCH_ACQ_ACC_W-1:0] corr_out_half;

  // sideband, one bit per stage
  reg [Depth-1:0] valid_q;
  reg [Depth-1:0] first_q;
  reg [MCH_TIME_W-1:0] time_q[0:Depth-1];

  // stage 1: multiplier inputs
  reg signed [MCH_ADC_W-1:0] x_i_s1[0:MCH_CHAINS-1];
  reg signed [MCH_ADC_W-1:0] x_q_s1[0:MCH_CHAINS-1];
  reg signed [MCH_ADC_W-1:0] tap_i_s1[0:MCH_CHAINS*MCH_ACQ_TAPS-1];
  reg signed [MCH_ADC_W-1:0] tap_q_s1[0:MCH_CHAINS*MCH_ACQ_TAPS-1];

  // stage 2: products of the new and the leaving terms, squares
  reg signed [MCH_ACQ_PROD_W-1:0] new_ii_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] new_qq_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] new_qi_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] new_iq_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_ii_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_qq_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_qi_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_iq_s2[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] square_s2[0:MCH_CHAINS*Squares-1];

  // stage 3: complex terms and powers
  reg signed [MCH_ACQ_TERM_W-1:0] new_re_s3[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] new_im_s3[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] old_re_s3[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] old_im_s3[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] pow_new_s3[0:MCH_CHAINS-1];
  reg signed [MCH_ACQ_TERM_W-1:0] pow_half_s3[0:MCH_CHAINS-1];
  reg signed [MCH_ACQ_TERM_W-1:0] pow_full_s3[0:MCH_CHAINS-1];

  // stage 4: per-chain deltas
  reg signed [MCH_ACQ_DELTA_W-1:0] delta_s4[0:MCH_CHAINS*Sums-1];

  // stages 5 and 6: chain sums
  reg signed [MCH_ACQ_CSUM_W-1:0] pair_s5[0:2*Sums-1];
  reg signed [MCH_ACQ_CSUM_W-1:0] total_s6[0:Sums-1];

  // stage 7: running sums
  reg signed [MCH_ACQ_ACC_W-1:0] acc_s7[0:Sums-1];

  integer chain;
  integer lag;
  integer part;
  integer tap;
  integer stage;

  // sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {Depth{1'b0}};
      first_q <= {Depth{1'b0}};
    end else begin
      valid_q <= {valid_q[Depth-2:0], corr_in_valid};
      first_q <= {first_q[Depth-2:0], corr_in_valid & corr_in_first};
    end
  end

  always @(posedge clk) begin
    time_q[0] <= corr_in_time;
    for (stage = 1; stage < Depth; stage = stage + 1) begin
      time_q[stage] <= time_q[stage-1];
    end
  end

  // stage 1: multiplier inputs
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      x_i_s1[chain] <= corr_in_data[chain*MCH_SAMPLE_W+:MCH_ADC_W];
      x_q_s1[chain] <= corr_in_data[chain*MCH_SAMPLE_W+MCH_ADC_W+:MCH_ADC_W];
      for (tap = 0; tap < MCH_ACQ_TAPS; tap = tap + 1) begin
        tap_i_s1[chain*MCH_ACQ_TAPS+tap] <=
            corr_in_taps[chain*MCH_ACQ_TAP_ENTRY_W+tap*MCH_SAMPLE_W+:MCH_ADC_W];
        tap_q_s1[chain*MCH_ACQ_TAPS+tap] <=
            corr_in_taps[chain*MCH_ACQ_TAP_ENTRY_W+tap*MCH_SAMPLE_W+MCH_ADC_W+:MCH_ADC_W];
      end
    end
  end

  // stage 2: products
  // The new term of lag k is x conj(tap k). The leaving term of lag k is the product of the
  // taps at lags N - k N/4 and N, which index TapFull - 1 - lag.
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      for (lag = 0; lag < Lags; lag = lag + 1) begin
        new_ii_s2[chain*Lags+lag] <= x_i_s1[chain] * tap_i_s1[chain*MCH_ACQ_TAPS+TapQuarter+lag];
        new_qq_s2[chain*Lags+lag] <= x_q_s1[chain] * tap_q_s1[chain*MCH_ACQ_TAPS+TapQuarter+lag];
        new_qi_s2[chain*Lags+lag] <= x_q_s1[chain] * tap_i_s1[chain*MCH_ACQ_TAPS+TapQuarter+lag];
        new_iq_s2[chain*Lags+lag] <= x_i_s1[chain] * tap_q_s1[chain*MCH_ACQ_TAPS+TapQuarter+lag];
        old_ii_s2[chain*Lags+lag] <= tap_i_s1[chain*MCH_ACQ_TAPS+TapFull-1-lag] *
            tap_i_s1[chain*MCH_ACQ_TAPS+TapFull];
        old_qq_s2[chain*Lags+lag] <= tap_q_s1[chain*MCH_ACQ_TAPS+TapFull-1-lag] *
            tap_q_s1[chain*MCH_ACQ_TAPS+TapFull];
        old_qi_s2[chain*Lags+lag] <= tap_q_s1[chain*MCH_ACQ_TAPS+TapFull-1-lag] *
            tap_i_s1[chain*MCH_ACQ_TAPS+TapFull];
        old_iq_s2[chain*Lags+lag] <= tap_i_s1[chain*MCH_ACQ_TAPS+TapFull-1-lag] *
            tap_q_s1[chain*MCH_ACQ_TAPS+TapFull];
      end
      square_s2[chain*Squares+SqNewI] <= x_i_s1[chain] * x_i_s1[chain];
      square_s2[chain*Squares+SqNewQ] <= x_q_s1[chain] * x_q_s1[chain];
      square_s2[chain*Squares+SqHalfI] <= tap_i_s1[chain*MCH_ACQ_TAPS+TapHalf] *
          tap_i_s1[chain*MCH_ACQ_TAPS+TapHalf];
      square_s2[chain*Squares+SqHalfQ] <= tap_q_s1[chain*MCH_ACQ_TAPS+TapHalf] *
          tap_q_s1[chain*MCH_ACQ_TAPS+TapHalf];
      square_s2[chain*Squares+SqFullI] <= tap_i_s1[chain*MCH_ACQ_TAPS+TapFull] *
          tap_i_s1[chain*MCH_ACQ_TAPS+TapFull];
      square_s2[chain*Squares+SqFullQ] <= tap_q_s1[chain*MCH_ACQ_TAPS+TapFull] *
          tap_q_s1[chain*MCH_ACQ_TAPS+TapFull];
    end
  end

  // stage 3: complex products and powers
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      for (lag = 0; lag < Lags; lag = lag + 1) begin
        new_re_s3[chain*Lags+lag] <= new_ii_s2[chain*Lags+lag] + new_qq_s2[chain*Lags+lag];
        new_im_s3[chain*Lags+lag] <= new_qi_s2[chain*Lags+lag] - new_iq_s2[chain*Lags+lag];
        old_re_s3[chain*Lags+lag] <= old_ii_s2[chain*Lags+lag] + old_qq_s2[chain*Lags+lag];
        old_im_s3[chain*Lags+lag] <= old_qi_s2[chain*Lags+lag] - old_iq_s2[chain*Lags+lag];
      end
      pow_new_s3[chain]  <= square_s2[chain*Squares+SqNewI] + square_s2[chain*Squares+SqNewQ];
      pow_half_s3[chain] <= square_s2[chain*Squares+SqHalfI] + square_s2[chain*Squares+SqHalfQ];
      pow_full_s3[chain] <= square_s2[chain*Squares+SqFullI] + square_s2[chain*Squares+SqFullQ];
    end
  end

  // stage 4: deltas
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      for (lag = 0; lag < Lags; lag = lag + 1) begin
        delta_s4[chain*Sums+2*lag+SumRe] <= new_re_s3[chain*Lags+lag] - old_re_s3[chain*Lags+lag];
        delta_s4[chain*Sums+2*lag+SumIm] <= new_im_s3[chain*Lags+lag] - old_im_s3[chain*Lags+lag];
      end
      delta_s4[chain*Sums+SumFull] <= pow_new_s3[chain] - pow_full_s3[chain];
      delta_s4[chain*Sums+SumHalf] <= pow_new_s3[chain] - pow_half_s3[chain];
    end
  end

  // stages 5 and 6: sum over chains
  always @(posedge clk) begin
    for (part = 0; part < Sums; part = part + 1) begin
      pair_s5[part] <= sext_delta(delta_s4[0*Sums+part]) + sext_delta(delta_s4[1*Sums+part]);
      pair_s5[Sums+part] <= sext_delta(delta_s4[2*Sums+part]) + sext_delta(delta_s4[3*Sums+part]);
      total_s6[part] <= pair_s5[part] + pair_s5[Sums+part];
    end
  end

  // stage 7: running sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (part = 0; part < Sums; part = part + 1) begin
        acc_s7[part] <= {MCH_ACQ_ACC_W{1'b0}};
      end
    end else if (valid_q[Depth-2]) begin
      for (part = 0; part < Sums; part = part + 1) begin
        if (first_q[Depth-2]) begin
          acc_s7[part] <= sext_sum(total_s6[part]);
        end else begin
          acc_s7[part] <= acc_s7[part] + sext_sum(total_s6[part]);
        end
      end
    end
  end

  function signed [MCH_ACQ_CSUM_W-1:0] sext_delta;
    input signed [MCH_ACQ_DELTA_W-1:0] value;
    begin
      sext_delta = {{(MCH_ACQ_CSUM_W - MCH_ACQ_DELTA_W) {value[MCH_ACQ_DELTA_W-1]}}, value};
    end
  endfunction

  function signed [MCH_ACQ_ACC_W-1:0] sext_sum;
    input signed [MCH_ACQ_CSUM_W-1:0] value;
    begin
      sext_sum = {{(MCH_ACQ_ACC_W - MCH_ACQ_CSUM_W) {value[MCH_ACQ_CSUM_W-1]}}, value};
    end
  endfunction

  assign corr_out_valid = valid_q[Depth-1];
  assign corr_out_first = first_q[Depth-1];
  assign corr_out_time  = time_q[Depth-1];

  genvar out;
  generate
    for (out = 0; out < 2 * Lags; out = out + 1) begin : g_out
      assign corr_out_lags[out*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W] = acc_s7[out];
    end
  endgenerate

  assign corr_out_full = acc_s7[SumFull];
  assign corr_out_half = acc_s7[SumHalf];

endmodule
