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

  // sideband, one bit per stage C .. I
  reg [Depth-1:0] valid_pipe;
  reg [Depth-1:0] first_pipe;
  reg [MCH_TIME_W-1:0] time_pipe[0:Depth-1];

  // stage C: multiplier inputs
  reg signed [MCH_ADC_W-1:0] x_i_c[0:MCH_CHAINS-1];
  reg signed [MCH_ADC_W-1:0] x_q_c[0:MCH_CHAINS-1];
  reg signed [MCH_ADC_W-1:0] t_i_c[0:MCH_CHAINS*MCH_ACQ_TAPS-1];
  reg signed [MCH_ADC_W-1:0] t_q_c[0:MCH_CHAINS*MCH_ACQ_TAPS-1];

  // stage D: products, new terms (lag 1..3), leaving terms (lag 1..3), energies
  reg signed [MCH_ACQ_PROD_W-1:0] new_ii_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] new_qq_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] new_qi_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] new_iq_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_ii_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_qq_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_qi_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] old_iq_d[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_PROD_W-1:0] pow_d[0:MCH_CHAINS*6-1];

  // stage E: complex terms
  reg signed [MCH_ACQ_TERM_W-1:0] new_re_e[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] new_im_e[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] old_re_e[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] old_im_e[0:MCH_CHAINS*Lags-1];
  reg signed [MCH_ACQ_TERM_W-1:0] pow_new_e[0:MCH_CHAINS-1];
  reg signed [MCH_ACQ_TERM_W-1:0] pow_half_e[0:MCH_CHAINS-1];
  reg signed [MCH_ACQ_TERM_W-1:0] pow_full_e[0:MCH_CHAINS-1];

  // stage F: per-chain deltas, index lag*2 + part, then 6 = full, 7 = half
  reg signed [MCH_ACQ_DELTA_W-1:0] delta_f[0:MCH_CHAINS*8-1];

  // stage G and H: chain sums
  reg signed [MCH_ACQ_CSUM_W-1:0] pair_g[0:2*8-1];
  reg signed [MCH_ACQ_CSUM_W-1:0] total_h[0:7];

  // stage I: accumulators
  reg signed [MCH_ACQ_ACC_W-1:0] acc_i[0:7];

  integer chain;
  integer lag;
  integer part;
  integer tap;
  integer stage;

  // sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {Depth{1'b0}};
      first_pipe <= {Depth{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[Depth-2:0], corr_in_valid};
      first_pipe <= {first_pipe[Depth-2:0], corr_in_valid & corr_in_first};
    end
  end

  always @(posedge clk) begin
    time_pipe[0] <= corr_in_time;
    for (stage = 1; stage < Depth; stage = stage + 1) begin
      time_pipe[stage] <= time_pipe[stage-1];
    end
  end

  // stage C: register multiplier inputs
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      x_i_c[chain] <= corr_in_data[chain*MCH_SAMPLE_W+:MCH_ADC_W];
      x_q_c[chain] <= corr_in_data[chain*MCH_SAMPLE_W+MCH_ADC_W+:MCH_ADC_W];
      for (tap = 0; tap < MCH_ACQ_TAPS; tap = tap + 1) begin
        t_i_c[chain*MCH_ACQ_TAPS+tap] <=
            corr_in_taps[chain*MCH_ACQ_TAP_ENTRY_W+tap*MCH_SAMPLE_W+:MCH_ADC_W];
        t_q_c[chain*MCH_ACQ_TAPS+tap] <=
            corr_in_taps[chain*MCH_ACQ_TAP_ENTRY_W+tap*MCH_SAMPLE_W+MCH_ADC_W+:MCH_ADC_W];
      end
    end
  end

  // stage D: products
  // new term of lag k is x * conj(tap k); the leaving term of lag k is
  // tap (4-k) * conj(tap 4), with tap 1 at N/4 and tap 4 at N
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      for (lag = 0; lag < Lags; lag = lag + 1) begin
        new_ii_d[chain*Lags+lag] <= x_i_c[chain] * t_i_c[chain*MCH_ACQ_TAPS+lag];
        new_qq_d[chain*Lags+lag] <= x_q_c[chain] * t_q_c[chain*MCH_ACQ_TAPS+lag];
        new_qi_d[chain*Lags+lag] <= x_q_c[chain] * t_i_c[chain*MCH_ACQ_TAPS+lag];
        new_iq_d[chain*Lags+lag] <= x_i_c[chain] * t_q_c[chain*MCH_ACQ_TAPS+lag];
        old_ii_d[chain*Lags+lag] <= t_i_c[chain*MCH_ACQ_TAPS+2-lag] * t_i_c[chain*MCH_ACQ_TAPS+3];
        old_qq_d[chain*Lags+lag] <= t_q_c[chain*MCH_ACQ_TAPS+2-lag] * t_q_c[chain*MCH_ACQ_TAPS+3];
        old_qi_d[chain*Lags+lag] <= t_q_c[chain*MCH_ACQ_TAPS+2-lag] * t_i_c[chain*MCH_ACQ_TAPS+3];
        old_iq_d[chain*Lags+lag] <= t_i_c[chain*MCH_ACQ_TAPS+2-lag] * t_q_c[chain*MCH_ACQ_TAPS+3];
      end
      pow_d[chain*6+0] <= x_i_c[chain] * x_i_c[chain];
      pow_d[chain*6+1] <= x_q_c[chain] * x_q_c[chain];
      pow_d[chain*6+2] <= t_i_c[chain*MCH_ACQ_TAPS+1] * t_i_c[chain*MCH_ACQ_TAPS+1];
      pow_d[chain*6+3] <= t_q_c[chain*MCH_ACQ_TAPS+1] * t_q_c[chain*MCH_ACQ_TAPS+1];
      pow_d[chain*6+4] <= t_i_c[chain*MCH_ACQ_TAPS+3] * t_i_c[chain*MCH_ACQ_TAPS+3];
      pow_d[chain*6+5] <= t_q_c[chain*MCH_ACQ_TAPS+3] * t_q_c[chain*MCH_ACQ_TAPS+3];
    end
  end

  // stage E: complex products and powers
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      for (lag = 0; lag < Lags; lag = lag + 1) begin
        new_re_e[chain*Lags+lag] <= new_ii_d[chain*Lags+lag] + new_qq_d[chain*Lags+lag];
        new_im_e[chain*Lags+lag] <= new_qi_d[chain*Lags+lag] - new_iq_d[chain*Lags+lag];
        old_re_e[chain*Lags+lag] <= old_ii_d[chain*Lags+lag] + old_qq_d[chain*Lags+lag];
        old_im_e[chain*Lags+lag] <= old_qi_d[chain*Lags+lag] - old_iq_d[chain*Lags+lag];
      end
      pow_new_e[chain]  <= pow_d[chain*6+0] + pow_d[chain*6+1];
      pow_half_e[chain] <= pow_d[chain*6+2] + pow_d[chain*6+3];
      pow_full_e[chain] <= pow_d[chain*6+4] + pow_d[chain*6+5];
    end
  end

  // stage F: deltas
  always @(posedge clk) begin
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin
      for (lag = 0; lag < Lags; lag = lag + 1) begin
        delta_f[chain*8+lag*2]   <= new_re_e[chain*Lags+lag] - old_re_e[chain*Lags+lag];
        delta_f[chain*8+lag*2+1] <= new_im_e[chain*Lags+lag] - old_im_e[chain*Lags+lag];
      end
      delta_f[chain*8+6] <= pow_new_e[chain] - pow_full_e[chain];
      delta_f[chain*8+7] <= pow_new_e[chain] - pow_half_e[chain];
    end
  end

  // stage G and H: sum over chains
  always @(posedge clk) begin
    for (part = 0; part < 8; part = part + 1) begin
      pair_g[part]   <= sext_delta(delta_f[0*8+part]) + sext_delta(delta_f[1*8+part]);
      pair_g[8+part] <= sext_delta(delta_f[2*8+part]) + sext_delta(delta_f[3*8+part]);
      total_h[part]  <= pair_g[part] + pair_g[8+part];
    end
  end

  // stage I: running sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (part = 0; part < 8; part = part + 1) begin
        acc_i[part] <= {MCH_ACQ_ACC_W{1'b0}};
      end
    end else if (valid_pipe[5]) begin
      for (part = 0; part < 8; part = part + 1) begin
        if (first_pipe[5]) begin
          acc_i[part] <= sext_sum(total_h[part]);
        end else begin
          acc_i[part] <= acc_i[part] + sext_sum(total_h[part]);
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

  assign corr_out_valid = valid_pipe[6];
  assign corr_out_first = first_pipe[6];
  assign corr_out_time  = time_pipe[6];

  genvar out;
  generate
    for (out = 0; out < 2 * Lags; out = out + 1) begin : g_out
      assign corr_out_lags[out*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W] = acc_i[out];
    end
  endgenerate

  assign corr_out_full = acc_i[6];
  assign corr_out_half = acc_i[7];

endmodule
