// Burst controller: register file, table sets, descriptor queue, context slots and reports.
// Each descriptor takes a context slot when it leaves the queue, is checked and armed as the only
// open window, is bound at detection and handed to the burst buffer as a read job, and frees its
// slot when its report, sent strictly in descriptor order, is accepted. The slots' records live in
// the record store, which the units, the job load and the report build read through one port.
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
    ctrl_buf_backlog,
    ctrl_chain_en,
    ctrl_cond_cfg,
    ctrl_cond_stat,
    ctrl_tvalid_err,
    ctrl_time_err,
    ctrl_hold,
    ctrl_preset_valid,
    ctrl_preset_gain,
    ctrl_dc_snap_valid,
    ctrl_dc_snap_time,
    ctrl_dc_snap_old,
    ctrl_dc_close,
    ctrl_dc_hold,
    ctrl_arm_valid,
    ctrl_arm_ctx,
    ctrl_arm_open,
    ctrl_arm_late,
    ctrl_arm_lead,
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
    ctrl_job_nlog2,
    ctrl_job_cp,
    ctrl_job_ndata,
    ctrl_job_chains,
    ctrl_job_wstart,
    ctrl_job_doppler,
    ctrl_job_ramp,
    ctrl_job_frac,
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
    ctrl_rec_req,
    ctrl_rec_ctx,
    ctrl_rec_grant,
    ctrl_rec_valid,
    ctrl_rec_data,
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
    ctrl_pat_data,
    ctrl_pat1_set,
    ctrl_pat1_addr,
    ctrl_pat1_data
);

  parameter SYNC_ONLY = 0;

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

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
  input wire [MCH_BUF_AW:0] ctrl_buf_backlog;
  output wire [MCH_CHAINS-1:0] ctrl_chain_en;
  output wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] ctrl_cond_cfg;
  input wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] ctrl_cond_stat;
  input wire [MCH_CHAINS-1:0] ctrl_tvalid_err;
  input wire ctrl_time_err;
  output wire [MCH_CHAINS-1:0] ctrl_hold;
  output wire [MCH_CHAINS-1:0] ctrl_preset_valid;
  output wire [MCH_GAIN_W-1:0] ctrl_preset_gain;
  output wire ctrl_dc_snap_valid;
  output wire [MCH_TIME_W-1:0] ctrl_dc_snap_time;
  output wire ctrl_dc_snap_old;
  output wire ctrl_dc_close;
  output wire ctrl_dc_hold;
  output wire ctrl_arm_valid;
  output wire [MCH_CTX_W-1:0] ctrl_arm_ctx;
  output wire [MCH_TIME_W-1:0] ctrl_arm_open;
  output wire ctrl_arm_late;
  output wire [MCH_ARM_LEAD_W-1:0] ctrl_arm_lead;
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
  output wire [MCH_NLOG2_W-1:0] ctrl_job_nlog2;
  output wire [MCH_CP_W-1:0] ctrl_job_cp;
  output wire [MCH_SYM_W-1:0] ctrl_job_ndata;
  output wire [MCH_CHAINS-1:0] ctrl_job_chains;
  output wire [MCH_TIME_W-1:0] ctrl_job_wstart;
  output wire [31:0] ctrl_job_doppler;
  output wire [MCH_RAMP_W-1:0] ctrl_job_ramp;
  output wire [MCH_FRAC_W-1:0] ctrl_job_frac;
  input wire ctrl_rdone_valid;
  input wire [MCH_CTX_W-1:0] ctrl_rdone_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  // The report counts the symbols delivered at the output, not those read.
  input wire [MCH_SYM_W-1:0] ctrl_rdone_nsym;
  /* verilator lint_on UNUSEDSIGNAL */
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
  input wire [MCH_RECP_UNITS-1:0] ctrl_rec_req;
  input wire [MCH_RECP_UNITS*MCH_CTX_W-1:0] ctrl_rec_ctx;
  output wire [MCH_RECP_UNITS-1:0] ctrl_rec_grant;
  output wire [MCH_RECP_UNITS-1:0] ctrl_rec_valid;
  output wire [MCH_CTX_REC_W-1:0] ctrl_rec_data;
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
  input wire ctrl_pat1_set;
  input wire [MCH_TBL_PAT_AW-1:0] ctrl_pat1_addr;
  output wire [MCH_PAT_W-1:0] ctrl_pat1_data;

  localparam [MCH_ABORT_GUARD_W-1:0] ABORT_GUARD = MCH_ABORT_GUARD[MCH_ABORT_GUARD_W-1:0];

  integer k;

  // register file
  reg [MCH_BUF_PEAK_SLOTS_W-1:0] slots_used_q;
  wire [31:0] regs_ctrl;
  wire [MCH_SHD_W-1:0] regs_shd;
  wire [31:0] regs_status;
  wire [MCH_TSET_NUM-1:0] tset_busy;
  wire regs_abort_window;
  wire regs_abort_burst;
  wire tw_valid;
  wire tw_set;
  wire [MCH_TBL_SEL_W-1:0] tw_sel;
  wire [MCH_TBL_IDX_W-1:0] tw_index;
  wire [31:0] tw_data;
  wire tr_valid;
  wire tr_set;
  wire [MCH_TBL_SEL_W-1:0] tr_sel;
  wire [MCH_TBL_IDX_W-1:0] tr_index;
  wire [31:0] tr_data;
  wire rpt_accept;

  mch_ctrl_regs #(
      .SYNC_ONLY(SYNC_ONLY)
  ) u_regs (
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
      .regs_ctrl(regs_ctrl),
      .regs_cond_cfg(ctrl_cond_cfg),
      .regs_cond_stat(ctrl_cond_stat),
      .regs_shd(regs_shd),
      .regs_status(regs_status),
      .regs_tset_busy(tset_busy),
      .regs_buf_backlog(ctrl_buf_backlog),
      .regs_slots_used(slots_used_q),
      .regs_rpt_event(rpt_accept),
      .regs_rpt_status(m_rpt_tdata[MCH_RPT_STATUS_LSB+:MCH_STATUS_W]),
      .regs_tvalid_err(ctrl_tvalid_err),
      .regs_time_err(ctrl_time_err),
      .regs_irq(irq),
      .regs_abort_window(regs_abort_window),
      .regs_abort_burst(regs_abort_burst),
      .regs_tw_valid(tw_valid),
      .regs_tw_set(tw_set),
      .regs_tw_sel(tw_sel),
      .regs_tw_index(tw_index),
      .regs_tw_data(tw_data),
      .regs_tr_valid(tr_valid),
      .regs_tr_set(tr_set),
      .regs_tr_sel(tr_sel),
      .regs_tr_index(tr_index),
      .regs_tr_data(tr_data)
  );

  assign ctrl_chain_en = regs_ctrl[MCH_CTRL_CHAIN_EN_LSB+:MCH_CHAINS];

  // table sets
  mch_ctrl_tables u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr_valid(tw_valid),
      .tbl_wr_set(tw_set),
      .tbl_wr_sel(tw_sel),
      .tbl_wr_index(tw_index),
      .tbl_wr_data(tw_data),
      .tbl_rd_valid(tr_valid),
      .tbl_rd_set(tr_set),
      .tbl_rd_sel(tr_sel),
      .tbl_rd_index(tr_index),
      .tbl_rd_data(tr_data),
      .tbl_v_set(ctrl_v_set),
      .tbl_v_addr(ctrl_v_addr),
      .tbl_v_data(ctrl_v_data),
      .tbl_x1_set(ctrl_x1_set),
      .tbl_x1_addr(ctrl_x1_addr),
      .tbl_x1_data(ctrl_x1_data),
      .tbl_x2_set(ctrl_x2_set),
      .tbl_x2_addr(ctrl_x2_addr),
      .tbl_x2_data(ctrl_x2_data),
      .tbl_pn0_set(ctrl_pn0_set),
      .tbl_pn0_addr(ctrl_pn0_addr),
      .tbl_pn0_data(ctrl_pn0_data),
      .tbl_pn1_set(ctrl_pn1_set),
      .tbl_pn1_addr(ctrl_pn1_addr),
      .tbl_pn1_data(ctrl_pn1_data),
      .tbl_pat_set(ctrl_pat_set),
      .tbl_pat_addr(ctrl_pat_addr),
      .tbl_pat_data(ctrl_pat_data),
      .tbl_pat1_set(ctrl_pat1_set),
      .tbl_pat1_addr(ctrl_pat1_addr),
      .tbl_pat1_data(ctrl_pat1_data)
  );

  // descriptor queue
  wire capture;
  wire descq_empty;
  wire descq_full;
  wire [MCH_DESCQ_AW:0] descq_level;
  wire [MCH_DESC_W-1:0] descq_head;

  assign s_desc_tready = rst_n & ~descq_full;

  mch_ctrl_fifo #(
      .WIDTH(MCH_DESC_W),
      .DEPTH(MCH_DESCQ_DEPTH),
      .AW(MCH_DESCQ_AW)
  ) u_descq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(s_desc_tvalid & s_desc_tready),
      .fifo_push_data(s_desc_tdata),
      .fifo_pop(capture),
      .fifo_head(descq_head),
      .fifo_empty(descq_empty),
      .fifo_full(descq_full),
      .fifo_level(descq_level)
  );

  // record store
  reg [MCH_CTX_W-1:0] free_idx_q;
  wire dec_hit;
  wire dec_ok = (ctrl_dec_status == MCH_STATUS_OK);
  wire job_rd_req;
  wire [MCH_CTX_W-1:0] job_rd_ctx;
  wire rpt_rd_req;
  wire [MCH_CTX_W-1:0] rpt_rd_ctx;
  wire [MCH_RECP_NUM-1:0] rd_grant;
  wire [MCH_RECP_NUM-1:0] rd_valid;
  wire [MCH_CTX_REC_W-1:0] rd_data;
  wire [MCH_CTX_NUM-1:0] slot_tset;
  wire [MCH_CTX_NUM*MCH_CHAINS-1:0] slot_chains;
  wire [MCH_CTX_NUM-1:0] slot_bind_ok;

  mch_ctrl_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_cap_valid(capture),
      .ctx_cap_slot(free_idx_q),
      .ctx_cap_desc(descq_head),
      .ctx_cap_shd(regs_shd),
      .ctx_dec_valid(ctrl_dec_valid),
      .ctx_bind_valid(dec_hit),
      .ctx_bind_slot(ctrl_dec_ctx),
      .ctx_bind_ok(dec_ok),
      .ctx_bind_timing(ctrl_dec_timing),
      .ctx_bind_frac(ctrl_dec_frac),
      .ctx_bind_peak(ctrl_dec_peak),
      .ctx_bind_flags(ctrl_dec_flags),
      .ctx_rd_req({rpt_rd_req, job_rd_req, ctrl_rec_req}),
      .ctx_rd_ctx({rpt_rd_ctx, job_rd_ctx, ctrl_rec_ctx}),
      .ctx_rd_grant(rd_grant),
      .ctx_rd_valid(rd_valid),
      .ctx_rd_data(rd_data),
      .ctx_tset(slot_tset),
      .ctx_chains(slot_chains),
      .ctx_bound(slot_bind_ok)
  );

  assign ctrl_rec_grant = rd_grant[MCH_RECP_UNITS-1:0];
  assign ctrl_rec_valid = rd_valid[MCH_RECP_UNITS-1:0];
  assign ctrl_rec_data  = rd_data;

  // slot states
  reg [MCH_SLOT_W-1:0] state_q[0:MCH_CTX_NUM-1];
  reg [MCH_CTX_NUM-1:0] slot_used;
  reg [MCH_CTX_NUM-1:0] slot_armed;
  reg [MCH_CTX_NUM-1:0] slot_bound;
  reg [MCH_CTX_NUM-1:0] slot_done;

  always @(*) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      slot_used[k]  = (state_q[k] != MCH_SLOT_FREE);
      slot_armed[k] = (state_q[k] == MCH_SLOT_ARMED);
      slot_bound[k] = (state_q[k] == MCH_SLOT_BOUND);
      slot_done[k]  = (state_q[k] == MCH_SLOT_DONE);
    end
  end

  // flags by ctx code, zero past the last slot
  wire [MCH_CTX_CODES-1:0] armed_of_ctx = {{(MCH_CTX_CODES - MCH_CTX_NUM) {1'b0}}, slot_armed};
  wire [MCH_CTX_CODES-1:0] bound_of_ctx = {{(MCH_CTX_CODES - MCH_CTX_NUM) {1'b0}}, slot_bound};

  // lowest free slot, registered to keep the search off the capture path
  reg free_any;
  reg free_any_q;
  reg [MCH_CTX_W-1:0] free_first;

  always @(*) begin
    free_any   = 1'b0;
    free_first = {MCH_CTX_W{1'b0}};
    for (k = MCH_CTX_NUM - 1; k >= 0; k = k - 1) begin
      if (!slot_used[k]) begin
        free_any   = 1'b1;
        free_first = k[MCH_CTX_W-1:0];
      end
    end
  end

  // Captures are at least MCH_ARM_LAT cycles apart, so a choice one cycle old never names the
  // slot taken by the previous capture.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_any_q <= 1'b0;
      free_idx_q <= {MCH_CTX_W{1'b0}};
    end else begin
      free_any_q <= free_any;
      free_idx_q <= free_first;
    end
  end

  // arm time
  reg [MCH_TIME_W-1:0] now_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_last_q <= {MCH_TIME_W{1'b0}};
    end else if (ctrl_now_valid) begin
      now_last_q <= ctrl_now;
    end
  end

  wire [MCH_TIME_W-1:0] arm_now = ctrl_now_valid ? ctrl_now : now_last_q;

  // arm time of the window in the arming pipeline, for its DC snapshot time
  reg  [MCH_TIME_W-1:0] arm_time_q;

  always @(posedge clk) begin
    if (capture) begin
      arm_time_q <= arm_now;
    end
  end

  // window and capture
  reg win_active_q;
  reg [MCH_CTX_W-1:0] win_slot_q;
  reg win_preset_q;
  reg [MCH_CHAINS-1:0] win_chains_q;
  reg [MCH_GAIN_W-1:0] win_gain_q;
  reg [MCH_ABORT_GUARD_W-1:0] guard_q;

  wire guard_idle = (guard_q == {MCH_ABORT_GUARD_W{1'b0}});

  assign capture = ~descq_empty & regs_ctrl[MCH_CTRL_ENABLE_BIT] & ~win_active_q & guard_idle & free_any_q;

  // checks and opening time
  wire arm_done_valid;
  wire arm_done_legal;
  wire arm_done_fire;
  wire [MCH_BIN_W:0] win_n;
  wire [MCH_BIN_W:0] win_sym;
  wire [MCH_SYM_W:0] win_len;

  mch_ctrl_arm u_arm (
      .clk(clk),
      .rst_n(rst_n),
      .arm_cap_valid(capture),
      .arm_cap_desc(descq_head),
      .arm_cap_span(regs_shd[MCH_SHD_SPAN*32+:MCH_SPAN_FIELD_W]),
      .arm_cap_now(arm_now),
      .arm_done_valid(arm_done_valid),
      .arm_done_legal(arm_done_legal),
      .arm_done_fire(arm_done_fire),
      .arm_done_late(ctrl_arm_late),
      .arm_done_open(ctrl_arm_open),
      .arm_done_lead(ctrl_arm_lead),
      .arm_win_n(win_n),
      .arm_win_sym(win_sym),
      .arm_win_len(win_len)
  );

  assign ctrl_arm_valid = arm_done_fire;
  assign ctrl_arm_ctx = win_slot_q;

  // decision and window abort
  assign dec_hit = ctrl_dec_valid & armed_of_ctx[ctrl_dec_ctx];

  wire abort_win_fire = regs_abort_window & win_active_q & armed_of_ctx[win_slot_q] & ~dec_hit;
  wire win_close = (arm_done_valid & ~arm_done_fire) | dec_hit | abort_win_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_active_q <= 1'b0;
      win_slot_q <= {MCH_CTX_W{1'b0}};
      win_preset_q <= 1'b0;
      win_chains_q <= {MCH_CHAINS{1'b0}};
      win_gain_q <= {MCH_GAIN_W{1'b0}};
      guard_q <= {MCH_ABORT_GUARD_W{1'b0}};
    end else begin
      if (capture) begin
        win_active_q <= 1'b1;
        win_slot_q   <= free_idx_q;
        win_preset_q <= descq_head[MCH_DESC_PRESET_EN_BIT];
        win_chains_q <= descq_head[MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
        win_gain_q   <= descq_head[MCH_DESC_PRESET_LSB+:MCH_GAIN_W];
      end else if (win_close) begin
        win_active_q <= 1'b0;
      end
      if (abort_win_fire) begin
        guard_q <= ABORT_GUARD;
      end else if (!guard_idle) begin
        guard_q <= guard_q - 1'b1;
      end
    end
  end

  // job queue
  wire jobq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Full and level are observed by the bound checker only.
  wire jobq_full;
  wire [MCH_CTX_W:0] jobq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_CTX_W-1:0] jobq_head;
  reg job_valid_q;
  reg job_wait_q;
  reg [MCH_CTX_W-1:0] job_ctx_q;
  reg [MCH_TIME_W-1:0] job_start_q;
  reg [MCH_NLOG2_W-1:0] job_nlog2_q;
  reg [MCH_CP_W-1:0] job_cp_q;
  reg [MCH_SYM_W-1:0] job_ndata_q;
  reg [MCH_CHAINS-1:0] job_chains_q;
  reg [MCH_TIME_W-1:0] job_wstart_q;
  reg [31:0] job_doppler_q;
  reg [MCH_RAMP_W-1:0] job_ramp_q;
  reg [MCH_FRAC_W-1:0] job_frac_q;

  // The head's record is read while the output register is empty, and loads it when it arrives.
  // The request is registered and falls after its grant.
  reg job_req_q;
  reg [MCH_CTX_W-1:0] job_req_ctx_q;

  wire job_load = rd_valid[MCH_RECP_JOB];
  wire job_accept = job_valid_q & ctrl_job_ready;

  assign job_rd_req = job_req_q;
  assign job_rd_ctx = job_req_ctx_q;

  mch_ctrl_fifo #(
      .WIDTH(MCH_CTX_W),
      .DEPTH(MCH_CTX_NUM),
      .AW(MCH_CTX_W)
  ) u_jobq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(dec_hit & dec_ok),
      .fifo_push_data(ctrl_dec_ctx),
      .fifo_pop(job_load),
      .fifo_head(jobq_head),
      .fifo_empty(jobq_empty),
      .fifo_full(jobq_full),
      .fifo_level(jobq_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_wait_q <= 1'b0;
      job_req_q <= 1'b0;
      job_req_ctx_q <= {MCH_CTX_W{1'b0}};
    end else begin
      job_valid_q <= job_load | (job_valid_q & ~ctrl_job_ready);
      job_req_q <= ~jobq_empty & ~job_valid_q & ~job_wait_q & ~rd_grant[MCH_RECP_JOB];
      job_req_ctx_q <= jobq_head;
      if (rd_grant[MCH_RECP_JOB]) begin
        job_wait_q <= 1'b1;
      end else if (job_load) begin
        job_wait_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      job_ctx_q <= jobq_head;
      job_start_q <= rd_data[MCH_BIND_TIMING_LSB+:MCH_TIME_W];
      job_nlog2_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
      job_cp_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:MCH_CP_W];
      job_ndata_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_NDATA_LSB+:MCH_SYM_W];
      job_chains_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
      job_wstart_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_START_LSB+:MCH_TIME_W];
      job_doppler_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_DOPPLER_LSB+:32];
      job_ramp_q <= rd_data[MCH_CTX_DESC_LSB+MCH_DESC_RAMP_LSB+:MCH_RAMP_W];
      job_frac_q <= rd_data[MCH_BIND_FRAC_LSB+:MCH_FRAC_W];
    end
  end

  assign ctrl_job_valid = job_valid_q;
  assign ctrl_job_ctx = job_ctx_q;
  assign ctrl_job_start = job_start_q;
  assign ctrl_job_nlog2 = job_nlog2_q;
  assign ctrl_job_cp = job_cp_q;
  assign ctrl_job_ndata = job_ndata_q;
  assign ctrl_job_chains = job_chains_q;
  assign ctrl_job_wstart = job_wstart_q;
  assign ctrl_job_doppler = job_doppler_q;
  assign ctrl_job_ramp = job_ramp_q;
  assign ctrl_job_frac = job_frac_q;

  // read queue: its head is the burst being read
  wire readq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Full and level are observed by the bound checker only.
  wire readq_full;
  wire [MCH_CTX_W:0] readq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_CTX_W-1:0] readq_head;

  mch_ctrl_fifo #(
      .WIDTH(MCH_CTX_W),
      .DEPTH(MCH_CTX_NUM),
      .AW(MCH_CTX_W)
  ) u_readq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(job_accept),
      .fifo_push_data(job_ctx_q),
      .fifo_pop(ctrl_rdone_valid),
      .fifo_head(readq_head),
      .fifo_empty(readq_empty),
      .fifo_full(readq_full),
      .fifo_level(readq_level)
  );

  // burst abort
  reg burst_defer_q;
  reg abort_valid_q;
  reg [MCH_CTX_W-1:0] abort_ctx_q;

  wire burst_req = regs_abort_burst | burst_defer_q;
  wire abort_burst_fire = burst_req & ~abort_win_fire & ~readq_empty
      & ~(ctrl_rdone_valid & (ctrl_rdone_ctx == readq_head));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_defer_q <= 1'b0;
      abort_valid_q <= 1'b0;
      abort_ctx_q   <= {MCH_CTX_W{1'b0}};
    end else begin
      burst_defer_q <= burst_req & abort_win_fire;
      abort_valid_q <= abort_win_fire | abort_burst_fire;
      if (abort_win_fire) begin
        abort_ctx_q <= win_slot_q;
      end else if (abort_burst_fire) begin
        abort_ctx_q <= readq_head;
      end
    end
  end

  assign ctrl_abort_valid = abort_valid_q;
  assign ctrl_abort_ctx   = abort_ctx_q;

  // results of bound bursts
  wire g_hit = ctrl_g_valid & bound_of_ctx[ctrl_g_ctx];
  wire chres_hit = ctrl_chres_valid & bound_of_ctx[ctrl_chres_ctx];
  wire trres_hit = ctrl_trres_valid & bound_of_ctx[ctrl_trres_ctx];
  wire rdone_hit = ctrl_rdone_valid & bound_of_ctx[ctrl_rdone_ctx];
  wire odone_hit = ctrl_odone_valid & bound_of_ctx[ctrl_odone_ctx];
  wire err_tvalid = |ctrl_tvalid_err;

  wire [MCH_CTX_W-1:0] rpt_slot_q;
  reg [MCH_STATUS_W-1:0] status_q[0:MCH_CTX_NUM-1];
  reg [MCH_FLAGS_W-1:0] flags_q[0:MCH_CTX_NUM-1];
  reg [MCH_CTX_NUM-1:0] rdone_q;
  reg [MCH_CTX_NUM-1:0] odone_q;

  // Conditioner errors count for a slot from arming up to its read-done. Later errors hit
  // samples of other bursts, because the burst's last sample has been read by then.
  wire [MCH_CTX_NUM-1:0] slot_err_open = slot_armed | (slot_bound & ~rdone_q);

  // slot control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
        state_q[k]  <= MCH_SLOT_FREE;
        status_q[k] <= MCH_STATUS_OK;
        flags_q[k]  <= {MCH_FLAGS_W{1'b0}};
      end
      rdone_q <= {MCH_CTX_NUM{1'b0}};
      odone_q <= {MCH_CTX_NUM{1'b0}};
    end else begin
      for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
        if (capture & (free_idx_q == k[MCH_CTX_W-1:0])) begin
          state_q[k]  <= MCH_SLOT_CHECK;
          status_q[k] <= MCH_STATUS_OK;
          flags_q[k]  <= {MCH_FLAGS_W{1'b0}};
          rdone_q[k]  <= 1'b0;
          odone_q[k]  <= 1'b0;
        end else if (rpt_accept & (rpt_slot_q == k[MCH_CTX_W-1:0])) begin
          state_q[k] <= MCH_SLOT_FREE;
        end else begin
          case (state_q[k])
            MCH_SLOT_CHECK: begin
              if (arm_done_valid & (win_slot_q == k[MCH_CTX_W-1:0])) begin
                state_q[k] <= arm_done_fire ? MCH_SLOT_ARMED : MCH_SLOT_DONE;
                if (!arm_done_legal) begin
                  status_q[k] <= MCH_STATUS_INVALID;
                end else if (!arm_done_fire) begin
                  status_q[k] <= MCH_STATUS_LATE;
                end
                flags_q[k][MCH_FLAG_LATE_OPEN] <= arm_done_fire & ctrl_arm_late;
              end
            end
            MCH_SLOT_ARMED: begin
              if (dec_hit & (ctrl_dec_ctx == k[MCH_CTX_W-1:0])) begin
                state_q[k]  <= dec_ok ? MCH_SLOT_BOUND : MCH_SLOT_DONE;
                status_q[k] <= ctrl_dec_status;
                flags_q[k]  <= flags_q[k] | ctrl_dec_flags;
              end else if (abort_win_fire & (win_slot_q == k[MCH_CTX_W-1:0])) begin
                state_q[k]  <= MCH_SLOT_DONE;
                status_q[k] <= MCH_STATUS_ABORT;
              end
            end
            MCH_SLOT_BOUND: begin
              if (rdone_q[k] & odone_q[k]) begin
                state_q[k] <= MCH_SLOT_DONE;
              end
              if (rdone_hit & (ctrl_rdone_ctx == k[MCH_CTX_W-1:0])) begin
                rdone_q[k]  <= 1'b1;
                status_q[k] <= ctrl_rdone_status;
              end
              if (odone_hit & (ctrl_odone_ctx == k[MCH_CTX_W-1:0])) begin
                odone_q[k] <= 1'b1;
              end
              flags_q[k] <= flags_q[k]
                  | ((g_hit & (ctrl_g_ctx == k[MCH_CTX_W-1:0])) ? ctrl_g_flags : {MCH_FLAGS_W{1'b0}})
                  | ((chres_hit & (ctrl_chres_ctx == k[MCH_CTX_W-1:0])) ? ctrl_chres_flags : {MCH_FLAGS_W{1'b0}})
                  | ((rdone_hit & (ctrl_rdone_ctx == k[MCH_CTX_W-1:0])) ? ctrl_rdone_flags : {MCH_FLAGS_W{1'b0}});
            end
            default: begin
            end
          endcase
          if (slot_err_open[k] & err_tvalid) begin
            flags_q[k][MCH_FLAG_TVALID_ERR] <= 1'b1;
          end
          if (slot_err_open[k] & ctrl_time_err) begin
            flags_q[k][MCH_FLAG_TIME_ERR] <= 1'b1;
          end
        end
      end
    end
  end

  // result data and reports
  genvar g;
  wire [MCH_CTX_NUM*MCH_STATUS_W-1:0] status_flat;
  wire [ MCH_CTX_NUM*MCH_FLAGS_W-1:0] flags_flat;

  generate
    for (g = 0; g < MCH_CTX_NUM; g = g + 1) begin : g_slot_flat
      assign status_flat[g*MCH_STATUS_W+:MCH_STATUS_W] = status_q[g];
      assign flags_flat[g*MCH_FLAGS_W+:MCH_FLAGS_W] = flags_q[g];
    end
  endgenerate

  mch_ctrl_report u_report (
      .clk(clk),
      .rst_n(rst_n),
      .rpt_capture(capture),
      .rpt_capture_slot(free_idx_q),
      .rpt_g_hit(g_hit),
      .rpt_g_ctx(ctrl_g_ctx),
      .rpt_g(ctrl_g),
      .rpt_chres_hit(chres_hit),
      .rpt_chres_ctx(ctrl_chres_ctx),
      .rpt_chres_fine(ctrl_chres_fine),
      .rpt_chres_nv(ctrl_chres_nv),
      .rpt_trres_hit(trres_hit),
      .rpt_trres_ctx(ctrl_trres_ctx),
      .rpt_trres_slips(ctrl_trres_slips),
      .rpt_trres_stuffs(ctrl_trres_stuffs),
      .rpt_odone_hit(odone_hit),
      .rpt_odone_ctx(ctrl_odone_ctx),
      .rpt_odone_nsym(ctrl_odone_nsym),
      .rpt_slot_done(slot_done),
      .rpt_status(status_flat),
      .rpt_flags(flags_flat),
      .rpt_bound(slot_bind_ok),
      .rpt_rd_req(rpt_rd_req),
      .rpt_rd_ctx(rpt_rd_ctx),
      .rpt_rd_grant(rd_grant[MCH_RECP_REPORT]),
      .rpt_rd_valid(rd_valid[MCH_RECP_REPORT]),
      .rpt_rd_data(rd_data),
      .rpt_accept(rpt_accept),
      .rpt_slot(rpt_slot_q),
      .m_rpt_tdata(m_rpt_tdata),
      .m_rpt_tvalid(m_rpt_tvalid),
      .m_rpt_tready(m_rpt_tready)
  );

  // AGC hold and preset
  reg [MCH_CTX_NUM-1:0] hold_set;
  reg [MCH_CTX_NUM-1:0] hold_clear;
  wire preset_load = arm_done_fire & win_preset_q;

  always @(*) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      hold_set[k] = (preset_load & (win_slot_q == k[MCH_CTX_W-1:0]))
          | (ctrl_cross_valid & slot_armed[k] & (ctrl_cross_ctx == k[MCH_CTX_W-1:0]));
      hold_clear[k] = (capture & (free_idx_q == k[MCH_CTX_W-1:0]))
          | (dec_hit & ~dec_ok & (ctrl_dec_ctx == k[MCH_CTX_W-1:0]))
          | (abort_win_fire & (win_slot_q == k[MCH_CTX_W-1:0]))
          | (rpt_accept & (rpt_slot_q == k[MCH_CTX_W-1:0]));
    end
  end

  mch_ctrl_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_set(hold_set),
      .hold_clear(hold_clear),
      .hold_mask(slot_chains),
      .hold_bind_valid(dec_hit & dec_ok),
      .hold_bind_slot(ctrl_dec_ctx),
      .hold_bind_timing(ctrl_dec_timing),
      .hold_win_n(win_n),
      .hold_win_sym(win_sym),
      .hold_win_len(win_len),
      .hold_now_valid(ctrl_now_valid),
      .hold_now(ctrl_now),
      .hold_preset_load(preset_load),
      .hold_preset_slot(win_slot_q),
      .hold_preset_mask(win_chains_q),
      .hold_preset_gain(win_gain_q),
      .hold_chain(ctrl_hold),
      .hold_preset_valid(ctrl_preset_valid),
      .hold_preset_gain_out(ctrl_preset_gain),
      .hold_arm_valid(arm_done_fire),
      .hold_arm_open(ctrl_arm_open),
      .hold_arm_time(arm_time_q),
      .hold_close(dec_hit | abort_win_fire),
      .hold_dc_snap_valid(ctrl_dc_snap_valid),
      .hold_dc_snap_time(ctrl_dc_snap_time),
      .hold_dc_snap_old(ctrl_dc_snap_old),
      .hold_dc_close(ctrl_dc_close),
      .hold_dc_hold(ctrl_dc_hold)
  );

  // table use and status word
  reg [MCH_TSET_NUM-1:0] tset_use;
  reg [MCH_STATUS_SLOTS_W-1:0] slots_count;

  always @(*) begin
    tset_use = {MCH_TSET_NUM{1'b0}};
    slots_count = {MCH_STATUS_SLOTS_W{1'b0}};
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      if (slot_used[k]) begin
        tset_use[slot_tset[k]] = 1'b1;
        slots_count = slots_count + 1'b1;
      end
    end
    if (capture) begin
      tset_use[descq_head[MCH_DESC_TSET_BIT]] = 1'b1;
    end
  end

  assign tset_busy = tset_use;
  // slots in use, registered for the high-water mark
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= {MCH_BUF_PEAK_SLOTS_W{1'b0}};
    end else begin
      slots_used_q <= slots_count[MCH_BUF_PEAK_SLOTS_W-1:0];
    end
  end

  reg [31:0] status_word;

  always @(*) begin
    status_word = 32'd0;
    status_word[MCH_STATUS_LEVEL_LSB+:MCH_DESCQ_AW+1] = descq_level;
    status_word[MCH_STATUS_WINDOW_BIT] = win_active_q | ~guard_idle;
    status_word[MCH_STATUS_READING_BIT] = ~readq_empty;
    status_word[MCH_STATUS_SLOTS_LSB+:MCH_STATUS_SLOTS_W] = slots_count;
  end

  assign regs_status = status_word;

endmodule
