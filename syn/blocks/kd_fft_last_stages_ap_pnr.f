-f rtl/kd_rx_ap.f
syn/blocks/kd_fft_last_stages_ap_pnr.sv
