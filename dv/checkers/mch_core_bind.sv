// Core checker bindings, one per build; the backlog is read from the burst buffer's write index
// and its reader's position
bind mch_ofdm_rx mch_core_chk u_core_chk (
    .clk(clk),
    .rst_n(u_core.rst_n),
    .sinks_ready(m_llr_tready & m_rpt_tready),
    .abort_valid(u_core.ctrl_abort_valid),
    .fft_out_valid(u_core.fft_out_valid),
    .fft_out_ready(u_core.fft_out_ready),
    .fft_out_tag(u_core.fft_out_tag),
    .read_issue(u_core.u_bbuf.seq_issue),
    .write_index(u_core.u_bbuf.wr_index_q),
    .read_index(u_core.u_bbuf.u_seq.pos_q)
);

bind mch_ofdm_sync mch_core_chk u_core_chk (
    .clk(clk),
    .rst_n(u_core.rst_n),
    .sinks_ready(m_sym_tready & m_rpt_tready),
    .abort_valid(u_core.ctrl_abort_valid),
    .fft_out_valid(u_core.fft_out_valid),
    .fft_out_ready(u_core.fft_out_ready),
    .fft_out_tag(u_core.fft_out_tag),
    .read_issue(u_core.u_bbuf.seq_issue),
    .write_index(u_core.u_bbuf.wr_index_q),
    .read_index(u_core.u_bbuf.u_seq.pos_q)
);
