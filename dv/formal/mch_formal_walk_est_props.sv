// Tracking's pilot walk with its estimate pipeline, for the prover, bound into mch_track: the
// dividers that the last read waits for finish 37 cycles after the symbol's first walk
// request, so under the estimator's write rate a walk of r reads has spent at most (8 r + 23) / 3
// WALK cycles, or 52 while its last read is due
module mch_formal_walk_est_props (
    clk,
    rst_n,
    snap_busy,
    head_tag,
    start_good,
    start_bad,
    rec_spacing,
    state,
    age,
    n,
    size,
    spacing,
    offset,
    first,
    tag,
    beat_issue,
    req_first,
    beat_valid_pipe,
    beat_first_pipe,
    beat_kind_pipe,
    valid_s1,
    first_s1,
    kind_s1,
    fresh_s2,
    fresh_s3,
    geo_step,
    rs_count,
    ru_count,
    ru_busy_q,
    est_ready
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam [2:0] Idle = 3'd0;
  localparam [2:0] Table = 3'd1;
  localparam [2:0] Offset = 3'd2;
  localparam [2:0] Walk = 3'd3;
  localparam [2:0] Finish = 3'd4;
  localparam integer Lat = MCH_REO_WALK_LAT;
  localparam integer CountW = 13;
  localparam integer RateMost = 23;
  localparam [5:0] ReadyAt = 6'd37;
  localparam [CountW-1:0] HoldLimit = 13'd52;
  localparam [CountW-1:0] FirstLast = 13'd7;

  input wire clk;
  input wire rst_n;
  input wire snap_busy;
  input wire [MCH_TAG_W-1:0] head_tag;
  input wire start_good;
  input wire start_bad;
  input wire [MCH_DESC_PSPACE_W-1:0] rec_spacing;
  input wire [2:0] state;
  input wire [3:0] age;
  input wire [MCH_BIN_W:0] n;
  input wire [MCH_BIN_W:0] size;
  input wire [MCH_DESC_PSPACE_W-1:0] spacing;
  input wire [MCH_PAT_W-1:0] offset;
  input wire first;
  input wire [MCH_TAG_W-1:0] tag;
  input wire beat_issue;
  input wire req_first;
  input wire [Lat-1:0] beat_valid_pipe;
  input wire [Lat-1:0] beat_first_pipe;
  input wire [Lat*MCH_KIND_W-1:0] beat_kind_pipe;
  input wire valid_s1;
  input wire first_s1;
  input wire [MCH_KIND_W-1:0] kind_s1;
  input wire fresh_s2;
  input wire fresh_s3;
  input wire [5:0] geo_step;
  input wire [5:0] rs_count;
  input wire [5:0] ru_count;
  input wire ru_busy_q;
  input wire est_ready;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire in_walk = (state == Walk);
  wire [MCH_BIN_W:0] n_next = n + {{(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, spacing};
  wire walk_last = (n_next >= size);
  wire read_now = in_walk & ~snap_busy & (~walk_last | (age >= 4'd8 & est_ready));

  // the estimator's write credit (8 per snapshot write, less 5 a cycle, never below 0) and the run
  // of writes in consecutive cycles
  reg [5:0] rate_q;
  reg [3:0] run_q;
  wire [6:0] rate_sum = {1'b0, rate_q} + (snap_busy ? 7'd8 : 7'd0);
  wire [6:0] rate_next = (rate_sum >= 7'd5) ? rate_sum - 7'd5 : 7'd0;
  integer i;

  // ghost: cycles since the last first-marked walk request (saturating), cycles, reads, writes and
  // other cycles of the walk, and the WALK cycle of its first read
  wire first_request = beat_issue & req_first;
  reg seen_q;
  reg was_ready_q;
  reg [5:0] since_q;
  reg [CountW-1:0] walk_cycles_q;
  reg [CountW-1:0] reads_q;
  reg [CountW-1:0] walk_writes_q;
  reg [CountW-1:0] idle_q;
  reg [CountW-1:0] first_at_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= 6'd0;
      run_q <= 4'd0;
      seen_q <= 1'b0;
      was_ready_q <= 1'b0;
      since_q <= 6'd0;
      walk_cycles_q <= {CountW{1'b0}};
      reads_q <= {CountW{1'b0}};
      walk_writes_q <= {CountW{1'b0}};
      idle_q <= {CountW{1'b0}};
      first_at_q <= {CountW{1'b0}};
    end else begin
      rate_q <= rate_next[5:0];
      run_q <= snap_busy ? ((run_q == 4'd15) ? run_q : run_q + 4'd1) : 4'd0;
      if (first_request) begin
        seen_q <= 1'b1;
        was_ready_q <= est_ready;
        since_q <= 6'd1;
      end else if (seen_q && since_q != 6'd63) begin
        since_q <= since_q + 6'd1;
      end
      if (!in_walk) begin
        walk_cycles_q <= {CountW{1'b0}};
        reads_q <= {CountW{1'b0}};
        walk_writes_q <= {CountW{1'b0}};
        idle_q <= {CountW{1'b0}};
      end else begin
        if (walk_cycles_q != {CountW{1'b1}}) begin
          walk_cycles_q <= walk_cycles_q + 1'b1;
        end
        reads_q <= reads_q + read_now;
        walk_writes_q <= walk_writes_q + snap_busy;
        idle_q <= idle_q + (!read_now && !snap_busy);
        if (read_now && reads_q == 0) begin
          first_at_q <= walk_cycles_q;
        end
      end
    end
  end

  wire [CountW+3:0] spent = {3'b000, walk_cycles_q} + {2'b00, walk_cycles_q, 1'b0};
  wire [CountW+3:0] budget = {reads_q, 3'b000} + RateMost;
  wire [CountW+3:0] credit = {1'b0, walk_writes_q, 3'b000};
  wire [CountW+3:0] drain = {3'b000, walk_cycles_q} + {1'b0, walk_cycles_q, 2'b00} + rate_q;
  wire [5:0] m = since_q;

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end

    // the estimator's write rate, a legal pilot spacing, and DATA records at the walk head
    assume (rate_next <= RateMost);
    if (start_good) begin
      assume (rec_spacing >= 6'd8 && rec_spacing <= 6'd32);
    end
    if (start_good || start_bad) begin
      assume (head_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
    end

    if (rst_n && !init_q) begin
      // the estimate is ready 37 cycles after the symbol's first walk request, and a walk of r
      // reads has spent at most (8 r + 23) / 3 cycles, or 52 while its last read is due
      if (seen_q && m >= ReadyAt) begin
        assert (est_ready);
      end
      if (in_walk) begin
        assert (spent <= budget || (walk_last && walk_cycles_q <= HoldLimit));
      end

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants: the walk
      assert (state <= Finish);
      if (state != Idle) begin
        assert (tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
      end
      if (state == Table || state == Offset || in_walk) begin
        assert (spacing >= 6'd8 && spacing <= 6'd32);
        assert (size >= 13'd256 && size <= 13'd4096);
      end
      if (in_walk) begin
        assert (age == ((walk_cycles_q >= 13'd15) ? 4'd15 : walk_cycles_q[3:0]));
        assert (offset < spacing);
        assert (n < size);
        assert (n == offset + reads_q * spacing);
        assert (first == (reads_q == 0));
        assert (walk_cycles_q >= reads_q);
        assert ({8'd0, reads_q} * {15'd0, spacing} < {8'd0, size});
        assert (walk_cycles_q <= 13'd1400);
        assert (walk_cycles_q == reads_q + walk_writes_q + idle_q);
        assert (credit <= drain);
        if (idle_q != 0) begin
          assert (walk_last);
        end
        if (walk_last && idle_q != 0 && reads_q != 0 && walk_cycles_q > first_at_q + ReadyAt) begin
          assert ({9'd0, run_q} + first_at_q + ReadyAt + 1'b1 >= walk_cycles_q);
        end
      end
      assert (rate_q <= RateMost);
      assert ({2'b00, run_q} + {1'b0, run_q, 1'b0} <= {1'b0, rate_q});
      if (in_walk && reads_q == 0) begin
        assert (walk_cycles_q <= FirstLast);
        assert ({9'd0, run_q} >= walk_cycles_q);
      end

      // strengthening invariants: the first-marked beat through the walk delay and the estimate
      // pipeline's start, geometry and dividers
      for (i = 0; i < Lat; i = i + 1) begin
        assert ((beat_valid_pipe[i] && beat_first_pipe[i]) == (seen_q && m == i + 1));
        if (beat_valid_pipe[i]) begin
          assert (beat_kind_pipe[i*MCH_KIND_W+:MCH_KIND_W] == MCH_KIND_DATA);
        end
      end
      assert ((valid_s1 && first_s1) == (seen_q && m == Lat + 1));
      if (valid_s1) begin
        assert (kind_s1 == MCH_KIND_DATA);
      end
      assert (fresh_s2 == (seen_q && m == Lat + 2));
      assert (fresh_s3 == (seen_q && m == Lat + 3));
      for (i = 0; i < 6; i = i + 1) begin
        assert (geo_step[i] == (seen_q && m == Lat + 4 + i));
      end
      assert (rs_count == ((seen_q && m >= 6'd6 && m <= 6'd31) ? 6'd32 - m : 6'd0));
      assert (ru_count == ((seen_q && m >= 6'd14 && m <= 6'd35) ? 6'd36 - m : 6'd0));
      assert (ru_busy_q == (seen_q && m >= 6'd7 && m <= 6'd36));
      assert (est_ready == (seen_q && (m >= ReadyAt || (m <= 6'd5 && was_ready_q))));
      assert (seen_q ? (m != 0) : (m == 0));
      if (state == Idle && seen_q) begin
        assert (m >= 6'd9);
      end
      if (state == Finish && seen_q) begin
        assert (m >= {2'b00, age});
      end
      if (state == Table || state == Offset || (in_walk && reads_q == 0)) begin
        assert (!seen_q || m >= 6'd36);
      end
      if (in_walk && reads_q != 0) begin
        assert (first_at_q <= FirstLast);
        assert (walk_cycles_q >= first_at_q + reads_q);
        if (walk_cycles_q == first_at_q + 1'b1) begin
          assert (first_request);
        end else begin
          assert (seen_q && (m == 6'd63 || walk_cycles_q == {7'd0, m} + first_at_q + 1'b1));
        end
      end
`endif
    end
  end

endmodule
