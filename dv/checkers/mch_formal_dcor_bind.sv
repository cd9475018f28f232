// Double correlator decision bound checker binding
bind mch_dcor mch_formal_dcor_chk #(
    .TIME_W(MCH_TIME_W),
    .REL_W(MCH_ACQ_REL_W),
    .SPAN_W(MCH_SPAN_W),
    .STATE_W(4)
) u_formal_dcor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arm_valid(dcor_arm_valid),
    .abort_valid(abort_hit),
    .state(state_q),
    .met_valid(dcor_met_valid),
    .met_time(dcor_met_time),
    .base(base_q),
    .end_rel(end_rel_q),
    .span(span_q),
    .dec_valid(dcor_dec_valid)
);
