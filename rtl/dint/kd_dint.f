rtl/dint/kd_dint.sv
