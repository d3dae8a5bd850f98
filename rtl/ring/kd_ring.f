rtl/ring/kd_ring.sv
