// Placeholder ports only: the unit body is not built yet.
module mch_derot (
    clk,
    rst_n,
    derot_in_valid,
    derot_in_ready,
    derot_in_data,
    derot_in_rel,
    derot_in_first,
    derot_in_last,
    derot_in_tag,
    derot_corr_valid,
    derot_corr_ctx,
    derot_corr_freq,
    derot_ctx_id,
    derot_ctx_rec,
    derot_out_valid,
    derot_out_ready,
    derot_out_data,
    derot_out_first,
    derot_out_last,
    derot_out_tag
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire derot_in_valid;
  output wire derot_in_ready;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] derot_in_data;
  input wire [MCH_REL_W-1:0] derot_in_rel;
  input wire derot_in_first;
  input wire derot_in_last;
  input wire [MCH_TAG_W-1:0] derot_in_tag;
  input wire derot_corr_valid;
  input wire [MCH_CTX_W-1:0] derot_corr_ctx;
  input wire [MCH_PHASE_W-1:0] derot_corr_freq;
  output wire [MCH_CTX_W-1:0] derot_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] derot_ctx_rec;
  output wire derot_out_valid;
  input wire derot_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] derot_out_data;
  output wire derot_out_first;
  output wire derot_out_last;
  output wire [MCH_TAG_W-1:0] derot_out_tag;

  assign derot_in_ready = 0;
  assign derot_ctx_id = 0;
  assign derot_out_valid = 0;
  assign derot_out_data = 0;
  assign derot_out_first = 0;
  assign derot_out_last = 0;
  assign derot_out_tag = 0;

endmodule
