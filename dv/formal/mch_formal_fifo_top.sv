// Free-running harness of one common FIFO
module mch_formal_fifo_top #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 4,
    parameter integer AW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_in,
    input wire fifo_pop
);

  wire [WIDTH-1:0] fifo_out;
  wire fifo_empty;
  wire [AW:0] fifo_count;

  mch_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(fifo_push),
      .fifo_in(fifo_in),
      .fifo_pop(fifo_pop),
      .fifo_out(fifo_out),
      .fifo_empty(fifo_empty),
      .fifo_count(fifo_count)
  );

  mch_formal_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(fifo_push),
      .fifo_in(fifo_in),
      .fifo_pop(fifo_pop),
      .fifo_out(fifo_out),
      .fifo_empty(fifo_empty),
      .fifo_count(fifo_count)
  );

endmodule
