// Bound checker of the output pass: hold queue, pilot-delta queue and prefetch buffer
module mch_chest_outp_chk (
    clk,
    rst_n,
    push,
    push_bad,
    push_half_end,
    seg_open,
    seg_dist,
    hq_full,
    wr_ptr,
    rel_ptr,
    rd_ptr,
    rd_issue,
    rd_pipe,
    pf_count,
    pf_wr,
    pf_rd,
    pf_pop,
    take_pilot,
    push_pilot,
    dq_wr,
    dq_rd
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  localparam integer HQ_AW = MCH_CHEST_HOLD_AW;
  localparam integer PTR_W = HQ_AW + 1;
  localparam integer DQ_AW = 4;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire push_bad;
  input wire push_half_end;
  input wire seg_open;
  input wire [MCH_CHEST_DF_W-1:0] seg_dist;
  input wire hq_full;
  input wire [HQ_AW:0] wr_ptr;
  input wire [HQ_AW:0] rel_ptr;
  input wire [HQ_AW:0] rd_ptr;
  input wire rd_issue;
  input wire [1:0] rd_pipe;
  input wire [2:0] pf_count;
  input wire [1:0] pf_wr;
  input wire [1:0] pf_rd;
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

  // releases: the held entries are the open segment, a pilot releases every entry ahead of it,
  // a bad beat or the last beat of a half releases all, and the release pointer never passes the
  // write pointer or steps back
  wire [7:0] seg_len = seg_open ? seg_dist + 8'd1 : 8'd0;
  assert property (@(posedge clk) disable iff (!rst_n) seg_len == {{(7 - HQ_AW) {1'b0}}, waiting});
  assert property (@(posedge clk) disable iff (!rst_n)
      push_pilot && !push_half_end |=> waiting == 1);
  assert property (@(posedge clk) disable iff (!rst_n) push && (push_bad || push_half_end) |=> waiting == 0);
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(rel_ptr - $past(rel_ptr)) <= PTR_W'(wr_ptr - $past(rel_ptr)));

  // prefetch buffer within its four entries, reads in flight included
  assert property (@(posedge clk) disable iff (!rst_n) pf_count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) pf_count + rd_pipe[0] + rd_pipe[1] <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) 2'(pf_wr - pf_rd) == pf_count[1:0]);
  assert property (@(posedge clk) disable iff (!rst_n) pf_pop |-> (pf_count != 3'd0));

  // pilot deltas: one per pilot, never overrun, never taken before they exist
  assert property (@(posedge clk) disable iff (!rst_n) deltas <= 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n) take_pilot |-> (dq_wr != dq_rd));
  assert property (@(posedge clk) disable iff (!rst_n) push_pilot |-> (deltas < 5'd16));

  // a full hold queue is reached, and pilots wait beside it
  cover property (@(posedge clk) disable iff (!rst_n) hq_full);
  cover property (@(posedge clk) disable iff (!rst_n) deltas >= 5'd4);

endmodule
