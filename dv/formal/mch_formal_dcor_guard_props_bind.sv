// Bind of the double correlator's arming guard properties
bind mch_dcor mch_formal_dcor_guard_props u_formal_guard_props (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .arm_hit(arm_hit),
    .abort_hit(abort_hit),
    .pass_done(pass_done),
    .div_start(div_start_q),
    .div_busy(u_div.busy_q),
    .div_done(div_done),
    .div_ready(div_ready_q),
    .dec_valid(dcor_dec_valid)
);
