// Bind of the snapshot port rate properties
bind mch_chest_pass mch_formal_chest_snap_props u_formal_snap_props (
    .clk(clk),
    .rst_n(rst_n),
    .arrive({
      ctrl_q[1][CTRL_D-1][CW_SNAP1],
      ctrl_q[1][CTRL_D-1][CW_SNAP0],
      ctrl_q[0][CTRL_D-1][CW_SNAP1],
      ctrl_q[0][CTRL_D-1][CW_SNAP0]
    }),
    .queue(snap_vld_q),
    .block(pass_snap_block),
    .pass_valid(pass_snap_valid)
);
