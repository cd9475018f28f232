// Derotator checker binding
bind mch_derot mch_derot_chk u_derot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(derot_in_valid),
    .in_ready(derot_in_ready),
    .in_data(derot_in_data),
    .in_rel(derot_in_rel),
    .in_first(derot_in_first),
    .in_last(derot_in_last),
    .in_tag(derot_in_tag),
    .in_freq(derot_in_freq),
    .out_valid(derot_out_valid),
    .out_ready(derot_out_ready),
    .out_data(derot_out_data),
    .out_first(derot_out_first),
    .out_last(derot_out_last),
    .out_tag(derot_out_tag),
    .occupancy(occ_q),
    .queue_count(count_q)
);
