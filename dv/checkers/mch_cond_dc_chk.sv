// Bound checker of one conditioner chain's DC accumulator under the freeze and hold
module mch_cond_dc_chk (
    clk,
    rst_n,
    chain_en,
    dc_en,
    slot,
    dc_hold,
    acc
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  localparam integer AccW = 2 * MCH_COND_DC_ACC_W;

  input wire clk;
  input wire rst_n;
  input wire chain_en;
  input wire dc_en;
  input wire slot;
  input wire dc_hold;
  input wire [AccW-1:0] acc;

  // a clear empties the estimate
  assert property (@(posedge clk) disable iff (!rst_n) !(chain_en && dc_en) |=> acc == '0)
  else $error("cond: DC accumulator not cleared");

  // the estimate moves only in an unheld slot
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_en && dc_en && !(slot && !dc_hold) |=> $stable(
      acc
  ))
  else $error("cond: DC estimate moved in a held slot or between slots");

endmodule
