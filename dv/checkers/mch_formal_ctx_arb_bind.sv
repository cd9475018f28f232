// Record store arbiter checker binding
bind mch_ctrl_ctx mch_formal_ctx_arb_chk #(
    .READERS(MCH_RECP_NUM)
) u_formal_ctx_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cap_valid(ctx_cap_valid),
    .dec_valid(ctx_dec_valid),
    .rd_req(ctx_rd_req),
    .rd_grant(ctx_rd_grant)
);
