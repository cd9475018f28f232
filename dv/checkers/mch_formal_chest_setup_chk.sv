// Channel estimator tap-power sum: bit 28 of the accumulator is never set
module mch_formal_chest_setup_chk #(
    parameter integer Q_W = 29
) (
    input logic clk,
    input logic rst_n,
    input logic full_first,
    input logic full_last,
    input logic [Q_W-1:0] q_acc
);

  // rule of the neighbours, which the proof assumes
  a_full_first_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) !(full_first && full_last));

  a_q_acc_range :
  assert property (@(posedge clk) disable iff (!rst_n) !q_acc[Q_W-1]);

endmodule
