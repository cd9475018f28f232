// Placeholder ports only: the unit body is not built yet.
module mch_ctrl (
    clk,
    rst_n,
    s_axil_awaddr,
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
    irq,
    ctrl_now_valid,
    ctrl_now,
    ctrl_chain_en,
    ctrl_cond_cfg,
    ctrl_cond_stat,
    ctrl_tvalid_err,
    ctrl_time_err,
    ctrl_hold,
    ctrl_preset_valid,
    ctrl_preset_gain,
    ctrl_arm_valid,
    ctrl_arm_ctx,
    ctrl_arm_open,
    ctrl_arm_late,
    ctrl_abort_valid,
    ctrl_abort_ctx,
    ctrl_cross_valid,
    ctrl_cross_ctx,
    ctrl_dec_valid,
    ctrl_dec_ctx,
    ctrl_dec_status,
    ctrl_dec_timing,
    ctrl_dec_peak,
    ctrl_dec_frac,
    ctrl_dec_flags,
    ctrl_job_valid,
    ctrl_job_ready,
    ctrl_job_ctx,
    ctrl_job_start,
    ctrl_rdone_valid,
    ctrl_rdone_ctx,
    ctrl_rdone_nsym,
    ctrl_rdone_status,
    ctrl_rdone_flags,
    ctrl_g_valid,
    ctrl_g_ctx,
    ctrl_g,
    ctrl_g_flags,
    ctrl_chres_valid,
    ctrl_chres_ctx,
    ctrl_chres_fine,
    ctrl_chres_nv,
    ctrl_chres_flags,
    ctrl_trres_valid,
    ctrl_trres_ctx,
    ctrl_trres_slips,
    ctrl_trres_stuffs,
    ctrl_odone_valid,
    ctrl_odone_ctx,
    ctrl_odone_nsym,
    ctrl_ctx_id,
    ctrl_ctx_rec,
    ctrl_v_set,
    ctrl_v_addr,
    ctrl_v_data,
    ctrl_x1_set,
    ctrl_x1_addr,
    ctrl_x1_data,
    ctrl_x2_set,
    ctrl_x2_addr,
    ctrl_x2_data,
    ctrl_pn0_set,
    ctrl_pn0_addr,
    ctrl_pn0_data,
    ctrl_pn1_set,
    ctrl_pn1_addr,
    ctrl_pn1_data,
    ctrl_pat_set,
    ctrl_pat_addr,
    ctrl_pat_data
);

  parameter SYNC_ONLY = 0;

