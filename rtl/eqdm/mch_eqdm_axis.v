// Max-log bit metrics of one axis: scaling to the integer level grid and the folded distances.
module mch_eqdm_axis (
    clk,
    axis_mod,
    axis_level,
    axis_x,
    axis_metric
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire [1:0] axis_mod;
  input wire [MCH_EQ_CK_W-1:0] axis_level;
  input wire [MCH_EQ_X_W-1:0] axis_x;
  output wire [4*MCH_EQ_U_W-1:0] axis_metric;

  localparam integer SCALED_W = MCH_EQ_X_W + MCH_EQ_CK_W + 1;

  // the metric is the product over 2^17 and fits 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [MCH_EQ_U_W-1:0] t0_s1;
  reg [1:0] mod_s1;
  reg signed [MCH_EQ_U_W-1:0] t0_s2;
  reg signed [MCH_EQ_U_W-1:0] t1_s2;
  reg [1:0] mod_s2;
  reg signed [MCH_EQ_U_W-1:0] t0_s3;
  reg signed [MCH_EQ_U_W-1:0] t1_s3;
  reg signed [MCH_EQ_U_W-1:0] t2_s3;
  reg [1:0] mod_s3;
  reg signed [MCH_EQ_U_W-1:0] t0_s4;
  reg signed [MCH_EQ_U_W-1:0] t1_s4;
  reg signed [MCH_EQ_U_W-1:0] t2_s4;
  reg signed [MCH_EQ_U_W-1:0] t3_s4;

  assign scaled = $signed(axis_x) * $signed({1'b0, axis_level});

  wire signed [MCH_EQ_U_W-1:0] fold0_s1;
  wire signed [MCH_EQ_U_W-1:0] fold1_s2;
  wire signed [MCH_EQ_U_W-1:0] fold2_s3;
  wire signed [MCH_EQ_U_W-1:0] level1_s1;
  wire signed [MCH_EQ_U_W-1:0] level2_s2;
  wire signed [MCH_EQ_U_W-1:0] level3_s3;

  assign fold0_s1  = t0_s1[MCH_EQ_U_W-1] ? -t0_s1 : t0_s1;
  assign fold1_s2  = t1_s2[MCH_EQ_U_W-1] ? -t1_s2 : t1_s2;
  assign fold2_s3  = t2_s3[MCH_EQ_U_W-1] ? -t2_s3 : t2_s3;
  assign level1_s1 = 16'sd256 <<< mod_s1;
  assign level2_s2 = 16'sd128 <<< mod_s2;
  assign level3_s3 = 16'sd64 <<< mod_s3;

  // folds at 256 * 2^(m-1), 2^(m-2), 2^(m-3) with m = mod + 1
  always @(posedge clk) begin
    t0_s1  <= scaled[17+:MCH_EQ_U_W];
    mod_s1 <= axis_mod;

    t0_s2  <= t0_s1;
    t1_s2  <= level1_s1 - fold0_s1;
    mod_s2 <= mod_s1;

    t0_s3  <= t0_s2;
    t1_s3  <= t1_s2;
    t2_s3  <= level2_s2 - fold1_s2;
    mod_s3 <= mod_s2;

    t0_s4  <= t0_s3;
    t1_s4  <= t1_s3;
    t2_s4  <= -t2_s3;
    t3_s4  <= fold2_s3 - level3_s3;
  end

  assign axis_metric = {t3_s4, t2_s4, t1_s4, t0_s4};

endmodule
