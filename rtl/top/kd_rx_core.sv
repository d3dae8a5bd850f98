// Receiver core

module kd_rx_core
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned MAX_MCS = 9,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned VIT_LAYERS = 2,
    parameter int unsigned RING_LOG2 = 10,
    parameter int unsigned LDPC_COLUMNS = 4
) (
    input logic clk,
    input logic rst_n,

    // ADC
    input  logic                    adc_valid[CHAINS],
    input  logic signed [ADC_W-1:0] adc_re   [CHAINS],
    input  logic signed [ADC_W-1:0] adc_im   [CHAINS],
    output logic        [GAIN_W-1:0] gain_index[CHAINS],

    // MPDU stream
    kd_axis_if.master axis,

    // Register port
    kd_apb_if.slave apb,

    // Receive events and vector
    output logic    rx_start,
    output logic    rx_end,
    output kd_end_e rx_end_reason,
    output logic    rxv_sig_valid,
    output logic    rxv_quality_valid,
    output kd_rxv_t rxv,
    output logic    cca_busy,
    output logic    irq
);

  localparam int unsigned VIT_STEPS = 2 * VIT_LAYERS;
  localparam int unsigned RING_WORD_ADDR_W = RING_LOG2 - 2;

  // Unit control
  kd_unit_if agc_unit ();
  kd_unit_if ring_unit ();
  kd_unit_if det_unit ();
  kd_unit_if sync_unit ();
  kd_unit_if fft_unit ();
  kd_unit_if chest_unit ();
  kd_unit_if eq_unit ();
  kd_unit_if demap_unit ();
  kd_unit_if dint_unit ();
  kd_unit_if vit_unit ();
  kd_unit_if sig_unit ();
  kd_unit_if mpdu_unit ();
  kd_unit_if ldpc_unit ();

  // Dataflow
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_agc_if #(.CHAINS(CHAINS)) agc_status ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(RING_WORD_ADDR_W)
  ) det_read ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(RING_WORD_ADDR_W)
  ) cfo_read ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(RING_WORD_ADDR_W)
  ) burst_read ();
  kd_det_if detection ();
  kd_sync_if sync_status ();
  kd_win_if #(.CHAINS(CHAINS)) window ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_sto_if timing_offset ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();
  kd_eq_if equalized ();
  kd_eq_status_if eq_status ();
  kd_llr_if soft_bits ();
  kd_llr_if ldpc_soft_bits ();
  kd_ldpc_status_if ldpc_status ();
  kd_code_if #(.STEPS(VIT_STEPS)) code_bits ();
  kd_bit_if decoded ();
  kd_bit_if ldpc_decoded ();
  kd_sig_if sig_result ();
  kd_table_if tables ();
  kd_event_if sig_event ();
  kd_event_if mpdu_event ();
  kd_event_if chest_event ();

  kd_cfg_t cfg;

  // Controller, registers and timebase
  kd_ctl #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .MAX_MCS(MAX_MCS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .VIT_LAYERS(VIT_LAYERS)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_re(adc_re),
      .adc_im(adc_im),
      .samples(samples),
      .apb(apb),
      .agc_unit(agc_unit),
      .ring_unit(ring_unit),
      .det_unit(det_unit),
      .sync_unit(sync_unit),
      .fft_unit(fft_unit),
      .chest_unit(chest_unit),
      .eq_unit(eq_unit),
      .demap_unit(demap_unit),
      .dint_unit(dint_unit),
      .vit_unit(vit_unit),
      .sig_unit(sig_unit),
      .mpdu_unit(mpdu_unit),
      .ldpc_unit(ldpc_unit),
      .agc(agc_status),
      .detection(detection),
      .sync_status(sync_status),
      .timing_offset(timing_offset),
      .sig_result(sig_result),
      .eq_status(eq_status),
      .ldpc_status(ldpc_status),
      .sig_event(sig_event),
      .mpdu_event(mpdu_event),
      .chest_event(chest_event),
      .tables(tables),
      .cfg(cfg),
      .rx_start(rx_start),
      .rx_end(rx_end),
      .rx_end_reason(rx_end_reason),
      .rxv_sig_valid(rxv_sig_valid),
      .rxv_quality_valid(rxv_quality_valid),
      .rxv(rxv),
      .cca_busy(cca_busy),
      .irq(irq)
  );

  // Gain loops
  kd_agc #(
      .CHAINS(CHAINS)
  ) u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .unit(agc_unit),
      .cfg(cfg),
      .samples(samples),
      .status(agc_status)
  );

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_gain
    assign gain_index[chain] = agc_status.gain[chain];
  end

  // Sample ring
  kd_ring #(
      .CHAINS(CHAINS),
      .RING_LOG2(RING_LOG2)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .unit(ring_unit),
      .samples(samples),
      .det_port(det_read),
      .cfo_port(cfo_read),
      .burst_port(burst_read)
  );

  // Detector
  kd_det #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .RING_LOG2(RING_LOG2)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .unit(det_unit),
      .cfg(cfg),
      .samples(samples),
      .agc(agc_status),
      .ring(det_read),
      .report(detection)
  );

  // Synchronizer and symbol scheduler
  kd_sync #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .RING_LOG2(RING_LOG2)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .unit(sync_unit),
      .cfg(cfg),
      .samples(samples),
      .detection(detection),
      .cfo_ring(cfo_read),
      .burst_ring(burst_read),
      .timing_offset(timing_offset),
      .sig_result(sig_result),
      .eq_status(eq_status),
      .window(window),
      .status(sync_status)
  );

  // FFT
  kd_fft #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .unit(fft_unit),
      .window(window),
      .tones(tones)
  );

  // Channel estimation
  kd_chest #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_chest (
      .clk(clk),
      .rst_n(rst_n),
      .unit(chest_unit),
      .cfg(cfg),
      .tones(tones),
      .sig_result(sig_result),
      .weights(weights),
      .timing_offset(timing_offset),
      .width_event(chest_event)
  );

  // Equalizer and pilot tracking
  kd_eq #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .unit(eq_unit),
      .tones(tones),
      .weights(weights),
      .tables(tables),
      .sig_result(sig_result),
      .out(equalized),
      .status(eq_status)
  );

  // Demapper
  kd_demap u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .unit(demap_unit),
      .sig_result(sig_result),
      .in(equalized),
      .out(soft_bits),
      .ldpc_out(ldpc_soft_bits)
  );

  // LDPC decoder
  kd_ldpc #(
      .COLUMNS(LDPC_COLUMNS)
  ) u_ldpc (
      .clk(clk),
      .rst_n(rst_n),
      .unit(ldpc_unit),
      .cfg(cfg),
      .sig_result(sig_result),
      .in(ldpc_soft_bits),
      .out(ldpc_decoded),
      .status(ldpc_status)
  );

  // Deinterleaver and depuncturer
  kd_dint #(
      .MAX_BW(MAX_BW),
      .STEPS(VIT_STEPS)
  ) u_dint (
      .clk(clk),
      .rst_n(rst_n),
      .unit(dint_unit),
      .sig_result(sig_result),
      .in(soft_bits),
      .out(code_bits)
  );

  // Viterbi decoder
  kd_vit #(
      .LAYERS(VIT_LAYERS)
  ) u_vit (
      .clk(clk),
      .rst_n(rst_n),
      .unit(vit_unit),
      .sig_result(sig_result),
      .in(code_bits),
      .out(decoded)
  );

  // SIG parser and PPDU end
  kd_sig #(
      .MAX_BW(MAX_BW),
      .MAX_MCS(MAX_MCS)
  ) u_sig (
      .clk(clk),
      .rst_n(rst_n),
      .unit(sig_unit),
      .cfg(cfg),
      .tables(tables),
      .detection(detection),
      .timing_offset(timing_offset),
      .eq_status(eq_status),
      .bits(decoded),
      .result(sig_result),
      .event_out(sig_event)
  );

  // Descrambler, deaggregator and output buffer
  kd_mpdu u_mpdu (
      .clk(clk),
      .rst_n(rst_n),
      .unit(mpdu_unit),
      .cfg(cfg),
      .sig_result(sig_result),
      .bits(decoded),
      .ldpc_bits(ldpc_decoded),
      .axis(axis),
      .event_out(mpdu_event)
  );

endmodule
