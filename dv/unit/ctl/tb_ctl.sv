// Controller unit testbench

module tb_ctl;
  import kd_pkg::*;

  localparam int unsigned CHAINS = 2;
  localparam int unsigned HALF = 5;
  localparam int unsigned CYCLES_PER_SAMPLE = 4;
  localparam int unsigned FLUSH_DELAY = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned DRAIN_LIMIT = 4096;
  localparam logic [31:0] BUILD_EXPECTED = 32'h4B44_1A98;

  logic                    clk;
  logic                    rst_n;

  logic                    adc_valid[CHAINS];
  logic signed [ADC_W-1:0] adc_re   [CHAINS];
  logic signed [ADC_W-1:0] adc_im   [CHAINS];

  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_apb_if apb ();
  kd_unit_if unit_port[NUM_UNITS] ();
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

  kd_cfg_t cfg;
  logic    rx_start;
  logic    rx_end;
  kd_end_e rx_end_reason;
  logic    rxv_sig_valid;
  logic    rxv_quality_valid;
  kd_rxv_t rxv;
  logic    cca_busy;
  logic    irq;

  kd_ctl #(
      .CHAINS(CHAINS),
      .MAX_BW(BW_8MHZ),
      .MAX_MCS(9),
      .FFT_LOG2_MAX(8),
      .VIT_LAYERS(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_re(adc_re),
      .adc_im(adc_im),
      .samples(samples),
      .apb(apb),
      .agc_unit(unit_port[UNIT_AGC]),
      .ring_unit(unit_port[UNIT_RING]),
      .det_unit(unit_port[UNIT_DET]),
      .sync_unit(unit_port[UNIT_SYNC]),
      .fft_unit(unit_port[UNIT_FFT]),
      .chest_unit(unit_port[UNIT_CHEST]),
      .eq_unit(unit_port[UNIT_EQ]),
      .demap_unit(unit_port[UNIT_DEMAP]),
      .dint_unit(unit_port[UNIT_DINT]),
      .vit_unit(unit_port[UNIT_VIT]),
      .sig_unit(unit_port[UNIT_SIG]),
      .mpdu_unit(unit_port[UNIT_MPDU]),
      .ldpc_unit(unit_port[UNIT_LDPC]),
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

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int starts = 0;
  int ends = 0;
  int sig_valids = 0;
  int quality_valids = 0;
  kd_end_e last_reason;
  logic [TAG_W-1:0] last_start_seq;
  int last_start_cycle = 0;
  int last_end_cycle = 0;
  int last_sig_cycle = 0;
  logic sample_stream = 1'b1;
  logic [INDEX_W-1:0] tb_index = '0;
  logic [TAG_W-1:0] expected_tag = '0;

  // Unit models
  logic unit_busy[NUM_UNITS];
  int flush_timer[NUM_UNITS];
  int flush_count[NUM_UNITS];
  int enable_cycles[NUM_UNITS];

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_ctl: watchdog expired at cycle %0d", cycle);
      $fatal(1, "tb_ctl: watchdog");
    end
  end

  // Report a check
  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endtask

  // Play ADC strobes on both chains
  int   sample_phase = 0;
  logic orphan_request = 1'b0;
  logic orphan_pulse = 1'b0;

  always @(negedge clk) begin
    sample_phase <= (sample_phase == CYCLES_PER_SAMPLE - 1) ? 0 : sample_phase + 1;
    adc_valid[0] <= sample_stream && (sample_phase == 0) && !orphan_pulse;
    adc_valid[1] <= (sample_stream && (sample_phase == 0)) || (orphan_request && sample_phase == 2) ||
        orphan_pulse;
    adc_re[0] <= 12'($urandom);
    adc_im[0] <= 12'($urandom);
    adc_re[1] <= 12'($urandom);
    adc_im[1] <= 12'($urandom);
  end

  // Follow the sample index
  always @(posedge clk) begin
    if (!rst_n) begin
      tb_index <= '0;
    end else if (samples.valid) begin
      tb_index <= samples.index;
    end
  end

  // Model unit idles and flushes
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
    assign unit_port[unit].idle = !unit_busy[unit];

    always @(posedge clk) begin
      if (rst_n && unit_port[unit].enable) begin
        enable_cycles[unit] <= enable_cycles[unit] + 1;
      end
    end

    always @(posedge clk) begin
      if (rst_n && unit_port[unit].flush) begin
        flush_count[unit] <= flush_count[unit] + 1;
        flush_timer[unit] <= unit_busy[unit] ? FLUSH_DELAY : 0;
        if (!unit_port[unit].enable) begin
          $display("FAIL [%0d] flush of unit %0d without enable", cycle, unit);
          failed++;
        end
      end else if (flush_timer[unit] > 0 && unit_port[unit].enable) begin
        flush_timer[unit] <= flush_timer[unit] - 1;
        if (flush_timer[unit] == 1) begin
          unit_busy[unit] <= 1'b0;
        end
      end
    end
  end

  // Watch the receive events
  bit sig_since_start = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_start) begin
        starts++;
        last_start_seq   = rxv.seq;
        last_start_cycle = cycle;
        if (starts - ends != 1) begin
          $display("FAIL [%0d] rx_start while %0d open", cycle, starts - ends - 1);
          failed++;
        end
      end
      if (rx_end) begin
        ends++;
        last_reason = rx_end_reason;
        last_end_cycle = cycle;
        if (ends > starts) begin
          $display("FAIL [%0d] rx_end without rx_start", cycle);
          failed++;
        end
        // Quality belongs to PPDUs that reached their data; a filtered PPDU may be either
        if (rx_end_reason inside {END_SIG_CRC, END_UNSUPPORTED} && rxv_quality_valid) begin
          $display("FAIL [%0d] rxv_quality_valid for a PPDU that never reached its data", cycle);
          failed++;
        end
        if (rx_end_reason inside {END_GOOD, END_CARRIER_LOST, END_OVERFLOW} && sig_since_start &&
            !rxv_quality_valid) begin
          $display("FAIL [%0d] rx_end without rxv_quality_valid", cycle);
          failed++;
        end
      end
      if (rx_start) begin
        sig_since_start = 1'b0;
      end
      if (rxv_sig_valid) begin
        sig_since_start = 1'b1;
        sig_valids++;
        last_sig_cycle = cycle;
      end
      if (rxv_quality_valid) begin
        quality_valids++;
      end
    end
  end

  // Drive one cycle
  task automatic next_cycle(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic sample_point();
    #(HALF - 1);
  endtask

  // Register port
  int wait_states;
  int access_cycle;

  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                              input logic [31:0] data, input logic [3:0] strobe,
                              output logic [31:0] read_data, output logic error);
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = address;
    apb.pwdata = data;
    apb.pstrb = strobe;
    apb.pprot = 3'b000;
    @(negedge clk);
    apb.penable = 1'b1;
    wait_states = 0;
    forever begin
      sample_point();
      if (apb.pready) break;
      wait_states++;
      @(negedge clk);
    end
    access_cycle = cycle;
    read_data = apb.prdata;
    error = apb.pslverr;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                           output logic error);
    logic [31:0] unused_data;
    apb_transfer(1'b1, address, data, 4'hF, unused_data, error);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                          output logic error);
    apb_transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

  task automatic write_ok(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
    logic error;
    apb_write(address, data, error);
    check(!error, $sformatf("write 0x%03h accepted", address));
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                             input string name);
    logic [31:0] data;
    logic error;
    apb_read(address, data, error);
    check(!error && data == expected, $sformatf(
          "%s at 0x%03h reads 0x%08h, expected 0x%08h", name, address, data, expected));
  endtask

  task automatic write_error(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                             input string name);
    logic error;
    apb_write(address, data, error);
    check(error, $sformatf("%s: write 0x%03h gives PSLVERR", name, address));
  endtask

  // Stimulus helpers
  task automatic clear_stimulus();
    detection.detect = 1'b0;
    detection.stf_end = '0;
    detection.coarse_cfo = '0;
    detection.metric = '0;
    detection.ready = 1'b1;
    sync_status.cfo_valid = 1'b0;
    sync_status.cfo = '0;
    sync_status.sig_start = 1'b0;
    sync_status.window_issue = 1'b0;
    sync_status.window_tag = '0;
    sync_status.schedule_done = 1'b0;
    timing_offset.valid = 1'b0;
    timing_offset.offset = '0;
    timing_offset.tag = '0;
    sig_result.done = 1'b0;
    sig_result.crc_ok = 1'b0;
    sig_result.supported = 1'b0;
    sig_result.id_match = 1'b0;
    sig_result.end_valid = 1'b0;
    sig_result.end_index = '0;
    sig_result.data_start = '0;
    sig_result.fields = '0;
    sig_result.ctx = '0;
    eq_status.format_valid = 1'b0;
    eq_status.format = FMT_SHORT;
    eq_status.quality_valid = 1'b0;
    eq_status.snr = '0;
    eq_status.sfo = '0;
    eq_status.tag = '0;
    ldpc_status.codeword_done = 1'b0;
    ldpc_status.parity_ok = 1'b0;
    ldpc_status.iterations = '0;
    ldpc_status.tag = '0;
    sig_event.valid = 1'b0;
    sig_event.tag = '0;
    sig_event.event_code = EV_DONE;
    mpdu_event.valid = 1'b0;
    mpdu_event.tag = '0;
    mpdu_event.event_code = EV_DONE;
    chest_event.valid = 1'b0;
    chest_event.tag = '0;
    chest_event.event_code = EV_UNSUPPORTED;
    agc.energy_busy = 1'b0;
    agc.settled = 1'b1;
    agc.rssi = -8'sd40;
    agc.noise_floor_db = 8'd20;
    agc.symbol_power_valid = 1'b0;
    agc.symbol_power_db = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      agc.gain[chain] = 7'd64;
      agc.saturation_count[chain] = '0;
    end
    tables.tp_read = 1'b0;
    tables.tp_bw = BW_2MHZ;
    tables.tp_pattern = '0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
  endtask

  task automatic set_units_busy(input logic busy);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      unit_busy[unit] = busy;
    end
  endtask

  task automatic set_back_busy(input logic busy);
    unit_busy[UNIT_SYNC] = busy;
    unit_busy[UNIT_FFT] = busy;
    unit_busy[UNIT_CHEST] = busy;
    unit_busy[UNIT_EQ] = busy;
    unit_busy[UNIT_DEMAP] = busy;
    unit_busy[UNIT_DINT] = busy;
    unit_busy[UNIT_VIT] = busy;
    unit_busy[UNIT_MPDU] = busy;
  endtask

  task automatic clear_flush_counts();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      flush_count[unit] = 0;
    end
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    next_cycle(cycles);
    rst_n = 1'b1;
  endtask

  // Pulse one detection
  task automatic detect_ppdu();
    @(negedge clk);
    check(dut.det_enable, "detector enabled before detection");
    detection.detect  = 1'b1;
    detection.stf_end = tb_index + 24'd16;
    sample_point();
    check(unit_port[UNIT_SYNC].enable, "sync enabled in the detection cycle");
    @(negedge clk);
    detection.detect = 1'b0;
    expected_tag = expected_tag + 1'b1;
    check(dut.front_state == FRONT_PREAMBLE, "front in PREAMBLE after detection");
    check(agc.freeze, "gain frozen after detection");
  endtask

  // Open the SIG window
  task automatic start_sig();
    @(negedge clk);
    sync_status.cfo_valid = 1'b1;
    sync_status.cfo = 24'sh001234;
    sync_status.sig_start = 1'b1;
    @(negedge clk);
    sync_status.cfo_valid = 1'b0;
    sync_status.sig_start = 1'b0;
    sample_point();
    check(dut.sig_window, "SIG window open after sig_start");
    check(unit_port[UNIT_EQ].enable && unit_port[UNIT_VIT].enable && unit_port[UNIT_SIG].enable,
          "SIG chain enabled in the window");
  endtask

  // Report a SIG result
  kd_fmt_e sig_format = FMT_SHORT;

  task automatic finish_sig(input logic crc_ok, input logic supported, input logic id_match,
                            input logic end_valid, input int end_samples,
                            input logic [ID_W-1:0] id = 9'd90, input logic with_event = 1'b0,
                            input kd_event_e event_code = EV_DONE, input logic ldpc = 1'b0);
    @(negedge clk);
    sig_event.valid = with_event;
    sig_event.tag = expected_tag - 1'b1;
    sig_event.event_code = event_code;
    sig_result.done = 1'b1;
    sig_result.crc_ok = crc_ok;
    sig_result.supported = supported;
    sig_result.id_match = id_match;
    sig_result.end_valid = end_valid;
    sig_result.end_index = tb_index + 24'(end_samples);
    sig_result.fields = '0;
    sig_result.fields.fmt = sig_format;
    sig_result.fields.id = id;
    sig_result.fields.mcs = 4'd3;
    sig_result.fields.length = 9'd100;
    sig_result.fields.coding = ldpc;
    sig_result.ctx = '0;
    sig_result.ctx.tag = expected_tag - 1'b1;
    sig_result.ctx.ldpc = ldpc;
    @(negedge clk);
    sig_result.done = 1'b0;
    sig_event.valid = 1'b0;
  endtask

  task automatic pulse_mpdu_event(input kd_event_e code, input logic [TAG_W-1:0] tag);
    @(negedge clk);
    mpdu_event.valid = 1'b1;
    mpdu_event.tag = tag;
    mpdu_event.event_code = code;
    @(negedge clk);
    mpdu_event.valid = 1'b0;
  endtask

  task automatic pulse_sig_event(input kd_event_e code, input logic [TAG_W-1:0] tag);
    @(negedge clk);
    sig_event.valid = 1'b1;
    sig_event.tag = tag;
    sig_event.event_code = code;
    @(negedge clk);
    sig_event.valid = 1'b0;
  endtask

  task automatic report_symbol_power(input logic [POWER_W-1:0] power);
    @(negedge clk);
    agc.symbol_power_valid = 1'b1;
    agc.symbol_power_db = power;
    @(negedge clk);
    agc.symbol_power_valid = 1'b0;
  endtask

  task automatic wait_front(input kd_front_e state, input int limit, output int waited);
    waited = 0;
    while (dut.front_state != state && waited < limit) begin
      next_cycle();
      waited++;
    end
  endtask

  task automatic wait_end_reached(output int waited);
    waited = 0;
    while (!dut.end_reached && waited < 100000) begin
      next_cycle();
      waited++;
    end
  endtask

  task automatic wait_ends(input int count, input int limit);
    int waited = 0;
    while (ends < count && waited < limit) begin
      next_cycle();
      waited++;
    end
  endtask

  task automatic wait_back_idle(input int limit);
    int waited = 0;
    while (dut.back_state != BACK_IDLE && waited < limit) begin
      next_cycle();
      waited++;
    end
    check(dut.back_state == BACK_IDLE, "back end returns to IDLE");
  endtask

  // Check the listen bound from the computed end
  task automatic check_listen_bound(input string name);
    int waited;
    int listen_wait;
    wait_end_reached(waited);
    wait_front(FRONT_LISTEN, 200, listen_wait);
    check(listen_wait <= 64, $sformatf(
          "%s: LISTEN %0d cycles after the computed end", name, listen_wait));
  endtask

  function automatic logic [APB_ADDR_W-1:0] layout_address(input int format, input int field);
    return (format == SIG_LAYOUT_1M) ? TBL_SIG_LAYOUT_1M + 12'(4 * field) :
        TBL_SIG_LAYOUT + 12'(128 * format + 4 * field);
  endfunction

  // Test bodies
  task automatic test_reset_values();
    $display("tb_ctl: reset values");
    read_expect(REG_BUILD, BUILD_EXPECTED, "BUILD");
    read_expect(REG_CTRL, 32'h0000_0010, "CTRL");
    read_expect(REG_CHAN, 32'h0, "CHAN");
    read_expect(REG_ID_MATCH0, 32'h0, "ID_MATCH0");
    read_expect(REG_ID_MATCH1, 32'h0, "ID_MATCH1");
    read_expect(REG_MAC_LO, 32'h0, "MAC_LO");
    read_expect(REG_MAC_HI, 32'h0, "MAC_HI");
    read_expect(REG_DET_CFG, 32'h0000_0380, "DET_CFG");
    read_expect(REG_AGC_CFG, 32'h0040_2833, "AGC_CFG");
    read_expect(REG_CARRIER_CFG, 32'h0000_0002, "CARRIER_CFG");
    read_expect(REG_STATUS, 32'h0000_0010, "STATUS");
    read_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    read_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    read_expect(REG_RXV0, 32'h0, "RXV0");
    read_expect(REG_RXV1, 32'h0, "RXV1");
    read_expect(REG_RXV2, 32'h0, "RXV2");
    read_expect(REG_ERR_STATUS, 32'h0, "ERR_STATUS");
    read_expect(REG_COUNT_CLEAR, 32'h0, "COUNT_CLEAR");
    read_expect(REG_LDPC_CFG, 32'h0B05_080B, "LDPC_CFG");
    read_expect(REG_RXV3, 32'h0, "RXV3");
    read_expect(REG_LDPC_CODEWORDS, 32'h0, "LDPC_CODEWORDS");
    read_expect(REG_LDPC_FAILED, 32'h0, "LDPC_FAILED");
    read_expect(REG_LDPC_ITERATIONS, 32'h0, "LDPC_ITERATIONS");
    for (int format = 0; format < SIG_FORMATS; format++) begin
      for (int field = 0; field < SIG_FIELDS; field++) begin
        read_expect(layout_address(format, field), 32'h0, "SIG layout");
      end
    end
    read_expect(TBL_SIG_CRC, 32'h0, "CRC");
    read_expect(TBL_SIG_CRC_1M, 32'h0, "1 MHz CRC");
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      read_expect(REG_DUTY_BASE + 12'(4 * unit), 32'h0, $sformatf("duty counter %0d", unit));
    end
    for (int counter = 0; counter < NUM_EVENT_COUNTERS; counter++) begin
      read_expect(REG_EVENT_BASE + 12'(4 * counter), 32'h0, $sformatf("event counter %0d", counter
                  ));
    end
    for (int width = 0; width < TP_WIDTHS; width++) begin
      read_expect(TBL_TP_COUNT + 12'(4 * width), 32'h0, "pilot count");
    end
    check(
        cfg.agc_enable && !cfg.rx_enable && cfg.det_threshold == 8'h80 &&
              cfg.det_rise_db == 8'd3 && cfg.agc_target_db == 7'd51 &&
              cfg.ed_threshold_db == 7'd40 && cfg.manual_gain == 7'd64 &&
              cfg.carrier_margin_db == 8'd2 && !cfg.ldpc_enable &&
              cfg.ldpc_iteration_cap[0] == 5'd11 && cfg.ldpc_iteration_cap[1] == 5'd8 &&
              cfg.ldpc_iteration_cap[2] == 5'd5 && cfg.ldpc_iteration_cap[3] == 5'd11,
        "cfg carries the reset values");
    check(!irq && !rx_start && !rx_end && !cca_busy, "outputs quiet after reset");
  endtask

  task automatic test_register_access();
    logic [31:0] data;
    logic error;
    $display("tb_ctl: register read and write");
    write_ok(REG_CTRL, 32'hFFFF_FFFE);
    read_expect(REG_CTRL, 32'h0000_003E, "CTRL");
    check(cfg.ldpc_enable, "cfg.ldpc_enable follows CTRL bit 5");
    write_ok(REG_CTRL, 32'h0000_0010);
    write_ok(REG_CHAN, 32'h0000_0002);
    read_expect(REG_CHAN, 32'h2, "CHAN");
    check(cfg.bw == BW_8MHZ, "cfg.bw follows CHAN in LISTEN");
    write_ok(REG_CHAN, 32'hFFFF_FFFC);
    read_expect(REG_CHAN, 32'h4, "CHAN at 1 MHz");
    check(cfg.bw == BW_1MHZ, "cfg.bw at 1 MHz");
    write_ok(REG_CHAN, 32'h0000_0000);
    write_ok(REG_ID_MATCH0, 32'hFFFF_F5A5);
    read_expect(REG_ID_MATCH0, 32'h0000_05A5, "ID_MATCH0");
    check(cfg.match_id0 == 9'h1A5 && !cfg.match_uplink0 && cfg.match_enable0, "cfg ID pair 0");
    write_ok(REG_ID_MATCH1, 32'h0000_0312);
    read_expect(REG_ID_MATCH1, 32'h0000_0312, "ID_MATCH1");
    check(cfg.match_id1 == 9'h112 && cfg.match_uplink1 && !cfg.match_enable1, "cfg ID pair 1");
    write_ok(REG_MAC_LO, 32'h3322_1100);
    write_ok(REG_MAC_HI, 32'hABCD_5544);
    read_expect(REG_MAC_LO, 32'h3322_1100, "MAC_LO");
    read_expect(REG_MAC_HI, 32'h0000_5544, "MAC_HI");
    check(cfg.mac_address == 48'h5544_3322_1100, "cfg MAC address");
    write_ok(REG_DET_CFG, 32'hFFFF_0A40);
    read_expect(REG_DET_CFG, 32'h0000_0A40, "DET_CFG");
    write_ok(REG_AGC_CFG, 32'hFFFF_FFFF);
    read_expect(REG_AGC_CFG, 32'h007F_7F7F, "AGC_CFG");
    write_ok(REG_AGC_CFG, 32'h0040_2833);
    write_ok(REG_CARRIER_CFG, 32'h0000_0109);
    read_expect(REG_CARRIER_CFG, 32'h0000_0009, "CARRIER_CFG");
    check(cfg.carrier_margin_db == 8'd9, "cfg carrier margin");
    write_ok(REG_CARRIER_CFG, 32'h0000_0006);
    write_ok(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    read_expect(REG_IRQ_ENABLE, 32'h0000_003F, "IRQ_ENABLE");
    write_ok(REG_IRQ_ENABLE, 32'h0);

    // Check byte strobes
    apb_transfer(1'b1, REG_DET_CFG, 32'h0000_5511, 4'b0010, data, error);
    check(!error, "strobed write accepted");
    read_expect(REG_DET_CFG, 32'h0000_5540, "DET_CFG after a lane-1 write");
    write_ok(REG_DET_CFG, 32'h0000_0680);
    write_ok(REG_COUNT_CLEAR, 32'h0);
    read_expect(REG_COUNT_CLEAR, 32'h0, "COUNT_CLEAR");

    // Iteration caps, a cap of 0 taken as 1
    write_ok(REG_LDPC_CFG, 32'hFFFF_FFFF);
    read_expect(REG_LDPC_CFG, 32'h1F1F_1F1F, "LDPC_CFG with every bit written");
    check(cfg.ldpc_iteration_cap[0] == 5'd31 && cfg.ldpc_iteration_cap[1] == 5'd31 &&
              cfg.ldpc_iteration_cap[2] == 5'd31 && cfg.ldpc_iteration_cap[3] == 5'd31,
          "cfg caps at 31");
    write_ok(REG_LDPC_CFG, 32'h0000_0000);
    read_expect(REG_LDPC_CFG, 32'h0, "LDPC_CFG reads 0 back");
    check(cfg.ldpc_iteration_cap[0] == 5'd1 && cfg.ldpc_iteration_cap[1] == 5'd1 &&
              cfg.ldpc_iteration_cap[2] == 5'd1 && cfg.ldpc_iteration_cap[3] == 5'd1,
          "cfg takes a cap of 0 as 1");
    write_ok(REG_LDPC_CFG, 32'h0C03_0A07);
    check(cfg.ldpc_iteration_cap[0] == 5'd7 && cfg.ldpc_iteration_cap[1] == 5'd10 &&
              cfg.ldpc_iteration_cap[2] == 5'd3 && cfg.ldpc_iteration_cap[3] == 5'd12,
          "cfg caps by width");
    apb_transfer(1'b1, REG_LDPC_CFG, 32'h0011_0000, 4'b0100, data, error);
    check(!error, "strobed LDPC_CFG write accepted");
    read_expect(REG_LDPC_CFG, 32'h0C11_0A07, "LDPC_CFG after a lane-2 write");
    apb_transfer(1'b1, REG_LDPC_CFG, 32'h0900_0000, 4'b1000, data, error);
    read_expect(REG_LDPC_CFG, 32'h0911_0A07, "LDPC_CFG after a lane-3 write");
    check(cfg.ldpc_iteration_cap[3] == 5'd9, "1 MHz cap from lane 3");
    write_ok(REG_LDPC_CFG, 32'h0B05_080B);
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic error;
    $display("tb_ctl: PSLVERR cases");
    apb_read(12'h060, data, error);
    check(error, "unmapped 0x060 read gives PSLVERR");
    apb_read(12'h3FC, data, error);
    check(error, "unmapped 0x3FC read gives PSLVERR");
    apb_read(12'h006, data, error);
    check(error, "unaligned read gives PSLVERR");
    apb_read(12'h44C, data, error);
    check(error, "SIG layout field 19 gives PSLVERR");
    apb_read(12'h508, data, error);
    check(error, "0x508 gives PSLVERR");
    apb_read(12'h57C, data, error);
    check(error, "0x57C gives PSLVERR");
    apb_read(12'h5CC, data, error);
    check(error, "1 MHz layout field 19 gives PSLVERR");
    apb_read(12'h610, data, error);
    check(error, "pilot count of width 4 gives PSLVERR");
    apb_read(REG_EVENT_BASE + 12'(4 * NUM_EVENT_COUNTERS), data, error);
    check(error, "address past the event counters gives PSLVERR");
    write_error(12'h060, 32'h1, "unmapped");
    write_error(REG_RXV3, 32'h1, "RXV3 is read-only");
    write_error(REG_LDPC_CODEWORDS, 32'h1, "LDPC_CODEWORDS is read-only");
    write_error(REG_LDPC_FAILED, 32'h1, "LDPC_FAILED is read-only");
    write_error(REG_LDPC_ITERATIONS, 32'h1, "LDPC_ITERATIONS is read-only");
    write_error(REG_BUILD, 32'h1, "BUILD is read-only");
    write_error(REG_STATUS, 32'h1, "STATUS is read-only");
    write_error(REG_RXV0, 32'h1, "RXV0 is read-only");
    write_error(REG_RXV1, 32'h1, "RXV1 is read-only");
    write_error(REG_RXV2, 32'h1, "RXV2 is read-only");
    write_error(REG_SAMPLE_COUNT, 32'h1, "SAMPLE_COUNT is read-only");
    write_error(REG_DUTY_BASE, 32'h1, "duty counter is read-only");
    write_error(REG_EVENT_BASE + 12'h4, 32'h1, "event counter is read-only");
    write_error(REG_CHAN, 32'h3, "16 MHz is not in the build");
    for (int value = 5; value < 8; value++) begin
      write_error(REG_CHAN, 32'(value), "CHAN value above 1 MHz");
    end
    read_expect(REG_CHAN, 32'h0, "CHAN after a refused width");
    read_expect(REG_BUILD, BUILD_EXPECTED, "BUILD after a refused write");

    // Refuse table writes while enabled
    write_ok(REG_CTRL, 32'h0000_0011);
    write_error(TBL_SIG_LAYOUT, 32'h0000_0101, "layout write while enabled");
    write_error(TBL_SIG_CRC, 32'h26FF_FF07, "CRC write while enabled");
    write_error(TBL_TP_COUNT, 32'h0000_000E, "count write while enabled");
    write_error(TBL_TP_PILOTS, 32'h01F4_01E4, "pilot write while enabled");
    read_expect(TBL_SIG_LAYOUT, 32'h0, "layout unchanged after refusal");
    read_expect(TBL_SIG_CRC, 32'h0, "CRC unchanged after refusal");
    read_expect(TBL_TP_COUNT, 32'h0, "count unchanged after refusal");
    write_ok(REG_CTRL, 32'h0000_0010);
  endtask

  task automatic test_tables();
    logic [31:0] data;
    logic error;
    $display("tb_ctl: tables");
    write_ok(TBL_SIG_LAYOUT + 12'h014, 32'hFFFF_F907);
    read_expect(TBL_SIG_LAYOUT + 12'h014, 32'h0000_0907, "layout short id");
    check(
        tables.sig_layout[0][FIELD_ID].offset == 6'd7 &&
              tables.sig_layout[0][FIELD_ID].width == 4'd9,
        "layout drives the table port");
    write_ok(TBL_SIG_LAYOUT + 12'h080 + 12'h044, 32'h0000_062A);
    read_expect(TBL_SIG_LAYOUT + 12'h0C4, 32'h0000_062A, "layout long tail");
    check(tables.sig_layout[1][FIELD_TAIL].width == 4'd6, "long layout on the table port");
    write_ok(TBL_SIG_CRC, 32'hE6FF_FF07);
    read_expect(TBL_SIG_CRC, 32'h26FF_FF07, "CRC");
    check(
        tables.crc.polynomial == 8'h07 && tables.crc.init == 8'hFF &&
              tables.crc.xor_out == 8'hFF && tables.crc.covered_bits == 6'd38,
        "CRC on the table port");
    write_ok(TBL_TP_COUNT, 32'h0000_000E);
    write_ok(TBL_TP_COUNT + 12'h4, 32'h0000_0013);
    write_ok(TBL_TP_COUNT + 12'h8, 32'h0000_001E);
    read_expect(TBL_TP_COUNT + 12'h4, 32'h13, "pilot count 4 MHz");
    check(tables.tp_count[0] == 6'd14 && tables.tp_count[2] == 6'd30, "counts on the table port");

    // 1 MHz layout, CRC and pilot count
    write_ok(TBL_SIG_LAYOUT_1M + 12'(4 * FIELD_MCS), 32'h0000_0407);
    write_ok(TBL_SIG_LAYOUT_1M + 12'(4 * FIELD_RESERVED), 32'h0000_0106);
    read_expect(TBL_SIG_LAYOUT_1M + 12'(4 * FIELD_MCS), 32'h0000_0407, "1 MHz layout MCS");
    read_expect(TBL_SIG_LAYOUT + 12'(4 * FIELD_MCS), 32'h0, "short layout untouched");
    check(tables.sig_layout[SIG_LAYOUT_1M][FIELD_MCS].offset == 6'd7 &&
              tables.sig_layout[SIG_LAYOUT_1M][FIELD_RESERVED].width == 4'd1,
          "1 MHz layout on the table port");
    write_ok(TBL_SIG_CRC_1M, 32'h1AF0_F030);
    read_expect(TBL_SIG_CRC_1M, 32'h1AF0_F030, "1 MHz CRC");
    read_expect(TBL_SIG_CRC, 32'h26FF_FF07, "CRC kept");
    write_ok(REG_CHAN, 32'h4);
    check(tables.crc.covered_bits == 6'd26 && tables.crc.polynomial == 8'h30,
          "1 MHz CRC on the table port at 1 MHz");
    write_ok(REG_CHAN, 32'h0);
    check(tables.crc.covered_bits == 6'd38, "48-bit SIG CRC on the table port at 2 MHz");
    write_ok(TBL_TP_COUNT + 12'hC, 32'h0000_000D);
    read_expect(TBL_TP_COUNT + 12'hC, 32'hD, "pilot count 1 MHz");
    check(tables.tp_count[3] == 6'd13, "1 MHz count on the table port");

    // Fill a few pilot patterns
    for (int width = 0; width < TP_WIDTHS; width++) begin
      for (int pattern = 0; pattern < 32; pattern += 13) begin
        for (int pair = 0; pair < 4; pair++) begin
          write_ok(TBL_TP_PILOTS + 12'(width * 12'h200 + pattern * 16 + pair * 4), {
                   7'd0,
                   9'(width * 100 + pattern * 4 + 2 * pair + 1),
                   7'd0,
                   9'(-(width * 100 + pattern * 4 + 2 * pair))
                   });
        end
      end
    end
    for (int width = 0; width < TP_WIDTHS; width++) begin
      for (int pattern = 0; pattern < 32; pattern += 13) begin
        for (int pair = 0; pair < 4; pair++) begin
          read_expect(TBL_TP_PILOTS + 12'(width * 12'h200 + pattern * 16 + pair * 4), {
                      7'd0,
                      9'(width * 100 + pattern * 4 + 2 * pair + 1),
                      7'd0,
                      9'(-(width * 100 + pattern * 4 + 2 * pair))
                      }, "pilot pair");
        end
      end
    end

    // Write one lane of a pilot pair
    apb_transfer(1'b1, TBL_TP_PILOTS + 12'h004, 32'h0000_0005, 4'b0001, data, error);
    check(!error, "strobed pilot write accepted");
    read_expect(TBL_TP_PILOTS + 12'h004, {7'd0, 9'd3, 7'd0, 9'h105}, "pilot pair after lane write");
    write_ok(TBL_TP_PILOTS + 12'h004, {7'd0, 9'd3, 7'd0, 9'(-2)});

  endtask

  // Read patterns for the equalizer inside a SIG window
  task automatic test_table_reads();
    logic [31:0] expected;
    int end_count;
    $display("tb_ctl: equalizer reads of the pilot table");
    write_ok(REG_CTRL, 32'h0000_0011);
    end_count = ends;
    detect_ppdu();
    start_sig();
    for (int width = 0; width < TP_WIDTHS; width++) begin
      @(negedge clk);
      tables.tp_read = 1'b1;
      tables.tp_bw = (width == 3) ? BW_1MHZ : kd_bw_e'(width);
      tables.tp_pattern = 5'd13;
      @(negedge clk);
      tables.tp_read = 1'b0;
      for (int pilot = 0; pilot < 8; pilot++) begin
        check(
            tables.tp_pilot[pilot] == ((pilot % 2 == 1) ? 9'(width * 100 + 52 + pilot) :
                                         9'(-(width * 100 + 52 + pilot))),
            $sformatf("equalizer read of width %0d pilot %0d", width, pilot));
      end
    end

    // Take the RAM from the equalizer's repeated reads, which keep their data
    expected = {7'd0, 9'(100 + 52 + 3), 7'd0, 9'(-(100 + 52 + 2))};
    fork
      begin
        @(negedge clk);
        tables.tp_read = 1'b1;
        tables.tp_bw = BW_4MHZ;
        tables.tp_pattern = 5'd13;
        next_cycle(40);
        tables.tp_read = 1'b0;
      end
      begin
        repeat (2) @(negedge clk);
        for (int read = 0; read < 39; read++) begin
          sample_point();
          for (int pilot = 0; pilot < 8; pilot++) begin
            check(
                tables.tp_pilot[pilot] == ((pilot % 2 == 1) ? 9'(100 + 52 + pilot) :
                                             9'(-(100 + 52 + pilot))),
                $sformatf("equalizer read %0d pilot %0d during a transfer", read, pilot));
          end
          @(negedge clk);
        end
      end
      begin
        read_expect(TBL_TP_PILOTS + 12'h200 + 12'(13 * 16) + 12'h4, expected, "pilot read");
        check(wait_states == 1, $sformatf(
              "pilot read waited %0d cycles for the equalizer's first read", wait_states));
        next_cycle(3);
        read_expect(TBL_TP_PILOTS + 12'h200 + 12'(13 * 16) + 12'h4, expected, "pilot read");
        check(wait_states == 0, $sformatf(
              "pilot read waited %0d cycles for repeated equalizer reads", wait_states));
      end
    join
    read_expect(TBL_TP_PILOTS + 12'h200 + 12'(13 * 16) + 12'h4, expected, "pilot read");
    check(wait_states == 0, "pilot read without collision has no wait state");
    write_error(TBL_TP_PILOTS, 32'h0, "pilot write during a PPDU");
    finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
    wait_ends(end_count + 1, 20);
    check(last_reason == END_SIG_CRC, "SIG CRC ends the table PPDU");
    write_ok(REG_CTRL, 32'h0000_0010);
  endtask

  task automatic test_status_and_counters();
    logic [31:0] data;
    logic [31:0] later;
    logic error;
    $display("tb_ctl: interrupts, errors and counters");
    write_ok(REG_IRQ_STATUS, 32'h0000_003F);
    read_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every bit");
    write_ok(REG_IRQ_ENABLE, 32'h0000_0020);
    orphan_request = 1'b1;
    next_cycle(8);
    orphan_request = 1'b0;
    next_cycle(2);
    read_expect(REG_ERR_STATUS, 32'h1, "ERR_STATUS after an orphan strobe");
    read_expect(REG_IRQ_STATUS, 32'h20, "IRQ_STATUS after an orphan strobe");
    check(irq, "irq raised for the chain error");
    write_ok(REG_IRQ_STATUS, 32'h0000_0020);
    write_ok(REG_ERR_STATUS, 32'h0000_0001);
    read_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
    read_expect(REG_ERR_STATUS, 32'h0, "ERR_STATUS cleared");
    check(!irq, "irq dropped after the clear");
    write_ok(REG_IRQ_ENABLE, 32'h0);

    // Sample count and duty
    apb_read(REG_SAMPLE_COUNT, data, error);
    next_cycle(40);
    apb_read(REG_SAMPLE_COUNT, later, error);
    check(later - data >= 10 && later - data <= 14, $sformatf(
          "SAMPLE_COUNT advanced by %0d", later - data));
    write_ok(REG_COUNT_CLEAR, 32'h1);
    read_expect(REG_DUTY_BASE + 12'(4 * UNIT_AGC), 32'h0, "agc duty while disabled");
    read_expect(REG_DUTY_BASE + 12'(4 * UNIT_DET), 32'h0, "detector duty while disabled");
    write_ok(REG_CTRL, 32'h0000_0011);
    next_cycle(20);
    write_ok(REG_CTRL, 32'h0000_0010);
    apb_read(REG_DUTY_BASE + 12'(4 * UNIT_DET), data, error);
    check(data >= 20 && data <= 30, $sformatf("detector duty %0d over the enabled window", data));
    read_expect(REG_DUTY_BASE + 12'(4 * UNIT_CHEST), 32'h0, "no post-FFT duty in listen");
    write_ok(REG_COUNT_CLEAR, 32'h1);
  endtask

  // One good PPDU, returns the tag
  task automatic good_ppdu(input int end_samples, output logic [TAG_W-1:0] tag);
    int start_count;
    start_count = starts;
    tag = expected_tag;
    detect_ppdu();
    set_back_busy(1'b1);
    next_cycle(10);
    start_sig();
    next_cycle(10);
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, end_samples);
    next_cycle(2);
    check(dut.front_state == FRONT_DATA && dut.back_state == BACK_RUN, "DATA and RUN after SIG");
    check(unit_port[UNIT_MPDU].enable && unit_port[UNIT_CHEST].enable, "back end running");
    check(starts == start_count + 1, "rx_start issued");
    check(sig_valids > 0 && last_sig_cycle > last_start_cycle, "rxv_sig_valid after rx_start");
  endtask

  task automatic test_good();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: good PPDU");
    write_ok(REG_IRQ_ENABLE, 32'h0000_0004);
    write_ok(REG_CTRL, 32'h0000_0011);
    end_count = ends;
    good_ppdu(40, tag);
    check(rxv.seq == tag && rxv.sig.id == 9'd90 && rxv.rssi == -8'sd40 && rxv.cfo == 24'sh001234,
          "receive vector after rxv_sig_valid");
    check(cca_busy, "cca_busy during the PPDU");
    check_listen_bound("good");
    check(dut.back_state == BACK_DRAIN, "back end drains after the end");
    check(unit_port[UNIT_FFT].enable && unit_port[UNIT_EQ].enable, "drain keeps the FFT and eq");
    @(negedge clk);
    eq_status.quality_valid = 1'b1;
    eq_status.snr = 8'd77;
    eq_status.sfo = 16'sh0123;
    eq_status.tag = tag;

    // Send a later report of another PPDU, which must be dropped
    @(negedge clk);
    eq_status.snr = 8'd99;
    eq_status.sfo = 16'sh0456;
    eq_status.tag = tag + 1'b1;
    @(negedge clk);
    eq_status.quality_valid = 1'b0;
    next_cycle(20);
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 100);
    check(ends == end_count + 1 && last_reason == END_GOOD, "rx_end good");
    check(rxv.snr == 8'd77 && rxv.sfo == 16'sh0123, "quality fields of its own tag with rx_end");
    set_back_busy(1'b0);
    wait_back_idle(100);
    check(!cca_busy, "cca_busy released");
    check(irq, "irq for rx_end");
    write_ok(REG_IRQ_STATUS, 32'h3F);
    write_ok(REG_IRQ_ENABLE, 32'h0);
    read_expect(REG_EVENT_BASE, 32'h1, "detection counter");
    read_expect(REG_EVENT_BASE + 12'h4, 32'h1, "good counter");
  endtask

  task automatic test_sig_crc();
    int end_count;
    int sig_count;
    int waited;
    $display("tb_ctl: SIG CRC failure");
    end_count = ends;
    sig_count = sig_valids;
    clear_flush_counts();
    detect_ppdu();
    unit_busy[UNIT_SYNC] = 1'b1;
    start_sig();
    finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
    wait_front(FRONT_LISTEN, 4, waited);
    check(dut.front_state == FRONT_LISTEN, "SIG CRC returns to LISTEN at once");
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_SIG_CRC, "rx_end SIG CRC");
    check(flush_count[UNIT_SYNC] == 1 && flush_count[UNIT_SIG] == 1 && flush_count[UNIT_EQ] == 1,
          "front and SIG chain flushed");
    next_cycle(10);
    check(!unit_busy[UNIT_SYNC] && !unit_port[UNIT_SYNC].enable, "sync idle and off after flush");
    check(!cca_busy, "cca_busy released after the SIG failure");
    check(sig_valids == sig_count, "no rxv_sig_valid for a failed SIG");
  endtask

  // The SIG parser is enabled in the cycle of its own PPDU's timing offset only
  task automatic test_offset_enable();
    int end_count;
    $display("tb_ctl: SIG parser enabled for the timing offset");
    end_count = ends;
    detect_ppdu();
    next_cycle(3);
    timing_offset.valid = 1'b1;
    timing_offset.offset = 8'sd5;
    timing_offset.tag = expected_tag;
    sample_point();
    check(!unit_port[UNIT_SIG].enable, "SIG parser off for another PPDU's offset");
    @(negedge clk);
    timing_offset.tag = expected_tag - 1'b1;
    sample_point();
    check(unit_port[UNIT_SIG].enable, "SIG parser on for its PPDU's offset");
    @(negedge clk);
    timing_offset.valid = 1'b0;
    sample_point();
    check(!unit_port[UNIT_SIG].enable, "SIG parser off again after the offset");
    start_sig();
    finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
    wait_ends(end_count + 1, 20);
    check(last_reason == END_SIG_CRC, "rx_end SIG CRC after the offset case");
    next_cycle(10);
  endtask

  task automatic test_no_end();
    int end_count;
    $display("tb_ctl: SIG without a computable end");
    end_count = ends;
    detect_ppdu();
    start_sig();
    finish_sig(1'b1, 1'b0, 1'b1, 1'b0, 0);
    next_cycle(2);
    check(dut.front_state == FRONT_LISTEN, "no computable end returns to LISTEN at once");
    wait_ends(end_count + 1, 20);
    check(last_reason == END_UNSUPPORTED, "rx_end unsupported");
  endtask

  task automatic test_unsupported();
    int end_count;
    $display("tb_ctl: unsupported PPDU");
    end_count = ends;
    detect_ppdu();
    start_sig();
    finish_sig(1'b1, 1'b0, 1'b1, 1'b1, 60, 9'd90, 1'b1, EV_UNSUPPORTED);
    next_cycle(2);
    check(dut.front_state == FRONT_SLEEP, "unsupported sleeps");
    check(!unit_port[UNIT_FFT].enable || dut.flush_busy, "FFT off in SLEEP");
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_UNSUPPORTED, "rx_end unsupported");
    check(last_sig_cycle > last_start_cycle && last_end_cycle > last_sig_cycle,
          "rx_start, rxv_sig_valid, rx_end in order");
    check(cca_busy, "cca_busy held while sleeping");
    check_listen_bound("unsupported");
    next_cycle(4);
    check(!cca_busy, "cca_busy released at the end");
  endtask

  task automatic test_id_filter();
    int end_count;
    $display("tb_ctl: ID filter");
    write_ok(REG_CTRL, 32'h0000_0013);
    end_count = ends;
    detect_ppdu();
    check(cfg.id_filter_enable, "cfg holds the ID filter");
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b0, 1'b1, 60);
    next_cycle(2);
    check(dut.front_state == FRONT_SLEEP, "ID filter sleeps");
    wait_ends(end_count + 1, 20);
    check(last_reason == END_FILTERED, "rx_end filtered");
    check_listen_bound("ID filter");
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  task automatic test_ra_filter();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: RA filter in DATA");
    end_count = ends;
    clear_flush_counts();
    good_ppdu(200, tag);
    next_cycle(30);
    pulse_mpdu_event(EV_RA_FILTER, tag);
    next_cycle(3);
    check(dut.front_state == FRONT_SLEEP, "RA filter sleeps");
    check(flush_count[UNIT_MPDU] == 1 && flush_count[UNIT_VIT] == 1 && flush_count[UNIT_FFT] == 1,
          "back end flushed");
    wait_ends(end_count + 1, 20);
    check(last_reason == END_FILTERED, "rx_end filtered");
    wait_back_idle(50);
    check(!unit_port[UNIT_MPDU].enable && !unit_port[UNIT_FFT].enable, "units off after flush");
    check_listen_bound("RA filter");
  endtask

  task automatic test_late_ra_filter();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: RA filter after the computed end");
    end_count = ends;
    clear_flush_counts();
    good_ppdu(20, tag);
    check_listen_bound("late RA");
    check(dut.back_state == BACK_DRAIN, "back end draining");
    next_cycle(100);
    pulse_mpdu_event(EV_RA_FILTER, tag);
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_FILTERED, "late RA filter gives rx_end");
    check(flush_count[UNIT_MPDU] == 1 && flush_count[UNIT_DINT] == 1, "late RA flushes");
    pulse_mpdu_event(EV_DONE, tag);
    next_cycle(4);
    check(ends == end_count + 1, "later event of the same PPDU ignored");
    wait_back_idle(50);
    check(dut.front_state == FRONT_LISTEN, "front stays in LISTEN");
  endtask

  task automatic test_carrier_lost();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: carrier lost");
    end_count = ends;
    clear_flush_counts();
    good_ppdu(300, tag);
    report_symbol_power(8'd40);
    report_symbol_power(8'd22);
    next_cycle(2);
    check(dut.front_state == FRONT_DATA, "one low symbol is not a loss");
    report_symbol_power(8'd40);
    report_symbol_power(8'd25);
    report_symbol_power(8'd21);
    next_cycle(1);
    check(dut.front_state == FRONT_LISTEN, "two low symbols return to LISTEN at once");
    check(flush_count[UNIT_MPDU] == 1, "back end flushed on carrier loss");
    wait_ends(end_count + 1, 20);
    check(last_reason == END_CARRIER_LOST, "rx_end carrier lost");
    next_cycle(10);
    check(cca_busy, "cca_busy held to the computed end");
    wait_back_idle(50);
    begin
      int waited;
      wait_end_reached(waited);
      next_cycle(3);
      check(!cca_busy, "cca_busy released at the computed end");
    end
  endtask

  task automatic test_overflow();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: overflow");
    end_count = ends;
    good_ppdu(200, tag);
    next_cycle(20);
    pulse_mpdu_event(EV_OVERFLOW, tag);
    next_cycle(3);
    check(dut.front_state == FRONT_SLEEP, "overflow sleeps");
    wait_ends(end_count + 1, 20);
    check(last_reason == END_OVERFLOW, "rx_end overflow");
    wait_back_idle(50);
    check_listen_bound("overflow");
    read_expect(REG_EVENT_BASE + 12'(4 * 6), 32'h1, "overflow counter");
  endtask

  task automatic test_done_after_end();
    logic [TAG_W-1:0] first_tag;
    logic [TAG_W-1:0] second_tag;
    int end_count;
    int start_count;
    int first_end_cycle;
    $display("tb_ctl: detection while the previous PPDU drains");

    // Hold the second rx_start behind the first rx_end
    end_count = ends;
    good_ppdu(20, first_tag);
    check_listen_bound("drain");
    start_count = starts;
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    next_cycle(10);
    check(starts == start_count, "rx_start held while the previous rx_end is outstanding");
    check(dut.back_state == BACK_DRAIN, "back end still draining");
    pulse_mpdu_event(EV_DONE, first_tag);
    wait_ends(end_count + 1, 20);
    first_end_cycle = last_end_cycle;
    next_cycle(2);
    check(starts == start_count + 1 && last_start_cycle == first_end_cycle + 1,
          "rx_start issued right after the previous rx_end");
    check(last_start_seq == second_tag, "second rx_start carries its tag");
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 30);
    next_cycle(2);
    check(dut.front_state == FRONT_DATA && dut.back_state == BACK_RUN, "second PPDU decoded");
    check_listen_bound("second");
    pulse_mpdu_event(EV_DONE, second_tag);
    wait_ends(end_count + 2, 20);
    check(last_reason == END_GOOD, "second PPDU ends good");

    // Queue a failed SIG behind a draining PPDU
    clear_flush_counts();
    end_count = ends;
    good_ppdu(20, first_tag);
    check_listen_bound("drain");
    start_count = starts;
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    start_sig();
    finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
    next_cycle(5);
    check(starts == start_count && ends == end_count, "failed SIG waits behind the open PPDU");
    check(!dut.det_enable && dut.front_state == FRONT_LISTEN,
          "detector held off while two PPDUs are outstanding");
    check(flush_count[UNIT_EQ] == 0 && flush_count[UNIT_SIG] == 1,
          "draining decoder not flushed by the failed SIG");
    pulse_mpdu_event(EV_DONE, first_tag);
    wait_ends(end_count + 2, 40);
    check(ends == end_count + 2 && starts == start_count + 1, "both PPDUs ended in order");
    check(last_start_seq == second_tag && last_reason == END_SIG_CRC,
          "second PPDU ends with its own reason");
    next_cycle(2);
    check(dut.det_enable, "detector enabled again");
    set_back_busy(1'b0);
    wait_back_idle(100);
  endtask

  task automatic test_forced_end();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: back end idle without a terminal event");
    end_count = ends;
    good_ppdu(20, tag);
    check_listen_bound("forced");
    set_back_busy(1'b0);
    wait_ends(end_count + 1, 40);
    check(ends == end_count + 1 && last_reason == END_CARRIER_LOST, "controller ends the PPDU");
    read_expect(REG_ERR_STATUS, 32'h2, "ERR_STATUS forced end");
    write_ok(REG_ERR_STATUS, 32'h2);
  endtask

  // A drain whose MPDU unit never gets its last bit ends the PPDU after DRAIN_LIMIT cycles
  task automatic test_drain_stuck();
    logic [TAG_W-1:0] tag;
    logic [TAG_W-1:0] second_tag;
    int end_count;
    int start_count;
    int drain_start;
    int drain_cycles;
    $display("tb_ctl: drain whose MPDU unit waits for ever");
    end_count = ends;
    clear_flush_counts();
    good_ppdu(20, tag);
    check_listen_bound("stuck drain");
    drain_start = cycle;

    // Leave only the MPDU unit busy, waiting for a last beat that never comes
    set_back_busy(1'b0);
    unit_busy[UNIT_MPDU] = 1'b1;
    next_cycle(100);
    check(dut.back_state == BACK_DRAIN && ends == end_count, "drain waits for the MPDU unit");

    // Detect the next PPDU meanwhile, whose rx_start waits for this rx_end
    start_count = starts;
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    wait_ends(end_count + 1, DRAIN_LIMIT + 200);
    drain_cycles = last_end_cycle - drain_start;
    check(ends == end_count + 1 && last_reason == END_CARRIER_LOST,
          "stuck drain ends the PPDU carrier lost");
    check(drain_cycles >= DRAIN_LIMIT - 10 && drain_cycles <= DRAIN_LIMIT + 20, $sformatf(
          "stuck drain cut %0d cycles after the end", drain_cycles));
    check(flush_count[UNIT_MPDU] == 1 && flush_count[UNIT_VIT] == 1 &&
              flush_count[UNIT_LDPC] == 1, "stuck back end flushed");
    check(flush_count[UNIT_SYNC] == 0 && dut.front_state == FRONT_PREAMBLE,
          "front units of the next PPDU left running");
    next_cycle(2);
    check(starts == start_count + 1 && last_start_seq == second_tag,
          "next PPDU starts after the cut");
    read_expect(REG_ERR_STATUS, 32'h2, "ERR_STATUS forced end after a stuck drain");
    write_ok(REG_ERR_STATUS, 32'h2);
    wait_back_idle(50);

    // Receive the next PPDU normally
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 30);
    next_cycle(2);
    check(dut.front_state == FRONT_DATA && dut.back_state == BACK_RUN, "next PPDU decoded");
    check_listen_bound("after a stuck drain");
    pulse_mpdu_event(EV_DONE, second_tag);
    wait_ends(end_count + 2, 40);
    check(ends == end_count + 2 && last_reason == END_GOOD, "next PPDU ends good");
    wait_back_idle(100);
  endtask

  // A long LDPC drain with codeword reports that ends within DRAIN_LIMIT is not cut
  task automatic test_drain_progress();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: long LDPC drain with codeword reports");
    write_ok(REG_CTRL, 32'h0000_0031);
    end_count = ends;
    clear_flush_counts();
    ldpc_ppdu(20, tag);
    check_listen_bound("long LDPC drain");
    unit_busy[UNIT_SYNC] = 1'b0;
    unit_busy[UNIT_FFT] = 1'b0;
    unit_busy[UNIT_CHEST] = 1'b0;
    unit_busy[UNIT_EQ] = 1'b0;
    unit_busy[UNIT_DEMAP] = 1'b0;
    repeat (3) begin
      next_cycle(1200);
      pulse_codeword(1'b0, 31, tag);
    end
    next_cycle(DRAIN_LIMIT - 3 * 1200 - 200);
    check(dut.back_state == BACK_DRAIN && ends == end_count && flush_count[UNIT_MPDU] == 0,
          "long drain kept");
    unit_busy[UNIT_LDPC] = 1'b0;
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_GOOD, "long LDPC drain ends good");
    unit_busy[UNIT_MPDU] = 1'b0;
    wait_back_idle(50);
    read_expect(REG_ERR_STATUS, 32'h0, "no forced end after a long drain");
    write_ok(REG_CTRL, 32'h0000_0011);
    write_ok(REG_COUNT_CLEAR, 32'h1);
  endtask

  // Reset the controller and enable the receiver again
  task automatic fresh_start();
    reset_dut(4);
    set_units_busy(1'b0);
    clear_stimulus();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      flush_timer[unit] = 0;
    end
    clear_flush_counts();
    expected_tag = '0;
    starts = 0;
    ends = 0;
    next_cycle(2);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  // Check that a PPDU was cut carrier lost DRAIN_LIMIT cycles after its data ended
  task automatic check_cut(input string name, input int count, input int data_end);
    int cut;
    cut = last_end_cycle - data_end;
    check(ends == count && last_reason == END_CARRIER_LOST, $sformatf(
          "%s: PPDU ended carrier lost", name));
    check(cut >= DRAIN_LIMIT - 10 && cut <= DRAIN_LIMIT + 20, $sformatf(
          "%s: cut %0d cycles after its data", name, cut));
  endtask

  // The next PPDU enters its data while the first still drains, and both back ends hang
  task automatic test_drain_overtaken();
    logic [TAG_W-1:0] first_tag;
    logic [TAG_W-1:0] second_tag;
    int first_end;
    int second_end;
    $display("tb_ctl: drain overtaken by the next PPDU");
    fresh_start();

    // Leave the MPDU unit waiting for a last beat that never comes
    good_ppdu(20, first_tag);
    check_listen_bound("overtaken drain");
    first_end = cycle;
    set_back_busy(1'b0);
    unit_busy[UNIT_MPDU] = 1'b1;

    // Let the next PPDU enter and leave its data meanwhile
    next_cycle(100);
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 300);
    next_cycle(2);
    check(dut.back_state == BACK_RUN && dut.back_tag == second_tag && starts == 1 && ends == 0,
          "next PPDU runs while the first is open");
    check_listen_bound("overtaking PPDU");
    second_end = cycle;

    // End the first PPDU on its own count, without a flush
    wait_ends(1, DRAIN_LIMIT + 200);
    check_cut("overtaken drain", 1, first_end);
    check(flush_count[UNIT_MPDU] == 0, "cut of the overtaken PPDU flushes nothing");
    next_cycle(2);
    check(starts == 2 && last_start_seq == second_tag, "next PPDU starts after the cut");
    read_expect(REG_ERR_STATUS, 32'h2, "ERR_STATUS after an overtaken drain");
    write_ok(REG_ERR_STATUS, 32'h2);

    // End the next PPDU on its own count and flush its back end
    wait_ends(2, DRAIN_LIMIT + 200);
    check_cut("overtaking PPDU", 2, second_end);
    next_cycle(2);
    check(flush_count[UNIT_MPDU] == 1 && flush_count[UNIT_LDPC] == 1, "hung back end flushed");
    wait_back_idle(50);
    check(dut.det_enable, "detector enabled again");
    read_expect(REG_ERR_STATUS, 32'h2, "ERR_STATUS after the overtaking PPDU");
    write_ok(REG_ERR_STATUS, 32'h2);

    // Cut the first PPDU while the next one is still in its data, which ends good
    clear_flush_counts();
    good_ppdu(20, first_tag);
    check_listen_bound("drain overtaken by a long PPDU");
    first_end = cycle;
    set_back_busy(1'b0);
    unit_busy[UNIT_MPDU] = 1'b1;
    next_cycle(100);
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 1500);
    wait_ends(3, DRAIN_LIMIT + 200);
    check_cut("drain overtaken by a long PPDU", 3, first_end);
    check(dut.back_state == BACK_RUN && dut.front_state == FRONT_DATA &&
              flush_count[UNIT_MPDU] == 0, "long PPDU keeps running through the cut");
    check_listen_bound("long overtaking PPDU");
    check(starts == 4 && last_start_seq == second_tag, "long PPDU started");
    unit_busy[UNIT_MPDU] = 1'b0;
    pulse_mpdu_event(EV_DONE, second_tag);
    wait_ends(4, 40);
    check(ends == 4 && last_reason == END_GOOD, "long PPDU ends good");
    wait_back_idle(50);
    write_ok(REG_ERR_STATUS, 32'h2);
  endtask

  // The first PPDU's back end turns idle with no event in the cycle the next PPDU enters its data
  task automatic test_idle_overtaken();
    logic [TAG_W-1:0] first_tag;
    logic [TAG_W-1:0] second_tag;
    int waited;
    $display("tb_ctl: idle drain overtaken in its last quiet cycle");
    fresh_start();
    good_ppdu(20, first_tag);
    check_listen_bound("idle drain");
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    start_sig();
    set_back_busy(1'b0);
    waited = 0;
    while (dut.u_back.quiet_count != 3 && waited < 20) begin
      next_cycle();
      waited++;
    end
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 40);
    wait_ends(1, 20);
    check(ends == 1 && last_reason == END_CARRIER_LOST, "idle drain ends as the next PPDU enters");
    next_cycle(2);
    check(starts == 2 && last_start_seq == second_tag && dut.back_tag == second_tag,
          "next PPDU runs after the idle drain");
    check_listen_bound("after the idle drain");
    pulse_mpdu_event(EV_DONE, second_tag);
    wait_ends(2, 40);
    check(ends == 2 && last_reason == END_GOOD, "next PPDU ends good");
    wait_back_idle(50);
    write_ok(REG_ERR_STATUS, 32'h2);
  endtask

  // Codeword reports that never stop do not keep a PPDU open
  task automatic test_endless_reports();
    logic [TAG_W-1:0] tag;
    int data_end;
    $display("tb_ctl: LDPC drain with endless codeword reports");
    fresh_start();
    write_ok(REG_CTRL, 32'h0000_0031);
    ldpc_ppdu(20, tag);
    check_listen_bound("endless reports");
    data_end = cycle;
    set_shared_busy(1'b0);
    unit_busy[UNIT_MPDU] = 1'b1;
    fork
      repeat (12) begin
        next_cycle(1000);
        pulse_codeword(1'b0, 31, tag);
      end
      begin
        wait_ends(1, 3 * DRAIN_LIMIT);
        check_cut("endless reports", 1, data_end);
        next_cycle(2);
        check(flush_count[UNIT_MPDU] == 1 && flush_count[UNIT_LDPC] == 1,
              "back end flushed despite the reports");
        wait_back_idle(50);
      end
    join
    read_expect(REG_ERR_STATUS, 32'h2, "ERR_STATUS after endless reports");
    write_ok(REG_ERR_STATUS, 32'h2);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  // A width check with the SIG window open closes the window as the front leaves PREAMBLE
  task automatic test_sig_window_abort();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: width check with the SIG window open");
    end_count = ends;
    clear_flush_counts();
    tag = expected_tag;
    detect_ppdu();
    next_cycle(4);
    start_sig();
    next_cycle(3);
    @(negedge clk);
    chest_event.valid = 1'b1;
    chest_event.tag = tag;
    chest_event.event_code = EV_UNSUPPORTED;
    @(negedge clk);
    chest_event.valid = 1'b0;
    check(dut.front_state == FRONT_LISTEN && !dut.sig_window,
          "SIG window closed in the first LISTEN cycle");
    check((!unit_port[UNIT_EQ].enable || dut.flush_units[UNIT_EQ]) &&
              (!unit_port[UNIT_DEMAP].enable || dut.flush_units[UNIT_DEMAP]) &&
              (!unit_port[UNIT_DINT].enable || dut.flush_units[UNIT_DINT]) &&
              (!unit_port[UNIT_VIT].enable || dut.flush_units[UNIT_VIT]) &&
              (!unit_port[UNIT_SIG].enable || dut.flush_units[UNIT_SIG]),
          "SIG chain enabled in LISTEN only by its flush");
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_UNSUPPORTED,
          "width check in the SIG window ends the PPDU unsupported");
    check(flush_count[UNIT_EQ] == 1 && flush_count[UNIT_SIG] == 1, "SIG chain flushed");
    next_cycle(10);
  endtask

  task automatic test_preamble_timeout();
    int end_count;
    int waited;
    $display("tb_ctl: SIG never reported");
    end_count = ends;
    clear_flush_counts();
    detect_ppdu();
    start_sig();
    wait_front(FRONT_LISTEN, 4096 * CYCLES_PER_SAMPLE + 100, waited);
    check(dut.front_state == FRONT_LISTEN && waited > 4000 * CYCLES_PER_SAMPLE, $sformatf(
          "front back in LISTEN %0d cycles after the SIG window opened", waited));
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_SIG_CRC, "timeout ends with SIG CRC");
    check(flush_count[UNIT_SYNC] == 1 && flush_count[UNIT_SIG] == 1, "timeout flushes");
    read_expect(REG_ERR_STATUS, 32'h4, "ERR_STATUS preamble timeout");
    write_ok(REG_ERR_STATUS, 32'h4);
  endtask

  task automatic test_rx_disable();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: RX_EN cleared during a PPDU");
    end_count = ends;
    good_ppdu(60, tag);
    write_ok(REG_CTRL, 32'h0000_0010);
    check(dut.front_state == FRONT_DATA && cfg.rx_enable, "PPDU continues after RX_EN clear");
    check_listen_bound("disable");
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 20);
    set_back_busy(1'b0);
    wait_back_idle(50);
    next_cycle(2);
    check(!dut.det_enable && !unit_port[UNIT_RING].enable, "receiver off after the PPDU");
    write_ok(TBL_TP_COUNT, 32'h0000_000E);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  task automatic test_two_ids();
    logic [ID_W-1:0] ids[3];
    int end_count;
    $display("tb_ctl: ID filter with two pairs");
    write_ok(REG_ID_MATCH0, 32'h0000_0400 | 32'd90);
    write_ok(REG_ID_MATCH1, 32'h0000_0400 | 32'd511);
    write_ok(REG_CTRL, 32'h0000_0013);
    ids = '{9'd90, 9'd511, 9'd7};
    foreach (ids[index]) begin
      logic match;
      end_count = ends;
      detect_ppdu();
      match = (cfg.match_enable0 && ids[index] == cfg.match_id0 && !cfg.match_uplink0) ||
          (cfg.match_enable1 && ids[index] == cfg.match_id1 && !cfg.match_uplink1);
      set_back_busy(1'b1);
      start_sig();
      finish_sig(1'b1, 1'b1, match, 1'b1, 40, ids[index]);
      next_cycle(2);
      if (index < 2) begin
        check(dut.front_state == FRONT_DATA, $sformatf("ID %0d received", ids[index]));
        check_listen_bound("two IDs");
        pulse_mpdu_event(EV_DONE, expected_tag - 1'b1);
        wait_ends(end_count + 1, 20);
        check(last_reason == END_GOOD, $sformatf("ID %0d ends good", ids[index]));
      end else begin
        check(dut.front_state == FRONT_SLEEP, "foreign ID filtered");
        wait_ends(end_count + 1, 20);
        check(last_reason == END_FILTERED, "foreign ID ends filtered");
        check_listen_bound("foreign ID");
      end
      set_back_busy(1'b0);
      wait_back_idle(100);
    end
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  task automatic test_reset_mid_ppdu();
    logic [TAG_W-1:0] tag;
    logic [31:0] data;
    logic error;
    int start_count;
    $display("tb_ctl: reset in mid-PPDU");
    good_ppdu(400, tag);
    next_cycle(10);
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel = 1'b1;
    apb.penable = 1'b1;
    apb.pwrite = 1'b0;
    apb.paddr = REG_STATUS;
    sample_point();
    check(!apb.pready && !apb.pslverr, "PREADY and PSLVERR low in reset");
    @(negedge clk);
    apb.paddr = 12'hFFC;
    sample_point();
    check(!apb.pready && !apb.pslverr, "no error response in reset");
    next_cycle(3);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    set_units_busy(1'b0);
    clear_stimulus();
    expected_tag = '0;
    start_count  = starts;

    // Start a transfer in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    apb.psel = 1'b1;
    apb.pwrite = 1'b0;
    apb.paddr = REG_STATUS;
    @(negedge clk);
    apb.penable = 1'b1;
    sample_point();
    check(apb.pready && !apb.pslverr && apb.prdata == 32'h0000_0010, $sformatf(
          "STATUS read right after reset gives 0x%08h", apb.prdata));
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    check(starts == start_count && dut.back_state == BACK_IDLE, "reset clears the PPDU");
    read_expect(REG_CTRL, 32'h10, "CTRL reset");
    write_ok(REG_CTRL, 32'h0000_0011);
    starts = 0;
    ends   = 0;
    begin
      int end_count;
      end_count = ends;
      good_ppdu(30, tag);
      check(tag == 4'd0 && rxv.seq == 4'd0, "tags restart at zero after reset");
      check_listen_bound("after reset");
      pulse_mpdu_event(EV_DONE, tag);
      wait_ends(end_count + 1, 20);
      check(last_reason == END_GOOD, "PPDU after reset ends good");
      set_back_busy(1'b0);
      wait_back_idle(100);
    end
  endtask

  // LDPC PPDUs
  task automatic set_shared_busy(input logic busy);
    unit_busy[UNIT_SYNC] = busy;
    unit_busy[UNIT_FFT] = busy;
    unit_busy[UNIT_CHEST] = busy;
    unit_busy[UNIT_EQ] = busy;
    unit_busy[UNIT_DEMAP] = busy;
    unit_busy[UNIT_MPDU] = busy;
  endtask

  task automatic clear_enable_cycles();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      enable_cycles[unit] = 0;
    end
  endtask

  task automatic pulse_codeword(input logic parity_ok, input int iterations,
                                input logic [TAG_W-1:0] tag);
    @(negedge clk);
    ldpc_status.codeword_done = 1'b1;
    ldpc_status.parity_ok = parity_ok;
    ldpc_status.iterations = LDPC_ITER_W'(iterations);
    ldpc_status.tag = tag;
    @(negedge clk);
    ldpc_status.codeword_done = 1'b0;
  endtask

  // One good LDPC PPDU, returns the tag
  task automatic ldpc_ppdu(input int end_samples, output logic [TAG_W-1:0] tag);
    int start_count;
    start_count = starts;
    tag = expected_tag;
    detect_ppdu();
    set_shared_busy(1'b1);
    unit_busy[UNIT_LDPC] = 1'b1;
    next_cycle(10);
    start_sig();
    next_cycle(10);
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, end_samples, 9'd90, 1'b0, EV_DONE, 1'b1);
    next_cycle(2);
    check(dut.front_state == FRONT_DATA && dut.back_state == BACK_RUN,
          "DATA and RUN after an LDPC SIG");
    check(unit_port[UNIT_LDPC].enable && !unit_port[UNIT_DINT].enable &&
              !unit_port[UNIT_VIT].enable, "LDPC decoder enabled in place of dint and vit");
    check(unit_port[UNIT_EQ].enable && unit_port[UNIT_DEMAP].enable &&
              unit_port[UNIT_MPDU].enable, "equalizer, demapper and MPDU unit enabled");
    check(unit_port[UNIT_LDPC].tag == tag, "LDPC decoder carries the PPDU tag");
    check(starts == start_count + 1, "rx_start issued");
  endtask

  task automatic test_ldpc_good();
    logic [TAG_W-1:0] tag;
    logic [31:0] data;
    logic error;
    int end_count;
    int held;
    $display("tb_ctl: LDPC PPDU, duty and codeword counters");
    write_ok(REG_CTRL, 32'h0000_0031);
    write_ok(REG_LDPC_CFG, 32'h0006_0A0E);
    write_ok(REG_COUNT_CLEAR, 32'h1);
    clear_enable_cycles();
    clear_flush_counts();
    end_count = ends;
    ldpc_ppdu(60, tag);
    write_ok(REG_CTRL, 32'h0000_0011);
    write_ok(REG_LDPC_CFG, 32'h0005_080B);
    check(cfg.ldpc_enable && cfg.ldpc_iteration_cap[0] == 5'd14 &&
              cfg.ldpc_iteration_cap[1] == 5'd10 && cfg.ldpc_iteration_cap[2] == 5'd6,
          "LDPC configuration held from detection");
    pulse_codeword(1'b1, 2, tag);
    pulse_codeword(1'b0, 5, tag);
    next_cycle(3);
    pulse_codeword(1'b1, 1, tag);
    check_listen_bound("LDPC");
    check(dut.back_state == BACK_DRAIN && unit_port[UNIT_LDPC].enable,
          "LDPC decoder enabled while draining");
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 20);
    check(last_reason == END_GOOD, "LDPC PPDU ends good");

    // Hold DRAIN while only the LDPC decoder is busy
    set_shared_busy(1'b0);
    next_cycle(40);
    check(dut.back_state == BACK_DRAIN && unit_port[UNIT_LDPC].enable,
          "DRAIN waits for the LDPC decoder");
    unit_busy[UNIT_LDPC] = 1'b0;
    held = 0;
    while (dut.back_state != BACK_IDLE && held < 20) begin
      next_cycle();
      held++;
    end
    check(dut.back_state == BACK_IDLE && held >= 4, $sformatf(
          "IDLE %0d cycles after the LDPC decoder went idle", held));
    next_cycle();
    check(!unit_port[UNIT_LDPC].enable, "LDPC decoder off in IDLE");
    check(flush_count[UNIT_LDPC] == 0, "no flush after a good end past the computed end");

    // Read the counters
    read_expect(REG_LDPC_CODEWORDS, 32'd3, "decoded codewords");
    read_expect(REG_LDPC_FAILED, 32'd1, "failed codewords");
    read_expect(REG_LDPC_ITERATIONS, 32'd8, "iterations");
    apb_read(REG_DUTY_BASE + 12'(4 * UNIT_LDPC), data, error);
    check(!error && data == 32'(enable_cycles[UNIT_LDPC]) && data > 0, $sformatf(
          "duty counter 12 reads %0d, the LDPC enable was high %0d cycles", data,
          enable_cycles[UNIT_LDPC]));
    apb_read(REG_DUTY_BASE + 12'(4 * UNIT_DINT), data, error);
    check(!error && data == 32'(enable_cycles[UNIT_DINT]), $sformatf(
          "duty counter 8 reads %0d, the dint enable was high %0d cycles", data,
          enable_cycles[UNIT_DINT]));
    check(enable_cycles[UNIT_DINT] < 40, "dint enabled for the SIG only");
    write_ok(REG_COUNT_CLEAR, 32'h1);
    read_expect(REG_LDPC_CODEWORDS, 32'd0, "decoded codewords cleared");
    read_expect(REG_LDPC_FAILED, 32'd0, "failed codewords cleared");
    read_expect(REG_LDPC_ITERATIONS, 32'd0, "iterations cleared");
    read_expect(REG_DUTY_BASE + 12'(4 * UNIT_LDPC), 32'd0, "duty counter 12 cleared");

    // Count a pulse in any state and sum large iteration counts
    for (int codeword = 0; codeword < 5; codeword++) begin
      pulse_codeword(1'b0, 31, 4'd3);
    end
    read_expect(REG_LDPC_CODEWORDS, 32'd5, "codewords counted in LISTEN");
    read_expect(REG_LDPC_FAILED, 32'd5, "failed codewords counted in LISTEN");
    read_expect(REG_LDPC_ITERATIONS, 32'd155, "iterations summed");
    write_ok(REG_COUNT_CLEAR, 32'h1);
  endtask

  task automatic test_bcc_leaves_ldpc_off();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: BCC PPDU with LDPC enabled");
    write_ok(REG_CTRL, 32'h0000_0031);
    write_ok(REG_COUNT_CLEAR, 32'h1);
    clear_enable_cycles();
    end_count = ends;
    good_ppdu(40, tag);
    check(!unit_port[UNIT_LDPC].enable && unit_port[UNIT_DINT].enable,
          "BCC data goes through dint and vit");
    check_listen_bound("BCC with LDPC enabled");
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 20);
    set_back_busy(1'b0);
    wait_back_idle(100);
    check(enable_cycles[UNIT_LDPC] == 0, "LDPC decoder never enabled for a BCC PPDU");
    read_expect(REG_DUTY_BASE + 12'(4 * UNIT_LDPC), 32'd0, "duty counter 12 stays 0");

    // An LDPC SIG that the parser marks unsupported sleeps with the decoder off
    write_ok(REG_CTRL, 32'h0000_0011);
    end_count = ends;
    detect_ppdu();
    start_sig();
    finish_sig(1'b1, 1'b0, 1'b1, 1'b1, 60, 9'd90, 1'b1, EV_UNSUPPORTED, 1'b1);
    next_cycle(2);
    check(dut.front_state == FRONT_SLEEP, "LDPC PPDU with LDPC disabled sleeps");
    wait_ends(end_count + 1, 20);
    check(last_reason == END_UNSUPPORTED, "LDPC PPDU with LDPC disabled ends unsupported");
    check_listen_bound("LDPC disabled");
    check(enable_cycles[UNIT_LDPC] == 0, "LDPC decoder off for an unsupported PPDU");
  endtask

  // Flush the LDPC decoder on a terminal event
  task automatic ldpc_terminal(input string name, input kd_event_e code, input logic late,
                               input kd_end_e reason);
    logic [TAG_W-1:0] tag;
    int end_count;
    int waited;
    end_count = ends;
    clear_flush_counts();
    ldpc_ppdu(late ? 20 : 300, tag);
    if (late) begin
      check_listen_bound(name);
      check(dut.back_state == BACK_DRAIN, $sformatf("%s: back end draining", name));
      next_cycle(30);
    end else begin
      next_cycle(20);
    end
    if (code == EV_CARRIER_LOST) begin
      report_symbol_power(8'd21);
      report_symbol_power(8'd21);
    end else begin
      pulse_mpdu_event(code, tag);
    end
    waited = 0;
    while (flush_count[UNIT_LDPC] == 0 && waited < 10) begin
      next_cycle();
      waited++;
    end
    check(flush_count[UNIT_LDPC] == 1 && flush_count[UNIT_MPDU] == 1, $sformatf(
          "%s: LDPC decoder and MPDU unit flushed", name));
    check(unit_port[UNIT_LDPC].enable, $sformatf("%s: LDPC decoder enabled during the flush",
                                                  name));
    waited = 0;
    while (unit_busy[UNIT_LDPC] && waited < 20) begin
      next_cycle();
      waited++;
    end
    check(!unit_busy[UNIT_LDPC], $sformatf("%s: LDPC decoder idle after the flush", name));
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == reason, $sformatf("%s: rx_end reason", name));
    set_shared_busy(1'b0);
    wait_back_idle(100);
    next_cycle();
    check(!unit_port[UNIT_LDPC].enable, $sformatf("%s: LDPC decoder off afterwards", name));
    if (!late) begin
      check_listen_bound(name);
    end
    next_cycle(4);
  endtask

  task automatic test_ldpc_terminal();
    $display("tb_ctl: LDPC decoder flushed on terminal events");
    write_ok(REG_CTRL, 32'h0000_0031);
    ldpc_terminal("done in DATA", EV_DONE, 1'b0, END_GOOD);
    ldpc_terminal("RA filter in DATA", EV_RA_FILTER, 1'b0, END_FILTERED);
    ldpc_terminal("overflow", EV_OVERFLOW, 1'b0, END_OVERFLOW);
    ldpc_terminal("carrier lost", EV_CARRIER_LOST, 1'b0, END_CARRIER_LOST);
    ldpc_terminal("late RA filter", EV_RA_FILTER, 1'b1, END_FILTERED);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  // Change the data path between two PPDUs
  task automatic test_ldpc_switch();
    logic [TAG_W-1:0] first_tag;
    logic [TAG_W-1:0] second_tag;
    int end_count;
    int start_count;
    $display("tb_ctl: LDPC and BCC PPDUs back to back");
    write_ok(REG_CTRL, 32'h0000_0031);

    // A failed SIG behind a draining LDPC PPDU flushes dint and vit only
    clear_flush_counts();
    end_count = ends;
    ldpc_ppdu(20, first_tag);
    check_listen_bound("LDPC then failed SIG");
    start_count = starts;
    detect_ppdu();
    start_sig();
    unit_busy[UNIT_DINT] = 1'b1;
    unit_busy[UNIT_VIT] = 1'b1;
    check(unit_port[UNIT_DINT].enable && unit_port[UNIT_LDPC].enable,
          "SIG window and LDPC drain side by side");
    finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
    next_cycle(6);
    check(flush_count[UNIT_DINT] == 1 && flush_count[UNIT_VIT] == 1,
          "dint and vit flushed after the failed SIG");
    check(flush_count[UNIT_EQ] == 0 && flush_count[UNIT_LDPC] == 0,
          "draining LDPC PPDU not flushed by the failed SIG");
    check(!unit_busy[UNIT_DINT] && !unit_port[UNIT_DINT].enable, "dint off after its flush");
    pulse_mpdu_event(EV_DONE, first_tag);
    wait_ends(end_count + 2, 40);
    check(ends == end_count + 2 && last_reason == END_SIG_CRC, "both PPDUs ended");
    next_cycle(2);

    // A BCC PPDU entering while the LDPC decoder still finishes
    end_count = ends;
    ldpc_ppdu(20, first_tag);
    check_listen_bound("LDPC then BCC");
    pulse_mpdu_event(EV_DONE, first_tag);
    wait_ends(end_count + 1, 20);
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 30);
    next_cycle(2);
    check(dut.back_state == BACK_RUN && unit_port[UNIT_DINT].enable &&
              unit_port[UNIT_VIT].enable, "BCC PPDU runs dint and vit");
    check(unit_port[UNIT_LDPC].enable && dut.ldpc_hold, "LDPC decoder held until it is idle");
    next_cycle(5);
    unit_busy[UNIT_LDPC] = 1'b0;
    next_cycle(3);
    check(!unit_port[UNIT_LDPC].enable && !dut.ldpc_hold, "LDPC decoder released once idle");
    check_listen_bound("BCC after LDPC");
    pulse_mpdu_event(EV_DONE, second_tag);
    wait_ends(end_count + 2, 20);

    // An LDPC PPDU entering while dint and vit still finish
    end_count = ends;
    unit_busy[UNIT_DINT] = 1'b1;
    unit_busy[UNIT_VIT] = 1'b1;
    detect_ppdu();
    second_tag = expected_tag - 1'b1;
    unit_busy[UNIT_LDPC] = 1'b1;
    start_sig();
    finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 30, 9'd90, 1'b0, EV_DONE, 1'b1);
    next_cycle(2);
    check(dut.back_state == BACK_RUN && unit_port[UNIT_LDPC].enable, "LDPC PPDU runs");
    check(unit_port[UNIT_DINT].enable && unit_port[UNIT_VIT].enable && dut.bcc_hold,
          "dint and vit held until they are idle");
    unit_busy[UNIT_DINT] = 1'b0;
    next_cycle(3);
    check(unit_port[UNIT_VIT].enable, "held until both are idle");
    unit_busy[UNIT_VIT] = 1'b0;
    next_cycle(3);
    check(!unit_port[UNIT_DINT].enable && !unit_port[UNIT_VIT].enable && !dut.bcc_hold,
          "dint and vit released once idle");
    check_listen_bound("LDPC after BCC");
    pulse_mpdu_event(EV_DONE, second_tag);
    wait_ends(end_count + 1, 20);
    set_shared_busy(1'b0);
    unit_busy[UNIT_LDPC] = 1'b0;
    set_back_busy(1'b0);
    wait_back_idle(100);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  // Reset while the LDPC decoder works, then read in the first cycle after reset
  task automatic test_ldpc_reset();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: reset in mid-decode");
    write_ok(REG_CTRL, 32'h0000_0031);
    write_ok(REG_LDPC_CFG, 32'h0001_0203);
    ldpc_ppdu(400, tag);
    pulse_codeword(1'b0, 4, tag);
    next_cycle(10);
    @(negedge clk);
    rst_n = 1'b0;
    ldpc_status.codeword_done = 1'b1;
    ldpc_status.iterations = 5'd3;
    next_cycle();
    check(!unit_port[UNIT_LDPC].enable && !unit_port[UNIT_LDPC].flush,
          "LDPC decoder disabled in reset");
    next_cycle(2);
    ldpc_status.codeword_done = 1'b0;
    set_units_busy(1'b0);
    clear_stimulus();
    expected_tag = '0;

    // Read a counter in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    apb.psel = 1'b1;
    apb.pwrite = 1'b0;
    apb.paddr = REG_LDPC_ITERATIONS;
    @(negedge clk);
    apb.penable = 1'b1;
    sample_point();
    check(apb.pready && !apb.pslverr && apb.prdata == 32'h0, $sformatf(
          "LDPC_ITERATIONS right after reset reads 0x%08h", apb.prdata));
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    read_expect(REG_LDPC_CODEWORDS, 32'h0, "LDPC_CODEWORDS after reset");
    read_expect(REG_LDPC_CFG, 32'h0B05_080B, "LDPC_CFG after reset");
    read_expect(REG_CTRL, 32'h10, "LDPC disabled after reset");
    check(!unit_port[UNIT_LDPC].enable && !cfg.ldpc_enable, "LDPC decoder off after reset");
    starts = 0;
    ends   = 0;

    // Decode again after reset
    write_ok(REG_CTRL, 32'h0000_0031);
    end_count = ends;
    ldpc_ppdu(30, tag);
    check(tag == 4'd0, "tags restart at zero after reset");
    check_listen_bound("LDPC after reset");
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 20);
    check(last_reason == END_GOOD, "LDPC PPDU after reset ends good");
    set_shared_busy(1'b0);
    unit_busy[UNIT_LDPC] = 1'b0;
    wait_back_idle(100);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  // Hardware updates that meet a register transfer. Each stimulus thread lands its cause so that
  // the cause cycle is the access cycle plus the offset.
  task automatic orphan_in(input int negedges);
    repeat (negedges) @(negedge clk);
    #1;
    orphan_pulse = 1'b1;
    @(negedge clk);
    #1;
    orphan_pulse = 1'b0;
  endtask

  task automatic detect_in(input int negedges);
    repeat (negedges) @(negedge clk);
    #1;
    detection.detect  = 1'b1;
    detection.stf_end = tb_index + 24'd16;
    @(negedge clk);
    #1;
    detection.detect = 1'b0;
  endtask

  task automatic codeword_in(input int negedges);
    repeat (negedges) @(negedge clk);
    #1;
    ldpc_status.codeword_done = 1'b1;
    ldpc_status.parity_ok = 1'b0;
    ldpc_status.iterations = 5'd5;
    @(negedge clk);
    #1;
    ldpc_status.codeword_done = 1'b0;
  endtask

  // Write a status register while its bit is set by a chain-1 strobe without chain 0
  task automatic status_meet(input logic [APB_ADDR_W-1:0] address, input logic [31:0] bit_mask,
                             input int offset);
    logic [31:0] data;
    logic error;
    int write_cycle;
    int cause_cycle;
    logic expected;
    write_ok(REG_IRQ_STATUS, 32'h3F);
    write_ok(REG_ERR_STATUS, 32'h7);
    #1;
    fork
      begin
        @(negedge clk);
        apb_write(address, bit_mask, error);
        write_cycle = access_cycle;
      end
      begin
        orphan_in(1 + offset);
      end
      begin
        @(posedge dut.chain_error);
        #1;
        cause_cycle = cycle;
      end
    join
    next_cycle(3);
    expected = offset >= 0;
    apb_read(address, data, error);
    check(cause_cycle - write_cycle == offset, $sformatf(
          "0x%03h: cause %0d cycles from the write, aimed at %0d", address,
          cause_cycle - write_cycle, offset));
    check(!error && ((data & bit_mask) != 0) == expected, $sformatf(
          "0x%03h cleared with its cause %0d cycles from the write reads 0x%08h", address,
          offset, data));
  endtask

  task automatic test_status_meets();
    int end_count;
    logic [31:0] data;
    logic error;
    int write_cycle;
    int end_cycle;
    $display("tb_ctl: status bits set while written");
    for (int offset = -1; offset <= 1; offset++) begin
      status_meet(REG_IRQ_STATUS, 32'h20, offset);
      status_meet(REG_ERR_STATUS, 32'h1, offset);
    end
    write_ok(REG_IRQ_STATUS, 32'h3F);
    write_ok(REG_ERR_STATUS, 32'h7);

    // An rx_end in the access cycle of the clear of its bits
    write_ok(REG_CTRL, 32'h0000_0011);
    detect_ppdu();
    write_ok(REG_IRQ_STATUS, 32'h3F);
    end_count = ends;
    #1;
    fork
      begin
        @(negedge clk);
        apb_write(REG_IRQ_STATUS, 32'h0C, error);
        write_cycle = access_cycle;
      end
      begin
        finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
      end
      begin
        @(posedge rx_end);
        #1;
        end_cycle = cycle;
      end
    join
    check(end_cycle == write_cycle, $sformatf("rx_end %0d cycles from the clear, aimed at 0",
                                              end_cycle - write_cycle));
    read_expect(REG_IRQ_STATUS, 32'h0C, "rx_end bits set in the cycle of their clear");
    check(ends == end_count + 1 && last_reason == END_SIG_CRC, "SIG CRC ends the meet PPDU");
    write_ok(REG_IRQ_STATUS, 32'h3F);
    write_ok(REG_CTRL, 32'h0000_0010);
  endtask

  task automatic test_count_meets();
    logic [31:0] data;
    logic error;
    int clear_cycle;
    int read_cycle;
    int cause_cycle;
    int end_count;
    $display("tb_ctl: counters cleared or read while they count");

    // Duty of an always-enabled unit: the cycle of the clear is not counted
    write_ok(REG_CTRL, 32'h0000_0011);
    for (int gap = 0; gap < 3; gap++) begin
      write_ok(REG_COUNT_CLEAR, 32'h1);
      clear_cycle = access_cycle;
      next_cycle(gap);
      apb_read(REG_DUTY_BASE + 12'(4 * UNIT_AGC), data, error);
      read_cycle = access_cycle;
      check(!error && data == 32'(read_cycle - clear_cycle - 1), $sformatf(
            "agc duty %0d read %0d cycles after the clear", data, read_cycle - clear_cycle));
    end

    // Detections counted in event counter 0
    for (int offset = -1; offset <= 1; offset++) begin
      end_count = ends;
      #1;
      fork
        begin
          @(negedge clk);
          apb_write(REG_COUNT_CLEAR, 32'h1, error);
          clear_cycle = access_cycle;
        end
        begin
          detect_in(3 + offset);
        end
        begin
          @(posedge dut.detect_accept);
          cause_cycle = cycle;
        end
      join
      expected_tag = expected_tag + 1'b1;
      check(cause_cycle - clear_cycle == offset, $sformatf(
            "detection %0d cycles from the clear, aimed at %0d", cause_cycle - clear_cycle,
            offset));
      read_expect(REG_EVENT_BASE, (offset > 0) ? 32'd1 : 32'd0, $sformatf(
                  "detections after a clear %0d cycles from the detection", -offset));
      finish_sig(1'b0, 1'b0, 1'b0, 1'b0, 0);
      wait_ends(end_count + 1, 20);
      next_cycle(10);
    end
    write_ok(REG_CTRL, 32'h0000_0010);

    // LDPC codeword reports against a read of each counter
    write_ok(REG_COUNT_CLEAR, 32'h1);
    for (int offset = -1; offset <= 0; offset++) begin
      for (int index = 0; index < 3; index++) begin
        logic [APB_ADDR_W-1:0] address;
        logic [31:0] previous;
        logic [31:0] step;
        address = (index == 0) ? REG_LDPC_CODEWORDS :
            (index == 1) ? REG_LDPC_FAILED : REG_LDPC_ITERATIONS;
        step = (index == 2) ? 32'd5 : 32'd1;
        apb_read(address, previous, error);
        #1;
        fork
          begin
            @(negedge clk);
            apb_read(address, data, error);
            read_cycle = access_cycle;
          end
          begin
            codeword_in(3 + offset);
          end
          begin
            @(posedge ldpc_status.codeword_done);
            cause_cycle = cycle;
          end
        join
        check(cause_cycle - read_cycle == offset, $sformatf(
              "report %0d cycles from the read, aimed at %0d", cause_cycle - read_cycle, offset));
        check(!error && data == previous + ((offset < 0) ? step : 32'd0), $sformatf(
              "0x%03h read %0d cycles after a report gives %0d from %0d", address, -offset, data,
              previous));
        read_expect(address, previous + step, "LDPC counter after the report");
      end
    end

    // LDPC codeword reports against a clear
    for (int offset = -1; offset <= 1; offset++) begin
      #1;
      fork
        begin
          @(negedge clk);
          apb_write(REG_COUNT_CLEAR, 32'h1, error);
          clear_cycle = access_cycle;
        end
        begin
          codeword_in(3 + offset);
        end
        begin
          @(posedge ldpc_status.codeword_done);
          cause_cycle = cycle;
        end
      join
      check(cause_cycle - clear_cycle == offset, $sformatf(
            "report %0d cycles from the clear, aimed at %0d", cause_cycle - clear_cycle, offset));
      read_expect(REG_LDPC_CODEWORDS, (offset > 0) ? 32'd1 : 32'd0, $sformatf(
                  "codewords after a clear %0d cycles from the report", -offset));
      read_expect(REG_LDPC_FAILED, (offset > 0) ? 32'd1 : 32'd0, $sformatf(
                  "failed codewords after a clear %0d cycles from the report", -offset));
      read_expect(REG_LDPC_ITERATIONS, (offset > 0) ? 32'd5 : 32'd0, $sformatf(
                  "iterations after a clear %0d cycles from the report", -offset));
    end
    write_ok(REG_COUNT_CLEAR, 32'h1);
  endtask

  // Configuration written during a PPDU holds for its back end past the computed end
  task automatic test_back_config();
    logic [TAG_W-1:0] tag;
    int end_count;
    $display("tb_ctl: configuration written during a PPDU");
    write_ok(REG_CTRL, 32'h0000_0035);
    write_ok(REG_MAC_LO, 32'h4433_2211);
    write_ok(REG_MAC_HI, 32'h0000_6655);
    write_ok(REG_LDPC_CFG, 32'h0003_0405);
    end_count = ends;
    ldpc_ppdu(30, tag);
    write_ok(REG_CTRL, 32'h0000_0011);
    write_ok(REG_MAC_LO, 32'h0);
    write_ok(REG_MAC_HI, 32'h0);
    write_ok(REG_LDPC_CFG, 32'h0005_080B);
    check_listen_bound("configuration meet");
    next_cycle(2);
    check(dut.front_state == FRONT_LISTEN && dut.back_state == BACK_DRAIN,
          "front in LISTEN while the back end drains");
    check(cfg.ra_filter_enable && cfg.mac_address == 48'h6655_4433_2211 &&
              cfg.ldpc_iteration_cap[0] == 5'd5 && cfg.ldpc_iteration_cap[1] == 5'd4 &&
              cfg.ldpc_iteration_cap[2] == 5'd3,
          "back end keeps the address filter and caps sampled at detection");
    check(!cfg.ldpc_enable && !cfg.id_filter_enable, "front fields follow the registers in LISTEN");
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 20);
    set_shared_busy(1'b0);
    unit_busy[UNIT_LDPC] = 1'b0;
    wait_back_idle(100);
    next_cycle();
    check(!cfg.ra_filter_enable && cfg.mac_address == 48'h0 &&
              cfg.ldpc_iteration_cap[0] == 5'd11, "configuration follows the registers in IDLE");
  endtask

  // Issue one window burst of the front PPDU
  task automatic issue_window(input kd_sym_e sym, input logic [TAG_W-1:0] tag);
    @(negedge clk);
    sync_status.window_issue = 1'b1;
    sync_status.window_tag.sym = sym;
    sync_status.window_tag.tag = tag;
    sync_status.sig_start = (sym == SYM_SIG1);
    @(negedge clk);
    sync_status.window_issue = 1'b0;
    sync_status.sig_start = 1'b0;
  endtask

  // Hold the given units busy for a while after a burst starts, then count the enabled cycles
  task automatic run_burst(input kd_sym_e sym, input logic [TAG_W-1:0] tag, input int work,
                           output int enabled);
    int start_cycles;
    start_cycles = enable_cycles[sym == SYM_SIG1 || is_sig_symbol(sym) ? UNIT_VIT : UNIT_CHEST];
    issue_window(sym, tag);
    next_cycle(10);
    if (is_sig_symbol(sym)) begin
      unit_busy[UNIT_EQ]  = 1'b1;
      unit_busy[UNIT_VIT] = 1'b1;
    end else begin
      unit_busy[UNIT_CHEST] = 1'b1;
    end
    next_cycle(work);
    unit_busy[UNIT_EQ] = 1'b0;
    unit_busy[UNIT_VIT] = 1'b0;
    unit_busy[UNIT_CHEST] = 1'b0;
    next_cycle(60);
    enabled = enable_cycles[is_sig_symbol(sym) ? UNIT_VIT : UNIT_CHEST] - start_cycles;
  endtask

  // A 1 MHz preamble runs the estimator per LTF1 burst and the SIG units per SIG burst
  task automatic test_narrow();
    logic [TAG_W-1:0] tag;
    int enabled;
    int end_count;
    int start_count;
    int sig_count;
    $display("tb_ctl: 1 MHz preamble, bursts and the width check");
    write_ok(REG_CHAN, 32'h4);
    write_ok(REG_CTRL, 32'h0000_0011);
    end_count = ends;
    tag = expected_tag;
    detect_ppdu();
    next_cycle(2);
    check(cfg.bw == BW_1MHZ && unit_port[UNIT_SYNC].enable && unit_port[UNIT_FFT].enable,
          "sync and FFT run through the 1 MHz preamble");
    check(!unit_port[UNIT_CHEST].enable, "estimator off between LTF1 bursts");

    // LTF1 bursts, one of another PPDU's tag
    issue_window(SYM_LTF1A, tag + 1'b1);
    next_cycle(3);
    check(!unit_port[UNIT_CHEST].enable, "estimator off for another PPDU's window");
    for (int window = 0; window < 4; window++) begin
      run_burst(kd_sym_e'((window < 2) ? window : 8 + window - 2), tag, 20 + 30 * window,
                enabled);
      check(enabled >= 30 + 30 * window && enabled <= 80 + 30 * window, $sformatf(
            "estimator enabled %0d cycles for LTF1 window %0d", enabled, window));
      check(!unit_port[UNIT_CHEST].enable && !unit_port[UNIT_EQ].enable,
            "estimator and equalizer off after the LTF1 burst");
    end

    // SIG bursts inside the SIG window
    for (int window = 0; window < SIG_SYMBOLS_1M; window++) begin
      run_burst((window < 2) ? kd_sym_e'(SYM_SIG1 + window) : kd_sym_e'(SYM_SIG3 + window - 2),
                tag, 40, enabled);
      check(enabled >= 40 && enabled <= 100, $sformatf(
            "decoder enabled %0d cycles for SIG window %0d", enabled, window));
      check(dut.sig_window && !unit_port[UNIT_VIT].enable && !unit_port[UNIT_EQ].enable &&
                !unit_port[UNIT_SIG].enable && !unit_port[UNIT_CHEST].enable,
            "SIG units off between SIG bursts");
    end
    issue_window(SYM_SIG6, tag);
    next_cycle(2);
    check(unit_port[UNIT_EQ].enable && unit_port[UNIT_DEMAP].enable &&
              unit_port[UNIT_DINT].enable && unit_port[UNIT_VIT].enable &&
              unit_port[UNIT_SIG].enable && unit_port[UNIT_CHEST].enable,
          "every SIG unit and the estimator on in a SIG burst");
    next_cycle(60);
    check(!unit_port[UNIT_CHEST].enable, "estimator off after the last SIG burst");
    sig_count = sig_valids;
    sig_format = FMT_1M;
    fork
      finish_sig(1'b1, 1'b1, 1'b1, 1'b1, 40);
      begin
        @(posedge sig_result.done);
        #1;
        check(unit_port[UNIT_CHEST].enable, "estimator enabled in the cycle of a good SIG report");
      end
    join
    sig_format = FMT_SHORT;
    next_cycle(1);
    check(dut.front_state == FRONT_DATA && unit_port[UNIT_CHEST].enable &&
              unit_port[UNIT_VIT].enable && unit_port[UNIT_MPDU].enable,
          "data of a 1 MHz PPDU runs every unit");
    pulse_mpdu_event(EV_DONE, tag);
    wait_ends(end_count + 1, 40);
    check(last_reason == END_GOOD && sig_valids == sig_count + 1, "1 MHz PPDU ends good");
    read_expect(REG_RXV3, 32'h2, "RXV3 reports S1G_1M");
    check_listen_bound("1 MHz");
    set_back_busy(1'b0);
    wait_back_idle(100);

    // The width check ends a PPDU at once, and only for its own tag
    end_count = ends;
    start_count = starts;
    sig_count = sig_valids;
    tag = expected_tag;
    detect_ppdu();
    next_cycle(4);
    @(negedge clk);
    chest_event.valid = 1'b1;
    chest_event.tag = tag + 1'b1;
    chest_event.event_code = EV_UNSUPPORTED;
    @(negedge clk);
    chest_event.valid = 1'b0;
    next_cycle(2);
    check(dut.front_state == FRONT_PREAMBLE, "width check of another tag ignored");
    clear_flush_counts();
    @(negedge clk);
    chest_event.valid = 1'b1;
    chest_event.tag = tag;
    @(negedge clk);
    chest_event.valid = 1'b0;
    sample_point();
    check(dut.front_state == FRONT_LISTEN, "width check returns to LISTEN at once");
    wait_ends(end_count + 1, 20);
    check(ends == end_count + 1 && last_reason == END_UNSUPPORTED && starts == start_count + 1,
          "width check ends the PPDU unsupported");
    check(sig_valids == sig_count && !cca_busy, "no SIG report and cca_busy released");
    next_cycle(4);
    check(flush_count[UNIT_SYNC] == 1 && flush_count[UNIT_FFT] == 1 &&
              flush_count[UNIT_CHEST] == 1 && flush_count[UNIT_SIG] == 1,
          "width check flushes the front units");
    check(dut.det_enable, "detector enabled again after the width check");

    // The same at 2 MHz, where every preamble unit runs throughout
    write_ok(REG_CHAN, 32'h0);
    end_count = ends;
    tag = expected_tag;
    detect_ppdu();
    next_cycle(2);
    check(unit_port[UNIT_CHEST].enable, "estimator on through a 2 MHz preamble");
    @(negedge clk);
    chest_event.valid = 1'b1;
    chest_event.tag = tag;
    @(negedge clk);
    chest_event.valid = 1'b0;
    wait_ends(end_count + 1, 20);
    check(last_reason == END_UNSUPPORTED && dut.front_state == FRONT_LISTEN,
          "width check at 2 MHz ends the PPDU unsupported");
    next_cycle(10);
    write_ok(REG_CTRL, 32'h0000_0011);
  endtask

  initial begin
    rst_n = 1'b0;
    set_units_busy(1'b0);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      flush_timer[unit] = 0;
      flush_count[unit] = 0;
      enable_cycles[unit] = 0;
    end
    clear_stimulus();
    next_cycle(5);
    rst_n = 1'b1;
    next_cycle(2);

    test_reset_values();
    test_register_access();
    test_errors();
    test_tables();
    test_table_reads();
    test_status_and_counters();
    test_status_meets();
    test_count_meets();
    test_good();
    test_sig_crc();
    test_offset_enable();
    test_no_end();
    test_unsupported();
    test_id_filter();
    test_ra_filter();
    test_late_ra_filter();
    test_carrier_lost();
    test_overflow();
    test_done_after_end();
    test_forced_end();
    test_drain_stuck();
    test_drain_progress();
    test_sig_window_abort();
    test_preamble_timeout();
    test_rx_disable();
    test_two_ids();
    test_ldpc_good();
    test_bcc_leaves_ldpc_off();
    test_ldpc_terminal();
    test_ldpc_switch();
    test_back_config();
    test_narrow();
    test_reset_mid_ppdu();
    test_ldpc_reset();
    test_drain_overtaken();
    test_idle_overtaken();
    test_endless_reports();

    next_cycle(20);
    check(starts == ends, $sformatf("every rx_start has its rx_end (%0d, %0d)", starts, ends));
    $display("tb_ctl: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ctl: failures");
    end
    $finish;
  end

endmodule
