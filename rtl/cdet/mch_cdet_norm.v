// Normalisation of the coarse detector: approximate magnitudes of the three lags, their sum
// Q, and a reciprocal of den = max(2 EH, EF) from a seed table and one Newton step. Q and
// the lag parts are scaled by the same power of two as den before the final products, so
// every multiplier stays within 18 x 18.
module mch_cdet_norm (
    clk,
    rst_n,
    norm_in_valid,
    norm_in_first,
    norm_in_time,
    norm_in_lags,
    norm_in_full,
    norm_in_half,
    norm_out_valid,
    norm_out_first,
    norm_out_time,
    norm_out_metric,
    norm_out_lags
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer Lags = 3;
  localparam integer Parts = 2 * Lags;
  localparam integer Depth = 12;
  localparam integer MagW = MCH_ACQ_ACC_W + 1;
  localparam integer QW = MCH_ACQ_ACC_W + 3;
  localparam integer QWideW = QW + MCH_ACQ_NUM_FRAC;
  localparam integer VWideW = MCH_ACQ_ACC_W + MCH_ACQ_NUM_FRAC;
  localparam integer ProdW = 2 * MCH_ACQ_NUM_W;

  input wire clk;
  input wire rst_n;
  input wire norm_in_valid;
  input wire norm_in_first;
  input wire [MCH_TIME_W-1:0] norm_in_time;
  input wire [Parts*MCH_ACQ_ACC_W-1:0] norm_in_lags;
  input wire [MCH_ACQ_ACC_W-1:0] norm_in_full;
  // EH stays below 2^37, so its top bit is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_ACQ_ACC_W-1:0] norm_in_half;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire norm_out_valid;
  output wire norm_out_first;
  output wire [MCH_TIME_W-1:0] norm_out_time;
  output wire [MCH_MET_W-1:0] norm_out_metric;
  output wire [Lags*MCH_CPLX_W-1:0] norm_out_lags;

  reg [Depth-1:0] valid_pipe;
  reg [Depth-1:0] first_pipe;
  reg [MCH_TIME_W-1:0] time_pipe[0:Depth-1];

  // lag parts and their delays up to the shift
  reg signed [MCH_ACQ_ACC_W-1:0] part_pipe[0:7*Parts-1];
  reg [MCH_ACQ_ACC_W-1:0] abs_n1[0:Parts-1];
  reg [MCH_ACQ_ACC_W-1:0] den_n1;
  reg [MCH_ACQ_ACC_W-1:0] high_n2[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] low_n2[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] den_n2;
  reg [MCH_ACQ_SHIFT_W-1:0] msb_n2;
  reg [MagW-1:0] sub_n3[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] half_low_n3[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] high_n3[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] den_n3;
  reg [MagW-1:0] sum_n4[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] high_n4[0:Lags-1];
  // Only the kept upper bits of the shifted den and of the products are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_ACC_W-1:0] den_n4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MagW-1:0] mag_n5[0:Lags-1];
  reg [MCH_ACQ_MANT_W-1:0] mant_n5;
  reg [MCH_ACQ_RECIP_W-1:0] seed_n5;
  reg [QW-1:0] q01_n6;
  reg [MagW-1:0] mag2_n6;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_MANT_W+MCH_ACQ_RECIP_W-1:0] prod1_n6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_ACQ_RECIP_W-1:0] seed_n6;
  reg [QW-1:0] q_n7;
  reg [MCH_ACQ_MANT_W-1:0] err_n7;
  reg [MCH_ACQ_RECIP_W-1:0] seed_n7;
  reg [QWideW-1:0] q_n8;
  reg signed [VWideW-1:0] part_n8[0:Parts-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_RECIP_W+MCH_ACQ_MANT_W-1:0] prod2_n8;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [QWideW-1:0] q_n9;
  reg signed [VWideW-1:0] part_n9[0:Parts-1];
  reg [MCH_ACQ_RECIP_W-1:0] recip_n9;
  reg [MCH_ACQ_NUM_W-1:0] q_n10;
  reg signed [MCH_ACQ_NUM_W-1:0] part_n10[0:Parts-1];
  reg [MCH_ACQ_RECIP_W-1:0] recip_n10;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ProdW-1:0] met_n11;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ProdW-1:0] lag_n11[0:Parts-1];
  reg [MCH_MET_W-1:0] met_n12;
  reg signed [MCH_ACQ_LAG_PART_W-1:0] lag_n12[0:Parts-1];
  reg [MCH_ACQ_SHIFT_W-1:0] msb_pipe[0:7];
  reg [Depth-3:0] zero_pipe;

  wire [MCH_ACQ_ACC_W-1:0] den_twice_half;
  wire [MCH_ACQ_SHIFT_W-1:0] msb_index;
  wire [MCH_ACQ_RECIP_W-1:0] seed_lookup;
  // Each shift stage takes either the coarse or the fine bits of its amount.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_ACQ_SHIFT_W-1:0] norm_shift_n2;
  wire [MCH_ACQ_SHIFT_W-1:0] norm_shift_n3;
  wire [MCH_ACQ_SHIFT_W-1:0] msb_n7;
  wire [MCH_ACQ_SHIFT_W-1:0] msb_n8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QWideW-1:0] q_wide;

  integer index;
  integer stage;

  // sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {Depth{1'b0}};
      first_pipe <= {Depth{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[Depth-2:0], norm_in_valid};
      first_pipe <= {first_pipe[Depth-2:0], norm_in_valid & norm_in_first};
    end
  end

  always @(posedge clk) begin
    time_pipe[0] <= norm_in_time;
    for (stage = 1; stage < Depth; stage = stage + 1) begin
      time_pipe[stage] <= time_pipe[stage-1];
    end
  end

  // n1: absolute values and denominator
  assign den_twice_half = {norm_in_half[MCH_ACQ_ACC_W-2:0], 1'b0};

  always @(posedge clk) begin
    for (index = 0; index < Parts; index = index + 1) begin
      abs_n1[index] <= norm_in_lags[index*MCH_ACQ_ACC_W+MCH_ACQ_ACC_W-1] ?
                       (~norm_in_lags[index*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W] + 1'b1) :
                       norm_in_lags[index*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W];
      part_pipe[index] <= norm_in_lags[index*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W];
    end
    den_n1 <= (den_twice_half > norm_in_full) ? den_twice_half : norm_in_full;
  end

  // part delays n2 .. n7
  always @(posedge clk) begin
    for (stage = 1; stage < 7; stage = stage + 1) begin
      for (index = 0; index < Parts; index = index + 1) begin
        part_pipe[stage*Parts+index] <= part_pipe[(stage-1)*Parts+index];
      end
    end
  end

  // n2: high, low and leading one
  mch_acq_msb #(
      .WIDTH  (MCH_ACQ_ACC_W),
      .INDEX_W(MCH_ACQ_SHIFT_W)
  ) u_msb (
      .msb_value(den_n1),
      .msb_index(msb_index)
  );

  always @(posedge clk) begin
    for (index = 0; index < Lags; index = index + 1) begin
      high_n2[index] <= (abs_n1[2*index] > abs_n1[2*index+1]) ? abs_n1[2*index] : abs_n1[2*index+1];
      low_n2[index] <= (abs_n1[2*index] > abs_n1[2*index+1]) ? abs_n1[2*index+1] : abs_n1[2*index];
    end
    den_n2 <= den_n1;
    msb_n2 <= msb_index;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_pipe <= {(Depth - 2) {1'b0}};
    end else begin
      zero_pipe <= {zero_pipe[Depth-4:0], (den_n1 == {MCH_ACQ_ACC_W{1'b0}})};
    end
  end

  // n3, n4: magnitude terms and mantissa of den
  assign norm_shift_n2 = MCH_ACQ_MSB_TOP - msb_n2;

  always @(posedge clk) begin
    for (index = 0; index < Lags; index = index + 1) begin
      sub_n3[index] <= {1'b0, high_n2[index]} - {4'b0000, high_n2[index][MCH_ACQ_ACC_W-1:3]};
      half_low_n3[index] <= {1'b0, low_n2[index][MCH_ACQ_ACC_W-1:1]};
      high_n3[index] <= high_n2[index];
      sum_n4[index] <= sub_n3[index] + {1'b0, half_low_n3[index]};
      high_n4[index] <= high_n3[index];
    end
    den_n3 <= den_n2 << {norm_shift_n2[MCH_ACQ_SHIFT_W-1:3], 3'b000};
    msb_pipe[0] <= msb_n2;
    for (stage = 1; stage < 8; stage = stage + 1) begin
      msb_pipe[stage] <= msb_pipe[stage-1];
    end
    den_n4 <= den_n3 << norm_shift_n3[2:0];
  end

  assign norm_shift_n3 = MCH_ACQ_MSB_TOP - msb_pipe[0];

  // n5: magnitudes and seed
  mch_cdet_recip u_recip (
      .recip_index(den_n4[MCH_ACQ_ACC_W-2-:MCH_ACQ_RECIP_IDX_W]),
      .recip_seed (seed_lookup)
  );

  always @(posedge clk) begin
    for (index = 0; index < Lags; index = index + 1) begin
      mag_n5[index] <= (sum_n4[index] > {1'b0, high_n4[index]}) ? sum_n4[index] :
                       {1'b0, high_n4[index]};
    end
    mant_n5 <= den_n4[MCH_ACQ_ACC_W-1-:MCH_ACQ_MANT_W];
    seed_n5 <= seed_lookup;
  end

  // n6, n7: Q and the Newton error term
  always @(posedge clk) begin
    q01_n6 <= {2'b00, mag_n5[0]} + {2'b00, mag_n5[1]};
    mag2_n6 <= mag_n5[2];
    prod1_n6 <= mant_n5 * seed_n5;
    seed_n6 <= seed_n5;
    q_n7 <= q01_n6 + {2'b00, mag2_n6};
    err_n7 <= newton_error(prod1_n6[MCH_ACQ_RECIP_W+:MCH_ACQ_MANT_W]);
    seed_n7 <= seed_n6;
  end

  // n8, n9: reciprocal, and numerators scaled by 2^(15 - k)
  assign msb_n7 = msb_pipe[4];
  assign msb_n8 = msb_pipe[5];
  assign q_wide = {q_n7, {MCH_ACQ_NUM_FRAC{1'b0}}};

  always @(posedge clk) begin
    prod2_n8 <= seed_n7 * err_n7;
    q_n8 <= q_wide >> {msb_n7[MCH_ACQ_SHIFT_W-1:3], 3'b000};
    for (index = 0; index < Parts; index = index + 1) begin
      part_n8[index] <= $signed(
          {part_pipe[6*Parts+index], {MCH_ACQ_NUM_FRAC{1'b0}}}
      ) >>> {msb_n7[MCH_ACQ_SHIFT_W-1:3], 3'b000};
      part_n9[index] <= part_n8[index] >>> msb_n8[2:0];
    end
    q_n9 <= q_n8 >> msb_n8[2:0];
    recip_n9 <= prod2_n8[MCH_ACQ_RECIP_W+:MCH_ACQ_RECIP_W];
  end

  // n10: limit the scaled numerators
  always @(posedge clk) begin
    q_n10 <= (|q_n9[QWideW-1:MCH_ACQ_NUM_W]) ? {MCH_ACQ_NUM_W{1'b1}} : q_n9[MCH_ACQ_NUM_W-1:0];
    for (index = 0; index < Parts; index = index + 1) begin
      if (part_n9[index] > $signed(
              {{(VWideW - MCH_ACQ_NUM_W + 1) {1'b0}}, {(MCH_ACQ_NUM_W - 1) {1'b1}}}
          )) begin
        part_n10[index] <= {1'b0, {(MCH_ACQ_NUM_W - 1) {1'b1}}};
      end else if (part_n9[index] < $signed(
              {{(VWideW - MCH_ACQ_NUM_W + 1) {1'b1}}, {(MCH_ACQ_NUM_W - 1) {1'b0}}}
          )) begin
        part_n10[index] <= {1'b1, {(MCH_ACQ_NUM_W - 1) {1'b0}}};
      end else begin
        part_n10[index] <= part_n9[index][MCH_ACQ_NUM_W-1:0];
      end
    end
    recip_n10 <= recip_n9;
  end

  // n11: final products
  always @(posedge clk) begin
    met_n11 <= q_n10 * {1'b0, recip_n10};
    for (index = 0; index < Parts; index = index + 1) begin
      lag_n11[index] <= part_n10[index] * $signed({1'b0, recip_n10});
    end
  end

  // n12: rounding and limits
  always @(posedge clk) begin
    if (zero_pipe[9]) begin
      met_n12 <= {MCH_MET_W{1'b0}};
    end else if (|met_n11[ProdW-1:MCH_ACQ_MET_FRAC+MCH_MET_W] ||
                 (&met_n11[MCH_ACQ_MET_FRAC+MCH_MET_W-1:MCH_ACQ_MET_FRAC-1])) begin
      met_n12 <= {MCH_MET_W{1'b1}};
    end else begin
      met_n12 <= met_round(met_n11[MCH_ACQ_MET_FRAC+MCH_MET_W-1:MCH_ACQ_MET_FRAC-1]);
    end
    for (index = 0; index < Parts; index = index + 1) begin
      if (zero_pipe[9]) begin
        lag_n12[index] <= {MCH_ACQ_LAG_PART_W{1'b0}};
      end else begin
        lag_n12[index] <= round_lag(lag_n11[index]);
      end
    end
  end

  // (p + 2^15) >> 16 from bits [33:15] of p, which are not all ones here
  function [MCH_MET_W-1:0] met_round;
    input [MCH_MET_W:0] upper;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MCH_MET_W:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded   = upper + 1'b1;
      met_round = rounded[MCH_MET_W:1];
    end
  endfunction

  // 2^18 - t, which fits 18 bits because t is within 2^10 of 2^17
  function [MCH_ACQ_MANT_W-1:0] newton_error;
    input [MCH_ACQ_MANT_W-1:0] scaled;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MCH_ACQ_MANT_W:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      difference   = {1'b1, {MCH_ACQ_MANT_W{1'b0}}} - {1'b0, scaled};
      newton_error = difference[MCH_ACQ_MANT_W-1:0];
    end
  endfunction

  // (v y + 2^17) >> 18, limited to 16 bits
  function [MCH_ACQ_LAG_PART_W-1:0] round_lag;
    input [ProdW-1:0] product;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ ProdW-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ProdW-19:0] shifted;
    begin
      rounded = product + (1 << 17);
      shifted = rounded[ProdW-1:18];
      if (!shifted[ProdW-19] && (|shifted[ProdW-19:MCH_ACQ_LAG_PART_W-1])) begin
        round_lag = {1'b0, {(MCH_ACQ_LAG_PART_W - 1) {1'b1}}};
      end else if (shifted[ProdW-19] && !(&shifted[ProdW-19:MCH_ACQ_LAG_PART_W-1])) begin
        round_lag = {1'b1, {(MCH_ACQ_LAG_PART_W - 1) {1'b0}}};
      end else begin
        round_lag = shifted[MCH_ACQ_LAG_PART_W-1:0];
      end
    end
  endfunction

  assign norm_out_valid  = valid_pipe[Depth-1];
  assign norm_out_first  = first_pipe[Depth-1];
  assign norm_out_time   = time_pipe[Depth-1];
  assign norm_out_metric = met_n12;

  genvar lag;
  generate
    for (lag = 0; lag < Lags; lag = lag + 1) begin : g_out
      assign norm_out_lags[lag*MCH_CPLX_W+:MCH_CPLX_W] = {lag_n12[2*lag+1], lag_n12[2*lag]};
    end
  endgenerate

endmodule
