// Tracking testbench: bursts with a known channel per chain, a common phase per symbol and a
// timing ramp. The corrected bins are checked against H X in floating point, the classes
// against the lattice rule, and the slip, stuff and burst results against the loop rules.
module tb_track;

  `include "mch_all.vh"
  `include "mch_track.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam real PI = 3.14159265358979;

  `include "tb_track_harness.svh"

  // test parameters
  int nlog2;
  int n_size;
  int used_band;
  int spacing;
  int period;
  int g_step;
  int nsym;
  int bursts;
  int cy_stall;
  int in_gap;
  int expect_stuffs;
  int bad_last;
  int go_late;
  bit aborted[MCH_CTX_NUM];
  int abort_bursts;
  real tau0;
  real tau_step;
  real theta0;
  real theta_step;
  real tolerance;

  // tables: pattern entries and PN words are fixed functions of their address
  function automatic int pattern_entry(int index);
    return (3 + 5 * index) % 32;
  endfunction

  function automatic logic [31:0] pn_word(int address);
    return 32'h9E37_79B9 ^ (address * 32'h85EB_CA6B);
  endfunction

  function automatic int pn_bit(int n);
    logic [31:0] word;
    word = pn_word(n >> 5);
    return word[n%32];
  endfunction

  assign in_take = in_valid & in_ready;

  always @(posedge clk) begin
    pn_q1 <= pn_word(pn_addr);
    pn_data <= pn_q1;
    pat_q1 <= pattern_entry(pat_addr);
    pat_data <= pat_q1;
  end

  always @(posedge clk) begin
    #0.1 cy_ready = ($urandom % 100) >= cy_stall;
  end

  function automatic int bit_reverse(int value);
    int result;
    result = 0;
    for (int i = 0; i < nlog2; i++) result |= ((value >> i) & 1) << (nlog2 - 1 - i);
    return result;
  endfunction

  function automatic int signed_bin(int n);
    return (n < n_size / 2) ? n : n - n_size;
  endfunction

  function automatic int is_used(int n);
    int k;
    k = signed_bin(n);
    return (k != 0) && (k <= used_band / 2) && (k >= -used_band / 2);
  endfunction

  function automatic int offset_of(int j);
    return pattern_entry(j % period) % spacing;
  endfunction

  function automatic int class_of(int j, int n);
    if (!is_used(n)) return 0;
    return (n % spacing == offset_of(j)) ? 2 : 1;
  endfunction

  // transmitted point: boosted PN pilot or a QPSK point from the bin and symbol
  task automatic point(input int j, input int n, output real xr, output real xi);
    case (class_of(j, n))
      0: begin
        xr = 0.0;
        xi = 0.0;
      end
      2: begin
        xr = (1 - 2 * pn_bit(n)) * 1.41421;
        xi = 0.0;
      end
      default: begin
        xr = ((n * 7 + j) % 2) ? 0.7071 : -0.7071;
        xi = ((n * 13 + j * 3) % 2) ? 0.7071 : -0.7071;
      end
    endcase
  endtask

  function automatic real chan_re(int c);
    return 6000.0 * $cos(0.7 * c + 0.3);
  endfunction

  function automatic real chan_im(int c);
    return 6000.0 * $sin(0.7 * c + 0.3);
  endfunction

  function automatic real ramp_phase(int j, int n);
    return theta0 + theta_step * j * j + 2.0 * PI * signed_bin(n) * (tau0 + tau_step * j) / n_size;
  endfunction

  function automatic logic [DATA_W-1:0] sample(int j, int n);
    real xr, xi, hr, hi, yr, yi, ph;
    logic [DATA_W-1:0] word;
    point(j, n, xr, xi);
    ph = ramp_phase(j, n);
    word = '0;
    for (int c = 0; c < MCH_CHAINS; c++) begin
      hr = chan_re(c);
      hi = chan_im(c);
      yr = hr * xr - hi * xi;
      yi = hr * xi + hi * xr;
      word[c*32+:16] = $rtoi(yr * $cos(ph) - yi * $sin(ph));
      word[c*32+16+:16] = $rtoi(yr * $sin(ph) + yi * $cos(ph));
    end
    return word;
  endfunction

  function automatic logic [MCH_TAG_W-1:0] make_tag(int ctx, int kind, int j, int last);
    logic [MCH_TAG_W-1:0] tag;
    tag = '0;
    tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] = ctx;
    tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] = kind;
    tag[MCH_TAG_SYM_LSB+:MCH_SYM_W] = j;
    tag[MCH_TAG_LAST_BIT] = last;
    tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] = nlog2;
    return tag;
  endfunction

  // one window at the FFT output in bit-reversed order, integer offset applied
  task automatic send_window(input int ctx, input int kind, input int j, input int last,
                             input int bad);
    for (int i = 0; i < n_size; i++) begin
      int b;
      int n;
      while (($urandom % 100) < in_gap) begin
        in_valid = 1'b0;
        @(posedge clk);
        #0.1;
      end
      b = bit_reverse(i);
      n = (b - 4 * g_step + 4 * n_size) % n_size;
      in_valid = 1'b1;
      in_bin = b;
      in_first = (i == 0);
      in_last = (i == n_size - 1);
      in_tag = make_tag(ctx, kind, j, last);
      // the FFT carries a window's bad bit on every beat
      in_tag[MCH_TAG_BAD_BIT] = bad;
      in_data = (kind == MCH_KIND_DATA) ? sample(j, n) : '0;
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      #0.1;
    end
    in_valid = 1'b0;
  endtask

  int errors;
  int checked;
  int symbols_done;
  int stuffs_seen;
  int slips_seen;
  int freq_seen;
  int res_seen;
  real worst;

  initial begin
    if (!$value$plusargs("nlog2=%d", nlog2)) nlog2 = 8;
    if (!$value$plusargs("used=%d", used_band)) used_band = 200;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 8;
    if (!$value$plusargs("period=%d", period)) period = 1;
    if (!$value$plusargs("g=%d", g_step)) g_step = 0;
    if (!$value$plusargs("nsym=%d", nsym)) nsym = 6;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 1;
    if (!$value$plusargs("cy_stall=%d", cy_stall)) cy_stall = 0;
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("expect_stuffs=%d", expect_stuffs)) expect_stuffs = 0;
    if (!$value$plusargs("bad_last=%d", bad_last)) bad_last = 0;
    if (!$value$plusargs("abort_bursts=%d", abort_bursts)) abort_bursts = 0;
    if (!$value$plusargs("go_late=%d", go_late)) go_late = 0;
    if (!$value$plusargs("tau0=%f", tau0)) tau0 = 0.3;
    if (!$value$plusargs("tau_step=%f", tau_step)) tau_step = 0.0;
    if (!$value$plusargs("theta0=%f", theta0)) theta0 = 0.4;
    if (!$value$plusargs("theta_step=%f", theta_step)) theta_step = 0.05;
    if (!$value$plusargs("tolerance=%f", tolerance)) tolerance = 0.01;
    n_size = 1 << nlog2;
    errors = 0;
    checked = 0;
    symbols_done = 0;
    worst = 0.0;
  end

  // stimulus
  initial begin
    logic [MCH_CTX_REC_W-1:0] record;
    in_valid = 1'b0;
    g_valid = 1'b0;
    go_valid = 1'b0;
    snap_valid = 1'b0;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.2 rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    // the snapshot holds H at every lattice index of every bank
    for (int b = 0; b < 4; b++) begin
      for (int m = 0; m < 512; m++) begin
        snap_valid = 1'b1;
        snap_bank = b[1];
        snap_odd = b[0];
        snap_idx = m;
        for (int c = 0; c < MCH_CHAINS; c++) begin
          snap_data[c*32+:16] = $rtoi(chan_re(c));
          snap_data[c*32+16+:16] = $rtoi(chan_im(c));
        end
        @(posedge clk);
        #0.1;
      end
    end
    snap_valid = 1'b0;
    for (int burst = 0; burst < bursts; burst++) begin
      int ctx;
      ctx = (burst * 3 + 1) % MCH_CTX_NUM;
      aborted[ctx] = 1'b0;
      record = '0;
      for (int i = 0; i < MCH_CTX_REC_W; i += 32) record[i+:32] = $urandom;
      record[MCH_CTX_DESC_LSB+MCH_DESC_USED_LSB+:12] = used_band;
      record[MCH_CTX_DESC_LSB+MCH_DESC_PSPACE_LSB+:6] = spacing;
      record[MCH_CTX_DESC_LSB+MCH_DESC_PPERIOD_LSB+:5] = period;
      record[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:11] = n_size / 8;
      record[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:4] = 4'hF;
      record[MCH_CTX_SHD_LSB+32*MCH_SHD_TRK_LOOP+:32] = 32'h0000_0004;
      record[MCH_CTX_SHD_LSB+32*MCH_SHD_TRK_HYST+:32] = 32'h0000_0020;
      u_store.write_record(ctx, record);
      g_valid = 1'b1;
      g_ctx = ctx;
      g_value = g_step;
      @(posedge clk);
      #0.1 g_valid = 1'b0;
      send_window(ctx, MCH_KIND_SHORT, 0, 0, 0);
      send_window(ctx, MCH_KIND_FULL, 0, 0, 0);
      // With +go_late the data windows come before the channel pass's go, as they can when the
      // channel pass is slow, and the go follows a while after them.
      if (go_late == 0) begin
        go_valid = 1'b1;
        go_ctx = ctx;
        @(posedge clk);
        #0.1 go_valid = 1'b0;
      end
      for (int j = 0; j < nsym; j++) begin
        send_window(ctx, MCH_KIND_DATA, j, j == nsym - 1, bad_last && j == nsym - 1);
      end
      if (go_late != 0) begin
        repeat (200) @(posedge clk);
        #0.1 go_valid = 1'b1;
        go_ctx = ctx;
        @(posedge clk);
        #0.1 go_valid = 1'b0;
      end
      // a burst aborted in its SHORT window: no pass, no data, only the burst result
      for (int a = 0; a < abort_bursts; a++) begin
        int abort_ctx;
        abort_ctx = (ctx + 1 + a) % MCH_CTX_NUM;
        u_store.write_record(abort_ctx, record);
        aborted[abort_ctx] = 1'b1;
        send_window(abort_ctx, MCH_KIND_SHORT, 0, 1, 1);
      end
    end
  end

  // A bad data beat ends its burst in the channel estimator's output pass, so it must follow the
  // burst's go, which the channel pass gives when it has finished with the burst's blocks.
  bit go_since_short[MCH_CTX_NUM];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (go_since_short[i]) go_since_short[i] <= 1'b0;
    end else begin
      if (in_take && in_first && in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_SHORT)
        go_since_short[in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]] <= 1'b0;
      if (go_valid) go_since_short[go_ctx] <= 1'b1;
      if (cy_valid && cy_ready && cy_tag[MCH_TAG_BAD_BIT] &&
          cy_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA &&
          !go_since_short[cy_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]]) begin
        errors++;
        $display("bad data beat of context %0d before its burst's go", cy_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]);
      end
    end
  end

  // corrected bins against H X, for every chain
  always @(posedge clk) begin
    if (rst_n && cy_valid && cy_ready) begin
      int n;
      int j;
      int expected;
      real xr, xi, er, ei, cr, ci, error_angle, gain;
      n = cy_bin;
      j = cy_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W];
      expected = cy_tag[MCH_TAG_BAD_BIT] ? 0 : class_of(j, n);
      if (cy_tag[MCH_TAG_BAD_BIT] && cy_data != '0) begin
        errors++;
        $display("bad beat was altered");
      end
      if (cy_class != expected) begin
        errors++;
        if (errors < 10) $display("class mismatch j=%0d n=%0d: %0d, expected %0d", j, n, cy_class, expected);
      end
      if (expected != 0) begin
        point(j, n, xr, xi);
        for (int c = 0; c < MCH_CHAINS; c++) begin
          er = chan_re(c) * xr - chan_im(c) * xi;
          ei = chan_re(c) * xi + chan_im(c) * xr;
          cr = $signed(cy_data[c*32+:16]);
          ci = $signed(cy_data[c*32+16+:16]);
          error_angle = $atan2(ci * er - cr * ei, cr * er + ci * ei);
          if (error_angle < 0) error_angle = -error_angle;
          gain = $sqrt((cr * cr + ci * ci) / (er * er + ei * ei));
          if (error_angle > worst) worst = error_angle;
          if (error_angle > tolerance || gain < 0.99 || gain > 1.01) begin
            errors++;
            if (errors < 10) $display("j=%0d n=%0d chain %0d: phase error %f rad, gain %f", j, n, c, error_angle, gain);
          end
          checked++;
        end
      end
      if (cy_last) symbols_done++;
    end
    if (rst_n && freq_valid) freq_seen++;
    if (rst_n && slip_valid) begin
      if (slip_delta == 2'b01) slips_seen++;
      else stuffs_seen++;
    end
    if (rst_n && res_valid) begin
      res_seen++;
      if (res_slips != 0 || res_stuffs != (!aborted[res_ctx] && expect_stuffs != 0)) begin
        errors++;
        $display("burst result ctx %0d: %0d slips, %0d stuffs", res_ctx, res_slips, res_stuffs);
      end
      if (res_valid && $test$plusargs("show_results")) begin
        $display("%0t: burst result ctx %0d", $time, res_ctx);
      end
    end
  end

  initial begin
    int cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (symbols_done == nsym * bursts) begin
        repeat (20) @(posedge clk);
        // an aborted burst's result can trail the last output pass
        for (int wait_cycles = 0; wait_cycles < 4 * n_size; wait_cycles++) begin
          if (res_seen == bursts * (1 + abort_bursts)) break;
          @(posedge clk);
        end
        $display("%0d bins checked, worst phase error %f rad, %0d frequency steps, %0d slips, %0d stuffs",
                 checked, worst, freq_seen, slips_seen, stuffs_seen);
        // the pending rule allows one stuff per burst here, because no window ever moves
        if (stuffs_seen != (expect_stuffs != 0 ? bursts : 0) || slips_seen != 0) begin
          errors++;
          $display("unexpected slip or stuff requests");
        end
        if (res_seen != bursts * (1 + abort_bursts)) begin
          errors++;
          $display("%0d burst results for %0d bursts", res_seen, bursts * (1 + abort_bursts));
        end
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
      if (cycles > 400000) begin
        $display("TEST FAILED: watchdog after %0d of %0d symbols", symbols_done, nsym * bursts);
        $finish;
      end
    end
  end

endmodule
