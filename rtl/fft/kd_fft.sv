// FFT, radix-2^2 single-path delay feedback

module kd_fft
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_win_if.dst window,
    kd_tone_if.src tones
);

  // Datapath format: input LSB = 1, FRACTION_W guard bits below it
  localparam int unsigned FIXED_SHIFT_MAX = (FFT_LOG2_MAX + 1) / 2;
  localparam int unsigned INTEGER_W = WIN_W + FFT_LOG2_MAX - FIXED_SHIFT_MAX + 1;
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned DATA_W = INTEGER_W + FRACTION_W;
  localparam int unsigned SIZE_W = 4;

  // The pipeline is cut after the multipliers that follow the delays of 64 and of 16, which
  // register their outputs, so each range of stages is a layout block of its own.
  localparam int unsigned FIRST_CUT = FFT_LOG2_MAX - 6;
  localparam int unsigned SECOND_CUT = FFT_LOG2_MAX - 4;

  if (FFT_LOG2_MAX < 7 || FFT_LOG2_MAX > 8) begin : g_bad_size
    $error("kd_fft: FFT_LOG2_MAX must be 7 or 8");
  end

  // Controls shared by the stages
  logic                           clear;
  logic                           advance;
  logic        [      SIZE_W-1:0] size_log2;
  logic        [FFT_LOG2_MAX-1:0] filled_slots;

  // Nodes at the cuts
  logic                           head_valid;
  logic                           head_first;
  logic signed [      DATA_W-1:0] head_re      [CHAINS];
  logic signed [      DATA_W-1:0] head_im      [CHAINS];
  logic                           first_valid;
  logic                           first_first;
  logic signed [      DATA_W-1:0] first_re     [CHAINS];
  logic signed [      DATA_W-1:0] first_im     [CHAINS];
  logic                           second_valid;
  logic                           second_first;
  logic signed [      DATA_W-1:0] second_re    [CHAINS];
  logic signed [      DATA_W-1:0] second_im    [CHAINS];
  logic                           tail_valid;
  logic                           tail_first;
  logic signed [      DATA_W-1:0] tail_re      [CHAINS];
  logic signed [      DATA_W-1:0] tail_im      [CHAINS];

  kd_fft_frame #(
      .CHAINS      (CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .FRACTION_W  (FRACTION_W),
      .DATA_W      (DATA_W),
      .SIZE_W      (SIZE_W)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .unit_enable     (unit.enable),
      .unit_flush      (unit.flush),
      .unit_idle       (unit.idle),
      .window_valid    (window.valid),
      .window_first    (window.first),
      .window_last     (window.last),
      .window_re       (window.re),
      .window_im       (window.im),
      .window_size_log2(window.size_log2),
      .window_exponent (window.exponent),
      .window_tag      (window.tag),
      .tones_valid     (tones.valid),
      .tones_first     (tones.first),
      .tones_last      (tones.last),
      .tones_bin       (tones.bin),
      .tones_re        (tones.re),
      .tones_im        (tones.im),
      .tones_size_log2 (tones.size_log2),
      .tones_exponent  (tones.exponent),
      .tones_tag       (tones.tag),
      .clear           (clear),
      .advance         (advance),
      .size_log2       (size_log2),
      .filled_slots    (filled_slots),
      .head_valid      (head_valid),
      .head_first      (head_first),
      .head_re         (head_re),
      .head_im         (head_im),
      .tail_valid      (tail_valid),
      .tail_first      (tail_first),
      .tail_re         (tail_re),
      .tail_im         (tail_im)
  );

  kd_fft_stages #(
      .CHAINS      (CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_W      (DATA_W),
      .SIZE_W      (SIZE_W),
      .FIRST_STAGE (0),
      .LAST_STAGE  (FIRST_CUT)
  ) u_first_stages (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .advance     (advance),
      .size_log2   (size_log2),
      .filled_slots(filled_slots),
      .in_valid    (head_valid),
      .in_first    (head_first),
      .in_re       (head_re),
      .in_im       (head_im),
      .out_valid   (first_valid),
      .out_first   (first_first),
      .out_re      (first_re),
      .out_im      (first_im)
  );

  kd_fft_stages #(
      .CHAINS      (CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_W      (DATA_W),
      .SIZE_W      (SIZE_W),
      .FIRST_STAGE (FIRST_CUT),
      .LAST_STAGE  (SECOND_CUT)
  ) u_middle_stages (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .advance     (advance),
      .size_log2   (size_log2),
      .filled_slots(filled_slots),
      .in_valid    (first_valid),
      .in_first    (first_first),
      .in_re       (first_re),
      .in_im       (first_im),
      .out_valid   (second_valid),
      .out_first   (second_first),
      .out_re      (second_re),
      .out_im      (second_im)
  );

  kd_fft_stages #(
      .CHAINS      (CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_W      (DATA_W),
      .SIZE_W      (SIZE_W),
      .FIRST_STAGE (SECOND_CUT),
      .LAST_STAGE  (FFT_LOG2_MAX)
  ) u_last_stages (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .advance     (advance),
      .size_log2   (size_log2),
      .filled_slots(filled_slots),
      .in_valid    (second_valid),
      .in_first    (second_first),
      .in_re       (second_re),
      .in_im       (second_im),
      .out_valid   (tail_valid),
      .out_first   (tail_first),
      .out_re      (tail_re),
      .out_im      (tail_im)
  );

endmodule
