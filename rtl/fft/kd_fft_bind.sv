// FFT checker binding

bind kd_fft_frame kd_fft_check #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_kd_fft_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (unit_enable),
    .flush           (unit_flush),
    .idle            (unit_idle),
    .window_valid    (window_valid),
    .window_first    (window_first),
    .window_last     (window_last),
    .window_size_log2(window_size_log2),
    .window_exponent (window_exponent),
    .tone_valid      (tones_valid),
    .tone_first      (tones_first),
    .tone_last       (tones_last),
    .tone_size_log2  (tones_size_log2),
    .accept          (accept),
    .descriptor_push (accept && window_first),
    .descriptor_full (descriptor_full),
    .descriptor_count(descriptor_count)
);
