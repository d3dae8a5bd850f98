rtl/agc/kd_agc_check.sv
rtl/agc/kd_agc_bind.sv
