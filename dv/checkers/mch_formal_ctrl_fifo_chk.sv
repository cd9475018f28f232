// Controller FIFO against a shift-register model, and its use
module mch_formal_ctrl_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic [WIDTH-1:0] fifo_push_data,
    input logic fifo_pop,
    input logic [WIDTH-1:0] fifo_head,
    input logic fifo_empty,
    input logic fifo_full,
    input logic [AW:0] fifo_level
);

  localparam logic [AW:0] DEPTH_COUNT = DEPTH;

  logic [WIDTH-1:0] model_q[DEPTH];
  logic [AW:0] count_q;

  wire take = fifo_push & (count_q != DEPTH_COUNT);
  wire give = fifo_pop & (count_q != '0);

  // model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + (AW + 1)'(take) - (AW + 1)'(give);
    end
  end

  always_ff @(posedge clk) begin
    if (give) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        model_q[i] <= model_q[i+1];
      end
    end
    if (take) begin
      model_q[give ? count_q - 1'b1 : count_q] <= fifo_push_data;
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level == count_q);
  assert property (@(posedge clk) disable iff (!rst_n) fifo_empty == (count_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n) fifo_full == (count_q == DEPTH_COUNT));
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |-> fifo_head == model_q[0]);
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && fifo_full));
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_empty));

endmodule
