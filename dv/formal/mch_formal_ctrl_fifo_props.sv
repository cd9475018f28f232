// Controller FIFO against a shift-register model
module mch_formal_ctrl_fifo_props #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_push_data,
    input wire fifo_pop,
    input wire [WIDTH-1:0] fifo_head,
    input wire fifo_empty,
    input wire fifo_full,
    input wire [AW:0] fifo_level
);

  localparam [AW:0] DEPTH_COUNT = DEPTH;

  reg init_q = 1'b1;
  reg [WIDTH-1:0] model_q[0:DEPTH-1];
  reg [AW:0] count_q;
  integer i;

  // a push on a full queue and a pop on an empty one are refused
  wire take = fifo_push & (count_q != DEPTH_COUNT);
  wire give = fifo_pop & (count_q != {(AW + 1) {1'b0}});

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(AW + 1) {1'b0}};
    end else begin
      count_q <= count_q + {{AW{1'b0}}, take} - {{AW{1'b0}}, give};
    end
  end

  always @(posedge clk) begin
    if (give) begin
      for (i = 0; i < DEPTH - 1; i = i + 1) begin
        model_q[i] <= model_q[i+1];
      end
    end
    if (take) begin
      model_q[give ? count_q - 1'b1 : count_q] <= fifo_push_data;
    end
  end

  // checks
  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (fifo_level == count_q);
      assert (fifo_empty == (count_q == {(AW + 1) {1'b0}}));
      assert (fifo_full == (count_q == DEPTH_COUNT));
      if (count_q != {(AW + 1) {1'b0}}) begin
        assert (fifo_head == model_q[0]);
      end
    end
  end

endmodule
