rtl/ldpc/kd_ldpc_core_check.sv
rtl/ldpc/kd_ldpc_core_bind.sv
rtl/ldpc/kd_ldpc_lines_check.sv
rtl/ldpc/kd_ldpc_lines_bind.sv
