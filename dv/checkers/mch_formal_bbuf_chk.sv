// Burst buffer job rule that the derotator proof assumes: every job has a legal FFT size
module mch_formal_bbuf_chk #(
    parameter integer NLOG2_W = 4,
    parameter integer NLOG2_MIN = 8,
    parameter integer NLOG2_MAX = 12
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic [NLOG2_W-1:0] job_nlog2
);

  a_job_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job_nlog2 >= NLOG2_MIN && job_nlog2 <= NLOG2_MAX);

endmodule
