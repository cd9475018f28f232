// Burst configuration latched per burst, which the reset clears
bind mch_ioff mch_reset_known_chk #(
    .WIDTH(1 + MCH_CHAINS + MCH_FRAC_W)
) u_reset_known_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state({tset_q, mask_q, frac_q})
);
