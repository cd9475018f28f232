// Tracking's walk with its estimate pipeline: the dividers release the last read 37 cycles after
// the symbol's first walk request, so a walk of r reads spends at most (8 r + 23) / 3 WALK cycles,
// or 52 while its last read is due
module mch_formal_walk_est_chk (
    clk,
    rst_n,
    snap_busy,
    head_tag,
    start_good,
    start_bad,
    state,
    age,
    n,
    size,
    spacing,
    beat_issue,
    req_first,
    est_ready
);

  `include "mch_all.vh"

  localparam [2:0] Walk = 3'd3;
  localparam int ReadyAt = 37;
  localparam int HoldLimit = 52;
  localparam int RateMost = 23;

  input wire clk;
  input wire rst_n;
  input wire snap_busy;
  input wire [MCH_TAG_W-1:0] head_tag;
  input wire start_good;
  input wire start_bad;
  input wire [2:0] state;
  input wire [3:0] age;
  input wire [MCH_BIN_W:0] n;
  input wire [MCH_BIN_W:0] size;
  input wire [MCH_DESC_PSPACE_W-1:0] spacing;
  input wire beat_issue;
  input wire req_first;
  input wire est_ready;

  wire in_walk = (state == Walk);
  wire walk_last = (n + {{(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, spacing} >= size);
  wire read_now = in_walk && !snap_busy && (!walk_last || (age >= 4'd8 && est_ready));

  logic seen_q;
  int since_q;
  int walk_cycles_q;
  int reads_q;
  int longest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      since_q <= 0;
      walk_cycles_q <= 0;
      reads_q <= 0;
      longest <= 0;
    end else begin
      if (beat_issue && req_first) begin
        seen_q  <= 1'b1;
        since_q <= 1;
      end else if (seen_q) begin
        since_q <= since_q + 1;
      end
      if (!in_walk) begin
        walk_cycles_q <= 0;
        reads_q <= 0;
      end else begin
        walk_cycles_q <= walk_cycles_q + 1;
        reads_q <= reads_q + int'(read_now);
      end
      if (read_now && walk_last && walk_cycles_q > longest) longest <= walk_cycles_q;
    end
  end

  final begin
    $display("track: longest walk %0d cycles to its last read", longest);
  end

  a_estimate_ready :
  assert property (@(posedge clk) disable iff (!rst_n) seen_q && since_q >= ReadyAt |-> est_ready)
  else $error("estimate pipeline not ready %0d cycles after the first walk request", since_q);

  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_walk |-> 3 * walk_cycles_q <= 8 * reads_q + RateMost ||
      (walk_last && walk_cycles_q <= HoldLimit))
  else $error("walk of %0d reads still running after %0d cycles", reads_q, walk_cycles_q);

  // the rule of the reorder buffer that the proof assumes
  a_walk_head_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_good || start_bad |-> head_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);

endmodule
