-f rtl/kd_rx_ap.f
syn/blocks/kd_fft_frame_ap_pnr.sv
