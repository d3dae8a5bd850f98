-f rtl/kd_rx_sta.f
syn/blocks/kd_eq_schedule_sta_pnr.sv
