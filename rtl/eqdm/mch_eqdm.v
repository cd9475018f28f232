// Placeholder ports only: the unit body is not built yet.
module mch_eqdm (
    clk,
    rst_n,
    eq_in_valid,
    eq_in_ready,
    eq_in_y,
    eq_in_h,
    eq_in_nv,
    eq_in_class,
    eq_in_bin,
    eq_in_first,
    eq_in_last,
    eq_in_tag,
    eq_ctx_id,
    eq_ctx_rec,
    m_llr_tdata,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tlast,
    m_llr_tuser,
    eq_done_valid,
    eq_done_ctx,
    eq_done_nsym
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire eq_in_valid;
  output wire eq_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] eq_in_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] eq_in_h;
  input wire [MCH_CHAINS*MCH_NV_W-1:0] eq_in_nv;
  input wire [MCH_CLASS_W-1:0] eq_in_class;
  input wire [MCH_BIN_W-1:0] eq_in_bin;
  input wire eq_in_first;
  input wire eq_in_last;
  input wire [MCH_TAG_W-1:0] eq_in_tag;
  output wire [MCH_CTX_W-1:0] eq_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] eq_ctx_rec;
  output wire [MCH_LLR_NUM*MCH_LLR_W-1:0] m_llr_tdata;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire m_llr_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_llr_tuser;
  output wire eq_done_valid;
  output wire [MCH_CTX_W-1:0] eq_done_ctx;
  output wire [MCH_SYM_W-1:0] eq_done_nsym;

  assign eq_in_ready = 0;
  assign eq_ctx_id = 0;
  assign m_llr_tdata = 0;
  assign m_llr_tvalid = 0;
  assign m_llr_tlast = 0;
  assign m_llr_tuser = 0;
  assign eq_done_valid = 0;
  assign eq_done_ctx = 0;
  assign eq_done_nsym = 0;

endmodule
