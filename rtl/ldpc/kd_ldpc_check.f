-f rtl/ldpc/kd_ldpc_core_check.f
rtl/ldpc/kd_ldpc_check.sv
rtl/ldpc/kd_ldpc_bind.sv
rtl/ldpc/kd_ldpc_handoff_check.sv
rtl/ldpc/kd_ldpc_handoff_bind.sv
rtl/ldpc/kd_ldpc_assemble_check.sv
rtl/ldpc/kd_ldpc_assemble_bind.sv
