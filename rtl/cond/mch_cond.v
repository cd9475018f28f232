// Placeholder ports only: the unit body is not built yet.
module mch_cond (
    clk,
    rst_n,
    cond_adc_data,
    cond_adc_valid,
    cond_adc_time,
    cond_chain_en,
    cond_cfg,
    cond_hold,
    cond_preset_valid,
    cond_preset_gain,
    cond_agc_gain,
    cond_out_valid,
    cond_out_time,
    cond_out_data,
    cond_out_blank,
    cond_tvalid_err,
    cond_time_err,
    cond_stat
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_adc_data;
  input wire [MCH_CHAINS-1:0] cond_adc_valid;
  input wire [MCH_TIME_W-1:0] cond_adc_time;
  input wire [MCH_CHAINS-1:0] cond_chain_en;
  input wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] cond_cfg;
  input wire [MCH_CHAINS-1:0] cond_hold;
  input wire [MCH_CHAINS-1:0] cond_preset_valid;
  input wire [MCH_GAIN_W-1:0] cond_preset_gain;
  output wire [MCH_CHAINS*MCH_GAIN_W-1:0] cond_agc_gain;
  output wire cond_out_valid;
  output wire [MCH_TIME_W-1:0] cond_out_time;
  output wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_out_data;
  output wire [MCH_CHAINS-1:0] cond_out_blank;
  output wire [MCH_CHAINS-1:0] cond_tvalid_err;
  output wire cond_time_err;
  output wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] cond_stat;

  assign cond_agc_gain = 0;
  assign cond_out_valid = 0;
  assign cond_out_time = 0;
  assign cond_out_data = 0;
  assign cond_out_blank = 0;
  assign cond_tvalid_err = 0;
  assign cond_time_err = 0;
  assign cond_stat = 0;

endmodule
