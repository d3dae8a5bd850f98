-f rtl/kd_rx_sta.f
syn/blocks/kd_fft_middle_stages_sta_pnr.sv
