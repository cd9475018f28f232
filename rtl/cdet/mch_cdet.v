// Placeholder ports only: the unit body is not built yet.
module mch_cdet (
    clk,
    rst_n,
    cdet_in_valid,
    cdet_in_time,
    cdet_in_data,
    cdet_in_blank,
    cdet_arm_valid,
    cdet_arm_ctx,
    cdet_ctx_id,
    cdet_ctx_rec,
    cdet_met_valid,
    cdet_met_time,
    cdet_met_metric,
    cdet_met_lags
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire cdet_in_valid;
  input wire [MCH_TIME_W-1:0] cdet_in_time;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cdet_in_data;
  input wire [MCH_CHAINS-1:0] cdet_in_blank;
  input wire cdet_arm_valid;
  input wire [MCH_CTX_W-1:0] cdet_arm_ctx;
  output wire [MCH_CTX_W-1:0] cdet_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] cdet_ctx_rec;
  output wire cdet_met_valid;
  output wire [MCH_TIME_W-1:0] cdet_met_time;
  output wire [MCH_MET_W-1:0] cdet_met_metric;
  output wire [3*MCH_CPLX_W-1:0] cdet_met_lags;

  assign cdet_ctx_id = 0;
  assign cdet_met_valid = 0;
  assign cdet_met_time = 0;
  assign cdet_met_metric = 0;
  assign cdet_met_lags = 0;

endmodule
