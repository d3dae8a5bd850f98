rtl/agc/kd_power_db.sv
rtl/agc/kd_agc_chain.sv
rtl/agc/kd_agc.sv
