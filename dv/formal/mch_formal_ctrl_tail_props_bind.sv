// Bind of the controller's report bound properties
bind mch_ctrl mch_formal_ctrl_tail_props #(
    .CTX_NUM(MCH_CTX_NUM),
    .CTX_W(MCH_CTX_W),
    .READERS(MCH_RECP_NUM),
    .UNIT_READERS(MCH_RECP_UNITS),
    .RECP_REPORT(MCH_RECP_REPORT)
) u_formal_tail_props (
    .clk(clk),
    .rst_n(rst_n),
    .capture(capture),
    .ctrl_dec_valid(ctrl_dec_valid),
    .guard_idle(guard_idle),
    .slot_armed(slot_armed),
    .slot_done(slot_done),
    .rd_req(u_ctx.ctx_rd_req),
    .rd_grant(rd_grant),
    .orderq_empty(u_report.orderq_empty),
    .order_head(u_report.order_head),
    .m_rpt_tvalid(m_rpt_tvalid),
    .rpt_req_q(u_report.rd_req_q),
    .rpt_wait_q(u_report.rd_wait_q),
    .rpt_flight({
      u_ctx.valid_s3[MCH_RECP_REPORT], u_ctx.grant_s2[MCH_RECP_REPORT], u_ctx.grant_s1[MCH_RECP_REPORT]
    })
);
