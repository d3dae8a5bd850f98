-f rtl/kd_rx_ap.f
syn/blocks/kd_chest_weights_ap_pnr.sv
