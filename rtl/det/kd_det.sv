// Placeholder for kd_det

module kd_det
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned RING_LOG2 = 10
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_sample_if.dst samples,
    kd_ring_rd_if.reader ring,
    kd_det_if.det report
);

endmodule
