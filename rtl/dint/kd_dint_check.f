rtl/dint/kd_dint_check.sv
rtl/dint/kd_dint_bind.sv
