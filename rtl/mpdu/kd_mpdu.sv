// Placeholder for kd_mpdu

module kd_mpdu
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_sig_if.sink sig_result,
    kd_bit_if.dst bits,
    kd_axis_if.master axis,
    kd_event_if.src event_out
);

endmodule
