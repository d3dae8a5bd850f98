rtl/common/kd_ram_tiling_pkg.sv
rtl/common/kd_ram_sp.sv
rtl/common/kd_ram_1r1w.sv
rtl/common/kd_clock_gate.sv
rtl/common/kd_fifo.sv
rtl/common/kd_cordic_rotate.sv
rtl/common/kd_cordic_vector.sv
rtl/common/kd_recip.sv
