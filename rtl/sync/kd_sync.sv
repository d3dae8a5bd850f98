// Placeholder for kd_sync

module kd_sync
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
    kd_det_if.sink detection,
    kd_ring_rd_if.reader cfo_ring,
    kd_ring_rd_if.reader burst_ring,
    kd_sto_if.dst timing_offset,
    kd_sig_if.sink sig_result,
    kd_eq_status_if.sink eq_status,
    kd_win_if.src window,
    kd_sync_if.sync status
);

endmodule
