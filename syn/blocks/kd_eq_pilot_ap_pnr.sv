// Equalizer pilot layout block, access point build
// Written by syn/gen_blocks.py from rtl/eq/kd_eq.sv, not by hand

module kd_eq_pilot_ap_pnr
  import kd_pkg::*;
#(
    localparam kd_bw_e MAX_BW = BW_8MHZ,
    localparam int unsigned FFT_LOG2_MAX = 8,
    localparam int unsigned PHASE_ACC_W = 24,
    localparam int unsigned NOISE_SCALE_W = 32,
    localparam int unsigned DATA_PILOTS = n_pilot_tones(MAX_BW)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    input  logic                           flush,
    input  logic                           start,
    input  logic                           start_sig,
    input  logic                           start_restart,
    input  logic                           start_first_data,
    input  logic                           start_last_data,
    input  logic                           start_sgi,
    input  logic                           start_traveling,
    input  logic                           start_smoothing,
    input  logic [3:0]                     start_size_log2,
    input  logic [3:0]                     start_pilot_count,
    input  logic signed [SUBCARRIER_W-1:0] start_pilot[DATA_PILOTS],
    input  logic [DATA_PILOTS-1:0]         start_negative,
    input  logic [NSYM_W-1:0]              start_n_sym,
    output logic                           busy,
    output logic                           fitted,
    output logic                           scaled,
    output logic                           done,
    output logic                           read,
    output logic [FFT_LOG2_MAX-1:0]        read_address,
    input  logic [(2 * EQ_W + CSI_W)-1:0]  read_data,
    output logic signed [PHASE_ACC_W-1:0]  phase,
    output logic signed [PHASE_ACC_W-1:0]  slope,
    output logic [NOISE_SCALE_W-1:0]       scale,
    output logic signed [SFO_W-1:0]        sfo
);

  kd_eq_pilot #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_PILOTS(DATA_PILOTS),
      .PHASE_ACC_W(PHASE_ACC_W),
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .start(start),
      .start_sig(start_sig),
      .start_restart(start_restart),
      .start_first_data(start_first_data),
      .start_last_data(start_last_data),
      .start_sgi(start_sgi),
      .start_traveling(start_traveling),
      .start_smoothing(start_smoothing),
      .start_size_log2(start_size_log2),
      .start_pilot_count(start_pilot_count),
      .start_pilot(start_pilot),
      .start_negative(start_negative),
      .start_n_sym(start_n_sym),
      .busy(busy),
      .fitted(fitted),
      .scaled(scaled),
      .done(done),
      .read(read),
      .read_address(read_address),
      .read_data(read_data),
      .phase(phase),
      .slope(slope),
      .scale(scale),
      .sfo(sfo)
  );

endmodule
