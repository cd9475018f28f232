// Bind of the double correlator arming proof properties
bind mch_dcor mch_formal_dcor_arm_props u_formal_arm_props (
    .clk(clk),
    .rst_n(rst_n),
    .arm(dcor_arm_valid),
    .abort_hit(abort_hit),
    .state(state_q),
    .setup_count(setup_count_q),
    .rec_req(dcor_rec_req),
    .rec_grant(dcor_rec_grant),
    .rec_valid(dcor_rec_valid),
    .rec_asks(u_rec.asks_q),
    .rec_flight(u_rec.flight_q),
    .rec_filled(u_rec.filled_q),
    .beat_valid(beat_valid_s1),
    .beat_first(beat_first_s1),
    .beat_take(beat_take),
    .pass_done(pass_done),
    .dec_valid(dcor_dec_valid)
);
