// Normalisation of the coarse detector: approximate magnitudes of the three lags, their sum
// Q, and a reciprocal of den = 2 EH from a seed table and one Newton step. Q and the lag
// parts are scaled by the same power of two as den before the final products, so every
// multiplier stays within 18 x 18. A den of zero or below the energy floor, or an EF above
// 2.75 EH, gives a zero beat.
module mch_cdet_norm (
    clk,
    rst_n,
    norm_in_valid,
    norm_in_first,
    norm_in_time,
    norm_in_lags,
    norm_in_full,
    norm_in_half,
    norm_in_floor,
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
  localparam integer FadeW = MCH_ACQ_ACC_W + 2;

  // delays of the lag parts, the leading-one index and the zero flag, in stages
  localparam integer PartDelay = 7;
  localparam integer MsbDelay = 8;
  localparam integer MsbAtStage7 = 4;
  localparam integer MsbAtStage8 = 5;
  localparam integer ZeroAtStage12 = Depth - 3;

  // magnitude max(h, h - h/8 + l/2)
  localparam integer MagHighShift = 3;

  // shifts by a leading-one distance go in two steps: multiples of 8, then the rest
  localparam integer FineShiftW = 3;

  // a lag product carries 15 + 17 fraction bits, the normalised lag 14
  localparam integer LagShift = MCH_ACQ_NUM_FRAC + MCH_ACQ_RECIP_W - MCH_ACQ_LAG_FRAC;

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
  input wire [MCH_ACQ_FLOOR_W-1:0] norm_in_floor;
  output wire norm_out_valid;
  output wire norm_out_first;
  output wire [MCH_TIME_W-1:0] norm_out_time;
  output wire [MCH_MET_W-1:0] norm_out_metric;
  output wire [Lags*MCH_CPLX_W-1:0] norm_out_lags;

  reg [Depth-1:0] valid_q;
  reg [Depth-1:0] first_q;
  reg [MCH_TIME_W-1:0] time_q[0:Depth-1];

  // lag parts and their delays up to the shift
  reg signed [MCH_ACQ_ACC_W-1:0] part_q[0:PartDelay*Parts-1];
  reg [MCH_ACQ_ACC_W-1:0] abs_s1[0:Parts-1];
  reg [MCH_ACQ_ACC_W-1:0] den_s1;
  reg [MCH_ACQ_ACC_W-1:0] high_s2[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] low_s2[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] den_s2;
  reg [MCH_ACQ_SHIFT_W-1:0] msb_s2;
  reg [MagW-1:0] sub_s3[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] half_low_s3[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] high_s3[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] den_s3;
  reg [MagW-1:0] sum_s4[0:Lags-1];
  reg [MCH_ACQ_ACC_W-1:0] high_s4[0:Lags-1];
  // Only the kept upper bits of the shifted den and of the products are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_ACC_W-1:0] den_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MagW-1:0] mag_s5[0:Lags-1];
  reg [MCH_ACQ_MANT_W-1:0] mant_s5;
  reg [MCH_ACQ_RECIP_W-1:0] seed_s5;
  reg [QW-1:0] q01_s6;
  reg [MagW-1:0] mag2_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_MANT_W+MCH_ACQ_RECIP_W-1:0] prod1_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_ACQ_RECIP_W-1:0] seed_s6;
  reg [QW-1:0] q_s7;
  reg [MCH_ACQ_MANT_W-1:0] err_s7;
  reg [MCH_ACQ_RECIP_W-1:0] seed_s7;
  reg [QWideW-1:0] q_s8;
  reg signed [VWideW-1:0] part_s8[0:Parts-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_ACQ_RECIP_W+MCH_ACQ_MANT_W-1:0] prod2_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [QWideW-1:0] q_s9;
  reg signed [VWideW-1:0] part_s9[0:Parts-1];
  reg [MCH_ACQ_RECIP_W-1:0] recip_s9;
  reg [MCH_ACQ_NUM_W-1:0] q_s10;
  reg signed [MCH_ACQ_NUM_W-1:0] part_s10[0:Parts-1];
  reg [MCH_ACQ_RECIP_W-1:0] recip_s10;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ProdW-1:0] met_s11;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ProdW-1:0] lag_s11[0:Parts-1];
  reg [MCH_MET_W-1:0] met_s12;
  reg signed [MCH_ACQ_LAG_PART_W-1:0] lag_s12[0:Parts-1];
  reg [MCH_ACQ_SHIFT_W-1:0] msb_q[0:MsbDelay-1];
  reg [Depth-3:0] zero_q;
  reg [MCH_ACQ_FLOOR_W-1:0] floor_q;
  reg [FadeW-1:0] fade_limit_s1;
  reg [MCH_ACQ_ACC_W-1:0] full_s1;

  wire [MCH_ACQ_ACC_W-1:0] den_twice_half;
  wire [MCH_ACQ_SHIFT_W-1:0] msb_index;
  wire [MCH_ACQ_RECIP_W-1:0] seed_lookup;
  // Each shift stage takes either the coarse or the fine bits of its amount.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_ACQ_SHIFT_W-1:0] norm_shift_s2;
  wire [MCH_ACQ_SHIFT_W-1:0] norm_shift_s3;
  wire [MCH_ACQ_SHIFT_W-1:0] msb_s7;
  wire [MCH_ACQ_SHIFT_W-1:0] msb_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QWideW-1:0] q_wide;

  integer index;
  integer stage;

  // sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {Depth{1'b0}};
      first_q <= {Depth{1'b0}};
    end else begin
      valid_q <= {valid_q[Depth-2:0], norm_in_valid};
      first_q <= {first_q[Depth-2:0], norm_in_valid & norm_in_first};
    end
  end

  always @(posedge clk) begin
    time_q[0] <= norm_in_time;
    for (stage = 1; stage < Depth; stage = stage + 1) begin
      time_q[stage] <= time_q[stage-1];
    end
  end

  // stage 1: absolute values, denominator and fade limit
  assign den_twice_half = {norm_in_half[MCH_ACQ_ACC_W-2:0], 1'b0};

  always @(posedge clk) begin
    for (index = 0; index < Parts; index = index + 1) begin
      abs_s1[index] <= norm_in_lags[index*MCH_ACQ_ACC_W+MCH_ACQ_ACC_W-1] ?
                       (~norm_in_lags[index*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W] + 1'b1) :
                       norm_in_lags[index*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W];
      part_q[index] <= norm_in_lags[index*MCH_ACQ_ACC_W+:MCH_ACQ_ACC_W];
    end
    den_s1 <= den_twice_half;
  end

  // Past a burst's end EH falls well before EF, and Q over 2 EH could rise into a false peak,
  // so a beat whose EF exceeds 2 EH + EH/2 + EH/4 is zeroed like one below the floor.
  always @(posedge clk) begin
    fade_limit_s1 <= {2'b00, den_twice_half} +
        {3'b000, norm_in_half[MCH_ACQ_ACC_W-1:1]} +
        {4'b0000, norm_in_half[MCH_ACQ_ACC_W-1:2]};
    full_s1 <= norm_in_full;
  end

  // part delays, stages 2 to 7
  always @(posedge clk) begin
    for (stage = 1; stage < PartDelay; stage = stage + 1) begin
      for (index = 0; index < Parts; index = index + 1) begin
        part_q[stage*Parts+index] <= part_q[(stage-1)*Parts+index];
      end
    end
  end

  // stage 2: high, low and leading one
  mch_acq_msb #(
      .WIDTH  (MCH_ACQ_ACC_W),
      .INDEX_W(MCH_ACQ_SHIFT_W)
  ) u_msb (
      .msb_value(den_s1),
      .msb_index(msb_index)
  );

  always @(posedge clk) begin
    for (index = 0; index < Lags; index = index + 1) begin
      high_s2[index] <= (abs_s1[2*index] > abs_s1[2*index+1]) ? abs_s1[2*index] : abs_s1[2*index+1];
      low_s2[index] <= (abs_s1[2*index] > abs_s1[2*index+1]) ? abs_s1[2*index+1] : abs_s1[2*index];
    end
    den_s2 <= den_s1;
    msb_s2 <= msb_index;
  end

  // The floor of a new arming applies from its first beat on, so beats of the previous
  // configuration still in the pipeline keep the old one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q <= {MCH_ACQ_FLOOR_W{1'b0}};
    end else if (norm_in_valid && norm_in_first) begin
      floor_q <= norm_in_floor;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= {(Depth - 2) {1'b0}};
    end else begin
      zero_q <= {
        zero_q[Depth-4:0],
        (den_s1 == {MCH_ACQ_ACC_W{1'b0}}) ||
            (den_s1 < {{(MCH_ACQ_ACC_W - MCH_ACQ_FLOOR_W) {1'b0}}, floor_q}) ||
            ({2'b00, full_s1} > fade_limit_s1)
      };
    end
  end

  // stages 3 and 4: magnitude terms and mantissa of den
  assign norm_shift_s2 = MCH_ACQ_MSB_TOP - msb_s2;

  always @(posedge clk) begin
    for (index = 0; index < Lags; index = index + 1) begin
      sub_s3[index] <= {1'b0, high_s2[index]} -
          {{(MagHighShift + 1) {1'b0}}, high_s2[index][MCH_ACQ_ACC_W-1:MagHighShift]};
      half_low_s3[index] <= {1'b0, low_s2[index][MCH_ACQ_ACC_W-1:1]};
      high_s3[index] <= high_s2[index];
      sum_s4[index] <= sub_s3[index] + {1'b0, half_low_s3[index]};
      high_s4[index] <= high_s3[index];
    end
    den_s3   <= den_s2 << {norm_shift_s2[MCH_ACQ_SHIFT_W-1:FineShiftW], {FineShiftW{1'b0}}};
    msb_q[0] <= msb_s2;
    for (stage = 1; stage < MsbDelay; stage = stage + 1) begin
      msb_q[stage] <= msb_q[stage-1];
    end
    den_s4 <= den_s3 << norm_shift_s3[FineShiftW-1:0];
  end

  assign norm_shift_s3 = MCH_ACQ_MSB_TOP - msb_q[0];

  // stage 5: magnitudes and seed
  mch_cdet_recip u_recip (
      .recip_index(den_s4[MCH_ACQ_ACC_W-2-:MCH_ACQ_RECIP_IDX_W]),
      .recip_seed (seed_lookup)
  );

  always @(posedge clk) begin
    for (index = 0; index < Lags; index = index + 1) begin
      mag_s5[index] <= (sum_s4[index] > {1'b0, high_s4[index]}) ? sum_s4[index] :
                       {1'b0, high_s4[index]};
    end
    mant_s5 <= den_s4[MCH_ACQ_ACC_W-1-:MCH_ACQ_MANT_W];
    seed_s5 <= seed_lookup;
  end

  // stages 6 and 7: Q and the Newton error term
  always @(posedge clk) begin
    q01_s6 <= {2'b00, mag_s5[0]} + {2'b00, mag_s5[1]};
    mag2_s6 <= mag_s5[2];
    prod1_s6 <= mant_s5 * seed_s5;
    seed_s6 <= seed_s5;
    q_s7 <= q01_s6 + {2'b00, mag2_s6};
    err_s7 <= newton_error(prod1_s6[MCH_ACQ_RECIP_W+:MCH_ACQ_MANT_W]);
    seed_s7 <= seed_s6;
  end

  // stages 8 and 9: reciprocal, and numerators scaled by 2^(15 - k)
  assign msb_s7 = msb_q[MsbAtStage7];
  assign msb_s8 = msb_q[MsbAtStage8];
  assign q_wide = {q_s7, {MCH_ACQ_NUM_FRAC{1'b0}}};

  always @(posedge clk) begin
    prod2_s8 <= seed_s7 * err_s7;
    q_s8 <= q_wide >> {msb_s7[MCH_ACQ_SHIFT_W-1:FineShiftW], {FineShiftW{1'b0}}};
    for (index = 0; index < Parts; index = index + 1) begin
      part_s8[index] <= $signed(
          {part_q[(PartDelay-1)*Parts+index], {MCH_ACQ_NUM_FRAC{1'b0}}}
      ) >>> {msb_s7[MCH_ACQ_SHIFT_W-1:FineShiftW], {FineShiftW{1'b0}}};
      part_s9[index] <= part_s8[index] >>> msb_s8[FineShiftW-1:0];
    end
    q_s9 <= q_s8 >> msb_s8[FineShiftW-1:0];
    recip_s9 <= prod2_s8[MCH_ACQ_RECIP_W+:MCH_ACQ_RECIP_W];
  end

  // stage 10: limit the scaled numerators
  always @(posedge clk) begin
    q_s10 <= (|q_s9[QWideW-1:MCH_ACQ_NUM_W]) ? {MCH_ACQ_NUM_W{1'b1}} : q_s9[MCH_ACQ_NUM_W-1:0];
    for (index = 0; index < Parts; index = index + 1) begin
      if (part_s9[index] > $signed(
              {{(VWideW - MCH_ACQ_NUM_W + 1) {1'b0}}, {(MCH_ACQ_NUM_W - 1) {1'b1}}}
          )) begin
        part_s10[index] <= {1'b0, {(MCH_ACQ_NUM_W - 1) {1'b1}}};
      end else if (part_s9[index] < $signed(
              {{(VWideW - MCH_ACQ_NUM_W + 1) {1'b1}}, {(MCH_ACQ_NUM_W - 1) {1'b0}}}
          )) begin
        part_s10[index] <= {1'b1, {(MCH_ACQ_NUM_W - 1) {1'b0}}};
      end else begin
        part_s10[index] <= part_s9[index][MCH_ACQ_NUM_W-1:0];
      end
    end
    recip_s10 <= recip_s9;
  end

  // stage 11: final products
  always @(posedge clk) begin
    met_s11 <= q_s10 * {1'b0, recip_s10};
    for (index = 0; index < Parts; index = index + 1) begin
      lag_s11[index] <= part_s10[index] * $signed({1'b0, recip_s10});
    end
  end

  // stage 12: rounding and limits
  always @(posedge clk) begin
    if (zero_q[ZeroAtStage12]) begin
      met_s12 <= {MCH_MET_W{1'b0}};
    end else if (|met_s11[ProdW-1:MCH_ACQ_MET_FRAC+MCH_MET_W] ||
                 (&met_s11[MCH_ACQ_MET_FRAC+MCH_MET_W-1:MCH_ACQ_MET_FRAC-1])) begin
      met_s12 <= {MCH_MET_W{1'b1}};
    end else begin
      met_s12 <= met_round(met_s11[MCH_ACQ_MET_FRAC+MCH_MET_W-1:MCH_ACQ_MET_FRAC-1]);
    end
    for (index = 0; index < Parts; index = index + 1) begin
      if (zero_q[ZeroAtStage12]) begin
        lag_s12[index] <= {MCH_ACQ_LAG_PART_W{1'b0}};
      end else begin
        lag_s12[index] <= round_lag(lag_s11[index]);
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
    reg [ProdW-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ProdW-LagShift-1:0] shifted;
    begin
      rounded = product + (1 << (LagShift - 1));
      shifted = rounded[ProdW-1:LagShift];
      if (!shifted[ProdW-LagShift-1] && (|shifted[ProdW-LagShift-1:MCH_ACQ_LAG_PART_W-1])) begin
        round_lag = {1'b0, {(MCH_ACQ_LAG_PART_W - 1) {1'b1}}};
      end else if (shifted[ProdW-LagShift-1] &&
                   !(&shifted[ProdW-LagShift-1:MCH_ACQ_LAG_PART_W-1])) begin
        round_lag = {1'b1, {(MCH_ACQ_LAG_PART_W - 1) {1'b0}}};
      end else begin
        round_lag = shifted[MCH_ACQ_LAG_PART_W-1:0];
      end
    end
  endfunction

  assign norm_out_valid  = valid_q[Depth-1];
  assign norm_out_first  = first_q[Depth-1];
  assign norm_out_time   = time_q[Depth-1];
  assign norm_out_metric = met_s12;

  genvar lag;
  generate
    for (lag = 0; lag < Lags; lag = lag + 1) begin : g_out
      assign norm_out_lags[lag*MCH_CPLX_W+:MCH_CPLX_W] = {lag_s12[2*lag+1], lag_s12[2*lag]};
    end
  endgenerate

endmodule
