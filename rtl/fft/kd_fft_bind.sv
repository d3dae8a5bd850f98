// FFT checker binding

bind kd_fft kd_fft_check #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_kd_fft_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (unit.enable),
    .flush           (unit.flush),
    .idle            (unit.idle),
    .window_valid    (window.valid),
    .window_first    (window.first),
    .window_last     (window.last),
    .window_size_log2(window.size_log2),
    .window_exponent (window.exponent),
    .tone_valid      (tones.valid),
    .tone_first      (tones.first),
    .tone_last       (tones.last),
    .tone_size_log2  (tones.size_log2),
    .accept          (accept),
    .descriptor_push (accept && window.first),
    .descriptor_full (descriptor_full),
    .descriptor_count(descriptor_count)
);
