// Output pass checker binding
bind mch_chest_outp mch_chest_outp_chk u_chest_outp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .hq_full(hq_full),
    .wr_ptr(wr_ptr_q),
    .rel_ptr(rel_ptr_q),
    .rd_ptr(rd_ptr_q),
    .rd_issue(rd_issue),
    .pf_count(pf_count_q),
    .pf_pop(pf_pop),
    .take_pilot(take_pilot),
    .push_pilot(push & is_pilot5),
    .dq_wr(dq_wr_q),
    .dq_rd(dq_rd_q)
);
