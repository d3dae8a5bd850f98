// Channel estimator checker

module kd_chest_check
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    input logic read_enable,
    input logic read_valid,
    input logic estimate_ready,
    input logic offset_valid,
    input logic weights_write,
    input logic vector_start,
    input logic vector_valid,
    input logic rotate_start,
    input logic rotate_valid,
    input logic recip_start,
    input logic recip_valid
);

  // Weight reads only against a complete estimate
  a_read_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_enable |-> estimate_ready);

  // Reads and the weights pass never meet on the one port
  a_read_not_during_write :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_enable |-> !weights_write);

  // Read data two cycles after the request
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   read_enable && enable ##1 enable |-> ##1 read_valid);

  // One timing offset per estimate
  a_offset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || flush) offset_valid |=> !offset_valid);

  // Count the CORDIC and reciprocal results in flight
  localparam int unsigned FLIGHT_W = 6;

  logic [FLIGHT_W-1:0] vector_in_flight;
  logic [FLIGHT_W-1:0] rotate_in_flight;
  logic [FLIGHT_W-1:0] recip_in_flight;

  // Keep the angle count through a flush, because that CORDIC has no flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_in_flight <= '0;
    end else if (enable) begin
      vector_in_flight <= vector_in_flight + FLIGHT_W'(vector_start) - FLIGHT_W'(vector_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rotate_in_flight <= '0;
      recip_in_flight  <= '0;
    end else if (enable) begin
      rotate_in_flight <= rotate_in_flight + FLIGHT_W'(rotate_start) - FLIGHT_W'(rotate_valid);
      recip_in_flight  <= recip_in_flight + FLIGHT_W'(recip_start) - FLIGHT_W'(recip_valid);
    end
  end

  // A timing offset never meets an angle left from an earlier LTF1B
  a_vector_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enable && vector_start |-> vector_in_flight == '0);

  // No weight pass result leaves that entered before a flush
  a_rotate_valid_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enable && !flush && rotate_valid |-> rotate_in_flight != '0);

  a_recip_valid_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enable && !flush && recip_valid |-> recip_in_flight != '0);

endmodule
