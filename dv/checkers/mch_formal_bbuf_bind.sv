// Burst buffer job rule checker binding
bind mch_bbuf mch_formal_bbuf_chk #(
    .NLOG2_W(MCH_NLOG2_W),
    .NLOG2_MIN(MCH_NLOG2_MIN),
    .NLOG2_MAX(MCH_NLOG2_MAX)
) u_formal_bbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(bbuf_job_valid),
    .job_nlog2(bbuf_job_nlog2)
);
