// Bind of the last stage's proof twin
bind mch_symout mch_formal_symout_chk #(
    .DRAIN(MCH_SYM_OUTQ_DEPTH + 4)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sym_in_valid(sym_in_valid),
    .sym_in_ready(sym_in_ready),
    .sym_in_class(sym_in_class),
    .sym_in_last(sym_in_last),
    .tag_last(sym_in_tag[MCH_TAG_LAST_BIT]),
    .tag_bad(sym_in_tag[MCH_TAG_BAD_BIT]),
    .sym_in_y(sym_in_y),
    .sym_in_h(sym_in_h),
    .chain_mask(sym_in_mask),
    .m_sym_tvalid(m_sym_tvalid),
    .m_sym_tready(m_sym_tready),
    .m_sym_tuser(m_sym_tuser),
    .m_sym_tdata(m_sym_tdata),
    .sym_done_valid(sym_done_valid)
);
