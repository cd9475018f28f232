// Binding of the copy checker to the per-lane modulation copies of the demapper
bind mch_eqdm mch_copy_chk #(
    .WIDTH(2),
    .COPIES(MCH_LLR_NUM)
) u_mod_copy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .copy_load(1'b1),
    .copy_data({
      g_llr[7].mod_s25,
      g_llr[6].mod_s25,
      g_llr[5].mod_s25,
      g_llr[4].mod_s25,
      g_llr[3].mod_s25,
      g_llr[2].mod_s25,
      g_llr[1].mod_s25,
      g_llr[0].mod_s25
    })
);
