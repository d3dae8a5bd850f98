// Gain loop assertions of one chain

module kd_agc_chain_check
  import kd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              enable,
    input logic              flush,
    input logic              agc_enable,
    input logic              freeze,
    input logic              decide,
    input logic              backoff,
    input logic              acquiring,
    input logic              starting,
    input logic [GAIN_W-1:0] gain,
    input logic [GAIN_W-1:0] next_gain,
    input logic [GAIN_W-1:0] sample_gain_low,
    input logic [GAIN_W-1:0] sample_gain_high
);

  localparam int unsigned COUNT_W = 9;
  localparam logic [COUNT_W-1:0] BACKOFF_WINDOWS = COUNT_W'(255);

  logic [COUNT_W-1:0] steady_windows;
  logic               backoff_taken;
  logic [ GAIN_W-1:0] gain_before;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count listen windows since the last gain step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steady_windows <= '0;
    end else if (enable) begin
      if (flush || freeze || !agc_enable || acquiring || (next_gain != gain)) begin
        steady_windows <= '0;
      end else if (decide && (steady_windows != '1)) begin
        steady_windows <= steady_windows + 1'b1;
      end
    end
  end

  assign backoff_taken = enable && agc_enable && !freeze && decide && backoff;

  // Expect 255 quiet windows before a back-off
  a_backoff_spacing :
  assert property (backoff_taken |-> steady_windows >= BACKOFF_WINDOWS);

  // Step down by exactly 1 dB
  a_backoff_step :
  assert property (backoff_taken |-> (gain == '0) || (next_gain == gain - 1'b1));

  // Start no acquisition from a start step
  a_start_no_acquire :
  assert property (starting && !acquiring |=> !acquiring);

  // Keep a back-off out of acquisition
  a_backoff_listen :
  assert property (backoff_taken |=> !acquiring);

  // Report a sample index range that holds the index in use, and the old one after a change
  a_sample_gain_current :
  assert property ((sample_gain_low <= gain) && (gain <= sample_gain_high));

  always_ff @(posedge clk) begin
    gain_before <= gain;
  end

  a_sample_gain_change :
  assert property (enable && (next_gain != gain) |=> (sample_gain_low <= gain_before)
      && (gain_before <= sample_gain_high));

endmodule
