// Placeholder ports only: the unit body is not built yet.
module mch_reorder (
    clk,
    rst_n,
    reo_in_take,
    reo_in_ready,
    reo_in_data,
    reo_in_bin,
    reo_in_first,
    reo_in_last,
    reo_in_tag,
    reo_g_valid,
    reo_g_ctx,
    reo_g,
    reo_go_valid,
    reo_go_ctx,
    reo_ctx_id,
    reo_ctx_rec,
    reo_out_valid,
    reo_out_ready,
    reo_out_data,
    reo_out_bin,
    reo_out_first,
    reo_out_last,
    reo_out_tag
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire reo_in_take;
  output wire reo_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] reo_in_data;
  input wire [MCH_BIN_W-1:0] reo_in_bin;
  input wire reo_in_first;
  input wire reo_in_last;
  input wire [MCH_TAG_W-1:0] reo_in_tag;
  input wire reo_g_valid;
  input wire [MCH_CTX_W-1:0] reo_g_ctx;
  input wire [MCH_G_W-1:0] reo_g;
  input wire reo_go_valid;
  input wire [MCH_CTX_W-1:0] reo_go_ctx;
  output wire [MCH_CTX_W-1:0] reo_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] reo_ctx_rec;
  output wire reo_out_valid;
  input wire reo_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] reo_out_data;
  output wire [MCH_BIN_W-1:0] reo_out_bin;
  output wire reo_out_first;
  output wire reo_out_last;
  output wire [MCH_TAG_W-1:0] reo_out_tag;

  assign reo_in_ready = 0;
  assign reo_ctx_id = 0;
  assign reo_out_valid = 0;
  assign reo_out_data = 0;
  assign reo_out_bin = 0;
  assign reo_out_first = 0;
  assign reo_out_last = 0;
  assign reo_out_tag = 0;

endmodule
