// Reset from unknown state: every control output of one build is known after reset
//
// The full build is checked by default. Define MCH_GATE_SYNC for the sync-only
// build, whose output stream is m_sym_* (256 bits) in place of m_llr_*.

`ifdef MCH_GATE_SYNC
`define MCH_GATE_TOP mch_ofdm_sync
`define MCH_GATE_OUT_WIDTH 256
`else
`define MCH_GATE_TOP mch_ofdm_rx
`define MCH_GATE_OUT_WIDTH 48
`endif

module mch_gate_reset;

  logic clk;
  logic rst_n;
  logic [95:0] s_adc_tdata;
  logic [3:0] s_adc_tvalid;
  logic [63:0] sample_time;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [255:0] s_desc_tdata;
  logic s_desc_tvalid;
  logic s_desc_tready;
  logic [255:0] m_rpt_tdata;
  logic m_rpt_tvalid;
  logic m_rpt_tready;
  logic [`MCH_GATE_OUT_WIDTH-1:0] m_out_tdata;
  logic m_out_tvalid;
  logic m_out_tready;
  logic m_out_tlast;
  logic [7:0] m_out_tuser;
  logic [31:0] agc_gain;
  logic [3:0] agc_hold;
  logic irq;

  int checks;
  int failures;

  `MCH_GATE_TOP dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_adc_tdata(s_adc_tdata),
      .s_adc_tvalid(s_adc_tvalid),
      .sample_time(sample_time),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_desc_tdata(s_desc_tdata),
      .s_desc_tvalid(s_desc_tvalid),
      .s_desc_tready(s_desc_tready),
      .m_rpt_tdata(m_rpt_tdata),
      .m_rpt_tvalid(m_rpt_tvalid),
      .m_rpt_tready(m_rpt_tready),
`ifdef MCH_GATE_SYNC
      .m_sym_tdata(m_out_tdata),
      .m_sym_tvalid(m_out_tvalid),
      .m_sym_tready(m_out_tready),
      .m_sym_tlast(m_out_tlast),
      .m_sym_tuser(m_out_tuser),
`else
      .m_llr_tdata(m_out_tdata),
      .m_llr_tvalid(m_out_tvalid),
      .m_llr_tready(m_out_tready),
      .m_llr_tlast(m_out_tlast),
      .m_llr_tuser(m_out_tuser),
`endif
      .agc_gain(agc_gain),
      .agc_hold(agc_hold),
      .irq(irq)
  );

  // idle inputs, sinks always ready
  initial begin
    s_adc_tdata = '0;
    s_adc_tvalid = '0;
    sample_time = '0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    s_desc_tdata = '0;
    s_desc_tvalid = 1'b0;
    m_rpt_tready = 1'b1;
    m_out_tready = 1'b1;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset is held for 16 cycles, and the outputs are checked for 2,000 cycles after its release.
  initial begin
    checks = 0;
    failures = 0;
    rst_n = 1'b0;
    repeat (16) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2000) begin
      @(negedge clk);
      checks++;
      if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                      s_desc_tready, m_rpt_tvalid, m_out_tvalid, m_out_tlast, m_out_tuser, agc_hold,
                      irq})) begin
        failures++;
        if (failures <= 10) begin
          $display("cycle %0d after reset: awready %b wready %b bvalid %b arready %b rvalid %b desc_tready %b",
                   checks, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                   s_desc_tready);
          $display("  rpt_tvalid %b out_tvalid %b out_tlast %b out_tuser %b agc_hold %b irq %b",
                   m_rpt_tvalid, m_out_tvalid, m_out_tlast, m_out_tuser, agc_hold, irq);
        end
      end
    end
    if (failures == 0 && checks > 0) $display("TEST PASSED (%0d cycles checked)", checks);
    else $error("TEST FAILED: %0d of %0d cycles with an unknown control output", failures, checks);
    $finish;
  end

endmodule

`undef MCH_GATE_TOP
`undef MCH_GATE_OUT_WIDTH
