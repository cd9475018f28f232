// Placeholder ports only: the unit body is not built yet.
module mch_dcor (
    clk,
    rst_n,
    dcor_met_valid,
    dcor_met_time,
    dcor_met_metric,
    dcor_met_lags,
    dcor_arm_valid,
    dcor_arm_ctx,
    dcor_arm_open,
    dcor_arm_late,
    dcor_abort_valid,
    dcor_abort_ctx,
    dcor_ctx_id,
    dcor_ctx_rec,
    dcor_hold_valid,
    dcor_hold_ctx,
    dcor_dec_valid,
    dcor_dec_ctx,
    dcor_dec_found,
    dcor_dec_timing,
    dcor_dec_peak,
    dcor_dec_lags,
    dcor_dec_flags
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire dcor_met_valid;
  input wire [MCH_TIME_W-1:0] dcor_met_time;
  input wire [MCH_MET_W-1:0] dcor_met_metric;
  input wire [3*MCH_CPLX_W-1:0] dcor_met_lags;
  input wire dcor_arm_valid;
  input wire [MCH_CTX_W-1:0] dcor_arm_ctx;
  input wire [MCH_TIME_W-1:0] dcor_arm_open;
  input wire dcor_arm_late;
  input wire dcor_abort_valid;
  input wire [MCH_CTX_W-1:0] dcor_abort_ctx;
  output wire [MCH_CTX_W-1:0] dcor_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] dcor_ctx_rec;
  output wire dcor_hold_valid;
  output wire [MCH_CTX_W-1:0] dcor_hold_ctx;
  output wire dcor_dec_valid;
  output wire [MCH_CTX_W-1:0] dcor_dec_ctx;
  output wire dcor_dec_found;
  output wire [MCH_TIME_W-1:0] dcor_dec_timing;
  output wire [MCH_PEAK_W-1:0] dcor_dec_peak;
  output wire [3*2*MCH_LAGACC_W-1:0] dcor_dec_lags;
  output wire [MCH_FLAGS_W-1:0] dcor_dec_flags;

  assign dcor_ctx_id = 0;
  assign dcor_hold_valid = 0;
  assign dcor_hold_ctx = 0;
  assign dcor_dec_valid = 0;
  assign dcor_dec_ctx = 0;
  assign dcor_dec_found = 0;
  assign dcor_dec_timing = 0;
  assign dcor_dec_peak = 0;
  assign dcor_dec_lags = 0;
  assign dcor_dec_flags = 0;

endmodule
