// Pipelined reciprocal of a normalised 16-bit word: table seed and one Newton step, about 2^31 / d.
module mch_eqdm_recip (
    clk,
    rcp_in,
    rcp_out
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire [MCH_EQ_RCP_IN_W-1:0] rcp_in;
  output wire [MCH_EQ_RCP_OUT_W-1:0] rcp_out;

  localparam integer ERR_W = 17;
  localparam integer PROD_W = 2 * MCH_EQ_RCP_IN_W;

  wire [MCH_EQ_SEED_W-1:0] seed_s0;
  reg [MCH_EQ_SEED_W-1:0] seed_s1;
  reg [MCH_EQ_RCP_IN_W-1:0] divisor_s1;
  reg [PROD_W-1:0] prod_s2;
  reg [MCH_EQ_SEED_W-1:0] seed_s2;
  reg [ERR_W-1:0] err_s3;
  reg [MCH_EQ_SEED_W-1:0] seed_s3;
  reg [MCH_EQ_RCP_OUT_W-1:0] recip_s4;
  // both words are cut to the bits the next step keeps
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W:0] err_full;
  wire [MCH_EQ_SEED_W+ERR_W-1:0] refine;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_eqdm_seed u_seed (
      .seed_index(rcp_in[MCH_EQ_RCP_IN_W-2-:MCH_EQ_SEED_AW]),
      .seed_value(seed_s0)
  );

  // the Newton step: y1 = y0 (2 - d y0), with the error word cut to 17 bits
  assign err_full = {1'b1, {PROD_W{1'b0}}} - {1'b0, prod_s2};
  assign refine   = seed_s3 * err_s3;

  always @(posedge clk) begin
    seed_s1 <= seed_s0;
    divisor_s1 <= rcp_in;
    prod_s2 <= divisor_s1 * seed_s1;
    seed_s2 <= seed_s1;
    err_s3 <= err_full[15+:ERR_W];
    seed_s3 <= seed_s2;
    recip_s4 <= refine[16+:MCH_EQ_RCP_OUT_W];
  end

  assign rcp_out = recip_s4;

endmodule
