// Equalizer rotation layout block, station build
// Written by syn/gen_blocks.py from rtl/eq/kd_eq.sv, not by hand

module kd_eq_rotation_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned PHASE_ACC_W = 24
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          flush,
    input  logic                          tone_valid,
    input  logic                          tone_first,
    input  kd_sym_e                       tone_symbol,
    input  logic                          scaled_valid,
    input  logic                          scaled_sig_data,
    input  logic signed [EQ_W-1:0]        scaled_re,
    input  logic signed [EQ_W-1:0]        scaled_im,
    input  logic [CSI_W-1:0]              scaled_csi,
    input  logic                          sig_waiting,
    input  logic                          queue_fit,
    input  kd_sym_e                       fit_symbol,
    input  logic signed [PHASE_ACC_W-1:0] fit_phase,
    input  logic                          fit_narrow,
    output logic                          long_format,
    output logic                          quarter_turn
);

  kd_eq_rotation #(
      .PHASE_ACC_W(PHASE_ACC_W)
  ) u_rotation (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .tone_valid(tone_valid),
      .tone_first(tone_first),
      .tone_symbol(tone_symbol),
      .scaled_valid(scaled_valid),
      .scaled_sig_data(scaled_sig_data),
      .scaled_re(scaled_re),
      .scaled_im(scaled_im),
      .scaled_csi(scaled_csi),
      .sig_waiting(sig_waiting),
      .queue_fit(queue_fit),
      .fit_symbol(fit_symbol),
      .fit_phase(fit_phase),
      .fit_narrow(fit_narrow),
      .long_format(long_format),
      .quarter_turn(quarter_turn)
  );

endmodule
