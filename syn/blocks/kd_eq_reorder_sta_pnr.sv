// Equalizer reorder layout block, station build
// Written by syn/gen_blocks.py from rtl/eq/kd_eq.sv, not by hand

module kd_eq_reorder_sta_pnr
  import kd_pkg::*;
#(
    localparam kd_bw_e MAX_BW = BW_4MHZ,
    localparam int unsigned FFT_LOG2_MAX = 7,
    localparam int unsigned PHASE_ACC_W = 24,
    localparam int unsigned NOISE_SCALE_W = 32,
    localparam int unsigned DATA_PILOTS = n_pilot_tones(MAX_BW)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          flush,
    input  logic                          start,
    input  logic                          start_bank,
    input  logic                          start_sig,
    input  logic                          start_quarter,
    input  logic [3:0]                    start_size_log2,
    input  logic signed [PHASE_ACC_W-1:0] start_phase,
    input  logic signed [PHASE_ACC_W-1:0] start_slope,
    input  logic [8:0]                    start_pilot_used[DATA_PILOTS],
    input  logic [3:0]                    start_pilot_count,
    input  kd_mod_e                       start_modulation,
    input  logic                          start_ldpc,
    input  logic [NOISE_SCALE_W-1:0]      start_scale,
    input  logic                          start_scale_known,
    input  kd_sym_tag_t                   start_tag,
    input  logic                          scale_load,
    input  logic [NOISE_SCALE_W-1:0]      scale_value,
    output logic                          busy,
    output logic                          reading_bank,
    output logic                          buffer_read,
    output logic [FFT_LOG2_MAX-1:0]       buffer_address,
    input  logic [(2 * EQ_W + CSI_W)-1:0] buffer_data,
    output logic                          out_valid,
    input  logic                          out_ready,
    output logic signed [ EQ_W-1:0]       out_re,
    output logic signed [ EQ_W-1:0]       out_im,
    output logic [CSI_W-1:0]              out_csi,
    output kd_mod_e                       out_modulation,
    output logic                          out_sig_mode,
    output logic                          out_symbol_last,
    output kd_sym_tag_t                   out_tag
);

  kd_eq_if out ();

  // Flatten the interfaces onto the block pins
  assign out_valid = out.valid;
  assign out.ready = out_ready;
  assign out_re = out.re;
  assign out_im = out.im;
  assign out_csi = out.csi;
  assign out_modulation = out.modulation;
  assign out_sig_mode = out.sig_mode;
  assign out_symbol_last = out.symbol_last;
  assign out_tag = out.tag;

  kd_eq_reorder #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_PILOTS(DATA_PILOTS),
      .PHASE_ACC_W(PHASE_ACC_W),
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .start(start),
      .start_bank(start_bank),
      .start_sig(start_sig),
      .start_quarter(start_quarter),
      .start_size_log2(start_size_log2),
      .start_phase(start_phase),
      .start_slope(start_slope),
      .start_pilot_used(start_pilot_used),
      .start_pilot_count(start_pilot_count),
      .start_modulation(start_modulation),
      .start_ldpc(start_ldpc),
      .start_scale(start_scale),
      .start_scale_known(start_scale_known),
      .start_tag(start_tag),
      .scale_load(scale_load),
      .scale_value(scale_value),
      .busy(busy),
      .reading_bank(reading_bank),
      .buffer_read(buffer_read),
      .buffer_address(buffer_address),
      .buffer_data(buffer_data),
      .out(out)
  );

endmodule
