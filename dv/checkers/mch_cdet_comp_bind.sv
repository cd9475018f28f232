// Gain compensation checker binding
bind mch_cdet_comp mch_cdet_comp_chk u_cdet_comp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .comp_in_valid(comp_in_valid),
    .comp_in_take(comp_in_take),
    .comp_in_data(comp_in_data),
    .comp_in_offset(comp_in_offset),
    .ref_now(ref_now),
    .ref_q(ref_q),
    .comp_out_data(comp_out_data)
);
