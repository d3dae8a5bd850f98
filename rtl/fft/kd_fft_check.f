rtl/fft/kd_fft_check.sv
rtl/fft/kd_fft_bind.sv
