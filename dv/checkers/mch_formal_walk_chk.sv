// Tracking's pilot walk: reads from the 4th cycle after a start, one per cycle without a snapshot
// write, in lattice order, and within (8 r + 23) / 3 cycles for r reads under the estimator's write
// rate unless the estimate pipeline holds the last read
module mch_formal_walk_chk (
    clk,
    rst_n,
    start_good,
    start_bad,
    rec_spacing,
    snap_busy,
    est_ready,
    state,
    age,
    n,
    size,
    spacing,
    req_valid,
    req_bin,
    pop
);

  `include "mch_all.vh"

  localparam [2:0] Walk = 3'd3;
  localparam int RateMost = 23;
  localparam int WaitLimit = 15;

  input wire clk;
  input wire rst_n;
  input wire start_good;
  input wire start_bad;
  input wire [MCH_DESC_PSPACE_W-1:0] rec_spacing;
  input wire snap_busy;
  input wire est_ready;
  input wire [2:0] state;
  input wire [3:0] age;
  input wire [MCH_BIN_W:0] n;
  input wire [MCH_BIN_W:0] size;
  input wire [MCH_DESC_PSPACE_W-1:0] spacing;
  input wire req_valid;
  input wire [MCH_BIN_W-1:0] req_bin;
  input wire pop;

  wire in_walk = (state == Walk);
  wire walk_last = (n + {{(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, spacing} >= size);
  wire read_now = in_walk && !snap_busy && (!walk_last || (age >= 4'd8 && est_ready));

  // write credit: 8 per snapshot write, less 5 a cycle, never below 0
  int rate_q;
  int rate_most;
  int rate_next;
  assign rate_next = (rate_q + (snap_busy ? 8 : 0) > 5) ? rate_q + (snap_busy ? 8 : 0) - 5 : 0;

  logic [2:0] since_start_q;
  int walk_cycles_q;
  int reads_q;
  logic [MCH_BIN_W:0] last_bin_q;
  logic read_q;
  logic pop_due_q;
  logic bad_pop_q;
  logic unheld_q;
  int walks;
  int held_walks;
  int held_now;
  int held_most;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= 0;
      rate_most <= 0;
      since_start_q <= '0;
      walk_cycles_q <= 0;
      reads_q <= 0;
      last_bin_q <= '0;
      read_q <= 1'b0;
      pop_due_q <= 1'b0;
      bad_pop_q <= 1'b0;
      unheld_q <= 1'b0;
      walks <= 0;
      held_walks <= 0;
      held_now <= 0;
      held_most <= 0;
    end else begin
      rate_q <= rate_next;
      if (rate_next > rate_most) rate_most <= rate_next;
      read_q <= read_now;
      pop_due_q <= read_now && walk_last;
      bad_pop_q <= start_bad;
      if (start_good) since_start_q <= 3'd1;
      else if (since_start_q != 3'd0 && since_start_q != 3'd7)
        since_start_q <= since_start_q + 3'd1;
      if (!in_walk) begin
        walk_cycles_q <= 0;
        reads_q <= 0;
        unheld_q <= 1'b1;
      end else begin
        walk_cycles_q <= walk_cycles_q + 1;
        reads_q <= reads_q + int'(read_now);
        unheld_q <= unheld_q && !(walk_last && !snap_busy && age >= 4'd8 && !est_ready);
      end
      if (read_now) last_bin_q <= n;
      if (read_now && walk_last) begin
        walks <= walks + 1;
        if (!unheld_q) held_walks <= held_walks + 1;
      end
      if (!in_walk) held_now <= 0;
      else if (walk_last && !snap_busy && age >= 4'd8 && !est_ready) held_now <= held_now + 1;
      if (held_now > held_most) held_most <= held_now;
    end
  end

  final begin
    $display("track: walks %0d, last read held by the estimate pipeline in %0d, at most %0d cycles",
             walks, held_walks, held_most);
    $display("track: snapshot write credit at most %0d of %0d", rate_most, RateMost);
  end

  a_walk_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_walk && walk_cycles_q == 0 |-> since_start_q == 3'd4);

  a_read_rule :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid == read_q)
  else $error("walk read not issued in a WALK cycle without a snapshot write");

  a_read_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_bin == last_bin_q[MCH_BIN_W-1:0] && last_bin_q < size);

  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (pop_due_q || bad_pop_q));

  a_walk_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_walk && unheld_q |->
      3 * walk_cycles_q <= 8 * reads_q + RateMost || (walk_last && walk_cycles_q <= WaitLimit))
  else $error("walk of %0d reads still running after %0d cycles", reads_q, walk_cycles_q);

  // the rules that the walk proof assumes: at most (5 L + 23) / 8 snapshot writes in any L cycles
  a_write_rate :
  assert property (@(posedge clk) disable iff (!rst_n) rate_next <= RateMost)
  else $error("snapshot write credit %0d above %0d", rate_next, RateMost);

  a_walk_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_good |-> rec_spacing >= 8 && rec_spacing <= 32);

endmodule
