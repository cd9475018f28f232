// Core checker: the FFT output never waits while every sink of the block has been ready, and
// the peak backlog of the burst buffer
module mch_core_chk (
    clk,
    rst_n,
    sinks_ready,
    abort_valid,
    fft_out_valid,
    fft_out_ready,
    fft_out_tag,
    read_issue,
    write_index,
    read_index
);

  `include "mch_all.vh"

  input logic clk;
  input logic rst_n;
  input logic sinks_ready;
  input logic abort_valid;
  input logic fft_out_valid;
  input logic fft_out_ready;
  input logic [MCH_TAG_W-1:0] fft_out_tag;
  input logic read_issue;
  input logic [31:0] write_index;
  input logic [31:0] read_index;

  // Armed from reset while the output and report sinks take every beat. An abort or a window
  // that lost samples disarms it, because the burst's end then waits on its terminator.
  logic armed_q;
  int unsigned peak_backlog;
  int unsigned wait_cycles;
  wire [31:0] backlog = write_index - read_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end else if (!sinks_ready || abort_valid || (fft_out_valid && fft_out_tag[MCH_TAG_BAD_BIT])) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && read_issue && backlog > peak_backlog) peak_backlog <= backlog;
    if (rst_n && armed_q && sinks_ready && fft_out_valid && !fft_out_ready) begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  initial begin
    peak_backlog = 0;
    wait_cycles = 0;
  end

  a_fft_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && sinks_ready && fft_out_valid |-> fft_out_ready);

  final begin
    $display("core: peak burst-buffer backlog %0d samples", peak_backlog);
    $display("core: FFT output waits with every sink ready %0d cycles", wait_cycles);
  end

endmodule
