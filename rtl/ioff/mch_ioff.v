// Placeholder ports only: the unit body is not built yet.
module mch_ioff (
    clk,
    rst_n,
    ioff_in_take,
    ioff_in_ready,
    ioff_in_data,
    ioff_in_bin,
    ioff_in_first,
    ioff_in_last,
    ioff_in_tag,
    ioff_v_set,
    ioff_v_addr,
    ioff_v_data,
    ioff_ctx_id,
    ioff_ctx_rec,
    ioff_grid_rd_en,
    ioff_grid_rd_addr,
    ioff_grid_rd_data,
    ioff_g_valid,
    ioff_g_ctx,
    ioff_g,
    ioff_g_flags
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire ioff_in_take;
  output wire ioff_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] ioff_in_data;
  input wire [MCH_BIN_W-1:0] ioff_in_bin;
  input wire ioff_in_first;
  input wire ioff_in_last;
  input wire [MCH_TAG_W-1:0] ioff_in_tag;
  output wire ioff_v_set;
  output wire [MCH_TBL_V_AW-1:0] ioff_v_addr;
  input wire [MCH_V_W-1:0] ioff_v_data;
  output wire [MCH_CTX_W-1:0] ioff_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] ioff_ctx_rec;
  input wire ioff_grid_rd_en;
  input wire [MCH_GRID_W-1:0] ioff_grid_rd_addr;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] ioff_grid_rd_data;
  output wire ioff_g_valid;
  output wire [MCH_CTX_W-1:0] ioff_g_ctx;
  output wire [MCH_G_W-1:0] ioff_g;
  output wire [MCH_FLAGS_W-1:0] ioff_g_flags;

  assign ioff_in_ready = 0;
  assign ioff_v_set = 0;
  assign ioff_v_addr = 0;
  assign ioff_ctx_id = 0;
  assign ioff_grid_rd_data = 0;
  assign ioff_g_valid = 0;
  assign ioff_g_ctx = 0;
  assign ioff_g = 0;
  assign ioff_g_flags = 0;

endmodule
