-f rtl/kd_rx_sta.f
syn/blocks/kd_chest_weights_sta_pnr.sv
