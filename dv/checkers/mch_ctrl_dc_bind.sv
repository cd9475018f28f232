// DC snapshot checker of the controller's hold block
bind mch_ctrl_hold mch_ctrl_dc_chk u_ctrl_dc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arm_valid(hold_arm_valid),
    .arm_open(hold_arm_open),
    .arm_time(hold_arm_time),
    .win_sym(hold_win_sym),
    .closing(hold_close),
    .dc_hold(hold_dc_hold),
    .snap_valid(hold_dc_snap_valid),
    .snap_time(hold_dc_snap_time),
    .snap_old(hold_dc_snap_old),
    .close(hold_dc_close)
);
