// Placeholder ports only: the unit body is not built yet.
module mch_track (
    clk,
    rst_n,
    track_in_take,
    track_in_ready,
    track_in_data,
    track_in_bin,
    track_in_first,
    track_in_last,
    track_in_tag,
    track_nat_valid,
    track_nat_ready,
    track_nat_data,
    track_nat_bin,
    track_nat_first,
    track_nat_last,
    track_nat_tag,
    track_g_valid,
    track_g_ctx,
    track_g,
    track_pn_set,
    track_pn_addr,
    track_pn_data,
    track_pat_set,
    track_pat_addr,
    track_pat_data,
    track_snap_valid,
    track_snap_bank,
    track_snap_odd,
    track_snap_idx,
    track_snap_data,
    track_ctx_id,
    track_ctx_rec,
    track_cy_valid,
    track_cy_ready,
    track_cy_data,
    track_cy_bin,
    track_cy_class,
    track_cy_first,
    track_cy_last,
    track_cy_tag,
    track_freq_valid,
    track_freq_ctx,
    track_freq_delta,
    track_slip_valid,
    track_slip_ctx,
    track_slip_delta,
    track_res_valid,
    track_res_ctx,
    track_res_slips,
    track_res_stuffs
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire track_in_take;
  output wire track_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_in_data;
  input wire [MCH_BIN_W-1:0] track_in_bin;
  input wire track_in_first;
  input wire track_in_last;
  input wire [MCH_TAG_W-1:0] track_in_tag;
  input wire track_nat_valid;
  output wire track_nat_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_nat_data;
  input wire [MCH_BIN_W-1:0] track_nat_bin;
  input wire track_nat_first;
  input wire track_nat_last;
  input wire [MCH_TAG_W-1:0] track_nat_tag;
  input wire track_g_valid;
  input wire [MCH_CTX_W-1:0] track_g_ctx;
  input wire [MCH_G_W-1:0] track_g;
  output wire track_pn_set;
  output wire [MCH_TBL_PN_AW-1:0] track_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] track_pn_data;
  output wire track_pat_set;
  output wire [MCH_TBL_PAT_AW-1:0] track_pat_addr;
  input wire [MCH_PAT_W-1:0] track_pat_data;
  input wire track_snap_valid;
  input wire track_snap_bank;
  input wire track_snap_odd;
  input wire [MCH_LATTICE_W-1:0] track_snap_idx;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_snap_data;
  output wire [MCH_CTX_W-1:0] track_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] track_ctx_rec;
  output wire track_cy_valid;
  input wire track_cy_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_cy_data;
  output wire [MCH_BIN_W-1:0] track_cy_bin;
  output wire [MCH_CLASS_W-1:0] track_cy_class;
  output wire track_cy_first;
  output wire track_cy_last;
  output wire [MCH_TAG_W-1:0] track_cy_tag;
  output wire track_freq_valid;
  output wire [MCH_CTX_W-1:0] track_freq_ctx;
  output wire [MCH_PHASE_W-1:0] track_freq_delta;
  output wire track_slip_valid;
  output wire [MCH_CTX_W-1:0] track_slip_ctx;
  output wire [MCH_DELTA_W-1:0] track_slip_delta;
  output wire track_res_valid;
  output wire [MCH_CTX_W-1:0] track_res_ctx;
  output wire [MCH_RPT_COUNT_W-1:0] track_res_slips;
  output wire [MCH_RPT_COUNT_W-1:0] track_res_stuffs;

  assign track_in_ready = 0;
  assign track_nat_ready = 0;
  assign track_pn_set = 0;
  assign track_pn_addr = 0;
  assign track_pat_set = 0;
  assign track_pat_addr = 0;
  assign track_ctx_id = 0;
  assign track_cy_valid = 0;
  assign track_cy_data = 0;
  assign track_cy_bin = 0;
  assign track_cy_class = 0;
  assign track_cy_first = 0;
  assign track_cy_last = 0;
  assign track_cy_tag = 0;
  assign track_freq_valid = 0;
  assign track_freq_ctx = 0;
  assign track_freq_delta = 0;
  assign track_slip_valid = 0;
  assign track_slip_ctx = 0;
  assign track_slip_delta = 0;
  assign track_res_valid = 0;
  assign track_res_ctx = 0;
  assign track_res_slips = 0;
  assign track_res_stuffs = 0;

endmodule
