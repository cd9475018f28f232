// Machias-OFDM sync-only build: per-chain symbols, channel estimates and noise variance
module mch_ofdm_sync (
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
    m_sym_tdata,
    m_sym_tvalid,
    m_sym_tready,
    m_sym_tlast,
    m_sym_tuser,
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

  // symbol stream
  output wire [MCH_CHAINS*2*MCH_CPLX_W-1:0] m_sym_tdata;
  output wire m_sym_tvalid;
  input wire m_sym_tready;
  output wire m_sym_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_sym_tuser;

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
  // The symbol output needs no modulation or LLR scale.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CHEST_MOD_W-1:0] core_out_mod;
  wire [MCH_CHEST_SCALE_W-1:0] core_out_scale;
  /* verilator lint_on UNUSEDSIGNAL */
  wire core_done_valid;
  wire [MCH_CTX_W-1:0] core_done_ctx;
  wire [MCH_SYM_W-1:0] core_done_nsym;

  mch_core #(
      .SYNC_ONLY(1)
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

  mch_symout u_symout (
      .clk(clk),
      .rst_n(core_rst_n),
      .sym_in_valid(core_out_valid),
      .sym_in_ready(core_out_ready),
      .sym_in_y(core_out_y),
      .sym_in_h(core_out_h),
      .sym_in_nv(core_out_nv),
      .sym_in_class(core_out_class),
      .sym_in_bin(core_out_bin),
      .sym_in_first(core_out_first),
      .sym_in_last(core_out_last),
      .sym_in_tag(core_out_tag),
      .sym_in_mask(core_out_mask),
      .m_sym_tdata(m_sym_tdata),
      .m_sym_tvalid(m_sym_tvalid),
      .m_sym_tready(m_sym_tready),
      .m_sym_tlast(m_sym_tlast),
      .m_sym_tuser(m_sym_tuser),
      .sym_done_valid(core_done_valid),
      .sym_done_ctx(core_done_ctx),
      .sym_done_nsym(core_done_nsym)
  );

endmodule
