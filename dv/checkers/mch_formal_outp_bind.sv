// Channel estimator output pass checker binding
bind mch_chest_outp mch_formal_outp_chk #(
    .MAX_AGE(MCH_CHEST_HOLD_DEPTH + 13),
    .Y_W(MCH_CHAINS * MCH_CPLX_W)
) u_formal_outp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cy_valid(outp_cy_valid),
    .cy_ready(outp_cy_ready),
    .cy_y(outp_cy_data),
    .term_ack(outp_term_ack),
    .out_valid(outp_out_valid),
    .out_ready(outp_out_ready),
    .out_y(outp_out_y),
    .in_flight(8'(vld_q[0]) + 8'(vld_q[1]) + 8'(vld_q[2]) + 8'(vld_q[3]) + 8'(vld_q[4]) +
               8'(vld_q[5]) + 8'(vld_q[6]) + 8'(vld_q[7]) + 8'(vld_q[8]) + 8'(vld_q[9]) +
               8'(7'(u_release.wr_ptr_q - u_release.rd_ptr_q)) + 8'(u_release.rd_pipe_q[0]) +
               8'(u_release.rd_pipe_q[1]) + 8'(u_release.pf_count_q) + 8'(u_release.vb_q[0]) +
               8'(u_release.vb_q[1]) + 8'(u_release.vb_q[2]) + 8'(u_release.vb_q[3]) +
               8'(u_release.vb_q[4]) + 8'(u_release.vb_q[5])),
    .waiting(8'(vld_q[0]) + 8'(vld_q[1]) + 8'(vld_q[2]) + 8'(vld_q[3]) + 8'(vld_q[4]) +
             8'(vld_q[5]) + 8'(vld_q[6]) + 8'(vld_q[7]) + 8'(vld_q[8]) + 8'(vld_q[9]) +
             8'(7'(u_release.wr_ptr_q - u_release.rel_ptr_q)))
);
