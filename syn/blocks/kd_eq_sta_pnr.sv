// Equalizer layout block, station build
// Written by syn/gen_blocks.py from rtl/top/kd_rx_core.sv, not by hand

module kd_eq_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 1,
    localparam kd_bw_e MAX_BW = BW_4MHZ,
    localparam int unsigned FFT_LOG2_MAX = 7
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           unit_enable,
    input  logic                           unit_flush,
    input  logic [TAG_W-1:0]               unit_tag,
    output logic                           unit_idle,
    input  logic                           tones_valid,
    input  logic                           tones_first,
    input  logic                           tones_last,
    input  logic [BIN_W-1:0]               tones_bin,
    input  logic signed [TONE_W-1:0]       tones_re[CHAINS],
    input  logic signed [TONE_W-1:0]       tones_im[CHAINS],
    input  logic [3:0]                     tones_size_log2,
    input  logic [EXP_W-1:0]               tones_exponent,
    input  kd_sym_tag_t                    tones_tag,
    output logic                           weights_read_enable,
    output logic [BIN_W-1:0]               weights_read_bin,
    input  logic                           weights_read_valid,
    input  logic signed [WEIGHT_W-1:0]     weights_weight_re[CHAINS],
    input  logic signed [WEIGHT_W-1:0]     weights_weight_im[CHAINS],
    input  logic [CSI_W-1:0]               weights_csi,
    input  logic [3:0]                     weights_weight_shift,
    input  logic                           weights_estimate_ready,
    input  logic [TAG_W-1:0]               weights_estimate_tag,
    input  logic [EXP_W-1:0]               weights_estimate_exponent,
    input  logic                           weights_estimate_smoothed,
    input  logic [NOISE_W-1:0]             weights_noise,
    input  logic [TP_PATTERN_W:0]          tables_tp_count[TP_WIDTHS],
    output logic                           tables_tp_read,
    output kd_bw_e                         tables_tp_bw,
    output logic [TP_PATTERN_W-1:0]        tables_tp_pattern,
    input  logic signed [SUBCARRIER_W-1:0] tables_tp_pilot[TP_MAX_PILOTS],
    input  logic                           sig_result_done,
    input  logic                           sig_result_crc_ok,
    input  logic                           sig_result_supported,
    input  logic                           sig_result_id_match,
    input  logic                           sig_result_end_valid,
    input  logic [INDEX_W-1:0]             sig_result_end_index,
    input  logic [INDEX_W-1:0]             sig_result_data_start,
    input  kd_sig_fields_t                 sig_result_fields,
    input  kd_ppdu_ctx_t                   sig_result_ctx,
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic signed [EQ_W-1:0]         out_re,
    output logic signed [EQ_W-1:0]         out_im,
    output logic [CSI_W-1:0]               out_csi,
    output logic [SCALE_W-1:0]             out_scale,
    output kd_mod_e                        out_modulation,
    output logic                           out_sig_mode,
    output logic                           out_symbol_last,
    output kd_sym_tag_t                    out_tag,
    output logic                           status_format_valid,
    output kd_fmt_e                        status_format,
    output logic                           status_quality_valid,
    output logic [SNR_W-1:0]               status_snr,
    output logic signed [SFO_W-1:0]        status_sfo,
    output logic [TAG_W-1:0]               status_tag
);

  kd_unit_if unit ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();
  kd_table_if tables ();
  kd_sig_if sig_result ();
  kd_eq_if out ();
  kd_eq_status_if status ();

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
  assign weights.noise = weights_noise;

  assign tables.tp_count = tables_tp_count;
  assign tables_tp_read = tables.tp_read;
  assign tables_tp_bw = tables.tp_bw;
  assign tables_tp_pattern = tables.tp_pattern;
  assign tables.tp_pilot = tables_tp_pilot;

  assign sig_result.done = sig_result_done;
  assign sig_result.crc_ok = sig_result_crc_ok;
  assign sig_result.supported = sig_result_supported;
  assign sig_result.id_match = sig_result_id_match;
  assign sig_result.end_valid = sig_result_end_valid;
  assign sig_result.end_index = sig_result_end_index;
  assign sig_result.data_start = sig_result_data_start;
  assign sig_result.fields = sig_result_fields;
  assign sig_result.ctx = sig_result_ctx;

  assign out_valid = out.valid;
  assign out.ready = out_ready;
  assign out_re = out.re;
  assign out_im = out.im;
  assign out_csi = out.csi;
  assign out_scale = out.scale;
  assign out_modulation = out.modulation;
  assign out_sig_mode = out.sig_mode;
  assign out_symbol_last = out.symbol_last;
  assign out_tag = out.tag;

  assign status_format_valid = status.format_valid;
  assign status_format = status.format;
  assign status_quality_valid = status.quality_valid;
  assign status_snr = status.snr;
  assign status_sfo = status.sfo;
  assign status_tag = status.tag;

  kd_eq #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .tones(tones),
      .weights(weights),
      .tables(tables),
      .sig_result(sig_result),
      .out(out),
      .status(status)
  );

endmodule
