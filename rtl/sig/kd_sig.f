rtl/sig/kd_sig.sv
