rtl/common/kd_clock_gate_check.sv
rtl/common/kd_clock_gate_bind.sv
