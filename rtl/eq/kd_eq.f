rtl/eq/kd_eq_reorder.sv
rtl/eq/kd_eq_pilot.sv
rtl/eq/kd_eq.sv
