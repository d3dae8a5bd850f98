// Placeholder for kd_ring

module kd_ring
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned RING_LOG2 = 10
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_sample_if.dst samples,
    kd_ring_rd_if.ring det_port,
    kd_ring_rd_if.ring cfo_port,
    kd_ring_rd_if.ring burst_port
);

endmodule
