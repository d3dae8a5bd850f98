// Detector assertions

module kd_det_check #(
    parameter int unsigned WORD_ADDR_W   = 8,
    parameter int unsigned WORD_NUMBER_W = 22,
    parameter int unsigned RISE_W        = 13
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enable,
    input logic                            restart,
    input logic                            detect,
    input logic                            ready,
    input logic                            sum_valid,
    input logic                            sum_complete,
    input logic                            early_valid,
    input logic                            sums_known,
    input logic                            rise_known,
    input logic signed [       RISE_W-1:0] early_reference,
    input logic                            qualified,
    input logic                            qualified_power_low,
    input logic                            peak_power_low,
    input logic                            request,
    input logic        [  WORD_ADDR_W-1:0] word_address,
    input logic                            grant,
    input logic                            read_valid,
    input logic                            return_expected,
    input logic        [WORD_NUMBER_W-1:0] read_distance,
    input logic                            angle_start,
    input logic                            angle_valid
);

  localparam int unsigned RING_WORDS = 1 << WORD_ADDR_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reports
  a_detect_enabled_ready :
  assert property (detect |-> $past(enable) && ready);

  a_detect_pulse :
  assert property (detect |=> !detect);

  a_not_ready_after_restart :
  assert property (restart |=> !ready);

  a_not_ready_on_entry :
  assert property (enable && !$past(enable) |-> !ready);

  // A complete window always has a power history written since the restart
  a_early_before_complete :
  assert property (sum_valid && sum_complete |-> early_valid);

  // No unknown value reaches the sums, such as a ring word never written since reset
  a_sums_known :
  assert property (sum_valid |-> sums_known);

  a_rise_known :
  assert property (sum_valid && sum_complete |-> rise_known);

  // Rise check floor
  a_reference_floor :
  assert property (sum_valid && sum_complete |-> early_reference >= 0);

  // A window below the least power never qualifies nor becomes the reported peak
  a_low_power_unqualified :
  assert property (qualified |-> !qualified_power_low);

  a_low_power_unreported :
  assert property (detect |-> !peak_power_low);

  // Ring port
  a_request_enabled :
  assert property (request |-> enable && !restart);

  a_request_held :
  assert property (request && !grant ##1 enable && !restart |-> request && $stable(word_address));

  // A tap read finds its word still in the ring
  a_read_in_ring :
  assert property (request && grant |-> read_distance < WORD_NUMBER_W'(RING_WORDS));

  // Check a return only outside a restart, which discards reads granted before the enable fell
  a_return_on_time :
  assert property (enable && !restart && return_expected |-> read_valid);

  // Count the arctangents in flight, which neither a restart nor a flush clears
  localparam int unsigned FLIGHT_W = 5;

  logic [FLIGHT_W-1:0] angle_in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_in_flight <= '0;
    end else if (enable) begin
      angle_in_flight <= angle_in_flight + FLIGHT_W'(angle_start) - FLIGHT_W'(angle_valid);
    end
  end

  // A report never meets an angle left from before a restart
  a_angle_start_empty :
  assert property (enable && angle_start |-> angle_in_flight == '0);

endmodule
