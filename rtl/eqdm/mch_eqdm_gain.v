// LLR gain from the post-combining SINR, LLR_SCALE and 1/Kmod as a 17-bit mantissa and a shift.
module mch_eqdm_gain (
    clk,
    gain_sinr,
    gain_lmax,
    gain_scale,
    gain_mod,
    gain_mant,
    gain_shift
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire [MCH_EQ_SUM_W-2:0] gain_sinr;
  input wire [MCH_EQ_LZ_W-1:0] gain_lmax;
  input wire [MCH_EQ_SCALE_W-1:0] gain_scale;
  input wire [1:0] gain_mod;
  output reg [MCH_EQ_GAIN_W-1:0] gain_mant;
  output reg signed [MCH_EQ_EXP_W-1:0] gain_shift;

  localparam integer WIDE_W = 40;
  localparam integer PROD_W = MCH_EQ_GAIN_W + MCH_EQ_SCALE_W;
  localparam integer LEN_W = 6;

  function [LEN_W-1:0] excess;
    input [WIDE_W-1:0] value;
    integer i;
    begin
      excess = {LEN_W{1'b0}};
      for (i = MCH_EQ_GAIN_W; i < WIDE_W; i = i + 1) begin
        if (value[i]) begin
          excess = i[LEN_W-1:0] + 1'b1 - MCH_EQ_GAIN_W[LEN_W-1:0];
        end
      end
    end
  endfunction

  reg [15:0] inv_k;
  wire [LEN_W-1:0] eg_s0;
  wire [WIDE_W-1:0] sinr_wide;
  reg [LEN_W-1:0] eg_s1;
  reg [MCH_EQ_GAIN_W-1:0] g1_s1;
  reg [MCH_EQ_SCALE_W-1:0] scale_s1;
  reg [15:0] inv_k_s1;
  reg [MCH_EQ_LZ_W-1:0] lmax_s1;
  reg [PROD_W-1:0] w1_s2;
  reg [LEN_W-1:0] eg_s2;
  reg [15:0] inv_k_s2;
  reg [MCH_EQ_LZ_W-1:0] lmax_s2;
  wire [LEN_W-1:0] e1_s2;
  reg [MCH_EQ_GAIN_W-1:0] g2_s3;
  reg [LEN_W-1:0] e_s3;
  reg [15:0] inv_k_s3;
  reg [MCH_EQ_LZ_W-1:0] lmax_s3;
  reg [PROD_W-1:0] w2_s4;
  reg [LEN_W-1:0] e_s4;
  reg [MCH_EQ_LZ_W-1:0] lmax_s4;
  wire [LEN_W-1:0] e2_s4;
  wire [LEN_W:0] exponent_s4;
  // the shift lies in [-12, 53], so its top bit only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_EQ_EXP_W:0] shift_s4;
  // the shifts leave at most 17 significant bits
  wire [WIDE_W-1:0] sinr_down;
  wire [PROD_W-1:0] w1_down;
  wire [PROD_W-1:0] w2_down;
  /* verilator lint_on UNUSEDSIGNAL */

  // round(2^16 / Kmod)
  always @(*) begin
    case (gain_mod)
      MCH_MOD_QPSK: inv_k = 16'd32768;
      MCH_MOD_QAM16: inv_k = 16'd6554;
      MCH_MOD_QAM64: inv_k = 16'd1560;
      default: inv_k = 16'd386;
    endcase
  end

  assign sinr_down = sinr_wide >> eg_s0;
  assign w1_down = w1_s2 >> e1_s2;
  assign w2_down = w2_s4 >> e2_s4;
  assign sinr_wide = {{(WIDE_W - MCH_EQ_SUM_W + 1) {1'b0}}, gain_sinr};
  assign eg_s0 = excess(sinr_wide);
  assign e1_s2 = excess({{(WIDE_W - PROD_W) {1'b0}}, w1_s2});
  assign e2_s4 = excess({{(WIDE_W - PROD_W) {1'b0}}, w2_s4});
  assign exponent_s4 = {1'b0, e_s4} + {1'b0, e2_s4};
  assign shift_s4 = 8'sd53 - $signed({1'b0, exponent_s4}) - $signed({4'b0000, lmax_s4});

  always @(posedge clk) begin
    eg_s1 <= eg_s0;
    g1_s1 <= sinr_down[MCH_EQ_GAIN_W-1:0];
    scale_s1 <= gain_scale;
    inv_k_s1 <= inv_k;
    lmax_s1 <= gain_lmax;

    w1_s2 <= g1_s1 * scale_s1;
    eg_s2 <= eg_s1;
    inv_k_s2 <= inv_k_s1;
    lmax_s2 <= lmax_s1;

    g2_s3 <= w1_down[MCH_EQ_GAIN_W-1:0];
    e_s3 <= eg_s2 + e1_s2;
    inv_k_s3 <= inv_k_s2;
    lmax_s3 <= lmax_s2;

    w2_s4 <= g2_s3 * inv_k_s3;
    e_s4 <= e_s3;
    lmax_s4 <= lmax_s3;

    gain_mant <= w2_down[MCH_EQ_GAIN_W-1:0];
    gain_shift <= shift_s4[MCH_EQ_EXP_W-1:0];
  end

endmodule
