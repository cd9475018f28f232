// AXI4-Stream source: an offered beat stays valid and stable until it is taken or a reset ends it
module mch_tb_stream_source #(
    parameter int DW = 256
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic [DW-1:0] tdata,
    output logic          tvalid,
    input  logic          tready
);

  import mch_tb_pkg::*;

  int unsigned gap_max = 0;
  int unsigned sent = 0;
  longint unsigned cycle = 0;
  longint unsigned accepted_cycle = 0;
  bit cut_by_reset = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // driven at the falling edge and sampled just after it, as in the AXI4-Lite master
  logic [DW-1:0] want_data = '0;
  logic want_valid = 1'b0;
  logic seen_rst_n;
  logic seen_ready;
  longint unsigned seen_cycle;

  initial begin
    tdata = '0;
    tvalid = 1'b0;
  end

  always @(negedge clk) begin
    tdata = want_data;
    tvalid = want_valid;
  end

  task automatic next_edge();
    @(negedge clk);
    #1;
    seen_rst_n = rst_n;
    seen_ready = tready;
    seen_cycle = cycle;
    @(posedge clk);
  endtask

  // wait at most max_cycles edges for the offered beat; it stays offered when not taken
  task automatic wait_accept(input int unsigned max_cycles, output bit accepted);
    int unsigned waited;
    accepted = 0;
    waited = 0;
    while (!accepted && waited < max_cycles) begin
      next_edge();
      waited++;
      if (!seen_rst_n) begin
        abandon();
        cut_by_reset = 1;
        return;
      end
      if (seen_ready) accepted = 1;
    end
    if (accepted) begin
      want_valid = 1'b0;
      sent++;
      accepted_cycle = seen_cycle;
    end
  endtask

  task automatic try_send(input logic [DW-1:0] data, input int unsigned max_cycles, output bit accepted);
    cut_by_reset = 0;
    want_data = data;
    want_valid = 1'b1;
    wait_accept(max_cycles, accepted);
  endtask

  task automatic send(input logic [DW-1:0] data, input int unsigned max_cycles = 200000);
    bit accepted;
    if (gap_max > 0) repeat ($urandom_range(gap_max)) next_edge();
    try_send(data, max_cycles, accepted);
    if (!accepted && !cut_by_reset) fail($sformatf("descriptor not accepted in %0d cycles", max_cycles));
  endtask

  function automatic void abandon();
    want_valid = 1'b0;
    tvalid = 1'b0;
  endfunction

endmodule
