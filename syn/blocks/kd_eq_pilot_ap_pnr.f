-f rtl/kd_rx_ap.f
syn/blocks/kd_eq_pilot_ap_pnr.sv
