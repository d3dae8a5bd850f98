rtl/sig/kd_sig_rate_pkg.sv
rtl/sig/kd_sig.sv
