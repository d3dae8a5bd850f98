// Placeholder for kd_chest

module kd_chest
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_tone_if.dst tones,
    kd_sig_if.sink sig_result,
    kd_weight_if.chest weights,
    kd_sto_if.src timing_offset
);

endmodule
