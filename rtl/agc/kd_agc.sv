// Placeholder for kd_agc

module kd_agc
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_sample_if.dst samples,
    kd_agc_if.agc status
);

endmodule
