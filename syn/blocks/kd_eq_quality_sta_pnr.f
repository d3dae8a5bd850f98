-f rtl/kd_rx_sta.f
syn/blocks/kd_eq_quality_sta_pnr.sv
