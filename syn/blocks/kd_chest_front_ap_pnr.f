-f rtl/kd_rx_ap.f
syn/blocks/kd_chest_front_ap_pnr.sv
