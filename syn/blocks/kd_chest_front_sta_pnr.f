-f rtl/kd_rx_sta.f
syn/blocks/kd_chest_front_sta_pnr.sv
