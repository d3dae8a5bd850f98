// Receive controller

module kd_ctl
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned MAX_MCS = 9,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned VIT_LAYERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid[CHAINS],
    input logic signed [ADC_W-1:0] adc_re[CHAINS],
    input logic signed [ADC_W-1:0] adc_im[CHAINS],
    kd_sample_if.src samples,
    kd_apb_if.slave apb,
    kd_unit_if.ctl agc_unit,
    kd_unit_if.ctl ring_unit,
    kd_unit_if.ctl det_unit,
    kd_unit_if.ctl sync_unit,
    kd_unit_if.ctl fft_unit,
    kd_unit_if.ctl chest_unit,
    kd_unit_if.ctl eq_unit,
    kd_unit_if.ctl demap_unit,
    kd_unit_if.ctl dint_unit,
    kd_unit_if.ctl vit_unit,
    kd_unit_if.ctl sig_unit,
    kd_unit_if.ctl mpdu_unit,
    kd_unit_if.ctl ldpc_unit,
    kd_agc_if.ctl agc,
    kd_det_if.sink detection,
    kd_sync_if.sink sync_status,
    kd_sto_if.dst timing_offset,
    kd_sig_if.sink sig_result,
    kd_eq_status_if.sink eq_status,
    kd_ldpc_status_if.sink ldpc_status,
    kd_event_if.ctl sig_event,
    kd_event_if.ctl mpdu_event,
    kd_event_if.ctl chest_event,
    kd_table_if.ctl tables,
    output kd_cfg_t cfg,
    output logic rx_start,
    output logic rx_end,
    output kd_end_e rx_end_reason,
    output logic rxv_sig_valid,
    output logic rxv_quality_valid,
    output kd_rxv_t rxv,
    output logic cca_busy,
    output logic irq
);

  localparam int unsigned ERR_W = 3;
  localparam int unsigned ERR_CHAIN = 0;
  localparam int unsigned ERR_FORCED_END = 1;
  localparam int unsigned ERR_PREAMBLE_TIMEOUT = 2;
  localparam int unsigned CAPS_W = LDPC_WIDTHS * LDPC_ITER_W;
  localparam int unsigned DRAIN_LIMIT = 4096;

  // Timebase
  logic                         sample_valid;
  logic        [   INDEX_W-1:0] sample_index;
  logic        [   INDEX_W-1:0] next_index;
  logic                         chain_error;
  logic                         end_load;
  logic                         end_clear;
  logic                         end_armed;
  logic                         end_reached;

  // Front
  kd_front_e                    front_state;
  logic        [     TAG_W-1:0] front_tag;
  logic        [     TAG_W-1:0] next_tag;
  logic                         det_enable;
  logic                         detect_accept;
  logic                         sig_window;
  logic                         sig_offset;
  logic                         ppdu_busy;
  logic                         preamble_abort;
  logic                         data_abort;
  logic                         enter_data;
  logic                         leave_data;
  logic                         local_event_valid;
  kd_event_e                    local_event_code;
  logic                         sig_known;
  logic                         carrier_lost;
  logic                         preamble_timeout;
  logic                         width_fail;

  // Back
  kd_back_e                     back_state;
  logic        [     TAG_W-1:0] back_tag;
  logic                         sig_drain;
  logic                         flush_busy;
  logic        [ NUM_UNITS-1:0] flush_units;
  logic                         forced_end_valid;
  logic                         drain_start;
  logic                         ldpc_hold;
  logic                         bcc_hold;
  logic                         unit_idle           [         NUM_UNITS];
  logic                         unit_enable         [         NUM_UNITS];
  logic                         unit_flush          [         NUM_UNITS];
  logic        [     TAG_W-1:0] unit_tag            [         NUM_UNITS];

  // PPDU bookkeeping
  logic                         front_ended;
  logic                         front_open;
  logic                         start_pending;
  logic                         outstanding;
  logic                         ra_accept;
  logic        [     TAG_W-1:0] ra_accept_tag;
  logic                         forced_accept;
  logic signed [     CFO_W-1:0] cfo_held;

  // Registers and counters
  kd_cfg_t                      reg_cfg;
  kd_cfg_t                      cfg_held;
  logic                         back_ra_filter;
  logic        [          47:0] back_mac_address;
  logic        [    CAPS_W-1:0] back_caps;
  logic                         count_clear;
  logic                         table_hit;
  logic                         table_ready;
  logic        [APB_DATA_W-1:0] table_read_data;
  logic                         table_write_allowed;
  logic                         event_pulse         [NUM_EVENT_COUNTERS];
  logic        [          31:0] duty_count          [         NUM_UNITS];
  logic        [          31:0] event_count         [NUM_EVENT_COUNTERS];
  logic        [          31:0] ldpc_codewords;
  logic        [          31:0] ldpc_failed;
  logic        [          31:0] ldpc_iterations;
  logic        [  IRQ_BITS-1:0] irq_set;
  logic        [     ERR_W-1:0] err_set;
  logic                         unused_inputs;
  logic                         unused_agc;

  // Stamp samples
  kd_ctl_timebase #(
      .CHAINS(CHAINS)
  ) u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_re(adc_re),
      .adc_im(adc_im),
      .sample_valid(sample_valid),
      .sample_re(samples.re),
      .sample_im(samples.im),
      .sample_index(sample_index),
      .next_index(next_index),
      .chain_error(chain_error),
      .end_load(end_load),
      .end_value(sig_result.end_index),
      .end_clear(end_clear),
      .end_armed(end_armed),
      .end_reached(end_reached)
  );

  assign samples.valid = sample_valid;
  assign samples.index = sample_index;

  // Sample configuration at detection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_held <= '0;
    end else if (detect_accept) begin
      cfg_held <= reg_cfg;
    end
  end

  // Keep the fields that the back end takes late for the PPDU it decodes. The MPDU unit and the
  // LDPC decoder latch them with a PPDU's first data beat, which can come after the computed
  // end, when the front is back in LISTEN.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_ra_filter   <= 1'b0;
      back_mac_address <= '0;
      back_caps        <= '0;
    end else if (enter_data) begin
      back_ra_filter   <= cfg_held.ra_filter_enable;
      back_mac_address <= cfg_held.mac_address;
      back_caps        <= cfg_held.ldpc_iteration_cap;
    end
  end

  always_comb begin
    cfg = (front_state == FRONT_LISTEN) ? reg_cfg : cfg_held;
    if (back_state != BACK_IDLE) begin
      cfg.ra_filter_enable = back_ra_filter;
      cfg.mac_address = back_mac_address;
      cfg.ldpc_iteration_cap = back_caps;
    end
  end

  // End a PPDU whose LTF1 fails the configured width's check
  assign width_fail = chest_event.valid && (chest_event.tag == front_tag) &&
      (chest_event.event_code == EV_UNSUPPORTED);

  // Run the front state machine
  kd_ctl_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(sample_valid),
      .rx_enable(reg_cfg.rx_enable),
      .id_filter_enable(cfg.id_filter_enable),
      .start_blocked(start_pending),
      .detect(detection.detect),
      .sig_start(sync_status.sig_start),
      .sig_done(sig_result.done),
      .sig_crc_ok(sig_result.crc_ok),
      .sig_supported(sig_result.supported),
      .sig_id_match(sig_result.id_match),
      .sig_end_valid(sig_result.end_valid),
      .width_fail(width_fail),
      .end_reached(end_reached),
      .end_load(end_load),
      .end_clear(end_clear),
      .front_ended(front_ended),
      .symbol_power_valid(agc.symbol_power_valid),
      .symbol_power_db(agc.symbol_power_db),
      .noise_floor_db(agc.noise_floor_db),
      .carrier_margin_db(cfg.carrier_margin_db),
      .front_state(front_state),
      .front_tag(front_tag),
      .next_tag(next_tag),
      .det_enable(det_enable),
      .detect_accept(detect_accept),
      .sig_window(sig_window),
      .ppdu_busy(ppdu_busy),
      .preamble_abort(preamble_abort),
      .data_abort(data_abort),
      .enter_data(enter_data),
      .leave_data(leave_data),
      .local_event_valid(local_event_valid),
      .local_event_code(local_event_code),
      .sig_known(sig_known),
      .carrier_lost(carrier_lost),
      .preamble_timeout(preamble_timeout)
  );

  // Steer the gain loops
  assign agc.freeze = (front_state != FRONT_LISTEN) || detect_accept;
  assign agc.data_phase = (front_state == FRONT_DATA);

  // Gather unit idles
  assign unit_idle[UNIT_AGC] = agc_unit.idle;
  assign unit_idle[UNIT_RING] = ring_unit.idle;
  assign unit_idle[UNIT_DET] = det_unit.idle;
  assign unit_idle[UNIT_SYNC] = sync_unit.idle;
  assign unit_idle[UNIT_FFT] = fft_unit.idle;
  assign unit_idle[UNIT_CHEST] = chest_unit.idle;
  assign unit_idle[UNIT_EQ] = eq_unit.idle;
  assign unit_idle[UNIT_DEMAP] = demap_unit.idle;
  assign unit_idle[UNIT_DINT] = dint_unit.idle;
  assign unit_idle[UNIT_VIT] = vit_unit.idle;
  assign unit_idle[UNIT_SIG] = sig_unit.idle;
  assign unit_idle[UNIT_MPDU] = mpdu_unit.idle;
  assign unit_idle[UNIT_LDPC] = ldpc_unit.idle;

  // Enable the SIG parser in the cycle that the estimator sends the PPDU's timing offset
  assign sig_offset = (front_state == FRONT_PREAMBLE) && timing_offset.valid &&
      (timing_offset.tag == front_tag);

  // Run the back state machine and unit enables
  kd_ctl_back #(
      .DRAIN_LIMIT(DRAIN_LIMIT)
  ) u_back (
      .clk(clk),
      .rst_n(rst_n),
      .rx_enable(reg_cfg.rx_enable),
      .front_state(front_state),
      .front_tag(front_tag),
      .det_enable(det_enable),
      .detect_accept(detect_accept),
      .sig_window(sig_window),
      .sig_offset(sig_offset),
      .preamble_abort(preamble_abort),
      .data_abort(data_abort),
      .enter_data(enter_data),
      .leave_data(leave_data),
      .data_ldpc(sig_result.ctx.ldpc),
      .narrow(cfg.bw == BW_1MHZ),
      .window_issue(sync_status.window_issue),
      .window_sym(sync_status.window_tag.sym),
      .window_tag(sync_status.window_tag.tag),
      .ra_accept(ra_accept),
      .ra_accept_tag(ra_accept_tag),
      .unit_idle(unit_idle),
      .unit_enable(unit_enable),
      .unit_flush(unit_flush),
      .unit_tag(unit_tag),
      .back_state(back_state),
      .back_tag(back_tag),
      .sig_drain(sig_drain),
      .flush_busy(flush_busy),
      .flush_units(flush_units),
      .forced_end_valid(forced_end_valid),
      .drain_start(drain_start),
      .ldpc_hold(ldpc_hold),
      .bcc_hold(bcc_hold)
  );

  // Drive the unit controls
  assign agc_unit.enable = unit_enable[UNIT_AGC];
  assign agc_unit.flush = unit_flush[UNIT_AGC];
  assign agc_unit.tag = unit_tag[UNIT_AGC];
  assign ring_unit.enable = unit_enable[UNIT_RING];
  assign ring_unit.flush = unit_flush[UNIT_RING];
  assign ring_unit.tag = unit_tag[UNIT_RING];
  // Drive the detector enable straight from the front state. Through the enable vector it
  // would close a false loop with the detect pulse, which kd_det gates with its own enable.
  assign det_unit.enable = det_enable;
  assign det_unit.flush = unit_flush[UNIT_DET];
  assign det_unit.tag = unit_tag[UNIT_DET];
  assign sync_unit.enable = unit_enable[UNIT_SYNC];
  assign sync_unit.flush = unit_flush[UNIT_SYNC];
  assign sync_unit.tag = unit_tag[UNIT_SYNC];
  assign fft_unit.enable = unit_enable[UNIT_FFT];
  assign fft_unit.flush = unit_flush[UNIT_FFT];
  assign fft_unit.tag = unit_tag[UNIT_FFT];
  assign chest_unit.enable = unit_enable[UNIT_CHEST];
  assign chest_unit.flush = unit_flush[UNIT_CHEST];
  assign chest_unit.tag = unit_tag[UNIT_CHEST];
  assign eq_unit.enable = unit_enable[UNIT_EQ];
  assign eq_unit.flush = unit_flush[UNIT_EQ];
  assign eq_unit.tag = unit_tag[UNIT_EQ];
  assign demap_unit.enable = unit_enable[UNIT_DEMAP];
  assign demap_unit.flush = unit_flush[UNIT_DEMAP];
  assign demap_unit.tag = unit_tag[UNIT_DEMAP];
  assign dint_unit.enable = unit_enable[UNIT_DINT];
  assign dint_unit.flush = unit_flush[UNIT_DINT];
  assign dint_unit.tag = unit_tag[UNIT_DINT];
  assign vit_unit.enable = unit_enable[UNIT_VIT];
  assign vit_unit.flush = unit_flush[UNIT_VIT];
  assign vit_unit.tag = unit_tag[UNIT_VIT];
  assign sig_unit.enable = unit_enable[UNIT_SIG];
  assign sig_unit.flush = unit_flush[UNIT_SIG];
  assign sig_unit.tag = unit_tag[UNIT_SIG];
  assign mpdu_unit.enable = unit_enable[UNIT_MPDU];
  assign mpdu_unit.flush = unit_flush[UNIT_MPDU];
  assign mpdu_unit.tag = unit_tag[UNIT_MPDU];
  assign ldpc_unit.enable = unit_enable[UNIT_LDPC];
  assign ldpc_unit.flush = unit_flush[UNIT_LDPC];
  assign ldpc_unit.tag = unit_tag[UNIT_LDPC];

  // Hold the latest CFO estimate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfo_held <= '0;
    end else if (sync_status.cfo_valid) begin
      cfo_held <= sync_status.cfo;
    end
  end

  // Track PPDUs and issue receive events
  kd_ctl_ppdu #(
      .DRAIN_LIMIT(DRAIN_LIMIT)
  ) u_ppdu (
      .clk(clk),
      .rst_n(rst_n),
      .detect_accept(detect_accept),
      .new_tag(next_tag),
      .local_event_valid(local_event_valid),
      .local_event_tag(front_tag),
      .local_event_code(local_event_code),
      .sig_event_valid(sig_event.valid),
      .sig_event_tag(sig_event.tag),
      .sig_event_code(sig_event.event_code),
      .mpdu_event_valid(mpdu_event.valid),
      .mpdu_event_tag(mpdu_event.tag),
      .mpdu_event_code(mpdu_event.event_code),
      .forced_end_valid(forced_end_valid),
      .forced_end_tag(back_tag),
      .drain_start(drain_start),
      .drain_tag(back_tag),
      .sig_known(sig_known),
      .sig_known_tag(front_tag),
      .sig_fields(sig_result.fields),
      .rssi(agc.rssi),
      .cfo(cfo_held),
      .quality_valid(eq_status.quality_valid),
      .quality_tag(eq_status.tag),
      .snr(eq_status.snr),
      .sfo(eq_status.sfo),
      .query_tag(front_tag),
      .query_ended(front_ended),
      .query_open(front_open),
      .start_pending(start_pending),
      .outstanding(outstanding),
      .ra_accept(ra_accept),
      .ra_accept_tag(ra_accept_tag),
      .forced_accept(forced_accept),
      .rx_start(rx_start),
      .rx_end(rx_end),
      .rx_end_reason(rx_end_reason),
      .rxv_sig_valid(rxv_sig_valid),
      .rxv_quality_valid(rxv_quality_valid),
      .rxv(rxv)
  );

  // Report clear channel assessment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cca_busy <= 1'b0;
    end else begin
      cca_busy <= agc.energy_busy || ppdu_busy;
    end
  end

  // Count duty and events
  assign event_pulse[0] = detect_accept;
  for (genvar reason = 0; reason < NUM_EVENT_COUNTERS - 1; reason++) begin : g_event
    assign event_pulse[reason+1] = rx_end && (rx_end_reason == kd_end_e'(reason));
  end

  kd_ctl_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(count_clear),
      .unit_enable(unit_enable),
      .event_pulse(event_pulse),
      .codeword_done(ldpc_status.codeword_done),
      .parity_ok(ldpc_status.parity_ok),
      .iterations(ldpc_status.iterations),
      .duty_count(duty_count),
      .event_count(event_count),
      .codeword_count(ldpc_codewords),
      .failed_count(ldpc_failed),
      .iteration_count(ldpc_iterations)
  );

  // Collect status bits
  assign irq_set[IRQ_RX_START] = rx_start;
  assign irq_set[IRQ_SIG_VALID] = rxv_sig_valid;
  assign irq_set[IRQ_RX_END] = rx_end;
  assign irq_set[IRQ_RX_ERROR] = rx_end && (rx_end_reason != END_GOOD);
  assign irq_set[IRQ_OVERFLOW] = rx_end && (rx_end_reason == END_OVERFLOW);
  assign irq_set[IRQ_CHAIN_ERROR] = chain_error;
  assign err_set[ERR_CHAIN] = chain_error;
  assign err_set[ERR_FORCED_END] = forced_accept;
  assign err_set[ERR_PREAMBLE_TIMEOUT] = preamble_timeout;

  // Decode registers
  kd_ctl_regs #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .MAX_MCS(MAX_MCS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .ERR_W(ERR_W)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .table_hit(table_hit),
      .table_ready(table_ready),
      .table_read_data(table_read_data),
      .table_write_allowed(table_write_allowed),
      .front_state(front_state),
      .back_state(back_state),
      .outstanding(outstanding),
      .cca_busy(cca_busy),
      .rxv(rxv),
      .sample_count(next_index),
      .duty_count(duty_count),
      .event_count(event_count),
      .ldpc_codewords(ldpc_codewords),
      .ldpc_failed(ldpc_failed),
      .ldpc_iterations(ldpc_iterations),
      .irq_set(irq_set),
      .err_set(err_set),
      .reg_cfg(reg_cfg),
      .count_clear(count_clear),
      .irq(irq)
  );

  // Hold the tables
  kd_ctl_tables u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .paddr(apb.paddr),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .write_allowed(table_write_allowed),
      .hit(table_hit),
      .ready(table_ready),
      .read_data(table_read_data),
      .bw(cfg.bw),
      .eq_enable(unit_enable[UNIT_EQ]),
      .tables(tables)
  );

  // Mark inputs the controller does not use
  always_comb begin
    unused_agc = 1'b0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      unused_agc = unused_agc ^ (^{agc.gain[chain], agc.saturation_count[chain]});
    end
  end

  assign unused_inputs = ^{
    detection.stf_end,
    detection.coarse_cfo,
    detection.metric,
    detection.ready,
    sync_status.schedule_done,
    sig_result.data_start,
    sync_status.window_tag.data_index,
    sig_result.ctx,
    ldpc_status.tag,
    eq_status.format_valid,
    eq_status.format,
    agc.settled,
    apb.pprot,
    end_armed,
    front_open,
    flush_busy,
    flush_units,
    ldpc_hold,
    bcc_hold,
    sig_drain,
    carrier_lost,
    VIT_LAYERS
  };

endmodule
