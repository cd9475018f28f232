// Twiddle multiplier after the second stage of radix-2^2 pair PAIR, four chains in lockstep.
// The exponent n3*(b1 + 2*b2) comes from the position bits of the sample. It is folded
// into the first octant, looked up, given its quadrant signs, and applied with rounded,
// saturated 18x18 products. Every step is registered, and the data waits alongside.
// Each product is formed over two steps: half products of the data's upper and lower
// nine bits first, then their shifted sum inside the rounded sum.
module mch_fft_twiddle (
    clk,
    rst_n,
    tw_step,
    tw_in_valid,
    tw_in_first,
    tw_in_pos,
    tw_in_data,
    tw_out_valid,
    tw_out_first,
    tw_out_pos,
    tw_out_data
);

  parameter integer PAIR = 0;

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_FFT_ICPLX_W;
  localparam integer B1_BIT = MCH_FFT_STAGES - 1 - 2 * PAIR;
  localparam integer B2_BIT = MCH_FFT_STAGES - 2 - 2 * PAIR;
  localparam integer N3_W = MCH_FFT_STAGES - 2 - 2 * PAIR;
  localparam integer EXP_SHIFT = 2 * PAIR;
  localparam integer PROD_W = 2 * MCH_FFT_TW_W;
  localparam integer ACC_W = PROD_W + 2;
  localparam integer SPLIT = MCH_FFT_INT_W / 2;
  localparam integer HI_W = MCH_FFT_INT_W - SPLIT + MCH_FFT_TW_W;
  localparam integer LO_W = SPLIT + 1 + MCH_FFT_TW_W;
  localparam integer DELAY = 4;
  localparam [MCH_FFT_TW_ROM_AW-1:0] OCTANT = 512;
  localparam signed [ACC_W-1:0] ROUND = 1 <<< (MCH_FFT_TW_FRAC - 1);
  localparam signed [ACC_W-MCH_FFT_TW_FRAC-1:0] SAT_MAX = (1 << (MCH_FFT_INT_W - 1)) - 1;
  localparam signed [ACC_W-MCH_FFT_TW_FRAC-1:0] SAT_MIN = -(1 << (MCH_FFT_INT_W - 1));

  input wire clk;
  input wire rst_n;
  input wire tw_step;
  input wire tw_in_valid;
  input wire tw_in_first;
  input wire [MCH_FFT_POS_W-1:0] tw_in_pos;
  input wire [DATA_W-1:0] tw_in_data;
  output wire tw_out_valid;
  output wire tw_out_first;
  output wire [MCH_FFT_POS_W-1:0] tw_out_pos;
  output reg [DATA_W-1:0] tw_out_data;

  // saturate a shifted sum to the internal width
  function [MCH_FFT_INT_W-1:0] sat_int;
    input signed [ACC_W-MCH_FFT_TW_FRAC-1:0] value;
    begin
      if (value > SAT_MAX) begin
        sat_int = SAT_MAX[MCH_FFT_INT_W-1:0];
      end else if (value < SAT_MIN) begin
        sat_int = SAT_MIN[MCH_FFT_INT_W-1:0];
      end else begin
        sat_int = value[MCH_FFT_INT_W-1:0];
      end
    end
  endfunction

  // upper half product, sign extended and shifted to its weight in the sum
  function signed [ACC_W-1:0] widen_hi;
    input signed [HI_W-1:0] value;
    begin
      widen_hi = {{(ACC_W - HI_W - SPLIT) {value[HI_W-1]}}, value, {SPLIT{1'b0}}};
    end
  endfunction

  // lower half product, sign extended
  function signed [ACC_W-1:0] widen_lo;
    input signed [LO_W-1:0] value;
    begin
      widen_lo = {{(ACC_W - LO_W) {value[LO_W-1]}}, value};
    end
  endfunction

  // control pipeline
  reg [MCH_FFT_TW_LAT-1:0] valid_q;
  reg [MCH_FFT_TW_LAT-1:0] first_q;
  reg [MCH_FFT_POS_W-1:0] pos_q[0:MCH_FFT_TW_LAT-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {MCH_FFT_TW_LAT{1'b0}};
      first_q <= {MCH_FFT_TW_LAT{1'b0}};
    end else if (tw_step) begin
      valid_q <= {valid_q[MCH_FFT_TW_LAT-2:0], tw_in_valid};
      first_q <= {first_q[MCH_FFT_TW_LAT-2:0], tw_in_first};
    end
  end

  always @(posedge clk) begin
    if (tw_step) begin
      pos_q[0] <= tw_in_pos;
      for (i = 1; i < MCH_FFT_TW_LAT; i = i + 1) begin
        pos_q[i] <= pos_q[i-1];
      end
    end
  end

  assign tw_out_valid = valid_q[MCH_FFT_TW_LAT-1];
  assign tw_out_first = first_q[MCH_FFT_TW_LAT-1];
  assign tw_out_pos   = pos_q[MCH_FFT_TW_LAT-1];

  // exponent over 4,096
  wire b1;
  wire b2;
  wire [MCH_FFT_TW_EXP_W-1:0] n3;
  reg [MCH_FFT_TW_EXP_W-1:0] exp_n3;
  reg [MCH_FFT_TW_EXP_W-1:0] exp_q;

  assign b1 = tw_in_pos[B1_BIT];
  assign b2 = tw_in_pos[B2_BIT];
  assign n3 = {{(MCH_FFT_TW_EXP_W - N3_W) {1'b0}}, tw_in_pos[N3_W-1:0]};

  always @(*) begin
    case ({
      b2, b1
    })
      2'b01:   exp_n3 = n3;
      2'b10:   exp_n3 = n3 << 1;
      2'b11:   exp_n3 = n3 + (n3 << 1);
      default: exp_n3 = {MCH_FFT_TW_EXP_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (tw_step) begin
      exp_q <= exp_n3 << EXP_SHIFT;
    end
  end

  // octant fold
  wire [1:0] exp_quadrant;
  wire [MCH_FFT_TW_ROM_AW-1:0] exp_rest;
  wire [MCH_FFT_TW_ROM_AW-1:0] exp_mirror;
  reg [MCH_FFT_TW_ROM_AW-1:0] rom_addr_q;
  reg swap_q;
  reg [1:0] quadrant_q;

  assign exp_quadrant = exp_q[MCH_FFT_TW_EXP_W-1:MCH_FFT_TW_EXP_W-2];
  assign exp_rest = exp_q[MCH_FFT_TW_ROM_AW-1:0];
  assign exp_mirror = {MCH_FFT_TW_ROM_AW{1'b0}} - exp_rest;

  always @(posedge clk) begin
    if (tw_step) begin
      swap_q <= exp_rest > OCTANT;
      rom_addr_q <= (exp_rest > OCTANT) ? exp_mirror : exp_rest;
      quadrant_q <= exp_quadrant;
    end
  end

  // table lookup
  wire [MCH_FFT_TW_ROM_DW-1:0] rom_cos;
  wire [MCH_FFT_TW_ROM_DW-1:0] rom_sin;
  reg [MCH_FFT_TW_ROM_DW-1:0] cos_q;
  reg [MCH_FFT_TW_ROM_DW-1:0] sin_q;
  reg swap_rom_q;
  reg [1:0] quadrant_rom_q;

  mch_trig_rom u_rom (
      .rom_addr(rom_addr_q),
      .rom_cos (rom_cos),
      .rom_sin (rom_sin)
  );

  always @(posedge clk) begin
    if (tw_step) begin
      cos_q <= rom_cos;
      sin_q <= rom_sin;
      swap_rom_q <= swap_q;
      quadrant_rom_q <= quadrant_q;
    end
  end

  // quadrant signs: W = (c, -s), (-s, -c), (-c, s), (s, c)
  wire signed [MCH_FFT_TW_W-1:0] octant_c;
  wire signed [MCH_FFT_TW_W-1:0] octant_s;
  reg signed  [MCH_FFT_TW_W-1:0] tw_re;
  reg signed  [MCH_FFT_TW_W-1:0] tw_im;

  assign octant_c = {1'b0, swap_rom_q ? sin_q : cos_q};
  assign octant_s = {1'b0, swap_rom_q ? cos_q : sin_q};

  always @(*) begin
    case (quadrant_rom_q)
      2'd0: begin
        tw_re = octant_c;
        tw_im = -octant_s;
      end
      2'd1: begin
        tw_re = -octant_s;
        tw_im = -octant_c;
      end
      2'd2: begin
        tw_re = -octant_c;
        tw_im = octant_s;
      end
      default: begin
        tw_re = octant_s;
        tw_im = octant_c;
      end
    endcase
  end

  // data waits for the twiddle
  reg [DATA_W-1:0] data_q[0:DELAY-1];

  always @(posedge clk) begin
    if (tw_step) begin
      data_q[0] <= tw_in_data;
      for (i = 1; i < DELAY; i = i + 1) begin
        data_q[i] <= data_q[i-1];
      end
    end
  end

  // half products, rounded sums, saturation
  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      // Every chain registers its own copy of the twiddle, so that no register drives the
      // multipliers of all four chains. Synthesis must keep the copies apart.
      (* keep = "true" *) reg signed [MCH_FFT_TW_W-1:0] tw_re_q;
      (* keep = "true" *) reg signed [MCH_FFT_TW_W-1:0] tw_im_q;
      wire signed [MCH_FFT_INT_W-SPLIT-1:0] re_hi;
      wire signed [MCH_FFT_INT_W-SPLIT-1:0] im_hi;
      wire signed [SPLIT:0] re_lo;
      wire signed [SPLIT:0] im_lo;
      reg signed [HI_W-1:0] rr_hi_q;
      reg signed [HI_W-1:0] ii_hi_q;
      reg signed [HI_W-1:0] ri_hi_q;
      reg signed [HI_W-1:0] ir_hi_q;
      reg signed [LO_W-1:0] rr_lo_q;
      reg signed [LO_W-1:0] ii_lo_q;
      reg signed [LO_W-1:0] ri_lo_q;
      reg signed [LO_W-1:0] ir_lo_q;
      // the fraction bits fall away in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [ACC_W-1:0] acc_re_q;
      reg signed [ACC_W-1:0] acc_im_q;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] prod_rr;
      wire signed [ACC_W-1:0] prod_ii;
      wire signed [ACC_W-1:0] prod_ri;
      wire signed [ACC_W-1:0] prod_ir;
      wire signed [ACC_W-MCH_FFT_TW_FRAC-1:0] shift_re;
      wire signed [ACC_W-MCH_FFT_TW_FRAC-1:0] shift_im;

      always @(posedge clk) begin
        if (tw_step) begin
          tw_re_q <= tw_re;
          tw_im_q <= tw_im;
        end
      end

      // a = hi * 2^SPLIT + lo, with the lower half unsigned
      assign re_hi = $signed(data_q[DELAY-1][c*MCH_FFT_ICPLX_W+SPLIT+:MCH_FFT_INT_W-SPLIT]);
      assign im_hi = $signed(
          data_q[DELAY-1][c*MCH_FFT_ICPLX_W+MCH_FFT_INT_W+SPLIT+:MCH_FFT_INT_W-SPLIT]
      );
      assign re_lo = {1'b0, data_q[DELAY-1][c*MCH_FFT_ICPLX_W+:SPLIT]};
      assign im_lo = {1'b0, data_q[DELAY-1][c*MCH_FFT_ICPLX_W+MCH_FFT_INT_W+:SPLIT]};

      always @(posedge clk) begin
        if (tw_step) begin
          rr_hi_q <= re_hi * tw_re_q;
          ii_hi_q <= im_hi * tw_im_q;
          ri_hi_q <= re_hi * tw_im_q;
          ir_hi_q <= im_hi * tw_re_q;
          rr_lo_q <= re_lo * tw_re_q;
          ii_lo_q <= im_lo * tw_im_q;
          ri_lo_q <= re_lo * tw_im_q;
          ir_lo_q <= im_lo * tw_re_q;
          acc_re_q <= prod_rr - prod_ii + ROUND;
          acc_im_q <= prod_ri + prod_ir + ROUND;
          tw_out_data[c*MCH_FFT_ICPLX_W+:MCH_FFT_ICPLX_W] <= {sat_int(shift_im), sat_int(shift_re)};
        end
      end

      // full products, summed with the rounding constant in one step
      assign prod_rr  = widen_hi(rr_hi_q) + widen_lo(rr_lo_q);
      assign prod_ii  = widen_hi(ii_hi_q) + widen_lo(ii_lo_q);
      assign prod_ri  = widen_hi(ri_hi_q) + widen_lo(ri_lo_q);
      assign prod_ir  = widen_hi(ir_hi_q) + widen_lo(ir_lo_q);

      assign shift_re = acc_re_q[ACC_W-1:MCH_FFT_TW_FRAC];
      assign shift_im = acc_im_q[ACC_W-1:MCH_FFT_TW_FRAC];
    end
  endgenerate

endmodule
