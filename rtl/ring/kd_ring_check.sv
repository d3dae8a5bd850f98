// Sample ring assertions

module kd_ring_check #(
    parameter int unsigned WORD_ADDR_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enable,
    input logic                   sample_valid,
    input logic                   write_pending,
    input logic                   det_request,
    input logic                   det_grant,
    input logic                   det_read_valid,
    input logic                   cfo_request,
    input logic [WORD_ADDR_W-1:0] cfo_address,
    input logic                   cfo_grant,
    input logic                   cfo_read_valid,
    input logic                   burst_request,
    input logic [WORD_ADDR_W-1:0] burst_address,
    input logic                   burst_grant,
    input logic                   burst_read_valid
);

  logic any_grant;

  assign any_grant = det_grant || cfo_grant || burst_grant;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Grants
  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst_n |-> !any_grant);

  a_one_grant :
  assert property ($onehot0({det_grant, cfo_grant, burst_grant}));

  a_grant_needs_enable :
  assert property (any_grant |-> enable);

  a_write_first :
  assert property (write_pending |-> !any_grant);

  a_det_grant_requested :
  assert property (det_grant |-> det_request && !cfo_request && !burst_request);

  a_cfo_grant_requested :
  assert property (cfo_grant |-> cfo_request && !burst_request);

  a_burst_grant_requested :
  assert property (burst_grant |-> burst_request);

  // Read latency of exactly two cycles while enabled
  a_det_latency :
  assert property (det_grant ##1 enable ##1 enable |-> det_read_valid);

  a_cfo_latency :
  assert property (cfo_grant ##1 enable ##1 enable |-> cfo_read_valid);

  a_burst_latency :
  assert property (burst_grant ##1 enable ##1 enable |-> burst_read_valid);

  a_det_read_granted :
  assert property (det_read_valid && $past(enable) && $past(enable, 2) |-> $past(det_grant, 2));

  a_cfo_read_granted :
  assert property (cfo_read_valid && $past(enable) && $past(enable, 2) |-> $past(cfo_grant, 2));

  a_burst_read_granted :
  assert property (burst_read_valid && $past(enable) && $past(enable, 2) |-> $past(burst_grant, 2));

  // Readers hold the request until the grant. The detector withdraws its request when its
  // enable drops, so its port is checked by the detector's checker.
  a_cfo_request_held :
  assert property (cfo_request && !cfo_grant |=> cfo_request && $stable(cfo_address));

  a_burst_request_held :
  assert property (burst_request && !burst_grant |=> burst_request && $stable(burst_address));

  // The one-cycle write slot needs samples at least four cycles apart
  a_sample_spacing :
  assert property (enable && sample_valid |=> !sample_valid ##1 !sample_valid ##1 !sample_valid);

endmodule
