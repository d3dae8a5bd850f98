rtl/ring/kd_ring_check.sv
rtl/ring/kd_ring_bind.sv
