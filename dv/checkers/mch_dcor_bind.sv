// Double correlator checker binding
bind mch_dcor mch_dcor_chk u_dcor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dcor_arm_valid(dcor_arm_valid),
    .dcor_abort_valid(dcor_abort_valid),
    .dcor_hold_valid(dcor_hold_valid),
    .dcor_dec_valid(dcor_dec_valid),
    .dcor_dec_found(dcor_dec_found),
    .dcor_dec_timing(dcor_dec_timing),
    .dcor_dec_peak(dcor_dec_peak),
    .dcor_dec_lags(dcor_dec_lags),
    .dcor_dec_flags(dcor_dec_flags),
    .state_q(state_q),
    .beat_valid_s1(beat_valid_s1),
    .beat_first_s1(beat_first_s1),
    .curve_scan_valid(curve_scan_valid),
    .lag_scan_valid_q(lag_scan_valid_q)
);
