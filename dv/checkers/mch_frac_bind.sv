// Fractional estimator checker binding
bind mch_frac mch_frac_chk u_frac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frac_in_valid(frac_in_valid),
    .frac_dec_valid(frac_dec_valid),
    .frac_dec_status(frac_dec_status),
    .frac_dec_frac(frac_dec_frac),
    .busy_q(busy_q)
);
