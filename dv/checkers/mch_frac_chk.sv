// Bound checker of the fractional estimator: one decision at a time, fixed latency, status
module mch_frac_chk (
    clk,
    rst_n,
    frac_in_valid,
    frac_dec_valid,
    frac_dec_status,
    frac_dec_frac,
    busy_q
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire frac_in_valid;
  input wire frac_dec_valid;
  input wire [MCH_STATUS_W-1:0] frac_dec_status;
  input wire [MCH_FRAC_W-1:0] frac_dec_frac;
  input wire busy_q;

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !frac_dec_valid);

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) frac_in_valid |-> !busy_q);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    frac_in_valid |-> ##MCH_ACQ_FRAC_LATENCY frac_dec_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) frac_dec_valid |-> $past(
      frac_in_valid, MCH_ACQ_FRAC_LATENCY
  ));

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    frac_dec_valid |-> frac_dec_status == MCH_STATUS_OK || frac_dec_status == MCH_STATUS_TIMEOUT);

  // the offset is wrapped into [-2, 2): its top two bits agree
  a_frac_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    frac_dec_valid |-> frac_dec_frac[MCH_FRAC_W-1] == frac_dec_frac[MCH_FRAC_W-2]);

endmodule
