rtl/agc/kd_agc.sv
