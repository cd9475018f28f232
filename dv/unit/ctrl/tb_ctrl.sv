// Unit testbench of the burst controller, with simple models of the units around it
module tb_ctrl;

  `include "mch_all.vh"

  // figures from the controller and register documents
  localparam int WarmupExtra = 64;
  localparam int ArmLat = 6;
  localparam int DcSnapAhead = 32;
  localparam longint unsigned LeadMax = 4095;
  localparam int AbortGuard = 128;
  // smallest legal CP for N = 256 to 4,096, from the controller document
  localparam int CpLow[5] = '{32, 32, 48, 64, 96};
  // cycles from a table read's acceptance to its response
  localparam int TableReadLat = 4;
  localparam longint unsigned NowBase = 64'h0000_0000_FFFF_F000;

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegChainErr = 16'h0018;
  localparam logic [15:0] RegTableBusy = 16'h001C;
  localparam logic [15:0] RegAbort = 16'h0020;
  localparam logic [15:0] RegBufPeak = 16'h0024;
  localparam logic [15:0] RegCond = 16'h0100;
  localparam logic [15:0] RegShd = 16'h0200;
  localparam logic [15:0] TblX1 = 16'h0000;
  localparam logic [15:0] TblX2 = 16'h0400;
  localparam logic [15:0] TblPn = 16'h0800;
  localparam logic [15:0] TblPat = 16'h0A00;
  localparam logic [15:0] TblV = 16'h2000;
  localparam int WordThresh = 4;
  localparam int WordSpan = 3;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  // clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cyc = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // sample time: one sample per valid cycle, and with +slow_now about three in four cycles
  bit slow_now;
  logic [63:0] last_valid_now[16];

  initial slow_now = $test$plusargs("slow_now");

  always @(posedge clk) begin
    if (now_valid) now <= now + 1;
  end

  always @(negedge clk) begin
    if (slow_now) now_valid = ($urandom % 4) != 0;
    last_valid_now[cyc%16] = now_valid ? now : last_valid_now[(cyc+15)%16];
  end

  // DUT ports
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  wire awready;
  logic [31:0] wdata = '0;
  logic wvalid = 1'b0;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready = 1'b0;
  logic [15:0] araddr = '0;
  logic arvalid = 1'b0;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready = 1'b0;
  logic [255:0] desc_tdata = '0;
  logic desc_tvalid = 1'b0;
  wire desc_tready;
  wire [255:0] rpt_tdata;
  wire rpt_tvalid;
  logic rpt_tready = 1'b0;
  wire irq;
  logic now_valid = 1'b1;
  logic [63:0] now = NowBase;
  logic [MCH_BUF_AW:0] buf_backlog = '0;
  wire [MCH_CHAINS-1:0] chain_en;
  wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] cond_cfg;
  logic [MCH_CHAINS*MCH_COND_STAT_W-1:0] cond_stat = '0;
  logic [MCH_CHAINS-1:0] tvalid_err = '0;
  logic time_err = 1'b0;
  wire [MCH_CHAINS-1:0] hold;
  wire [MCH_CHAINS-1:0] preset_valid;
  wire [MCH_GAIN_W-1:0] preset_gain;
  wire dc_snap_valid;
  wire [63:0] dc_snap_time;
  wire dc_snap_old;
  wire dc_close;
  wire dc_hold;
  wire arm_valid;
  wire [MCH_CTX_W-1:0] arm_ctx;
  wire [63:0] arm_open;
  wire arm_late;
  wire [MCH_ARM_LEAD_W-1:0] arm_lead;
  wire abort_valid;
  wire [MCH_CTX_W-1:0] abort_ctx;
  logic cross_valid = 1'b0;
  logic [MCH_CTX_W-1:0] cross_ctx = '0;
  logic dec_valid = 1'b0;
  logic [MCH_CTX_W-1:0] dec_ctx = '0;
  logic [3:0] dec_status = '0;
  logic [63:0] dec_timing = '0;
  logic [15:0] dec_peak = '0;
  logic [15:0] dec_frac = '0;
  logic [15:0] dec_flags = '0;
  wire job_valid;
  logic job_ready = 1'b0;
  wire [MCH_CTX_W-1:0] job_ctx;
  wire [63:0] job_start;
  logic rdone_valid = 1'b0;
  logic [MCH_CTX_W-1:0] rdone_ctx = '0;
  logic [11:0] rdone_nsym = '0;
  logic [3:0] rdone_status = '0;
  logic [15:0] rdone_flags = '0;
  logic g_valid = 1'b0;
  logic [MCH_CTX_W-1:0] g_ctx = '0;
  logic [4:0] g_value = '0;
  logic [15:0] g_flags = '0;
  logic chres_valid = 1'b0;
  logic [MCH_CTX_W-1:0] chres_ctx = '0;
  logic [15:0] chres_fine = '0;
  logic [63:0] chres_nv = '0;
  logic [15:0] chres_flags = '0;
  logic trres_valid = 1'b0;
  logic [MCH_CTX_W-1:0] trres_ctx = '0;
  logic [7:0] trres_slips = '0;
  logic [7:0] trres_stuffs = '0;
  logic odone_valid = 1'b0;
  logic [MCH_CTX_W-1:0] odone_ctx = '0;
  logic [11:0] odone_nsym = '0;
  logic [MCH_RECP_UNITS-1:0] rec_req = '0;
  logic [MCH_RECP_UNITS*MCH_CTX_W-1:0] rec_ctx = '0;
  wire [MCH_RECP_UNITS-1:0] rec_grant;
  wire [MCH_RECP_UNITS-1:0] rec_valid;
  wire [MCH_CTX_REC_W-1:0] rec_data;
  wire [MCH_NLOG2_W-1:0] job_nlog2;
  wire [MCH_CP_W-1:0] job_cp;
  wire [MCH_SYM_W-1:0] job_ndata;
  wire [MCH_CHAINS-1:0] job_chains;
  wire [63:0] job_wstart;
  wire [31:0] job_doppler;
  wire [MCH_RAMP_W-1:0] job_ramp;
  wire [MCH_FRAC_W-1:0] job_frac;
  logic v_set = 1'b0;
  logic [MCH_TBL_V_AW-1:0] v_addr = '0;
  wire [MCH_V_W-1:0] v_data;
  logic x1_set = 1'b0;
  logic [MCH_TBL_X1_AW-1:0] x1_addr = '0;
  wire [1:0] x1_data;
  logic x2_set = 1'b0;
  logic [MCH_TBL_X2_AW-1:0] x2_addr = '0;
  wire [31:0] x2_data;
  logic pn0_set = 1'b0;
  logic [MCH_TBL_PN_AW-1:0] pn0_addr = '0;
  wire [31:0] pn0_data;
  logic pn1_set = 1'b0;
  logic [MCH_TBL_PN_AW-1:0] pn1_addr = '0;
  wire [31:0] pn1_data;
  logic pat_set = 1'b0;
  logic [MCH_TBL_PAT_AW-1:0] pat_addr = '0;
  wire [4:0] pat_data;
  logic pat1_set = 1'b0;
  logic [MCH_TBL_PAT_AW-1:0] pat1_addr = '0;
  wire [4:0] pat1_data;

  mch_ctrl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(4'hF),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_desc_tdata(desc_tdata),
      .s_desc_tvalid(desc_tvalid),
      .s_desc_tready(desc_tready),
      .m_rpt_tdata(rpt_tdata),
      .m_rpt_tvalid(rpt_tvalid),
      .m_rpt_tready(rpt_tready),
      .irq(irq),
      .ctrl_now_valid(now_valid),
      .ctrl_now(now),
      .ctrl_buf_backlog(buf_backlog),
      .ctrl_chain_en(chain_en),
      .ctrl_cond_cfg(cond_cfg),
      .ctrl_cond_stat(cond_stat),
      .ctrl_tvalid_err(tvalid_err),
      .ctrl_time_err(time_err),
      .ctrl_hold(hold),
      .ctrl_preset_valid(preset_valid),
      .ctrl_preset_gain(preset_gain),
      .ctrl_dc_snap_valid(dc_snap_valid),
      .ctrl_dc_snap_time(dc_snap_time),
      .ctrl_dc_snap_old(dc_snap_old),
      .ctrl_dc_close(dc_close),
      .ctrl_dc_hold(dc_hold),
      .ctrl_arm_valid(arm_valid),
      .ctrl_arm_ctx(arm_ctx),
      .ctrl_arm_open(arm_open),
      .ctrl_arm_late(arm_late),
      .ctrl_arm_lead(arm_lead),
      .ctrl_abort_valid(abort_valid),
      .ctrl_abort_ctx(abort_ctx),
      .ctrl_cross_valid(cross_valid),
      .ctrl_cross_ctx(cross_ctx),
      .ctrl_dec_valid(dec_valid),
      .ctrl_dec_ctx(dec_ctx),
      .ctrl_dec_status(dec_status),
      .ctrl_dec_timing(dec_timing),
      .ctrl_dec_peak(dec_peak),
      .ctrl_dec_frac(dec_frac),
      .ctrl_dec_flags(dec_flags),
      .ctrl_job_valid(job_valid),
      .ctrl_job_ready(job_ready),
      .ctrl_job_ctx(job_ctx),
      .ctrl_job_start(job_start),
      .ctrl_job_nlog2(job_nlog2),
      .ctrl_job_cp(job_cp),
      .ctrl_job_ndata(job_ndata),
      .ctrl_job_chains(job_chains),
      .ctrl_job_wstart(job_wstart),
      .ctrl_job_doppler(job_doppler),
      .ctrl_job_ramp(job_ramp),
      .ctrl_job_frac(job_frac),
      .ctrl_rdone_valid(rdone_valid),
      .ctrl_rdone_ctx(rdone_ctx),
      .ctrl_rdone_nsym(rdone_nsym),
      .ctrl_rdone_status(rdone_status),
      .ctrl_rdone_flags(rdone_flags),
      .ctrl_g_valid(g_valid),
      .ctrl_g_ctx(g_ctx),
      .ctrl_g(g_value),
      .ctrl_g_flags(g_flags),
      .ctrl_chres_valid(chres_valid),
      .ctrl_chres_ctx(chres_ctx),
      .ctrl_chres_fine(chres_fine),
      .ctrl_chres_nv(chres_nv),
      .ctrl_chres_flags(chres_flags),
      .ctrl_trres_valid(trres_valid),
      .ctrl_trres_ctx(trres_ctx),
      .ctrl_trres_slips(trres_slips),
      .ctrl_trres_stuffs(trres_stuffs),
      .ctrl_odone_valid(odone_valid),
      .ctrl_odone_ctx(odone_ctx),
      .ctrl_odone_nsym(odone_nsym),
      .ctrl_rec_req(rec_req),
      .ctrl_rec_ctx(rec_ctx),
      .ctrl_rec_grant(rec_grant),
      .ctrl_rec_valid(rec_valid),
      .ctrl_rec_data(rec_data),
      .ctrl_v_set(v_set),
      .ctrl_v_addr(v_addr),
      .ctrl_v_data(v_data),
      .ctrl_x1_set(x1_set),
      .ctrl_x1_addr(x1_addr),
      .ctrl_x1_data(x1_data),
      .ctrl_x2_set(x2_set),
      .ctrl_x2_addr(x2_addr),
      .ctrl_x2_data(x2_data),
      .ctrl_pn0_set(pn0_set),
      .ctrl_pn0_addr(pn0_addr),
      .ctrl_pn0_data(pn0_data),
      .ctrl_pn1_set(pn1_set),
      .ctrl_pn1_addr(pn1_addr),
      .ctrl_pn1_data(pn1_data),
      .ctrl_pat_set(pat_set),
      .ctrl_pat_addr(pat_addr),
      .ctrl_pat_data(pat_data),
      .ctrl_pat1_set(pat1_set),
      .ctrl_pat1_addr(pat1_addr),
      .ctrl_pat1_data(pat1_data)
  );

  // scoreboard state
  int errors = 0;
  string test_name;

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED at cycle %0d: %s", cyc, what);
  endtask

  typedef struct {
    logic [255:0] desc;
    bit legal;
    bit late_report;
    bit maybe_late;
    bit dec_ok;
    logic [3:0] dec_status;
    int dec_delay;
    longint timing_ofs;
    logic [63:0] timing;
    logic [15:0] peak;
    logic [15:0] frac;
    logic [15:0] dflags;
    bit do_cross;
    int cross_delay;
    logic [4:0] g;
    logic [15:0] gflags;
    logic [15:0] fine;
    logic [63:0] nv;
    logic [15:0] cflags;
    logic [7:0] slips;
    logic [7:0] stuffs;
    logic [3:0] rstatus;
    logic [15:0] rflags;
    logic [11:0] nsym;
    int rdone_delay;
    int odone_delay;
    bit window_abort;
    bit burst_abort;
    bit check_shd;
    logic [15:0] extra_flags;
  } plan_t;

  plan_t plans[int];
  int expect_tags[$];
  int reports_seen = 0;
  int arms_seen = 0;
  int arm_ctx_of[int];
  int pushed_tags[$];
  longint unsigned report_cycle_of[int];
  int slot_checks = 0;
  bit arm_late_of[int];
  longint unsigned arm_lead_of[int];
  longint unsigned arm_cycle_of[int];
  longint unsigned dec_cycle_of[int];
  longint unsigned rdone_cycle_of[int];
  bit job_taken_of[int];
  int ctx_tag[int];
  logic [31:0] shd_model[16];
  int report_order[$];
  int abort_pulses[$];
  longint unsigned abort_cycle_last = 0;
  int job_ready_pct = 100;
  int rpt_ready_pct = 100;
  bit models_quiet = 1'b0;

  // descriptor fields, as listed in the interface specification
  function automatic logic [255:0] make_desc(
      input logic [15:0] tag, input int nlog2, input int chains, input int tset, input bit preset,
      input int pairs, input int cp, input int win, input int space, input logic [63:0] start,
      input int ndata, input int used, input int pspace, input int pper, input int gain);
    logic [255:0] d;
    d = '0;
    d[15:0] = tag;
    d[19:16] = nlog2[3:0];
    d[23:20] = chains[3:0];
    d[25:24] = tag[1:0];
    d[26] = tset[0];
    d[27] = preset;
    d[30:28] = pairs[2:0];
    d[42:32] = cp[10:0];
    d[55:44] = win[11:0];
    d[63:56] = space[7:0];
    d[127:64] = start;
    d[139:128] = ndata[11:0];
    d[155:144] = used[11:0];
    d[165:160] = pspace[5:0];
    d[172:168] = pper[4:0];
    d[183:176] = gain[7:0];
    d[223:192] = {16'h1234, tag};
    d[255:224] = {tag, 16'hBEEF};
    return d;
  endfunction

  // the descriptor rules, written out from the controller document
  function automatic bit rules_ok(input logic [255:0] d, input logic [31:0] span_word);
    int nlog2, n, cp, win, pairs, space, chains, ndata, used, pspace, pper, span, span_default;
    nlog2 = d[19:16];
    chains = d[23:20];
    pairs = d[30:28];
    cp = d[42:32];
    win = d[55:44];
    space = d[63:56];
    ndata = d[139:128];
    used = d[155:144];
    pspace = d[165:160];
    pper = d[172:168];
    if (nlog2 < 8 || nlog2 > 12) return 0;
    n = 1 << nlog2;
    if (cp % 8 != 0 || cp < CpLow[nlog2-8] || cp > n / 4) return 0;
    if (win < 1 || win > 2048) return 0;
    if (pairs < 1 || pairs > 5) return 0;
    if (pairs > 1 && space < 2) return 0;
    if (chains == 0) return 0;
    if (ndata < 1) return 0;
    if (used % 2 != 0 || used < 2 || used > n - 2) return 0;
    if (pspace < 8 || pspace > 32 || pper < 1 || pper > 16) return 0;
    span_default = n / 2 + cp;
    span = span_word[11:0];
    if (span == 0 || span > span_default) span = span_default;
    if (pairs > 1 && win + 2 * span > space * (n + cp)) return 0;
    return 1;
  endfunction

  function automatic plan_t default_plan(input logic [255:0] d);
    plan_t p;
    p.desc = d;
    p.legal = 1;
    p.late_report = 0;
    p.maybe_late = 0;
    p.dec_ok = 1;
    p.dec_status = MCH_STATUS_OK;
    p.dec_delay = 40;
    p.timing_ofs = 0;
    p.timing = '0;
    p.peak = 16'h1000 ^ d[15:0];
    p.frac = 16'h0333 ^ d[15:0];
    p.dflags = 16'h0200;
    p.do_cross = 0;
    p.cross_delay = 5;
    p.g = d[4:0];
    p.gflags = 16'h0002;
    p.fine = 16'h0180 + d[15:0];
    p.nv = {16'h0011, 16'h0022, 16'h0033, d[15:0]};
    p.cflags = 16'h0010;
    p.slips = 8'd1;
    p.stuffs = 8'd2;
    p.rstatus = MCH_STATUS_OK;
    p.rflags = 16'h0100;
    p.nsym = d[139:128];
    p.rdone_delay = 30;
    p.odone_delay = 20;
    p.window_abort = 0;
    p.burst_abort = 0;
    p.check_shd = 1;
    p.extra_flags = '0;
    return p;
  endfunction

  // bus tasks, driven at the falling edge
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    awaddr  = addr;
    wdata   = data;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    #1;
    while (!(awready && wready)) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
    if (addr >= RegShd && addr < RegShd + 16'h40 && resp == Okay) shd_model[addr[5:2]] = data;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    if (resp !== Okay) fail($sformatf("write 0x%04h got resp %0d", addr, resp));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value,
                             input logic [1:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== want) fail($sformatf("read 0x%04h resp %0d, expected %0d", addr, resp, want));
    if (data !== value) fail($sformatf("read 0x%04h = 0x%08h, expected 0x%08h", addr, data, value));
  endtask

  task automatic push_desc(input plan_t p);
    int tag;
    tag = p.desc[15:0];
    plans[tag] = p;
    expect_tags.push_back(tag);
    pushed_tags.push_back(tag);
    @(negedge clk);
    desc_tdata  = p.desc;
    desc_tvalid = 1'b1;
    while (!desc_tready) @(negedge clk);
    @(negedge clk);
    desc_tvalid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // The slot taken at a capture is the lowest one free in the cycle before it, and a slot is
  // free from the second cycle after its report's acceptance. A descriptor ahead of this one
  // that took a slot without arming hides which slot it holds, so only uniqueness is checked then.
  task automatic check_slot_choice(input int tag, input int ctx, input longint unsigned capture);
    bit [63:0] held;
    bit exact;
    int lowest;
    held  = '0;
    exact = 1;
    foreach (pushed_tags[i]) begin
      int other;
      other = pushed_tags[i];
      if (other == tag) break;
      if (report_cycle_of.exists(other) && report_cycle_of[other] + 2 <= capture) continue;
      if (arm_ctx_of.exists(other)) held[arm_ctx_of[other]] = 1'b1;
      else exact = 0;
    end
    if (held[ctx]) fail($sformatf("tag %0d armed in slot %0d, which a live descriptor holds", tag, ctx));
    if (exact) begin
      lowest = 0;
      while (lowest < MCH_CTX_NUM && held[lowest]) lowest++;
      slot_checks++;
      if (ctx != lowest)
        fail($sformatf("tag %0d took slot %0d, the lowest free slot was %0d", tag, ctx, lowest));
    end
  endtask

  // record port: the unit readers of the core, driven here one request at a time per reader
  int rec_grants[MCH_RECP_UNITS];
  int rec_answers[MCH_RECP_UNITS];
  longint unsigned rec_grant_cycle[MCH_RECP_UNITS];
  logic [MCH_CTX_REC_W-1:0] rec_answer[MCH_RECP_UNITS];
  int rec_reads = 0;
  int rec_longest = 0;
  bit rec_busy[MCH_RECP_UNITS];
  int cap_tag_of[int];

  initial begin
    foreach (rec_grants[i]) begin
      rec_grants[i] = 0;
      rec_answers[i] = 0;
      rec_busy[i] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < MCH_RECP_UNITS; r++) begin
        if (rec_grant[r]) begin
          rec_grants[r]++;
          rec_grant_cycle[r] = cyc;
        end
        if (rec_valid[r]) begin
          rec_answer[r] = rec_data;
          rec_answers[r]++;
        end
      end
      if (u_dut.capture) cap_tag_of[u_dut.free_idx_q] = u_dut.descq_head[15:0];
    end
  end

  // every unit reader asking for one slot without pause (rec_arb_worst)
  bit hammer_on = 1'b0;
  int hammer_tag = 0;
  int hammer_reads = 0;
  int hammer_longest = 0;
  int hammer_wait[MCH_RECP_UNITS];

  always @(posedge clk) begin
    if (rst_n && hammer_on) begin
      for (int r = 0; r < MCH_RECP_UNITS; r++) begin
        if (rec_grant[r]) begin
          if (hammer_wait[r] > hammer_longest) hammer_longest = hammer_wait[r];
          hammer_wait[r] = 0;
        end else begin
          hammer_wait[r]++;
        end
        if (rec_valid[r]) begin
          hammer_reads++;
          if (rec_data[MCH_CTX_DESC_LSB+:MCH_DESC_W] !== plans[hammer_tag].desc)
            fail($sformatf("reader %0d read a record that is not tag %0d's", r, hammer_tag));
        end
      end
    end else begin
      foreach (hammer_wait[r]) hammer_wait[r] = 0;
    end
  end

  // Reads the record of a slot through one reader; ok is clear when a reset cut the read short.
  task automatic read_record(input int reader, input int ctx, output logic [MCH_CTX_REC_W-1:0] rec,
                             output longint unsigned granted, output bit ok);
    int grants_before, answers_before, waited;
    ok = 1;
    rec = 'x;
    granted = 0;
    while (rec_busy[reader]) @(negedge clk);
    rec_busy[reader] = 1;
    grants_before = rec_grants[reader];
    answers_before = rec_answers[reader];
    rec_ctx[reader*MCH_CTX_W+:MCH_CTX_W] = ctx[MCH_CTX_W-1:0];
    rec_req[reader] = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (rec_grants[reader] == grants_before && rst_n);
    rec_req[reader] = 1'b0;
    if (!rst_n) begin
      ok = 0;
    end else begin
      granted = rec_grant_cycle[reader];
      if (waited > MCH_REC_WAIT_MAX + 1)
        fail($sformatf("reader %0d waited %0d cycles for its grant", reader, waited));
      if (waited > rec_longest) rec_longest = waited;
      while (rec_answers[reader] == answers_before && rst_n) @(negedge clk);
      if (!rst_n) ok = 0;
      rec = rec_answer[reader];
      rec_reads++;
    end
    rec_busy[reader] = 0;
  endtask

  // Checks a slot's record against the plan of the descriptor it holds. The binding is expected
  // once the slot's decision came before the grant.
  task automatic check_record(input int tag, input logic [MCH_CTX_REC_W-1:0] rec,
                              input longint unsigned granted, input string who);
    plan_t p;
    bit bound;
    p = plans[tag];
    if (rec[MCH_CTX_DESC_LSB+:MCH_DESC_W] !== p.desc)
      fail($sformatf("%s: record descriptor of tag %0d differs", who, tag));
    bound = dec_cycle_of.exists(tag) && dec_cycle_of[tag] < granted && p.dec_ok;
    if (rec[MCH_BIND_VALID_BIT] !== bound)
      fail($sformatf("%s: binding-valid bit of tag %0d is %0b, expected %0b", who, tag,
                     rec[MCH_BIND_VALID_BIT], bound));
    if (bound && (rec[MCH_BIND_TIMING_LSB+:64] !== p.timing || rec[MCH_BIND_FRAC_LSB+:16] !== p.frac
                  || rec[MCH_BIND_PEAK_LSB+:16] !== p.peak || rec[MCH_BIND_FLAGS_LSB+:16] !== p.dflags))
      fail($sformatf("%s: binding of tag %0d differs", who, tag));
  endtask

  task automatic arm_read(input int reader, input int tag, input int ctx, input logic [31:0] shd[16],
                          input bit with_shd);
    logic [MCH_CTX_REC_W-1:0] got;
    longint unsigned granted;
    bit ok;
    read_record(reader, ctx, got, granted, ok);
    if (ok && !models_quiet) begin
      check_record(tag, got, granted, "arming read");
      if (with_shd) begin
        for (int w = 0; w < 16; w++) begin
          if (got[MCH_CTX_SHD_LSB+32*w+:32] !== shd[w])
            fail($sformatf(
                 "tag %0d shadow word %0d = 0x%08h, expected 0x%08h",
                 tag,
                 w,
                 got[MCH_CTX_SHD_LSB+32*w+:32],
                 shd[w]
                 ));
        end
      end
    end
  endtask

  // reads of a bound burst, as the integer offset search, channel estimator and tracking make them
  task automatic burst_reads(input int tag, input int ctx);
    for (int reader = MCH_RECP_IOFF; reader <= MCH_RECP_TRACK; reader++) begin
      if ($urandom_range(1) == 1) begin
        fork
          automatic int read_reader = reader;
          begin
            logic [MCH_CTX_REC_W-1:0] got;
            longint unsigned granted;
            bit ok;
            read_record(read_reader, ctx, got, granted, ok);
            if (ok && !models_quiet) check_record(tag, got, granted, "burst read");
          end
        join_none
      end
    end
  endtask

  task automatic wait_armed(input int tag);
    while (!arm_ctx_of.exists(tag)) @(negedge clk);
  endtask

  task automatic wait_reports(input int count);
    while (reports_seen < count) @(negedge clk);
  endtask

  // detector model: checks the arm outputs and the record, then decides

  initial begin : detector_model
    forever begin
      @(negedge clk);
      if (rst_n && arm_valid && !models_quiet) begin
        int ctx, tag, n, cp;
        longint unsigned t_arm, warm, start, open_expected, lead_expected;
        bit late_expected;
        plan_t p;
        longint unsigned capture_cycle;
        logic [63:0] open_seen;
        logic late_seen;
        logic [MCH_ARM_LEAD_W-1:0] lead_seen;
        ctx = arm_ctx;
        open_seen = arm_open;
        late_seen = arm_late;
        lead_seen = arm_lead;
        arms_seen++;
        t_arm = last_valid_now[(cyc-ArmLat)%16];
        capture_cycle = cyc - ArmLat;
        tag = cap_tag_of.exists(ctx) ? cap_tag_of[ctx] : -1;
        // the model keeps the one-cycle step of its former record read
        @(negedge clk);
        check_slot_choice(tag, ctx, capture_cycle);
        if (!plans.exists(tag)) begin
          fail($sformatf("armed context %0d holds unknown tag %0d", ctx, tag));
        end else begin
          p = plans[tag];
          if (!p.legal || p.late_report)
            fail($sformatf("tag %0d armed but expected no window", tag));
          // the detector's and the double correlator's reads at the arming
          fork
            automatic int read_tag = tag;
            automatic int read_ctx = ctx;
            automatic logic [31:0] shd_at_arm[16] = shd_model;
            automatic bit with_shd = p.check_shd;
            arm_read(MCH_RECP_CDET, read_tag, read_ctx, shd_at_arm, with_shd);
            arm_read(MCH_RECP_DCOR, read_tag, read_ctx, shd_at_arm, with_shd);
          join_none
          n = 1 << p.desc[19:16];
          cp = p.desc[42:32];
          start = p.desc[127:64];
          warm = t_arm + n + cp + WarmupExtra;
          late_expected = warm > start;
          open_expected = late_expected ? warm : start;
          // lead: positions from the earliest opening to the opening, saturated
          lead_expected = open_expected - warm;
          if (lead_expected > LeadMax) lead_expected = LeadMax;
          if (open_seen !== open_expected[63:0])
            fail($sformatf("tag %0d open %0d, expected %0d", tag, open_seen, open_expected));
          if (late_seen !== late_expected)
            fail($sformatf("tag %0d late flag %0b", tag, late_seen));
          if (lead_seen !== lead_expected[MCH_ARM_LEAD_W-1:0])
            fail($sformatf("tag %0d lead %0d, expected %0d", tag, lead_seen, lead_expected));
          snap_expect[cyc+2] = (open_expected > t_arm + 2 * (n + cp) + 2 * DcSnapAhead)
              ? open_expected - 2 * (n + cp) - DcSnapAhead : t_arm + DcSnapAhead;
          // the older estimate whenever the arm-time term governs
          snap_old_expect[cyc+2] = !(open_expected > t_arm + 2 * (n + cp) + 2 * DcSnapAhead);
          arm_ctx_of[tag] = ctx;
          arm_late_of[tag] = late_expected;
          arm_lead_of[tag] = lead_expected;
          arm_cycle_of[tag] = cyc - 1;
          ctx_tag[ctx] = tag;
          if (!p.window_abort) begin
            int waited;
            waited = 1;
            if (p.do_cross) begin
              wait_cycles(p.cross_delay);
              waited += p.cross_delay;
              cross_valid = 1'b1;
              cross_ctx   = ctx[MCH_CTX_W-1:0];
              @(negedge clk);
              waited++;
              cross_valid = 1'b0;
            end
            while (waited < p.dec_delay && rst_n) begin
              @(negedge clk);
              waited++;
            end
            if (rst_n) begin
              p.timing = now + p.timing_ofs;
              plans[tag] = p;
              dec_valid = 1'b1;
              dec_ctx = ctx[MCH_CTX_W-1:0];
              dec_status = p.dec_ok ? MCH_STATUS_OK : p.dec_status;
              dec_timing = p.timing;
              dec_peak = p.peak;
              dec_frac = p.frac;
              dec_flags = p.dflags;
              dec_cycle_of[tag] = cyc;
              @(negedge clk);
              dec_valid = 1'b0;
            end
          end
        end
      end
    end
  end

  // burst buffer model: takes jobs, returns results in job order
  int job_queue[$];
  typedef struct {
    int ctx;
    longint unsigned due;
    logic [11:0] nsym;
  } odone_t;
  odone_t odone_pending[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      job_ready = 1'b0;
      job_queue.delete();
    end else begin
      job_ready = ($urandom % 100) < job_ready_pct;
      if (job_valid && job_ready) begin
        if (!ctx_tag.exists(job_ctx)) begin
          fail($sformatf("job for unarmed context %0d", job_ctx));
        end else begin
          int tag;
          tag = ctx_tag[job_ctx];
          if (job_start !== plans[tag].timing)
            fail($sformatf(
                 "job start of tag %0d is %0d, expected %0d", tag, job_start, plans[tag].timing));
          if (job_nlog2 !== plans[tag].desc[19:16] || job_cp !== plans[tag].desc[42:32]
              || job_ndata !== plans[tag].desc[139:128] || job_chains !== plans[tag].desc[23:20]
              || job_wstart !== plans[tag].desc[127:64] || job_doppler !== plans[tag].desc[223:192]
              || job_ramp !== plans[tag].desc[255:224] || job_frac !== plans[tag].frac)
            fail($sformatf("job fields of tag %0d differ from its record", tag));
          burst_reads(tag, job_ctx);
          if (!plans[tag].dec_ok) fail($sformatf("job for undetected tag %0d", tag));
          job_taken_of[tag] = 1;
          job_queue.push_back(job_ctx);
        end
      end
    end
  end

  initial begin : completion_model
    forever begin
      @(negedge clk);
      if (rst_n && job_queue.size() > 0) begin
        int ctx, tag;
        plan_t p;
        bit ok;
        ctx = job_queue.pop_front();
        tag = ctx_tag[ctx];
        p   = plans[tag];
        ok  = 1;
        if (!p.burst_abort) rdone_cycle_of[tag] = cyc + p.rdone_delay + 3;
        if (p.burst_abort) begin
          while (rst_n && !(abort_pulses.size() > 0 && abort_pulses[$] == ctx)) @(negedge clk);
          wait_cycles(3);
        end else begin
          repeat (p.rdone_delay) begin
            @(negedge clk);
            if (!rst_n) ok = 0;
          end
        end
        if (ok && rst_n) begin
          g_valid = 1'b1;
          g_ctx   = ctx[MCH_CTX_W-1:0];
          g_value = p.g;
          g_flags = p.gflags;
          @(negedge clk);
          g_valid = 1'b0;
          chres_valid = 1'b1;
          chres_ctx = ctx[MCH_CTX_W-1:0];
          chres_fine = p.fine;
          chres_nv = p.nv;
          chres_flags = p.cflags;
          @(negedge clk);
          chres_valid = 1'b0;
          trres_valid = 1'b1;
          trres_ctx = ctx[MCH_CTX_W-1:0];
          trres_slips = p.slips;
          trres_stuffs = p.stuffs;
          @(negedge clk);
          trres_valid = 1'b0;
          rdone_valid = 1'b1;
          rdone_ctx = ctx[MCH_CTX_W-1:0];
          rdone_status = p.burst_abort ? MCH_STATUS_ABORT : p.rstatus;
          rdone_flags = p.rflags;
          rdone_nsym = p.nsym;
          @(negedge clk);
          rdone_valid = 1'b0;
          odone_pending.push_back('{ctx: ctx, due: cyc + p.odone_delay, nsym: p.nsym});
        end
      end
    end
  end

  always @(negedge clk) begin
    odone_valid = 1'b0;
    if (!rst_n) begin
      odone_pending.delete();
    end else begin
      for (int i = 0; i < odone_pending.size(); i++) begin
        if (odone_pending[i].due <= cyc) begin
          odone_valid = 1'b1;
          odone_ctx   = odone_pending[i].ctx[MCH_CTX_W-1:0];
          odone_nsym  = odone_pending[i].nsym;
          odone_pending.delete(i);
          break;
        end
      end
    end
  end

  // abort monitor
  always @(negedge clk) begin
    if (rst_n && abort_valid) begin
      abort_pulses.push_back(abort_ctx);
      abort_cycle_last = cyc;
    end
  end

  // report sink and scoreboard
  function automatic logic [255:0] expected_report(input int tag);
    logic [255:0] r;
    plan_t p;
    p = plans[tag];
    r = '0;
    r[15:0] = tag[15:0];
    if (!p.legal) begin
      r[19:16] = MCH_STATUS_INVALID;
    end else if (p.late_report || (p.maybe_late && !arm_ctx_of.exists(tag))) begin
      r[19:16] = MCH_STATUS_LATE;
    end else if (p.window_abort) begin
      r[19:16] = MCH_STATUS_ABORT;
    end else if (!p.dec_ok) begin
      r[19:16] = p.dec_status;
      r[63:48] = p.peak;
    end else begin
      r[19:16] = p.burst_abort ? MCH_STATUS_ABORT : p.rstatus;
      r[24:20] = p.g;
      r[30:25] = arm_ctx_of[tag];
      r[47:32] = p.dflags | p.gflags | p.cflags | p.rflags | p.extra_flags;
      r[32+MCH_FLAG_LATE_OPEN] = arm_late_of[tag];
      r[63:48] = p.peak;
      r[127:64] = p.timing;
      r[143:128] = p.frac;
      r[159:144] = p.fine;
      r[171:160] = p.nsym;
      r[183:176] = p.slips;
      r[191:184] = p.stuffs;
      r[255:192] = p.nv;
    end
    return r;
  endfunction

  // a LATE report needs a window that had passed by the time of the report at the latest
  function automatic bit late_without_room(input int tag);
    plan_t p;
    longint unsigned window_end, earliest_open;
    p = plans[tag];
    if (!p.maybe_late || arm_ctx_of.exists(tag)) return 0;
    window_end = p.desc[127:64] + p.desc[55:44];
    earliest_open = now + (1 << p.desc[19:16]) + p.desc[42:32] + WarmupExtra;
    return window_end > earliest_open;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      rpt_tready = 1'b0;
    end else begin
      rpt_tready = ($urandom % 100) < rpt_ready_pct;
      if (rpt_tvalid && rpt_tready) begin
        int tag;
        logic [255:0] want;
        tag = rpt_tdata[15:0];
        report_order.push_back(tag);
        report_cycle_of[tag] = cyc;
        reports_seen++;
        if (expect_tags.size() == 0) begin
          fail($sformatf("unexpected report for tag %0d", tag));
        end else begin
          int exp_tag;
          exp_tag = expect_tags.pop_front();
          if (exp_tag != tag) begin
            fail($sformatf("report for tag %0d, expected tag %0d", tag, exp_tag));
          end else begin
            if (late_without_room(tag))
              fail($sformatf("tag %0d reported late although its window had room", tag));
            want = expected_report(tag);
            if (rpt_tdata !== want) begin
              fail($sformatf("report tag %0d\n  got  %h\n  want %h", tag, rpt_tdata, want));
            end
          end
        end
      end
    end
  end

  // reset values of the shadow words, from the register document
  task automatic shd_model_reset();
    shd_model = '{
        32'h0000_D000,
        32'h0000_F333,
        32'h18A0_FB80,
        32'h0000_0000,
        32'h0000_2000,
        32'h0040_4080,
        32'h0000_0001,
        32'h0092_0092,
        32'h0000_0092,
        32'h0000_0002,
        32'h0000_5A82,
        32'h0000_5304,
        32'h0000_0020,
        32'h0000_0100,
        32'h0000_0000,
        32'h0000_0400
    };
  endtask

  task automatic scoreboard_reset();
    plans.delete();
    expect_tags.delete();
    arm_ctx_of.delete();
    pushed_tags.delete();
    report_cycle_of.delete();
    arm_late_of.delete();
    arm_lead_of.delete();
    arm_cycle_of.delete();
    dec_cycle_of.delete();
    rdone_cycle_of.delete();
    job_taken_of.delete();
    ctx_tag.delete();
    abort_pulses.delete();
    reports_seen = 0;
    report_order.delete();
  endtask

  function automatic logic [63:0] future(input int ahead);
    return now + ahead;
  endfunction

  function automatic plan_t quick_plan(input int tag, input int ahead);
    return default_plan(
        make_desc(tag[15:0], 8, 1, 0, 0, 1, 32, 288, 0, future(ahead), 3, 200, 8, 4, 0));
  endfunction

  // DC snapshot time three cycles after each arming; a window close only two cycles after a
  // decision or one after an abort pulse; the DC hold rises only with a close
  longint unsigned snap_expect[longint unsigned];
  bit snap_old_expect[longint unsigned];
  int snaps_old_checked = 0;
  bit arm_seen[longint unsigned];
  bit [1:0] dec_pipe = 2'b00;
  bit abort_last = 1'b0;
  bit dc_hold_last = 1'b0;
  int snaps_checked = 0;
  int closes_seen = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      arm_seen.delete();
      snap_expect.delete();
      snap_old_expect.delete();
    end else begin
      if (arm_valid) arm_seen[cyc] = 1'b1;
      if (dc_snap_valid !== arm_seen.exists(cyc - 3))
        fail($sformatf("DC snapshot pulse %b, arming three cycles before %b", dc_snap_valid,
                       arm_seen.exists(cyc - 3)));
      if (snap_expect.exists(cyc)) begin
        if (dc_snap_time !== snap_expect[cyc][63:0])
          fail($sformatf("DC snapshot time %0d, expected %0d", dc_snap_time, snap_expect[cyc]));
        if (dc_snap_old !== snap_old_expect[cyc])
          fail($sformatf("DC snapshot old bit %b, expected %b", dc_snap_old, snap_old_expect[cyc]));
        if (snap_old_expect[cyc]) snaps_old_checked++;
        snaps_checked++;
        snap_expect.delete(cyc);
        snap_old_expect.delete(cyc);
      end
      if (arm_seen.exists(cyc - 3)) arm_seen.delete(cyc - 3);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_pipe <= 2'b00;
      abort_last <= 1'b0;
      dc_hold_last <= 1'b0;
    end else begin
      if (dc_close && !dec_pipe[1] && !abort_last)
        fail("DC close without a decision two cycles before or an abort pulse one cycle before");
      if (dc_hold && !dc_hold_last && !dc_close) fail("DC hold rose without a window close");
      if (dc_close) closes_seen++;
      dec_pipe <= {dec_pipe[0], dec_valid};
      abort_last <= abort_valid;
      dc_hold_last <= dc_hold;
    end
  end

  `include "tb_ctrl_tests.svh"

  // event trace for debugging
  bit trace_on;
  initial trace_on = $test$plusargs("trace");
  always @(negedge clk) begin
    if (trace_on && rst_n) begin
      if (desc_tvalid && desc_tready) $display("%0d push tag %0d", cyc, desc_tdata[15:0]);
      if (arm_valid)
        $display("%0d arm ctx %0d open %0d late %0b lead %0d", cyc, arm_ctx, arm_open, arm_late,
                 arm_lead);
      if (dec_valid) $display("%0d dec ctx %0d status %0d", cyc, dec_ctx, dec_status);
      if (job_valid && job_ready) $display("%0d job ctx %0d", cyc, job_ctx);
      if (rdone_valid) $display("%0d rdone ctx %0d", cyc, rdone_ctx);
      if (odone_valid) $display("%0d odone ctx %0d", cyc, odone_ctx);
      if (abort_valid) $display("%0d abort ctx %0d", cyc, abort_ctx);
      if (rpt_tvalid && rpt_tready)
        $display("%0d report tag %0d status %0d", cyc, rpt_tdata[15:0], rpt_tdata[19:16]);
      if (awvalid && awready) $display("%0d write 0x%04h", cyc, awaddr);
      if (arvalid && arready) $display("%0d read 0x%04h", cyc, araddr);
    end
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 200000;
    wait (cyc > limit);
    $display("TEST FAILED: watchdog after %0d cycles", limit);
    $finish;
  end

  initial begin
    shd_model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    #1 rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    run_test(test_name);
    wait_cycles(20);
    if (expect_tags.size() != 0) fail($sformatf("%0d reports missing", expect_tags.size()));
    $display("%0d slot choices checked exactly", slot_checks);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
