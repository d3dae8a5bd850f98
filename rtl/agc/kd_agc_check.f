rtl/agc/kd_agc_check.sv
rtl/agc/kd_agc_bind.sv
rtl/agc/kd_agc_chain_check.sv
rtl/agc/kd_agc_chain_bind.sv
