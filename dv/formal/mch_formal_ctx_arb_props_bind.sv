// Bind of the record store arbiter proof properties
bind mch_ctrl_ctx mch_formal_ctx_arb_props #(
    .READERS(MCH_RECP_NUM),
    .POINTER_W(MCH_RECP_W)
) u_formal_arb_props (
    .clk(clk),
    .rst_n(rst_n),
    .cap_valid(ctx_cap_valid),
    .dec_valid(ctx_dec_valid),
    .rd_req(ctx_rd_req),
    .rd_grant(ctx_rd_grant),
    .pointer_q(pointer_q)
);
