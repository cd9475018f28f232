// Controller report bound checker binding
bind mch_ctrl mch_formal_ctrl_tail_chk #(
    .CTX_NUM(MCH_CTX_NUM),
    .CTX_W(MCH_CTX_W)
) u_formal_ctrl_tail_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_done(slot_done),
    .orderq_empty(u_report.orderq_empty),
    .order_head(u_report.order_head),
    .m_rpt_tvalid(m_rpt_tvalid),
    .ctrl_dec_valid(ctrl_dec_valid),
    .slot_armed(slot_armed),
    .guard_idle(guard_idle)
);
