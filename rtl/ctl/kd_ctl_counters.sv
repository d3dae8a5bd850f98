// Duty and event counters

module kd_ctl_counters
  import kd_pkg::*;
#(
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic unit_enable[NUM_UNITS],
    input logic event_pulse[NUM_EVENT_COUNTERS],

    output logic [COUNT_W-1:0] duty_count[NUM_UNITS],
    output logic [COUNT_W-1:0] event_count[NUM_EVENT_COUNTERS]
);

  // Count enabled cycles, saturating
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_duty
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        duty_count[unit] <= '0;
      end else if (unit_enable[unit] && (duty_count[unit] != '1)) begin
        duty_count[unit] <= duty_count[unit] + 1'b1;
      end
    end
  end

  // Count events, saturating
  for (genvar counter = 0; counter < NUM_EVENT_COUNTERS; counter++) begin : g_event
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        event_count[counter] <= '0;
      end else if (event_pulse[counter] && (event_count[counter] != '1)) begin
        event_count[counter] <= event_count[counter] + 1'b1;
      end
    end
  end

endmodule
