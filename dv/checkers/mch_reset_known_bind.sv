// Burst configuration latched per bank or per burst, which the reset clears
bind mch_chest mch_reset_known_chk #(
    .WIDTH(2 * (MCH_NLOG2_W + MCH_CHEST_DF_W + MCH_DESC_PPERIOD_W + MCH_CHEST_PAT_NUM * MCH_PAT_W +
        MCH_CHEST_RHO_W + MCH_CHEST_SHIFT_W + MCH_CHAINS * MCH_NV_W + 1))
) u_reset_known_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state({bank_nlog2_q, bank_df_q, bank_period_q, bank_pattern_q, bank_rho_q, bank_shift_q, bank_nv_q,
            bank_tset_q})
);

bind mch_ioff mch_reset_known_chk #(
    .WIDTH(1 + MCH_CHAINS + MCH_FRAC_W)
) u_reset_known_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state({tset_q, mask_q, frac_q})
);
