// Controller layout block, access point build
// Written by syn/gen_blocks.py from rtl/top/kd_rx_core.sv, not by hand

module kd_ctl_ap_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 2,
    localparam kd_bw_e MAX_BW = BW_8MHZ,
    localparam int unsigned MAX_MCS = 9,
    localparam int unsigned FFT_LOG2_MAX = 8,
    localparam int unsigned VIT_LAYERS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           adc_valid[CHAINS],
    input  logic signed [ADC_W-1:0]        adc_re[CHAINS],
    input  logic signed [ADC_W-1:0]        adc_im[CHAINS],
    output logic                           samples_valid,
    output logic signed [ADC_W-1:0]        samples_re[CHAINS],
    output logic signed [ADC_W-1:0]        samples_im[CHAINS],
    output logic [INDEX_W-1:0]             samples_index,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic [APB_ADDR_W-1:0]          apb_paddr,
    input  logic [APB_DATA_W-1:0]          apb_pwdata,
    input  logic [3:0]                     apb_pstrb,
    input  logic [2:0]                     apb_pprot,
    output logic [APB_DATA_W-1:0]          apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr,
    output logic                           agc_unit_enable,
    output logic                           agc_unit_flush,
    output logic [TAG_W-1:0]               agc_unit_tag,
    input  logic                           agc_unit_idle,
    output logic                           ring_unit_enable,
    output logic                           ring_unit_flush,
    output logic [TAG_W-1:0]               ring_unit_tag,
    input  logic                           ring_unit_idle,
    output logic                           det_unit_enable,
    output logic                           det_unit_flush,
    output logic [TAG_W-1:0]               det_unit_tag,
    input  logic                           det_unit_idle,
    output logic                           sync_unit_enable,
    output logic                           sync_unit_flush,
    output logic [TAG_W-1:0]               sync_unit_tag,
    input  logic                           sync_unit_idle,
    output logic                           fft_unit_enable,
    output logic                           fft_unit_flush,
    output logic [TAG_W-1:0]               fft_unit_tag,
    input  logic                           fft_unit_idle,
    output logic                           chest_unit_enable,
    output logic                           chest_unit_flush,
    output logic [TAG_W-1:0]               chest_unit_tag,
    input  logic                           chest_unit_idle,
    output logic                           eq_unit_enable,
    output logic                           eq_unit_flush,
    output logic [TAG_W-1:0]               eq_unit_tag,
    input  logic                           eq_unit_idle,
    output logic                           demap_unit_enable,
    output logic                           demap_unit_flush,
    output logic [TAG_W-1:0]               demap_unit_tag,
    input  logic                           demap_unit_idle,
    output logic                           dint_unit_enable,
    output logic                           dint_unit_flush,
    output logic [TAG_W-1:0]               dint_unit_tag,
    input  logic                           dint_unit_idle,
    output logic                           vit_unit_enable,
    output logic                           vit_unit_flush,
    output logic [TAG_W-1:0]               vit_unit_tag,
    input  logic                           vit_unit_idle,
    output logic                           sig_unit_enable,
    output logic                           sig_unit_flush,
    output logic [TAG_W-1:0]               sig_unit_tag,
    input  logic                           sig_unit_idle,
    output logic                           mpdu_unit_enable,
    output logic                           mpdu_unit_flush,
    output logic [TAG_W-1:0]               mpdu_unit_tag,
    input  logic                           mpdu_unit_idle,
    output logic                           ldpc_unit_enable,
    output logic                           ldpc_unit_flush,
    output logic [TAG_W-1:0]               ldpc_unit_tag,
    input  logic                           ldpc_unit_idle,
    output logic                           agc_freeze,
    output logic                           agc_data_phase,
    input  logic                           agc_energy_busy,
    input  logic                           agc_settled,
    input  logic [GAIN_W-1:0]              agc_gain[CHAINS],
    input  logic signed [RSSI_W-1:0]       agc_rssi,
    input  logic [15:0]                    agc_saturation_count[CHAINS],
    input  logic [POWER_W-1:0]             agc_noise_floor_db,
    input  logic                           agc_symbol_power_valid,
    input  logic [POWER_W-1:0]             agc_symbol_power_db,
    input  logic                           detection_detect,
    input  logic [INDEX_W-1:0]             detection_stf_end,
    input  logic signed [CFO_W-1:0]        detection_coarse_cfo,
    input  logic [15:0]                    detection_metric,
    input  logic                           detection_ready,
    input  logic                           sync_status_cfo_valid,
    input  logic signed [CFO_W-1:0]        sync_status_cfo,
    input  logic                           sync_status_sig_start,
    input  logic                           sync_status_window_issue,
    input  kd_sym_tag_t                    sync_status_window_tag,
    input  logic                           sync_status_schedule_done,
    input  logic                           timing_offset_valid,
    input  logic signed [STO_W-1:0]        timing_offset_offset,
    input  logic [TAG_W-1:0]               timing_offset_tag,
    input  logic                           sig_result_done,
    input  logic                           sig_result_crc_ok,
    input  logic                           sig_result_supported,
    input  logic                           sig_result_id_match,
    input  logic                           sig_result_end_valid,
    input  logic [INDEX_W-1:0]             sig_result_end_index,
    input  logic [INDEX_W-1:0]             sig_result_data_start,
    input  kd_sig_fields_t                 sig_result_fields,
    input  kd_ppdu_ctx_t                   sig_result_ctx,
    input  logic                           eq_status_format_valid,
    input  kd_fmt_e                        eq_status_format,
    input  logic                           eq_status_quality_valid,
    input  logic [SNR_W-1:0]               eq_status_snr,
    input  logic signed [SFO_W-1:0]        eq_status_sfo,
    input  logic [TAG_W-1:0]               eq_status_tag,
    input  logic                           ldpc_status_codeword_done,
    input  logic                           ldpc_status_parity_ok,
    input  logic [LDPC_ITER_W-1:0]         ldpc_status_iterations,
    input  logic [TAG_W-1:0]               ldpc_status_tag,
    input  logic                           sig_event_valid,
    input  logic [TAG_W-1:0]               sig_event_tag,
    input  kd_event_e                      sig_event_event_code,
    input  logic                           mpdu_event_valid,
    input  logic [TAG_W-1:0]               mpdu_event_tag,
    input  kd_event_e                      mpdu_event_event_code,
    input  logic                           chest_event_valid,
    input  logic [TAG_W-1:0]               chest_event_tag,
    input  kd_event_e                      chest_event_event_code,
    output kd_field_pos_t                  tables_sig_layout[SIG_FORMATS][SIG_FIELDS],
    output kd_crc_cfg_t                    tables_crc,
    output logic [TP_PATTERN_W:0]          tables_tp_count[TP_WIDTHS],
    input  logic                           tables_tp_read,
    input  kd_bw_e                         tables_tp_bw,
    input  logic [TP_PATTERN_W-1:0]        tables_tp_pattern,
    output logic signed [SUBCARRIER_W-1:0] tables_tp_pilot[TP_MAX_PILOTS],
    output kd_cfg_t                        cfg,
    output logic                           rx_start,
    output logic                           rx_end,
    output kd_end_e                        rx_end_reason,
    output logic                           rxv_sig_valid,
    output logic                           rxv_quality_valid,
    output kd_rxv_t                        rxv,
    output logic                           cca_busy,
    output logic                           irq
);

  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_apb_if apb ();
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
  kd_agc_if #(.CHAINS(CHAINS)) agc ();
  kd_det_if detection ();
  kd_sync_if sync_status ();
  kd_sto_if timing_offset ();
  kd_sig_if sig_result ();
  kd_eq_status_if eq_status ();
  kd_ldpc_status_if ldpc_status ();
  kd_event_if sig_event ();
  kd_event_if mpdu_event ();
  kd_event_if chest_event ();
  kd_table_if tables ();

  // Flatten the interfaces onto the block pins
  assign samples_valid = samples.valid;
  assign samples_re = samples.re;
  assign samples_im = samples.im;
  assign samples_index = samples.index;

  assign apb.psel = apb_psel;
  assign apb.penable = apb_penable;
  assign apb.pwrite = apb_pwrite;
  assign apb.paddr = apb_paddr;
  assign apb.pwdata = apb_pwdata;
  assign apb.pstrb = apb_pstrb;
  assign apb.pprot = apb_pprot;
  assign apb_prdata = apb.prdata;
  assign apb_pready = apb.pready;
  assign apb_pslverr = apb.pslverr;

  assign agc_unit_enable = agc_unit.enable;
  assign agc_unit_flush = agc_unit.flush;
  assign agc_unit_tag = agc_unit.tag;
  assign agc_unit.idle = agc_unit_idle;

  assign ring_unit_enable = ring_unit.enable;
  assign ring_unit_flush = ring_unit.flush;
  assign ring_unit_tag = ring_unit.tag;
  assign ring_unit.idle = ring_unit_idle;

  assign det_unit_enable = det_unit.enable;
  assign det_unit_flush = det_unit.flush;
  assign det_unit_tag = det_unit.tag;
  assign det_unit.idle = det_unit_idle;

  assign sync_unit_enable = sync_unit.enable;
  assign sync_unit_flush = sync_unit.flush;
  assign sync_unit_tag = sync_unit.tag;
  assign sync_unit.idle = sync_unit_idle;

  assign fft_unit_enable = fft_unit.enable;
  assign fft_unit_flush = fft_unit.flush;
  assign fft_unit_tag = fft_unit.tag;
  assign fft_unit.idle = fft_unit_idle;

  assign chest_unit_enable = chest_unit.enable;
  assign chest_unit_flush = chest_unit.flush;
  assign chest_unit_tag = chest_unit.tag;
  assign chest_unit.idle = chest_unit_idle;

  assign eq_unit_enable = eq_unit.enable;
  assign eq_unit_flush = eq_unit.flush;
  assign eq_unit_tag = eq_unit.tag;
  assign eq_unit.idle = eq_unit_idle;

  assign demap_unit_enable = demap_unit.enable;
  assign demap_unit_flush = demap_unit.flush;
  assign demap_unit_tag = demap_unit.tag;
  assign demap_unit.idle = demap_unit_idle;

  assign dint_unit_enable = dint_unit.enable;
  assign dint_unit_flush = dint_unit.flush;
  assign dint_unit_tag = dint_unit.tag;
  assign dint_unit.idle = dint_unit_idle;

  assign vit_unit_enable = vit_unit.enable;
  assign vit_unit_flush = vit_unit.flush;
  assign vit_unit_tag = vit_unit.tag;
  assign vit_unit.idle = vit_unit_idle;

  assign sig_unit_enable = sig_unit.enable;
  assign sig_unit_flush = sig_unit.flush;
  assign sig_unit_tag = sig_unit.tag;
  assign sig_unit.idle = sig_unit_idle;

  assign mpdu_unit_enable = mpdu_unit.enable;
  assign mpdu_unit_flush = mpdu_unit.flush;
  assign mpdu_unit_tag = mpdu_unit.tag;
  assign mpdu_unit.idle = mpdu_unit_idle;

  assign ldpc_unit_enable = ldpc_unit.enable;
  assign ldpc_unit_flush = ldpc_unit.flush;
  assign ldpc_unit_tag = ldpc_unit.tag;
  assign ldpc_unit.idle = ldpc_unit_idle;

  assign agc_freeze = agc.freeze;
  assign agc_data_phase = agc.data_phase;
  assign agc.energy_busy = agc_energy_busy;
  assign agc.settled = agc_settled;
  assign agc.gain = agc_gain;
  assign agc.rssi = agc_rssi;
  assign agc.saturation_count = agc_saturation_count;
  assign agc.noise_floor_db = agc_noise_floor_db;
  assign agc.symbol_power_valid = agc_symbol_power_valid;
  assign agc.symbol_power_db = agc_symbol_power_db;

  assign detection.detect = detection_detect;
  assign detection.stf_end = detection_stf_end;
  assign detection.coarse_cfo = detection_coarse_cfo;
  assign detection.metric = detection_metric;
  assign detection.ready = detection_ready;

  assign sync_status.cfo_valid = sync_status_cfo_valid;
  assign sync_status.cfo = sync_status_cfo;
  assign sync_status.sig_start = sync_status_sig_start;
  assign sync_status.window_issue = sync_status_window_issue;
  assign sync_status.window_tag = sync_status_window_tag;
  assign sync_status.schedule_done = sync_status_schedule_done;

  assign timing_offset.valid = timing_offset_valid;
  assign timing_offset.offset = timing_offset_offset;
  assign timing_offset.tag = timing_offset_tag;

  assign sig_result.done = sig_result_done;
  assign sig_result.crc_ok = sig_result_crc_ok;
  assign sig_result.supported = sig_result_supported;
  assign sig_result.id_match = sig_result_id_match;
  assign sig_result.end_valid = sig_result_end_valid;
  assign sig_result.end_index = sig_result_end_index;
  assign sig_result.data_start = sig_result_data_start;
  assign sig_result.fields = sig_result_fields;
  assign sig_result.ctx = sig_result_ctx;

  assign eq_status.format_valid = eq_status_format_valid;
  assign eq_status.format = eq_status_format;
  assign eq_status.quality_valid = eq_status_quality_valid;
  assign eq_status.snr = eq_status_snr;
  assign eq_status.sfo = eq_status_sfo;
  assign eq_status.tag = eq_status_tag;

  assign ldpc_status.codeword_done = ldpc_status_codeword_done;
  assign ldpc_status.parity_ok = ldpc_status_parity_ok;
  assign ldpc_status.iterations = ldpc_status_iterations;
  assign ldpc_status.tag = ldpc_status_tag;

  assign sig_event.valid = sig_event_valid;
  assign sig_event.tag = sig_event_tag;
  assign sig_event.event_code = sig_event_event_code;

  assign mpdu_event.valid = mpdu_event_valid;
  assign mpdu_event.tag = mpdu_event_tag;
  assign mpdu_event.event_code = mpdu_event_event_code;

  assign chest_event.valid = chest_event_valid;
  assign chest_event.tag = chest_event_tag;
  assign chest_event.event_code = chest_event_event_code;

  assign tables_sig_layout = tables.sig_layout;
  assign tables_crc = tables.crc;
  assign tables_tp_count = tables.tp_count;
  assign tables.tp_read = tables_tp_read;
  assign tables.tp_bw = tables_tp_bw;
  assign tables.tp_pattern = tables_tp_pattern;
  assign tables_tp_pilot = tables.tp_pilot;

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
      .agc(agc),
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

endmodule
