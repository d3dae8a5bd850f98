`verilator_config

// Shared constants: each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kd_pkg.sv"

// The decoder reads the symbol boundary and the symbol type only to follow a 1 MHz SIG, and
// neither the data index nor all the data beats' boundaries
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kd_code_if.sv" -match "*symbol_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kd_code_if.sv" -match "*'tag'*"

// The read latency names the fixed delay that both sides of the weight port are built for
lint_off -rule UNUSEDPARAM -file "*rtl/if/kd_weight_if.sv" -match "*READ_LATENCY*"

// The estimator reports its noise for observation; the equalizer works from the CSI
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kd_weight_if.sv" -match "*'noise'*"

// The schedule ROM carries the tables of both builds and the cycle figures that the benches read
lint_off -rule UNUSEDPARAM -file "*rtl/ldpc/kd_ldpc_rom_pkg.sv"
