// Channel estimation layout block, access point build
// Written by syn/gen_blocks.py from rtl/top/kd_rx_core.sv, not by hand

module kd_chest_ap_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 2,
    localparam int unsigned FFT_LOG2_MAX = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       unit_enable,
    input  logic                       unit_flush,
    input  logic [TAG_W-1:0]           unit_tag,
    output logic                       unit_idle,
    input  kd_cfg_t                    cfg,
    input  logic                       tones_valid,
    input  logic                       tones_first,
    input  logic                       tones_last,
    input  logic [BIN_W-1:0]           tones_bin,
    input  logic signed [TONE_W-1:0]   tones_re[CHAINS],
    input  logic signed [TONE_W-1:0]   tones_im[CHAINS],
    input  logic [3:0]                 tones_size_log2,
    input  logic [EXP_W-1:0]           tones_exponent,
    input  kd_sym_tag_t                tones_tag,
    input  logic                       sig_result_done,
    input  logic                       sig_result_crc_ok,
    input  logic                       sig_result_supported,
    input  logic                       sig_result_id_match,
    input  logic                       sig_result_end_valid,
    input  logic [INDEX_W-1:0]         sig_result_end_index,
    input  logic [INDEX_W-1:0]         sig_result_data_start,
    input  kd_sig_fields_t             sig_result_fields,
    input  kd_ppdu_ctx_t               sig_result_ctx,
    input  logic                       weights_read_enable,
    input  logic [BIN_W-1:0]           weights_read_bin,
    output logic                       weights_read_valid,
    output logic signed [WEIGHT_W-1:0] weights_weight_re[CHAINS],
    output logic signed [WEIGHT_W-1:0] weights_weight_im[CHAINS],
    output logic [CSI_W-1:0]           weights_csi,
    output logic [3:0]                 weights_weight_shift,
    output logic                       weights_estimate_ready,
    output logic [TAG_W-1:0]           weights_estimate_tag,
    output logic [EXP_W-1:0]           weights_estimate_exponent,
    output logic                       weights_estimate_smoothed,
    output logic [NOISE_W-1:0]         weights_noise,
    output logic                       timing_offset_valid,
    output logic signed [STO_W-1:0]    timing_offset_offset,
    output logic [TAG_W-1:0]           timing_offset_tag
);

  kd_unit_if unit ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_sig_if sig_result ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();
  kd_sto_if timing_offset ();

  // Flatten the interfaces onto the block pins
  assign unit.enable = unit_enable;
  assign unit.flush = unit_flush;
  assign unit.tag = unit_tag;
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
  assign sig_result.supported = sig_result_supported;
  assign sig_result.id_match = sig_result_id_match;
  assign sig_result.end_valid = sig_result_end_valid;
  assign sig_result.end_index = sig_result_end_index;
  assign sig_result.data_start = sig_result_data_start;
  assign sig_result.fields = sig_result_fields;
  assign sig_result.ctx = sig_result_ctx;

  assign weights.read_enable = weights_read_enable;
  assign weights.read_bin = weights_read_bin;
  assign weights_read_valid = weights.read_valid;
  assign weights_weight_re = weights.weight_re;
  assign weights_weight_im = weights.weight_im;
  assign weights_csi = weights.csi;
  assign weights_weight_shift = weights.weight_shift;
  assign weights_estimate_ready = weights.estimate_ready;
  assign weights_estimate_tag = weights.estimate_tag;
  assign weights_estimate_exponent = weights.estimate_exponent;
  assign weights_estimate_smoothed = weights.estimate_smoothed;
  assign weights_noise = weights.noise;

  assign timing_offset_valid = timing_offset.valid;
  assign timing_offset_offset = timing_offset.offset;
  assign timing_offset_tag = timing_offset.tag;

  kd_chest #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_chest (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .tones(tones),
      .sig_result(sig_result),
      .weights(weights),
      .timing_offset(timing_offset)
  );

endmodule
