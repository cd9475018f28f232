// Common FIFO against a shift-register model, under its users' rule
module mch_formal_fifo_props #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_in,
    input wire fifo_pop,
    input wire [WIDTH-1:0] fifo_out,
    input wire fifo_empty,
    input wire [AW:0] fifo_count
);

  localparam [AW:0] DEPTH_COUNT = DEPTH;

  reg init_q = 1'b1;
  reg [WIDTH-1:0] model_q[0:DEPTH-1];
  reg [AW:0] count_q;
  integer i;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // users' rule: no push into a full FIFO unless the head leaves, no pop when empty
  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!fifo_pop || count_q != {(AW + 1) {1'b0}});
      assume (!fifo_push || fifo_pop || count_q != DEPTH_COUNT);
    end
  end

  // model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(AW + 1) {1'b0}};
    end else begin
      count_q <= count_q + {{AW{1'b0}}, fifo_push} - {{AW{1'b0}}, fifo_pop};
    end
  end

  always @(posedge clk) begin
    if (rst_n && fifo_pop) begin
      for (i = 0; i < DEPTH - 1; i = i + 1) begin
        model_q[i] <= model_q[i+1];
      end
    end
    if (rst_n && fifo_push) begin
      model_q[fifo_pop ? count_q - 1'b1 : count_q] <= fifo_in;
    end
  end

  // checks
  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (fifo_count == count_q);
      assert (fifo_empty == (count_q == {(AW + 1) {1'b0}}));
      if (count_q != {(AW + 1) {1'b0}}) begin
        assert (fifo_out == model_q[0]);
      end
    end
  end

endmodule
