// Shared receiver core of both builds: every unit up to the channel estimator's output.
// The last stage (equalizer and demapper, or the sync-only formatter) sits in the top.
module mch_core (
    clk,
    rst_n,
    s_adc_tdata,
    s_adc_tvalid,
    sample_time,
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
    agc_gain,
    agc_hold,
    irq,
    core_out_valid,
    core_out_ready,
    core_out_y,
    core_out_h,
    core_out_nv,
    core_out_class,
    core_out_bin,
    core_out_first,
    core_out_last,
    core_out_tag,
    core_out_mask,
    core_out_mod,
    core_out_scale,
    core_done_valid,
    core_done_ctx,
    core_done_nsym
);

  parameter SYNC_ONLY = 0;

  `include "mch_all.vh"
  `include "mch_chest.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;

  // adc streams and sample time
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] s_adc_tdata;
  input wire [MCH_CHAINS-1:0] s_adc_tvalid;
  input wire [MCH_TIME_W-1:0] sample_time;

  // register port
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

  // descriptors and reports
  input wire [MCH_DESC_W-1:0] s_desc_tdata;
  input wire s_desc_tvalid;
  output wire s_desc_tready;
  output wire [MCH_RPT_W-1:0] m_rpt_tdata;
  output wire m_rpt_tvalid;
  input wire m_rpt_tready;

  // front end and interrupt
  output wire [MCH_CHAINS*MCH_GAIN_W-1:0] agc_gain;
  output wire [MCH_CHAINS-1:0] agc_hold;
  output wire irq;

  // bins to the last stage
  output wire core_out_valid;
  input wire core_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] core_out_y;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] core_out_h;
  output wire [MCH_CHAINS*MCH_NV_W-1:0] core_out_nv;
  output wire [MCH_CLASS_W-1:0] core_out_class;
  output wire [MCH_BIN_W-1:0] core_out_bin;
  output wire core_out_first;
  output wire core_out_last;
  output wire [MCH_TAG_W-1:0] core_out_tag;
  output wire [MCH_CHAINS-1:0] core_out_mask;
  output wire [MCH_CHEST_MOD_W-1:0] core_out_mod;
  output wire [MCH_CHEST_SCALE_W-1:0] core_out_scale;
  input wire core_done_valid;
  input wire [MCH_CTX_W-1:0] core_done_ctx;
  input wire [MCH_SYM_W-1:0] core_done_nsym;

  // record store port
  wire [MCH_RECP_UNITS-1:0] rec_req;
  wire [MCH_RECP_UNITS*MCH_CTX_W-1:0] rec_ctx;
  wire [MCH_RECP_UNITS-1:0] rec_grant;
  wire [MCH_RECP_UNITS-1:0] rec_valid;
  wire [MCH_CTX_REC_W-1:0] rec_data;

  wire cdet_rec_req;
  wire [MCH_CTX_W-1:0] cdet_rec_ctx;
  wire dcor_rec_req;
  wire [MCH_CTX_W-1:0] dcor_rec_ctx;
  wire ioff_rec_req;
  wire [MCH_CTX_W-1:0] ioff_rec_ctx;
  wire chest_rec_req;
  wire [MCH_CTX_W-1:0] chest_rec_ctx;
  wire track_rec_req;
  wire [MCH_CTX_W-1:0] track_rec_ctx;

  assign rec_req[MCH_RECP_CDET] = cdet_rec_req;
  assign rec_req[MCH_RECP_DCOR] = dcor_rec_req;
  assign rec_req[MCH_RECP_IOFF] = ioff_rec_req;
  assign rec_req[MCH_RECP_CHEST] = chest_rec_req;
  assign rec_req[MCH_RECP_TRACK] = track_rec_req;
  assign rec_ctx[MCH_RECP_CDET*MCH_CTX_W+:MCH_CTX_W] = cdet_rec_ctx;
  assign rec_ctx[MCH_RECP_DCOR*MCH_CTX_W+:MCH_CTX_W] = dcor_rec_ctx;
  assign rec_ctx[MCH_RECP_IOFF*MCH_CTX_W+:MCH_CTX_W] = ioff_rec_ctx;
  assign rec_ctx[MCH_RECP_CHEST*MCH_CTX_W+:MCH_CTX_W] = chest_rec_ctx;
  assign rec_ctx[MCH_RECP_TRACK*MCH_CTX_W+:MCH_CTX_W] = track_rec_ctx;

  wire cdet_rec_grant = rec_grant[MCH_RECP_CDET];
  wire dcor_rec_grant = rec_grant[MCH_RECP_DCOR];
  wire ioff_rec_grant = rec_grant[MCH_RECP_IOFF];
  wire chest_rec_grant = rec_grant[MCH_RECP_CHEST];
  wire track_rec_grant = rec_grant[MCH_RECP_TRACK];
  wire cdet_rec_valid = rec_valid[MCH_RECP_CDET];
  wire dcor_rec_valid = rec_valid[MCH_RECP_DCOR];
  wire ioff_rec_valid = rec_valid[MCH_RECP_IOFF];
  wire chest_rec_valid = rec_valid[MCH_RECP_CHEST];
  wire track_rec_valid = rec_valid[MCH_RECP_TRACK];

  // controller outputs
  wire [MCH_CHAINS-1:0] ctrl_chain_en;
  wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] ctrl_cond_cfg;
  wire [MCH_CHAINS-1:0] ctrl_hold;
  wire [MCH_CHAINS-1:0] ctrl_preset_valid;
  wire [MCH_GAIN_W-1:0] ctrl_preset_gain;
  wire ctrl_dc_snap_valid;
  wire [MCH_TIME_W-1:0] ctrl_dc_snap_time;
  wire ctrl_dc_snap_old;
  wire ctrl_dc_close;
  wire ctrl_dc_hold;
  wire ctrl_arm_valid;
  wire [MCH_CTX_W-1:0] ctrl_arm_ctx;
  wire [MCH_TIME_W-1:0] ctrl_arm_open;
  wire ctrl_arm_late;
  wire [MCH_ARM_LEAD_W-1:0] ctrl_arm_lead;
  wire ctrl_abort_valid;
  wire [MCH_CTX_W-1:0] ctrl_abort_ctx;
  wire ctrl_job_valid;
  wire [MCH_CTX_W-1:0] ctrl_job_ctx;
  wire [MCH_TIME_W-1:0] ctrl_job_start;
  wire [MCH_NLOG2_W-1:0] ctrl_job_nlog2;
  wire [MCH_CP_W-1:0] ctrl_job_cp;
  wire [MCH_SYM_W-1:0] ctrl_job_ndata;
  wire [MCH_CHAINS-1:0] ctrl_job_chains;
  wire [MCH_TIME_W-1:0] ctrl_job_wstart;
  wire [31:0] ctrl_job_doppler;
  wire [MCH_RAMP_W-1:0] ctrl_job_ramp;
  wire [MCH_FRAC_W-1:0] ctrl_job_frac;

  // conditioner
  wire cond_out_valid;
  wire [MCH_TIME_W-1:0] cond_out_time;
  wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_out_data;
  wire [MCH_CHAINS-1:0] cond_out_blank;
  wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_out_raw;
  wire [MCH_CHAINS*MCH_COND_OFFSET_W-1:0] cond_out_offset;
  wire [MCH_CHAINS-1:0] cond_tvalid_err;
  wire cond_time_err;
  wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] cond_stat;

  // burst buffer
  wire ctrl_job_ready;
  wire bbuf_rd_ready;
  wire bbuf_rd_valid;
  wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] bbuf_rd_data;
  wire [MCH_REL_W-1:0] bbuf_rd_rel;
  wire bbuf_rd_first;
  wire bbuf_rd_last;
  wire [MCH_TAG_W-1:0] bbuf_rd_tag;
  wire [MCH_PHASE_W-1:0] bbuf_rd_freq;
  wire bbuf_done_valid;
  wire [MCH_CTX_W-1:0] bbuf_done_ctx;
  wire [MCH_SYM_W-1:0] bbuf_done_nsym;
  wire [MCH_STATUS_W-1:0] bbuf_done_status;
  wire [MCH_FLAGS_W-1:0] bbuf_done_flags;

  // derotator
  wire derot_in_valid;
  wire derot_in_ready;
  wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] derot_in_data;
  wire [MCH_REL_W-1:0] derot_in_rel;
  wire derot_in_first;
  wire derot_in_last;
  wire [MCH_TAG_W-1:0] derot_in_tag;
  wire [MCH_PHASE_W-1:0] derot_in_freq;
  wire derot_out_ready;
  wire derot_out_valid;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] derot_out_data;
  wire derot_out_first;
  wire derot_out_last;
  wire [MCH_TAG_W-1:0] derot_out_tag;

  // fft, forked to four consumers through a skid stage each
  localparam integer BEAT_W = MCH_CHAINS * MCH_CPLX_W + MCH_BIN_W + 2 + MCH_TAG_W;
  localparam integer FORK_N = 4;
  localparam integer FORK_REO = 0;
  localparam integer FORK_IOFF = 1;
  localparam integer FORK_CHEST = 2;
  localparam integer FORK_TRACK = 3;

  wire fft_in_valid;
  wire fft_in_ready;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_in_data;
  wire fft_in_first;
  wire fft_in_last;
  wire [MCH_TAG_W-1:0] fft_in_tag;
  wire fft_out_valid;
  wire fft_out_ready;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_out_data;
  wire [MCH_BIN_W-1:0] fft_out_bin;
  wire fft_out_first;
  wire fft_out_last;
  wire [MCH_TAG_W-1:0] fft_out_tag;
  wire [FORK_N-1:0] fork_in_ready;
  wire [FORK_N-1:0] fork_valid;
  wire [FORK_N-1:0] fork_ready;
  wire [FORK_N*BEAT_W-1:0] fork_beat;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] fork_data[0:FORK_N-1];
  wire [MCH_BIN_W-1:0] fork_bin[0:FORK_N-1];
  wire fork_first[0:FORK_N-1];
  wire fork_last[0:FORK_N-1];
  wire [MCH_TAG_W-1:0] fork_tag[0:FORK_N-1];
  wire reo_in_ready;
  wire ioff_in_ready;
  wire chest_in_ready;
  wire track_in_ready;

  assign fft_out_ready = &fork_in_ready;
  assign fork_ready[FORK_REO] = reo_in_ready;
  assign fork_ready[FORK_IOFF] = ioff_in_ready;
  assign fork_ready[FORK_CHEST] = chest_in_ready;
  assign fork_ready[FORK_TRACK] = track_in_ready;

  // reorder and the pilot walk
  wire reo_head_valid;
  wire [MCH_TAG_W-1:0] reo_head_tag;
  wire track_walk_valid;
  wire [MCH_BIN_W-1:0] track_walk_bin;
  wire track_walk_pop;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] reo_walk_data;
  wire track_credit;
  wire reo_out_ready;
  wire reo_out_valid;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] reo_out_data;
  wire [MCH_BIN_W-1:0] reo_out_bin;
  wire reo_out_first;
  wire reo_out_last;
  wire [MCH_TAG_W-1:0] reo_out_tag;

  // integer offset
  wire ioff_g_valid;
  wire [MCH_CTX_W-1:0] ioff_g_ctx;
  wire [MCH_G_W-1:0] ioff_g;
  wire [MCH_FLAGS_W-1:0] ioff_g_flags;
  wire [MCH_GRID_W-1:0] chest_grid_rd_addr;
  wire chest_grid_rd_en;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] ioff_grid_rd_data;

  // channel estimator
  // the snapshot-done notice releases tracking and the reorder buffer, so go has no reader
  /* verilator lint_off UNUSEDSIGNAL */
  wire chest_go_valid;
  wire [MCH_CTX_W-1:0] chest_go_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chest_fine_valid;
  // The burst buffer takes the FULL window's record with the context of chest_res_*.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CTX_W-1:0] chest_fine_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_SHIFT_W-1:0] chest_fine_delta;
  wire chest_snap_valid;
  // the block base replaces the burst parity that the estimator still sends
  /* verilator lint_off UNUSEDSIGNAL */
  wire chest_snap_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chest_snap_odd;
  wire [MCH_LATTICE_W-1:0] chest_snap_idx;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_snap_data;
  wire [MCH_CHEST_BLOCK_W-1:0] chest_snap_base;
  wire chest_sdone_valid;
  wire [MCH_CTX_W-1:0] chest_sdone_ctx;
  wire [MCH_SYM_W-1:0] chest_sdone_sym;
  wire [MCH_CHEST_BLOCK_W-1:0] chest_sdone_base;
  wire chest_cy_ready;
  wire chest_out_valid;
  wire chest_out_ready;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_y;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_h;
  wire [MCH_CHAINS*MCH_NV_W-1:0] chest_out_nv;
  wire [MCH_CLASS_W-1:0] chest_out_class;
  wire [MCH_BIN_W-1:0] chest_out_bin;
  wire chest_out_first;
  wire chest_out_last;
  wire [MCH_TAG_W-1:0] chest_out_tag;
  wire [MCH_CHAINS-1:0] chest_out_mask;
  wire [MCH_CHEST_MOD_W-1:0] chest_out_mod;
  wire [MCH_CHEST_SCALE_W-1:0] chest_out_scale;
  wire chest_res_valid;
  wire [MCH_CTX_W-1:0] chest_res_ctx;
  wire [MCH_FINE_W-1:0] chest_res_fine;
  wire [MCH_CHAINS*MCH_NV_W-1:0] chest_res_nv;
  wire [MCH_FLAGS_W-1:0] chest_res_flags;

  // tracking
  wire track_nat_valid;
  wire track_nat_ready;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_nat_data;
  wire [MCH_BIN_W-1:0] track_nat_bin;
  wire track_nat_first;
  wire track_nat_last;
  wire [MCH_TAG_W-1:0] track_nat_tag;
  wire track_cy_ready;
  wire chest_cy_valid;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_cy_data;
  wire [MCH_BIN_W-1:0] chest_cy_bin;
  wire [MCH_CLASS_W-1:0] chest_cy_class;
  wire chest_cy_first;
  wire chest_cy_last;
  wire [MCH_TAG_W-1:0] chest_cy_tag;
  wire track_cy_valid;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_cy_data;
  wire [MCH_BIN_W-1:0] track_cy_bin;
  wire [MCH_CLASS_W-1:0] track_cy_class;
  wire track_cy_first;
  wire track_cy_last;
  wire [MCH_TAG_W-1:0] track_cy_tag;
  wire track_cor_valid;
  wire [MCH_CTX_W-1:0] track_cor_ctx;
  wire [MCH_SYM_W-1:0] track_cor_sym;
  wire [MCH_PHASE_W-1:0] track_cor_freq;
  wire [MCH_DELTA_W-1:0] track_cor_slip;
  wire track_res_valid;
  wire [MCH_CTX_W-1:0] track_res_ctx;
  wire [MCH_RPT_COUNT_W-1:0] track_res_slips;
  wire [MCH_RPT_COUNT_W-1:0] track_res_stuffs;

  // coarse detector, double correlator, fractional estimator
  wire cdet_met_valid;
  wire [MCH_TIME_W-1:0] cdet_met_time;
  wire [MCH_MET_W-1:0] cdet_met_metric;
  wire [3*MCH_CPLX_W-1:0] cdet_met_lags;
  wire dcor_hold_valid;
  wire [MCH_CTX_W-1:0] dcor_hold_ctx;
  wire dcor_dec_valid;
  wire [MCH_CTX_W-1:0] dcor_dec_ctx;
  wire dcor_dec_found;
  wire [MCH_TIME_W-1:0] dcor_dec_timing;
  wire [MCH_PEAK_W-1:0] dcor_dec_peak;
  wire [3*2*MCH_LAGACC_W-1:0] dcor_dec_lags;
  wire [MCH_FLAGS_W-1:0] dcor_dec_flags;
  wire [MCH_FCFG_W-1:0] dcor_dec_cfg;
  wire frac_dec_valid;
  wire [MCH_CTX_W-1:0] frac_dec_ctx;
  wire [MCH_STATUS_W-1:0] frac_dec_status;
  wire [MCH_TIME_W-1:0] frac_dec_timing;
  wire [MCH_PEAK_W-1:0] frac_dec_peak;
  wire [MCH_FRAC_W-1:0] frac_dec_frac;
  wire [MCH_FLAGS_W-1:0] frac_dec_flags;

  // tables
  wire ioff_v_set;
  wire [MCH_TBL_V_AW-1:0] ioff_v_addr;
  wire [MCH_V_W-1:0] ctrl_v_data;
  wire chest_x1_set;
  wire [MCH_TBL_X1_AW-1:0] chest_x1_addr;
  wire [MCH_QPSK_W-1:0] ctrl_x1_data;
  wire chest_x2_set;
  wire [MCH_TBL_X2_AW-1:0] chest_x2_addr;
  wire [MCH_TBL_X2_DW-1:0] ctrl_x2_data;
  wire chest_pn_set;
  wire [MCH_TBL_PN_AW-1:0] chest_pn_addr;
  wire [MCH_TBL_PN_DW-1:0] ctrl_chest_pn_data;
  wire track_pn_set;
  wire [MCH_TBL_PN_AW-1:0] track_pn_addr;
  wire [MCH_TBL_PN_DW-1:0] ctrl_track_pn_data;
  wire track_pat_set;
  wire [MCH_TBL_PAT_AW-1:0] track_pat_addr;
  wire [MCH_PAT_W-1:0] ctrl_pat_data;
  wire chest_pat_set;
  wire [MCH_TBL_PAT_AW-1:0] chest_pat_addr;
  wire [MCH_PAT_W-1:0] ctrl_chest_pat_data;

  // BEGIN ctrl
  // the burst buffer's backlog feeds BUF_PEAK
  wire [MCH_BUF_AW:0] bbuf_backlog;

  mch_ctrl #(
      .SYNC_ONLY(SYNC_ONLY)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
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
      .irq(irq),
      .ctrl_now_valid(cond_out_valid),
      .ctrl_now(cond_out_time),
      .ctrl_buf_backlog(bbuf_backlog),
      .ctrl_chain_en(ctrl_chain_en),
      .ctrl_cond_cfg(ctrl_cond_cfg),
      .ctrl_cond_stat(cond_stat),
      .ctrl_tvalid_err(cond_tvalid_err),
      .ctrl_time_err(cond_time_err),
      .ctrl_hold(ctrl_hold),
      .ctrl_preset_valid(ctrl_preset_valid),
      .ctrl_preset_gain(ctrl_preset_gain),
      .ctrl_dc_snap_valid(ctrl_dc_snap_valid),
      .ctrl_dc_snap_time(ctrl_dc_snap_time),
      .ctrl_dc_snap_old(ctrl_dc_snap_old),
      .ctrl_dc_close(ctrl_dc_close),
      .ctrl_dc_hold(ctrl_dc_hold),
      .ctrl_arm_valid(ctrl_arm_valid),
      .ctrl_arm_ctx(ctrl_arm_ctx),
      .ctrl_arm_open(ctrl_arm_open),
      .ctrl_arm_late(ctrl_arm_late),
      .ctrl_arm_lead(ctrl_arm_lead),
      .ctrl_abort_valid(ctrl_abort_valid),
      .ctrl_abort_ctx(ctrl_abort_ctx),
      .ctrl_cross_valid(dcor_hold_valid),
      .ctrl_cross_ctx(dcor_hold_ctx),
      .ctrl_dec_valid(frac_dec_valid),
      .ctrl_dec_ctx(frac_dec_ctx),
      .ctrl_dec_status(frac_dec_status),
      .ctrl_dec_timing(frac_dec_timing),
      .ctrl_dec_peak(frac_dec_peak),
      .ctrl_dec_frac(frac_dec_frac),
      .ctrl_dec_flags(frac_dec_flags),
      .ctrl_job_valid(ctrl_job_valid),
      .ctrl_job_ready(ctrl_job_ready),
      .ctrl_job_ctx(ctrl_job_ctx),
      .ctrl_job_start(ctrl_job_start),
      .ctrl_job_nlog2(ctrl_job_nlog2),
      .ctrl_job_cp(ctrl_job_cp),
      .ctrl_job_ndata(ctrl_job_ndata),
      .ctrl_job_chains(ctrl_job_chains),
      .ctrl_job_wstart(ctrl_job_wstart),
      .ctrl_job_doppler(ctrl_job_doppler),
      .ctrl_job_ramp(ctrl_job_ramp),
      .ctrl_job_frac(ctrl_job_frac),
      .ctrl_rdone_valid(bbuf_done_valid),
      .ctrl_rdone_ctx(bbuf_done_ctx),
      .ctrl_rdone_nsym(bbuf_done_nsym),
      .ctrl_rdone_status(bbuf_done_status),
      .ctrl_rdone_flags(bbuf_done_flags),
      .ctrl_g_valid(ioff_g_valid),
      .ctrl_g_ctx(ioff_g_ctx),
      .ctrl_g(ioff_g),
      .ctrl_g_flags(ioff_g_flags),
      .ctrl_chres_valid(chest_res_valid),
      .ctrl_chres_ctx(chest_res_ctx),
      .ctrl_chres_fine(chest_res_fine),
      .ctrl_chres_nv(chest_res_nv),
      .ctrl_chres_flags(chest_res_flags),
      .ctrl_trres_valid(track_res_valid),
      .ctrl_trres_ctx(track_res_ctx),
      .ctrl_trres_slips(track_res_slips),
      .ctrl_trres_stuffs(track_res_stuffs),
      .ctrl_odone_valid(core_done_valid),
      .ctrl_odone_ctx(core_done_ctx),
      .ctrl_odone_nsym(core_done_nsym),
      .ctrl_rec_req(rec_req),
      .ctrl_rec_ctx(rec_ctx),
      .ctrl_rec_grant(rec_grant),
      .ctrl_rec_valid(rec_valid),
      .ctrl_rec_data(rec_data),
      .ctrl_v_set(ioff_v_set),
      .ctrl_v_addr(ioff_v_addr),
      .ctrl_v_data(ctrl_v_data),
      .ctrl_x1_set(chest_x1_set),
      .ctrl_x1_addr(chest_x1_addr),
      .ctrl_x1_data(ctrl_x1_data),
      .ctrl_x2_set(chest_x2_set),
      .ctrl_x2_addr(chest_x2_addr),
      .ctrl_x2_data(ctrl_x2_data),
      .ctrl_pn0_set(chest_pn_set),
      .ctrl_pn0_addr(chest_pn_addr),
      .ctrl_pn0_data(ctrl_chest_pn_data),
      .ctrl_pn1_set(track_pn_set),
      .ctrl_pn1_addr(track_pn_addr),
      .ctrl_pn1_data(ctrl_track_pn_data),
      .ctrl_pat_set(track_pat_set),
      .ctrl_pat_addr(track_pat_addr),
      .ctrl_pat_data(ctrl_pat_data),
      .ctrl_pat1_set(chest_pat_set),
      .ctrl_pat1_addr(chest_pat_addr),
      .ctrl_pat1_data(ctrl_chest_pat_data)
  );
  // END ctrl

  // BEGIN acq-front
  mch_cond u_cond (
      .clk(clk),
      .rst_n(rst_n),
      .cond_adc_data(s_adc_tdata),
      .cond_adc_valid(s_adc_tvalid),
      .cond_adc_time(sample_time),
      .cond_chain_en(ctrl_chain_en),
      .cond_cfg(ctrl_cond_cfg),
      .cond_hold(ctrl_hold),
      .cond_preset_valid(ctrl_preset_valid),
      .cond_preset_gain(ctrl_preset_gain),
      .cond_dc_snap_valid(ctrl_dc_snap_valid),
      .cond_dc_snap_time(ctrl_dc_snap_time),
      .cond_dc_snap_old(ctrl_dc_snap_old),
      .cond_dc_close(ctrl_dc_close),
      .cond_dc_hold(ctrl_dc_hold),
      .cond_agc_gain(agc_gain),
      .cond_out_valid(cond_out_valid),
      .cond_out_time(cond_out_time),
      .cond_out_data(cond_out_data),
      .cond_out_blank(cond_out_blank),
      .cond_out_raw(cond_out_raw),
      .cond_out_offset(cond_out_offset),
      .cond_tvalid_err(cond_tvalid_err),
      .cond_time_err(cond_time_err),
      .cond_stat(cond_stat)
  );

  assign agc_hold = ctrl_hold;

  // the FULL window's correction record: the end of the channel pass, zero without a shift
  wire [MCH_SHIFT_W-1:0] fine_rec_delta = chest_fine_valid ? chest_fine_delta : {MCH_SHIFT_W{1'b0}};

  mch_bbuf u_bbuf (
      .clk(clk),
      .rst_n(rst_n),
      .bbuf_wr_valid(cond_out_valid),
      .bbuf_wr_time(cond_out_time),
      .bbuf_wr_data(cond_out_data),
      .bbuf_wr_blank(cond_out_blank),
      .bbuf_job_valid(ctrl_job_valid),
      .bbuf_job_ready(ctrl_job_ready),
      .bbuf_job_ctx(ctrl_job_ctx),
      .bbuf_job_start(ctrl_job_start),
      .bbuf_job_nlog2(ctrl_job_nlog2),
      .bbuf_job_cp(ctrl_job_cp),
      .bbuf_job_ndata(ctrl_job_ndata),
      .bbuf_job_chains(ctrl_job_chains),
      .bbuf_job_wstart(ctrl_job_wstart),
      .bbuf_fine_valid(chest_res_valid),
      .bbuf_fine_ctx(chest_res_ctx),
      .bbuf_fine_delta(fine_rec_delta),
      .bbuf_cor_valid(track_cor_valid),
      .bbuf_cor_ctx(track_cor_ctx),
      .bbuf_cor_sym(track_cor_sym),
      .bbuf_cor_freq(track_cor_freq),
      .bbuf_cor_slip(track_cor_slip),
      .bbuf_abort_valid(ctrl_abort_valid),
      .bbuf_abort_ctx(ctrl_abort_ctx),
      .bbuf_rd_valid(bbuf_rd_valid),
      .bbuf_rd_ready(bbuf_rd_ready),
      .bbuf_rd_data(bbuf_rd_data),
      .bbuf_rd_rel(bbuf_rd_rel),
      .bbuf_rd_first(bbuf_rd_first),
      .bbuf_rd_last(bbuf_rd_last),
      .bbuf_rd_tag(bbuf_rd_tag),
      .bbuf_rd_freq(bbuf_rd_freq),
      .bbuf_done_valid(bbuf_done_valid),
      .bbuf_done_ctx(bbuf_done_ctx),
      .bbuf_done_nsym(bbuf_done_nsym),
      .bbuf_done_status(bbuf_done_status),
      .bbuf_done_flags(bbuf_done_flags),
      .bbuf_backlog(bbuf_backlog)
  );

  mch_skid #(
      .WIDTH(MCH_PHASE_W + MCH_CHAINS * MCH_SAMPLE_W + MCH_REL_W + 2 + MCH_TAG_W)
  ) u_read_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(bbuf_rd_valid),
      .skid_in_ready(bbuf_rd_ready),
      .skid_in_data({
        bbuf_rd_freq, bbuf_rd_tag, bbuf_rd_first, bbuf_rd_last, bbuf_rd_rel, bbuf_rd_data
      }),
      .skid_out_valid(derot_in_valid),
      .skid_out_ready(derot_in_ready),
      .skid_out_data({
        derot_in_freq, derot_in_tag, derot_in_first, derot_in_last, derot_in_rel, derot_in_data
      })
  );

  // the derotator takes its burst fields from the reader's job handshake
  wire derot_job_valid = ctrl_job_valid & ctrl_job_ready;

  mch_derot u_derot (
      .clk(clk),
      .rst_n(rst_n),
      .derot_in_valid(derot_in_valid),
      .derot_in_ready(derot_in_ready),
      .derot_in_data(derot_in_data),
      .derot_in_rel(derot_in_rel),
      .derot_in_first(derot_in_first),
      .derot_in_last(derot_in_last),
      .derot_in_tag(derot_in_tag),
      .derot_in_freq(derot_in_freq),
      .derot_job_valid(derot_job_valid),
      .derot_job_ctx(ctrl_job_ctx),
      .derot_job_doppler(ctrl_job_doppler),
      .derot_job_ramp(ctrl_job_ramp),
      .derot_job_nlog2(ctrl_job_nlog2),
      .derot_job_frac(ctrl_job_frac),
      .derot_out_valid(derot_out_valid),
      .derot_out_ready(derot_out_ready),
      .derot_out_data(derot_out_data),
      .derot_out_first(derot_out_first),
      .derot_out_last(derot_out_last),
      .derot_out_tag(derot_out_tag)
  );
  // END acq-front

  // BEGIN acq-sync
  wire cdet_met_first;

  mch_cdet u_cdet (
      .clk(clk),
      .rst_n(rst_n),
      .cdet_in_valid(cond_out_valid),
      .cdet_in_time(cond_out_time),
      .cdet_in_data(cond_out_raw),
      .cdet_in_offset(cond_out_offset),
      .cdet_arm_valid(ctrl_arm_valid),
      .cdet_arm_ctx(ctrl_arm_ctx),
      .cdet_arm_open(ctrl_arm_open),
      .cdet_rec_req(cdet_rec_req),
      .cdet_rec_ctx(cdet_rec_ctx),
      .cdet_rec_grant(cdet_rec_grant),
      .cdet_rec_valid(cdet_rec_valid),
      .cdet_rec_data(rec_data),
      .cdet_met_valid(cdet_met_valid),
      .cdet_met_time(cdet_met_time),
      .cdet_met_first(cdet_met_first),
      .cdet_met_metric(cdet_met_metric),
      .cdet_met_lags(cdet_met_lags)
  );

  mch_dcor u_dcor (
      .clk(clk),
      .rst_n(rst_n),
      .dcor_met_valid(cdet_met_valid),
      .dcor_met_time(cdet_met_time),
      .dcor_met_first(cdet_met_first),
      .dcor_met_metric(cdet_met_metric),
      .dcor_met_lags(cdet_met_lags),
      .dcor_arm_valid(ctrl_arm_valid),
      .dcor_arm_ctx(ctrl_arm_ctx),
      .dcor_arm_open(ctrl_arm_open),
      .dcor_arm_late(ctrl_arm_late),
      .dcor_arm_lead(ctrl_arm_lead),
      .dcor_abort_valid(ctrl_abort_valid),
      .dcor_abort_ctx(ctrl_abort_ctx),
      .dcor_rec_req(dcor_rec_req),
      .dcor_rec_ctx(dcor_rec_ctx),
      .dcor_rec_grant(dcor_rec_grant),
      .dcor_rec_valid(dcor_rec_valid),
      .dcor_rec_data(rec_data),
      .dcor_hold_valid(dcor_hold_valid),
      .dcor_hold_ctx(dcor_hold_ctx),
      .dcor_dec_valid(dcor_dec_valid),
      .dcor_dec_ctx(dcor_dec_ctx),
      .dcor_dec_found(dcor_dec_found),
      .dcor_dec_timing(dcor_dec_timing),
      .dcor_dec_peak(dcor_dec_peak),
      .dcor_dec_lags(dcor_dec_lags),
      .dcor_dec_flags(dcor_dec_flags),
      .dcor_dec_cfg(dcor_dec_cfg)
  );

  mch_frac u_frac (
      .clk(clk),
      .rst_n(rst_n),
      .frac_in_valid(dcor_dec_valid),
      .frac_in_ctx(dcor_dec_ctx),
      .frac_in_found(dcor_dec_found),
      .frac_in_timing(dcor_dec_timing),
      .frac_in_peak(dcor_dec_peak),
      .frac_in_lags(dcor_dec_lags),
      .frac_in_flags(dcor_dec_flags),
      .frac_in_cfg(dcor_dec_cfg),
      .frac_dec_valid(frac_dec_valid),
      .frac_dec_ctx(frac_dec_ctx),
      .frac_dec_status(frac_dec_status),
      .frac_dec_timing(frac_dec_timing),
      .frac_dec_peak(frac_dec_peak),
      .frac_dec_frac(frac_dec_frac),
      .frac_dec_flags(frac_dec_flags)
  );
  // END acq-sync

  // BEGIN fft
  mch_skid #(
      .WIDTH(MCH_CHAINS * MCH_CPLX_W + 2 + MCH_TAG_W)
  ) u_fft_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(derot_out_valid),
      .skid_in_ready(derot_out_ready),
      .skid_in_data({derot_out_tag, derot_out_first, derot_out_last, derot_out_data}),
      .skid_out_valid(fft_in_valid),
      .skid_out_ready(fft_in_ready),
      .skid_out_data({fft_in_tag, fft_in_first, fft_in_last, fft_in_data})
  );

  mch_fft u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_ready(fft_in_ready),
      .fft_in_data(fft_in_data),
      .fft_in_first(fft_in_first),
      .fft_in_last(fft_in_last),
      .fft_in_tag(fft_in_tag),
      .fft_out_valid(fft_out_valid),
      .fft_out_ready(fft_out_ready),
      .fft_out_data(fft_out_data),
      .fft_out_bin(fft_out_bin),
      .fft_out_first(fft_out_first),
      .fft_out_last(fft_out_last),
      .fft_out_tag(fft_out_tag)
  );

  // the beat leaves the FFT when every consumer's stage has room
  genvar f;
  generate
    for (f = 0; f < FORK_N; f = f + 1) begin : g_fork
      mch_skid #(
          .WIDTH(BEAT_W)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_n),
          .skid_in_valid(fft_out_valid & fft_out_ready),
          .skid_in_ready(fork_in_ready[f]),
          .skid_in_data({fft_out_tag, fft_out_first, fft_out_last, fft_out_bin, fft_out_data}),
          .skid_out_valid(fork_valid[f]),
          .skid_out_ready(fork_ready[f]),
          .skid_out_data(fork_beat[f*BEAT_W+:BEAT_W])
      );

      assign {fork_tag[f], fork_first[f], fork_last[f], fork_bin[f], fork_data[f]} =
          fork_beat[f*BEAT_W+:BEAT_W];
    end
  endgenerate

  mch_reorder u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .reo_in_take(fork_valid[FORK_REO] & reo_in_ready),
      .reo_in_ready(reo_in_ready),
      .reo_in_data(fork_data[FORK_REO]),
      .reo_in_bin(fork_bin[FORK_REO]),
      .reo_in_first(fork_first[FORK_REO]),
      .reo_in_last(fork_last[FORK_REO]),
      .reo_in_tag(fork_tag[FORK_REO]),
      .reo_g_valid(ioff_g_valid),
      .reo_g_ctx(ioff_g_ctx),
      .reo_g(ioff_g),
      .reo_head_valid(reo_head_valid),
      .reo_head_tag(reo_head_tag),
      .reo_walk_valid(track_walk_valid),
      .reo_walk_bin(track_walk_bin),
      .reo_walk_pop(track_walk_pop),
      .reo_walk_data(reo_walk_data),
      .reo_credit(track_credit),
      .reo_out_valid(reo_out_valid),
      .reo_out_ready(reo_out_ready),
      .reo_out_data(reo_out_data),
      .reo_out_bin(reo_out_bin),
      .reo_out_first(reo_out_first),
      .reo_out_last(reo_out_last),
      .reo_out_tag(reo_out_tag)
  );
  // END fft

  mch_skid #(
      .WIDTH(BEAT_W)
  ) u_nat_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(reo_out_valid),
      .skid_in_ready(reo_out_ready),
      .skid_in_data({reo_out_tag, reo_out_first, reo_out_last, reo_out_bin, reo_out_data}),
      .skid_out_valid(track_nat_valid),
      .skid_out_ready(track_nat_ready),
      .skid_out_data({
        track_nat_tag, track_nat_first, track_nat_last, track_nat_bin, track_nat_data
      })
  );

  // BEGIN demod-est
  wire chest_grid_release;

  mch_ioff u_ioff (
      .clk(clk),
      .rst_n(rst_n),
      .ioff_in_take(fork_valid[FORK_IOFF] & ioff_in_ready),
      .ioff_in_ready(ioff_in_ready),
      .ioff_in_data(fork_data[FORK_IOFF]),
      .ioff_in_bin(fork_bin[FORK_IOFF]),
      .ioff_in_first(fork_first[FORK_IOFF]),
      .ioff_in_last(fork_last[FORK_IOFF]),
      .ioff_in_tag(fork_tag[FORK_IOFF]),
      .ioff_v_set(ioff_v_set),
      .ioff_v_addr(ioff_v_addr),
      .ioff_v_data(ctrl_v_data),
      .ioff_rec_req(ioff_rec_req),
      .ioff_rec_ctx(ioff_rec_ctx),
      .ioff_rec_grant(ioff_rec_grant),
      .ioff_rec_valid(ioff_rec_valid),
      .ioff_rec_data(rec_data),
      .ioff_grid_rd_en(chest_grid_rd_en),
      .ioff_grid_rd_addr(chest_grid_rd_addr),
      .ioff_grid_rd_data(ioff_grid_rd_data),
      .ioff_grid_release(chest_grid_release),
      .ioff_g_valid(ioff_g_valid),
      .ioff_g_ctx(ioff_g_ctx),
      .ioff_g(ioff_g),
      .ioff_g_flags(ioff_g_flags)
  );

  mch_chest u_chest (
      .clk(clk),
      .rst_n(rst_n),
      .chest_in_take(fork_valid[FORK_CHEST] & chest_in_ready),
      .chest_in_ready(chest_in_ready),
      .chest_in_data(fork_data[FORK_CHEST]),
      .chest_in_bin(fork_bin[FORK_CHEST]),
      .chest_in_first(fork_first[FORK_CHEST]),
      .chest_in_last(fork_last[FORK_CHEST]),
      .chest_in_tag(fork_tag[FORK_CHEST]),
      .chest_g_valid(ioff_g_valid),
      .chest_g_ctx(ioff_g_ctx),
      .chest_g(ioff_g),
      .chest_grid_rd_en(chest_grid_rd_en),
      .chest_grid_rd_addr(chest_grid_rd_addr),
      .chest_grid_rd_data(ioff_grid_rd_data),
      .chest_grid_release(chest_grid_release),
      .chest_x1_set(chest_x1_set),
      .chest_x1_addr(chest_x1_addr),
      .chest_x1_data(ctrl_x1_data),
      .chest_x2_set(chest_x2_set),
      .chest_x2_addr(chest_x2_addr),
      .chest_x2_data(ctrl_x2_data),
      .chest_pn_set(chest_pn_set),
      .chest_pn_addr(chest_pn_addr),
      .chest_pn_data(ctrl_chest_pn_data),
      .chest_pat_set(chest_pat_set),
      .chest_pat_addr(chest_pat_addr),
      .chest_pat_data(ctrl_chest_pat_data),
      .chest_rec_req(chest_rec_req),
      .chest_rec_ctx(chest_rec_ctx),
      .chest_rec_grant(chest_rec_grant),
      .chest_rec_valid(chest_rec_valid),
      .chest_rec_data(rec_data),
      .chest_go_valid(chest_go_valid),
      .chest_go_ctx(chest_go_ctx),
      .chest_fine_valid(chest_fine_valid),
      .chest_fine_ctx(chest_fine_ctx),
      .chest_fine_delta(chest_fine_delta),
      .chest_snap_valid(chest_snap_valid),
      .chest_snap_bank(chest_snap_bank),
      .chest_snap_odd(chest_snap_odd),
      .chest_snap_idx(chest_snap_idx),
      .chest_snap_data(chest_snap_data),
      .chest_snap_base(chest_snap_base),
      .chest_sdone_valid(chest_sdone_valid),
      .chest_sdone_ctx(chest_sdone_ctx),
      .chest_sdone_sym(chest_sdone_sym),
      .chest_sdone_base(chest_sdone_base),
      .chest_cy_valid(chest_cy_valid),
      .chest_cy_ready(chest_cy_ready),
      .chest_cy_data(chest_cy_data),
      .chest_cy_bin(chest_cy_bin),
      .chest_cy_class(chest_cy_class),
      .chest_cy_first(chest_cy_first),
      .chest_cy_last(chest_cy_last),
      .chest_cy_tag(chest_cy_tag),
      .chest_out_valid(chest_out_valid),
      .chest_out_ready(chest_out_ready),
      .chest_out_y(chest_out_y),
      .chest_out_h(chest_out_h),
      .chest_out_nv(chest_out_nv),
      .chest_out_class(chest_out_class),
      .chest_out_bin(chest_out_bin),
      .chest_out_first(chest_out_first),
      .chest_out_last(chest_out_last),
      .chest_out_tag(chest_out_tag),
      .chest_out_mask(chest_out_mask),
      .chest_out_mod(chest_out_mod),
      .chest_out_scale(chest_out_scale),
      .chest_res_valid(chest_res_valid),
      .chest_res_ctx(chest_res_ctx),
      .chest_res_fine(chest_res_fine),
      .chest_res_nv(chest_res_nv),
      .chest_res_flags(chest_res_flags)
  );
  // END demod-est

  localparam integer OUT_W = 2 * MCH_CHAINS * MCH_CPLX_W + MCH_CHAINS * MCH_NV_W + MCH_CLASS_W +
      MCH_BIN_W + 2 + MCH_TAG_W + MCH_CHAINS + MCH_CHEST_MOD_W + MCH_CHEST_SCALE_W;

  mch_skid #(
      .WIDTH(OUT_W)
  ) u_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(chest_out_valid),
      .skid_in_ready(chest_out_ready),
      .skid_in_data({
        chest_out_scale,
        chest_out_mod,
        chest_out_mask,
        chest_out_tag,
        chest_out_first,
        chest_out_last,
        chest_out_bin,
        chest_out_class,
        chest_out_nv,
        chest_out_h,
        chest_out_y
      }),
      .skid_out_valid(core_out_valid),
      .skid_out_ready(core_out_ready),
      .skid_out_data({
        core_out_scale,
        core_out_mod,
        core_out_mask,
        core_out_tag,
        core_out_first,
        core_out_last,
        core_out_bin,
        core_out_class,
        core_out_nv,
        core_out_h,
        core_out_y
      })
  );

  mch_skid #(
      .WIDTH(BEAT_W + MCH_CLASS_W)
  ) u_cy_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(track_cy_valid),
      .skid_in_ready(track_cy_ready),
      .skid_in_data({
        track_cy_tag, track_cy_first, track_cy_last, track_cy_class, track_cy_bin, track_cy_data
      }),
      .skid_out_valid(chest_cy_valid),
      .skid_out_ready(chest_cy_ready),
      .skid_out_data({
        chest_cy_tag, chest_cy_first, chest_cy_last, chest_cy_class, chest_cy_bin, chest_cy_data
      })
  );

  // BEGIN demod-track
  mch_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .track_in_take(fork_valid[FORK_TRACK] & track_in_ready),
      .track_in_ready(track_in_ready),
      .track_in_first(fork_first[FORK_TRACK]),
      .track_in_last(fork_last[FORK_TRACK]),
      .track_in_tag(fork_tag[FORK_TRACK]),
      .track_nat_valid(track_nat_valid),
      .track_nat_ready(track_nat_ready),
      .track_nat_data(track_nat_data),
      .track_nat_bin(track_nat_bin),
      .track_nat_first(track_nat_first),
      .track_nat_last(track_nat_last),
      .track_nat_tag(track_nat_tag),
      .track_head_valid(reo_head_valid),
      .track_head_tag(reo_head_tag),
      .track_walk_valid(track_walk_valid),
      .track_walk_bin(track_walk_bin),
      .track_walk_pop(track_walk_pop),
      .track_walk_data(reo_walk_data),
      .track_credit(track_credit),
      .track_sdone_valid(chest_sdone_valid),
      .track_sdone_ctx(chest_sdone_ctx),
      .track_sdone_sym(chest_sdone_sym),
      .track_sdone_base(chest_sdone_base),
      .track_g_valid(ioff_g_valid),
      .track_g_ctx(ioff_g_ctx),
      .track_g(ioff_g),
      .track_pn_set(track_pn_set),
      .track_pn_addr(track_pn_addr),
      .track_pn_data(ctrl_track_pn_data),
      .track_pat_set(track_pat_set),
      .track_pat_addr(track_pat_addr),
      .track_pat_data(ctrl_pat_data),
      .track_snap_valid(chest_snap_valid),
      .track_snap_base(chest_snap_base),
      .track_snap_odd(chest_snap_odd),
      .track_snap_idx(chest_snap_idx),
      .track_snap_data(chest_snap_data),
      .track_rec_req(track_rec_req),
      .track_rec_ctx(track_rec_ctx),
      .track_rec_grant(track_rec_grant),
      .track_rec_valid(track_rec_valid),
      .track_rec_data(rec_data),
      .track_cy_valid(track_cy_valid),
      .track_cy_ready(track_cy_ready),
      .track_cy_data(track_cy_data),
      .track_cy_bin(track_cy_bin),
      .track_cy_class(track_cy_class),
      .track_cy_first(track_cy_first),
      .track_cy_last(track_cy_last),
      .track_cy_tag(track_cy_tag),
      .track_cor_valid(track_cor_valid),
      .track_cor_ctx(track_cor_ctx),
      .track_cor_sym(track_cor_sym),
      .track_cor_freq(track_cor_freq),
      .track_cor_slip(track_cor_slip),
      .track_res_valid(track_res_valid),
      .track_res_ctx(track_res_ctx),
      .track_res_slips(track_res_slips),
      .track_res_stuffs(track_res_stuffs)
  );
  // END demod-track

endmodule
