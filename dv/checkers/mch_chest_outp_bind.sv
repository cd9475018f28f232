// Output pass checker binding
bind mch_chest_release mch_chest_outp_chk u_chest_outp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(rel_push),
    .push_bad(rel_bad),
    .push_half_end(half_end),
    .seg_open(seg_open_q),
    .seg_dist(seg_dist_q),
    .hq_full(hq_full),
    .wr_ptr(wr_ptr_q),
    .rel_ptr(rel_ptr_q),
    .rd_ptr(rd_ptr_q),
    .rd_issue(rd_issue),
    .rd_pipe(rd_pipe_q),
    .pf_count(pf_count_q),
    .pf_wr(pf_wr_q),
    .pf_rd(pf_rd_q),
    .pf_pop(pf_pop),
    .take_pilot(take_pilot),
    .push_pilot(rel_push & push_pilot),
    .dq_wr(dq_wr_q),
    .dq_rd(dq_rd_q)
);
