// Burst buffer testbench: a writer whose samples are a known function of time, a context
// table, jobs, aborts, correction records sent the way tracking and the channel estimator
// send them, and a reader that checks every beat against the window rules of the burst
// buffer document.
module tb_bbuf;

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer MaxBursts = 16;
  localparam integer MaxSteps = 64;
  localparam integer MaxWindows = 64;

  reg clk = 1'b0;
  always #1 clk = ~clk;
  reg rst_n = 1'b0;

  // dut ports
  reg wr_valid = 1'b0;
  reg [MCH_TIME_W-1:0] wr_time = 0;
  reg [DataW-1:0] wr_data = 0;
  reg [MCH_CHAINS-1:0] wr_blank = 0;
  reg job_valid = 1'b0;
  wire job_ready;
  reg [MCH_CTX_W-1:0] job_ctx = 0;
  reg [MCH_TIME_W-1:0] job_start = 0;
  reg fine_valid = 1'b0;
  reg [MCH_CTX_W-1:0] fine_ctx = 0;
  reg [MCH_SHIFT_W-1:0] fine_delta = 0;
  reg cor_valid = 1'b0;
  reg [MCH_CTX_W-1:0] cor_ctx = 0;
  reg [MCH_SYM_W-1:0] cor_sym = 0;
  reg [MCH_PHASE_W-1:0] cor_freq = 0;
  reg [MCH_DELTA_W-1:0] cor_slip = 0;
  reg abort_valid = 1'b0;
  reg [MCH_CTX_W-1:0] abort_ctx = 0;
  wire [MCH_CTX_REC_W-1:0] job_rec;
  wire rd_valid;
  reg rd_ready = 1'b0;
  wire [DataW-1:0] rd_data;
  wire [MCH_REL_W-1:0] rd_rel;
  wire rd_first;
  wire rd_last;
  wire [MCH_TAG_W-1:0] rd_tag;
  wire [MCH_PHASE_W-1:0] rd_freq;
  wire done_valid;
  wire [MCH_CTX_W-1:0] done_ctx;
  wire [MCH_SYM_W-1:0] done_nsym;
  wire [MCH_STATUS_W-1:0] done_status;
  wire [MCH_FLAGS_W-1:0] done_flags;
  wire [MCH_BUF_AW:0] backlog;

  mch_bbuf dut (
      .clk(clk),
      .rst_n(rst_n),
      .bbuf_wr_valid(wr_valid),
      .bbuf_wr_time(wr_time),
      .bbuf_wr_data(wr_data),
      .bbuf_wr_blank(wr_blank),
      .bbuf_job_valid(job_valid),
      .bbuf_job_ready(job_ready),
      .bbuf_job_ctx(job_ctx),
      .bbuf_job_start(job_start),
      .bbuf_job_nlog2(job_rec[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W]),
      .bbuf_job_cp(job_rec[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:MCH_CP_W]),
      .bbuf_job_ndata(job_rec[MCH_CTX_DESC_LSB+MCH_DESC_NDATA_LSB+:MCH_SYM_W]),
      .bbuf_job_chains(job_rec[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:MCH_CHAINS]),
      .bbuf_job_wstart(job_rec[MCH_CTX_DESC_LSB+MCH_DESC_START_LSB+:MCH_TIME_W]),
      .bbuf_fine_valid(fine_valid),
      .bbuf_fine_ctx(fine_ctx),
      .bbuf_fine_delta(fine_delta),
      .bbuf_cor_valid(cor_valid),
      .bbuf_cor_ctx(cor_ctx),
      .bbuf_cor_sym(cor_sym),
      .bbuf_cor_freq(cor_freq),
      .bbuf_cor_slip(cor_slip),
      .bbuf_abort_valid(abort_valid),
      .bbuf_abort_ctx(abort_ctx),
      .bbuf_rd_valid(rd_valid),
      .bbuf_rd_ready(rd_ready),
      .bbuf_rd_data(rd_data),
      .bbuf_rd_rel(rd_rel),
      .bbuf_rd_first(rd_first),
      .bbuf_rd_last(rd_last),
      .bbuf_rd_tag(rd_tag),
      .bbuf_rd_freq(rd_freq),
      .bbuf_done_valid(done_valid),
      .bbuf_done_ctx(done_ctx),
      .bbuf_done_nsym(done_nsym),
      .bbuf_done_status(done_status),
      .bbuf_done_flags(done_flags),
      .bbuf_backlog(backlog)
  );

  // test configuration
  string test_case;
  integer nlog2 = 8;
  integer cp = 32;
  integer ndata = 6;
  reg [3:0] ndata_reserved = 4'h0;
  integer bursts = 3;
  integer burst_gap = 200;
  integer detect_lag = 1500;
  integer wr_percent = 100;
  integer rd_percent = 100;
  integer stall_burst = -1;
  integer stall_window = -1;
  integer stall_cycles = 0;
  integer abort_burst = -1;
  integer abort_window = -1;
  integer reset_burst = -1;
  integer reset_window = -1;
  integer resets = 0;
  reg [MCH_CHAINS-1:0] chain_mask = 4'hF;
  longint unsigned time0 = 64'h0000_0001_FFFF_C000;

  // per burst
  longint unsigned burst_start[MaxBursts];
  longint unsigned burst_ws[MaxBursts];
  integer burst_ctx[MaxBursts];

  // correction records: the shift (fine for window 1, slip for DATA windows) and frequency
  // step each window's record carries, and how long after the window's last beat it is sent
  integer rec_shift[MaxBursts][MaxWindows];
  reg [MCH_PHASE_W-1:0] rec_freq[MaxBursts][MaxWindows];
  integer rec_delay_max = 60;
  integer slip_percent = 0;
  integer fine_shift[MaxBursts] = '{default: 0};
  integer hold_burst = -1;
  integer hold_window = -1;
  integer hold_cycles = 0;
  integer abort_wait_burst = -1;
  integer noise_records = 1;
  integer waits = 0;
  integer wait_run = 0;
  integer held_windows = 0;

  // gain steps: chain, time of the first blanked sample
  integer step_count = 0;
  integer step_chain[MaxSteps];
  longint unsigned step_time[MaxSteps];

  integer errors = 0;
  integer checks = 0;
  integer beats = 0;
  integer windows_seen = 0;
  integer bad_windows = 0;
  integer agc_windows = 0;
  integer bursts_done = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors < 20) $display("TEST FAILED: %s (t=%0t)", what, $time);
  endtask

  function automatic [MCH_SAMPLE_W-1:0] sample_of(input longint unsigned t, input integer c);
    sample_of = {c[1:0], t[21:0]};
  endfunction

  function automatic integer n_of();
    n_of = 1 << nlog2;
  endfunction

  // context table
  reg [MCH_CTX_REC_W-1:0] ctx_table[MCH_CTX_NUM];

  // the job carries its record's fields, as the controller's job register does
  assign job_rec = ctx_table[job_ctx];

  task automatic load_ctx(input integer b);
    reg [MCH_CTX_REC_W-1:0] rec;
    rec = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    rec[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W] = nlog2[MCH_NLOG2_W-1:0];
    rec[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:MCH_CHAINS] = chain_mask;
    rec[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:12] = cp[11:0];
    rec[MCH_CTX_DESC_LSB+MCH_DESC_START_LSB+:MCH_TIME_W] = burst_ws[b];
    rec[MCH_CTX_DESC_LSB+MCH_DESC_NDATA_LSB+:MCH_SYM_W] = ndata[MCH_SYM_W-1:0];
    rec[MCH_CTX_DESC_LSB+MCH_DESC_NDATA_LSB+MCH_SYM_W+:4] = ndata_reserved;
    ctx_table[burst_ctx[b]] = rec;
  endtask

  // writer
  longint unsigned wr_next;
  longint unsigned wr_index;
  reg [MCH_CHAINS-1:0] blank_now;

  function automatic [MCH_CHAINS-1:0] blank_at(input longint unsigned t);
    integer s;
    blank_at = 0;
    for (s = 0; s < step_count; s = s + 1) begin
      if (t >= step_time[s] && t < step_time[s] + 6) blank_at[step_chain[s]] = 1'b1;
    end
  endfunction

  // sample-time jumps of the writer: at jump_from[i] the time becomes jump_to[i]
  longint unsigned jump_from[2] = '{0, 0};
  longint unsigned jump_to  [2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && wr_next != 0) begin
      if (wr_next == jump_from[0] && jump_from[0] != 0) wr_next = jump_to[0];
      if (wr_next == jump_from[1] && jump_from[1] != 0) wr_next = jump_to[1];
      if ($urandom_range(99) < wr_percent) begin
        integer c;
        wr_valid <= 1'b1;
        wr_time  <= wr_next;
        for (c = 0; c < MCH_CHAINS; c = c + 1) begin
          wr_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] <= sample_of(wr_next, c);
        end
        wr_blank <= blank_at(wr_next);
        wr_index = wr_next + 1;
        wr_next  = wr_next + 1;
      end else begin
        wr_valid <= 1'b0;
      end
    end
  end

  // jobs, in burst order, once the writer is detect_lag past the start
  integer jobs_taken = 0;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) jobs_taken = jobs_taken + 1;
  end

  initial begin : jobs
    integer b;
    wait (rst_n);
    for (b = 0; b < bursts; b = b + 1) begin
      while (wr_next < burst_start[b] + detect_lag) @(posedge clk);
      load_ctx(b);
      // driven at the falling edge, so the handshake is decided by values stable at the rise
      @(negedge clk);
      job_valid = 1'b1;
      job_ctx   = burst_ctx[b][MCH_CTX_W-1:0];
      job_start = burst_start[b];
      while (jobs_taken == b) @(negedge clk);
      job_valid = 1'b0;
    end
  end

  // done records
  integer done_fifo_ctx[$];
  integer done_fifo_nsym[$];
  integer done_fifo_status[$];
  integer done_fifo_flags[$];

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      done_fifo_ctx.push_back(done_ctx);
      done_fifo_nsym.push_back(done_nsym);
      done_fifo_status.push_back(done_status);
      done_fifo_flags.push_back(done_flags);
    end
  end

  // reader and stalls
  integer stall_left = 0;

  always @(posedge clk) begin
    if (stall_left > 0) begin
      rd_ready <= 1'b0;
      stall_left = stall_left - 1;
    end else begin
      rd_ready <= rst_n && ($urandom_range(99) < rd_percent);
    end
  end

  // expected state
  integer cur_burst = 0;
  integer cur_window = -1;
  integer beat_in_window = 0;
  longint unsigned win_s = 0;
  integer win_shift = 0;
  integer shift_sum = 0;
  integer good_data = 0;
  reg window_data_ok;
  reg window_overrun;
  reg abort_sent;
  reg abort_request = 1'b0;
  reg [MCH_PHASE_W-1:0] freq_first;
  reg term_window;
  reg held_window;
  reg [2:0] first_flags;
  reg [MCH_FLAGS_W-1:0] exp_flags;

  function automatic bit agc_in(input longint unsigned s, input integer n);
    integer e;
    agc_in = 0;
    for (e = 0; e < step_count; e = e + 1) begin
      if (chain_mask[step_chain[e]] && step_time[e] >= s && step_time[e] < s + n) agc_in = 1;
    end
  endfunction

  // the correction delay D of the burst buffer document
  function automatic integer fb_delay(input integer size_log2);
    case (size_log2)
      8: fb_delay = 20;
      9: fb_delay = 11;
      10: fb_delay = 7;
      11: fb_delay = 5;
      default: fb_delay = 4;
    endcase
  endfunction

  // Records leave in order, each channel on its own: the FULL record of each burst, and the
  // DATA records in symbol order. A record is queued with its release cycle when its window's
  // last beat is read, as tracking would send it after the symbol's loop update.
  longint unsigned cycle_now = 0;
  longint unsigned fine_due[$];
  integer fine_burst[$];
  longint unsigned cor_due[$];
  integer cor_burst[$];
  integer cor_window[$];
  longint unsigned cor_last_due = 0;
  integer cor_last_burst = -1;

  always @(posedge clk) cycle_now <= cycle_now + 1;

  task automatic queue_record(input integer b, input integer k);
    longint unsigned due;
    due = cycle_now + $urandom_range(rec_delay_max);
    if (b == hold_burst && k == hold_window) begin
      due = cycle_now + hold_cycles;
      held_windows = held_windows + 1;
    end
    if (k == 1) begin
      fine_due.push_back(due);
      fine_burst.push_back(b);
    end else begin
      if (b == cor_last_burst && due < cor_last_due) due = cor_last_due;
      cor_last_due = due;
      cor_last_burst = b;
      cor_due.push_back(due);
      cor_burst.push_back(b);
      cor_window.push_back(k);
    end
  endtask

  always @(posedge clk) begin : records
    integer b;
    integer k;
    fine_valid <= 1'b0;
    cor_valid  <= 1'b0;
    // a held record of a finished burst goes out at once, ahead of the next burst's records
    if (rst_n && fine_due.size() != 0 && (fine_due[0] <= cycle_now || fine_burst[0] < cur_burst)) begin
      b = fine_burst.pop_front();
      void'(fine_due.pop_front());
      fine_valid <= 1'b1;
      fine_ctx   <= burst_ctx[b][MCH_CTX_W-1:0];
      fine_delta <= rec_shift[b][1][MCH_SHIFT_W-1:0];
    end else if (rst_n && noise_records && $urandom_range(199) == 0) begin
      // a record for a context that is not being read
      fine_valid <= 1'b1;
      fine_ctx   <= burst_ctx[cur_burst%bursts][MCH_CTX_W-1:0] + 4'd8;
      fine_delta <= $urandom;
    end
    if (rst_n && cor_due.size() != 0 && (cor_due[0] <= cycle_now || cor_burst[0] < cur_burst)) begin
      b = cor_burst.pop_front();
      k = cor_window.pop_front();
      void'(cor_due.pop_front());
      cor_valid <= 1'b1;
      cor_ctx   <= burst_ctx[b][MCH_CTX_W-1:0];
      cor_sym   <= k - 2;
      cor_freq  <= rec_freq[b][k];
      cor_slip  <= rec_shift[b][k][MCH_DELTA_W-1:0];
    end else if (rst_n && noise_records && $urandom_range(199) == 0) begin
      cor_valid <= 1'b1;
      cor_ctx   <= burst_ctx[cur_burst%bursts][MCH_CTX_W-1:0] + 4'd8;
      cor_sym   <= $urandom;
      cor_freq  <= $urandom;
      cor_slip  <= 2'b01;
    end
  end

  // cycles the sequencer spends waiting for a record
  always @(posedge clk) begin
    if (rst_n && dut.u_seq.state_q == MCH_BBUF_ST_SETUP && !dut.u_seq.rec_ready) begin
      waits = waits + 1;
      wait_run = wait_run + 1;
    end else begin
      wait_run = 0;
    end
  end

  // the backlog: zero between bursts, past the overflow limit when a burst overflows
  integer peak_backlog = 0;
  reg [2:0] idle_run = 3'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      idle_run <= {idle_run[1:0], dut.u_seq.state_q == MCH_BBUF_ST_IDLE};
      if (backlog > peak_backlog) peak_backlog = backlog;
      if (idle_run == 3'b111 && backlog != 0) fail("backlog not zero between bursts");
    end
  end

  // an abort while the sequencer waits for a held record
  always @(posedge clk) begin
    if (rst_n && abort_wait_burst == cur_burst && dut.u_seq.state_q == MCH_BBUF_ST_SETUP &&
        !dut.u_seq.rec_ready && !abort_sent && wait_run > 400) begin
      abort_request = 1'b1;
      abort_sent = 1;
    end
  end

  // abort pulses, one cycle each, for the burst being read
  always @(posedge clk) begin
    abort_valid <= 1'b0;
    if (abort_request) begin
      abort_valid <= 1'b1;
      abort_ctx   <= burst_ctx[cur_burst][MCH_CTX_W-1:0];
      abort_request = 1'b0;
    end
  end

  // the shift and step window k takes: the record of window k - D, or none
  function automatic integer shift_for(input integer b, input integer k);
    integer d;
    d = fb_delay(nlog2);
    shift_for = (k >= d + 1) ? rec_shift[b][k-d] : 0;
    if (shift_for < -cp) shift_for = -cp;
  endfunction

  function automatic [MCH_PHASE_W-1:0] freq_for(input integer b, input integer k);
    integer d;
    d = fb_delay(nlog2);
    freq_for = (k >= d + 2) ? rec_freq[b][k-d] : '0;
  endfunction

  // reset in mid-burst: the burst being read is dropped and the next job, already waiting,
  // must be taken in the first cycle after the reset ends
  task automatic mid_reset();
    @(negedge clk);
    rst_n  = 1'b0;
    resets = resets + 1;
    repeat (3) @(negedge clk);
    if (rd_valid !== 1'b0 || done_valid !== 1'b0) fail("valid high in reset");
    if (!job_valid) fail("no job waiting at reset release");
    done_fifo_ctx.delete();
    done_fifo_nsym.delete();
    done_fifo_status.delete();
    done_fifo_flags.delete();
    fine_due.delete();
    fine_burst.delete();
    cor_due.delete();
    cor_burst.delete();
    cor_window.delete();
    bursts_done = bursts_done + 1;
    cur_burst = cur_burst + 1;
    cur_window = -1;
    beat_in_window = 0;
    rst_n = 1'b1;
    @(posedge clk);
    if (!job_ready) fail("job not taken in the first cycle after reset");
  endtask

  always @(posedge clk) begin : reader
    integer c;
    integer n;
    longint unsigned r;
    reg final_window;
    n = n_of();
    if (rst_n && rd_valid && rd_ready) begin
      beats = beats + 1;
      if (rd_first) begin
        if (beat_in_window != 0) fail("first beat inside a window");
        cur_window = cur_window + 1;
        if (cur_window == 0) begin
          win_s = burst_start[cur_burst];
          win_shift = 0;
          shift_sum = 0;
          good_data = 0;
          abort_sent = 0;
          exp_flags = 0;
        end else begin
          win_shift = shift_for(cur_burst, cur_window);
          // a window fixed at once because it is lost or terminates the burst may go without
          // its record
          if (rd_tag[MCH_TAG_BAD_BIT] && rd_rel !== win_s[31:0] + n + cp + win_shift
              - burst_ws[cur_burst][31:0])
            win_shift = 0;
          win_s = win_s + n + cp + win_shift;
          shift_sum = shift_sum + win_shift;
        end
        if (!rd_tag[MCH_TAG_BAD_BIT] && rd_freq !== freq_for(cur_burst, cur_window))
          fail($sformatf("burst %0d window %0d step %h, expected %h", cur_burst, cur_window,
                         rd_freq, freq_for(cur_burst, cur_window)));
        freq_first = rd_freq;
        window_data_ok = 1;
        window_overrun = 0;
        term_window = abort_sent;
        held_window = (cur_burst == hold_burst && cur_window - fb_delay(nlog2) >= hold_window);
        first_flags = {rd_tag[MCH_TAG_AGC_BIT], rd_tag[MCH_TAG_BAD_BIT], rd_tag[MCH_TAG_LAST_BIT]};
        if (cur_burst == stall_burst && cur_window == stall_window) stall_left = stall_cycles;
        if (cur_burst == reset_burst && cur_window == reset_window) begin
          fork
            mid_reset();
          join_none
        end
        // an abort after a window's first beat makes the next window the terminator
        if (cur_burst == abort_burst && cur_window == abort_window) begin
          abort_request = 1'b1;
          abort_sent = 1;
        end
      end else begin
        if (beat_in_window == 0) fail("window without first beat");
        if (rd_freq !== freq_first) fail("step changed inside a window");
      end
      r = win_s + beat_in_window;
      checks = checks + 1;

      // per-beat fields
      if (rd_rel !== r[31:0] - burst_ws[cur_burst][31:0])
        fail($sformatf("rel %0d at index %0d", rd_rel, r));
      if (rd_last !== (beat_in_window == n - 1)) fail("last flag");
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        if (rd_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] !== sample_of(r, c)) window_data_ok = 0;
      end
      if (wr_index - r > MCH_BUF_DEPTH - 8) window_overrun = 1;
      if (rd_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] !== burst_ctx[cur_burst][MCH_CTX_W-1:0])
        fail("tag ctx");
      if (rd_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] !== (cur_window == 0 ? MCH_KIND_SHORT
          : (cur_window == 1 ? MCH_KIND_FULL : MCH_KIND_DATA)))
        fail("tag kind");
      if (rd_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W] !== (cur_window >= 2 ? cur_window - 2 : 0))
        fail("tag sym");
      if (rd_tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W] !== shift_sum[MCH_SHIFT_W-1:0])
        fail($sformatf(
             "tag shift %0d, expected %0d",
             $signed(
                 rd_tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W]
             ),
             shift_sum
             ));
      if (rd_tag[MCH_TAG_EPOCH_LSB+:MCH_EPOCH_W] !== 0) fail("tag epoch");
      if (rd_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] !== nlog2[MCH_NLOG2_W-1:0]) fail("tag nlog2");
      if (!rd_tag[MCH_TAG_BAD_BIT] && rd_tag[MCH_TAG_AGC_BIT] !== agc_in(win_s, n))
        fail(
            $sformatf(
            "agc bit %0d at window %0d of burst %0d", rd_tag[MCH_TAG_AGC_BIT], cur_window, cur_burst
            ));

      // window end
      if (beat_in_window == n - 1) begin
        windows_seen = windows_seen + 1;
        final_window = (cur_window == ndata + 1);
        if (rd_tag[MCH_TAG_BAD_BIT]) begin
          bad_windows = bad_windows + 1;
          if (!window_overrun && !term_window && !held_window)
            fail($sformatf("burst %0d window %0d bad without cause", cur_burst, cur_window));
          if (!rd_tag[MCH_TAG_LAST_BIT]) fail("bad window without last");
        end else begin
          if (!window_data_ok)
            fail($sformatf("burst %0d window %0d data wrong but not bad", cur_burst, cur_window));
          if (term_window) fail("terminating window not bad");
          if (rd_tag[MCH_TAG_LAST_BIT] !== final_window) fail("last-symbol bit");
          if (cur_window >= 2) good_data = good_data + 1;
          if (cur_window >= 1) queue_record(cur_burst, cur_window);
        end
        // only an overflow may change the flags after the first beat
        if (!window_overrun && first_flags !== {rd_tag[MCH_TAG_AGC_BIT], rd_tag[MCH_TAG_BAD_BIT],
                                                rd_tag[MCH_TAG_LAST_BIT]})
          fail($sformatf("window %0d flags changed after the first beat", cur_window));
        if (rd_tag[MCH_TAG_AGC_BIT]) begin
          agc_windows = agc_windows + 1;
          exp_flags[MCH_FLAG_AGC_STEP] = 1;
          if (cur_window == 0) exp_flags[MCH_FLAG_AGC_SHORT_DROP] = 1;
          if (cur_window == 1) exp_flags[MCH_FLAG_AGC_FULL_INVALID] = 1;
        end
        beat_in_window = 0;
        if (rd_tag[MCH_TAG_LAST_BIT]) begin
          if (done_fifo_ctx.size() == 0) begin
            fail("burst ended without done");
          end else begin
            if (done_fifo_ctx[0] != burst_ctx[cur_burst]) fail("done ctx");
            if (done_fifo_nsym[0] != good_data)
              fail($sformatf("done nsym %0d, expected %0d", done_fifo_nsym[0], good_data));
            if (done_fifo_status[0] != (term_window ? MCH_STATUS_ABORT
                : (rd_tag[MCH_TAG_BAD_BIT] ? MCH_STATUS_OVERFLOW : MCH_STATUS_OK)))
              fail($sformatf("done status %0d", done_fifo_status[0]));
            if (done_fifo_flags[0] != exp_flags)
              fail($sformatf("done flags %h, expected %h", done_fifo_flags[0], exp_flags));
            void'(done_fifo_ctx.pop_front());
            void'(done_fifo_nsym.pop_front());
            void'(done_fifo_status.pop_front());
            void'(done_fifo_flags.pop_front());
          end
          bursts_done = bursts_done + 1;
          cur_burst   = cur_burst + 1;
          cur_window  = -1;
        end
      end else begin
        beat_in_window = beat_in_window + 1;
      end
    end
  end

  // scenarios
  task automatic add_step(input integer c, input longint unsigned t);
    step_chain[step_count] = c;
    step_time[step_count] = t;
    step_count = step_count + 1;
  endtask

  initial begin : scenario
    integer b;
    integer n;
    integer span;
    if (!$value$plusargs("case=%s", test_case)) test_case = "win256";
    case (test_case)
      "win256": begin
        nlog2 = 8;
        cp = 32;
        ndata = 6;
        bursts = 4;
        rd_percent = 85;
      end
      "win4096": begin
        nlog2 = 12;
        cp = 512;
        ndata = 2;
        bursts = 2;
        detect_lag = 3000;
        rd_percent = 90;
      end
      "gaps": begin
        nlog2 = 8;
        cp = 64;
        ndata = 5;
        bursts = 3;
        wr_percent = 60;
        rd_percent = 70;
        detect_lag = 100;
      end
      "shifts": begin
        // fine shifts (one clamped at -CP), slips and steps on bursts long enough for them
        nlog2 = 8;
        cp = 32;
        ndata = 27;
        bursts = 3;
        rd_percent = 90;
        slip_percent = 30;
        fine_shift[0] = 5;
        fine_shift[1] = -100;
        fine_shift[2] = 0;
      end
      "back2back": begin
        // two-window bursts: every record lies past its burst's end
        nlog2 = 8;
        cp = 32;
        ndata = 0;
        bursts = 8;
        burst_gap = 1472 - 2 * 288;
        detect_lag = 2500;
        for (b = 0; b < 8; b = b + 1) fine_shift[b] = 3;
      end
      "record_wait": begin
        // records late by up to about 15 windows, so the sequencer waits for some of them
        nlog2 = 9;
        cp = 48;
        ndata = 24;
        bursts = 2;
        rec_delay_max = 8000;
        slip_percent = 20;
        fine_shift[0] = -7;
        fine_shift[1] = 2;
      end
      "overflow_wait": begin
        // the records stop from DATA 3 of burst 1 on, so the sequencer waits until it loses
        nlog2 = 8;
        cp = 32;
        ndata = 30;
        bursts = 3;
        hold_burst = 1;
        hold_window = 5;
        hold_cycles = 40000;
        slip_percent = 20;
      end
      "abort_wait": begin
        // an abort while the sequencer waits for a held record
        nlog2 = 10;
        cp = 64;
        ndata = 14;
        bursts = 3;
        hold_burst = 1;
        hold_window = 4;
        hold_cycles = 30000;
        abort_wait_burst = 1;
        fine_shift[1] = -2;
      end
      "overflow": begin
        nlog2 = 8;
        cp = 32;
        ndata = 12;
        bursts = 3;
        stall_burst = 1;
        stall_window = 4;
        stall_cycles = 20000;
        rd_percent = 95;
      end
      "abort": begin
        nlog2 = 8;
        cp = 32;
        ndata = 8;
        bursts = 3;
        abort_burst = 1;
        abort_window = 3;
        rd_percent = 90;
      end
      "reset": begin
        nlog2 = 8;
        cp = 32;
        ndata = 6;
        bursts = 3;
        burst_gap = -2000;
        reset_burst = 1;
        reset_window = 2;
        rd_percent = 90;
      end
      "agc_close": begin
        nlog2 = 8;
        cp = 32;
        ndata = 6;
        bursts = 2;
        detect_lag = 20;
        wr_percent = 70;
      end
      "age": begin
        nlog2 = 8;
        cp = 32;
        ndata = 2;
        bursts = 1;
        detect_lag = 1000;
      end
      // reserved bits above the data-symbol count must not lengthen the burst
      "reserved": begin
        nlog2 = 8;
        cp = 32;
        ndata = 10;
        bursts = 2;
        ndata_reserved = 4'b1001;
        rd_percent = 90;
      end
      "agc": begin
        nlog2 = 8;
        cp = 32;
        ndata = 6;
        bursts = 2;
        chain_mask = 4'b1011;
      end
      default: begin
        $display("TEST FAILED: unknown case %s", test_case);
        $finish;
      end
    endcase
    n = 1 << nlog2;
    span = (ndata + 2) * (n + cp) + burst_gap;
    for (b = 0; b < bursts; b = b + 1) begin
      integer k;
      rec_shift[b][1] = fine_shift[b];
      for (k = 2; k < MaxWindows; k = k + 1) begin
        rec_shift[b][k] = 0;
        if ($urandom_range(99) < slip_percent) rec_shift[b][k] = $urandom_range(1) ? 1 : -1;
        rec_freq[b][k] = ($urandom_range(9) < 3) ? '0 : $urandom;
      end
      burst_start[b] = time0 + 3000 + b * span + $urandom_range(7);
      burst_ws[b] = burst_start[b] - $urandom_range(200);
      burst_ctx[b] = b % MCH_CTX_NUM;
    end
    // a step recorded 2^32 samples before a window must not flag it: the writer jumps 2^24
    // ahead (the sweep drops the old entry) and then to just below the aliased window
    if (test_case == "age") begin
      add_step(0, time0 + 2000);
      jump_from[0] = time0 + 4000;
      jump_to[0] = time0 + 4000 + (64'd1 << 24);
      jump_from[1] = time0 + 7000 + (64'd1 << 24);
      jump_to[1] = time0 + (64'd1 << 32) + 1000;
      burst_start[0] = time0 + (64'd1 << 32) + 1900;
      burst_ws[0] = burst_start[0] - 50;
    end
    if (test_case == "agc_close") begin
      add_step(1, burst_start[0] + n - 1);
      add_step(0, burst_start[0] + 2 * (n + cp) + 100);
      add_step(3, burst_start[1] + 4 * (n + cp) + n - 1);
      add_step(2, burst_start[1] + 5 * (n + cp));
    end
    if (test_case == "agc") begin
      // inside SHORT, at FULL's last sample, just after a window, on a masked-out chain
      add_step(0, burst_start[0] + 17);
      add_step(1, burst_start[0] + 2 * (n + cp) - cp - 1);
      add_step(3, burst_start[0] + 3 * (n + cp) + n);
      add_step(2, burst_start[0] + 4 * (n + cp) + 5);
      add_step(3, burst_start[1] + 5 * (n + cp) + n - 1);
      add_step(0, burst_start[1] + 6 * (n + cp) - 1);
    end
  end

  // run
  initial begin
    integer c;
    rst_n   = 1'b0;
    wr_next = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wr_next  = time0;
    wr_index = time0;
    wait (bursts_done == bursts);
    repeat (50) @(posedge clk);
    if (done_fifo_ctx.size() != 0) fail("extra done records");
    $display("bbuf %s: %0d bursts, %0d windows, %0d beats, %0d bad, %0d agc", test_case,
             bursts_done, windows_seen, beats, bad_windows, agc_windows);
    if (test_case == "overflow" && bad_windows == 0) fail("no overflow seen");
    if (test_case == "abort" && bad_windows != 1) fail("abort window count");
    if (test_case == "agc_close" && agc_windows < 3) fail("agc window count");
    if (test_case == "agc" && agc_windows != 3) fail("agc window count");
    if (test_case == "reset" && resets != 1) fail("reset not applied");
    if (test_case == "record_wait" && waits == 0) fail("the sequencer never waited for a record");
    if (test_case == "overflow_wait" && bad_windows != 1) fail("overflow while waiting not seen");
    if (test_case == "abort_wait" && bad_windows != 1) fail("abort while waiting not seen");
    $display("bbuf %s: %0d cycles waiting for records, peak backlog %0d", test_case, waits,
             peak_backlog);
    if ((test_case == "overflow" || test_case == "overflow_wait") &&
        peak_backlog <= MCH_BBUF_LOST_LIMIT)
      fail("peak backlog below the overflow limit");
    if (test_case == "win256" && peak_backlog == 0) fail("no backlog seen");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    #4000000;
    $display("TEST FAILED: watchdog (burst %0d window %0d)", cur_burst, cur_window);
    $finish;
  end

endmodule
