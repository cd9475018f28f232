// Burst buffer checker binding
bind mch_bbuf mch_bbuf_chk u_bbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(bbuf_job_valid),
    .job_ready(bbuf_job_ready),
    .job_ctx(bbuf_job_ctx),
    .job_start(bbuf_job_start),
    .rd_valid(bbuf_rd_valid),
    .rd_ready(bbuf_rd_ready),
    .rd_data(bbuf_rd_data),
    .rd_rel(bbuf_rd_rel),
    .rd_first(bbuf_rd_first),
    .rd_last(bbuf_rd_last),
    .rd_tag(bbuf_rd_tag),
    .done_valid(bbuf_done_valid),
    .queue_count(count_q),
    .neg_cp(u_seq.neg_cp_q)
);
