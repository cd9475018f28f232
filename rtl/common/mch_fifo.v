// Small first-word-fall-through FIFO in flops with an occupancy count.
module mch_fifo (
    clk,
    rst_n,
    fifo_push,
    fifo_in,
    fifo_pop,
    fifo_out,
    fifo_empty,
    fifo_count
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 8;
  parameter integer AW = 3;

  input wire clk;
  input wire rst_n;
  input wire fifo_push;
  input wire [WIDTH-1:0] fifo_in;
  input wire fifo_pop;
  output wire [WIDTH-1:0] fifo_out;
  output wire fifo_empty;
  output reg [AW:0] fifo_count;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [AW-1:0] wr_ptr;
  reg [AW-1:0] rd_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
      fifo_count <= {(AW + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + {{AW{1'b0}}, fifo_push} - {{AW{1'b0}}, fifo_pop};
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[wr_ptr] <= fifo_in;
    end
  end

  assign fifo_out   = fifo_mem[rd_ptr];
  assign fifo_empty = (fifo_count == {(AW + 1) {1'b0}});

endmodule
