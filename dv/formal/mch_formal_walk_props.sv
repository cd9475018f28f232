// Tracking's pilot walk for the prover, bound into mch_track_walk: a started walk reads from its
// 4th cycle, reads the bins o, o + Df, ... below N in order, one in every cycle without a snapshot
// write, and under the estimator's write rate spends at most (8 r + 23) / 3 cycles on r reads, or
// 15 waiting for its last read, unless the estimate pipeline holds that read
module mch_formal_walk_props (
    clk,
    rst_n,
    start_good,
    start_bad,
    rec_spacing,
    snap_busy,
    est_ready,
    state,
    age,
    first,
    n,
    size,
    spacing,
    offset,
    req_valid,
    req_bin,
    pop
);

  `include "mch_all.vh"

  localparam [2:0] Idle = 3'd0;
  localparam [2:0] Table = 3'd1;
  localparam [2:0] Offset = 3'd2;
  localparam [2:0] Walk = 3'd3;
  localparam [2:0] Finish = 3'd4;
  localparam integer CountW = 13;
  localparam integer RateMost = 23;
  localparam integer WaitLimit = 15;

  input wire clk;
  input wire rst_n;
  input wire start_good;
  input wire start_bad;
  input wire [MCH_DESC_PSPACE_W-1:0] rec_spacing;
  input wire snap_busy;
  input wire est_ready;
  input wire [2:0] state;
  input wire [3:0] age;
  input wire first;
  input wire [MCH_BIN_W:0] n;
  input wire [MCH_BIN_W:0] size;
  input wire [MCH_DESC_PSPACE_W-1:0] spacing;
  input wire [MCH_PAT_W-1:0] offset;
  input wire req_valid;
  input wire [MCH_BIN_W-1:0] req_bin;
  input wire pop;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire in_walk = (state == Walk);
  wire [MCH_BIN_W:0] n_next = n + {{(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, spacing};
  wire walk_last = (n_next >= size);
  wire read_now = in_walk & ~snap_busy & (~walk_last | (age >= 4'd8 & est_ready));

  // ghost: the write credit (8 per snapshot write, less 5 a cycle, never below 0) and the run of
  // writes in consecutive cycles
  reg [5:0] rate_q;
  reg [3:0] run_q;
  wire [6:0] rate_sum = {1'b0, rate_q} + (snap_busy ? 7'd8 : 7'd0);
  wire [6:0] rate_next = (rate_sum >= 7'd5) ? rate_sum - 7'd5 : 7'd0;

  // ghost: cycles since the start, cycles in WALK, its reads, writes and other cycles, the bin of
  // the last read, and whether the estimate pipeline has held the last read
  reg [2:0] since_start_q;
  reg [CountW-1:0] walk_cycles_q;
  reg [CountW-1:0] reads_q;
  reg [CountW-1:0] writes_q;
  reg [CountW-1:0] idle_q;
  reg [MCH_BIN_W:0] last_bin_q;
  reg read_q;
  reg pop_due_q;
  reg bad_pop_q;
  reg unheld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= 6'd0;
      run_q <= 4'd0;
      since_start_q <= 3'd0;
      walk_cycles_q <= {CountW{1'b0}};
      reads_q <= {CountW{1'b0}};
      writes_q <= {CountW{1'b0}};
      idle_q <= {CountW{1'b0}};
      last_bin_q <= {(MCH_BIN_W + 1) {1'b0}};
      read_q <= 1'b0;
      pop_due_q <= 1'b0;
      bad_pop_q <= 1'b0;
      unheld_q <= 1'b0;
    end else begin
      bad_pop_q <= start_bad;
      rate_q <= rate_next[5:0];
      run_q <= snap_busy ? ((run_q == 4'd15) ? run_q : run_q + 4'd1) : 4'd0;
      read_q <= read_now;
      pop_due_q <= read_now & walk_last;
      if (start_good) begin
        since_start_q <= 3'd1;
      end else if (since_start_q != 3'd0 && since_start_q != 3'd7) begin
        since_start_q <= since_start_q + 3'd1;
      end
      if (!in_walk) begin
        walk_cycles_q <= {CountW{1'b0}};
        reads_q <= {CountW{1'b0}};
        writes_q <= {CountW{1'b0}};
        idle_q <= {CountW{1'b0}};
        unheld_q <= 1'b1;
      end else begin
        if (walk_cycles_q != {CountW{1'b1}}) begin
          walk_cycles_q <= walk_cycles_q + 1'b1;
        end
        reads_q <= reads_q + read_now;
        writes_q <= writes_q + snap_busy;
        idle_q <= idle_q + (!read_now && !snap_busy);
        unheld_q <= unheld_q & ~(walk_last & ~snap_busy & age >= 4'd8 & ~est_ready);
      end
      if (read_now) begin
        last_bin_q <= n;
      end
    end
  end

  wire [CountW+3:0] spent = {3'b000, walk_cycles_q} + {2'b00, walk_cycles_q, 1'b0};
  wire [CountW+3:0] budget = {reads_q, 3'b000} + RateMost;
  wire [CountW+3:0] credit = {1'b0, writes_q, 3'b000};
  wire [CountW+3:0] drain = {3'b000, walk_cycles_q} + {1'b0, walk_cycles_q, 2'b00} + rate_q;

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end

    // the estimator's write rate (at most (5 L + 23) / 8 writes in any L cycles), and a legal pilot
    // spacing in the burst's copy
    assume (rate_next <= RateMost);
    if (start_good) begin
      assume (rec_spacing >= 6'd8 && rec_spacing <= 6'd32);
    end

    if (rst_n && !init_q) begin
      // a good start reaches WALK 4 cycles later
      if (in_walk && walk_cycles_q == 0) begin
        assert (since_start_q == 3'd4);
      end

      // one read for every WALK cycle without a write, in lattice order, and the pop with the
      // last bin below N
      assert (req_valid == read_q);
      if (req_valid) begin
        assert (req_bin == last_bin_q[MCH_BIN_W-1:0] && last_bin_q < size);
      end
      assert (pop == (pop_due_q || bad_pop_q));

      // under the write rate, and unless the estimate pipeline has held the last read, a walk of
      // r reads has spent at most (8 r + 23) / 3 cycles, or waits up to its 15th for the last read
      if (in_walk && unheld_q) begin
        assert (spent <= budget || (walk_last && walk_cycles_q <= WaitLimit));
      end

      // a walk ends, and one comes within two cycles of its budget
      cover (pop_due_q);
      cover (in_walk && unheld_q && !walk_last && spent + 4'd6 > budget);

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants
      assert (state <= Finish);
      if (state == Table) begin
        assert (since_start_q == 3'd1 || since_start_q == 3'd2);
      end
      if (state == Offset) begin
        assert (since_start_q == 3'd3);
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
        if (unheld_q) begin
          assert (walk_cycles_q <= 13'd1400);
          assert (walk_cycles_q == reads_q + writes_q + idle_q);
          assert (credit <= drain);
        end
        if (unheld_q && idle_q != 0) begin
          assert (walk_last);
        end
        if (unheld_q && walk_last && idle_q != 0 && walk_cycles_q >= 13'd8) begin
          assert ({9'd0, run_q} + 13'd8 >= walk_cycles_q);
        end
      end
      assert (rate_q <= RateMost);
      assert ({2'b00, run_q} + {1'b0, run_q, 1'b0} <= {1'b0, rate_q});
      if (req_valid) begin
        assert (last_bin_q < size);
      end
`endif
    end
  end

endmodule
