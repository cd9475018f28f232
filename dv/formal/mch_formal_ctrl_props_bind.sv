// Binds of the controller's proof properties
bind mch_ctrl mch_formal_ctrl_props #(
    .CTX_NUM(MCH_CTX_NUM),
    .CTX_W(MCH_CTX_W),
    .QUEUE_AW(MCH_DESCQ_AW),
    .TAG_W(MCH_DESC_TAG_W),
    .ARM_LAT(MCH_ARM_LAT)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .s_desc_tvalid(s_desc_tvalid),
    .s_desc_tready(s_desc_tready),
    .s_desc_tag(s_desc_tdata[MCH_DESC_TAG_LSB+:MCH_DESC_TAG_W]),
    .m_rpt_tvalid(m_rpt_tvalid),
    .m_rpt_tready(m_rpt_tready),
    .m_rpt_tag(m_rpt_tdata[MCH_RPT_TAG_LSB+:MCH_DESC_TAG_W]),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid),
    .ctrl_job_valid(ctrl_job_valid),
    .ctrl_job_ready(ctrl_job_ready),
    .ctrl_job_ctx(ctrl_job_ctx),
    .ctrl_arm_valid(ctrl_arm_valid),
    .ctrl_abort_valid(ctrl_abort_valid),
    .ctrl_rdone_valid(ctrl_rdone_valid),
    .ctrl_rdone_ctx(ctrl_rdone_ctx),
    .ctrl_odone_valid(ctrl_odone_valid),
    .ctrl_odone_ctx(ctrl_odone_ctx),
    .capture(capture),
    .free_idx(free_idx_q),
    .enable(regs_ctrl[MCH_CTRL_ENABLE_BIT]),
    .descq_empty(descq_empty),
    .descq_level(descq_level),
    .win_active_q(win_active_q),
    .guard_idle(guard_idle),
    .arm_done_valid(arm_done_valid),
    .win_slot_q(win_slot_q),
    .dec_hit(dec_hit),
    .rpt_accept(rpt_accept),
    .rpt_slot_q(rpt_slot_q),
    .readq_empty(readq_empty),
    .readq_head(readq_head),
    .slot_used(slot_used),
    .slot_armed(slot_armed),
    .slot_bound(slot_bound),
    .slot_done(slot_done),
    .rdone_q(rdone_q),
    .odone_q(odone_q),
    .orderq_empty(u_report.orderq_empty),
    .order_head(u_report.order_head)
);

bind mch_ctrl_fifo mch_formal_ctrl_fifo_use #(
    .AW(AW)
) u_formal_use (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_pop(fifo_pop),
    .fifo_empty(fifo_empty),
    .fifo_full(fifo_full)
);
