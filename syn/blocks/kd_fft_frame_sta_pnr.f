-f rtl/kd_rx_sta.f
syn/blocks/kd_fft_frame_sta_pnr.sv
