// Integer offset checker binding
bind mch_ioff mch_ioff_chk u_ioff_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ioff_in_take(ioff_in_take),
    .ioff_in_ready(ioff_in_ready),
    .ioff_in_tag(ioff_in_tag),
    .ioff_g_valid(ioff_g_valid),
    .ioff_g(ioff_g),
    .grid_write(short_write),
    .grid_own_read(full_grid),
    .grid_lend_read(ioff_grid_rd_en),
    .own_held(own_held),
    .lent_held(bank_held_q[lent_bank_q]),
    .copy_ready(copy_ready),
    .copy_ctx(u_copy.rec_head_ctx)
);
