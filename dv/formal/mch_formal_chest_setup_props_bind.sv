// Bind of the tap-power range proof properties
bind mch_chest mch_formal_chest_setup_props #(
    .TSUM_W(MCH_CHEST_TSUM_W),
    .Q_W(MCH_CHEST_Q_W)
) u_formal_setup_props (
    .clk(clk),
    .rst_n(rst_n),
    .full_first(full_first),
    .full_last(full_last),
    .start(setup_start_q),
    .kick(g_start_q),
    .stored(act_stored_q),
    .state(u_setup.state_q),
    .step(u_setup.step_q),
    .square_op(u_setup.sq_op_q),
    .square_sel(u_setup.sq_sel_q),
    .square(u_setup.sq_q),
    .square_four(u_setup.sq_four_q),
    .square_valid(u_setup.sq_vld_q),
    .q_acc(u_setup.q_acc_q)
);
