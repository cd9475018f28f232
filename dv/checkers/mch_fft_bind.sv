// FFT checker binding
bind mch_fft mch_fft_chk u_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fft_in_valid(fft_in_valid),
    .fft_in_ready(fft_in_ready),
    .fft_in_first(fft_in_first),
    .fft_in_last(fft_in_last),
    .fft_in_tag(fft_in_tag),
    .fft_out_valid(fft_out_valid),
    .fft_out_ready(fft_out_ready),
    .fft_out_data(fft_out_data),
    .fft_out_bin(fft_out_bin),
    .fft_out_first(fft_out_first),
    .fft_out_last(fft_out_last),
    .fft_out_tag(fft_out_tag),
    .win_open(win_open_q),
    .pad(pad_q),
    .beat_end(beat_end),
    .step(step),
    .step_copy(step_copy),
    .tagq_push(tagq_push),
    .tagq_push_tag(beat_tag),
    .tagq_pop(tagq_pop),
    .tagq_full(tagq_full),
    .tagq_empty(tagq_empty)
);

// the per-chain twiddle copies of each multiplier
bind mch_fft_twiddle mch_copy_chk #(
    .WIDTH(2 * MCH_FFT_TW_W),
    .COPIES(MCH_CHAINS)
) u_twiddle_copy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .copy_load(tw_step),
    .copy_data({
      g_chain[3].tw_im_q,
      g_chain[3].tw_re_q,
      g_chain[2].tw_im_q,
      g_chain[2].tw_re_q,
      g_chain[1].tw_im_q,
      g_chain[1].tw_re_q,
      g_chain[0].tw_im_q,
      g_chain[0].tw_re_q
    })
);
