// Placeholder ports only: the unit body is not built yet.
module mch_frac (
    clk,
    rst_n,
    frac_in_valid,
    frac_in_ctx,
    frac_in_found,
    frac_in_timing,
    frac_in_peak,
    frac_in_lags,
    frac_in_flags,
    frac_ctx_id,
    frac_ctx_rec,
    frac_dec_valid,
    frac_dec_ctx,
    frac_dec_status,
    frac_dec_timing,
    frac_dec_peak,
    frac_dec_frac,
    frac_dec_flags
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire frac_in_valid;
  input wire [MCH_CTX_W-1:0] frac_in_ctx;
  input wire frac_in_found;
  input wire [MCH_TIME_W-1:0] frac_in_timing;
  input wire [MCH_PEAK_W-1:0] frac_in_peak;
  input wire [3*2*MCH_LAGACC_W-1:0] frac_in_lags;
  input wire [MCH_FLAGS_W-1:0] frac_in_flags;
  output wire [MCH_CTX_W-1:0] frac_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] frac_ctx_rec;
  output wire frac_dec_valid;
  output wire [MCH_CTX_W-1:0] frac_dec_ctx;
  output wire [MCH_STATUS_W-1:0] frac_dec_status;
  output wire [MCH_TIME_W-1:0] frac_dec_timing;
  output wire [MCH_PEAK_W-1:0] frac_dec_peak;
  output wire [MCH_FRAC_W-1:0] frac_dec_frac;
  output wire [MCH_FLAGS_W-1:0] frac_dec_flags;

  assign frac_ctx_id = 0;
  assign frac_dec_valid = 0;
  assign frac_dec_ctx = 0;
  assign frac_dec_status = 0;
  assign frac_dec_timing = 0;
  assign frac_dec_peak = 0;
  assign frac_dec_frac = 0;
  assign frac_dec_flags = 0;

endmodule
