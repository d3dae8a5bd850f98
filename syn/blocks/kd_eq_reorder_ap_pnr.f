-f rtl/kd_rx_ap.f
syn/blocks/kd_eq_reorder_ap_pnr.sv