`include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_AXI_AW-1:0] s_axil_awaddr;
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
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [MCH_AXI_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire [MCH_DESC_W-1:0] s_desc_tdata;
  input wire s_desc_tvalid;
  output wire s_desc_tready;
  output wire [MCH_RPT_W-1:0] m_rpt_tdata;
  output wire m_rpt_tvalid;
  input wire m_rpt_tready;
  output wire irq;
  input wire ctrl_now_valid;
  input wire [MCH_TIME_W-1:0] ctrl_now;
  output wire [MCH_CHAINS-1:0] ctrl_chain_en;
  output wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] ctrl_cond_cfg;
  input wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] ctrl_cond_stat;
  input wire [MCH_CHAINS-1:0] ctrl_tvalid_err;
  input wire ctrl_time_err;
  output wire [MCH_CHAINS-1:0] ctrl_hold;
  output wire [MCH_CHAINS-1:0] ctrl_preset_valid;
  output wire [MCH_GAIN_W-1:0] ctrl_preset_gain;
  output wire ctrl_arm_valid;
  output wire [MCH_CTX_W-1:0] ctrl_arm_ctx;
  output wire [MCH_TIME_W-1:0] ctrl_arm_open;
  output wire ctrl_arm_late;
  output wire ctrl_abort_valid;
  output wire [MCH_CTX_W-1:0] ctrl_abort_ctx;
  input wire ctrl_cross_valid;
  input wire [MCH_CTX_W-1:0] ctrl_cross_ctx;
  input wire ctrl_dec_valid;
  input wire [MCH_CTX_W-1:0] ctrl_dec_ctx;
  input wire [MCH_STATUS_W-1:0] ctrl_dec_status;
  input wire [MCH_TIME_W-1:0] ctrl_dec_timing;
  input wire [MCH_PEAK_W-1:0] ctrl_dec_peak;
  input wire [MCH_FRAC_W-1:0] ctrl_dec_frac;
  input wire [MCH_FLAGS_W-1:0] ctrl_dec_flags;
  output wire ctrl_job_valid;
  input wire ctrl_job_ready;
  output wire [MCH_CTX_W-1:0] ctrl_job_ctx;
  output wire [MCH_TIME_W-1:0] ctrl_job_start;
  input wire ctrl_rdone_valid;
  input wire [MCH_CTX_W-1:0] ctrl_rdone_ctx;
  input wire [MCH_SYM_W-1:0] ctrl_rdone_nsym;
  input wire [MCH_STATUS_W-1:0] ctrl_rdone_status;
  input wire [MCH_FLAGS_W-1:0] ctrl_rdone_flags;
  input wire ctrl_g_valid;
  input wire [MCH_CTX_W-1:0] ctrl_g_ctx;
  input wire [MCH_G_W-1:0] ctrl_g;
  input wire [MCH_FLAGS_W-1:0] ctrl_g_flags;
  input wire ctrl_chres_valid;
  input wire [MCH_CTX_W-1:0] ctrl_chres_ctx;
  input wire [MCH_FINE_W-1:0] ctrl_chres_fine;
  input wire [MCH_CHAINS*MCH_NV_W-1:0] ctrl_chres_nv;
  input wire [MCH_FLAGS_W-1:0] ctrl_chres_flags;
  input wire ctrl_trres_valid;
  input wire [MCH_CTX_W-1:0] ctrl_trres_ctx;
  input wire [MCH_RPT_COUNT_W-1:0] ctrl_trres_slips;
  input wire [MCH_RPT_COUNT_W-1:0] ctrl_trres_stuffs;
  input wire ctrl_odone_valid;
  input wire [MCH_CTX_W-1:0] ctrl_odone_ctx;
  input wire [MCH_SYM_W-1:0] ctrl_odone_nsym;
  input wire [MCH_CTXP_NUM*MCH_CTX_W-1:0] ctrl_ctx_id;
  output wire [MCH_CTXP_NUM*MCH_CTX_REC_W-1:0] ctrl_ctx_rec;
  input wire ctrl_v_set;
  input wire [MCH_TBL_V_AW-1:0] ctrl_v_addr;
  output wire [MCH_V_W-1:0] ctrl_v_data;
  input wire ctrl_x1_set;
  input wire [MCH_TBL_X1_AW-1:0] ctrl_x1_addr;
  output wire [MCH_QPSK_W-1:0] ctrl_x1_data;
  input wire ctrl_x2_set;
  input wire [MCH_TBL_X2_AW-1:0] ctrl_x2_addr;
  output wire [MCH_TBL_X2_DW-1:0] ctrl_x2_data;
  input wire ctrl_pn0_set;
  input wire [MCH_TBL_PN_AW-1:0] ctrl_pn0_addr;
  output wire [MCH_TBL_PN_DW-1:0] ctrl_pn0_data;
  input wire ctrl_pn1_set;
  input wire [MCH_TBL_PN_AW-1:0] ctrl_pn1_addr;
  output wire [MCH_TBL_PN_DW-1:0] ctrl_pn1_data;
  input wire ctrl_pat_set;
  input wire [MCH_TBL_PAT_AW-1:0] ctrl_pat_addr;
  output wire [MCH_PAT_W-1:0] ctrl_pat_data;

  assign s_axil_awready = 0;
  assign s_axil_wready = 0;
  assign s_axil_bresp = 0;
  assign s_axil_bvalid = 0;
  assign s_axil_arready = 0;
  assign s_axil_rdata = 0;
  assign s_axil_rresp = 0;
  assign s_axil_rvalid = 0;
  assign s_desc_tready = 0;
  assign m_rpt_tdata = 0;
  assign m_rpt_tvalid = 0;
  assign irq = 0;
  assign ctrl_chain_en = 0;
  assign ctrl_cond_cfg = 0;
  assign ctrl_hold = 0;
  assign ctrl_preset_valid = 0;
  assign ctrl_preset_gain = 0;
  assign ctrl_arm_valid = 0;
  assign ctrl_arm_ctx = 0;
  assign ctrl_arm_open = 0;
  assign ctrl_arm_late = 0;
  assign ctrl_abort_valid = 0;
  assign ctrl_abort_ctx = 0;
  assign ctrl_job_valid = 0;
  assign ctrl_job_ctx = 0;
  assign ctrl_job_start = 0;
  assign ctrl_ctx_rec = 0;
  assign ctrl_v_data = 0;
  assign ctrl_x1_data = 0;
  assign ctrl_x2_data = 0;
  assign ctrl_pn0_data = 0;
  assign ctrl_pn1_data = 0;
  assign ctrl_pat_data = 0;

endmodule
