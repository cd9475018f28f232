// FFT checker binding
bind mch_fft mch_fft_chk u_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fft_in_valid(fft_in_valid),
    .fft_in_ready(fft_in_ready),
    .fft_in_first(fft_in_first),
    .fft_in_last(fft_in_last),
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
    .tagq_push(tagq_push),
    .tagq_pop(tagq_pop),
    .tagq_full(tagq_full),
    .tagq_empty(tagq_empty)
);
