// Directed and random tests of the burst controller testbench (included in tb_ctrl)

task automatic test_basic();
  plan_t p;
  logic [31:0] data;
  logic [1:0] resp;
  expect_read(RegId, 32'h4D43_4801, Okay);
  expect_read(RegCtrl, 32'h0000_00F1, Okay);
  expect_read(RegShd + 4 * WordSpan, 32'h0, Okay);
  expect_read(RegShd, 32'h0000_D000, Okay);
  expect_read(RegIrqStatus, 32'h0, Okay);
  axi_read(RegBuild, data, resp);
  if (data[15:8] != MCH_CTX_NUM || data[23:16] != 8 || data[31:24] != 4 || data[0] != 1'b0)
    fail($sformatf("BUILD = 0x%08h", data));
  write_ok(RegIrqEnable, 32'h1);
  write_ok(RegShd + 4 * WordThresh, 32'h0000_3000);
  for (int i = 0; i < 4; i++) begin
    p = quick_plan(100 + i, 3000 + 500 * i);
    p.odone_delay = 10 + 7 * i;
    push_desc(p);
  end
  wait_reports(4);
  wait_cycles(3);
  if (irq !== 1'b1) fail("irq low after reports with REPORT enabled");
  axi_read(RegIrqStatus, data, resp);
  if (data[0] !== 1'b1) fail($sformatf("IRQ_STATUS = 0x%08h", data));
  write_ok(RegIrqStatus, 32'h1);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after clearing REPORT");
  if (arms_seen != 4) fail($sformatf("%0d windows armed, expected 4", arms_seen));
  expect_read(RegTableBusy, 32'h0, Okay);
endtask

task automatic test_invalid();
  plan_t p;
  int tag;
  int legal_count;
  logic [255:0] d;
  logic [255:0] cases[$];
  legal_count = 0;
  tag = 200;
  // one descriptor per broken rule, on top of a legal N = 256 descriptor
  cases.push_back(make_desc(0, 7, 1, 0, 0, 1, 32, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 13, 1, 0, 0, 1, 32, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 36, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 8, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 72, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 0, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 2049, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 0, 32, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 6, 32, 288, 9, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 2, 32, 100, 1, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 0, 0, 0, 1, 32, 288, 0, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 0, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 201, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 0, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 256, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 200, 7, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 200, 33, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 200, 8, 0, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 1, 32, 288, 0, 0, 3, 200, 8, 17, 0));
  // pass overlap just over the limit (257 + 320 > 576), and on it (256 + 320 = 576)
  cases.push_back(make_desc(0, 8, 1, 0, 0, 2, 32, 257, 2, 0, 3, 200, 8, 4, 0));
  cases.push_back(make_desc(0, 8, 1, 0, 0, 2, 32, 256, 2, 0, 3, 200, 8, 4, 0));
  // CP on and just below the lower bound L(N) of every size
  for (int nlog2 = 8; nlog2 <= 12; nlog2++) begin
    cases.push_back(make_desc(0, nlog2, 1, 0, 0, 1, CpLow[nlog2-8], 288, 0, 0, 3, 200, 8, 4, 0));
    cases.push_back(make_desc(0, nlog2, 1, 0, 0, 1, CpLow[nlog2-8] - 8, 288, 0, 0, 3, 200, 8, 4, 0));
  end
  // legal corners: CP = N/4, W = 2,048, K = 5, U = N - 2, Df = 32, P = 16, largest backlog
  cases.push_back(make_desc(0, 8, 15, 1, 0, 1, 64, 2048, 0, 0, 4095, 254, 32, 16, 0));
  cases.push_back(make_desc(0, 12, 1, 0, 0, 5, 1024, 2048, 4, 0, 1, 4094, 8, 1, 0));
  cases.push_back(make_desc(0, 12, 1, 0, 0, 1, 1024, 2048, 0, 0, 1, 2, 8, 1, 0));
  foreach (cases[i]) begin
    d = cases[i];
    d[15:0] = tag[15:0];
    d[127:64] = future(20000 + 3000 * i);
    p = default_plan(d);
    p.legal = rules_ok(d, shd_model[WordSpan]);
    p.dec_delay = 10;
    p.rdone_delay = 5;
    p.odone_delay = 3;
    if (p.legal) legal_count++;
    push_desc(p);
    tag++;
  end
  // span register: 16 makes W = 544 pass at S = 2; 1,000 falls back to N/2 + CP
  wait_reports(cases.size());
  write_ok(RegShd + 4 * WordSpan, 32'd16);
  for (int i = 0; i < 4; i++) begin
    int width;
    width = (i == 0) ? 544 : (i == 1) ? 545 : 256;
    if (i == 2) write_ok(RegShd + 4 * WordSpan, 32'd1000);
    d = make_desc(tag[15:0], 8, 1, 0, 0, 2, 32, (i == 3) ? 257 : width, 2, future(20000), 3, 200, 8,
                  4, 0);
    p = default_plan(d);
    p.legal = rules_ok(d, shd_model[WordSpan]);
    p.dec_delay = 10;
    if (p.legal) legal_count++;
    push_desc(p);
    wait_reports(cases.size() + i + 1);
    tag++;
  end
  if (legal_count != 11)
    fail($sformatf("testbench rule count %0d, expected 11 legal cases", legal_count));
  if (arms_seen != legal_count)
    fail($sformatf("%0d windows armed, %0d legal descriptors", arms_seen, legal_count));
endtask

task automatic test_timeout();
  plan_t p;
  int tag;
  longint unsigned d;
  p = quick_plan(300, 2000);
  p.dec_ok = 0;
  p.dec_status = MCH_STATUS_TIMEOUT;
  p.do_cross = 1;
  p.cross_delay = 4;
  p.dec_delay = 60;
  p.desc[23:20] = 4'b0101;
  push_desc(p);
  tag = 300;
  wait_armed(tag);
  wait_cycles(12);
  if (hold !== 4'b0101) fail($sformatf("hold 0x%h after the crossing, expected 0x5", hold));
  while (!dec_cycle_of.exists(tag)) @(negedge clk);
  d = dec_cycle_of[tag];
  while (cyc < d + 1) @(negedge clk);
  if (hold !== 4'b0101) fail("hold released pulses_before the decision took effect");
  @(negedge clk);
  if (hold !== 4'b0000) fail($sformatf("hold 0x%h two cycles after the timeout", hold));
  wait_reports(1);
  p = quick_plan(301, 3000);
  push_desc(p);
  wait_reports(2);
endtask

task automatic test_hold();
  plan_t a;
  plan_t b;
  longint unsigned end_time;
  longint unsigned t_end;
  int n;
  int cp;
  // A holds chain 0 until its burst end, B presets chains 0 and 1
  a = quick_plan(400, 2000);
  a.do_cross = 1;
  a.dec_delay = 30;
  a.timing_ofs = -100;
  a.desc[23:20] = 4'b0001;
  a.rdone_delay = 2000;
  b = quick_plan(401, 1200);
  b.desc[27] = 1'b1;
  b.desc[183:176] = 8'h5C;
  b.desc[23:20] = 4'b0011;
  b.dec_delay = 3000;
  push_desc(a);
  push_desc(b);
  wait_armed(401);
  // B's preset on chain 1 goes out two cycles after its arming
  while (cyc < arm_cycle_of[401] + 2) @(negedge clk);
  if (preset_valid !== 4'b0010 || preset_gain !== 8'h5C)
    fail($sformatf("preset 0x%h gain 0x%h two cycles after arming", preset_valid, preset_gain));
  // the window's own hold rises with its preset and does not hold it back
  if (hold[1] !== 1'b1) fail("B's own hold not high with its preset");
  @(negedge clk);
  if (preset_valid !== 4'b0000) fail("preset longer than one cycle");
  n = 256;
  cp = 32;
  end_time = plans[400].timing + n + (1 + 3) * (n + cp);
  t_end = end_time - NowBase;
  while (cyc < t_end + 3) begin
    @(negedge clk);
    if (preset_valid !== 4'b0000) fail("chain 0 preset while A still holds it");
  end
  if (hold[0] !== 1'b1) fail("chain 0 released early");
  @(negedge clk);
  if (preset_valid !== 4'b0001)
    fail($sformatf("preset 0x%h at A's release, expected 0x1", preset_valid));
  if (hold !== 4'b0011) fail($sformatf("hold 0x%h after A's release, B holds 0x3", hold));
  wait_reports(2);
  wait_cycles(3);
  if (hold !== 4'b0000) fail("hold left after both reports");
endtask

task automatic test_shadow();
  plan_t a;
  plan_t b;
  plan_t c;
  logic [31:0] old_value;
  logic [MCH_CTX_REC_W-1:0] rec;
  longint unsigned granted;
  bit ok;
  longint unsigned x;
  a = quick_plan(500, 2000);
  a.dec_delay = 80;
  b = quick_plan(501, 4000);
  b.check_shd = 0;
  b.dec_delay = 60;
  c = quick_plan(502, 6000);
  c.check_shd = 0;
  push_desc(a);
  push_desc(b);
  wait_armed(500);
  old_value = shd_model[WordThresh];
  while (!dec_cycle_of.exists(
      500
  )) begin
    @(negedge clk);
    if (cyc == arm_cycle_of[500] + a.dec_delay) break;
  end
  // the decision of A is driven in cycle x; the write and a descriptor push meet B's capture in x + 1
  x = arm_cycle_of[500] + a.dec_delay;
  while (cyc < x + 1) @(negedge clk);
  awaddr = RegShd + 4 * WordThresh;
  wdata = 32'h0000_7777;
  awvalid = 1'b1;
  wvalid = 1'b1;
  desc_tdata = c.desc;
  desc_tvalid = 1'b1;
  plans[502] = c;
  expect_tags.push_back(502);
  pushed_tags.push_back(502);
  #1;
  if (!(awready && wready && desc_tready)) fail("write or push not ready in the capture cycle");
  if (dec_cycle_of[500] != x)
    fail($sformatf("decision of A in cycle %0d, expected %0d", dec_cycle_of[500], x));
  @(negedge clk);
  awvalid = 1'b0;
  wvalid = 1'b0;
  desc_tvalid = 1'b0;
  bready = 1'b1;
  @(negedge clk);
  bready = 1'b0;
  shd_model[WordThresh] = 32'h0000_7777;
  wait_armed(501);
  if (arm_cycle_of[501] != x + 1 + ArmLat)
    fail($sformatf("B armed in cycle %0d, expected %0d", arm_cycle_of[501], x + 1 + ArmLat));
  // B's record is read in the background so that the decision keeps its cycle
  fork
    begin
      logic [MCH_CTX_REC_W-1:0] b_rec;
      longint unsigned b_granted;
      bit b_ok;
      read_record(MCH_RECP_IOFF, arm_ctx_of[501], b_rec, b_granted, b_ok);
      if (b_rec[MCH_CTX_SHD_LSB+32*WordThresh+:32] !== old_value)
        fail($sformatf(
             "B latched 0x%08h, expected the old 0x%08h",
             b_rec[MCH_CTX_SHD_LSB+32*WordThresh+:32],
             old_value
             ));
    end
  join_none
  // a write in B's decision cycle leaves B's copy alone
  while (!dec_cycle_of.exists(
      501
  )) begin
    @(negedge clk);
    if (cyc + 1 == arm_cycle_of[501] + b.dec_delay) break;
  end
  write_ok(RegShd + 4 * WordThresh, 32'h0000_8888);
  @(negedge clk);
  read_record(MCH_RECP_CHEST, arm_ctx_of[501], rec, granted, ok);
  if (rec[MCH_CTX_SHD_LSB+32*WordThresh+:32] !== old_value)
    fail("B's shadow copy changed after arming");
  wait_armed(502);
  read_record(MCH_RECP_CHEST, arm_ctx_of[502], rec, granted, ok);
  if (rec[MCH_CTX_SHD_LSB+32*WordThresh+:32] !== 32'h0000_8888)
    fail($sformatf("C latched 0x%08h, expected 0x00008888", rec[MCH_CTX_SHD_LSB+32*WordThresh+:32]
         ));
  if (rec[15:0] !== 16'd502) fail("C's record does not hold C");
  wait_reports(3);
endtask

task automatic check_tables(input int set, input logic [31:0] x1w, input logic [31:0] x2w,
                            input logic [31:0] pnw, input logic [4:0] patw, input logic [37:0] vw);
  for (int j = 0; j < 16; j++) begin
    x1_set  = set[0];
    x1_addr = 10'(j);
    wait_cycles(3);
    if (x1_data !== x1w[2*j+:2]) fail($sformatf("set %0d x1 entry %0d = %0d", set, j, x1_data));
  end
  x2_set = set[0];
  x2_addr = 8'd3;
  pn0_set = set[0];
  pn0_addr = 7'd5;
  pn1_set = set[0];
  pn1_addr = 7'd5;
  pat_set = set[0];
  pat_addr = 4'd2;
  pat1_set = set[0];
  pat1_addr = 4'd2;
  v_set = set[0];
  v_addr = 10'd7;
  wait_cycles(3);
  if (x2_data !== x2w) fail($sformatf("set %0d x2 word = 0x%08h", set, x2_data));
  if (pn0_data !== pnw || pn1_data !== pnw)
    fail($sformatf("set %0d pn words 0x%08h 0x%08h", set, pn0_data, pn1_data));
  if (pat_data !== patw || pat1_data !== patw)
    fail($sformatf("set %0d pattern entries 0x%0h 0x%0h", set, pat_data, pat1_data));
  if (v_data !== vw) fail($sformatf("set %0d v word = 0x%0h", set, v_data));
endtask

task automatic load_tables(input int set, input logic [31:0] x1w, input logic [31:0] x2w,
                           input logic [31:0] pnw, input logic [4:0] patw, input logic [37:0] vw,
                           input logic [1:0] want);
  logic [15:0] base;
  logic [ 1:0] resp;
  base = 16'h4000 * (set + 1);
  axi_write(base + TblX1, x1w, resp);
  if (resp !== want) fail($sformatf("x1 write resp %0d", resp));
  axi_write(base + TblX2 + 4 * 3, x2w, resp);
  if (resp !== want) fail($sformatf("x2 write resp %0d", resp));
  axi_write(base + TblPn + 4 * 5, pnw, resp);
  if (resp !== want) fail($sformatf("pn write resp %0d", resp));
  axi_write(base + TblPat + 4 * 2, {27'd0, patw}, resp);
  if (resp !== want) fail($sformatf("pattern write resp %0d", resp));
  axi_write(base + TblV + 8 * 7, vw[31:0], resp);
  if (resp !== want) fail($sformatf("v low write resp %0d", resp));
  axi_write(base + TblV + 8 * 7 + 4, {26'd0, vw[37:32]}, resp);
  if (resp !== want) fail($sformatf("v high write resp %0d", resp));
endtask

task automatic test_tables();
  plan_t a;
  plan_t b;
  logic [1:0] resp;
  longint unsigned x;
  load_tables(0, 32'hE4E4_1B1B, 32'h1234_5678, 32'h8000_0001, 5'd19, 38'h2A_DEAD_BEEF, Okay);
  load_tables(1, 32'h0F0F_F0F0, 32'hCAFE_F00D, 32'h0000_FFFF, 5'd7, 38'h15_0123_4567, Okay);
  check_tables(0, 32'hE4E4_1B1B, 32'h1234_5678, 32'h8000_0001, 5'd19, 38'h2A_DEAD_BEEF);
  check_tables(1, 32'h0F0F_F0F0, 32'hCAFE_F00D, 32'h0000_FFFF, 5'd7, 38'h15_0123_4567);
  expect_read(16'h4000 + TblX2 + 4 * 3, 32'h1234_5678, Okay);
  expect_read(16'h4100, 32'h0, SlvErr);
  // A uses set 0 for a long time, B uses set 1 and is captured right after A's decision
  a = quick_plan(600, 2000);
  a.dec_delay = 200;
  a.rdone_delay = 300;
  b = quick_plan(601, 4000);
  b.desc[26] = 1'b1;
  push_desc(a);
  push_desc(b);
  wait_armed(600);
  expect_read(RegTableBusy, 32'h1, Okay);
  load_tables(0, 32'h1111_1111, 32'h2222_2222, 32'h3333_3333, 5'd1, 38'h0, SlvErr);
  check_tables(0, 32'hE4E4_1B1B, 32'h1234_5678, 32'h8000_0001, 5'd19, 38'h2A_DEAD_BEEF);
  axi_write(16'h4000 + 16'h0100, 32'h0, resp);
  if (resp !== SlvErr) fail("unmapped table word accepted");
  load_tables(1, 32'h5555_AAAA, 32'h6666_9999, 32'h7777_8888, 5'd30, 38'h3F_0000_0001, Okay);
  check_tables(1, 32'h5555_AAAA, 32'h6666_9999, 32'h7777_8888, 5'd30, 38'h3F_0000_0001);
  // a set-1 write whose acceptance meets B's capture is refused
  x = arm_cycle_of[600] + a.dec_delay;
  while (cyc < x + 1) @(negedge clk);
  awaddr  = 16'h8000 + TblX2 + 4 * 3;
  wdata   = 32'hDEAD_0000;
  awvalid = 1'b1;
  wvalid  = 1'b1;
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b1;
  if (!bvalid || bresp !== SlvErr)
    fail("table write in the capture cycle of its set was not refused");
  @(negedge clk);
  bready = 1'b0;
  wait_armed(601);
  if (arm_cycle_of[601] != x + 1 + ArmLat)
    fail("B was not captured in the cycle after A's decision");
  check_tables(1, 32'h5555_AAAA, 32'h6666_9999, 32'h7777_8888, 5'd30, 38'h3F_0000_0001);
  expect_read(RegTableBusy, 32'h3, Okay);
  wait_reports(2);
  expect_read(RegTableBusy, 32'h0, Okay);
  load_tables(0, 32'h1111_1111, 32'h2222_2222, 32'h3333_3333, 5'd1, 38'h0, Okay);
  check_tables(0, 32'h1111_1111, 32'h2222_2222, 32'h3333_3333, 5'd1, 38'h0);
endtask

// one read on the register port, with the cycles from acceptance to rvalid
task automatic timed_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                          output int latency);
  longint unsigned accepted;
  @(negedge clk);
  araddr  = addr;
  arvalid = 1'b1;
  rready  = 1'b1;
  while (!arready) @(negedge clk);
  accepted = cyc;
  @(negedge clk);
  arvalid = 1'b0;
  while (!rvalid) @(negedge clk);
  latency = int'(cyc - accepted);
  data = rdata;
  resp = rresp;
  @(negedge clk);
  rready = 1'b0;
endtask

task automatic expect_table(input logic [15:0] addr, input logic [31:0] value,
                            input logic [1:0] want);
  logic [31:0] data;
  logic [1:0] resp;
  int latency;
  timed_read(addr, data, resp, latency);
  if (resp !== want) fail($sformatf("table read 0x%04h resp %0d, expected %0d", addr, resp, want));
  if (data !== value)
    fail($sformatf("table read 0x%04h = 0x%08h, expected 0x%08h", addr, data, value));
  if (want == Okay && latency != TableReadLat)
    fail($sformatf("table read 0x%04h answered after %0d cycles, expected %0d", addr, latency,
                   TableReadLat));
  if (want != Okay && latency != 1)
    fail($sformatf("refused table read 0x%04h answered after %0d cycles", addr, latency));
endtask

// Table words read back over the register port: every table's first and last word of both
// sets, bits that the arrays do not hold, gaps, a set in use, and a read meeting a write.
task automatic test_readback();
  logic [15:0] base;
  logic [31:0] word;
  logic [31:0] data;
  logic [1:0] resp;
  int latency;
  logic [15:0] gaps[6] = '{16'h4100, 16'h43FC, 16'h4A40, 16'h5FFC, 16'h8100, 16'h9FFC};
  bit read_taken;
  plan_t a;
  for (int set = 0; set < 2; set++) begin
    base = 16'h4000 * (set + 1);
    for (int last = 0; last < 2; last++) begin
      word = 32'h0101_0101 * (4 * set + 2 * last + 1);
      write_ok(base + TblX1 + (last ? 4 * 63 : 0), word ^ 32'h1000_0000);
      write_ok(base + TblX2 + (last ? 4 * 255 : 0), word ^ 32'h2000_0000);
      write_ok(base + TblPn + (last ? 4 * 127 : 0), word ^ 32'h3000_0000);
      write_ok(base + TblPat + (last ? 4 * 15 : 0), word | 32'hFFFF_FFE0);
      write_ok(base + TblV + (last ? 8 * 1023 : 0), word ^ 32'h5000_0000);
      write_ok(base + TblV + (last ? 8 * 1023 : 0) + 4, word | 32'hFFFF_FFC0);
    end
  end
  for (int set = 0; set < 2; set++) begin
    base = 16'h4000 * (set + 1);
    for (int last = 0; last < 2; last++) begin
      word = 32'h0101_0101 * (4 * set + 2 * last + 1);
      expect_table(base + TblX1 + (last ? 4 * 63 : 0), word ^ 32'h1000_0000, Okay);
      expect_table(base + TblX2 + (last ? 4 * 255 : 0), word ^ 32'h2000_0000, Okay);
      expect_table(base + TblPn + (last ? 4 * 127 : 0), word ^ 32'h3000_0000, Okay);
      expect_table(base + TblPat + (last ? 4 * 15 : 0), {27'd0, word[4:0]}, Okay);
      expect_table(base + TblV + (last ? 8 * 1023 : 0), word ^ 32'h5000_0000, Okay);
      expect_table(base + TblV + (last ? 8 * 1023 : 0) + 4, {26'd0, word[5:0]}, Okay);
    end
  end

  // A low v word waits in the staging register, so the entry reads back unchanged.
  write_ok(16'h4000 + TblV, 32'h0BAD_CAFE);
  expect_table(16'h4000 + TblV, 32'h0101_0101 ^ 32'h5000_0000, Okay);
  write_ok(16'h4000 + TblV + 4, 32'h0000_0011);
  expect_table(16'h4000 + TblV, 32'h0BAD_CAFE, Okay);
  expect_table(16'h4000 + TblV + 4, 32'h0000_0011, Okay);

  // gaps inside a set's range, and beyond the last table word below V
  foreach (gaps[i]) begin
    expect_table(gaps[i], 32'h0, SlvErr);
    axi_write(gaps[i], 32'hFFFF_FFFF, resp);
    if (resp !== SlvErr) fail($sformatf("write to the gap 0x%04h accepted", gaps[i]));
  end

  // a read and a write of one table word presented together: the write goes first
  @(negedge clk);
  awaddr = 16'h8000 + TblX2 + 4 * 9;
  wdata = 32'h600D_F00D;
  awvalid = 1'b1;
  wvalid = 1'b1;
  araddr = 16'h8000 + TblX2 + 4 * 9;
  arvalid = 1'b1;
  rready = 1'b1;
  bready = 1'b1;
  #1;
  if (!(awready && wready)) fail("write not accepted beside a table read");
  if (arready) fail("table read accepted in the cycle of a write");
  read_taken = arready;
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  while (!read_taken) begin
    #1;
    read_taken = arready;
    @(negedge clk);
  end
  arvalid = 1'b0;
  while (!rvalid) @(negedge clk);
  if (rdata !== 32'h600D_F00D || rresp !== Okay)
    fail($sformatf("read beside a write returned 0x%08h resp %0d", rdata, rresp));
  @(negedge clk);
  rready = 1'b0;
  bready = 1'b0;

  // a register read beside a write of the same register still returns the old value
  write_ok(RegShd + 4 * 15, 32'h1111_2222);
  @(negedge clk);
  awaddr = RegShd + 4 * 15;
  wdata = 32'h3333_4444;
  awvalid = 1'b1;
  wvalid = 1'b1;
  araddr = RegShd + 4 * 15;
  arvalid = 1'b1;
  rready = 1'b1;
  bready = 1'b1;
  #1;
  if (!(awready && wready && arready)) fail("register read and write not accepted together");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid = 1'b0;
  arvalid = 1'b0;
  if (!rvalid || rdata !== 32'h1111_2222) fail("register read beside its write saw the new value");
  @(negedge clk);
  rready = 1'b0;
  bready = 1'b0;
  shd_model[15] = 32'h3333_4444;
  expect_read(RegShd + 4 * 15, 32'h3333_4444, Okay);

  // a set in use reads as SLVERR and zero, the free set still reads back
  a = quick_plan(650, 3000);
  a.dec_delay = 300;
  push_desc(a);
  wait_armed(650);
  expect_read(RegTableBusy, 32'h1, Okay);
  expect_table(16'h4000 + TblX2, 32'h0, SlvErr);
  expect_table(16'h8000 + TblX2 + 4 * 9, 32'h600D_F00D, Okay);
  wait_reports(1);
  expect_table(16'h4000 + TblX2, 32'h0101_0101 ^ 32'h2000_0000, Okay);
endtask

// BUF_PEAK: high-water marks of the burst buffer's backlog and of the slots in use, cleared
// by a write
task automatic read_at_once(input logic [15:0] addr, output logic [31:0] data);
  // Called at a negedge: the read is accepted at the next edge, so in the current cycle.
  araddr  = addr;
  arvalid = 1'b1;
  rready  = 1'b1;
  #1;
  if (!arready) fail("register read not accepted at once");
  @(negedge clk);
  arvalid = 1'b0;
  if (!rvalid) fail("register read not answered in the next cycle");
  data = rdata;
  @(negedge clk);
  rready = 1'b0;
endtask

task automatic test_bufpeak();
  logic [31:0] data;
  int peak;
  int values[6] = '{120, 7000, 300, 16376, 16383, 5};
  plan_t p;
  peak = 0;
  expect_read(RegBufPeak, 32'h0, Okay);
  foreach (values[i]) begin
    @(negedge clk);
    buf_backlog = values[i][MCH_BUF_AW:0];
    @(negedge clk);
    buf_backlog = '0;
    if (values[i] > peak) peak = values[i];
    expect_read(RegBufPeak, peak, Okay);
  end

  // a write clears, and a value in the write's own cycle is dropped
  @(negedge clk);
  awaddr = RegBufPeak;
  wdata = 32'h0;
  awvalid = 1'b1;
  wvalid = 1'b1;
  bready = 1'b1;
  buf_backlog = 15'd800;
  #1;
  if (!(awready && wready)) fail("BUF_PEAK write not accepted at once");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid = 1'b0;
  buf_backlog = '0;
  if (!bvalid || bresp !== Okay) fail("BUF_PEAK write not answered OKAY");
  @(negedge clk);
  bready = 1'b0;
  expect_read(RegBufPeak, 32'h0, Okay);

  // a read sees the backlog of the cycle before its acceptance, not of its own cycle
  @(negedge clk);
  buf_backlog = 15'd900;
  read_at_once(RegBufPeak, data);
  if (data !== 32'h0) fail($sformatf("BUF_PEAK saw the backlog of its own cycle: 0x%08h", data));
  buf_backlog = '0;
  expect_read(RegBufPeak, 32'd900, Okay);
  @(negedge clk);
  buf_backlog = 15'd1100;
  @(negedge clk);
  buf_backlog = '0;
  read_at_once(RegBufPeak, data);
  if (data !== 32'd1100) fail($sformatf("BUF_PEAK 0x%08h, expected the backlog of the cycle before", data));

  // slots: four bursts held until their output is done
  write_ok(RegBufPeak, 32'h0);
  for (int i = 0; i < 4; i++) begin
    p = quick_plan(1300 + i, 3000 + 1500 * i);
    p.odone_delay = 3000;
    push_desc(p);
  end
  while (arms_seen < 4) @(negedge clk);
  wait_cycles(60);
  begin
    logic [1:0] resp;
    axi_read(RegStatus, data, resp);
    if (data[22:16] != 4) fail($sformatf("STATUS 0x%08h, expected four slots in use", data));
  end
  expect_read(RegBufPeak, 32'h0004_0000, Okay);
  wait_reports(4);
  wait_cycles(4);
  expect_read(RegStatus, 32'h0, Okay);
  expect_read(RegBufPeak, 32'h0004_0000, Okay);
  write_ok(RegBufPeak, 32'hFFFF_FFFF);
  expect_read(RegBufPeak, 32'h0, Okay);
endtask

task automatic test_abort();
  plan_t a;
  plan_t b;
  plan_t c;
  longint unsigned pulse;
  int pulses_before;
  // window abort, then the guard delays the next capture
  a = quick_plan(700, 3000);
  a.window_abort = 1;
  b = quick_plan(701, 5000);
  b.burst_abort = 1;
  b.rdone_delay = 0;
  b.dec_delay = 20;
  push_desc(a);
  push_desc(b);
  wait_armed(700);
  write_ok(RegAbort, 32'h1);
  wait_cycles(3);
  if (abort_pulses.size() != 1 || abort_pulses[0] != arm_ctx_of[700])
    fail("no window abort pulse for A");
  pulse = abort_cycle_last;
  wait_armed(701);
  if (arm_cycle_of[701] != pulse + AbortGuard + ArmLat)
    fail($sformatf(
         "B armed in cycle %0d, expected %0d after the guard",
         arm_cycle_of[701],
         pulse + AbortGuard + ArmLat
         ));
  // burst abort of B while it is being read
  while (!job_taken_of.exists(701)) @(negedge clk);
  wait_cycles(3);
  write_ok(RegAbort, 32'h2);
  wait_cycles(2);
  if (abort_pulses.size() != 2 || abort_pulses[1] != arm_ctx_of[701])
    fail("no burst abort pulse for B");
  wait_reports(2);
  // a window abort that meets the decision: the decision wins
  c = quick_plan(702, 3000);
  c.dec_delay = 50;
  push_desc(c);
  wait_armed(702);
  pulses_before = abort_pulses.size();
  while (cyc + 1 < arm_cycle_of[702] + c.dec_delay) @(negedge clk);
  awaddr  = RegAbort;
  wdata   = 32'h1;
  awvalid = 1'b1;
  wvalid  = 1'b1;
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b1;
  @(negedge clk);
  bready = 1'b0;
  wait_cycles(3);
  if (dec_cycle_of[702] != arm_cycle_of[702] + c.dec_delay)
    fail("decision of C not in the planned cycle");
  if (abort_pulses.size() != pulses_before) fail("window abort in the decision cycle was sent");
  // a burst abort that meets the burst's own rdone sends nothing
  c = quick_plan(703, 3000);
  c.rdone_delay = 40;
  push_desc(c);
  while (!rdone_cycle_of.exists(703)) @(negedge clk);
  pulses_before = abort_pulses.size();
  while (cyc + 1 < rdone_cycle_of[703]) @(negedge clk);
  awaddr  = RegAbort;
  wdata   = 32'h2;
  awvalid = 1'b1;
  wvalid  = 1'b1;
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b1;
  if (!rdone_valid) fail("rdone of 703 not in the planned cycle");
  @(negedge clk);
  bready = 1'b0;
  wait_reports(4);
  if (abort_pulses.size() != pulses_before) fail("burst abort sent for a burst whose rdone met it");
  // an abort with no window open and nothing being read has no effect
  wait_reports(4);
  wait_cycles(5);
  pulses_before = abort_pulses.size();
  write_ok(RegAbort, 32'h2);
  write_ok(RegAbort, 32'h3);
  wait_cycles(5);
  if (abort_pulses.size() != pulses_before) fail("abort with no window and no burst was sent");
endtask

task automatic test_order();
  plan_t p;
  // A completes last at the output, B times out, C is illegal, D completes early, E is late
  p = quick_plan(800, 2000);
  p.odone_delay = 900;
  push_desc(p);
  p = quick_plan(801, 2600);
  p.dec_ok = 0;
  p.dec_status = MCH_STATUS_TIMEOUT;
  push_desc(p);
  p = quick_plan(802, 3000);
  p.desc[19:16] = 4'd3;
  p.legal = 0;
  push_desc(p);
  p = quick_plan(803, 3400);
  p.odone_delay = 1;
  p.rdone_delay = 1;
  p.rstatus = MCH_STATUS_OVERFLOW;
  p.nsym = 12'd1;
  push_desc(p);
  p = quick_plan(804, 0);
  p.desc[127:64] = 64'd5;
  p.late_report = 1;
  push_desc(p);
  p = quick_plan(805, 1500);
  p.desc[127:64] = now + 200;
  p.desc[55:44] = 12'd2048;
  p.maybe_late = 1;
  p.odone_delay = 2;
  push_desc(p);
  wait_reports(6);
  if (!arm_ctx_of.exists(805) || !arm_late_of[805]) fail("partly late window not armed late");
endtask

task automatic test_reset();
  plan_t p;
  logic [1:0] resp;
  rpt_ready_pct = 60;
  job_ready_pct = 50;
  for (int i = 0; i < 6; i++) begin
    p = quick_plan(900 + i, 1500 + 400 * i);
    p.odone_delay = 200;
    push_desc(p);
  end
  write_ok(RegShd + 4 * WordThresh, 32'h0000_4444);
  wait_reports(2);
  wait_cycles(7);
  #3 rst_n = 1'b0;
  models_quiet = 1'b1;
  scoreboard_reset();
  repeat (6) begin
    @(negedge clk);
    if (awready || wready || arready || bvalid || rvalid || desc_tready || rpt_tvalid || job_valid ||
        arm_valid || abort_valid || preset_valid != 0 || hold != 0 || irq)
      fail("a ready or valid output is high in reset");
  end
  shd_model_reset();
  models_quiet = 1'b0;
  // release, and offer a write and a descriptor in the first cycle
  p = quick_plan(950, 2000);
  plans[950] = p;
  expect_tags.push_back(950);
  pushed_tags.push_back(950);
  rst_n = 1'b1;
  awaddr = RegShd + 4 * WordThresh;
  wdata = 32'h0000_5555;
  awvalid = 1'b1;
  wvalid = 1'b1;
  desc_tdata = p.desc;
  desc_tvalid = 1'b1;
  #1;
  if (!(awready && wready && desc_tready))
    fail("write or descriptor not accepted in the first cycle after reset");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid = 1'b0;
  desc_tvalid = 1'b0;
  bready = 1'b1;
  if (!bvalid || bresp !== Okay) fail("no OKAY response to the first write after reset");
  @(negedge clk);
  bready = 1'b0;
  shd_model[WordThresh] = 32'h0000_5555;
  wait_reports(1);
  expect_read(RegShd + 4 * WordThresh, 32'h0000_5555, Okay);
  expect_read(RegStatus, 32'h0, Okay);
endtask

task automatic test_regs();
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [31:0] cond_reset[8];
  cond_reset = '{
      32'h0000_4009,
      32'h0000_000A,
      32'h0000_4000,
      32'h4000_0000,
      32'h0410_1200,
      32'h0040_0400,
      32'h0000_0040,
      32'h0000_0010
  };
  for (int c = 0; c < 4; c++) begin
    for (int w = 0; w < 8; w++) expect_read(RegCond + 16'h40 * c + 4 * w, cond_reset[w], Okay);
  end
  for (int w = 0; w < 16; w++) expect_read(RegShd + 4 * w, shd_model[w], Okay);
  expect_read(RegStatus, 32'h0, Okay);
  expect_read(RegChainErr, 32'h0, Okay);
  // conditioner words reach the conditioner, read-only words come from it
  write_ok(RegCond + 16'h40 * 2 + 4 * 5, 32'hA5A5_0102);
  if (cond_cfg[(2*8+5)*32+:32] !== 32'hA5A5_0102) fail("conditioner word not on ctrl_cond_cfg");
  for (int c = 0; c < 4; c++) begin
    for (int w = 0; w < 5; w++) cond_stat[c*160+w*32+:32] = {8'(c), 8'(w), 16'hC0DE};
  end
  for (int c = 0; c < 4; c++) begin
    for (int w = 0; w < 5; w++)
    expect_read(RegCond + 16'h40 * c + 4 * (8 + w), {8'(c), 8'(w), 16'hC0DE}, Okay);
  end
  write_ok(RegCond + 4 * 8, 32'h0);
  expect_read(RegCond + 4 * 8, {8'd0, 8'd0, 16'hC0DE}, Okay);
  // CTRL fields
  write_ok(RegCtrl, 32'hFFFF_FF5E);
  expect_read(RegCtrl, 32'h0000_0050, Okay);
  if (chain_en !== 4'b0101) fail("chain enables not on ctrl_chain_en");
  write_ok(RegCtrl, 32'h0000_00F1);
  // unmapped addresses
  begin
    logic [15:0] holes[$];
    holes = '{
        16'h0028,
        16'h00FC,
        16'h0134,
        16'h01F8,
        16'h0240,
        16'h3FFC,
        16'hC000,
        16'hFFFC,
        16'h4A40,
        16'h8300
    };
    foreach (holes[i]) begin
      expect_read(holes[i], 32'h0, SlvErr);
      axi_write(holes[i], 32'hFFFF_FFFF, resp);
      if (resp !== SlvErr) fail($sformatf("write to unmapped 0x%04h resp %0d", holes[i], resp));
    end
  end
  expect_read(RegIrqEnable, 32'h0, Okay);
  expect_read(RegAbort, 32'h0, Okay);
  // read-only writes are ignored
  write_ok(RegId, 32'h0);
  expect_read(RegId, 32'h4D43_4801, Okay);
  // sticky errors and the interrupt
  write_ok(RegIrqEnable, 32'hC0);
  @(negedge clk);
  tvalid_err = 4'b0100;
  @(negedge clk);
  tvalid_err = 4'b0000;
  wait_cycles(3);
  if (irq !== 1'b1) fail("irq low after a tvalid error");
  expect_read(RegChainErr, 32'h0000_0004, Okay);
  expect_read(RegIrqStatus, 32'h40, Okay);
  time_err = 1'b1;
  @(negedge clk);
  time_err = 1'b0;
  expect_read(RegChainErr, 32'h0000_0104, Okay);
  write_ok(RegChainErr, 32'h0000_0004);
  expect_read(RegChainErr, 32'h0000_0100, Okay);
  write_ok(RegIrqStatus, 32'hFF);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after clearing");
  expect_read(RegIrqStatus, 32'h0, Okay);
  // a W1C clear that meets a new event keeps the bit
  awaddr = RegIrqStatus;
  wdata = 32'h40;
  awvalid = 1'b1;
  wvalid = 1'b1;
  tvalid_err = 4'b0001;
  @(negedge clk);
  awvalid = 1'b0;
  wvalid = 1'b0;
  tvalid_err = 4'b0000;
  bready = 1'b1;
  @(negedge clk);
  bready = 1'b0;
  expect_read(RegIrqStatus, 32'h40, Okay);
endtask

task automatic test_random();
  plan_t p;
  int tag;
  int count;
  if (!$value$plusargs("bursts=%d", count)) count = 40;
  rpt_ready_pct = 40;
  job_ready_pct = 30;
  tag = 1000;
  for (int i = 0; i < count; i++) begin
    int kind;
    int nlog2;
    int cp;
    nlog2 = 8 + ($urandom % 5);
    cp = 8 * (2 + ($urandom % ((1 << nlog2) / 32 - 1)));
    p = default_plan(
        make_desc(
            tag[15:0],
            nlog2,
            1 + ($urandom % 15),
            $urandom % 2,
            $urandom % 2,
            1 + ($urandom % 3),
            cp,
            1 + ($urandom % 2048),
            2 + ($urandom % 6),
            future(
                3000 + $urandom % 3000
            ),
            1 + ($urandom % 20),
            2 * (1 + ($urandom % ((1 << nlog2) / 2 - 1))),
            8 + ($urandom % 25),
            1 + ($urandom % 16),
            $urandom % 256)
    );
    p.legal = rules_ok(p.desc, shd_model[WordSpan]);
    kind = $urandom % 10;
    if (kind == 0) begin
      p.desc[127:64] = now - 4000;
      p.desc[55:44] = 12'd100;
      p.legal = rules_ok(p.desc, shd_model[WordSpan]);
      p.late_report = p.legal;
    end else if (kind == 1) begin
      p.dec_ok = 0;
      p.dec_status = MCH_STATUS_TIMEOUT;
    end else if (kind == 2) begin
      p.rstatus = MCH_STATUS_OVERFLOW;
    end
    p.maybe_late = p.legal && !p.late_report;
    p.do_cross = $urandom % 2;
    p.dec_delay = 10 + ($urandom % 100);
    p.rdone_delay = $urandom % 200;
    p.odone_delay = $urandom % 300;
    push_desc(p);
    tag++;
  end
  wait_reports(count);
endtask

task automatic test_queue();
  plan_t p;
  logic [31:0] data;
  logic [1:0] resp;
  int tag;
  // with arming off the queue fills to 8 and refuses the ninth
  write_ok(RegCtrl, 32'h0000_00F0);
  for (int i = 0; i < 8; i++) begin
    p = quick_plan(1100 + i, 8000 + 700 * i);
    p.odone_delay = 1000 + 100 * MCH_CTX_NUM;
    push_desc(p);
  end
  expect_read(RegStatus, 32'h0000_0008, Okay);
  p = quick_plan(1108, 15000);
  p.odone_delay = 5;
  plans[1108] = p;
  expect_tags.push_back(1108);
  pushed_tags.push_back(1108);
  @(negedge clk);
  desc_tdata  = p.desc;
  desc_tvalid = 1'b1;
  wait_cycles(5);
  if (desc_tready) fail("descriptor queue ready while full");
  // arming on: the capture frees an entry, and the held ninth goes in one cycle later
  awaddr  = RegCtrl;
  wdata   = 32'h0000_00F1;
  awvalid = 1'b1;
  wvalid  = 1'b1;
  #1;
  if (desc_tready) fail("ready in the cycle the control write is accepted");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b1;
  if (desc_tready) fail("ready in the capture cycle of a full queue");
  @(negedge clk);
  bready = 1'b0;
  if (!desc_tready) fail("not ready in the cycle after the capture");
  @(negedge clk);
  desc_tvalid = 1'b0;
  // every slot fills, because no report can leave before the first output is done
  for (int i = 9; i <= MCH_CTX_NUM; i++) begin
    p = quick_plan(1100 + i, 15000 + 700 * i);
    p.odone_delay = 1000 + 100 * MCH_CTX_NUM;
    push_desc(p);
  end
  while (arms_seen < MCH_CTX_NUM) @(negedge clk);
  wait_cycles(400);
  axi_read(RegStatus, data, resp);
  if (data[22:16] != MCH_CTX_NUM) fail($sformatf("STATUS 0x%08h with every slot in use", data));
  if (data[3:0] != 1) fail($sformatf("STATUS queue level %0d", data[3:0]));
  if (arms_seen != MCH_CTX_NUM) fail("a window was armed with no free slot");
  wait_reports(MCH_CTX_NUM + 1);
  expect_read(RegStatus, 32'h0, Okay);
endtask

task automatic test_errflags();
  plan_t a;
  plan_t b;
  a = quick_plan(1200, 2000);
  a.dec_delay = 40;
  a.rdone_delay = 100;
  a.extra_flags = 16'h00C0;
  b = quick_plan(1201, 2000);
  b.dec_ok = 0;
  b.dec_status = MCH_STATUS_TIMEOUT;
  push_desc(a);
  wait_armed(1200);
  tvalid_err = 4'b1000;
  @(negedge clk);
  tvalid_err = 4'b0000;
  while (!job_taken_of.exists(1200)) @(negedge clk);
  time_err = 1'b1;
  @(negedge clk);
  time_err = 1'b0;
  wait_reports(1);
  // a timeout report carries no flags even when an error hit its window
  push_desc(b);
  wait_armed(1201);
  time_err = 1'b1;
  @(negedge clk);
  time_err = 1'b0;
  wait_reports(2);
  expect_read(RegChainErr, 32'h0000_0108, Okay);
endtask

// one cycle of conditioner errors, seen by the controller at the next rising edge
task automatic pulse_errors(input bit tvalid, input bit time_jump);
  tvalid_err = tvalid ? 4'b0010 : 4'b0000;
  time_err   = time_jump;
  @(negedge clk);
  tvalid_err = 4'b0000;
  time_err   = 1'b0;
endtask

task automatic wait_commit();
  while (!arm_valid) @(negedge clk);
endtask

// stops just after the negative edge at which the burst's ctrl_rdone is driven
task automatic wait_rdone(input int tag);
  forever begin
    @(negedge clk);
    #1;
    if (rdone_valid && arm_ctx_of.exists(tag) && rdone_ctx == arm_ctx_of[tag]) break;
  end
endtask

// error flags count from the first ARMED cycle up to and including the read-done cycle
task automatic test_errspan();
  plan_t a;
  plan_t b;
  plan_t c;
  // A: a tvalid error in the commit cycle and a time jump after the read-done, neither counts
  a = quick_plan(1300, 2000);
  a.rdone_delay = 60;
  a.odone_delay = 80;
  push_desc(a);
  wait_commit();
  pulse_errors(1, 0);
  wait_rdone(1300);
  @(negedge clk);
  wait_cycles(10);
  if (reports_seen != 0) fail("A reported before its late errors");
  pulse_errors(0, 1);
  wait_reports(1);
  // B: a time jump in the first ARMED cycle and a tvalid error in the read-done cycle
  b = quick_plan(1301, 2000);
  b.rdone_delay = 60;
  b.odone_delay = 80;
  b.extra_flags = 16'h00C0;
  push_desc(b);
  wait_commit();
  @(negedge clk);
  pulse_errors(0, 1);
  wait_rdone(1301);
  pulse_errors(1, 0);
  wait_reports(2);
  // C: errors while armed, then a window abort, so no burst and no flags
  c = quick_plan(1302, 20000);
  c.window_abort = 1;
  push_desc(c);
  wait_armed(1302);
  pulse_errors(1, 1);
  write_ok(RegAbort, 32'h1);
  wait_reports(3);
  expect_read(RegChainErr, 32'h0000_0102, Okay);
endtask

// Every unit reader asks for a bound slot without pause while a TIMEOUT decision and two INVALID
// captures take the RAMs in cycles d, d + 1 and d + 8; no read may wait past the bound.
task automatic test_rec_arb_worst();
  plan_t a;
  plan_t b;
  plan_t p;
  logic [255:0] d;
  longint unsigned captures[$];
  a = quick_plan(900, 2000);
  a.rdone_delay = 600;
  push_desc(a);
  while (!job_taken_of.exists(900)) @(negedge clk);
  wait_cycles(20);
  hammer_tag = 900;
  for (int r = 0; r < MCH_RECP_UNITS; r++) begin
    while (rec_busy[r]) @(negedge clk);
    rec_busy[r] = 1;
    rec_ctx[r*MCH_CTX_W+:MCH_CTX_W] = arm_ctx_of[900][MCH_CTX_W-1:0];
    rec_req[r] = 1'b1;
  end
  hammer_on = 1'b1;
  b = quick_plan(901, 3000);
  b.dec_ok = 0;
  b.dec_status = MCH_STATUS_TIMEOUT;
  b.dec_delay = 30;
  push_desc(b);
  for (int i = 0; i < 2; i++) begin
    d = make_desc(16'(902 + i), 7, 1, 0, 0, 1, 32, 288, 0, future(9000), 3, 200, 8, 4, 0);
    p = default_plan(d);
    p.legal = 0;
    push_desc(p);
  end
  while (!dec_cycle_of.exists(901)) begin
    @(negedge clk);
    if (u_dut.capture) captures.push_back(cyc);
  end
  repeat (200) begin
    @(negedge clk);
    if (u_dut.capture) captures.push_back(cyc);
  end
  // each request is dropped only after its grant
  begin
    int grants_seen[MCH_RECP_UNITS];
    foreach (grants_seen[r]) grants_seen[r] = rec_grants[r];
    while (rec_req != '0) begin
      @(negedge clk);
      for (int r = 0; r < MCH_RECP_UNITS; r++) begin
        if (rec_grants[r] != grants_seen[r]) rec_req[r] = 1'b0;
      end
    end
  end
  hammer_on = 1'b0;
  wait_cycles(5);
  foreach (rec_busy[r]) rec_busy[r] = 0;
  if (captures.size() != 2 || captures[0] != dec_cycle_of[901] + 1 || captures[1] != dec_cycle_of[901] + 8)
    fail($sformatf("captures after the decision in cycle %0d: %p, expected d + 1 and d + 8",
                   dec_cycle_of[901], captures));
  if (hammer_reads < 100) fail($sformatf("only %0d reads while every reader asked", hammer_reads));
  if (hammer_longest > MCH_REC_WAIT_MAX)
    fail($sformatf("a read waited %0d cycles, bound %0d", hammer_longest, MCH_REC_WAIT_MAX));
  $display("%0d reads with every reader asking, longest wait %0d cycles", hammer_reads, hammer_longest);
  wait_reports(4);
endtask

task automatic test_dcsnap();
  plan_t p;
  int snaps_before;
  int closes_before;
  longint unsigned end_time;
  longint unsigned t_end;
  // on time and found: the close and the DC hold come two cycles after the decision
  p = quick_plan(1200, 3000);
  p.do_cross = 1;
  p.cross_delay = 9;
  push_desc(p);
  wait_armed(1200);
  while (!dec_cycle_of.exists(1200)) @(negedge clk);
  while (cyc < dec_cycle_of[1200] + 2) @(negedge clk);
  if (!dc_close || !dc_hold) fail("no close and DC hold two cycles after an OK decision");
  @(negedge clk);
  if (dc_close || !dc_hold) fail("close longer than a cycle, or DC hold not kept");
  // the report comes long before the end time: the AGC hold falls with it, the DC hold does not
  wait_reports(1);
  wait_cycles(3);
  if (hold != 0 || !dc_hold) fail("after the report, the hold is not low or the DC hold not high");
  end_time = plans[1200].timing + 256 + 4 * 288;
  while (now < end_time) @(negedge clk);
  t_end = cyc;
  // the DC hold runs on for 1,024 samples after the end time
  while (cyc < t_end + 4 + 1023) begin
    if (!dc_hold) fail("DC hold fell before 1,024 samples after the burst's end time");
    @(negedge clk);
  end
  @(negedge clk);
  if (dc_hold) fail("DC hold left 1,028 cycles after the end time");
  // late, found
  p = quick_plan(1201, 0);
  p.desc[127:64] = now + 100;
  p.desc[55:44] = 12'd2048;
  p.maybe_late = 1;
  p.do_cross = 1;
  push_desc(p);
  // a timeout after its crossing: a close and no DC hold
  p = quick_plan(1202, 2000);
  p.do_cross = 1;
  p.dec_ok = 0;
  p.dec_status = MCH_STATUS_TIMEOUT;
  push_desc(p);
  // INVALID and LATE descriptors send no snapshot time and no close
  p = quick_plan(1203, 3000);
  p.desc[19:16] = 4'd3;
  p.legal = 0;
  push_desc(p);
  p = quick_plan(1204, 0);
  p.desc[127:64] = 64'd7;
  p.late_report = 1;
  push_desc(p);
  wait_reports(5);
  wait_cycles(2600);
  if (dc_hold) fail("DC hold left after every end time");
  if (snaps_checked != 3) fail($sformatf("%0d DC snapshot times checked, expected 3", snaps_checked));
  // the late window's snapshot takes the older estimate, and some on-time one does not
  if (snaps_old_checked < 1 || snaps_old_checked >= snaps_checked)
    fail($sformatf("%0d of %0d DC snapshots with the old bit, expected some but not all",
                   snaps_old_checked, snaps_checked));
  if (closes_seen != 3) fail($sformatf("%0d window closes, expected 3", closes_seen));
  // a preset window: its commit raises the AGC hold and neither a close nor the DC hold
  p = quick_plan(1205, 2000);
  p.desc[27] = 1'b1;
  p.desc[183:176] = 8'h52;
  p.do_cross = 1;
  p.cross_delay = 30;
  p.dec_delay = 60;
  push_desc(p);
  wait_armed(1205);
  while (cyc < arm_cycle_of[1205] + 2) @(negedge clk);
  if (hold == 0) fail("preset window's hold not high two cycles after its arming");
  while (!dec_cycle_of.exists(1205)) begin
    if (dc_hold || dc_close) fail("DC hold or close before the preset window's decision");
    @(negedge clk);
  end
  wait_cycles(2);
  if (!dc_hold) fail("no DC hold after the preset window's decision");
  wait_reports(6);
  wait_cycles(2600);
  // a window abort closes the window one cycle after its abort pulse
  closes_before = closes_seen;
  p = quick_plan(1208, 3000);
  p.window_abort = 1;
  push_desc(p);
  wait_armed(1208);
  write_ok(RegAbort, 32'h1);
  wait_cycles(4);
  if (closes_seen != closes_before + 1) fail("no window close after a window abort");
  wait_reports(7);
  snaps_before = snaps_checked;
  closes_before = closes_seen;
  // a reset between the arming and its snapshot time drops the pulse
  p = quick_plan(1206, 3000);
  push_desc(p);
  wait_armed(1206);
  #3 rst_n = 1'b0;
  models_quiet = 1'b1;
  scoreboard_reset();
  repeat (4) begin
    @(negedge clk);
    if (dc_snap_valid || dc_close || dc_hold) fail("DC snapshot, close or hold in reset");
  end
  shd_model_reset();
  models_quiet = 1'b0;
  rst_n = 1'b1;
  p = quick_plan(1207, 2000);
  p.do_cross = 1;
  push_desc(p);
  wait_reports(1);
  if (snaps_checked != snaps_before + 1) fail("no DC snapshot time after the reset");
  if (closes_seen != closes_before + 1)
    fail($sformatf("%0d window closes after the reset, expected 1", closes_seen - closes_before));
endtask

// The arm time is frozen at t before the descriptor is pushed, so the capture takes exactly t.
task automatic freeze_arm_time(input logic [63:0] t);
  @(posedge clk);
  #2;
  now = t;
  now_valid = 1'b1;
  @(posedge clk);
  #2;
  now_valid = 1'b0;
endtask

task automatic lead_case(input int tag, input logic [63:0] t, input logic [63:0] start,
                         input int win, input bit want_late, input int want_lead);
  plan_t p;
  int count;
  count = reports_seen;
  freeze_arm_time(t);
  p = quick_plan(tag, 0);
  p.desc[127:64] = start;
  p.desc[55:44] = win[11:0];
  push_desc(p);
  wait_armed(tag);
  if (arm_late_of[tag] != want_late || arm_lead_of[tag] != want_lead)
    fail($sformatf("tag %0d armed with late %0b lead %0d, meant late %0b lead %0d", tag,
                   arm_late_of[tag], arm_lead_of[tag], want_late, want_lead));
  wait_reports(count + 1);
endtask

task automatic test_lead();
  // N = 256 and CP = 32, so the earliest opening is T + 352
  localparam longint unsigned Warm = 352;
  logic [63:0] t;
  logic [63:0] start;
  longint signed offset;
  int want;
  // small, exact and saturating leads, and an on-time window at its earliest opening
  t = 64'h0000_0000_1000_0000;
  lead_case(1300, t, t + Warm + 5, 288, 0, 5);
  lead_case(1301, t, t + Warm, 288, 0, 0);
  lead_case(1302, t, t + Warm + 4095, 288, 0, 4095);
  lead_case(1303, t, t + Warm + 4096, 288, 0, 4095);
  lead_case(1304, t, t + Warm + 64'h0000_0100_0000_0000, 288, 0, 4095);
  // late windows: one position late, far late with room left, and late across the halves
  lead_case(1305, t, t + Warm - 1, 2048, 1, 0);
  lead_case(1306, t, t + Warm - 2047, 2048, 1, 0);
  t = 64'h0000_0005_0000_0000;
  lead_case(1307, t, 64'h0000_0004_FFFF_FFF0, 2048, 1, 0);
  // carry from the low half of T + warm-up
  t = 64'h0000_0001_FFFF_FF00;
  lead_case(1308, t, t + Warm + 10, 288, 0, 10);
  // borrow from the high half of the difference, fitting and not
  t = 64'h0000_0002_FFFF_F000;
  lead_case(1309, t, 64'h0000_0003_0000_0005, 288, 0, 'hEA5);
  lead_case(1310, t, t + Warm + 4096, 288, 0, 4095);
  lead_case(1311, t, t + Warm + 4095, 288, 0, 4095);
  // high halves one apart with equal low halves, and with a low difference past the lead
  lead_case(1312, t, t + Warm + 64'h0000_0001_0000_0000, 288, 0, 4095);
  lead_case(1313, t, t + Warm + 64'h0000_0000_FFFF_FFFF, 288, 0, 4095);
  // random arm times, half of them just below a carry, and random offsets
  for (int i = 0; i < 24; i++) begin
    t = {3'b000, 29'($urandom), $urandom};
    if ($urandom_range(1) == 1) t[31:0] = 32'hFFFF_FC00 + $urandom_range(1023);
    case ($urandom_range(3))
      0: offset = -longint'($urandom_range(2047, 1));
      1: offset = $urandom_range(4200);
      2: offset = longint'($urandom) + 1;
      default: offset = 64'h1_0000_0000 - longint'($urandom_range(2048));
    endcase
    start = t + Warm + offset;
    want = (offset < 0) ? 0 : (offset > 4095) ? 4095 : int'(offset);
    lead_case(1320 + i, t, start, (offset < 0) ? 2048 : 288, offset < 0, want);
  end
  @(posedge clk);
  #2;
  now_valid = 1'b1;
endtask

task automatic run_test(input string name);
  case (name)
    "basic": test_basic();
    "invalid": test_invalid();
    "timeout": test_timeout();
    "hold": test_hold();
    "shadow": test_shadow();
    "tables": test_tables();
    "readback": test_readback();
    "bufpeak": test_bufpeak();
    "abort": test_abort();
    "order": test_order();
    "reset": test_reset();
    "regs": test_regs();
    "random": test_random();
    "queue": test_queue();
    "errflags": test_errflags();
    "errspan": test_errspan();
    "rec_arb_worst": test_rec_arb_worst();
    "dcsnap": test_dcsnap();
    "lead": test_lead();
    default: fail({"unknown test ", name});
  endcase
endtask
