// Channel estimator output pass checker binding
bind mch_chest_outp mch_formal_outp_chk #(
    .STAGES(STAGES),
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
    .stage_valid({vld_q[7], vld_q[6], vld_q[5], vld_q[4], vld_q[3], vld_q[2], vld_q[1], vld_q[0]})
);
