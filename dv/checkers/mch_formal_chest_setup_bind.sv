// Tap-power range checker binding
bind mch_chest mch_formal_chest_setup_chk #(
    .Q_W(MCH_CHEST_Q_W)
) u_formal_chest_setup_chk (
    .clk(clk),
    .rst_n(rst_n),
    .full_first(full_first),
    .full_last(full_last),
    .q_acc(u_setup.q_acc_q)
);
