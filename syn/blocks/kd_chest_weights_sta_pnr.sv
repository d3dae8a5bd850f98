// Channel estimation weights layout block, station build
// Written by syn/gen_blocks.py from rtl/chest/kd_chest.sv, not by hand

module kd_chest_weights_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 1,
    localparam int unsigned FFT_LOG2_MAX = 7,
    localparam int unsigned DIFF_W = TONE_W + 1,
    localparam int unsigned SQUARE_W = 2 * DIFF_W + 1,
    localparam int unsigned NOISE_SUM_W = SQUARE_W + FFT_LOG2_MAX + 1,
    localparam int unsigned ANGLE_W = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             enable,
    input  logic                             flush,
    input  logic                             start,
    input  logic                             smooth,
    input  logic                             score,
    input  logic [3:0]                       size_log2,
    input  logic [ANGLE_W-1:0]               increment,
    input  logic [NOISE_SUM_W-1:0]           noise_sum[CHAINS],
    output logic                             busy,
    output logic                             done,
    output logic                             score_pass,
    output logic                             hold_read,
    output logic [BIN_W-1:0]                 hold_bin,
    input  logic [(CHAINS * 2 * TONE_W)-1:0] hold_data,
    output logic                             rotated_valid,
    output logic [BIN_W-1:0]                 rotated_bin,
    output logic [(CHAINS * 2 * TONE_W)-1:0] rotated_data,
    input  logic                             read_enable,
    input  logic [BIN_W-1:0]                 read_bin,
    output logic                             read_valid,
    output logic signed [WEIGHT_W-1:0]       weight_re[CHAINS],
    output logic signed [WEIGHT_W-1:0]       weight_im[CHAINS],
    output logic [CSI_W-1:0]                 csi,
    output logic [3:0]                       weight_shift,
    output logic [NOISE_W-1:0]               noise
);

  kd_chest_weights #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .NOISE_SUM_W(NOISE_SUM_W),
      .ANGLE_W(ANGLE_W)
  ) u_weights (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .start(start),
      .smooth(smooth),
      .score(score),
      .size_log2(size_log2),
      .increment(increment),
      .noise_sum(noise_sum),
      .busy(busy),
      .done(done),
      .score_pass(score_pass),
      .hold_read(hold_read),
      .hold_bin(hold_bin),
      .hold_data(hold_data),
      .rotated_valid(rotated_valid),
      .rotated_bin(rotated_bin),
      .rotated_data(rotated_data),
      .read_enable(read_enable),
      .read_bin(read_bin),
      .read_valid(read_valid),
      .weight_re(weight_re),
      .weight_im(weight_im),
      .csi(csi),
      .weight_shift(weight_shift),
      .noise(noise)
  );

endmodule
