// Bind of the last stage's proof properties
bind mch_symout mch_formal_symout_props #(
    .CLASS_W(MCH_CLASS_W),
    .USER_W(MCH_OUT_USER_W),
    .DRAIN(MCH_SYM_OUTQ_DEPTH + 4)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .sym_in_valid(sym_in_valid),
    .sym_in_ready(sym_in_ready),
    .sym_in_class(sym_in_class),
    .sym_in_last(sym_in_last),
    .tag_last(sym_in_tag[MCH_TAG_LAST_BIT]),
    .tag_bad(sym_in_tag[MCH_TAG_BAD_BIT]),
    .end_mark(sym_in_tag[MCH_TAG_CTX_LSB+:2]),
    .in_mark(sym_in_y[1:0]),
    .chain0_enabled(sym_in_mask[0]),
    .m_sym_tvalid(m_sym_tvalid),
    .m_sym_tready(m_sym_tready),
    .m_sym_tuser(m_sym_tuser),
    .out_mark(m_sym_tdata[1:0]),
    .sym_done_valid(sym_done_valid),
    .done_mark(sym_done_ctx[1:0])
);
