// Read-modify-write engine checker binding
bind mch_acq_pairram mch_acq_pairram_chk u_pairram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pr_restart(pr_restart),
    .pr_req_valid(pr_req_valid),
    .pr_req_odd(pr_req_odd),
    .pr_req_start(pr_req_start),
    .pr_req_last(pr_req_last),
    .pr_out_valid(pr_out_valid),
    .pr_scan_valid(pr_scan_valid),
    .req_read(req_read),
    .ram_we(ram_we),
    .wpend_q(wpend_q),
    .out_valid_q(out_valid_q),
    .out_odd_q(out_odd_q),
    .out_last_q(out_last_q)
);
