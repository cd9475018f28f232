// Burst buffer testbench: a writer whose samples are a known function of time, a context
// table, jobs, shifts and aborts, and a reader that checks every beat against the window
// rules of the burst buffer document.
module tb_bbuf;

  `include "mch_all.vh"

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer MaxBursts = 16;
  localparam integer MaxSteps = 64;
  localparam integer MaxShifts = 64;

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
  reg slip_valid = 1'b0;
  reg [MCH_CTX_W-1:0] slip_ctx = 0;
  reg [MCH_DELTA_W-1:0] slip_delta = 0;
  reg abort_valid = 1'b0;
  reg [MCH_CTX_W-1:0] abort_ctx = 0;
  wire [MCH_CTX_W-1:0] ctx_id;
  reg [MCH_CTX_REC_W-1:0] ctx_rec;
  wire rd_valid;
  reg rd_ready = 1'b0;
  wire [DataW-1:0] rd_data;
  wire [MCH_REL_W-1:0] rd_rel;
  wire rd_first;
  wire rd_last;
  wire [MCH_TAG_W-1:0] rd_tag;
  wire done_valid;
  wire [MCH_CTX_W-1:0] done_ctx;
  wire [MCH_SYM_W-1:0] done_nsym;
  wire [MCH_STATUS_W-1:0] done_status;
  wire [MCH_FLAGS_W-1:0] done_flags;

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
      .bbuf_fine_valid(fine_valid),
      .bbuf_fine_ctx(fine_ctx),
      .bbuf_fine_delta(fine_delta),
      .bbuf_slip_valid(slip_valid),
      .bbuf_slip_ctx(slip_ctx),
      .bbuf_slip_delta(slip_delta),
      .bbuf_abort_valid(abort_valid),
      .bbuf_abort_ctx(abort_ctx),
      .bbuf_ctx_id(ctx_id),
      .bbuf_ctx_rec(ctx_rec),
      .bbuf_rd_valid(rd_valid),
      .bbuf_rd_ready(rd_ready),
      .bbuf_rd_data(rd_data),
      .bbuf_rd_rel(rd_rel),
      .bbuf_rd_first(rd_first),
      .bbuf_rd_last(rd_last),
      .bbuf_rd_tag(rd_tag),
      .bbuf_done_valid(done_valid),
      .bbuf_done_ctx(done_ctx),
      .bbuf_done_nsym(done_nsym),
      .bbuf_done_status(done_status),
      .bbuf_done_flags(done_flags)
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

  // shift schedule: injected when the first beat of (burst, window) is seen
  integer shift_count = 0;
  integer shift_burst[MaxShifts];
  integer shift_window[MaxShifts];
  integer shift_fine[MaxShifts];
  integer shift_delta[MaxShifts];
  integer shift_ctx[MaxShifts];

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

  // context table, one cycle of read latency
  reg [MCH_CTX_REC_W-1:0] ctx_table[MCH_CTX_NUM];

  always @(posedge clk) ctx_rec <= ctx_table[ctx_id];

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
  integer pend_shift = 0;
  integer next_pend = 0;
  integer shift_sum = 0;
  integer good_data = 0;
  reg window_data_ok;
  reg window_overrun;
  reg abort_sent;
  reg term_window;
  reg [2:0] first_flags;
  reg [MCH_FLAGS_W-1:0] exp_flags;

  function automatic bit agc_in(input longint unsigned s, input integer n);
    integer e;
    agc_in = 0;
    for (e = 0; e < step_count; e = e + 1) begin
      if (chain_mask[step_chain[e]] && step_time[e] >= s && step_time[e] < s + n) agc_in = 1;
    end
  endfunction

  // shift pulses, one per cycle, from a queue filled at window starts
  integer pulse_queue[$];

  task automatic inject(input integer b, input integer k);
    integer e;
    for (e = 0; e < shift_count; e = e + 1) begin
      if (shift_burst[e] == b && shift_window[e] == k) begin
        pulse_queue.push_back(e);
        if (shift_ctx[e] == burst_ctx[b]) next_pend = next_pend + shift_delta[e];
      end
    end
  endtask

  always @(posedge clk) begin : pulses
    integer e;
    fine_valid <= 1'b0;
    slip_valid <= 1'b0;
    if (pulse_queue.size() != 0) begin
      e = pulse_queue.pop_front();
      if (shift_fine[e] != 0) begin
        fine_valid <= 1'b1;
        fine_ctx   <= shift_ctx[e][MCH_CTX_W-1:0];
        fine_delta <= shift_delta[e][MCH_SHIFT_W-1:0];
      end else begin
        slip_valid <= 1'b1;
        slip_ctx   <= shift_ctx[e][MCH_CTX_W-1:0];
        slip_delta <= shift_delta[e][MCH_DELTA_W-1:0];
      end
    end
  end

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
    pulse_queue.delete();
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
          pend_shift = 0;
          next_pend = 0;
          shift_sum = 0;
          good_data = 0;
          abort_sent = 0;
          exp_flags = 0;
        end else begin
          pend_shift = next_pend;
          next_pend  = 0;
          if (pend_shift < -cp) pend_shift = -cp;
          win_s = win_s + n + cp + pend_shift;
          shift_sum = shift_sum + pend_shift;
        end
        window_data_ok = 1;
        window_overrun = 0;
        term_window = abort_sent;
        first_flags = {rd_tag[MCH_TAG_AGC_BIT], rd_tag[MCH_TAG_BAD_BIT], rd_tag[MCH_TAG_LAST_BIT]};
        inject(cur_burst, cur_window);
        if (cur_burst == stall_burst && cur_window == stall_window) stall_left = stall_cycles;
        if (cur_burst == reset_burst && cur_window == reset_window) begin
          fork
            mid_reset();
          join_none
        end
        // an abort after a window's first beat makes the next window the terminator
        if (cur_burst == abort_burst && cur_window == abort_window) begin
          abort_valid <= 1'b1;
          abort_ctx   <= burst_ctx[cur_burst][MCH_CTX_W-1:0];
          abort_sent = 1;
        end
      end else begin
        abort_valid <= 1'b0;
        if (beat_in_window == 0) fail("window without first beat");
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
          if (!window_overrun && !term_window)
            fail($sformatf("burst %0d window %0d bad without cause", cur_burst, cur_window));
          if (!rd_tag[MCH_TAG_LAST_BIT]) fail("bad window without last");
        end else begin
          if (!window_data_ok)
            fail($sformatf("burst %0d window %0d data wrong but not bad", cur_burst, cur_window));
          if (term_window) fail("terminating window not bad");
          if (rd_tag[MCH_TAG_LAST_BIT] !== final_window) fail("last-symbol bit");
          if (cur_window >= 2) good_data = good_data + 1;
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
  task automatic add_shift(input integer b, input integer k, input integer fine,
                           input integer delta, input integer ctx);
    shift_burst[shift_count] = b;
    shift_window[shift_count] = k;
    shift_fine[shift_count] = fine;
    shift_delta[shift_count] = delta;
    shift_ctx[shift_count] = ctx;
    shift_count = shift_count + 1;
  endtask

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
        nlog2 = 8;
        cp = 32;
        ndata = 10;
        bursts = 3;
        rd_percent = 90;
        add_shift(0, 2, 1, 5, 0);
        add_shift(0, 4, 0, 1, 0);
        add_shift(0, 4, 1, -3, 0);
        add_shift(0, 6, 0, -1, 0);
        add_shift(0, 8, 1, -100, 0);
        add_shift(1, 3, 1, 7, 0);
        add_shift(1, 5, 0, 1, 0);
        add_shift(1, 5, 1, 9, 5);
        add_shift(1, 7, 1, -4, 1);
        add_shift(2, 2, 1, 11, 1);
        add_shift(2, 3, 0, -1, 2);
      end
      "back2back": begin
        nlog2 = 8;
        cp = 32;
        ndata = 0;
        bursts = 8;
        burst_gap = 1472 - 2 * 288;
        detect_lag = 2500;
        for (b = 0; b < 7; b = b + 1) add_shift(b + 1, 0, 1, 3, b);
        for (b = 0; b < 7; b = b + 1) add_shift(b + 1, 1, 0, 1, b);
        add_shift(3, 0, 1, 2, 3);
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
