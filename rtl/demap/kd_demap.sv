// Placeholder for kd_demap

module kd_demap
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_eq_if.dst in,
    kd_llr_if.src out
);

endmodule
