// Burst buffer read start checker binding
bind mch_bbuf mch_formal_bbuf_read_chk u_formal_bbuf_read_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_ready(bbuf_rd_ready),
    .rslot(rslot_q),
    .ram_index(ram_index_q),
    .state(u_seq.state_q),
    .k(u_seq.k_q),
    .job_take(u_seq.job_take),
    .fix(u_seq.fix_now),
    .rec_ready(u_seq.rec_ready),
    .issue(u_seq.issue),
    .win_end(u_seq.win_end),
    .burst_end(u_seq.burst_end),
    .done_valid(bbuf_done_valid),
    .job_ready(bbuf_job_ready),
    .n(u_seq.n_q),
    .remain(u_seq.remain_q),
    .win_start(u_seq.win_start_q),
    .last_k(u_seq.last_k_q)
);
