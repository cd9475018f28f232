// Pilot sums of tracking: each walked pilot's rotated bins are multiplied by the conjugate
// snapshot of H, chain by chain, and the enabled chains are summed. The term is added with the
// pilot's PN sign into the sum of its half band, and the first beat of a symbol clears both sums.
module mch_track_sum (
    clk,
    sum_z_s11,
    sum_h_s11,
    sum_mask_s11,
    sum_add_s14,
    sum_start_s14,
    sum_negate_s14,
    sum_lower_s14,
    sum_lo_r,
    sum_lo_i,
    sum_hi_r,
    sum_hi_i
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer CHAIN_TERM_W = MCH_TRK_PROD_W - 4;
  localparam integer ZSUM_W = CHAIN_TERM_W + 2;

  input wire clk;
  input wire [DATA_W-1:0] sum_z_s11;
  input wire [DATA_W-1:0] sum_h_s11;
  input wire [MCH_CHAINS-1:0] sum_mask_s11;
  input wire sum_add_s14;
  input wire sum_start_s14;
  input wire sum_negate_s14;
  input wire sum_lower_s14;
  output reg signed [MCH_TRK_ACC_W-1:0] sum_lo_r;
  output reg signed [MCH_TRK_ACC_W-1:0] sum_lo_i;
  output reg signed [MCH_TRK_ACC_W-1:0] sum_hi_r;
  output reg signed [MCH_TRK_ACC_W-1:0] sum_hi_i;

  // pilot term: sign * sum over chains of floor(Z conj(H) / 16)
  reg signed [2*MCH_CHAINS*ZSUM_W-1:0] term_s13;
  reg signed [ZSUM_W-1:0] zr_s14;
  reg signed [ZSUM_W-1:0] zi_s14;
  wire signed [ZSUM_W-1:0] zr_sum;
  wire signed [ZSUM_W-1:0] zi_sum;

  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      reg signed [2*MCH_FFT_W-1:0] zrhr;
      reg signed [2*MCH_FFT_W-1:0] zqhq;
      reg signed [2*MCH_FFT_W-1:0] zqhr;
      reg signed [2*MCH_FFT_W-1:0] zrhq;
      reg enable_s12;
      wire signed [MCH_FFT_W-1:0] zr;
      wire signed [MCH_FFT_W-1:0] zq;
      wire signed [MCH_FFT_W-1:0] hr;
      wire signed [MCH_FFT_W-1:0] hq;
      wire signed [MCH_TRK_PROD_W-1:0] re_full;
      wire signed [MCH_TRK_PROD_W-1:0] im_full;

      assign zr = sum_z_s11[c*MCH_CPLX_W+:MCH_FFT_W];
      assign zq = sum_z_s11[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];
      assign hr = sum_h_s11[c*MCH_CPLX_W+:MCH_FFT_W];
      assign hq = sum_h_s11[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];

      always @(posedge clk) begin
        zrhr <= zr * hr;
        zqhq <= zq * hq;
        zqhr <= zq * hr;
        zrhq <= zr * hq;
        enable_s12 <= sum_mask_s11[c];
      end

      assign re_full = {zrhr[2*MCH_FFT_W-1], zrhr} + {zqhq[2*MCH_FFT_W-1], zqhq};
      assign im_full = {zqhr[2*MCH_FFT_W-1], zqhr} - {zrhq[2*MCH_FFT_W-1], zrhq};

      always @(posedge clk) begin
        term_s13[2*c*ZSUM_W+:ZSUM_W] <= chain_term(re_full, enable_s12);
        term_s13[(2*c+1)*ZSUM_W+:ZSUM_W] <= chain_term(im_full, enable_s12);
      end
    end
  endgenerate

  // chain term after the shift, masked
  function signed [ZSUM_W-1:0] chain_term;
    input signed [MCH_TRK_PROD_W-1:0] value;
    input enable;
    begin
      chain_term = enable ? {{2{value[MCH_TRK_PROD_W-1]}}, value[MCH_TRK_PROD_W-1:4]} :
          {ZSUM_W{1'b0}};
    end
  endfunction

  // Two carry-save layers reduce the four chain terms to two words, so the stage holds one
  // carry chain. The sum is exact modulo 2^ZSUM_W, which no pilot term reaches.
  function [ZSUM_W-1:0] sum4;
    input [ZSUM_W-1:0] a;
    input [ZSUM_W-1:0] b;
    input [ZSUM_W-1:0] e;
    input [ZSUM_W-1:0] f;
    reg [ZSUM_W-1:0] save1;
    reg [ZSUM_W-1:0] carry1;
    reg [ZSUM_W-1:0] save2;
    reg [ZSUM_W-1:0] carry2;
    begin
      save1 = a ^ b ^ e;
      carry1 = {
        (a[ZSUM_W-2:0] & b[ZSUM_W-2:0]) | (a[ZSUM_W-2:0] & e[ZSUM_W-2:0]) |
          (b[ZSUM_W-2:0] & e[ZSUM_W-2:0]),
        1'b0
      };
      save2 = save1 ^ carry1 ^ f;
      carry2 = {
        (save1[ZSUM_W-2:0] & carry1[ZSUM_W-2:0]) | (save1[ZSUM_W-2:0] & f[ZSUM_W-2:0]) |
          (carry1[ZSUM_W-2:0] & f[ZSUM_W-2:0]),
        1'b0
      };
      sum4 = save2 + carry2;
    end
  endfunction

  assign zr_sum = sum4(
      term_s13[0*ZSUM_W+:ZSUM_W],
      term_s13[2*ZSUM_W+:ZSUM_W],
      term_s13[4*ZSUM_W+:ZSUM_W],
      term_s13[6*ZSUM_W+:ZSUM_W]
  );
  assign zi_sum = sum4(
      term_s13[1*ZSUM_W+:ZSUM_W],
      term_s13[3*ZSUM_W+:ZSUM_W],
      term_s13[5*ZSUM_W+:ZSUM_W],
      term_s13[7*ZSUM_W+:ZSUM_W]
  );

  always @(posedge clk) begin
    zr_s14 <= zr_sum;
    zi_s14 <= zi_sum;
  end

  // half-band sums
  wire signed [MCH_TRK_ACC_W-1:0] zr_wide;
  wire signed [MCH_TRK_ACC_W-1:0] zi_wide;
  wire [MCH_TRK_ACC_W-1:0] negate_mask;
  wire [MCH_TRK_ACC_W-1:0] negate_carry;
  wire hit_lo_s14;
  wire hit_hi_s14;
  wire [MCH_TRK_ACC_W-1:0] addend_r;
  wire [MCH_TRK_ACC_W-1:0] addend_i;
  wire [MCH_TRK_ACC_W-1:0] base_lo_r;
  wire [MCH_TRK_ACC_W-1:0] base_lo_i;
  wire [MCH_TRK_ACC_W-1:0] base_hi_r;
  wire [MCH_TRK_ACC_W-1:0] base_hi_i;

  assign zr_wide = {{(MCH_TRK_ACC_W - ZSUM_W) {zr_s14[ZSUM_W-1]}}, zr_s14};
  assign zi_wide = {{(MCH_TRK_ACC_W - ZSUM_W) {zi_s14[ZSUM_W-1]}}, zi_s14};

  // The PN sign is applied as an inversion and a carry-in of the accumulating add, which keeps
  // the negation out of the chain sum's stage.
  assign negate_mask = {MCH_TRK_ACC_W{sum_negate_s14}};
  assign negate_carry = {{(MCH_TRK_ACC_W - 1) {1'b0}}, sum_negate_s14};
  assign addend_r = zr_wide ^ negate_mask;
  assign addend_i = zi_wide ^ negate_mask;
  assign hit_lo_s14 = sum_add_s14 & sum_lower_s14;
  assign hit_hi_s14 = sum_add_s14 & ~sum_lower_s14;
  assign base_lo_r = sum_start_s14 ? {MCH_TRK_ACC_W{1'b0}} : sum_lo_r;
  assign base_lo_i = sum_start_s14 ? {MCH_TRK_ACC_W{1'b0}} : sum_lo_i;
  assign base_hi_r = sum_start_s14 ? {MCH_TRK_ACC_W{1'b0}} : sum_hi_r;
  assign base_hi_i = sum_start_s14 ? {MCH_TRK_ACC_W{1'b0}} : sum_hi_i;

  always @(posedge clk) begin
    if (hit_lo_s14) begin
      sum_lo_r <= base_lo_r + addend_r + negate_carry;
      sum_lo_i <= base_lo_i + addend_i + negate_carry;
    end else if (sum_start_s14) begin
      sum_lo_r <= {MCH_TRK_ACC_W{1'b0}};
      sum_lo_i <= {MCH_TRK_ACC_W{1'b0}};
    end
    if (hit_hi_s14) begin
      sum_hi_r <= base_hi_r + addend_r + negate_carry;
      sum_hi_i <= base_hi_i + addend_i + negate_carry;
    end else if (sum_start_s14) begin
      sum_hi_r <= {MCH_TRK_ACC_W{1'b0}};
      sum_hi_i <= {MCH_TRK_ACC_W{1'b0}};
    end
  end

endmodule
