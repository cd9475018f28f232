// Common FIFO against a shift-register model, and its users' rule
module mch_formal_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic [WIDTH-1:0] fifo_in,
    input logic fifo_pop,
    input logic [WIDTH-1:0] fifo_out,
    input logic fifo_empty,
    input logic [AW:0] fifo_count
);

  localparam logic [AW:0] DEPTH_COUNT = DEPTH;

  logic [WIDTH-1:0] model_q[DEPTH];
  logic [AW:0] count_q;

  // model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + (AW + 1)'(fifo_push) - (AW + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && fifo_pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        model_q[i] <= model_q[i+1];
      end
    end
    if (rst_n && fifo_push) begin
      model_q[fifo_pop ? count_q - 1'b1 : count_q] <= fifo_in;
    end
  end

  // users' rule: no push into a full FIFO unless the head leaves, no pop when empty
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> count_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && !fifo_pop |-> count_q != DEPTH_COUNT);

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count == count_q);
  assert property (@(posedge clk) disable iff (!rst_n) fifo_empty == (count_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |-> fifo_out == model_q[0]);

endmodule
