// FFT frame layout block, station build
// Written by syn/gen_blocks.py from rtl/fft/kd_fft.sv, not by hand

module kd_fft_frame_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 1,
    localparam int unsigned FFT_LOG2_MAX = 7,
    localparam int unsigned FIXED_SHIFT_MAX = (FFT_LOG2_MAX + 1) / 2,
    localparam int unsigned INTEGER_W = WIN_W + FFT_LOG2_MAX - FIXED_SHIFT_MAX + 1,
    localparam int unsigned FRACTION_W = 6,
    localparam int unsigned DATA_W = INTEGER_W + FRACTION_W,
    localparam int unsigned SIZE_W = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     unit_enable,
    input  logic                     unit_flush,
    output logic                     unit_idle,
    input  logic                     window_valid,
    input  logic                     window_first,
    input  logic                     window_last,
    input  logic signed [WIN_W-1:0]  window_re[CHAINS],
    input  logic signed [WIN_W-1:0]  window_im[CHAINS],
    input  logic [SIZE_W-1:0]        window_size_log2,
    input  logic [EXP_W-1:0]         window_exponent,
    input  kd_sym_tag_t              window_tag,
    output logic                     tones_valid,
    output logic                     tones_first,
    output logic                     tones_last,
    output logic [BIN_W-1:0]         tones_bin,
    output logic signed [TONE_W-1:0] tones_re[CHAINS],
    output logic signed [TONE_W-1:0] tones_im[CHAINS],
    output logic [SIZE_W-1:0]        tones_size_log2,
    output logic [EXP_W-1:0]         tones_exponent,
    output kd_sym_tag_t              tones_tag,
    output logic                     clear,
    output logic                     advance,
    output logic [SIZE_W-1:0]        size_log2,
    output logic [FFT_LOG2_MAX-1:0]  filled_slots,
    output logic                     head_valid,
    output logic                     head_first,
    output logic signed [DATA_W-1:0] head_re[CHAINS],
    output logic signed [DATA_W-1:0] head_im[CHAINS],
    input  logic                     tail_valid,
    input  logic                     tail_first,
    input  logic signed [DATA_W-1:0] tail_re[CHAINS],
    input  logic signed [DATA_W-1:0] tail_im[CHAINS]
);

  kd_fft_frame #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .FRACTION_W(FRACTION_W),
      .DATA_W(DATA_W),
      .SIZE_W(SIZE_W)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .unit_enable(unit_enable),
      .unit_flush(unit_flush),
      .unit_idle(unit_idle),
      .window_valid(window_valid),
      .window_first(window_first),
      .window_last(window_last),
      .window_re(window_re),
      .window_im(window_im),
      .window_size_log2(window_size_log2),
      .window_exponent(window_exponent),
      .window_tag(window_tag),
      .tones_valid(tones_valid),
      .tones_first(tones_first),
      .tones_last(tones_last),
      .tones_bin(tones_bin),
      .tones_re(tones_re),
      .tones_im(tones_im),
      .tones_size_log2(tones_size_log2),
      .tones_exponent(tones_exponent),
      .tones_tag(tones_tag),
      .clear(clear),
      .advance(advance),
      .size_log2(size_log2),
      .filled_slots(filled_slots),
      .head_valid(head_valid),
      .head_first(head_first),
      .head_re(head_re),
      .head_im(head_im),
      .tail_valid(tail_valid),
      .tail_first(tail_first),
      .tail_re(tail_re),
      .tail_im(tail_im)
  );

endmodule
