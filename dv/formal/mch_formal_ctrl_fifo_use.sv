// Use of a controller FIFO: never pushed when full, never popped when empty
module mch_formal_ctrl_fifo_use #(
    parameter integer AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire fifo_pop,
    input wire fifo_empty,
    input wire fifo_full
);

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (!(fifo_push && fifo_full));
      assert (!(fifo_pop && fifo_empty));
    end
  end

endmodule
