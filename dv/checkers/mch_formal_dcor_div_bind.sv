// Divider timing checker binding
bind mch_dcor_div mch_formal_dcor_div_chk u_formal_dcor_div_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(div_flush),
    .start(div_start),
    .done(div_done)
);
