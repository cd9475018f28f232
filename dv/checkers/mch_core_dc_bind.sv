// DC freeze checker of the core, in both builds
bind mch_core mch_core_dc_chk u_core_dc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .snap_valid(u_cond.cond_dc_snap_valid),
    .snap_time(u_cond.cond_dc_snap_time),
    .close(u_cond.cond_dc_close),
    .bound_hold(u_cond.cond_dc_hold),
    .slot(u_cond.valid_s1),
    .slot_time(u_cond.time_s1),
    .pending(u_cond.dc_pend_q),
    .pending_time(u_cond.dc_time_q),
    .freeze(u_cond.dc_freeze_q)
);
