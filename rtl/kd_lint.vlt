`verilator_config

// Shared constants: each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kd_pkg.sv"
