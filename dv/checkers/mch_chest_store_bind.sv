// Channel store checker binding
bind mch_chest_store mch_chest_store_chk u_chest_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pass_en(store_pass_en),
    .pass_blk(store_pass_blk),
    .pass_addr(store_pass_addr),
    .pass_wdata(store_pass_wdata),
    .outp_en(store_outp_en),
    .outp_we(store_outp_we),
    .outp_blk(store_outp_blk),
    .outp_addr(store_outp_addr),
    .outp_wdata(store_outp_wdata),
    .rdata(store_rdata)
);
