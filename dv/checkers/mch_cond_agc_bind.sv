// AGC loop offset checker binding
bind mch_cond_agc mch_cond_agc_chk u_cond_agc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .agc_event(agc_event),
    .agc_chain_en(agc_chain_en),
    .reached(reached),
    .level_step(level_step),
    .offset_q(offset_q),
    .pending_q(pending_q)
);
