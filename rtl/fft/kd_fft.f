rtl/fft/kd_fft.sv
