// Top-level tests, included in the bench module

  typedef struct {
    logic [15:0] address;
    logic [31:0] reset;
    logic [31:0] writable;
  } reg_t;

  reg_t rw_regs[$];

  function automatic logic [15:0] cond_address(int chain, int word);
    return MCH_REG_COND_BASE + 16'(chain) * MCH_REG_COND_STRIDE + 16'(4 * word);
  endfunction

  // every read-write register with its reset value and writable bits
  function automatic void build_register_list();
    logic [31:0] cond_reset[8];
    logic [31:0] shadow_reset[16];
    reg_t r;
    cond_reset = '{MCH_COND_RESET_CTRL, MCH_COND_RESET_DC, MCH_COND_RESET_IQ_A, MCH_COND_RESET_IQ_B,
                   MCH_COND_RESET_AGC_TARGET, MCH_COND_RESET_AGC_TIMING, MCH_COND_RESET_AGC_SETTLE,
                   MCH_COND_RESET_METER};
    shadow_reset = '{MCH_SHD_RESET_EDGE_X, MCH_SHD_RESET_EDGE_Y, MCH_SHD_RESET_BACKOFF, MCH_SHD_RESET_SPAN,
                     MCH_SHD_RESET_THRESH, MCH_SHD_RESET_FRAC_WEIGHTS, MCH_SHD_RESET_FINE_THRESH,
                     MCH_SHD_RESET_CE_FIR0, MCH_SHD_RESET_CE_FIR1, MCH_SHD_RESET_CE_UPDATE,
                     MCH_SHD_RESET_PILOT_BOOST, MCH_SHD_RESET_TRK_LOOP, MCH_SHD_RESET_TRK_HYST,
                     MCH_SHD_RESET_LLR_SCALE, MCH_SHD_RESET_DET_SCALE, MCH_SHD_RESET_DET_FLOOR};
    rw_regs.delete();
    r.address = MCH_REG_CTRL;
    r.reset = MCH_CTRL_RESET;
    r.writable = 32'h0000_00F1;
    rw_regs.push_back(r);
    r.address = MCH_REG_IRQ_ENABLE;
    r.reset = 32'h0;
    r.writable = 32'h0000_00FF;
    rw_regs.push_back(r);
    for (int c = 0; c < MCH_CHAINS; c++)
      for (int w = 0; w < MCH_COND_WORDS; w++) begin
        r.address = MCH_REG_COND_BASE + c * MCH_REG_COND_STRIDE + 4 * w;
        r.reset = cond_reset[w];
        r.writable = '1;
        rw_regs.push_back(r);
      end
    for (int w = 0; w < MCH_SHD_WORDS; w++) begin
      r.address = MCH_REG_SHD_BASE + 4 * w;
      r.reset = shadow_reset[w];
      r.writable = '1;
      rw_regs.push_back(r);
    end
  endfunction

  function automatic logic [31:0] build_value();
    return {8'(MCH_CHAINS), 8'd8, 8'(MCH_CTX_NUM), 7'd0, FULL ? 1'b0 : 1'b1};
  endfunction

  task automatic expect_reset_registers(string when);
    build_register_list();
    foreach (rw_regs[i]) expect_reg(rw_regs[i].address, rw_regs[i].reset, when);
  endtask

  task automatic expect_idle_status(string when);
    expect_reg(MCH_REG_ID, MCH_ID_VALUE, when);
    expect_reg(MCH_REG_BUILD, build_value(), when);
    expect_reg(MCH_REG_STATUS, 32'h0, when);
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0, when);
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0, when);
    expect_reg(MCH_REG_TABLE_BUSY, 32'h0, when);
    expect_reg(MCH_REG_ABORT, 32'h0, when);
  endtask

  // a legal descriptor whose window has already passed, so it retires LATE in the controller
  function automatic desc_t desc_late(bit [15:0] tag);
    return desc_default(tag, 64'd0);
  endfunction

  // --------------------------------------------------------------------------
  // reset values, identification and idle outputs

  task automatic test_reset_id();
    // look after this edge's updates
    #1;
    check(s_desc_tready === 1'b1, "descriptor tready low in the first cycle after reset");
    expect_idle_status("after reset");
    for (int c = 0; c < MCH_CHAINS; c++)
      check_eq(agc_gain[8*c +: 8], MCH_COND_RESET_CTRL[MCH_COND_CTRL_GAIN_LSB +: 8],
               $sformatf("agc_gain chain %0d after reset", c));
    check(agc_hold === '0, "agc_hold after reset");
    check(irq === 1'b0, "irq after reset");
    repeat (500) @(posedge clk);
    expect_idle_status("500 cycles after reset");
    check(irq === 1'b0, "irq 500 cycles after reset");
  endtask

  // --------------------------------------------------------------------------
  // every read-write register: reset value, written value, write-ignoring bits

  task automatic test_register_readback();
    logic [31:0] value[$];
    logic [31:0] data;
    expect_reset_registers("reset value");
    build_register_list();
    foreach (rw_regs[i]) begin
      value.push_back($urandom());
      write_reg(rw_regs[i].address, value[i]);
    end
    foreach (rw_regs[i]) expect_reg(rw_regs[i].address, value[i] & rw_regs[i].writable, "after random write");
    foreach (rw_regs[i]) begin
      value[i] = ~value[i];
      write_reg(rw_regs[i].address, value[i]);
      expect_reg(rw_regs[i].address, value[i] & rw_regs[i].writable, "after inverted write");
    end

    // read-only words ignore writes and answer OKAY; the loop is stopped first so the gain word stands still
    for (int c = 0; c < MCH_CHAINS; c++) write_reg(cond_address(c, MCH_COND_CTRL), MCH_COND_RESET_CTRL);
    repeat (1000) @(posedge clk);
    write_reg(MCH_REG_ID, 32'h1234_5678);
    write_reg(MCH_REG_BUILD, 32'hFFFF_FFFF);
    write_reg(MCH_REG_STATUS, 32'hFFFF_FFFF);
    write_reg(MCH_REG_TABLE_BUSY, 32'hFFFF_FFFF);
    for (int c = 0; c < MCH_CHAINS; c++)
      for (int w = MCH_COND_GAIN_RO; w <= MCH_COND_IQ_RO; w++) begin
        logic [15:0] address;
        logic [31:0] old_value, new_value;
        address = MCH_REG_COND_BASE + c * MCH_REG_COND_STRIDE + 4 * w;
        read_reg(address, old_value);
        write_reg(address, ~old_value);
        read_reg(address, new_value);
        if (w == MCH_COND_GAIN_RO) check(new_value === old_value, $sformatf("read-only word 0x%04h changed by a write", address));
      end
    expect_reg(MCH_REG_ID, MCH_ID_VALUE, "after write");
    expect_reg(MCH_REG_BUILD, build_value(), "after write");

    // two low address bits and the strobes are ignored
    write_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_BACKOFF + 3, 32'h0000_0013);
    expect_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_BACKOFF, 32'h0000_0013, "unaligned write");
    expect_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_BACKOFF + 2, 32'h0000_0013, "unaligned read");
    begin
      logic [1:0] resp;
      axil.write(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, 32'hA5A5_5A5A, resp, 4'b0000);
      check(resp === OKAY, "write with no strobe: response");
      expect_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, 32'hA5A5_5A5A, "write with no strobe");
    end

    // table words of a free set read back as written; an odd V word holds six bits
    write_reg(MCH_REG_TSET_BASE + MCH_TBL_X2_OFS, 32'h5A5A_C3C3);
    expect_reg(MCH_REG_TSET_BASE + MCH_TBL_X2_OFS, 32'h5A5A_C3C3, "table set 0 X2 word 0");
    write_reg(MCH_REG_TSET_BASE + MCH_REG_TSET_STRIDE + MCH_TBL_V_OFS + 4, 32'hFFFF_FFEA);
    expect_reg(MCH_REG_TSET_BASE + MCH_REG_TSET_STRIDE + MCH_TBL_V_OFS + 4, 32'h0000_002A,
               "table set 1 V word 1");

    // abort reads as zero
    expect_reg(MCH_REG_ABORT, 32'h0, "abort");

    // a second reset restores every reset value
    reset_block(5);
    expect_reset_registers("after second reset");
    expect_idle_status("after second reset");
  endtask

  // --------------------------------------------------------------------------
  // unmapped addresses: SLVERR, zero read data, nothing written

  task automatic test_unmapped();
    logic [15:0] unmapped[$];
    logic [31:0] data;
    unmapped = '{16'h0028, 16'h0080, 16'h00FC, 16'h0134, 16'h0138, 16'h013C, 16'h0174, 16'h01FC,
                 16'h0240, 16'h0300, 16'h1008, 16'h1208, 16'h2208, 16'h3FFC, 16'hC000, 16'hC208, 16'hFFFC};
    foreach (unmapped[i]) begin
      write_reg(unmapped[i], $urandom(), SLVERR);
      read_reg(unmapped[i], data, SLVERR);
      check(data === 32'h0, $sformatf("read of unmapped 0x%04h gave 0x%08h", unmapped[i], data));
    end
    expect_reset_registers("after unmapped writes");
    expect_idle_status("after unmapped writes");
  endtask

  // --------------------------------------------------------------------------
  // illegal descriptors give INVALID reports in order, legal ones around them retire LATE

  task automatic test_invalid();
    desc_t d[$];
    bit [3:0] want[$];
    desc_t x;
    logic [MCH_DESC_W-1:0] word;

    x = desc_late(16'h0100);
    d.push_back(x);
    want.push_back(MCH_STATUS_LATE);

    x = desc_late(16'h0101); x.nlog2 = 7; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0102); x.nlog2 = 13; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0103); x.cp = 36; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0104); x.cp = 8; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0105); x.cp = 72; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0106); x.window = 0; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0107); x.window = 2049; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0108); x.pairs = 0; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0109); x.pairs = 6; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h010A); x.pairs = 2; x.spacing = 1; x.window = 1; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h010B); x.chains = 0; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h010C); x.ndata = 0; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h010D); x.used = 201; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h010E); x.used = 0; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h010F); x.used = 256; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0110); x.pspace = 7; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0111); x.pspace = 33; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0112); x.pperiod = 0; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    x = desc_late(16'h0113); x.pperiod = 17; d.push_back(x); want.push_back(MCH_STATUS_INVALID);
    // pass overlap: 288 + 2 * 160 > 2 * (256 + 32)
    x = desc_late(16'h0114); x.pairs = 2; x.spacing = 2; x.window = 288; d.push_back(x); want.push_back(MCH_STATUS_INVALID);

    // legal corners
    x = desc_late(16'h0120); x.pairs = 2; x.spacing = 3; x.window = 288; d.push_back(x); want.push_back(MCH_STATUS_LATE);
    x = desc_late(16'h0121); x.nlog2 = 12; x.cp = 1024; x.window = 2048; x.used = 4094; d.push_back(x); want.push_back(MCH_STATUS_LATE);
    x = desc_late(16'h0122); x.cp = 32; x.used = 254; x.pspace = 32; x.pperiod = 16; d.push_back(x); want.push_back(MCH_STATUS_LATE);
    x = desc_late(16'h0123); x.cp = 64; x.pairs = 5; x.spacing = 2; x.window = 1; x.ndata = 4095; d.push_back(x); want.push_back(MCH_STATUS_LATE);
    x = desc_late(16'h0124); x.pairs = 1; x.spacing = 0; x.used = 2; d.push_back(x); want.push_back(MCH_STATUS_LATE);

    foreach (d[i]) rpt.expect_beat(rpt_short(d[i].tag, want[i]));

    foreach (d[i]) begin
      word = desc_pack(d[i]);
      // reserved bits are not checked
      if (d[i].tag == 16'h0124) word[31] = 1'b1;
      desc.send(word);
    end
    wait_reports(d.size(), 20000);

    // sticky status: REPORT, INVALID and LATE
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_000D, "after INVALID and LATE reports");
    check(irq === 1'b0, "irq high with every enable clear");
    write_reg(MCH_REG_IRQ_ENABLE, 32'h0000_0004);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq low with INVALID pending and enabled");
    write_reg(MCH_REG_IRQ_STATUS, 32'h0000_0004);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq still high after clearing INVALID");
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_0009, "after clearing INVALID");
    expect_reg(MCH_REG_STATUS, 32'h0, "idle after the reports");
  endtask

  // --------------------------------------------------------------------------
  // a window with no burst closes with a TIMEOUT report that carries the peak only

  task automatic test_timeout();
    desc_t d;
    longint unsigned start, close;
    int unsigned span, deadline;
    adc.idle_mode = 1;
    adc.noise_amplitude = 40;
    repeat (50) @(posedge clk);
    start = now_time() + 1000;
    d = desc_default(16'h0200, start);
    d.window = 256;
    span = 256 / 2 + d.cp;
    rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_TIMEOUT), 0, 0, rpt_peak_mask());
    desc.send(desc_pack(d));

    // the decision needs the window and both edge spans, and comes within the decision budget
    close = start + d.window;
    deadline = d.window + span + span / 2 + 64 + 1000 + 200;
    wait_reports(1, deadline);
    if (rpt.received.size() > 0) begin
      check(now_time() > close, $sformatf("TIMEOUT report at sample %0d, before the window closed at %0d",
                                          now_time(), close));
      $display("TIMEOUT report at sample start + %0d, peak 0x%04h", now_time() - start, rpt_peak(rpt.received[0].data));
      // peak has 12 fraction bits and THRESH 16, so a peak below the threshold is under THRESH / 16
      check(rpt_peak(rpt.received[0].data) * 16 < MCH_SHD_RESET_THRESH[17:0],
            $sformatf("TIMEOUT peak 0x%04h at or above the threshold 0x%05h", rpt_peak(rpt.received[0].data),
                      MCH_SHD_RESET_THRESH[17:0]));
    end
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_0003, "after TIMEOUT report");
    expect_reg(MCH_REG_STATUS, 32'h0, "idle after TIMEOUT");
    expect_reg(MCH_REG_TABLE_BUSY, 32'h0, "after TIMEOUT");
  endtask

  // --------------------------------------------------------------------------
  // a shadow write in the capture cycle applies to the next window only
  //
  // With K = 2, S = 2, W = 288 at N = 256, CP = 32, the default span (160) breaks the pass rule and
  // SPAN = 100 keeps it, so each slot's latched SPAN shows as INVALID or LATE.

  task automatic test_shadow();
    int offsets[$];
    offsets = '{-2, -1, 0, 1, 2, 3};
    foreach (offsets[i]) begin
      desc_t a, b;
      longint signed lag;
      bit a_new;
      logic [1:0] resp;
      a = desc_late(16'h0300 + 16'(2 * i));
      a.pairs = 2;
      a.spacing = 2;
      a.window = 288;
      b = a;
      b.tag = a.tag + 1;

      write_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_SPAN, 32'd0);
      repeat (4) @(posedge clk);

      // drive both so that the write lands offsets[i] cycles after the descriptor push
      fork
        begin
          bit accepted;
          if (offsets[i] < 0) repeat (-offsets[i]) @(posedge clk);
          desc.try_send(desc_pack(a), 100, accepted);
          check(accepted, "shadow test: descriptor A refused");
        end
        begin
          if (offsets[i] > 0) repeat (offsets[i]) @(posedge clk);
          axil.write(MCH_REG_SHD_BASE + 4 * MCH_SHD_SPAN, 32'd100, resp);
          check(resp === OKAY, "shadow test: SPAN write response");
        end
      join
      lag = longint'(axil.write_cycle) - longint'(desc.accepted_cycle);
      // the head is captured in the cycle after the push, and a write accepted then is not seen
      a_new = lag <= 0;
      $display("shadow: write accepted %0d cycles after the push, slot A should see %s SPAN", lag, a_new ? "new" : "old");
      rpt.expect_beat(rpt_short(a.tag, a_new ? MCH_STATUS_LATE : MCH_STATUS_INVALID));
      rpt.expect_beat(rpt_short(b.tag, MCH_STATUS_LATE));
      desc.send(desc_pack(b));
      wait_reports(2 * (i + 1), 5000);
    end
    expect_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_SPAN, 32'd100, "SPAN after the last write");
  endtask

  // --------------------------------------------------------------------------
  // table sets: a write to a set in use is refused, the free set is written

  task automatic table_writes(bit set, logic [1:0] want, string what);
    logic [15:0] base;
    logic [15:0] address[$];
    logic [1:0] resp;
    logic [31:0] data;
    logic [31:0] x2_word;
    base = MCH_REG_TSET_BASE + (set ? MCH_REG_TSET_STRIDE : 16'h0);
    address = '{base + MCH_TBL_X1_OFS, base + MCH_TBL_X2_OFS + 4 * 255, base + MCH_TBL_PN_OFS + 4 * 7,
                base + MCH_TBL_PAT_OFS + 4 * 15, base + MCH_TBL_V_OFS + 8 * 3, base + MCH_TBL_V_OFS + 8 * 3 + 4};
    x2_word = $urandom();
    foreach (address[i]) begin
      axil.write(address[i], (i == 1) ? x2_word : $urandom(), resp);
      check(resp === want, $sformatf("%s: table write 0x%04h response %0d, expected %0d", what, address[i], resp, want));
    end
    // a free set reads back what was written, a set in use answers SLVERR and zero
    read_reg(address[1], data, want);
    if (want === OKAY) check(data === x2_word, $sformatf("%s: table read 0x%04h 0x%08h, written 0x%08h", what, address[1], data, x2_word));
    else check(data === 32'h0, $sformatf("%s: refused table read 0x%04h not zero", what, address[1]));
  endtask

  task automatic test_tables();
    desc_t d;
    logic [31:0] data;
    logic [1:0] resp;
    int offsets[$];

    // both sets free after reset
    table_writes(0, OKAY, "set 0 free");
    table_writes(1, OKAY, "set 1 free");

    // a retired slot keeps its set in use until its report is accepted
    rpt.ready_percent = 0;
    repeat (3) @(posedge clk);
    d = desc_late(16'h0400);
    d.tset = 1;
    rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_LATE));
    desc.send(desc_pack(d));
    repeat (30) @(posedge clk);
    expect_reg(MCH_REG_TABLE_BUSY, 32'h2, "set 1 held by a waiting report");
    table_writes(1, SLVERR, "set 1 in use");
    table_writes(0, OKAY, "set 0 free while set 1 in use");
    rpt.ready_percent = 100;
    wait_reports(1, 100);
    repeat (3) @(posedge clk);
    expect_reg(MCH_REG_TABLE_BUSY, 32'h0, "after the report");
    table_writes(1, OKAY, "set 1 free again");

    // writes timed around the capture: the set is in use from the capture cycle, one after the push
    offsets = '{-1, 0, 1, 2};
    foreach (offsets[i]) begin
      longint signed lag;
      logic [1:0] want;
      rpt.ready_percent = 0;
      repeat (3) @(posedge clk);
      d = desc_late(16'h0410 + 16'(i));
      d.tset = 0;
      fork
        begin
          bit accepted;
          if (offsets[i] < 0) repeat (-offsets[i]) @(posedge clk);
          desc.try_send(desc_pack(d), 100, accepted);
          check(accepted, "table test: descriptor refused");
        end
        begin
          if (offsets[i] > 0) repeat (offsets[i]) @(posedge clk);
          axil.write(MCH_REG_TSET_BASE + MCH_TBL_X2_OFS + 4 * i, $urandom(), resp);
        end
      join
      lag = longint'(axil.write_cycle) - longint'(desc.accepted_cycle);
      want = lag >= 1 ? SLVERR : OKAY;
      check(resp === want, $sformatf("table write %0d cycles after the push: response %0d, expected %0d", lag, resp, want));
      rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_LATE));
      repeat (20) @(posedge clk);
      rpt.ready_percent = 100;
      wait_reports(2 + i, 200);
    end

    // a write in the cycle the last report naming the set is accepted is still refused
    offsets = '{0, 1, 2, 3};
    foreach (offsets[i]) begin
      longint signed lag;
      logic [1:0] want;
      rpt.ready_percent = 0;
      repeat (3) @(posedge clk);
      d = desc_late(16'h0420 + 16'(i));
      d.tset = 1;
      rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_LATE));
      desc.send(desc_pack(d));
      repeat (20) @(posedge clk);
      fork
        rpt.ready_percent = 100;
        begin
          repeat (offsets[i]) @(posedge clk);
          axil.write(MCH_REG_TSET_BASE + MCH_REG_TSET_STRIDE + MCH_TBL_PN_OFS, $urandom(), resp);
        end
      join
      wait_reports(6 + i, 200);
      lag = longint'(axil.write_cycle) - longint'(rpt.last_cycle);
      want = lag <= 0 ? SLVERR : OKAY;
      check(resp === want, $sformatf("table write %0d cycles after the report: response %0d, expected %0d", lag, resp, want));
    end
  endtask

  // --------------------------------------------------------------------------
  // a write and a read of one register accepted in one cycle: the read returns the value before the write

  task automatic test_same_cycle();
    logic [15:0] address;
    logic [31:0] old_value, new_value, data;
    logic [1:0] wresp, rresp;
    int same;
    address = MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE;
    same = 0;
    for (int k = 0; k < 16; k++) begin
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
      check(wresp === OKAY && rresp === OKAY, "write and read in one cycle: responses");
      if (axil.read_cycle <= axil.write_cycle) begin
        same += axil.read_cycle == axil.write_cycle;
        check(data === old_value, $sformatf("read %0d cycles before or with the write returned 0x%08h, old 0x%08h",
                                            axil.write_cycle - axil.read_cycle, data, old_value));
      end else
        check(data === new_value, $sformatf("read %0d cycles after the write returned 0x%08h, new 0x%08h",
                                            axil.read_cycle - axil.write_cycle, data, new_value));
    end
    check(same > 0, "no read was accepted in the cycle of its write");
  endtask

  // --------------------------------------------------------------------------
  // descriptor queue: eight entries behind an armed window, then tready low

  task automatic test_queue_full();
    desc_t a, d;
    bit accepted;
    logic [31:0] status;
    logic [MCH_RPT_W-1:0] abort_report;

    a = desc_default(16'h0500, now_time() + 1_000_000);
    a.window = 16;
    desc.send(desc_pack(a));
    repeat (20) @(posedge clk);
    read_reg(MCH_REG_STATUS, status);
    check(status[3:0] == 0 && status[8] == 1 && status[22:16] == 1,
          $sformatf("STATUS 0x%08h with one window armed, expected 0 queued, window open, one slot", status));

    for (int i = 0; i < 8; i++) begin
      d = desc_late(16'h0510 + 16'(i));
      desc.try_send(desc_pack(d), 20, accepted);
      check(accepted, $sformatf("descriptor %0d of 8 refused behind the armed window", i));
    end
    // the ninth stays offered, and is refused until the window closes
    d = desc_late(16'h0518);
    desc.try_send(desc_pack(d), 200, accepted);
    check(!accepted, "ninth descriptor accepted with the queue full");
    check(s_desc_tready === 1'b0, "s_desc_tready high with the queue full");
    read_reg(MCH_REG_STATUS, status);
    check(status[3:0] == 8, $sformatf("STATUS 0x%08h with the queue full, expected 8 queued", status));

    // closing the window drains the queue; slot 0, the lowest free one after reset, served it
    abort_report = rpt_short(a.tag, MCH_STATUS_ABORT);
    rpt.expect_beat(abort_report);
    for (int i = 0; i < 9; i++) rpt.expect_beat(rpt_short(16'h0510 + 16'(i), MCH_STATUS_LATE));
    fork
      write_reg(MCH_REG_ABORT, 32'h1);
      begin
        desc.wait_accept(2000, accepted);
        check(accepted, "ninth descriptor still refused after the window closed");
      end
    join
    wait_reports(10, 5000);
    expect_reg(MCH_REG_STATUS, 32'h0, "after the queue drained");
  endtask

  // --------------------------------------------------------------------------
  // reset in mid-traffic, then an access on every port in the first cycle after it

  bit traffic_on;

  task automatic background_registers();
    logic [31:0] data;
    logic [1:0] resp;
    while (traffic_on && rst_n) begin
      if ($urandom_range(1)) axil.write(MCH_REG_SHD_BASE + 4 * $urandom_range(15), $urandom(), resp);
      else axil.read(MCH_REG_COND_BASE + 4 * $urandom_range(12), data, resp);
    end
  endtask

  task automatic background_descriptors();
    while (traffic_on && rst_n) desc.send(desc_pack(desc_late(16'h0600 + 16'($urandom_range(255)))), 1_000_000);
  endtask

  task automatic test_reset_traffic();
    for (int round = 0; round < 4; round++) begin
      desc_t d;
      longint unsigned first;
      logic [1:0] wresp, rresp;
      logic [31:0] data;
      bit accepted;

      // armed window, queued descriptors, reports held back, register traffic
      rpt.checking = 0;
      rpt.ready_percent = 30;
      d = desc_default(16'h0601, now_time() + 500_000);
      desc.send(desc_pack(d));
      traffic_on = 1;
      fork
        background_registers();
        background_descriptors();
      join_none
      repeat ($urandom_range(50, 400)) @(posedge clk);

      reset_block($urandom_range(1, 6));
      traffic_on = 0;
      rpt.clear();
      rpt.checking = 1;
      rpt.ready_percent = 100;
      first = edge_cycle + 1;

      // every port in the first cycle after reset
      d = desc_late(16'h0700 + 16'(round));
      rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_LATE));
      fork
        desc.try_send(desc_pack(d), 20, accepted);
        axil.write(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, 32'hC0DE_0000 + round, wresp);
        axil.read(MCH_REG_ID, data, rresp);
      join
      check(accepted && desc.accepted_cycle == first, $sformatf("descriptor after reset accepted at cycle %0d, expected %0d",
                                                               desc.accepted_cycle, first));
      check(axil.write_cycle == first && axil.read_cycle == first,
            $sformatf("AXI4-Lite write and read after reset accepted at cycles %0d and %0d, expected %0d",
                      axil.write_cycle, axil.read_cycle, first));
      check(wresp === OKAY, "write in the first cycle after reset: response");
      check(rresp === OKAY && data === MCH_ID_VALUE, $sformatf("ID read in the first cycle after reset: 0x%08h", data));
      wait_reports(1, 2000);
      build_register_list();
      foreach (rw_regs[i])
        if (rw_regs[i].address != MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE)
          expect_reg(rw_regs[i].address, rw_regs[i].reset, "after reset in traffic");
      expect_reg(MCH_REG_SHD_BASE + 4 * MCH_SHD_DET_SCALE, 32'hC0DE_0000 + round, "written in the first cycle");
      expect_reg(MCH_REG_TABLE_BUSY, 32'h0, "after reset in traffic");
      expect_reg(MCH_REG_STATUS, 32'h0, "after reset in traffic");
      expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_0009, "after one LATE report");
      rpt.check_done();
      rpt.clear();
      write_reg(MCH_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    end
  endtask

  // --------------------------------------------------------------------------
  // input errors: an enabled chain missing from a slot and a sample-time jump

  task automatic test_input_errors();
    desc_t d;
    logic [MCH_RPT_W-1:0] want;

    // a disabled chain may drop out freely
    write_reg(MCH_REG_CTRL, 32'h0000_0031);
    repeat (20) @(posedge clk);
    adc.drop_next = 4'b1000;
    repeat (20) @(posedge clk);
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0, "disabled chain dropped");
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0, "disabled chain dropped");
    write_reg(MCH_REG_CTRL, MCH_CTRL_RESET);
    repeat (20) @(posedge clk);

    // both errors while a window is armed
    d = desc_default(16'h0900, now_time() + 200_000);
    d.window = 16;
    desc.send(desc_pack(d));
    repeat (30) @(posedge clk);
    adc.drop_next = 4'b0100;
    repeat (20) @(posedge clk);
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0000_0004, "chain 2 dropped");
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_0040, "chain 2 dropped");
    adc.jump_next = 5;
    repeat (20) @(posedge clk);
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0000_0104, "sample time jumped");
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_00C0, "sample time jumped");
    repeat (20) @(posedge clk);
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0000_0104, "counter resynchronised, no further error");

    // a window closed without a detection reports tag and status only, whatever hit it while armed
    want = rpt_short(d.tag, MCH_STATUS_ABORT);
    rpt.expect_beat(want);
    write_reg(MCH_REG_ABORT, 32'h1);
    wait_reports(1, 1000);

    // sticky until cleared, interrupt only when enabled
    check(irq === 1'b0, "irq high with every enable clear");
    write_reg(MCH_REG_IRQ_ENABLE, 32'h0000_0080);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq low with TIME_ERR enabled");
    write_reg(MCH_REG_CHAIN_ERR, 32'h0000_0004);
    expect_reg(MCH_REG_CHAIN_ERR, 32'h0000_0100, "after clearing chain 2");
    write_reg(MCH_REG_IRQ_STATUS, 32'h0000_0080);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq high after clearing TIME_ERR");
    expect_reg(MCH_REG_IRQ_STATUS, 32'h0000_0051, "after clearing TIME_ERR");
  endtask

  // --------------------------------------------------------------------------
  // AGC loop through the front-end model: uniform noise of amplitude 100 has a mean power of 6,733
  // LSB^2, so reaching the 2^18 target takes 15.9 dB, about 32 codes above the reset word

  task automatic enable_agc(logic [3:0] chains);
    adc.agc_latency = 64;
    adc.agc_settle = 32;
    adc.idle_mode = 1;
    adc.noise_amplitude = 100;
    for (int c = 0; c < MCH_CHAINS; c++) begin
      write_reg(cond_address(c, MCH_COND_METER), 32'd10);
      if (chains[c]) write_reg(cond_address(c, MCH_COND_CTRL), 32'h0000_400D);
    end
  endtask

  task automatic test_agc_loop();
    logic [31:0] gain_word, power;
    real mean_power, log_power;
    enable_agc(4'hF);
    repeat (30000) @(posedge clk);
    for (int c = 0; c < MCH_CHAINS; c++) begin
      read_reg(cond_address(c, MCH_COND_GAIN_RO), gain_word);
      read_reg(cond_address(c, MCH_COND_PWR_RO), power);
      mean_power = $itor(power) / 256.0;
      log_power = mean_power > 0.0 ? $ln(mean_power) / $ln(2.0) : 0.0;
      $display("chain %0d: gain word %0d after %0d steps (front end saw %0d), mean power 2^%0.2f", c, gain_word[7:0],
               gain_word[31:16], adc.gain_steps[c], log_power);
      check(gain_word[7:0] >= 92 && gain_word[7:0] <= 100,
            $sformatf("chain %0d: gain word %0d, expected 96 +- 4", c, gain_word[7:0]));
      check(gain_word[7:0] == agc_gain[8*c +: 8], $sformatf("chain %0d: GAIN word and agc_gain disagree", c));
      check(gain_word[31:16] == adc.gain_steps[c],
            $sformatf("chain %0d: %0d steps counted, the front end saw %0d", c, gain_word[31:16], adc.gain_steps[c]));
      check(gain_word[31:16] >= 8, $sformatf("chain %0d: only %0d steps from 64 to 96 at 4 codes a step", c, gain_word[31:16]));
      check(log_power > 17.25 && log_power < 18.75, $sformatf("chain %0d: mean power 2^%0.2f, target 2^18", c, log_power));
    end
    check(adc.hold_violations == 0, "gain changed under hold");
  endtask

  // a preset descriptor holds its chains at the preset word while its window is armed
  task automatic test_agc_preset();
    desc_t d;
    logic [31:0] gain_word;
    enable_agc(4'hF);
    repeat (4000) @(posedge clk);
    d = desc_default(16'h0800, now_time() + 30000);
    d.preset = 1;
    d.gain = 8'h50;
    d.chains = 4'b0011;
    d.window = 16;
    rpt.expect_beat(rpt_short(d.tag, MCH_STATUS_ABORT));
    adc.preset_word[0] = d.gain;
    adc.preset_word[1] = d.gain;
    desc.send(desc_pack(d));
    repeat (40) @(posedge clk);
    check(agc_hold === 4'b0011, $sformatf("agc_hold 0x%0h with a preset window on chains 0 and 1 armed", agc_hold));
    check(agc_gain[15:0] === 16'h5050, $sformatf("agc_gain chains 0 and 1 0x%04h, preset 0x5050", agc_gain[15:0]));
    repeat (12000) @(posedge clk);
    check(agc_hold === 4'b0011, "hold dropped while the window was armed");
    check(agc_gain[15:0] === 16'h5050, $sformatf("held gain moved to 0x%04h", agc_gain[15:0]));
    check(agc_gain[23:16] !== 8'h50 || agc_gain[31:24] !== 8'h50, "chains 2 and 3 took the preset");
    for (int c = 0; c < 2; c++) begin
      read_reg(cond_address(c, MCH_COND_GAIN_RO), gain_word);
      check(gain_word[8] === 1'b1, $sformatf("chain %0d: GAIN word shows no hold", c));
    end
    write_reg(MCH_REG_ABORT, 32'h1);
    wait_reports(1, 1000);
    repeat (10) @(posedge clk);
    check(agc_hold === 4'b0000, $sformatf("agc_hold 0x%0h after the window was aborted", agc_hold));
    repeat (12000) @(posedge clk);
    check(agc_gain[7:0] != 8'h50, "chain 0 gain never moved after the hold was released");
    check(adc.hold_violations == 0, "gain changed under hold");
  endtask

  // --------------------------------------------------------------------------
  // whole chain against the model's vector files

  typedef struct {
    int unsigned tag;
    int unsigned status;
    int g;
    int unsigned nsym;
    longint unsigned timing_lo;
    longint unsigned timing_hi;
    real frac_lo;
    real frac_hi;
  } bound_t;

  function automatic bit data_line(string line);
    return line.len() > 0 && line[0] != "#" && line[0] != "\n";
  endfunction

  function automatic int open_vector(string directory, string name);
    int fd;
    fd = $fopen({directory, "/", name}, "r");
    if (fd == 0) fail($sformatf("vectors: cannot open %s/%s", directory, name));
    return fd;
  endfunction

  longint unsigned last_report;

  function automatic void read_meta(string directory, output longint unsigned first_time,
                                    output longint unsigned samples, output int descriptors, output bit exact);
    int fd;
    string line, key;
    longint unsigned value;
    first_time = 0;
    samples = 0;
    descriptors = -1;
    exact = 0;
    fd = open_vector(directory, "meta.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      int equals;
      equals = -1;
      for (int k = 0; k < line.len(); k++) if (line[k] == "=" && equals < 0) equals = k;
      if (equals < 0) continue;
      key = line.substr(0, equals - 1);
      if (key == "build") begin
        string build_name;
        build_name = line.substr(equals + 1, line.len() - 1);
        if (build_name.len() > 0 && build_name[build_name.len() - 1] == "\n")
          build_name = build_name.substr(0, build_name.len() - 2);
        check(build_name == (FULL ? "rx" : "sync"), $sformatf("vectors written for build '%s'", build_name));
        continue;
      end
      void'($sscanf(line.substr(equals + 1, line.len() - 1), "%d", value));
      case (key)
        "first_time": first_time = value;
        "samples": samples = value;
        "descriptors": descriptors = int'(value);
        "exact": exact = value != 0;
        "last_report": last_report = value;
        default: ;
      endcase
    end
    $fclose(fd);
    if (descriptors < 0) fail("vectors: meta.txt names no descriptor count");
  endfunction

  task automatic apply_register_file(string directory);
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
      write_reg(address[15:0], data);
      count++;
    end
    $fclose(fd);
    $display("vectors: %0d register and table writes", count);
  endtask

  bit framing_only = 0;

  function automatic int load_expected_outputs(string directory, bit exact);
    int fd, count, fields;
    string line;
    int unsigned user, last;
    logic [255:0] data;
    fd = open_vector(directory, FULL ? "llr.txt" : "sym.txt");
    if (fd == 0) return -1;
    count = 0;
    while ($fgets(line, fd) > 0) begin
      if (!data_line(line)) continue;
      fields = $sscanf(line, "%d %d %h", user, last, data);
      if (fields != 3) begin
        fail($sformatf("vectors: unparsed output line: %s", line));
        continue;
      end
      // approximate files, and target runs, check only the framing
      out.expect_beat(data, last[0], user[7:0], exact && !framing_only ? '1 : '0);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // rpt.txt: the report and the bits of it that must match
  function automatic int load_expected_reports(string directory);
    int fd, count;
    string line;
    logic [255:0] data, mask;
    fd = open_vector(directory, "rpt.txt");
    if (fd == 0) return -1;
    count = 0;
    while ($fgets(line, fd) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h", data, mask) != 2) begin
        fail($sformatf("vectors: unparsed report line: %s", line));
        continue;
      end
      // a target run checks tag and status here and measures the rest against the ground truth
      if (framing_only) mask &= {{(MCH_RPT_W - MCH_RPT_STATUS_LSB - MCH_STATUS_W){1'b0}}, {(MCH_RPT_STATUS_LSB + MCH_STATUS_W){1'b1}}};
      rpt.expect_beat(data, 0, 0, mask);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // regs_timed.txt: shadow writes once the sample time has been reached
  task automatic apply_timed_registers(string directory);
    int fd;
    string line;
    longint unsigned at[$];
    logic [31:0] address[$], data[$];
    fd = $fopen({directory, "/regs_timed.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      longint unsigned t;
      logic [31:0] a, d;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %h %h", t, a, d) != 3) begin
        fail($sformatf("vectors: unparsed line in regs_timed.txt: %s", line));
        continue;
      end
      at.push_back(t);
      address.push_back(a);
      data.push_back(d);
    end
    $fclose(fd);
    foreach (at[i]) begin
      while (adc.next_time <= at[i]) @(posedge clk);
      write_reg(address[i][15:0], data[i]);
    end
  endtask

  // regs_cycle.txt: writes that must be accepted in a given cycle, counted from the one that presents the
  // first sample. Address and data are raised together in that cycle with no response waiting, so the
  // register port accepts them there (registers document, Register port).
  task automatic apply_cycle_registers(string directory);
    int fd;
    string line;
    longint unsigned at[$];
    logic [31:0] address[$], data[$];
    fd = $fopen({directory, "/regs_cycle.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      longint unsigned k;
      logic [31:0] a, d;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %h %h", k, a, d) != 3) begin
        fail($sformatf("vectors: unparsed line in regs_cycle.txt: %s", line));
        continue;
      end
      at.push_back(k);
      address.push_back(a);
      data.push_back(d);
    end
    $fclose(fd);
    if (at.size() == 0) return;
    wait (adc.file_started);
    foreach (at[i]) begin
      longint unsigned planned;
      planned = adc.first_file_cycle + at[i];
      @(negedge clk);
      if (adc.cycle >= planned) begin
        fail($sformatf("vectors: write 0x%04h planned for cycle %0d of the scenario, reached too late", address[i][15:0],
                       at[i]));
        continue;
      end
      while (adc.cycle + 1 < planned) @(negedge clk);
      @(posedge clk);
      write_reg(address[i][15:0], data[i]);
      check(axil.write_cycle == planned,
            $sformatf("vectors: write 0x%04h accepted in cycle %0d of the scenario, planned %0d", address[i][15:0],
                      longint'(axil.write_cycle) - longint'(adc.first_file_cycle), at[i]));
    end
  endtask

  function automatic void load_bounds(string directory, ref bound_t bounds[$]);
    int fd;
    string line;
    bound_t b;
    fd = open_vector(directory, "rpt_check.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %d %d %d %d %f %f", b.tag, b.status, b.g, b.nsym, b.timing_lo, b.timing_hi, b.frac_lo,
                  b.frac_hi) != 8) begin
        fail($sformatf("vectors: unparsed line in rpt_check.txt: %s", line));
        continue;
      end
      bounds.push_back(b);
    end
    $fclose(fd);
  endfunction

  // ground-truth bounds, independent of the bit-true model: status, g, symbols, timing inside the CP, offset
  function automatic void check_bounds(bound_t bounds[$]);
    int unsigned within_cp, counted;
    within_cp = 0;
    counted = 0;
    foreach (bounds[i]) begin
      logic [255:0] r;
      longint unsigned timing;
      int g;
      real frac;
      bit other_split;
      if (i >= rpt.received.size()) break;
      r = rpt.received[i].data;
      check(rpt_tag(r) == bounds[i].tag, $sformatf("report %0d: tag 0x%0h, expected 0x%0h", i, rpt_tag(r), bounds[i].tag));
      check(rpt_status(r) == bounds[i].status, $sformatf("report %0d: status %s, expected %s", i,
                                                         status_name(rpt_status(r)), status_name(bounds[i].status)));
      if (bounds[i].status != MCH_STATUS_OK || rpt_status(r) != MCH_STATUS_OK) continue;
      timing = r[MCH_RPT_TIMING_LSB +: 64];
      g = $signed(r[MCH_RPT_G_LSB +: MCH_G_W]);
      frac = $itor($signed(r[MCH_RPT_FRAC_LSB +: MCH_FRAC_W])) / $itor(1 << MCH_FRAC_FRAC);
      counted++;
      if (timing >= bounds[i].timing_lo && timing <= bounds[i].timing_hi) within_cp++;
      check(timing >= bounds[i].timing_lo && timing <= bounds[i].timing_hi,
            $sformatf("report %0d: timing %0d outside the CP [%0d, %0d]", i, timing, bounds[i].timing_lo,
                      bounds[i].timing_hi));
      // At the wrap of +-2 both splits of the offset are right and the model's g picks the expected one,
      // so a burst that the model does not see exactly (after a reset) may take the other.
      other_split = (g == bounds[i].g + 1 || g == bounds[i].g - 1) &&
                    4.0 * (g - bounds[i].g) + frac >= bounds[i].frac_lo &&
                    4.0 * (g - bounds[i].g) + frac <= bounds[i].frac_hi;
      check(g == bounds[i].g || other_split, $sformatf("report %0d: g %0d, expected %0d", i, g, bounds[i].g));
      check((frac >= bounds[i].frac_lo && frac <= bounds[i].frac_hi) || other_split,
            $sformatf("report %0d: fractional offset %f outside [%f, %f]", i, frac, bounds[i].frac_lo, bounds[i].frac_hi));
      if (other_split) $display("report %0d: offset split at the wrap as g %0d, fraction %f", i, g, frac);
      check(r[MCH_RPT_NSYM_LSB +: MCH_SYM_W] == bounds[i].nsym,
            $sformatf("report %0d: %0d symbols, expected %0d", i, r[MCH_RPT_NSYM_LSB +: MCH_SYM_W], bounds[i].nsym));
    end
    if (counted > 0) $display("figure: timing inside the CP in %0d of %0d detected bursts", within_cp, counted);
  endfunction

  // target figures from the ground truth: timing inside the CP, integer step, fractional RMS error
  function automatic void measure_targets(string directory, string targets);
    int fd, total, timing_hits, integer_hits, frac_count;
    string line;
    real rtl_square, float_square;
    fd = open_vector(directory, "truth.txt");
    if (fd == 0) return;
    total = 0;
    timing_hits = 0;
    integer_hits = 0;
    frac_count = 0;
    rtl_square = 0.0;
    float_square = 0.0;
    while ($fgets(line, fd) > 0) begin
      int unsigned tag, present, cp;
      longint unsigned window_start;
      real offset, model_frac, float_frac, truth_frac, frac, error;
      int g, index;
      logic [255:0] r;
      if (!data_line(line)) continue;
      if ($sscanf(line, "%d %d %d %d %f %f %f", tag, present, window_start, cp, offset, model_frac, float_frac) != 7) begin
        fail($sformatf("vectors: unparsed line in truth.txt: %s", line));
        continue;
      end
      if (!present) continue;
      total++;
      index = -1;
      foreach (rpt.received[i]) if (index < 0 && rpt_tag(rpt.received[i].data) == tag) index = i;
      if (index < 0) continue;
      r = rpt.received[index].data;
      if (rpt_status(r) != MCH_STATUS_OK) continue;
      begin
        longint signed timing_error;
        timing_error = longint'(r[MCH_RPT_TIMING_LSB +: 64]) - longint'(window_start);
        if (timing_error > -longint'(cp) && timing_error <= 0) timing_hits++;
      end
      g = $signed(r[MCH_RPT_G_LSB +: MCH_G_W]);
      frac = $itor($signed(r[MCH_RPT_FRAC_LSB +: MCH_FRAC_W])) / $itor(1 << MCH_FRAC_FRAC);
      if ((frac + 4.0 * g - offset) < 2.0 && (frac + 4.0 * g - offset) > -2.0) integer_hits++;
      truth_frac = offset - 4.0 * $floor((offset + 2.0) / 4.0);
      error = frac - truth_frac;
      error = error - 4.0 * $floor((error + 2.0) / 4.0);
      rtl_square += error * error;
      error = float_frac - truth_frac;
      error = error - 4.0 * $floor((error + 2.0) / 4.0);
      float_square += error * error;
      frac_count++;
    end
    $fclose(fd);
    check(total > 0, "vectors: no burst in truth.txt");
    if (total == 0) return;
    $display("figure: timing inside the CP in %0d of %0d bursts (%0.1f %%)", timing_hits, total,
             100.0 * timing_hits / total);
    $display("figure: integer offset correct in %0d of %0d bursts", integer_hits, total);
    if (frac_count > 0)
      $display("figure: fractional RMS error %0.4f spacings, floating-point model %0.4f", $sqrt(rtl_square / frac_count),
               $sqrt(float_square / frac_count));
    for (int k = 0; k < targets.len(); k++) begin
      case (targets[k])
        "t": check(timing_hits >= 0.99 * total, "target missed: timing inside the CP in at least 99 % of bursts");
        "g": check(integer_hits >= 0.999 * total, "target missed: integer offset correct in at least 999 of 1,000");
        "f": check(frac_count == total && rtl_square <= 1.21 * float_square,
                   "target missed: fractional RMS error within 10 % of the floating-point model");
        // EVM is measured from the dumped symbols by the target script
        "e": $display("figure: EVM is measured outside the bench from the symbol dump");
        default: fail($sformatf("unknown target letter %s", targets.substr(k, k)));
      endcase
    end
  endfunction

  task automatic test_vectors();
    string directory;
    longint unsigned first_time, samples;
    int descriptors, outputs, reports;
    bit exact;
    string targets;
    bound_t bounds[$];
    longint unsigned desc_time[$];
    logic [255:0] desc_word[$];
    int garbage, shadow_noise;
    int stall_after, stall_cycles, abort_after, reset_after;
    beat_list_t planned_outputs, planned_reports;

    if (!$value$plusargs("vectors=%s", directory)) begin
      fail("vectors: no +vectors=DIR given");
      return;
    end
    if (!$value$plusargs("garbage_tables=%d", garbage)) garbage = 0;
    if (!$value$plusargs("shadow_noise=%d", shadow_noise)) shadow_noise = 0;
    framing_only = $test$plusargs("targets=");
    if (!$value$plusargs("stall_after=%d", stall_after)) stall_after = -1;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 30000;
    if (!$value$plusargs("abort_after=%d", abort_after)) abort_after = -1;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = -1;
    read_meta(directory, first_time, samples, descriptors, exact);
    if (descriptors < 0) return;
    $display("vectors: %s, first sample %0d, %0d samples, %0d descriptors, %s", directory, first_time, samples,
             descriptors, exact ? "bit-exact" : "approximate");

    // tables and registers before the first sample
    adc.enabled = 0;
    apply_register_file(directory);

    outputs = load_expected_outputs(directory, exact);
    reports = load_expected_reports(directory);
    if (reports != descriptors) fail($sformatf("vectors: %0d reports for %0d descriptors", reports, descriptors));
    load_bounds(directory, bounds);
    if (stall_after >= 0 || abort_after >= 0 || reset_after >= 0) begin
      // the stall or abort ends the burst early: keep the plan and judge the stream once it is over
      planned_outputs = out.expected;
      planned_reports = rpt.expected;
      out.expected.delete();
      rpt.expected.delete();
      out.checking = 0;
      rpt.checking = 0;
    end
    if (adc.load({directory, "/adc.txt"}) <= 0) return;

    begin
      int fd;
      string line;
      longint unsigned t;
      logic [255:0] w;
      fd = open_vector(directory, "desc.txt");
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        if (!data_line(line)) continue;
        if ($sscanf(line, "%d %h", t, w) != 2) fail($sformatf("vectors: unparsed line in desc.txt: %s", line));
        else begin
          desc_time.push_back(t);
          desc_word.push_back(w);
        end
      end
      $fclose(fd);
      check(desc_word.size() == descriptors, $sformatf("vectors: desc.txt holds %0d descriptors", desc_word.size()));
    end

    // samples from first_time; each descriptor once its time has been sampled
    adc.next_time = first_time;
    adc.enabled = 1;
    @(posedge clk);
    if (reset_after >= 0) begin
      reset_in_traffic(directory, reset_after, desc_word, planned_outputs, planned_reports, bounds);
      return;
    end
    fork
      foreach (desc_word[i]) begin
        while (adc.next_time <= desc_time[i]) @(posedge clk);
        desc.send(desc_word[i]);
      end
      apply_timed_registers(directory);
      apply_cycle_registers(directory);
      if (garbage != 0) refused_table_writes(desc_word[0][MCH_DESC_TSET_BIT]);
      if (shadow_noise != 0) shadow_writes_in_flight(descriptors);
      if ($test$plusargs("drop_unused_chain")) drop_unused_chain(desc_word[0]);
      if ($test$plusargs("meter_check")) check_meter(directory);
      if ($test$plusargs("gain_check")) check_gain_words(directory);
      if (stall_after >= 0) begin
        while (out.accepted < stall_after) @(posedge clk);
        $display("vectors: %s sink stalled for %0d cycles after %0d beats", OUT_NAME, stall_cycles, stall_after);
        out.stall(stall_cycles);
      end
      if (abort_after >= 0) begin
        while (out.accepted < abort_after) @(posedge clk);
        $display("vectors: burst abort after %0d %s beats", abort_after, OUT_NAME);
        write_reg(MCH_REG_ABORT, 32'h2);
      end
    join
    // the model's estimate of the last report, with room for backpressure
    begin
      longint unsigned budget;
      budget = (last_report > first_time ? last_report - first_time : samples) * 3 + 20000;
      wait_reports(descriptors, int'(budget));
      if (rpt.accepted < descriptors) begin
        logic [31:0] status;
        read_reg(MCH_REG_STATUS, status);
        $display("vectors: stalled with STATUS 0x%08h (%0d queued, window %0d, reading %0d, %0d slots in use), %0d %s beats",
                 status, status[3:0], status[8], status[9], status[22:16], out.accepted, OUT_NAME);
      end
    end
    if (out.expected.size() > 0) begin
      bit arrived;
      out.wait_beats(outputs, 20000, arrived);
    end
    repeat (200) @(posedge clk);
    if (stall_after >= 0) check_cut(planned_outputs, planned_reports, exact, MCH_STATUS_OVERFLOW);
    else if (abort_after >= 0) check_cut(planned_outputs, planned_reports, exact, MCH_STATUS_ABORT);
    else if ($value$plusargs("targets=%s", targets)) measure_targets(directory, targets);
    else check_bounds(bounds);
    if ($test$plusargs("nv_check")) check_noise_truth(directory);
    if ($test$plusargs("quiet_check")) check_quiet(directory);
    if ($test$plusargs("sticky_check")) check_sticky(directory);
  endtask

  // One enabled chain outside the first burst's mask misses a slot inside its window. The burst's data is
  // untouched, and its report must carry tvalid_err.
  task automatic drop_unused_chain(logic [255:0] word);
    logic [3:0] mask;
    int chain;
    longint unsigned start;
    mask = word[MCH_DESC_CHAINS_LSB +: MCH_CHAINS];
    chain = -1;
    for (int c = MCH_CHAINS - 1; c >= 0; c--) if (!mask[c] && chain < 0) chain = c;
    check(chain >= 0, "drop_unused_chain: the first burst uses every chain");
    if (chain < 0) return;
    rpt.expected[0].data[MCH_RPT_FLAGS_LSB + MCH_FLAG_TVALID_ERR] = 1'b1;
    start = word[MCH_DESC_START_LSB +: 64];
    while (adc.next_time < start + 8) @(posedge clk);
    adc.drop_next[chain] = 1'b1;
    repeat (20) @(posedge clk);
    expect_reg(MCH_REG_CHAIN_ERR, 32'(1) << chain, "chain outside the burst dropped");
  endtask

  // once every descriptor has been captured, shadow writes land in every cycle class of the bursts in flight,
  // the detection cycle included, and must change none of them
  task automatic shadow_writes_in_flight(int descriptors);
    logic [31:0] status;
    int writes;
    do read_reg(MCH_REG_STATUS, status); while (status[3:0] != 0 && rpt.accepted < descriptors);
    repeat (10) @(posedge clk);
    writes = 0;
    while (rpt.accepted < descriptors && writes < 20000) begin
      write_reg(MCH_REG_SHD_BASE + 16'(4 * $urandom_range(15)), $urandom());
      writes++;
    end
    $display("vectors: %0d shadow writes while the bursts were in flight", writes);
  endtask

  // Reset in the middle of the first burst's output, with the converters running. Nothing of the bursts
  // in flight may come out afterwards. The tables and registers are loaded again, and every burst whose
  // window is still ahead is received: framing and report as planned, timing, offset and symbols within
  // the ground truth's bounds. The data is not compared, because the reset cleared the conditioner's DC
  // estimate that the model carries across.
  task automatic reset_in_traffic(string directory, int after, logic [255:0] desc_word[$], beat_list_t planned_outputs,
                                  beat_list_t planned_reports, bound_t bounds[$]);
    int first, burst, kept_beats;
    bound_t kept_bounds[$];
    fork
      begin
        desc.send(desc_word[0]);
        if (desc_word.size() > 1) desc.send(desc_word[1]);
      end
      begin
        while (out.accepted < after) @(posedge clk);
        $display("vectors: reset after %0d %s beats, at sample %0d", after, OUT_NAME, now_time());
        reset_block($urandom_range(1, 8));
      end
    join
    out.clear();
    rpt.clear();
    out.checking = 1;
    rpt.checking = 1;
    check(m_rpt_tvalid === 1'b0 && m_out_tvalid === 1'b0, "output valid in the first cycle after reset");
    apply_register_file(directory);

    // the first window that can still open in time, with a margin for the warm-up
    first = -1;
    foreach (desc_word[i])
      if (first < 0 && desc_word[i][MCH_DESC_START_LSB +: 64] > now_time() + 2000) first = i;
    check(first > 0, "no window left after the reset");
    if (first <= 0) return;
    $display("vectors: bursts from tag %0d on are received after the reset", desc_word[first][15:0]);

    burst = -1;
    kept_beats = 0;
    foreach (planned_outputs[i]) begin
      beat_t b;
      b = planned_outputs[i];
      if (b.user[MCH_OUT_USER_BURST_FIRST]) burst++;
      if (burst >= first) begin
        out.expect_beat(b.data, b.last, b.user, '0);
        kept_beats++;
      end
    end
    for (int i = first; i < planned_reports.size(); i++)
      rpt.expect_beat(planned_reports[i].data, 0, 0,
                      {{(MCH_RPT_W - MCH_RPT_STATUS_LSB - MCH_STATUS_W){1'b0}}, {(MCH_RPT_STATUS_LSB + MCH_STATUS_W){1'b1}}});
    for (int i = first; i < bounds.size(); i++) kept_bounds.push_back(bounds[i]);

    for (int i = first; i < desc_word.size(); i++) desc.send(desc_word[i]);
    wait_reports(desc_word.size() - first, 400000);
    if (kept_beats > 0) begin
      bit arrived;
      out.wait_beats(kept_beats, 20000, arrived);
    end
    repeat (200) @(posedge clk);
    check_bounds(kept_bounds);
  endtask

  // a burst cut by an output stall that outlasts the buffer, or by a burst abort: the planned beats up to
  // a symbol boundary, then one terminator, and a report with that status counting the delivered symbols
  task automatic check_cut(beat_list_t planned_outputs, beat_list_t planned_reports, bit exact, bit [3:0] status);
    int delivered, symbols;
    logic [255:0] r;
    check(rpt.received.size() == 1 && planned_reports.size() == 1, "cut: one burst and one report expected");
    r = '0;
    if (rpt.received.size() >= 1 && planned_reports.size() >= 1) begin
      r = rpt.received[0].data;
      check(rpt_tag(r) == rpt_tag(planned_reports[0].data), "cut: report tag");
      check(rpt_status(r) == status, $sformatf("cut: report status %s, expected %s", status_name(rpt_status(r)),
                                               status_name(status)));
    end
    delivered = out.received.size();
    check(delivered >= 1 && delivered < planned_outputs.size(),
          $sformatf("cut: %0d beats of %0d planned, expected a cut stream", delivered, planned_outputs.size()));
    if (delivered < 1) return;
    symbols = 0;
    for (int i = 0; i < delivered - 1; i++) begin
      check(out.received[i].user === planned_outputs[i].user && out.received[i].last === planned_outputs[i].last,
            $sformatf("cut: beat %0d framing %0d/0x%0h, planned %0d/0x%0h", i, out.received[i].last,
                      out.received[i].user, planned_outputs[i].last, planned_outputs[i].user));
      if (exact) check(out.received[i].data === planned_outputs[i].data, $sformatf("cut: beat %0d data", i));
      if (out.received[i].user[MCH_OUT_USER_SYM_FIRST]) symbols++;
    end
    // the last complete symbol is followed directly by the terminator
    check(planned_outputs[delivered - 1].user[MCH_OUT_USER_SYM_FIRST] === 1'b1,
          $sformatf("cut: stream cut inside a symbol at beat %0d", delivered - 1));
    check(out.received[delivered - 1].user[MCH_OUT_USER_TERMINATOR] === 1'b1 && out.received[delivered - 1].last === 1'b1
          && out.received[delivered - 1].data === '0,
          $sformatf("cut: last beat user 0x%0h last %0d data 0x%0h is no terminator", out.received[delivered - 1].user,
                    out.received[delivered - 1].last, out.received[delivered - 1].data));
    if (rpt.received.size() >= 1) check(r[MCH_RPT_NSYM_LSB +: MCH_SYM_W] == symbols,
          $sformatf("cut: report nsym %0d, %0d complete symbols delivered", r[MCH_RPT_NSYM_LSB +: MCH_SYM_W], symbols));
    $display("cut: %0d symbols in %0d beats before the terminator", symbols, delivered - 1);
  endtask

  // while the first burst's set is in use, every write to it is refused and the outputs stay exact
  task automatic refused_table_writes(bit set);
    logic [31:0] busy;
    logic [1:0] resp;
    logic [15:0] base;
    int refused;
    base = MCH_REG_TSET_BASE + (set ? MCH_REG_TSET_STRIDE : 16'h0);
    refused = 0;
    for (int k = 0; k < 2000 && refused < 64; k++) begin
      read_reg(MCH_REG_TABLE_BUSY, busy);
      if (busy[set]) begin
        axil.write(base + 16'(4 * $urandom_range(16'h0FFF)), $urandom(), resp);
        check(resp === SLVERR, $sformatf("write to table set %0d in use answered %0d", set, resp));
        refused++;
      end else repeat (20) @(posedge clk);
    end
    check(refused > 0, $sformatf("table set %0d never seen in use", set));
  endtask

  // --------------------------------------------------------------------------
  // dispatch

  task automatic run_test(string name);
    case (name)
      "reset_id": test_reset_id();
      "register_readback": test_register_readback();
      "unmapped": test_unmapped();
      "invalid": test_invalid();
      "timeout": test_timeout();
      "shadow": test_shadow();
      "tables": test_tables();
      "queue_full": test_queue_full();
      "reset_traffic": test_reset_traffic();
      "vectors": test_vectors();
      "agc_loop": test_agc_loop();
      "input_errors": test_input_errors();
      "same_cycle": test_same_cycle();
      "agc_preset": test_agc_preset();
      "continuous": test_continuous();
      default: fail($sformatf("unknown test '%s'", name));
    endcase
  endtask
