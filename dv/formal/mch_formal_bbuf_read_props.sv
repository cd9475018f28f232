// Burst buffer read start and window length for the prover, bound into mch_bbuf: a job's first
// window is fixed within 5 cycles, a later one in the first read slot 2 cycles after the previous
// window's last read that finds its record, and a fixed window whose samples are in is read from
// its 4th cycle in every read slot while the read port is ready
module mch_formal_bbuf_read_props (
    clk,
    rst_n,
    rd_ready,
    job_nlog2,
    rslot,
    ram_index,
    queue_count,
    queue_wr,
    queue_rd,
    meta_valid,
    meta_two,
    state,
    k,
    fine_k,
    last_k,
    final_window,
    job_take,
    fix,
    rec_ready,
    issue,
    win_end,
    burst_end,
    done_valid,
    job_ready,
    first_issue,
    remain,
    n,
    pos,
    win_start,
    win_last,
    setup_age,
    full_now,
    avail_now
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  localparam integer NW = MCH_NLOG2_MAX + 2;
  localparam integer CountW = MCH_BBUF_QUEUE_AW + 1;
  localparam integer AgeW = 14;
  localparam [MCH_BBUF_IDX_W-1:0] AheadMax = 32'h0010_0000;

  input wire clk;
  input wire rst_n;
  input wire rd_ready;
  input wire [MCH_NLOG2_W-1:0] job_nlog2;
  input wire rslot;
  input wire [MCH_BBUF_IDX_W-1:0] ram_index;
  input wire [CountW-1:0] queue_count;
  input wire [MCH_BBUF_QUEUE_AW-1:0] queue_wr;
  input wire [MCH_BBUF_QUEUE_AW-1:0] queue_rd;
  input wire [1:0] meta_valid;
  input wire [1:0] meta_two;
  input wire [MCH_BBUF_ST_W-1:0] state;
  input wire [MCH_BBUF_DSYM_W-1:0] k;
  input wire [MCH_BBUF_DSYM_W-1:0] fine_k;
  input wire [MCH_BBUF_DSYM_W-1:0] last_k;
  input wire final_window;
  input wire job_take;
  input wire fix;
  input wire rec_ready;
  input wire issue;
  input wire win_end;
  input wire burst_end;
  input wire done_valid;
  input wire job_ready;
  input wire first_issue;
  input wire [NW-1:0] remain;
  input wire [NW-1:0] n;
  input wire [MCH_BBUF_IDX_W-1:0] pos;
  input wire [MCH_BBUF_IDX_W-1:0] win_start;
  input wire [MCH_BBUF_IDX_W-1:0] win_last;
  input wire [1:0] setup_age;
  input wire full_now;
  input wire avail_now;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire in_setup = (state == MCH_BBUF_ST_SETUP);
  wire in_place = (state == MCH_BBUF_ST_PLACE);
  wire in_read = (state == MCH_BBUF_ST_READ);
  wire [MCH_BBUF_IDX_W-1:0] n_ext = {{(MCH_BBUF_IDX_W - NW) {1'b0}}, n};
  wire [MCH_BBUF_IDX_W-1:0] last_pair = (win_start + n_ext - 1'b1) | 32'd1;

  // The placed window is written when the RAM index has passed its last pair. The lead is capped
  // at 2^20 so that the distance, taken modulo 2^32, stays positive at every read of the window.
  wire [MCH_BBUF_IDX_W-1:0] ahead = ram_index - last_pair;
  wire written = (ahead != 0) && (ahead <= AheadMax);

  // ghost: cycles since the job handshake, until its first window is fixed
  reg [2:0] job_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_age_q <= 3'd0;
    end else if (job_take) begin
      job_age_q <= 3'd1;
    end else if (job_age_q != 3'd0 && job_age_q != 3'd7) begin
      job_age_q <= job_age_q + 3'd1;
    end
  end

  // ghost: cycles since the previous window's last read, while the next one waits
  reg [1:0] due_age_q;
  reg done_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_age_q  <= 2'd0;
      done_due_q <= 1'b0;
    end else begin
      done_due_q <= burst_end;
      if (win_end) begin
        due_age_q <= 2'd1;
      end else if (due_age_q != 2'd0 && due_age_q != 2'd3) begin
        due_age_q <= due_age_q + 2'd1;
      end
    end
  end

  // ghost: cycles since the window was fixed, whether every cycle since then had the read port
  // ready and, once placed, the window written, and whether the window starts at an odd index
  reg [AgeW-1:0] age_q;
  reg clean_q;
  reg odd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= {AgeW{1'b0}};
      clean_q <= 1'b0;
      odd_q   <= 1'b0;
    end else if (fix) begin
      age_q   <= {{(AgeW - 1) {1'b0}}, 1'b1};
      clean_q <= rd_ready;
    end else begin
      if (age_q != {AgeW{1'b1}}) begin
        age_q <= age_q + 1'b1;
      end
      clean_q <= clean_q & rd_ready & (~in_read | written);
      if (in_place) begin
        odd_q <= 1'b0;
      end else if (in_read && age_q == 14'd2) begin
        odd_q <= win_start[0];
      end
    end
  end

  // ghost: cycles in a row, up to the last one, in which the window being read was written and
  // the read port ready, for a window that waits for its samples
  reg [3:0] streak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streak_q <= 4'd0;
    end else if (!in_read || !rd_ready || !written) begin
      streak_q <= 4'd0;
    end else if (streak_q != 4'd15) begin
      streak_q <= streak_q + 4'd1;
    end
  end

`ifdef MCH_FORMAL_JOB_BOUND
  // ghost: cycles since the job handshake, and whether every cycle since then had the read port
  // ready, the window being read written and, while a later window waits, its record held
  localparam integer ClockW = 26;
  reg [ClockW-1:0] job_clock_q;
  reg job_clean_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_clock_q <= {ClockW{1'b0}};
      job_clean_q <= 1'b0;
    end else if (job_take) begin
      job_clock_q <= {{(ClockW - 1) {1'b0}}, 1'b1};
      job_clean_q <= 1'b1;
    end else begin
      if (job_clock_q != {ClockW{1'b1}}) begin
        job_clock_q <= job_clock_q + 1'b1;
      end
      job_clean_q <= job_clean_q & rd_ready & (~in_read | written) &
          ~(in_setup & (k != 0) & ~rec_ready);
    end
  end

  // each window of a clean job takes at most N + 6 cycles, the first one starts by cycle 5
  localparam integer Stride = 6;
  wire [ClockW-1:0] n_clock = {{(ClockW - NW) {1'b0}}, n};
  wire [ClockW-1:0] k_clock = {{(ClockW - MCH_BBUF_DSYM_W) {1'b0}}, k};
  wire [ClockW-1:0] last_clock = {{(ClockW - MCH_BBUF_DSYM_W) {1'b0}}, last_k};
  wire [ClockW-1:0] age_clock = {{(ClockW - AgeW) {1'b0}}, age_q};
  wire [ClockW-1:0] window_start = 26'd5 + k_clock * (n_clock + Stride);
  wire [ClockW-1:0] prev_start = 26'd5 + (k_clock - 1'b1) * (n_clock + Stride);
  wire [ClockW-1:0] end_clock = n_clock + (odd_q ? 26'd4 : 26'd2);
  wire [ClockW-1:0] due_clock = {{(ClockW - 2) {1'b0}}, due_age_q};

  // ghost: cycles in a row in which the window being read was written and the port ready, without
  // the cap of streak_q
  reg [AgeW-1:0] long_streak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_streak_q <= {AgeW{1'b0}};
    end else if (!in_read || !rd_ready || !written) begin
      long_streak_q <= {AgeW{1'b0}};
    end else if (long_streak_q != {AgeW{1'b1}}) begin
      long_streak_q <= long_streak_q + 1'b1;
    end
  end

  localparam [AgeW-1:0] StreakSlack = 14'd11;
`endif

  // read slots from the 4th cycle on, and the samples they have taken
  wire [AgeW-1:0] slots = (age_q >= 14'd4) ? ((age_q - 14'd3) >> 1) : {AgeW{1'b0}};
  wire [AgeW-1:0] taken = (odd_q && slots != 0) ? (slots << 1) - 1'b1 : (slots << 1);
  wire [AgeW-1:0] end_age = {{(AgeW - NW) {1'b0}}, n} + (odd_q ? 14'd4 : 14'd2);
  wire [CountW+1:0] held = {2'b00, queue_count} + meta_valid[1] + (meta_valid[1] & meta_two[1]) +
      meta_valid[0] + (meta_valid[0] & meta_two[0]);

  wire placed = in_place | in_read;
  wire [AgeW-1:0] n_age = {{(AgeW - NW) {1'b0}}, n};
  wire [AgeW-1:0] remain_age = {{(AgeW - NW) {1'b0}}, remain};

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end

    // the controller sends only legal sizes (asserted in simulation by mch_formal_bbuf_chk)
    if (job_take) begin
      assume (job_nlog2 >= MCH_NLOG2_MIN && job_nlog2 <= MCH_NLOG2_MAX);
    end

    if (rst_n && !init_q) begin
      // a job's first window is fixed 4 or 5 cycles after the handshake
      if (in_setup && k == 0) begin
        assert (job_age_q == 3'd4 || (job_age_q == 3'd5 && fix));
      end

      // a later window is fixed 2 cycles after the previous last read, or in the first read slot
      // after that which finds its record
      if (fix && k != 0) begin
        assert (due_age_q >= 2'd2);
      end
      if (in_setup && k != 0 && due_age_q >= 2'd2 && rslot && rec_ready) begin
        assert (fix);
      end

      // the burst's done pulse follows its last read, and the next job can be taken with it
      assert (done_valid == done_due_q);
      if (done_valid) begin
        assert (job_ready);
      end

      // a fixed window, ready and written, is read in every read slot from its 4th cycle and
      // ends N + 2 cycles after the fix, N + 4 from an odd index
      if (issue) begin
        assert (in_read && age_q >= 14'd4);
      end
      if (clean_q && in_read && rslot && age_q >= 14'd4) begin
        assert (issue);
      end
      if (clean_q && in_read) begin
        assert (win_end == (age_q == end_age));
      end

      // a window whose samples come in while it waits has its first read at the latest in the
      // first read slot 4 cycles after they are in, and from 8 cycles on a read in every slot
      if (in_read && rslot && first_issue && age_q >= 14'd4 && streak_q >= 4'd4) begin
        assert (issue);
      end
      if (in_read && rslot && streak_q >= 4'd8) begin
        assert (issue);
      end

`ifdef MCH_FORMAL_JOB_BOUND
      // a clean job's last read comes at most (D + 2)(N + 6) + 3 cycles after its handshake
      if (job_clean_q && burst_end) begin
        assert (job_clock_q <= (last_clock + 1'b1) * (n_clock + Stride) + 26'd3);
      end

      // a window that is written and has the port ready ends within N + 11 such cycles
      if (in_read) begin
        assert (long_streak_q <= n_age + StreakSlack);
      end

      // strengthening invariants: the remaining samples against the cycles written and ready
      assert (streak_q == ((long_streak_q >= 14'd15) ? 4'd15 : long_streak_q[3:0]));
      if (in_read && long_streak_q >= 14'd8) begin
        assert (remain_age + long_streak_q <= n_age + StreakSlack - 14'd1);
      end

      // strengthening invariants: the job's clock against its windows
      if (job_clean_q) begin
        assert (job_clock_q != 0);
        if (state == MCH_BBUF_ST_CTX0 || state == MCH_BBUF_ST_CTX1 || state == MCH_BBUF_ST_CTX2) begin
          assert (job_clock_q == {{(ClockW - 3) {1'b0}}, job_age_q});
        end
        if (in_setup && k == 0) begin
          assert (job_clock_q == {{(ClockW - 3) {1'b0}}, job_age_q});
        end
        if (placed) begin
          assert (clean_q);
          assert (job_clock_q >= age_clock);
          assert (job_clock_q - age_clock <= window_start);
        end
        if (in_setup && k != 0) begin
          assert (due_age_q != 2'd0 && due_age_q <= 2'd2);
          assert (job_clock_q <= prev_start + end_clock + due_clock);
          assert (k <= last_k);
        end
      end
`endif

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants: states and slots
      assert (state != 3'd7);
      assert (!rslot || !meta_valid[0]);
      assert (rslot || !meta_valid[1]);
      assert ((state == MCH_BBUF_ST_CTX0) == (job_age_q == 3'd1 && state != MCH_BBUF_ST_IDLE));
      if (state == MCH_BBUF_ST_CTX1) begin
        assert (job_age_q == 3'd2);
      end
      if (state == MCH_BBUF_ST_CTX2) begin
        assert (job_age_q == 3'd3);
      end
      if (state == MCH_BBUF_ST_CTX0 || state == MCH_BBUF_ST_CTX1 || state == MCH_BBUF_ST_CTX2) begin
        assert (k == 0);
      end
      if (in_setup && k == 0 && job_age_q == 3'd5) begin
        assert (rslot);
      end
      if (state == MCH_BBUF_ST_CTX2 || in_setup || placed) begin
        assert (fine_k != 0);
        assert (last_k <= 16'd4097 && k <= last_k);
        assert (n >= (1 << MCH_NLOG2_MIN) && n <= (1 << MCH_NLOG2_MAX) && (n & (n - 1'b1)) == 0);
      end
      if (in_setup && k != 0) begin
        assert (due_age_q != 2'd0);
        assert (due_age_q != 2'd1 || !rslot);
        assert (due_age_q != 2'd2 || rslot);
      end

      // strengthening invariants: the window being read
      if (placed) begin
        assert (final_window == (k == last_k));
      end
      if (in_place) begin
        assert (age_q == 14'd1 && setup_age == 2'd0);
        assert (!meta_valid[0] && !meta_valid[1]);
      end
      if (in_read) begin
        assert (age_q >= 14'd2);
        assert (setup_age == ((age_q >= 14'd4) ? 2'd3 : age_q[1:0] - 2'd1));
        assert (remain != 0 && remain <= n);
        assert (pos - win_start == n_ext - {{(MCH_BBUF_IDX_W - NW) {1'b0}}, remain});
        assert (first_issue == (remain == n));
        assert (rslot == !age_q[0] || age_q == {AgeW{1'b1}});
      end
      if (in_read && age_q <= 14'd4) begin
        assert (remain == n);
        assert (!meta_valid[0] && !meta_valid[1]);
      end
      if (in_read && age_q >= 14'd3) begin
        assert (odd_q == win_start[0]);
        assert (win_last == last_pair);
      end
      if (clean_q && in_read && age_q >= 14'd4) begin
        assert (remain_age == n_age - taken);
        assert (age_q <= end_age);
        assert (first_issue ? full_now : avail_now);
      end

      // strengthening invariants: the output queue drains while the port is ready
      assert (queue_wr == queue_rd + queue_count[MCH_BBUF_QUEUE_AW-1:0]);
      assert (held <= MCH_BBUF_QUEUE_DEPTH);
      if (in_setup && rslot) begin
        assert (held <= MCH_BBUF_QUEUE_DEPTH);
      end
      if (clean_q && placed && age_q <= 14'd4) begin
        assert (held + age_q <= MCH_BBUF_QUEUE_DEPTH);
      end
      if (clean_q && in_read && age_q >= 14'd4) begin
        assert (held <= (rslot ? 4 : 5));
      end
      if (in_read && first_issue) begin
        assert (!meta_valid[0] && !meta_valid[1]);
        assert ({1'b0, queue_count} + ((streak_q > 4'd8) ? 5'd8 : {1'b0, streak_q}) <= 5'd8);
      end
      if (in_read && !first_issue && streak_q >= 4'd3) begin
        assert (held <= (rslot ? 6 : 7));
      end

`endif

      // a ready, written window starts on time
      cover (clean_q && issue && first_issue);
    end
  end

endmodule
