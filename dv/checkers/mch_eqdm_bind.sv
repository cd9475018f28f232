// Last-stage checker bindings, one per build
bind mch_eqdm mch_eqdm_chk #(
    .DATA_W(MCH_LLR_NUM * MCH_LLR_W),
    .QUEUE_DEPTH(MCH_EQ_OUTQ_DEPTH),
    .QUEUE_AW(MCH_EQ_OUTQ_AW)
) u_eqdm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(eq_in_valid),
    .in_ready(eq_in_ready),
    .out_tdata(m_llr_tdata),
    .out_tvalid(m_llr_tvalid),
    .out_tready(m_llr_tready),
    .out_tlast(m_llr_tlast),
    .out_tuser(m_llr_tuser),
    .done_valid(eq_done_valid),
    .held_valid(u_frame.held_valid),
    .flush_valid(u_frame.flush_valid),
    .credit(u_outq.oq_credit),
    .flight_count(u_outq.flight_count_q),
    .queue_count(u_outq.queue_count),
    .queue_push(u_outq.oq_push),
    .queue_pop(u_outq.pop)
);

bind mch_symout mch_eqdm_chk #(
    .DATA_W(MCH_CHAINS * 2 * MCH_CPLX_W),
    .QUEUE_DEPTH(MCH_SYM_OUTQ_DEPTH),
    .QUEUE_AW(MCH_SYM_OUTQ_AW)
) u_symout_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(sym_in_valid),
    .in_ready(sym_in_ready),
    .out_tdata(m_sym_tdata),
    .out_tvalid(m_sym_tvalid),
    .out_tready(m_sym_tready),
    .out_tlast(m_sym_tlast),
    .out_tuser(m_sym_tuser),
    .done_valid(sym_done_valid),
    .held_valid(u_frame.held_valid),
    .flush_valid(u_frame.flush_valid),
    .credit(u_outq.oq_credit),
    .flight_count(u_outq.flight_count_q),
    .queue_count(u_outq.queue_count),
    .queue_push(u_outq.oq_push),
    .queue_pop(u_outq.pop)
);
