rtl/eq/kd_eq.sv
