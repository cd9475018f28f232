// Free-running harness of one controller FIFO
module mch_formal_ctrl_fifo_top #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 3,
    parameter integer AW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_push_data,
    input wire fifo_pop
);

  wire [WIDTH-1:0] fifo_head;
  wire fifo_empty;
  wire fifo_full;
  wire [AW:0] fifo_level;

  mch_ctrl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(fifo_push),
      .fifo_push_data(fifo_push_data),
      .fifo_pop(fifo_pop),
      .fifo_head(fifo_head),
      .fifo_empty(fifo_empty),
      .fifo_full(fifo_full),
      .fifo_level(fifo_level)
  );

  mch_formal_ctrl_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(fifo_push),
      .fifo_push_data(fifo_push_data),
      .fifo_pop(fifo_pop),
      .fifo_head(fifo_head),
      .fifo_empty(fifo_empty),
      .fifo_full(fifo_full),
      .fifo_level(fifo_level)
  );

endmodule
