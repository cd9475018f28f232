// Output pass taking-side checker binding
bind mch_chest_outp mch_chest_take_chk u_chest_take_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stage_valid({vld_q[6], vld_q[5], vld_q[4], vld_q[3], vld_q[2], vld_q[1], vld_q[0]}),
    .pick_pending(pick_vld_q),
    .hrq_push(hrq_push),
    .hrq_pop(hrq_pop),
    .hrq_count(hrq_wr_q - hrq_rd_q)
);
