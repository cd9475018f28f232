// DC estimate checker of every conditioner chain
bind mch_cond_chain mch_cond_dc_chk u_cond_dc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chain_en(chain_en),
    .dc_en(dc_en_q),
    .slot(chain_in_valid),
    .dc_hold(chain_dc_hold),
    .acc({acc_q_q, acc_i_q})
);
