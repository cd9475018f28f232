// Placeholder ports only: the unit body is not built yet.
module mch_fft (
    clk,
    rst_n,
    fft_in_valid,
    fft_in_ready,
    fft_in_data,
    fft_in_first,
    fft_in_last,
    fft_in_tag,
    fft_out_valid,
    fft_out_ready,
    fft_out_data,
    fft_out_bin,
    fft_out_first,
    fft_out_last,
    fft_out_tag
);

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire fft_in_valid;
  output wire fft_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_in_data;
  input wire fft_in_first;
  input wire fft_in_last;
  input wire [MCH_TAG_W-1:0] fft_in_tag;
  output wire fft_out_valid;
  input wire fft_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_out_data;
  output wire [MCH_BIN_W-1:0] fft_out_bin;
  output wire fft_out_first;
  output wire fft_out_last;
  output wire [MCH_TAG_W-1:0] fft_out_tag;

  assign fft_in_ready = 0;
  assign fft_out_valid = 0;
  assign fft_out_data = 0;
  assign fft_out_bin = 0;
  assign fft_out_first = 0;
  assign fft_out_last = 0;
  assign fft_out_tag = 0;

endmodule
