// Record store client checker binding, on every instance
bind mch_rec_client mch_rec_client_chk #(
    .DEPTH(DEPTH),
    .CTX_W(MCH_CTX_W)
) u_rec_client_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rec_take(rec_take),
    .rec_req(rec_req),
    .rec_ctx(rec_ctx),
    .rec_grant(rec_grant),
    .rec_valid(rec_valid),
    .rec_ready(rec_ready),
    .rec_pop(rec_pop),
    .rec_full(rec_full)
);
