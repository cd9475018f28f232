// Conditioner and controller corner cases at the top level, included in the bench module

  // --------------------------------------------------------------------------
  // shared vector loading

  typedef struct {
    string directory;
    longint unsigned first_time;
    longint unsigned samples;
    int descriptors;
    bit exact;
  } cond_run_t;

  longint unsigned cond_desc_time[$];
  logic [255:0] cond_desc_word[$];
  beat_list_t cond_planned_outputs;
  beat_list_t cond_planned_reports;

  // registers, expected beats, samples and descriptors of one vector directory; the expected beats are
  // kept aside in the planned lists when the test judges the streams itself
  task automatic cond_load(output cond_run_t run, input bit keep_aside);
    int fd, outputs, reports;
    string line;
    run.descriptors = -1;
    if (!$value$plusargs("vectors=%s", run.directory)) begin
      fail("no +vectors=DIR given");
      return;
    end
    read_meta(run.directory, run.first_time, run.samples, run.descriptors, run.exact);
    if (run.descriptors < 0) return;
    $display("vectors: %s, first sample %0d, %0d samples, %0d descriptors, %s", run.directory, run.first_time,
             run.samples, run.descriptors, run.exact ? "bit-exact" : "approximate");
    adc.enabled = 0;
    apply_register_file(run.directory);
    outputs = load_expected_outputs(run.directory, run.exact);
    reports = load_expected_reports(run.directory);
    if (reports != run.descriptors) fail($sformatf("vectors: %0d reports for %0d descriptors", reports, run.descriptors));
    if (keep_aside) begin
      cond_planned_outputs = out.expected;
      cond_planned_reports = rpt.expected;
      out.expected.delete();
      rpt.expected.delete();
      out.checking = 0;
      rpt.checking = 0;
    end
    if (adc.load({run.directory, "/adc.txt"}) <= 0) begin
      run.descriptors = -1;
      return;
    end
    cond_desc_time.delete();
    cond_desc_word.delete();
    fd = open_vector(run.directory, "desc.txt");
    if (fd == 0) begin
      run.descriptors = -1;
      return;
    end
    while ($fgets(line, fd) > 0) begin
      longint unsigned t;
      logic [255:0] w;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %h", t, w) != 2) fail($sformatf("vectors: unparsed line in desc.txt: %s", line));
      else begin
        cond_desc_time.push_back(t);
        cond_desc_word.push_back(w);
      end
    end
    $fclose(fd);
    check(cond_desc_word.size() == run.descriptors,
          $sformatf("vectors: desc.txt holds %0d descriptors", cond_desc_word.size()));
  endtask

  // the register writes of regs.txt below the table sets
  task automatic cond_apply_registers_only(string directory);
    int fd, count;
    string line;
    logic [31:0] address, data;
    fd = open_vector(directory, "regs.txt");
    if (fd == 0) return;
    count = 0;
    while ($fgets(line, fd) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h", address, data) != 2) begin
        fail($sformatf("vectors: unparsed line in regs.txt: %s", line));
        continue;
      end
      if (address[15:0] >= MCH_REG_TSET_BASE) continue;
      write_reg(address[15:0], data);
      count++;
    end
    $fclose(fd);
    $display("vectors: %0d register writes, tables left as loaded", count);
  endtask

  function automatic bit cond_field_full(logic [255:0] mask, int lsb, int width);
    for (int k = 0; k < width; k++) if (mask[lsb + k] !== 1'b1) return 0;
    return 1;
  endfunction

  // planned output beats of burst index b (counted by burst_first), data compared only for exact bursts
  function automatic void cond_burst_beats(int b, ref beat_t beats[$]);
    int burst;
    burst = -1;
    beats.delete();
    foreach (cond_planned_outputs[i]) begin
      if (cond_planned_outputs[i].user[MCH_OUT_USER_BURST_FIRST]) burst++;
      if (burst == b) beats.push_back(cond_planned_outputs[i]);
    end
  endfunction

  function automatic int cond_burst_index(int descriptor);
    // bursts with output beats, in order; a descriptor without beats has none
    int burst;
    burst = -1;
    for (int i = 0; i <= descriptor && i < cond_planned_reports.size(); i++)
      if (rpt_status(cond_planned_reports[i].data) == MCH_STATUS_OK) burst++;
    return burst;
  endfunction

  // --------------------------------------------------------------------------
  // An output stall that outlasts the buffer cuts the first burst while the next window is armed. The
  // first burst ends at a symbol boundary with a terminator and an OVERFLOW report, and the next burst
  // is received in full, beat for beat as planned.

  task automatic test_overflow_next();
    cond_run_t run;
    int stall_after, stall_cycles, delivered, symbols, terminator;
    beat_t first_beats[$], next_beats[$];
    bit first_exact, next_exact;
    logic [255:0] r, mask;

    if (!$value$plusargs("stall_after=%d", stall_after)) stall_after = 500;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 16000;
    cond_load(run, 1);
    if (run.descriptors < 0) return;
    check(run.descriptors == 2 && cond_planned_reports.size() == 2, "overflow_next: two bursts expected");
    if (cond_planned_reports.size() != 2) return;
    cond_burst_beats(0, first_beats);
    cond_burst_beats(1, next_beats);
    first_exact = cond_field_full(cond_planned_reports[0].mask, MCH_RPT_TIMING_LSB, 64);
    next_exact = cond_field_full(cond_planned_reports[1].mask, MCH_RPT_TIMING_LSB, 64);

    adc.next_time = run.first_time;
    adc.enabled = 1;
    @(posedge clk);
    fork
      foreach (cond_desc_word[i]) begin
        while (adc.next_time <= cond_desc_time[i]) @(posedge clk);
        desc.send(cond_desc_word[i]);
      end
      begin
        logic [31:0] status;
        while (out.accepted < stall_after) @(posedge clk);
        out.stall(stall_cycles);
        read_reg(MCH_REG_STATUS, status);
        $display("overflow_next: %s sink stalled for %0d cycles after %0d beats at sample %0d, STATUS 0x%08h",
                 OUT_NAME, stall_cycles, stall_after, now_time(), status);
        check(status[8] === 1'b1 && status[22:16] == 2,
              $sformatf("overflow_next: STATUS 0x%08h at the stall, expected the next window open and two slots", status));
      end
    join
    wait_reports(2, int'(run.samples) * 3 + 40000);
    begin
      bit arrived;
      out.wait_beats(1, 20000, arrived);
    end
    repeat (200) @(posedge clk);

    // first burst: planned beats up to a symbol boundary, then one terminator
    terminator = -1;
    foreach (out.received[i])
      if (terminator < 0 && out.received[i].user[MCH_OUT_USER_TERMINATOR]) terminator = i;
    check(terminator >= 1, "overflow_next: no terminator beat after the first burst's beats");
    if (terminator < 1) return;
    check(terminator < first_beats.size(),
          $sformatf("overflow_next: terminator after %0d beats, the first burst plans %0d", terminator, first_beats.size()));
    symbols = 0;
    for (int i = 0; i < terminator && i < first_beats.size(); i++) begin
      check(out.received[i].user === first_beats[i].user && out.received[i].last === first_beats[i].last,
            $sformatf("overflow_next: beat %0d framing %0d/0x%0h, planned %0d/0x%0h", i, out.received[i].last,
                      out.received[i].user, first_beats[i].last, first_beats[i].user));
      if (first_exact) check(out.received[i].data === first_beats[i].data, $sformatf("overflow_next: beat %0d data", i));
      if (out.received[i].user[MCH_OUT_USER_SYM_FIRST]) symbols++;
    end
    if (terminator < first_beats.size())
      check(first_beats[terminator].user[MCH_OUT_USER_SYM_FIRST] === 1'b1,
            $sformatf("overflow_next: stream cut inside a symbol at beat %0d", terminator));
    check(out.received[terminator].last === 1'b1 && out.received[terminator].data === '0,
          "overflow_next: terminator without tlast or with data");

    // next burst: every planned beat after the terminator
    delivered = out.received.size() - terminator - 1;
    check(delivered == next_beats.size(),
          $sformatf("overflow_next: %0d beats of the next burst, planned %0d", delivered, next_beats.size()));
    for (int i = 0; i < delivered && i < next_beats.size(); i++) begin
      beat_t got;
      got = out.received[terminator + 1 + i];
      check(got.user === next_beats[i].user && got.last === next_beats[i].last,
            $sformatf("overflow_next: next burst beat %0d framing %0d/0x%0h, planned %0d/0x%0h", i, got.last, got.user,
                      next_beats[i].last, next_beats[i].user));
      if (next_exact) check(got.data === next_beats[i].data, $sformatf("overflow_next: next burst beat %0d data", i));
    end

    // reports: OVERFLOW with the delivered symbols, then the planned report of the next burst
    check(rpt.received.size() == 2, $sformatf("overflow_next: %0d reports", rpt.received.size()));
    if (rpt.received.size() < 2) return;
    r = rpt.received[0].data;
    mask = cond_planned_reports[0].mask;
    check(rpt_status(r) == MCH_STATUS_OVERFLOW,
          $sformatf("overflow_next: first report %s, expected OVERFLOW", status_name(rpt_status(r))));
    check(r[MCH_RPT_NSYM_LSB +: MCH_SYM_W] == symbols,
          $sformatf("overflow_next: report nsym %0d, %0d symbols delivered", r[MCH_RPT_NSYM_LSB +: MCH_SYM_W], symbols));
    // status and nsym are checked above; slips and stuffs count requests of symbols that were never read
    mask[MCH_RPT_STATUS_LSB +: MCH_STATUS_W] = '0;
    mask[MCH_RPT_NSYM_LSB +: MCH_SYM_W] = '0;
    mask[MCH_RPT_SLIPS_LSB +: 8] = '0;
    mask[MCH_RPT_STUFFS_LSB +: 8] = '0;
    check((r & mask) === (cond_planned_reports[0].data & mask),
          $sformatf("overflow_next: first report%s", rpt_diff(cond_planned_reports[0].data, r, mask)));
    r = rpt.received[1].data;
    mask = cond_planned_reports[1].mask;
    check((r & mask) === (cond_planned_reports[1].data & mask),
          $sformatf("overflow_next: next report%s", rpt_diff(cond_planned_reports[1].data, r, mask)));
    $display("overflow_next: %0d symbols before the terminator, next burst %0d beats", symbols, delivered);
  endtask

  // --------------------------------------------------------------------------
  // Reset with every stream busy: samples arriving, a descriptor offered against a full queue, register
  // writes and reads in flight, a report held by its sink and the output in mid-burst. In the first cycle
  // after the reset a descriptor, a register write and a read are accepted and an ADC slot that misses
  // chain 3 is counted; a slot that misses chain 2 in the last reset cycle is not. The tables are not
  // reset, so only the registers are written again, and the bursts still ahead are received as planned.

  task automatic cond_background_descriptors();
    while (traffic_on && rst_n) desc.send(desc_pack(desc_late(16'h0A00 + 16'($urandom_range(255)))), 1_000_000);
  endtask

  task automatic cond_background_registers();
    logic [31:0] data;
    logic [1:0] resp;
    while (traffic_on && rst_n) begin
      if ($urandom_range(1)) axil.write(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, $urandom(), resp);
      else axil.read(MCH_REG_COND_BASE + 4 * $urandom_range(12), data, resp);
    end
  endtask

  task automatic test_reset_streams();
    cond_run_t run;
    int first, kept_beats, reset_cycles;
    longint unsigned release_time;
    longint unsigned first_cycle;
    logic [1:0] wresp, rresp;
    logic [31:0] data;
    bit accepted;
    desc_t late_before, late_after;

    cond_load(run, 1);
    if (run.descriptors < 0) return;
    // the model restarts the conditioner at the scenario's first slot after the reset
    begin
      int fd;
      string line;
      release_time = 0;
      reset_cycles = 0;
      fd = open_vector(run.directory, "meta.txt");
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        void'($sscanf(line, "reset_release=%d", release_time));
        void'($sscanf(line, "reset_cycles=%d", reset_cycles));
      end
      $fclose(fd);
      check(release_time > 0 && reset_cycles > 0, "reset_streams: meta.txt names no reset");
      if (release_time == 0 || reset_cycles == 0) return;
    end

    // a LATE report ahead of the bursts, held by its sink until the reset
    rpt.ready_percent = 0;
    out.ready_percent = 70;
    late_before = desc_late(16'h0A00);
    adc.next_time = run.first_time;
    adc.enabled = 1;
    @(posedge clk);
    desc.send(desc_pack(late_before));
    fork
      foreach (cond_desc_word[i]) begin
        while (adc.next_time <= cond_desc_time[i]) @(posedge clk);
        desc.send(cond_desc_word[i]);
      end
    join
    while (out.accepted < 400) @(posedge clk);
    traffic_on = 1;
    fork
      cond_background_registers();
      cond_background_descriptors();
    join_none
    // the slot of the cycle in which rst_n falls, so that the first slot after it is release_time
    do begin
      @(posedge clk);
      #1;
    end while (adc.next_time < release_time - reset_cycles - 1);
    check(adc.next_time == release_time - reset_cycles - 1, "reset_streams: the reset's sample has passed");
    check(m_rpt_tvalid === 1'b1, "reset_streams: no report waiting at the reset");
    check(s_desc_tvalid === 1'b1 && s_desc_tready === 1'b0, "reset_streams: no descriptor waiting on a full queue");
    $display("reset_streams: reset after %0d %s beats at sample %0d, report waiting %0d, descriptor waiting %0d",
             out.accepted, OUT_NAME, now_time(), m_rpt_tvalid, s_desc_tvalid);

    // reset; chain 2 misses the slot of the last reset cycle and chain 3 the slot of the first cycle after it
    #2;
    rst_n = 1'b0;
    axil.abandon();
    desc.abandon();
    traffic_on = 0;
    repeat (reset_cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    adc.drop_next = 4'b0100;
    @(posedge clk);
    #1;
    adc.drop_next = 4'b1000;
    @(posedge clk);
    first_cycle = edge_cycle + 1;
    #1;
    check(adc.next_time == release_time + 1, $sformatf("reset_streams: first slot after the reset at sample %0d, planned %0d",
                                                       adc.next_time - 1, release_time));
    out.clear();
    rpt.clear();
    out.checking = 1;
    rpt.checking = 1;
    rpt.ready_percent = 100;
    out.ready_percent = 100;

    late_after = desc_late(16'h0B00);
    rpt.expect_beat(rpt_short(late_after.tag, MCH_STATUS_LATE));
    fork
      desc.try_send(desc_pack(late_after), 20, accepted);
      axil.write(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, 32'h5EED_0001, wresp);
      axil.read(MCH_REG_ID, data, rresp);
    join
    check(accepted && desc.accepted_cycle == first_cycle,
          $sformatf("reset_streams: descriptor accepted at cycle %0d, expected %0d", desc.accepted_cycle, first_cycle));
    check(axil.write_cycle == first_cycle && axil.read_cycle == first_cycle,
          $sformatf("reset_streams: write and read accepted at cycles %0d and %0d, expected %0d", axil.write_cycle,
                    axil.read_cycle, first_cycle));
    check(wresp === OKAY && rresp === OKAY && data === MCH_ID_VALUE,
          $sformatf("reset_streams: responses %0d/%0d, ID 0x%08h", wresp, rresp, data));
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0000_0008, "only the slot of the first cycle after reset counted");
    expect_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, 32'h5EED_0001, "written in the first cycle after reset");
    write_reg(MCH_REG_CHAIN_ERR, 32'hFFFF_FFFF);
    write_reg(MCH_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // registers again, then every window that is still ahead
    cond_apply_registers_only(run.directory);
    first = -1;
    foreach (cond_desc_word[i])
      if (first < 0 && cond_desc_word[i][MCH_DESC_START_LSB +: 64] > now_time() + 2000) first = i;
    check(first > 0, "reset_streams: no window left after the reset");
    if (first <= 0) return;
    $display("reset_streams: bursts from tag %0d on are received after the reset", cond_desc_word[first][15:0]);
    kept_beats = 0;
    for (int i = first; i < cond_planned_reports.size(); i++) begin
      beat_t beats[$];
      logic [255:0] mask;
      // slots restart from zero after the reset, which the model's allocation does not know
      mask = cond_planned_reports[i].mask;
      mask[MCH_RPT_CTX_LSB +: 6] = '0;
      rpt.expect_beat(cond_planned_reports[i].data, 0, 0, mask);
      if (rpt_status(cond_planned_reports[i].data) != MCH_STATUS_OK) continue;
      cond_burst_beats(cond_burst_index(i), beats);
      // data of a burst that the model vouches for (its measured report fields unmasked) must match
      foreach (beats[k])
        out.expect_beat(beats[k].data, beats[k].last, beats[k].user,
                        cond_field_full(mask, MCH_RPT_TIMING_LSB, 64) ? '1 : '0);
      kept_beats += beats.size();
    end
    for (int i = first; i < cond_desc_word.size(); i++) desc.send(cond_desc_word[i]);
    wait_reports(1 + cond_desc_word.size() - first, 400000);
    if (kept_beats > 0) begin
      bit arrived;
      out.wait_beats(kept_beats, 20000, arrived);
    end
    repeat (200) @(posedge clk);
    check(out.accepted == kept_beats, $sformatf("reset_streams: %0d %s beats after the reset, planned %0d", out.accepted,
                                                OUT_NAME, kept_beats));
  endtask

  // --------------------------------------------------------------------------
  // Shadow writes and descriptor pushes around the detection cycle. Every window has the same numerology,
  // offset and place relative to its start, so its decision comes a fixed number of cycles after its start.
  // The first window measures that distance from STATUS (window open drops in the cycle after the
  // decision). Each later window's BACKOFF write and descriptor push are then accepted together at one
  // offset from -4 to +4 cycles around the previous window's decision. The push is never earlier than the
  // write, so the new window must see the new BACKOFF and the decided one never does: both are compared
  // with the model, which gives every window its own BACKOFF.

  task automatic test_detect_cycle();
    cond_run_t run;
    int fd;
    string line;
    longint unsigned write_address[$], write_data[$];
    longint signed decision_lag, time_minus_cycle, fall_cycle;
    int offsets[$];
    int covered;

    cond_load(run, 0);
    if (run.descriptors < 0) return;
    fd = open_vector(run.directory, "regs_timed.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      longint unsigned t;
      logic [31:0] a, d;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %h %h", t, a, d) != 3) fail($sformatf("unparsed line in regs_timed.txt: %s", line));
      else begin
        write_address.push_back(a);
        write_data.push_back(d);
      end
    end
    $fclose(fd);
    offsets = '{-4, -3, -2, -1, 0, 1, 2, 3, 4};
    check(write_address.size() == run.descriptors - 1 && run.descriptors == offsets.size() + 3,
          $sformatf("detect_cycle: %0d windows with %0d writes, expected %0d and one write each after the first",
                    run.descriptors, write_address.size(), offsets.size() + 3));
    if (write_address.size() != run.descriptors - 1 || run.descriptors != offsets.size() + 3) return;

    adc.next_time = run.first_time;
    adc.enabled = 1;
    @(posedge clk);
    #1;
    time_minus_cycle = longint'(now_time()) - longint'(cycle);

    // window 0 alone, its decision found by polling STATUS
    desc.send(cond_desc_word[0]);
    begin
      logic [31:0] status;
      longint unsigned start;
      start = cond_desc_word[0][MCH_DESC_START_LSB +: 64];
      while (now_time() < start) @(posedge clk);
      fall_cycle = -1;
      while (fall_cycle < 0) begin
        read_reg(MCH_REG_STATUS, status);
        if (status[8] === 1'b0) fall_cycle = axil.read_cycle;
      end
      // the read that sees the window closed was accepted at most two cycles after the one that closed it
      decision_lag = fall_cycle - 1 - (longint'(start) - time_minus_cycle);
      $display("detect_cycle: window 0 closed by cycle %0d, decision %0d to %0d cycles after its start", fall_cycle,
               decision_lag - 1, decision_lag);
    end

    // window 1 after the decision, then each later one at its offset
    write_reg(write_address[0][15:0], write_data[0]);
    desc.send(cond_desc_word[1]);
    covered = 0;
    for (int j = 2; j < run.descriptors; j++) begin
      longint signed previous_decision, at;
      int k;
      logic [1:0] resp;
      bit accepted;
      k = j - 2 < offsets.size() ? offsets[j - 2] : 8;
      previous_decision = longint'(cond_desc_word[j - 1][MCH_DESC_START_LSB +: 64]) - time_minus_cycle + decision_lag;
      at = previous_decision + k;
      // tasks drive at the coming falling edge, and the handshake completes at the rising edge after it
      // the last window checks that its predecessor decided where the first window said
      if (j == run.descriptors - 1) begin
        logic [31:0] status;
        while (longint'(cycle) < previous_decision - 6) begin
          @(posedge clk);
          #1;
        end
        fall_cycle = -1;
        while (fall_cycle < 0 && longint'(cycle) < previous_decision + 6) begin
          read_reg(MCH_REG_STATUS, status);
          if (status[8] === 1'b0) fall_cycle = axil.read_cycle;
        end
        $display("detect_cycle: window %0d closed by cycle %0d, decision predicted at %0d", j - 1, fall_cycle,
                 previous_decision);
        check(fall_cycle >= previous_decision && fall_cycle <= previous_decision + 2,
              $sformatf("detect_cycle: window %0d closed by cycle %0d, predicted decision %0d", j - 1, fall_cycle,
                        previous_decision));
      end
      while (longint'(cycle) < at) begin
        @(posedge clk);
        #1;
      end
      fork
        axil.write(write_address[j - 1][15:0], write_data[j - 1], resp);
        desc.try_send(cond_desc_word[j], 100, accepted);
      join
      check(resp === OKAY && accepted, $sformatf("detect_cycle: window %0d write or push refused", j));
      check(axil.write_cycle == desc.accepted_cycle,
            $sformatf("detect_cycle: window %0d write at cycle %0d, push at %0d", j, axil.write_cycle, desc.accepted_cycle));
      $display("detect_cycle: window %0d BACKOFF %0d written and pushed %0d cycles after the decision of window %0d",
               j, write_data[j - 1], longint'(axil.write_cycle) - previous_decision, j - 1);
      if (longint'(axil.write_cycle) - previous_decision >= -1 && longint'(axil.write_cycle) - previous_decision <= 0)
        covered++;
    end
    check(covered >= 2, $sformatf("detect_cycle: only %0d writes within a cycle of a decision", covered));
    wait_reports(run.descriptors, int'(run.samples) * 3 + 20000);
    begin
      bit arrived;
      out.wait_beats(out.accepted + out.expected.size(), 20000, arrived);
    end
    repeat (200) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // The model's vectors with the front end and the AGC ports as the model has them: the front end
  // applies the gain words with the model's table, latency and settle, and agc_gain and agc_hold are
  // compared in every cycle of the scenario with the model's (agc.txt), except where it marks a chain's
  // hold or gain word as free because it only estimates that time.

  typedef struct {
    longint unsigned at;
    int chain;
    int kind;
    int value;
  } agc_event_t;

  agc_event_t agc_events[$];
  longint unsigned agc_cycles = 0;
  int unsigned agc_mismatches = 0;
  int unsigned agc_compared = 0;
  bit agc_done = 0;

  function automatic bit load_agc(string directory);
    int fd;
    string line, kind;
    agc_event_t e;
    agc_events.delete();
    fd = open_vector(directory, "agc.txt");
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() > 0 && line[0] == "#") begin
        void'($sscanf(line, "# cycle chain kind value (samples %d)", agc_cycles));
        continue;
      end
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %s %d", e.at, e.chain, kind, e.value) != 4) begin
        fail($sformatf("vectors: unparsed line in agc.txt: %s", line));
        continue;
      end
      e.kind = kind == "gain" ? 0 : kind == "hold" ? 1 : kind == "free" ? 2 : kind == "gain_free" ? 3 : -1;
      if (e.kind < 0) fail($sformatf("vectors: unknown kind in agc.txt: %s", line));
      else agc_events.push_back(e);
    end
    $fclose(fd);
    check(agc_cycles > 0, "vectors: agc.txt names no sample count");
    return agc_cycles > 0;
  endfunction

  task automatic agc_monitor();
    logic [7:0] gain[MCH_CHAINS];
    bit hold[MCH_CHAINS];
    longint unsigned free_until[MCH_CHAINS];
    longint unsigned gain_free_until[MCH_CHAINS];
    int next;
    for (int c = 0; c < MCH_CHAINS; c++) begin
      gain[c] = MCH_COND_RESET_CTRL[MCH_COND_CTRL_GAIN_LSB +: 8];
      hold[c] = 0;
      free_until[c] = 0;
      gain_free_until[c] = 0;
    end
    next = 0;
    wait (adc.file_started);
    for (longint unsigned k = 0; k < agc_cycles; k++) begin
      while (adc.cycle < adc.first_file_cycle + k) @(negedge clk);
      while (next < agc_events.size() && agc_events[next].at <= k) begin
        case (agc_events[next].kind)
          0: gain[agc_events[next].chain] = agc_events[next].value;
          1: hold[agc_events[next].chain] = agc_events[next].value != 0;
          2: free_until[agc_events[next].chain] = k + agc_events[next].value;
          default: gain_free_until[agc_events[next].chain] = k + agc_events[next].value;
        endcase
        next++;
      end
      for (int c = 0; c < MCH_CHAINS; c++) begin
        agc_compared++;
        if ((k >= gain_free_until[c] && agc_gain[8*c +: 8] !== gain[c]) || (k >= free_until[c] && agc_hold[c] !== hold[c])) begin
          agc_mismatches++;
          if (agc_mismatches <= 8)
            fail($sformatf("agc: cycle %0d of the scenario, chain %0d: agc_gain %0d hold %b, the model has %0d hold %b%s",
                           k, c, agc_gain[8*c +: 8], agc_hold[c], gain[c], hold[c],
                           k < free_until[c] ? " (hold free)" : ""));
          else error_count++;
        end
      end
    end
    $display("agc: %0d cycles of agc_gain and agc_hold compared, %0d mismatches", agc_cycles, agc_mismatches);
    agc_done = 1;
  endtask

  // The scenario's cycles can outlast the reports, with idle cycles among the samples, so the monitor is
  // waited for before it is judged.
  task automatic check_agc_complete();
    wait (agc_done);
    check(agc_compared >= agc_cycles * MCH_CHAINS,
          $sformatf("agc: only %0d of %0d cycles compared", agc_compared / MCH_CHAINS, agc_cycles));
  endtask

  // Report context slots by the interface document's rule (Reports): two bursts whose report and output
  // beats overlap, that is, a later burst's output beat before an earlier burst's report is accepted,
  // carry different ctx values, and every value is below MCH_CTX_NUM.
  longint unsigned report_cycles[$];
  longint unsigned first_beat_cycles[$];

  always @(posedge clk) begin
    if (rst_n === 1'b1 && m_rpt_tvalid === 1'b1 && m_rpt_tready === 1'b1) report_cycles.push_back(cycle);
    if (rst_n === 1'b1 && m_out_tvalid === 1'b1 && m_out_tready === 1'b1 && m_out_tuser[MCH_OUT_USER_BURST_FIRST])
      first_beat_cycles.push_back(cycle);
  end

  function automatic void check_ctx_rule();
    int burst_of[$];
    int bursts, pairs;
    bursts = 0;
    foreach (rpt.received[i]) begin
      int unsigned status;
      status = rpt_status(rpt.received[i].data);
      if (status == MCH_STATUS_OVERFLOW || status == MCH_STATUS_ABORT) begin
        $display("ctx rule: not applied, a burst was cut and may have sent no beat");
        return;
      end
      if (status == MCH_STATUS_OK) begin
        burst_of.push_back(bursts);
        bursts++;
      end else burst_of.push_back(-1);
    end
    check(bursts == first_beat_cycles.size() && report_cycles.size() == rpt.received.size(),
          $sformatf("ctx rule: %0d detected bursts, %0d first beats, %0d reports", bursts, first_beat_cycles.size(),
                    report_cycles.size()));
    if (bursts != first_beat_cycles.size() || report_cycles.size() != rpt.received.size()) return;
    pairs = 0;
    foreach (rpt.received[j]) begin
      int unsigned ctx_j;
      if (burst_of[j] < 0) continue;
      ctx_j = rpt.received[j].data[MCH_RPT_CTX_LSB +: 6];
      check(ctx_j < MCH_CTX_NUM, $sformatf("ctx rule: report %0d names slot %0d", j, ctx_j));
      for (int i = 0; i < j; i++) begin
        if (burst_of[i] < 0 || first_beat_cycles[burst_of[j]] >= report_cycles[i]) continue;
        pairs++;
        check(rpt.received[i].data[MCH_RPT_CTX_LSB +: 6] != ctx_j,
              $sformatf("ctx rule: reports %0d and %0d were in flight together and both name slot %0d", i, j, ctx_j));
      end
    end
    $display("ctx rule: %0d pairs of bursts in flight together, slots compared (reports at %p, first beats at %p)", pairs,
             report_cycles, first_beat_cycles);
  endfunction

  task automatic test_cond_vectors();
    string directory;
    int hold_cycles;
    if (!$value$plusargs("vectors=%s", directory)) begin
      fail("no +vectors=DIR given");
      return;
    end
    if (adc.load_frontend({directory, "/frontend.txt"}) != 256) return;
    if (!load_agc(directory)) return;
    // the front end's hold check lets a held chain move once, to its window's preset word
    begin
      int fd;
      string line;
      longint unsigned t;
      logic [255:0] w;
      fd = open_vector(directory, "desc.txt");
      if (fd == 0) return;
      while ($fgets(line, fd) > 0)
        if (data_line(line) && $sscanf(line, "%d %h", t, w) == 2 && w[MCH_DESC_PRESET_EN_BIT])
          for (int c = 0; c < MCH_CHAINS; c++)
            if (w[MCH_DESC_CHAINS_LSB + c]) adc.preset_word[c] = w[MCH_DESC_PRESET_LSB +: 8];
      $fclose(fd);
    end
    $display("vectors: front end latency %0d, settle %0d", adc.agc_latency, adc.agc_settle);
    fork
      agc_monitor();
      // a report sink held from the first output beat lets later bursts' beats pass the first report
      if ($value$plusargs("rpt_hold=%d", hold_cycles)) begin
        wait (first_beat_cycles.size() > 0);
        rpt.stall(hold_cycles);
        $display("vectors: report sink held for %0d cycles from the first output beat", hold_cycles);
      end
    join_none
    test_vectors();
    check_ctx_rule();
    check_agc_complete();
  endtask

  // --------------------------------------------------------------------------
  // Table words read back over the register port: every table of both sets while free, the bits a
  // table does not hold read as zero, a V low half that shows only with its pair, SLVERR and zero for
  // gaps inside a set's range and for a set in use, and a read that meets a write on one word.

  typedef struct {
    logic [15:0] offset;
    int words;
    logic [31:0] held;
  } table_region_t;

  logic [31:0] table_image[2][logic [15:0]];

  function automatic void table_regions(ref table_region_t regions[$]);
    table_region_t r;
    regions.delete();
    r.offset = MCH_TBL_X1_OFS; r.words = 64; r.held = '1; regions.push_back(r);
    r.offset = MCH_TBL_X2_OFS; r.words = 256; r.held = '1; regions.push_back(r);
    r.offset = MCH_TBL_PN_OFS; r.words = 128; r.held = '1; regions.push_back(r);
    r.offset = MCH_TBL_PAT_OFS; r.words = 16; r.held = 32'h0000_001F; regions.push_back(r);
    r.offset = MCH_TBL_V_OFS; r.words = 2048; r.held = '1; regions.push_back(r);
  endfunction

  function automatic logic [15:0] set_base(bit set);
    return MCH_REG_TSET_BASE + (set ? MCH_REG_TSET_STRIDE : 16'h0);
  endfunction

  // word indices of a region to exercise: both ends and a few between
  function automatic void table_words(int words, ref int picks[$]);
    picks = '{0, 1, words - 2, words - 1};
    for (int k = 0; k < 6; k++) picks.push_back(2 * $urandom_range(words / 2 - 1));
  endfunction

  task automatic table_load(bit set, ref table_region_t regions[$]);
    foreach (regions[i]) begin
      int picks[$];
      bit pairs;
      // V words go in pairs, so its picks are entries
      pairs = regions[i].offset == MCH_TBL_V_OFS;
      table_words(pairs ? regions[i].words / 2 : regions[i].words, picks);
      foreach (picks[k]) begin
        logic [15:0] address;
        logic [31:0] data;
        address = set_base(set) + regions[i].offset + 16'((pairs ? 8 : 4) * picks[k]);
        data = $urandom();
        write_reg(address, data);
        if (pairs) begin
          // the pair: the odd word completes the entry and holds six bits
          logic [31:0] high;
          high = $urandom();
          write_reg(address + 4, high);
          table_image[set][address] = data;
          table_image[set][address + 4] = high & 32'h3F;
        end else table_image[set][address] = data & regions[i].held;
      end
    end
  endtask

  task automatic table_compare(bit set, string what);
    logic [31:0] image[logic [15:0]];
    image = table_image[set];
    foreach (image[address]) expect_reg(address, image[address], what);
  endtask

  task automatic test_table_readback();
    table_region_t regions[$];
    logic [15:0] gaps[$];
    logic [31:0] data;
    logic [15:0] v_entry;
    logic [31:0] image[logic [15:0]];
    desc_t d;

    table_regions(regions);
    table_load(0, regions);
    table_load(1, regions);
    table_compare(0, "set 0 read back");
    table_compare(1, "set 1 read back");

    // a V low half alone stays in the staging register
    v_entry = set_base(1) + MCH_TBL_V_OFS + 16'(8 * 77);
    write_reg(v_entry, 32'h1111_2222);
    write_reg(v_entry + 4, 32'h0000_0015);
    expect_reg(v_entry, 32'h1111_2222, "V entry after its pair");
    write_reg(v_entry, 32'h3333_4444);
    expect_reg(v_entry, 32'h1111_2222, "V low half written without its high half");
    write_reg(v_entry + 4, 32'hFFFF_FFEA);
    expect_reg(v_entry, 32'h3333_4444, "V low half once its pair is complete");
    expect_reg(v_entry + 4, 32'h0000_002A, "V high half holds six bits");
    table_image[1][v_entry] = 32'h3333_4444;
    table_image[1][v_entry + 4] = 32'h0000_002A;

    // gaps inside a set's range: SLVERR, zero, nothing written
    gaps = '{16'h0100, 16'h0200, 16'h03FC, 16'h0A40, 16'h0A44, 16'h1000, 16'h1FFC};
    for (int set = 0; set < 2; set++)
      foreach (gaps[i]) begin
        write_reg(set_base(set) + gaps[i], $urandom(), SLVERR);
        read_reg(set_base(set) + gaps[i], data, SLVERR);
        check(data === 32'h0, $sformatf("gap 0x%04h read 0x%08h", set_base(set) + gaps[i], data));
      end
    table_compare(0, "set 0 after gap writes");
    table_compare(1, "set 1 after gap writes");

    // a set in use: its report held back keeps it in use
    rpt.ready_percent = 0;
    repeat (3) @(posedge clk);
    d = desc_late(16'h0C00);
    d.tset = 1;
    rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_LATE));
    desc.send(desc_pack(d));
    repeat (30) @(posedge clk);
    expect_reg(MCH_REG_TABLE_BUSY, 32'h2, "set 1 held by a waiting report");
    image = table_image[1];
    foreach (image[address]) begin
      read_reg(address, data, SLVERR);
      check(data === 32'h0, $sformatf("read of set 1 in use at 0x%04h gave 0x%08h", address, data));
    end
    foreach (gaps[i]) read_reg(set_base(1) + gaps[i], data, SLVERR);
    table_compare(0, "set 0 while set 1 in use");
    rpt.ready_percent = 100;
    wait_reports(1, 200);
    repeat (3) @(posedge clk);
    table_compare(1, "set 1 after its report");

    // a read that meets a write on one table word sees the word after the write
    for (int k = 0; k < 12; k++) begin
      logic [15:0] address;
      logic [31:0] old_value, new_value;
      logic [1:0] wresp, rresp;
      address = set_base(k % 2) + MCH_TBL_X2_OFS + 16'(4 * $urandom_range(255));
      old_value = $urandom();
      new_value = ~old_value;
      write_reg(address, old_value);
      fork
        axil.write(address, new_value, wresp);
        begin
          repeat (k % 3) @(posedge clk);
          axil.read(address, data, rresp);
        end
      join
      check(wresp === OKAY && rresp === OKAY, "table write and read together: responses");
      check(axil.read_cycle != axil.write_cycle, $sformatf("table read accepted in the cycle of a write (%0d)",
                                                            axil.write_cycle));
      if (axil.read_cycle < axil.write_cycle)
        check(data === old_value, $sformatf("table read %0d cycles before the write returned 0x%08h, old 0x%08h",
                                            axil.write_cycle - axil.read_cycle, data, old_value));
      else
        check(data === new_value, $sformatf("table read %0d cycles after the write returned 0x%08h, new 0x%08h",
                                            axil.read_cycle - axil.write_cycle, data, new_value));
      table_image[k % 2][address] = new_value;
    end
    table_compare(0, "set 0 at the end");
    table_compare(1, "set 1 at the end");
  endtask

  // --------------------------------------------------------------------------
  // A preset window on chains 0 and 1 with the loop running: its hold rises first and the preset word
  // lands two cycles later, while that hold is high. Chains 2 and 3 are neither held nor preset. A window
  // abort acted on in cycle a (the cycle after the write's acceptance) drops the hold in cycle a + 2.

  task automatic test_preset_hold();
    desc_t d;
    longint unsigned rise[MCH_CHAINS], landed[MCH_CHAINS], fall[MCH_CHAINS];
    logic [7:0] initial_word[MCH_CHAINS];
    longint unsigned abort_cycle;
    bit watching;

    enable_agc(4'hF);
    repeat (6000) @(posedge clk);
    d = desc_default(16'h0D00, now_time() + 30000);
    d.preset = 1;
    d.chains = 4'b0011;
    d.window = 16;
    for (int c = 0; c < MCH_CHAINS; c++) initial_word[c] = agc_gain[8*c +: 8];

    // The loop's word depends on the idle noise, which differs between simulators, so the preset
    // word is taken at least 16 codes from every chain's word to keep its landing visible.
    d.gain = 8'h50;
    for (int k = 0; k < 3; k++) begin
      bit near = 0;
      for (int c = 0; c < MCH_CHAINS; c++) begin
        if ((initial_word[c] > d.gain ? initial_word[c] - d.gain : d.gain - initial_word[c]) < 8'd16) near = 1;
      end
      if (near) d.gain = (k == 0) ? 8'h30 : 8'h70;
    end
    for (int c = 0; c < MCH_CHAINS; c++) begin
      rise[c] = 0;
      landed[c] = 0;
      fall[c] = 0;
      if (c < 2) adc.preset_word[c] = d.gain;
    end
    check(initial_word[0] != d.gain && initial_word[1] != d.gain, "preset_hold: the loop already sits at the preset word");
    rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_ABORT));
    watching = 1;
    fork
      // ports sampled at the falling edge, in the adc's cycle count
      while (watching) begin
        @(negedge clk);
        for (int c = 0; c < MCH_CHAINS; c++) begin
          if (agc_hold[c] === 1'b1 && rise[c] == 0) rise[c] = adc.cycle;
          if (agc_gain[8*c +: 8] === d.gain && landed[c] == 0) landed[c] = adc.cycle;
          if (rise[c] != 0 && fall[c] == 0 && agc_hold[c] === 1'b0) fall[c] = adc.cycle;
        end
      end
      begin
        desc.send(desc_pack(d));
        repeat (3000) @(posedge clk);
        write_reg(MCH_REG_ABORT, 32'h1);
        abort_cycle = axil.write_cycle;
        wait_reports(1, 1000);
        repeat (20) @(posedge clk);
        watching = 0;
      end
    join
    for (int c = 0; c < 2; c++) begin
      $display("preset_hold: chain %0d hold from cycle %0d, preset word from %0d, hold low from %0d, abort written in %0d",
               c, rise[c], landed[c], fall[c], abort_cycle);
      check(rise[c] != 0 && landed[c] == rise[c] + 2,
            $sformatf("preset_hold: chain %0d preset word in cycle %0d, hold rose in %0d", c, landed[c], rise[c]));
      check(fall[c] == abort_cycle + 3,
            $sformatf("preset_hold: chain %0d hold fell in cycle %0d, abort accepted in %0d", c, fall[c], abort_cycle));
    end
    for (int c = 2; c < MCH_CHAINS; c++)
      check(rise[c] == 0 && landed[c] == 0, $sformatf("preset_hold: chain %0d outside the mask held or preset", c));
    check(adc.hold_violations == 0, "preset_hold: gain changed under hold");
  endtask

  // --------------------------------------------------------------------------
  // dispatch; returns 0 for a name that is not one of these tests

  task automatic cond_run_test(string name, output bit found);
    found = 1;
    case (name)
      "overflow_next": test_overflow_next();
      "reset_streams": test_reset_streams();
      "detect_cycle": test_detect_cycle();
      "cond_vectors": test_cond_vectors();
      "table_readback": test_table_readback();
      "preset_hold": test_preset_hold();
      default: found = 0;
    endcase
  endtask
