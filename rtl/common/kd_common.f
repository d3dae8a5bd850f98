rtl/common/kd_ram_sp.sv
rtl/common/kd_ram_1r1w.sv
rtl/common/kd_fifo.sv
