// Channel estimator

module kd_chest
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_tone_if.dst tones,
    kd_sig_if.sink sig_result,
    kd_weight_if.chest weights,
    kd_sto_if.src timing_offset,
    kd_event_if.src width_event
);

  localparam int unsigned HOLD_W = CHAINS * 2 * TONE_W;
  localparam int unsigned DIFF_W = TONE_W + 1;
  localparam int unsigned SQUARE_W = 2 * DIFF_W + 1;
  localparam int unsigned NOISE_SUM_W = SQUARE_W + FFT_LOG2_MAX + 1;
  localparam int unsigned ANGLE_W = 16;

  // Front to weights pass
  logic                   weights_start;
  logic                   smooth_pass;
  logic                   score_walk;
  logic [            3:0] size_log2;
  logic [    ANGLE_W-1:0] increment;
  logic [NOISE_SUM_W-1:0] noise_floor  [CHAINS];
  logic [     HOLD_W-1:0] pass_data;

  // Weights pass to front
  logic                   weights_busy;
  logic                   weights_done;
  logic                   score_met;
  logic                   rotated_valid;
  logic [      BIN_W-1:0] rotated_bin;
  logic [     HOLD_W-1:0] rotated_data;
  logic                   pass_read;
  logic [      BIN_W-1:0] pass_bin;

  // Averages, noise, timing offset and sequencing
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

  // Weights pass
  kd_chest_weights #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .NOISE_SUM_W(NOISE_SUM_W),
      .ANGLE_W(ANGLE_W)
  ) u_weights (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .start(weights_start),
      .smooth(smooth_pass),
      .score(score_walk),
      .size_log2(size_log2),
      .increment(increment),
      .noise_sum(noise_floor),
      .busy(weights_busy),
      .done(weights_done),
      .score_pass(score_met),
      .hold_read(pass_read),
      .hold_bin(pass_bin),
      .hold_data(pass_data),
      .rotated_valid(rotated_valid),
      .rotated_bin(rotated_bin),
      .rotated_data(rotated_data),
      .read_enable(weights.read_enable),
      .read_bin(weights.read_bin),
      .read_valid(weights.read_valid),
      .weight_re(weights.weight_re),
      .weight_im(weights.weight_im),
      .csi(weights.csi),
      .weight_shift(weights.weight_shift),
      .noise(weights.noise)
  );

endmodule
