rtl/sig/kd_sig_check.sv
rtl/sig/kd_sig_bind.sv
