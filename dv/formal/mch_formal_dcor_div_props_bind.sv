// Bind of the divider timing proof properties
bind mch_dcor_div mch_formal_dcor_div_props #(
    .COUNT_W(CountW)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .flush(div_flush),
    .start(div_start),
    .done(div_done),
    .busy(busy_q),
    .count(count_q)
);
