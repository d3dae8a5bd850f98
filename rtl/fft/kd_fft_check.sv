// FFT assertions

module kd_fft_check
  import kd_pkg::*;
#(
    parameter int unsigned FFT_LOG2_MAX = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic             flush,
    input logic             idle,
    input logic             window_valid,
    input logic             window_first,
    input logic             window_last,
    input logic [      3:0] window_size_log2,
    input logic [EXP_W-1:0] window_exponent,
    input logic             tone_valid,
    input logic             tone_first,
    input logic             tone_last,
    input logic [      3:0] tone_size_log2,
    input logic             accept,
    input logic             descriptor_push,
    input logic             descriptor_full,
    input logic [      2:0] descriptor_count
);

  localparam int unsigned SMALLEST_LOG2 = 5;
  localparam int unsigned COUNT_W = FFT_LOG2_MAX + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Window burst: track the sample count of the burst in progress
  logic               burst_open;
  logic [COUNT_W-1:0] burst_count;
  logic [        3:0] burst_size;
  logic [  EXP_W-1:0] burst_exponent;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      burst_open  <= 1'b0;
      burst_count <= '0;
    end else if (window_valid && enable) begin
      burst_open  <= !window_last;
      burst_count <= window_first ? COUNT_W'(1) : burst_count + 1'b1;
      if (window_first) begin
        burst_size     <= window_size_log2;
        burst_exponent <= window_exponent;
      end
    end
  end

  a_window_sizes :
  assert property (window_valid && window_first |->
                   int'(window_size_log2) >= SMALLEST_LOG2 && int'(window_size_log2) <= FFT_LOG2_MAX);

  a_window_needs_enable :
  assert property (window_valid |-> enable);

  a_window_contiguous :
  assert property (burst_open |-> window_valid);

  a_window_starts_with_first :
  assert property (window_valid && !burst_open |-> window_first);

  a_window_no_nested_first :
  assert property (window_valid && burst_open |-> !window_first);

  a_window_length :
  assert property (window_valid && burst_open |->
                   window_last == (burst_count == COUNT_W'((1 << burst_size) - 1)));

  a_window_single_sample_never :
  assert property (window_valid && window_first |-> !window_last);

  a_window_constant_fields :
  assert property (window_valid && burst_open |->
                   window_size_log2 == burst_size && window_exponent == burst_exponent);

  // The size may change only while nothing is in flight
  logic [3:0] flight_size;

  always_ff @(posedge clk) begin
    if (descriptor_push) begin
      flight_size <= window_size_log2;
    end
  end

  a_size_steady_in_flight :
  assert property (descriptor_push && descriptor_count != '0 |-> window_size_log2 == flight_size);

  // Descriptor queue
  a_descriptor_room :
  assert property (accept && window_first |-> !descriptor_full);

  // Tones: 2^size per window, first and last at the ends
  logic               tone_open;
  logic [COUNT_W-1:0] tone_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tone_open  <= 1'b0;
      tone_count <= '0;
    end else if (tone_valid) begin
      tone_open  <= !tone_last;
      tone_count <= tone_first ? COUNT_W'(1) : tone_count + 1'b1;
    end
  end

  a_tone_starts_with_first :
  assert property (tone_valid && !tone_open |-> tone_first);

  a_tone_no_nested_first :
  assert property (tone_valid && tone_open |-> !tone_first);

  a_tone_count :
  assert property (tone_valid && tone_open |->
                   tone_last == (tone_count == COUNT_W'((1 << tone_size_log2) - 1)));

  a_tone_needs_enable :
  assert property (tone_valid |-> enable);

  // Idle and the flush
  a_idle_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> idle);

  a_no_tone_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !tone_valid);

  a_idle_means_empty :
  assert property (idle |-> descriptor_count == '0 && !burst_open);

endmodule
