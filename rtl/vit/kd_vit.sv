// Placeholder for kd_vit

module kd_vit
  import kd_pkg::*;
#(
    parameter int unsigned LAYERS = 2
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_sig_if.sink sig_result,
    kd_code_if.dst in,
    kd_bit_if.src out
);

endmodule
