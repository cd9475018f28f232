// Input conditioner checker binding
bind mch_cond mch_cond_chk u_cond_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(cond_adc_valid),
    .chain_en(cond_chain_en),
    .out_valid(cond_out_valid),
    .out_data(cond_out_data),
    .out_blank(cond_out_blank),
    .out_raw(cond_out_raw),
    .out_offset(cond_out_offset),
    .tvalid_err(cond_tvalid_err),
    .agc_gain(cond_agc_gain)
);
