-f rtl/kd_rx_ap.f
syn/blocks/kd_eq_combine_ap_pnr.sv
