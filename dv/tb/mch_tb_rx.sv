// Top-level testbench of the full build
module mch_tb_rx;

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
  logic [255:0] m_out_tdata;
  logic m_out_tvalid;
  logic m_out_tready;
  logic m_out_tlast;
  logic [7:0] m_out_tuser;
  logic [31:0] agc_gain;
  logic [3:0] agc_hold;
  logic irq;
  logic [47:0] m_llr_tdata;

  assign m_out_tdata = {208'd0, m_llr_tdata};

  mch_ofdm_rx dut (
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
      .m_llr_tdata(m_llr_tdata),
      .m_llr_tvalid(m_out_tvalid),
      .m_llr_tready(m_out_tready),
      .m_llr_tlast(m_out_tlast),
      .m_llr_tuser(m_out_tuser),
      .agc_gain(agc_gain),
      .agc_hold(agc_hold),
      .irq(irq)
  );

  mch_tb_bench #(
      .FULL(1)
  ) bench (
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
      .m_out_tdata(m_out_tdata),
      .m_out_tvalid(m_out_tvalid),
      .m_out_tready(m_out_tready),
      .m_out_tlast(m_out_tlast),
      .m_out_tuser(m_out_tuser),
      .agc_gain(agc_gain),
      .agc_hold(agc_hold),
      .irq(irq)
  );

endmodule
