// Placeholder for kd_eq

module kd_eq
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned FFT_LOG2_MAX = 8
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_tone_if.dst tones,
    kd_weight_if.eq weights,
    kd_table_if.eq tables,
    kd_sig_if.sink sig_result,
    kd_eq_if.src out,
    kd_eq_status_if.eq status
);

endmodule
