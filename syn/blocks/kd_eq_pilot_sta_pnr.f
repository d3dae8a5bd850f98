-f rtl/kd_rx_sta.f
syn/blocks/kd_eq_pilot_sta_pnr.sv
