// Bound checker of the output pass: hold queue, pilot-delta queue and prefetch buffer
module mch_chest_outp_chk (
    clk,
    rst_n,
    push,
    hq_full,
    wr_ptr,
    rel_ptr,
    rd_ptr,
    rd_issue,
    pf_count,
    pf_pop,
    take_pilot,
    push_pilot,
    dq_wr,
    dq_rd
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  localparam integer HQ_AW = MCH_CHEST_HOLD_AW;
  localparam integer DQ_AW = 4;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire hq_full;
  input wire [HQ_AW:0] wr_ptr;
  input wire [HQ_AW:0] rel_ptr;
  input wire [HQ_AW:0] rd_ptr;
  input wire rd_issue;
  input wire [2:0] pf_count;
  input wire pf_pop;
  input wire take_pilot;
  input wire push_pilot;
  input wire [DQ_AW:0] dq_wr;
  input wire [DQ_AW:0] dq_rd;

  // occupancies, modulo the pointer width
  wire [HQ_AW:0] held = wr_ptr - rd_ptr;
  wire [HQ_AW:0] waiting = wr_ptr - rel_ptr;
  wire [DQ_AW:0] deltas = dq_wr - dq_rd;

  // hold queue: never pushed when full, reads only released entries
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !hq_full);
  assert property (@(posedge clk) disable iff (!rst_n) held <= MCH_CHEST_HOLD_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= held);
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> (rd_ptr != rel_ptr));

  // prefetch buffer within its four entries
  assert property (@(posedge clk) disable iff (!rst_n) pf_count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) pf_pop |-> (pf_count != 3'd0));

  // pilot deltas: one per pilot, never overrun, never taken before they exist
  assert property (@(posedge clk) disable iff (!rst_n) deltas <= 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n) take_pilot |-> (dq_wr != dq_rd));
  assert property (@(posedge clk) disable iff (!rst_n) push_pilot |-> (deltas < 5'd16));

  // a full hold queue is reached, and pilots wait beside it
  cover property (@(posedge clk) disable iff (!rst_n) hq_full);
  cover property (@(posedge clk) disable iff (!rst_n) deltas >= 5'd4);

endmodule
