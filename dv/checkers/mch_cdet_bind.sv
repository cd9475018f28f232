// Coarse detector checker binding
bind mch_cdet mch_cdet_chk u_cdet_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cdet_in_valid(cdet_in_valid),
    .cdet_arm_valid(cdet_arm_valid),
    .cdet_met_valid(cdet_met_valid),
    .cdet_met_first(cdet_met_first),
    .cdet_met_time(cdet_met_time),
    .cdet_met_metric(cdet_met_metric),
    .cdet_met_lags(cdet_met_lags),
    .count_q(count_q),
    .size_n(size_n),
    .sums_valid(sums_valid),
    .sums_first(sums_first),
    .sums_full(sums_full),
    .sums_half(sums_half),
    .cfg_nlog2_q(cfg_nlog2_q),
    .cfg_mask_q(cfg_mask_q),
    .cfg_floor_q(cfg_floor_q),
    .rec_pending(u_rec.rec_pending)
);
