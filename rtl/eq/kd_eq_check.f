rtl/eq/kd_eq_check.sv
rtl/eq/kd_eq_bind.sv
