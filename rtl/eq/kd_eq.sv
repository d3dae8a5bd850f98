// Equalizer and pilot tracking

module kd_eq
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned FFT_LOG2_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_tone_if.dst tones,
    kd_weight_if.eq weights,
    kd_table_if.eq tables,
    kd_sig_if.sink sig_result,
    kd_eq_if.src out,
    kd_eq_status_if.eq status
);

  localparam int unsigned PHASE_ACC_W = 24;
  localparam int unsigned NOISE_SCALE_W = 32;
  localparam int unsigned TONE_WORD_W = 2 * EQ_W + CSI_W;
  localparam int unsigned DATA_PILOTS = n_pilot_tones(MAX_BW);

  // Pass 1
  kd_sym_tag_t                     symbol_tag;
  logic        [              3:0] symbol_size_log2;
  logic                            symbol_sig;
  logic                            write_bank;
  logic                            symbol_smoothed;
  logic                            input_valid;
  logic                            pipeline_busy;
  logic                            scaled_valid;
  logic                            scaled_last;
  logic        [ FFT_LOG2_MAX-1:0] scaled_bin;
  logic signed [         EQ_W-1:0] scaled_re;
  logic signed [         EQ_W-1:0] scaled_im;
  logic        [        CSI_W-1:0] scaled_csi;
  logic                            scaled_sig_data;
  logic                            scaled_data_used;

  // Rotation test
  logic                            sig_waiting;
  logic                            queue_fit;
  logic                            long_format;
  logic                            quarter_turn;

  // Pilot fit
  logic                            pilot_start;
  kd_sym_tag_t                     fit_tag;
  logic                            fit_sig;
  logic                            fit_bank;
  logic                            fit_restart;
  logic                            fit_first_data;
  logic                            fit_last_data;
  logic                            fit_traveling;
  logic                            fit_smoothed;
  logic        [              3:0] fit_size_log2;
  logic                            fit_narrow;
  logic        [              3:0] pilot_count;
  logic signed [ SUBCARRIER_W-1:0] data_pilot          [DATA_PILOTS];
  logic        [  DATA_PILOTS-1:0] data_negative;
  logic                            applying;
  logic                            pilot_busy;
  logic                            pilot_fitted;
  logic                            pilot_scaled;
  logic                            pilot_done;
  logic                            pilot_read;
  logic        [ FFT_LOG2_MAX-1:0] pilot_address;
  logic        [  TONE_WORD_W-1:0] pilot_data;
  logic signed [  PHASE_ACC_W-1:0] fit_phase;
  logic signed [  PHASE_ACC_W-1:0] fit_slope;
  logic signed [        SFO_W-1:0] fit_sfo;

  // Pass 2
  logic                            reorder_start;
  logic                            reorder_busy;
  logic                            reorder_bank;
  logic                            pending_bank;
  logic                            pending_sig;
  logic        [              3:0] pending_size_log2;
  logic signed [  PHASE_ACC_W-1:0] pending_phase;
  logic signed [  PHASE_ACC_W-1:0] pending_slope;
  logic        [              8:0] pending_pilot_used  [DATA_PILOTS];
  logic        [              3:0] pending_pilot_count;
  kd_mod_e                         pending_modulation;
  logic                            pending_ldpc;
  logic                            pending_scale_known;
  kd_sym_tag_t                     pending_tag;
  logic                            scale_load;
  logic                            buffer_read;
  logic        [ FFT_LOG2_MAX-1:0] buffer_address;
  logic        [  TONE_WORD_W-1:0] buffer_data;

  // Noise scale of a data symbol
  logic        [NOISE_SCALE_W-1:0] fit_scale;
  logic        [NOISE_SCALE_W-1:0] pending_scale;

  kd_eq_combine #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .tones(tones),
      .weights(weights),
      .symbol_tag(symbol_tag),
      .symbol_size_log2(symbol_size_log2),
      .symbol_sig(symbol_sig),
      .write_bank(write_bank),
      .symbol_smoothed(symbol_smoothed),
      .input_valid(input_valid),
      .busy(pipeline_busy),
      .scaled_valid(scaled_valid),
      .scaled_last(scaled_last),
      .scaled_bin(scaled_bin),
      .scaled_re(scaled_re),
      .scaled_im(scaled_im),
      .scaled_csi(scaled_csi),
      .scaled_sig_data(scaled_sig_data),
      .scaled_data_used(scaled_data_used)
  );

  kd_eq_buffer #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_buffer (
      .clk(clk),
      .enable(unit.enable),
      .write_valid(scaled_valid),
      .write_bank(write_bank),
      .write_address(scaled_bin),
      .write_re(scaled_re),
      .write_im(scaled_im),
      .write_csi(scaled_csi),
      .pilot_read(pilot_read),
      .pilot_bank(fit_bank),
      .pilot_address(pilot_address),
      .pilot_data(pilot_data),
      .pass_read(buffer_read),
      .pass_bank(reorder_bank),
      .pass_address(buffer_address),
      .pass_data(buffer_data)
  );

  kd_eq_rotation #(
      .PHASE_ACC_W(PHASE_ACC_W)
  ) u_rotation (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .tone_valid(tones.valid),
      .tone_first(tones.first),
      .tone_symbol(tones.tag.sym),
      .scaled_valid(scaled_valid),
      .scaled_sig_data(scaled_sig_data),
      .scaled_re(scaled_re),
      .scaled_im(scaled_im),
      .scaled_csi(scaled_csi),
      .sig_waiting(sig_waiting),
      .queue_fit(queue_fit),
      .fit_symbol(fit_tag.sym),
      .fit_phase(fit_phase),
      .fit_narrow(fit_narrow),
      .long_format(long_format),
      .quarter_turn(quarter_turn)
  );

  kd_eq_schedule #(
      .MAX_BW(MAX_BW),
      .PHASE_ACC_W(PHASE_ACC_W),
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_schedule (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .tables(tables),
      .sig_done(sig_result.done),
      .sig_crc_ok(sig_result.crc_ok),
      .sig_tag(sig_result.ctx.tag),
      .sig_traveling(sig_result.ctx.traveling),
      .sig_n_sym(sig_result.ctx.n_sym),
      .sig_modulation(sig_result.ctx.modulation),
      .sig_ldpc(sig_result.ctx.ldpc),
      .tone_valid(tones.valid),
      .tone_first(tones.first),
      .tone_symbol(tones.tag.sym),
      .input_valid(input_valid),
      .pipeline_busy(pipeline_busy),
      .scaled_valid(scaled_valid),
      .scaled_last(scaled_last),
      .symbol_tag(symbol_tag),
      .symbol_size_log2(symbol_size_log2),
      .symbol_sig(symbol_sig),
      .write_bank(write_bank),
      .symbol_smoothed(symbol_smoothed),
      .long_format(long_format),
      .sig_waiting(sig_waiting),
      .queue_fit(queue_fit),
      .pilot_start(pilot_start),
      .fit_tag(fit_tag),
      .fit_sig(fit_sig),
      .fit_bank(fit_bank),
      .fit_restart(fit_restart),
      .fit_first_data(fit_first_data),
      .fit_last_data(fit_last_data),
      .fit_traveling(fit_traveling),
      .fit_smoothed(fit_smoothed),
      .fit_size_log2(fit_size_log2),
      .fit_narrow(fit_narrow),
      .pilot_count(pilot_count),
      .data_pilot(data_pilot),
      .data_negative(data_negative),
      .applying(applying),
      .pilot_busy(pilot_busy),
      .pilot_fitted(pilot_fitted),
      .pilot_scaled(pilot_scaled),
      .pilot_done(pilot_done),
      .fit_phase(fit_phase),
      .fit_slope(fit_slope),
      .fit_scale(fit_scale),
      .reorder_start(reorder_start),
      .pending_bank(pending_bank),
      .pending_sig(pending_sig),
      .pending_size_log2(pending_size_log2),
      .pending_phase(pending_phase),
      .pending_slope(pending_slope),
      .pending_pilot_used(pending_pilot_used),
      .pending_pilot_count(pending_pilot_count),
      .pending_modulation(pending_modulation),
      .pending_ldpc(pending_ldpc),
      .pending_scale(pending_scale),
      .pending_scale_known(pending_scale_known),
      .pending_tag(pending_tag),
      .scale_load(scale_load),
      .reorder_busy(reorder_busy),
      .out_valid(out.valid),
      .idle(unit.idle)
  );

  kd_eq_pilot #(
      .FFT_LOG2_MAX (FFT_LOG2_MAX),
      .DATA_PILOTS  (DATA_PILOTS),
      .PHASE_ACC_W  (PHASE_ACC_W),
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .start(pilot_start),
      .start_sig(fit_sig),
      .start_restart(fit_restart),
      .start_first_data(fit_first_data),
      .start_last_data(fit_last_data),
      .start_sgi(sig_result.ctx.sgi),
      .start_traveling(fit_traveling),
      .start_smoothing(fit_smoothed),
      .start_size_log2(fit_size_log2),
      .start_pilot_count(pilot_count),
      .start_pilot(data_pilot),
      .start_negative(data_negative),
      .start_n_sym(sig_result.ctx.n_sym),
      .busy(pilot_busy),
      .fitted(pilot_fitted),
      .scaled(pilot_scaled),
      .done(pilot_done),
      .read(pilot_read),
      .read_address(pilot_address),
      .read_data(pilot_data),
      .phase(fit_phase),
      .slope(fit_slope),
      .scale(fit_scale),
      .sfo(fit_sfo)
  );

  kd_eq_reorder #(
      .FFT_LOG2_MAX (FFT_LOG2_MAX),
      .DATA_PILOTS  (DATA_PILOTS),
      .PHASE_ACC_W  (PHASE_ACC_W),
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .start(reorder_start),
      .start_bank(pending_bank),
      .start_sig(pending_sig),
      .start_quarter(quarter_turn),
      .start_size_log2(pending_size_log2),
      .start_phase(pending_phase),
      .start_slope(pending_slope),
      .start_pilot_used(pending_pilot_used),
      .start_pilot_count(pending_pilot_count),
      .start_modulation(pending_modulation),
      .start_ldpc(pending_ldpc),
      .start_scale(pending_scale),
      .start_scale_known(pending_scale_known),
      .scale_load(scale_load),
      .scale_value(fit_scale),
      .start_tag(pending_tag),
      .busy(reorder_busy),
      .reading_bank(reorder_bank),
      .buffer_read(buffer_read),
      .buffer_address(buffer_address),
      .buffer_data(buffer_data),
      .out(out)
  );

  kd_eq_quality #(
      .NOISE_SCALE_W(NOISE_SCALE_W)
  ) u_quality (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .tone_valid(tones.valid),
      .tone_first(tones.first),
      .tone_symbol(tones.tag.sym),
      .scaled_valid(scaled_valid),
      .scaled_data_used(scaled_data_used),
      .scaled_csi(scaled_csi),
      .applying(applying),
      .fit_sig(fit_sig),
      .fit_narrow(fit_narrow),
      .fit_tag(fit_tag),
      .n_sym(sig_result.ctx.n_sym),
      .long_format(long_format),
      .fit_scale(fit_scale),
      .fit_sfo(fit_sfo),
      .status(status)
  );

endmodule
