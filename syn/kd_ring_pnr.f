-f rtl/kd_rx_sta.f
syn/kd_ring_pnr.sv
