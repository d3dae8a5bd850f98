// Channel estimation front layout block, access point build
// Written by syn/gen_blocks.py from rtl/chest/kd_chest.sv, not by hand

module kd_chest_front_ap_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 2,
    localparam int unsigned FFT_LOG2_MAX = 8,
    localparam int unsigned DIFF_W = TONE_W + 1,
    localparam int unsigned SQUARE_W = 2 * DIFF_W + 1,
    localparam int unsigned NOISE_SUM_W = SQUARE_W + FFT_LOG2_MAX + 1,
    localparam int unsigned ANGLE_W = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             unit_enable,
    input  logic                             unit_flush,
    output logic                             unit_idle,
    input  kd_cfg_t                          cfg,
    input  logic                             tones_valid,
    input  logic                             tones_first,
    input  logic                             tones_last,
    input  logic [BIN_W-1:0]                 tones_bin,
    input  logic signed [TONE_W-1:0]         tones_re[CHAINS],
    input  logic signed [TONE_W-1:0]         tones_im[CHAINS],
    input  logic [3:0]                       tones_size_log2,
    input  logic [EXP_W-1:0]                 tones_exponent,
    input  kd_sym_tag_t                      tones_tag,
    input  logic                             sig_result_done,
    input  logic                             sig_result_crc_ok,
    input  kd_ppdu_ctx_t                     sig_result_ctx,
    output logic                             weights_estimate_ready,
    output logic [TAG_W-1:0]                 weights_estimate_tag,
    output logic [EXP_W-1:0]                 weights_estimate_exponent,
    output logic                             weights_estimate_smoothed,
    output logic                             timing_offset_valid,
    output logic signed [STO_W-1:0]          timing_offset_offset,
    output logic [TAG_W-1:0]                 timing_offset_tag,
    output logic                             width_event_valid,
    output logic [TAG_W-1:0]                 width_event_tag,
    output kd_event_e                        width_event_event_code,
    output logic                             weights_start,
    output logic                             smooth_pass,
    output logic                             score_walk,
    output logic [3:0]                       size_log2,
    output logic [ANGLE_W-1:0]               increment,
    output logic [NOISE_SUM_W-1:0]           noise_floor[CHAINS],
    input  logic                             weights_busy,
    input  logic                             weights_done,
    input  logic                             score_met,
    input  logic                             pass_read,
    input  logic [BIN_W-1:0]                 pass_bin,
    output logic [(CHAINS * 2 * TONE_W)-1:0] pass_data,
    input  logic                             rotated_valid,
    input  logic [BIN_W-1:0]                 rotated_bin,
    input  logic [(CHAINS * 2 * TONE_W)-1:0] rotated_data
);

  kd_unit_if unit ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_sig_if sig_result ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();
  kd_sto_if timing_offset ();
  kd_event_if width_event ();

  // Flatten the interfaces onto the block pins
  assign unit.enable = unit_enable;
  assign unit.flush = unit_flush;
  assign unit_idle = unit.idle;

  assign tones.valid = tones_valid;
  assign tones.first = tones_first;
  assign tones.last = tones_last;
  assign tones.bin = tones_bin;
  assign tones.re = tones_re;
  assign tones.im = tones_im;
  assign tones.size_log2 = tones_size_log2;
  assign tones.exponent = tones_exponent;
  assign tones.tag = tones_tag;

  assign sig_result.done = sig_result_done;
  assign sig_result.crc_ok = sig_result_crc_ok;
  assign sig_result.ctx = sig_result_ctx;

  assign weights_estimate_ready = weights.estimate_ready;
  assign weights_estimate_tag = weights.estimate_tag;
  assign weights_estimate_exponent = weights.estimate_exponent;
  assign weights_estimate_smoothed = weights.estimate_smoothed;

  assign timing_offset_valid = timing_offset.valid;
  assign timing_offset_offset = timing_offset.offset;
  assign timing_offset_tag = timing_offset.tag;

  assign width_event_valid = width_event.valid;
  assign width_event_tag = width_event.tag;
  assign width_event_event_code = width_event.event_code;

  kd_chest_front #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .NOISE_SUM_W(NOISE_SUM_W),
      .ANGLE_W(ANGLE_W)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .tones(tones),
      .sig_result(sig_result),
      .weights(weights),
      .timing_offset(timing_offset),
      .width_event(width_event),
      .weights_start(weights_start),
      .smooth_pass(smooth_pass),
      .score_walk(score_walk),
      .size_log2(size_log2),
      .increment(increment),
      .noise_floor(noise_floor),
      .weights_busy(weights_busy),
      .weights_done(weights_done),
      .score_met(score_met),
      .pass_read(pass_read),
      .pass_bin(pass_bin),
      .pass_data(pass_data),
      .rotated_valid(rotated_valid),
      .rotated_bin(rotated_bin),
      .rotated_data(rotated_data)
  );

endmodule
