// Skid stage checker binding, on every instance
bind mch_skid mch_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .skid_in_valid(skid_in_valid),
    .skid_in_ready(skid_in_ready),
    .skid_in_data(skid_in_data),
    .skid_out_valid(skid_out_valid),
    .skid_out_ready(skid_out_ready),
    .skid_out_data(skid_out_data),
    .spare_valid(spare_valid_q)
);
