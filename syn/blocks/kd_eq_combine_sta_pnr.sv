// Equalizer combine layout block, station build
// Written by syn/gen_blocks.py from rtl/eq/kd_eq.sv, not by hand

module kd_eq_combine_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 1,
    localparam int unsigned FFT_LOG2_MAX = 7
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    input  logic                       flush,
    input  logic                       tones_valid,
    input  logic                       tones_first,
    input  logic                       tones_last,
    input  logic [BIN_W-1:0]           tones_bin,
    input  logic signed [TONE_W-1:0]   tones_re[CHAINS],
    input  logic signed [TONE_W-1:0]   tones_im[CHAINS],
    input  logic [3:0]                 tones_size_log2,
    input  logic [EXP_W-1:0]           tones_exponent,
    input  kd_sym_tag_t                tones_tag,
    output logic                       weights_read_enable,
    output logic [BIN_W-1:0]           weights_read_bin,
    input  logic                       weights_read_valid,
    input  logic signed [WEIGHT_W-1:0] weights_weight_re[CHAINS],
    input  logic signed [WEIGHT_W-1:0] weights_weight_im[CHAINS],
    input  logic [CSI_W-1:0]           weights_csi,
    input  logic [3:0]                 weights_weight_shift,
    input  logic                       weights_estimate_ready,
    input  logic [TAG_W-1:0]           weights_estimate_tag,
    input  logic [EXP_W-1:0]           weights_estimate_exponent,
    input  logic                       weights_estimate_smoothed,
    output kd_sym_tag_t                symbol_tag,
    output logic [3:0]                 symbol_size_log2,
    output logic                       symbol_sig,
    output logic                       write_bank,
    output logic                       symbol_smoothed,
    output logic                       input_valid,
    output logic                       busy,
    output logic                       scaled_valid,
    output logic                       scaled_last,
    output logic [FFT_LOG2_MAX-1:0]    scaled_bin,
    output logic signed [EQ_W-1:0]     scaled_re,
    output logic signed [EQ_W-1:0]     scaled_im,
    output logic [CSI_W-1:0]           scaled_csi,
    output logic                       scaled_sig_data,
    output logic                       scaled_data_used
);

  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();

  // Flatten the interfaces onto the block pins
  assign tones.valid = tones_valid;
  assign tones.first = tones_first;
  assign tones.last = tones_last;
  assign tones.bin = tones_bin;
  assign tones.re = tones_re;
  assign tones.im = tones_im;
  assign tones.size_log2 = tones_size_log2;
  assign tones.exponent = tones_exponent;
  assign tones.tag = tones_tag;

  assign weights_read_enable = weights.read_enable;
  assign weights_read_bin = weights.read_bin;
  assign weights.read_valid = weights_read_valid;
  assign weights.weight_re = weights_weight_re;
  assign weights.weight_im = weights_weight_im;
  assign weights.csi = weights_csi;
  assign weights.weight_shift = weights_weight_shift;
  assign weights.estimate_ready = weights_estimate_ready;
  assign weights.estimate_tag = weights_estimate_tag;
  assign weights.estimate_exponent = weights_estimate_exponent;
  assign weights.estimate_smoothed = weights_estimate_smoothed;

  kd_eq_combine #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .tones(tones),
      .weights(weights),
      .symbol_tag(symbol_tag),
      .symbol_size_log2(symbol_size_log2),
      .symbol_sig(symbol_sig),
      .write_bank(write_bank),
      .symbol_smoothed(symbol_smoothed),
      .input_valid(input_valid),
      .busy(busy),
      .scaled_valid(scaled_valid),
      .scaled_last(scaled_last),
      .scaled_bin(scaled_bin),
      .scaled_re(scaled_re),
      .scaled_im(scaled_im),
      .scaled_csi(scaled_csi),
      .scaled_sig_data(scaled_sig_data),
      .scaled_data_used(scaled_data_used)
  );

endmodule
