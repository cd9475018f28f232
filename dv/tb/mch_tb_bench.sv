// Top-level bench shared by both builds: clock, reset, bus-functional models, monitors and tests
module mch_tb_bench #(
    parameter bit FULL = 1
) (
    output logic         clk,
    output logic         rst_n,
    output logic [95:0]  s_adc_tdata,
    output logic [3:0]   s_adc_tvalid,
    output logic [63:0]  sample_time,
    output logic [15:0]  s_axil_awaddr,
    output logic [2:0]   s_axil_awprot,
    output logic         s_axil_awvalid,
    input  logic         s_axil_awready,
    output logic [31:0]  s_axil_wdata,
    output logic [3:0]   s_axil_wstrb,
    output logic         s_axil_wvalid,
    input  logic         s_axil_wready,
    input  logic [1:0]   s_axil_bresp,
    input  logic         s_axil_bvalid,
    output logic         s_axil_bready,
    output logic [15:0]  s_axil_araddr,
    output logic [2:0]   s_axil_arprot,
    output logic         s_axil_arvalid,
    input  logic         s_axil_arready,
    input  logic [31:0]  s_axil_rdata,
    input  logic [1:0]   s_axil_rresp,
    input  logic         s_axil_rvalid,
    output logic         s_axil_rready,
    output logic [255:0] s_desc_tdata,
    output logic         s_desc_tvalid,
    input  logic         s_desc_tready,
    input  logic [255:0] m_rpt_tdata,
    input  logic         m_rpt_tvalid,
    output logic         m_rpt_tready,
    input  logic [255:0] m_out_tdata,
    input  logic         m_out_tvalid,
    output logic         m_out_tready,
    input  logic         m_out_tlast,
    input  logic [7:0]   m_out_tuser,
    input  logic [31:0]  agc_gain,
    input  logic [3:0]   agc_hold,
    input  logic         irq
);

  import mch_tb_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam string OUT_NAME = FULL ? "LLR" : "symbol";

  // clock and cycle count
  longint unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // the count before the coming rising edge
  longint unsigned edge_cycle = 0;

  always @(negedge clk) edge_cycle = cycle;

  // bus-functional models
  mch_tb_adc adc (
      .clk(clk),
      .tdata(s_adc_tdata),
      .tvalid(s_adc_tvalid),
      .sample_time(sample_time),
      .agc_gain(agc_gain),
      .agc_hold(agc_hold),
      .rst_n(rst_n)
  );

  mch_tb_axil_master axil (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  mch_tb_stream_source #(
      .DW(256)
  ) desc (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_desc_tdata),
      .tvalid(s_desc_tvalid),
      .tready(s_desc_tready)
  );

  mch_tb_stream_sink #(
      .DW(256),
      .UW(1),
      .NAME("report")
  ) rpt (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_rpt_tdata),
      .tvalid(m_rpt_tvalid),
      .tready(m_rpt_tready),
      .tlast(1'b0),
      .tuser(1'b0)
  );

  mch_tb_stream_sink #(
      .DW(256),
      .UW(8),
      .NAME(OUT_NAME)
  ) out (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_out_tdata),
      .tvalid(m_out_tvalid),
      .tready(m_out_tready),
      .tlast(m_out_tlast),
      .tuser(m_out_tuser)
  );

  // protocol monitors
  mch_tb_stream_monitor #(
      .DW(256),
      .UW(1),
      .NAME("descriptor"),
      .BLOCK_IS_SOURCE(0)
  ) desc_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_desc_tdata),
      .tvalid(s_desc_tvalid),
      .tready(s_desc_tready),
      .tlast(1'b0),
      .tuser(1'b0)
  );

  mch_tb_stream_monitor #(
      .DW(256),
      .UW(1),
      .NAME("report"),
      .BLOCK_IS_SOURCE(1)
  ) rpt_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_rpt_tdata),
      .tvalid(m_rpt_tvalid),
      .tready(m_rpt_tready),
      .tlast(1'b0),
      .tuser(1'b0)
  );

  mch_tb_stream_monitor #(
      .DW(256),
      .UW(9),
      .NAME(OUT_NAME),
      .BLOCK_IS_SOURCE(1)
  ) out_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_out_tdata),
      .tvalid(m_out_tvalid),
      .tready(m_out_tready),
      .tlast(1'b0),
      .tuser({m_out_tlast, m_out_tuser})
  );

  mch_tb_axil_monitor axil_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  // block outputs in reset; the first clock edge is not judged, as in the stream monitor
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_irq_quiet_in_reset : assert property (@(posedge clk) !rst_n && started |-> !irq && agc_hold == '0)
  else $error("irq or agc_hold high in reset");

  a_outputs_known : assert property (@(posedge clk) rst_n |-> !$isunknown({irq, agc_hold, agc_gain}))
  else $error("irq, agc_hold or agc_gain unknown");

  // reset: asserted between edges, released between edges; returns in the first cycle that accepts transfers
  task automatic reset_block(int unsigned cycles = 8);
    #3;
    rst_n = 1'b0;
    axil.abandon();
    desc.abandon();
    repeat (cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // register access helpers
  task automatic write_reg(logic [15:0] address, logic [31:0] data, logic [1:0] want = OKAY);
    logic [1:0] resp;
    axil.write(address, data, resp);
    check(resp === want, $sformatf("write 0x%04h: response %0d, expected %0d", address, resp, want));
  endtask

  task automatic read_reg(logic [15:0] address, output logic [31:0] data, input logic [1:0] want = OKAY);
    logic [1:0] resp;
    axil.read(address, data, resp);
    check(resp === want, $sformatf("read 0x%04h: response %0d, expected %0d", address, resp, want));
  endtask

  task automatic expect_reg(logic [15:0] address, logic [31:0] want, string what = "");
    logic [31:0] data;
    read_reg(address, data);
    check(data === want, $sformatf("read 0x%04h %s: 0x%08h, expected 0x%08h", address, what, data, want));
  endtask

  task automatic wait_reports(int unsigned count, int unsigned max_cycles);
    bit arrived;
    rpt.wait_beats(count, max_cycles, arrived);
    if (!arrived) fail($sformatf("only %0d of %0d reports within %0d cycles", rpt.accepted, count, max_cycles));
  endtask

  function automatic longint unsigned now_time();
    return adc.next_time;
  endfunction

  `include "mch_tb_tests.svh"
  `include "mch_tb_estimation.svh"
  `include "mch_tb_continuous.svh"
  `include "mch_tb_cond.svh"

  // watchdog
  longint unsigned watchdog_cycles = 200000;

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    wait (cycle >= watchdog_cycles);
    fail($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
    finish_test();
  end

  // received output beats for measurements outside the bench: user, last, data
  function automatic void dump_outputs();
    string path;
    int fd;
    if (!$value$plusargs("dump_out=%s", path)) return;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# user last data");
    foreach (out.received[i]) $fdisplay(fd, "%0d %0d %064h", out.received[i].user, out.received[i].last, out.received[i].data);
    $fclose(fd);
  endfunction

  function automatic void finish_test();
    dump_outputs();
    rpt.check_done();
    out.check_done();
    $display("checks %0d, errors %0d, reports %0d, %s beats %0d, cycles %0d", check_count, error_count, rpt.accepted,
             OUT_NAME, out.accepted, cycle);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else begin
      if (check_count == 0) $display("no check ran");
      $display("TEST FAILED");
    end
    $finish;
  endfunction

  // test selection
  initial begin
    string name;
    longint unsigned base;
    int unsigned ready_percent;
    // start high so that the power-on reset is a falling edge, which asynchronous resets act on at once
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", name)) name = "";
    base = 64'h0000_0000_FFFF_C000;
    void'($value$plusargs("time_base=%h", base));
    adc.next_time = base;
    if ($value$plusargs("out_ready=%d", ready_percent)) out.ready_percent = ready_percent;
    if ($value$plusargs("rpt_ready=%d", ready_percent)) rpt.ready_percent = ready_percent;
    if ($value$plusargs("adc_rate=%d", ready_percent)) adc.valid_percent = ready_percent;
    $display("test %s, %s build, sample time from 0x%0h", name, FULL ? "full" : "sync-only", base);
    // the converters start after power-on reset; reset_traffic resets with them running
    adc.enabled = 0;
    reset_block(10);
    adc.enabled = 1;
    begin
      bit found;
      cond_run_test(name, found);
      if (!found) run_test(name);
    end
    finish_test();
  end

endmodule
