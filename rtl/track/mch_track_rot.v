// Rotation of the four chains by (cos, sin), multiplying by exp(-j angle), rounded and saturated.
module mch_track_rot (
    clk,
    rot_advance,
    rot_in,
    rot_cos,
    rot_sin,
    rot_out
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rot_advance;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] rot_in;
  input wire [MCH_TRK_TRIG_W-1:0] rot_cos;
  input wire [MCH_TRK_TRIG_W-1:0] rot_sin;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] rot_out;

  localparam integer PROD_W = MCH_FFT_W + MCH_TRK_TRIG_W;
  localparam integer SUM_W = PROD_W + 1;

  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      reg signed [PROD_W-1:0] ic_s1;
      reg signed [PROD_W-1:0] qs_s1;
      reg signed [PROD_W-1:0] qc_s1;
      reg signed [PROD_W-1:0] is_s1;
      reg [MCH_FFT_W-1:0] re_s2;
      reg [MCH_FFT_W-1:0] im_s2;
      wire signed [SUM_W-1:0] re_sum;
      wire signed [SUM_W-1:0] im_sum;
      // the sums are cut after rounding, and saturation looks at the bits above
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] re_round;
      wire signed [SUM_W-1:0] im_round;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (rot_advance) begin
          ic_s1 <= $signed(rot_in[c*MCH_CPLX_W+:MCH_FFT_W]) * $signed(rot_cos);
          qs_s1 <= $signed(rot_in[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]) * $signed(rot_sin);
          qc_s1 <= $signed(rot_in[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]) * $signed(rot_cos);
          is_s1 <= $signed(rot_in[c*MCH_CPLX_W+:MCH_FFT_W]) * $signed(rot_sin);
          re_s2 <= saturate(re_round);
          im_s2 <= saturate(im_round);
        end
      end

      assign re_sum = {ic_s1[PROD_W-1], ic_s1} + {qs_s1[PROD_W-1], qs_s1};
      assign im_sum = {qc_s1[PROD_W-1], qc_s1} - {is_s1[PROD_W-1], is_s1};
      assign re_round = (re_sum + (1 <<< 14)) >>> 15;
      assign im_round = (im_sum + (1 <<< 14)) >>> 15;
      assign rot_out[c*MCH_CPLX_W+:MCH_CPLX_W] = {im_s2, re_s2};
    end
  endgenerate

  function [MCH_FFT_W-1:0] saturate;
    input signed [SUM_W-1:0] value;
    begin
      if (value > $signed({{(SUM_W - MCH_FFT_W + 1) {1'b0}}, {(MCH_FFT_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(MCH_FFT_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(SUM_W - MCH_FFT_W + 1) {1'b1}}, {(MCH_FFT_W - 1) {1'b0}}}
          )) begin
        saturate = {1'b1, {(MCH_FFT_W - 1) {1'b0}}};
      end else begin
        saturate = value[MCH_FFT_W-1:0];
      end
    end
  endfunction

endmodule
