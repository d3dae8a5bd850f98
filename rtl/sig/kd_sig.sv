// Placeholder for kd_sig

module kd_sig
  import kd_pkg::*;
#(
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned MAX_MCS = 9
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_table_if.sig tables,
    kd_det_if.sink detection,
    kd_eq_status_if.sink eq_status,
    kd_bit_if.dst bits,
    kd_sig_if.sig result,
    kd_event_if.src event_out
);

endmodule
