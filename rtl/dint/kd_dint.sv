// Placeholder for kd_dint

module kd_dint
  import kd_pkg::*;
#(
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned STEPS = 4
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_sig_if.sink sig_result,
    kd_llr_if.dst in,
    kd_code_if.src out
);

endmodule
