// Bound checker of the integer offset unit: grid store sharing, lending and results
module mch_ioff_chk (
    clk,
    rst_n,
    ioff_in_take,
    ioff_in_ready,
    ioff_in_tag,
    ioff_g_valid,
    ioff_g,
    grid_write,
    grid_own_read,
    grid_lend_read,
    own_held,
    lent_held,
    copy_ready,
    copy_ctx
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire ioff_in_take;
  input wire ioff_in_ready;
  input wire [MCH_TAG_W-1:0] ioff_in_tag;
  input wire ioff_g_valid;
  input wire [MCH_G_W-1:0] ioff_g;
  input wire grid_write;
  input wire grid_own_read;
  input wire grid_lend_read;
  input wire own_held;
  input wire lent_held;
  input wire copy_ready;
  input wire [MCH_CTX_W-1:0] copy_ctx;

  wire in_short = (ioff_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_SHORT);

  // one user of the unit's own single-port bank a cycle
  a_grid_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(grid_write && grid_own_read));

  // a short preamble never overwrites a lent bank
  a_short_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (ioff_in_take && in_short) |-> !own_held);

  // a good FULL window is searched with its own burst's record copy
  a_full_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    ioff_in_take && ioff_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_FULL &&
    !ioff_in_tag[MCH_TAG_BAD_BIT] |->
    copy_ready && copy_ctx == ioff_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]);

  // the channel estimator reads only while a bank is lent
  a_lend_read :
  assert property (@(posedge clk) disable iff (!rst_n) grid_lend_read |-> lent_held);

  // The estimator ends a pass before it takes the next FULL window, so only one bank is ever
  // lent and a SHORT window never waits.
  a_one_lent :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_held && lent_held));

  // results are single pulses inside the search range
  a_g_range :
  assert property (@(posedge clk) disable iff (!rst_n) ioff_g_valid |-> ($signed(
      ioff_g
  ) >= -9 && $signed(
      ioff_g
  ) <= 9));
  a_g_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ioff_g_valid |=> !ioff_g_valid);

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // nothing is taken and nothing leaves while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> (!ioff_g_valid && !ioff_in_take));

endmodule
