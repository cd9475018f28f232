// Placeholder ports only: the unit body is not built yet.
module mch_bbuf (
    clk,
    rst_n,
    bbuf_wr_valid,
    bbuf_wr_time,
    bbuf_wr_data,
    bbuf_wr_blank,
    bbuf_job_valid,
    bbuf_job_ready,
    bbuf_job_ctx,
    bbuf_job_start,
    bbuf_fine_valid,
    bbuf_fine_ctx,
    bbuf_fine_delta,
    bbuf_slip_valid,
    bbuf_slip_ctx,
    bbuf_slip_delta,
    bbuf_abort_valid,
    bbuf_abort_ctx,
    bbuf_ctx_id,
    bbuf_ctx_rec,
    bbuf_rd_valid,
    bbuf_rd_ready,
    bbuf_rd_data,
    bbuf_rd_rel,
    bbuf_rd_first,
    bbuf_rd_last,
    bbuf_rd_tag,
    bbuf_done_valid,
    bbuf_done_ctx,
    bbuf_done_nsym,
    bbuf_done_status,
    bbuf_done_flags
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire bbuf_wr_valid;
  input wire [MCH_TIME_W-1:0] bbuf_wr_time;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] bbuf_wr_data;
  input wire [MCH_CHAINS-1:0] bbuf_wr_blank;
  input wire bbuf_job_valid;
  output wire bbuf_job_ready;
  input wire [MCH_CTX_W-1:0] bbuf_job_ctx;
  input wire [MCH_TIME_W-1:0] bbuf_job_start;
  input wire bbuf_fine_valid;
  input wire [MCH_CTX_W-1:0] bbuf_fine_ctx;
  input wire [MCH_SHIFT_W-1:0] bbuf_fine_delta;
  input wire bbuf_slip_valid;
  input wire [MCH_CTX_W-1:0] bbuf_slip_ctx;
  input wire [MCH_DELTA_W-1:0] bbuf_slip_delta;
  input wire bbuf_abort_valid;
  input wire [MCH_CTX_W-1:0] bbuf_abort_ctx;
  output wire [MCH_CTX_W-1:0] bbuf_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] bbuf_ctx_rec;
  output wire bbuf_rd_valid;
  input wire bbuf_rd_ready;
  output wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] bbuf_rd_data;
  output wire [MCH_REL_W-1:0] bbuf_rd_rel;
  output wire bbuf_rd_first;
  output wire bbuf_rd_last;
  output wire [MCH_TAG_W-1:0] bbuf_rd_tag;
  output wire bbuf_done_valid;
  output wire [MCH_CTX_W-1:0] bbuf_done_ctx;
  output wire [MCH_SYM_W-1:0] bbuf_done_nsym;
  output wire [MCH_STATUS_W-1:0] bbuf_done_status;
  output wire [MCH_FLAGS_W-1:0] bbuf_done_flags;

  assign bbuf_job_ready = 0;
  assign bbuf_ctx_id = 0;
  assign bbuf_rd_valid = 0;
  assign bbuf_rd_data = 0;
  assign bbuf_rd_rel = 0;
  assign bbuf_rd_first = 0;
  assign bbuf_rd_last = 0;
  assign bbuf_rd_tag = 0;
  assign bbuf_done_valid = 0;
  assign bbuf_done_ctx = 0;
  assign bbuf_done_nsym = 0;
  assign bbuf_done_status = 0;
  assign bbuf_done_flags = 0;

endmodule
