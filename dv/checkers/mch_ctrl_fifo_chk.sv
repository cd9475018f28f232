// Bound checker of the controller's flop FIFOs: no overflow, no underflow
module mch_ctrl_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_pop,
    input logic fifo_full,
    input logic fifo_empty
);

  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full);
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty);
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_full && fifo_empty));

endmodule
