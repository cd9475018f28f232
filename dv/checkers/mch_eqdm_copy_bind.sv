// Bindings of the copy checker to the demapper's register copies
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

bind mch_eqdm mch_copy_chk #(
    .WIDTH(MCH_EQ_EXP_W),
    .COPIES(MCH_LLR_NUM)
) u_shift_copy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .copy_load(1'b1),
    .copy_data({
      g_llr[7].shift_s25,
      g_llr[6].shift_s25,
      g_llr[5].shift_s25,
      g_llr[4].shift_s25,
      g_llr[3].shift_s25,
      g_llr[2].shift_s25,
      g_llr[1].shift_s25,
      g_llr[0].shift_s25
    })
);

bind mch_eqdm mch_copy_chk #(
    .WIDTH(MCH_EQ_GAIN_W),
    .COPIES(2 * 4)
) u_gain_copy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .copy_load(1'b1),
    .copy_data({
      g_scale[7].gain_s24,
      g_scale[6].gain_s24,
      g_scale[5].gain_s24,
      g_scale[4].gain_s24,
      g_scale[3].gain_s24,
      g_scale[2].gain_s24,
      g_scale[1].gain_s24,
      g_scale[0].gain_s24
    })
);
