rtl/fft/kd_fft_twiddle_rom.sv
rtl/fft/kd_fft_delay.sv
rtl/fft/kd_fft_stage.sv
rtl/fft/kd_fft_multiply.sv
rtl/fft/kd_fft_stages.sv
rtl/fft/kd_fft_frame.sv
rtl/fft/kd_fft.sv
