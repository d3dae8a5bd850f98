[options]
mode prove

[engines]
abc pdr

[script]
read_slang kd_pkg.sv kd_unit_if.sv kd_sig_if.sv kd_ldpc_status_if.sv kd_ldpc_core_pkg.sv kd_clock_gate_formal.sv kd_ldpc_lines.sv kd_ldpc_line_select.sv kd_ldpc_banks.sv kd_ldpc_handoff.sv kd_ldpc_handoff_check.sv kd_ldpc_handoff_formal.sv --top kd_ldpc_handoff_formal
prep -top kd_ldpc_handoff_formal

[files]
rtl/pkg/kd_pkg.sv
rtl/if/kd_unit_if.sv
rtl/if/kd_sig_if.sv
rtl/if/kd_ldpc_status_if.sv
rtl/ldpc/kd_ldpc_core_pkg.sv
dv/formal/ldpc/kd_clock_gate_formal.sv
rtl/ldpc/kd_ldpc_lines.sv
rtl/ldpc/kd_ldpc_line_select.sv
rtl/ldpc/kd_ldpc_banks.sv
rtl/ldpc/kd_ldpc_handoff.sv
rtl/ldpc/kd_ldpc_handoff_check.sv
dv/formal/ldpc/kd_ldpc_handoff_formal.sv
