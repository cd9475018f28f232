// Machias-OFDM full build: receiver core with MMSE equalizer and LLR demapper
module mch_ofdm_rx (
    clk,
    rst_n,
    s_adc_tdata,
    s_adc_tvalid,
    sample_time,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    s_desc_tdata,
    s_desc_tvalid,
    s_desc_tready,
    m_rpt_tdata,
    m_rpt_tvalid,
    m_rpt_tready,
    m_llr_tdata,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tlast,
    m_llr_tuser,
    agc_gain,
    agc_hold,
    irq
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;

  // adc streams and sample time
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] s_adc_tdata;
  input wire [MCH_CHAINS-1:0] s_adc_tvalid;
  input wire [MCH_TIME_W-1:0] sample_time;

  // register port
  input wire [MCH_AXI_AW-1:0] s_axil_awaddr;
  // Protection attributes carry no meaning for this block.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [MCH_AXI_DW-1:0] s_axil_wdata;
  input wire [MCH_AXI_DW/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [MCH_AXI_AW-1:0] s_axil_araddr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [MCH_AXI_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // descriptors and reports
  input wire [MCH_DESC_W-1:0] s_desc_tdata;
  input wire s_desc_tvalid;
  output wire s_desc_tready;
  output wire [MCH_RPT_W-1:0] m_rpt_tdata;
  output wire m_rpt_tvalid;
  input wire m_rpt_tready;

  // LLR stream
  output wire [MCH_LLR_NUM*MCH_LLR_W-1:0] m_llr_tdata;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire m_llr_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_llr_tuser;

  // front end and interrupt
  output wire [MCH_CHAINS*MCH_GAIN_W-1:0] agc_gain;
  output wire [MCH_CHAINS-1:0] agc_hold;
  output wire irq;

  // reset release
  wire core_rst_n;

  mch_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  // core to last stage
  wire core_out_valid;
  wire core_out_ready;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] core_out_y;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] core_out_h;
  wire [MCH_CHAINS*MCH_NV_W-1:0] core_out_nv;
  wire [MCH_CLASS_W-1:0] core_out_class;
  wire [MCH_BIN_W-1:0] core_out_bin;
  wire core_out_first;
  wire core_out_last;
  wire [MCH_TAG_W-1:0] core_out_tag;
  wire [MCH_CHAINS-1:0] core_out_mask;
  wire [MCH_CHEST_MOD_W-1:0] core_out_mod;
  wire [MCH_CHEST_SCALE_W-1:0] core_out_scale;
  wire core_done_valid;
  wire [MCH_CTX_W-1:0] core_done_ctx;
  wire [MCH_SYM_W-1:0] core_done_nsym;

  mch_core #(
      .SYNC_ONLY(0)
  ) u_core (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_adc_tdata(s_adc_tdata),
      .s_adc_tvalid(s_adc_tvalid),
      .sample_time(sample_time),
      .s_axil_awaddr(s_axil_awaddr),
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
      .agc_gain(agc_gain),
      .agc_hold(agc_hold),
      .irq(irq),
      .core_out_valid(core_out_valid),
      .core_out_ready(core_out_ready),
      .core_out_y(core_out_y),
      .core_out_h(core_out_h),
      .core_out_nv(core_out_nv),
      .core_out_class(core_out_class),
      .core_out_bin(core_out_bin),
      .core_out_first(core_out_first),
      .core_out_last(core_out_last),
      .core_out_tag(core_out_tag),
      .core_out_mask(core_out_mask),
      .core_out_mod(core_out_mod),
      .core_out_scale(core_out_scale),
      .core_done_valid(core_done_valid),
      .core_done_ctx(core_done_ctx),
      .core_done_nsym(core_done_nsym)
  );

  mch_eqdm u_eqdm (
      .clk(clk),
      .rst_n(core_rst_n),
      .eq_in_valid(core_out_valid),
      .eq_in_ready(core_out_ready),
      .eq_in_y(core_out_y),
      .eq_in_h(core_out_h),
      .eq_in_nv(core_out_nv),
      .eq_in_class(core_out_class),
      .eq_in_bin(core_out_bin),
      .eq_in_first(core_out_first),
      .eq_in_last(core_out_last),
      .eq_in_tag(core_out_tag),
      .eq_in_mask(core_out_mask),
      .eq_in_mod(core_out_mod),
      .eq_in_scale(core_out_scale),
      .m_llr_tdata(m_llr_tdata),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tlast(m_llr_tlast),
      .m_llr_tuser(m_llr_tuser),
      .eq_done_valid(core_done_valid),
      .eq_done_ctx(core_done_ctx),
      .eq_done_nsym(core_done_nsym)
  );

endmodule
