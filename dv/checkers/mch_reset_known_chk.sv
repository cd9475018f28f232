// Registers that reset must set: known in every cycle once reset has acted, so a run from an
// unknown start (+xstart) shows a register whose value relies on its initial state
module mch_reset_known_chk #(
    parameter integer WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] state
);

  // the reset acts at the first clock edge or falling rst_n
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  state_known :
  assert property (@(posedge clk) reset_applied |-> !$isunknown(state));

endmodule
