// Cover-point checker binding at the controller, in its own bench and in both builds
bind mch_ctrl mch_cover_ctrl_chk u_cover_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_rpt_tdata(m_rpt_tdata),
    .m_rpt_tvalid(m_rpt_tvalid),
    .m_rpt_tready(m_rpt_tready)
);
