// Equalizer quality layout block, station build
// Written by syn/gen_blocks.py from rtl/eq/kd_eq.sv, not by hand

module kd_eq_quality_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned NOISE_SCALE_W = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic                     flush,
    input  logic                     tone_valid,
    input  logic                     tone_first,
    input  kd_sym_e                  tone_symbol,
    input  logic                     scaled_valid,
    input  logic                     scaled_data_used,
    input  logic [CSI_W-1:0]         scaled_csi,
    input  logic                     applying,
    input  logic                     fit_sig,
    input  logic                     fit_narrow,
    input  kd_sym_tag_t              fit_tag,
    input  logic [NSYM_W-1:0]        n_sym,
    input  logic                     long_format,
    input  logic [NOISE_SCALE_W-1:0] fit_scale,
    input  logic signed [SFO_W-1:0]  fit_sfo,
    output logic                     status_format_valid,
    output kd_fmt_e                  status_format,
    output logic                     status_quality_valid,
    output logic [SNR_W-1:0]         status_snr,
    output logic signed [SFO_W-1:0]  status_sfo,
    output logic [TAG_W-1:0]         status_tag
);

  kd_eq_status_if status ();

  // Flatten the interfaces onto the block pins
  assign status_format_valid = status.format_valid;
  assign status_format = status.format;
  assign status_quality_valid = status.quality_valid;
  assign status_snr = status.snr;
  assign status_sfo = status.sfo;
  assign status_tag = status.tag;

  kd_eq_quality #(
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_quality (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .tone_valid(tone_valid),
      .tone_first(tone_first),
      .tone_symbol(tone_symbol),
      .scaled_valid(scaled_valid),
      .scaled_data_used(scaled_data_used),
      .scaled_csi(scaled_csi),
      .applying(applying),
      .fit_sig(fit_sig),
      .fit_narrow(fit_narrow),
      .fit_tag(fit_tag),
      .n_sym(n_sym),
      .long_format(long_format),
      .fit_scale(fit_scale),
      .fit_sfo(fit_sfo),
      .status(status)
  );

endmodule
