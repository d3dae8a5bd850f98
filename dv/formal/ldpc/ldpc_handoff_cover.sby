[options]
mode cover
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -D KD_HANDOFF_COVER kd_pkg.sv kd_unit_if.sv kd_sig_if.sv kd_ldpc_status_if.sv kd_ldpc_core_pkg.sv kd_ldpc_handoff.sv kd_ldpc_handoff_check.sv kd_ldpc_handoff_formal.sv --top kd_ldpc_handoff_formal
prep -top kd_ldpc_handoff_formal

[files]
rtl/pkg/kd_pkg.sv
rtl/if/kd_unit_if.sv
rtl/if/kd_sig_if.sv
rtl/if/kd_ldpc_status_if.sv
rtl/ldpc/kd_ldpc_core_pkg.sv
rtl/ldpc/kd_ldpc_handoff.sv
rtl/ldpc/kd_ldpc_handoff_check.sv
dv/formal/ldpc/kd_ldpc_handoff_formal.sv
