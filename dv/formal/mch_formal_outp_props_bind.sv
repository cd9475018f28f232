// Bind of the output pass's proof properties
bind mch_chest_outp mch_formal_outp_props #(
    .STAGES(STAGES)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .cy_valid(outp_cy_valid),
    .cy_ready(outp_cy_ready),
    .in_mark(outp_cy_data[1:0]),
    .term_ack(outp_term_ack),
    .out_valid(outp_out_valid),
    .out_ready(outp_out_ready),
    .out_mark(outp_out_y[1:0]),
    .stage_valid({vld_q[7], vld_q[6], vld_q[5], vld_q[4], vld_q[3], vld_q[2], vld_q[1], vld_q[0]}),
    .stage_mark({y_q[7][1:0], y_q[6][1:0], y_q[5][1:0], y_q[4][1:0], y_q[3][1:0], y_q[2][1:0], y_q[1][1:0],
                 y_q[0][1:0]})
);
