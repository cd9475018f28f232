// Placeholder ports only: the unit body is not built yet.
module mch_chest (
    clk,
    rst_n,
    chest_in_take,
    chest_in_ready,
    chest_in_data,
    chest_in_bin,
    chest_in_first,
    chest_in_last,
    chest_in_tag,
    chest_g_valid,
    chest_g_ctx,
    chest_g,
    chest_grid_rd_en,
    chest_grid_rd_addr,
    chest_grid_rd_data,
    chest_x1_set,
    chest_x1_addr,
    chest_x1_data,
    chest_x2_set,
    chest_x2_addr,
    chest_x2_data,
    chest_pn_set,
    chest_pn_addr,
    chest_pn_data,
    chest_ctx_id,
    chest_ctx_rec,
    chest_go_valid,
    chest_go_ctx,
    chest_fine_valid,
    chest_fine_ctx,
    chest_fine_delta,
    chest_snap_valid,
    chest_snap_bank,
    chest_snap_odd,
    chest_snap_idx,
    chest_snap_data,
    chest_cy_valid,
    chest_cy_ready,
    chest_cy_data,
    chest_cy_bin,
    chest_cy_class,
    chest_cy_first,
    chest_cy_last,
    chest_cy_tag,
    chest_out_valid,
    chest_out_ready,
    chest_out_y,
    chest_out_h,
    chest_out_nv,
    chest_out_class,
    chest_out_bin,
    chest_out_first,
    chest_out_last,
    chest_out_tag,
    chest_res_valid,
    chest_res_ctx,
    chest_res_fine,
    chest_res_nv,
    chest_res_flags
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire chest_in_take;
  output wire chest_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_in_data;
  input wire [MCH_BIN_W-1:0] chest_in_bin;
  input wire chest_in_first;
  input wire chest_in_last;
  input wire [MCH_TAG_W-1:0] chest_in_tag;
  input wire chest_g_valid;
  input wire [MCH_CTX_W-1:0] chest_g_ctx;
  input wire [MCH_G_W-1:0] chest_g;
  output wire chest_grid_rd_en;
  output wire [MCH_GRID_W-1:0] chest_grid_rd_addr;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_grid_rd_data;
  output wire chest_x1_set;
  output wire [MCH_TBL_X1_AW-1:0] chest_x1_addr;
  input wire [MCH_QPSK_W-1:0] chest_x1_data;
  output wire chest_x2_set;
  output wire [MCH_TBL_X2_AW-1:0] chest_x2_addr;
  input wire [MCH_TBL_X2_DW-1:0] chest_x2_data;
  output wire chest_pn_set;
  output wire [MCH_TBL_PN_AW-1:0] chest_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] chest_pn_data;
  output wire [MCH_CTX_W-1:0] chest_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] chest_ctx_rec;
  output wire chest_go_valid;
  output wire [MCH_CTX_W-1:0] chest_go_ctx;
  output wire chest_fine_valid;
  output wire [MCH_CTX_W-1:0] chest_fine_ctx;
  output wire [MCH_SHIFT_W-1:0] chest_fine_delta;
  output wire chest_snap_valid;
  output wire chest_snap_bank;
  output wire chest_snap_odd;
  output wire [MCH_LATTICE_W-1:0] chest_snap_idx;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_snap_data;
  input wire chest_cy_valid;
  output wire chest_cy_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_cy_data;
  input wire [MCH_BIN_W-1:0] chest_cy_bin;
  input wire [MCH_CLASS_W-1:0] chest_cy_class;
  input wire chest_cy_first;
  input wire chest_cy_last;
  input wire [MCH_TAG_W-1:0] chest_cy_tag;
  output wire chest_out_valid;
  input wire chest_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_y;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_h;
  output wire [MCH_CHAINS*MCH_NV_W-1:0] chest_out_nv;
  output wire [MCH_CLASS_W-1:0] chest_out_class;
  output wire [MCH_BIN_W-1:0] chest_out_bin;
  output wire chest_out_first;
  output wire chest_out_last;
  output wire [MCH_TAG_W-1:0] chest_out_tag;
  output wire chest_res_valid;
  output wire [MCH_CTX_W-1:0] chest_res_ctx;
  output wire [MCH_FINE_W-1:0] chest_res_fine;
  output wire [MCH_CHAINS*MCH_NV_W-1:0] chest_res_nv;
  output wire [MCH_FLAGS_W-1:0] chest_res_flags;

  assign chest_in_ready = 0;
  assign chest_grid_rd_en = 0;
  assign chest_grid_rd_addr = 0;
  assign chest_x1_set = 0;
  assign chest_x1_addr = 0;
  assign chest_x2_set = 0;
  assign chest_x2_addr = 0;
  assign chest_pn_set = 0;
  assign chest_pn_addr = 0;
  assign chest_ctx_id = 0;
  assign chest_go_valid = 0;
  assign chest_go_ctx = 0;
  assign chest_fine_valid = 0;
  assign chest_fine_ctx = 0;
  assign chest_fine_delta = 0;
  assign chest_snap_valid = 0;
  assign chest_snap_bank = 0;
  assign chest_snap_odd = 0;
  assign chest_snap_idx = 0;
  assign chest_snap_data = 0;
  assign chest_cy_ready = 0;
  assign chest_out_valid = 0;
  assign chest_out_y = 0;
  assign chest_out_h = 0;
  assign chest_out_nv = 0;
  assign chest_out_class = 0;
  assign chest_out_bin = 0;
  assign chest_out_first = 0;
  assign chest_out_last = 0;
  assign chest_out_tag = 0;
  assign chest_res_valid = 0;
  assign chest_res_ctx = 0;
  assign chest_res_fine = 0;
  assign chest_res_nv = 0;
  assign chest_res_flags = 0;

endmodule
