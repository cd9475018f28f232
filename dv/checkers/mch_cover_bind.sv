// Cover-point checker bindings, one per build
bind mch_ofdm_rx mch_cover_chk #(
    .FULL(1)
) u_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_desc_tdata(s_desc_tdata),
    .s_desc_tvalid(s_desc_tvalid),
    .s_desc_tready(s_desc_tready),
    .m_rpt_tdata(m_rpt_tdata),
    .m_rpt_tvalid(m_rpt_tvalid),
    .m_rpt_tready(m_rpt_tready),
    .out_tvalid(m_llr_tvalid),
    .out_tready(m_llr_tready)
);

bind mch_ofdm_sync mch_cover_chk #(
    .FULL(0)
) u_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_desc_tdata(s_desc_tdata),
    .s_desc_tvalid(s_desc_tvalid),
    .s_desc_tready(s_desc_tready),
    .m_rpt_tdata(m_rpt_tdata),
    .m_rpt_tvalid(m_rpt_tvalid),
    .m_rpt_tready(m_rpt_tready),
    .out_tvalid(m_sym_tvalid),
    .out_tready(m_sym_tready)
);
