// Burst buffer read start: a job's first window is fixed within 5 cycles, a later one 2 cycles
// after the previous last read once its record is held, and a window that is ready and written
// is read in every read slot from its 4th cycle to its end at N + 2 (N + 4 from an odd index)
module mch_formal_bbuf_read_chk (
    clk,
    rst_n,
    rd_ready,
    rslot,
    ram_index,
    state,
    k,
    job_take,
    fix,
    rec_ready,
    issue,
    win_end,
    burst_end,
    done_valid,
    job_ready,
    n,
    remain,
    win_start,
    last_k
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  localparam integer NW = MCH_NLOG2_MAX + 2;
  localparam [MCH_BBUF_IDX_W-1:0] AheadMax = 32'h0010_0000;

  input wire clk;
  input wire rst_n;
  input wire rd_ready;
  input wire rslot;
  input wire [MCH_BBUF_IDX_W-1:0] ram_index;
  input wire [MCH_BBUF_ST_W-1:0] state;
  input wire [MCH_BBUF_DSYM_W-1:0] k;
  input wire job_take;
  input wire fix;
  input wire rec_ready;
  input wire issue;
  input wire win_end;
  input wire burst_end;
  input wire done_valid;
  input wire job_ready;
  input wire [NW-1:0] n;
  input wire [NW-1:0] remain;
  input wire [MCH_BBUF_IDX_W-1:0] win_start;
  input wire [MCH_BBUF_DSYM_W-1:0] last_k;

  wire in_setup = (state == MCH_BBUF_ST_SETUP);
  wire in_read = (state == MCH_BBUF_ST_READ);
  wire [MCH_BBUF_IDX_W-1:0] last_pair =
      (win_start + {{(MCH_BBUF_IDX_W - NW) {1'b0}}, n} - 1'b1) | 32'd1;
  wire [MCH_BBUF_IDX_W-1:0] ahead = ram_index - last_pair;
  wire written = (ahead != 0) && (ahead <= AheadMax);

  logic [3:0] streak_q;
  logic [2:0] job_age_q;
  logic [1:0] due_age_q;
  int age_q;
  logic clean_q;
  logic odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streak_q <= '0;
      job_age_q <= '0;
      due_age_q <= '0;
      age_q <= 0;
      clean_q <= 1'b0;
      odd_q <= 1'b0;
    end else begin
      if (!in_read || !rd_ready || !written) streak_q <= '0;
      else if (streak_q != 4'd15) streak_q <= streak_q + 4'd1;

      if (job_take) job_age_q <= 3'd1;
      else if (job_age_q != 3'd0 && job_age_q != 3'd7) job_age_q <= job_age_q + 3'd1;

      if (win_end) due_age_q <= 2'd1;
      else if (due_age_q != 2'd0 && due_age_q != 2'd3) due_age_q <= due_age_q + 2'd1;

      if (fix) begin
        age_q   <= 1;
        clean_q <= rd_ready;
      end else begin
        age_q   <= age_q + 1;
        clean_q <= clean_q && rd_ready && (!in_read || written);
        if (in_read && age_q == 2) odd_q <= win_start[0];
      end
    end
  end

  // a whole job read with the port ready, every window written and every record held
  int job_clock_q;
  logic job_clean_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_clock_q <= 0;
      job_clean_q <= 1'b0;
    end else if (job_take) begin
      job_clock_q <= 1;
      job_clean_q <= 1'b1;
    end else begin
      job_clock_q <= job_clock_q + 1;
      job_clean_q <= job_clean_q && rd_ready && (!in_read || written) &&
          !(in_setup && k != 0 && !rec_ready);
    end
  end

  // cycles in a row in which the window being read was written and the port ready
  int long_streak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) long_streak_q <= 0;
    else if (!in_read || !rd_ready || !written) long_streak_q <= 0;
    else long_streak_q <= long_streak_q + 1;
  end

  // windows and jobs that the bounds covered, printed so that a test shows it was not vacuous
  int clean_windows;
  int clean_jobs;
  int longest_streak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_windows <= 0;
      clean_jobs <= 0;
      longest_streak <= 0;
    end else begin
      if (win_end && long_streak_q - int'(n) > longest_streak) begin
        longest_streak <= long_streak_q - int'(n);
      end
      if (clean_q && in_read && win_end) clean_windows <= clean_windows + 1;
      if (job_clean_q && burst_end) clean_jobs <= clean_jobs + 1;
    end
  end

  final begin
    $display("bbuf: windows read ready and written from their fix %0d, whole jobs %0d",
             clean_windows, clean_jobs);
    $display("bbuf: longest run of written and ready cycles to a window end, less N, %0d",
             longest_streak);
  end

  a_written_window_ends :
  assert property (@(posedge clk) disable iff (!rst_n) in_read |-> long_streak_q <= int'(n) + 11)
  else $error("window %0d written and ready for %0d cycles without its end", k, long_streak_q);

  a_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_clean_q && burst_end |-> job_clock_q <= (int'(last_k) + 1) * (int'(n) + 6) + 3)
  else $error("job of %0d windows of %0d read in %0d cycles", last_k + 1, n, job_clock_q);

  a_done_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == $past(burst_end));

  a_done_takes_job :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> job_ready);

  a_job_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_setup && k == 0 |-> job_age_q == 3'd4 || (job_age_q == 3'd5 && fix))
  else $error("first window not fixed 4 or 5 cycles after its job");

  a_next_fix_early :
  assert property (@(posedge clk) disable iff (!rst_n) fix && k != 0 |-> due_age_q >= 2'd2);

  a_next_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_setup && k != 0 && due_age_q >= 2'd2 && rslot && rec_ready |-> fix)
  else $error("window %0d waits with its record held", k);

  a_first_read_age :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> in_read && age_q >= 4);

  a_read_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      clean_q && in_read && rslot && age_q >= 4 |-> issue)
  else $error("window %0d ready and written, but no read %0d cycles after its fix", k, age_q);

  a_first_read_once_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_read && rslot && remain == n && age_q >= 4 && streak_q >= 4'd4 |-> issue)
  else $error("window %0d written and ready for 4 cycles without its first read", k);

  a_read_once_written :
  assert property (@(posedge clk) disable iff (!rst_n) in_read && rslot && streak_q >= 4'd8 |-> issue)
  else $error("window %0d written and ready for 8 cycles without a read in a read slot", k);

  a_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      clean_q && in_read |-> win_end == (age_q == int'(n) + (odd_q ? 4 : 2)))
  else $error("window %0d of %0d samples not ended %0d cycles after its fix", k, n, age_q);

endmodule
