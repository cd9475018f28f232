// Bound checker of the AGC loop offset: moves only where an update reaches the samples
module mch_cond_agc_chk (
    clk,
    rst_n,
    agc_event,
    agc_chain_en,
    reached,
    level_step,
    offset_q,
    pending_q
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire agc_event;
  input wire agc_chain_en;
  input wire reached;
  input wire level_step;
  input wire [MCH_COND_OFFSET_W-1:0] offset_q;
  input wire [MCH_COND_OFFSET_W-1:0] pending_q;

  a_offset_moves_when_reached :
  assert property (@(posedge clk) disable iff (!rst_n) offset_q != $past(
      offset_q
  ) |-> $past(
      agc_event && reached
  ) || $past(
      !agc_chain_en
  ))
  else $error("cond: loop offset moved outside the slot where a step reaches the samples");

  a_pending_cleared_when_reached :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      agc_event && reached
  ) |-> pending_q == '0)
  else $error("cond: pending offset kept after it reached the samples");

  a_level_step_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      agc_event && level_step
  ) |-> pending_q == '0)
  else $error("cond: a preset or manual step entered the loop offset");

  a_disabled_chain_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !agc_chain_en
  ) |-> offset_q == '0 && pending_q == '0)
  else $error("cond: disabled chain keeps a loop offset");

endmodule
