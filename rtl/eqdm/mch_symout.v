// Placeholder ports only: the unit body is not built yet.
module mch_symout (
    clk,
    rst_n,
    sym_in_valid,
    sym_in_ready,
    sym_in_y,
    sym_in_h,
    sym_in_nv,
    sym_in_class,
    sym_in_bin,
    sym_in_first,
    sym_in_last,
    sym_in_tag,
    sym_ctx_id,
    sym_ctx_rec,
    m_sym_tdata,
    m_sym_tvalid,
    m_sym_tready,
    m_sym_tlast,
    m_sym_tuser,
    sym_done_valid,
    sym_done_ctx,
    sym_done_nsym
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire sym_in_valid;
  output wire sym_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] sym_in_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] sym_in_h;
  input wire [MCH_CHAINS*MCH_NV_W-1:0] sym_in_nv;
  input wire [MCH_CLASS_W-1:0] sym_in_class;
  input wire [MCH_BIN_W-1:0] sym_in_bin;
  input wire sym_in_first;
  input wire sym_in_last;
  input wire [MCH_TAG_W-1:0] sym_in_tag;
  output wire [MCH_CTX_W-1:0] sym_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] sym_ctx_rec;
  output wire [MCH_CHAINS*2*MCH_CPLX_W-1:0] m_sym_tdata;
  output wire m_sym_tvalid;
  input wire m_sym_tready;
  output wire m_sym_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_sym_tuser;
  output wire sym_done_valid;
  output wire [MCH_CTX_W-1:0] sym_done_ctx;
  output wire [MCH_SYM_W-1:0] sym_done_nsym;

  assign sym_in_ready = 0;
  assign sym_ctx_id = 0;
  assign m_sym_tdata = 0;
  assign m_sym_tvalid = 0;
  assign m_sym_tlast = 0;
  assign m_sym_tuser = 0;
  assign sym_done_valid = 0;
  assign sym_done_ctx = 0;
  assign sym_done_nsym = 0;

endmodule
