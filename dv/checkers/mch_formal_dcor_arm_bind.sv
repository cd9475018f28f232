// Double correlator arming checker binding
bind mch_dcor mch_formal_dcor_arm_chk u_formal_dcor_arm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arm(dcor_arm_valid),
    .abort_hit(abort_hit),
    .state(state_q),
    .rec_req(dcor_rec_req),
    .rec_grant(dcor_rec_grant),
    .beat_valid(beat_valid_s1),
    .beat_first(beat_first_s1),
    .beat_take(beat_take),
    .pass_done(pass_done)
);
