// Detector unit bench

module tb_det;
  import kd_pkg::*;

  localparam int unsigned AP_CHAINS = 2;
  localparam int unsigned AP_RING_LOG2 = 10;
  localparam int unsigned STA_CHAINS = 1;
  localparam int unsigned STA_RING_LOG2 = 9;
  localparam logic [INDEX_W-1:0] INDEX_BASE = 24'hFFF000;
  localparam int unsigned CORDIC_VECTORS = 4000;
  localparam int unsigned ANGLE_RESTART_DELAY = 6;
  localparam int unsigned ANGLE_OFF_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  kd_cfg_t cfg;
  string build;
  int passed = 0;
  int failed = 0;
  int cycles = 0;

  always #5 clk = ~clk;

  // Access-point instance
  kd_unit_if ring_unit ();
  kd_unit_if det_unit ();
  kd_sample_if #(.CHAINS(AP_CHAINS)) samples ();
  kd_ring_rd_if #(
      .CHAINS(AP_CHAINS),
      .WORD_ADDR_W(AP_RING_LOG2 - 2)
  ) det_read ();
  kd_ring_rd_if #(
      .CHAINS(AP_CHAINS),
      .WORD_ADDR_W(AP_RING_LOG2 - 2)
  ) cfo_read ();
  kd_ring_rd_if #(
      .CHAINS(AP_CHAINS),
      .WORD_ADDR_W(AP_RING_LOG2 - 2)
  ) burst_read ();
  kd_det_if report ();
  kd_agc_if #(.CHAINS(AP_CHAINS)) gain ();

  kd_ring #(
      .CHAINS(AP_CHAINS),
      .RING_LOG2(AP_RING_LOG2)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .unit(ring_unit),
      .samples(samples),
      .det_port(det_read),
      .cfo_port(cfo_read),
      .burst_port(burst_read)
  );

  kd_det #(
      .CHAINS(AP_CHAINS),
      .MAX_BW(BW_8MHZ),
      .RING_LOG2(AP_RING_LOG2)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .unit(det_unit),
      .cfg(cfg),
      .samples(samples),
      .agc(gain),
      .ring(det_read),
      .report(report)
  );

  // Station instance on chain 0
  kd_unit_if ring_unit_sta ();
  kd_unit_if det_unit_sta ();
  kd_sample_if #(.CHAINS(STA_CHAINS)) samples_sta ();
  kd_ring_rd_if #(
      .CHAINS(STA_CHAINS),
      .WORD_ADDR_W(STA_RING_LOG2 - 2)
  ) det_read_sta ();
  kd_ring_rd_if #(
      .CHAINS(STA_CHAINS),
      .WORD_ADDR_W(STA_RING_LOG2 - 2)
  ) cfo_read_sta ();
  kd_ring_rd_if #(
      .CHAINS(STA_CHAINS),
      .WORD_ADDR_W(STA_RING_LOG2 - 2)
  ) burst_read_sta ();
  kd_det_if report_sta ();
  kd_agc_if #(.CHAINS(STA_CHAINS)) gain_sta ();

  kd_ring #(
      .CHAINS(STA_CHAINS),
      .RING_LOG2(STA_RING_LOG2)
  ) u_ring_sta (
      .clk(clk),
      .rst_n(rst_n),
      .unit(ring_unit_sta),
      .samples(samples_sta),
      .det_port(det_read_sta),
      .cfo_port(cfo_read_sta),
      .burst_port(burst_read_sta)
  );

  kd_det #(
      .CHAINS(STA_CHAINS),
      .MAX_BW(BW_4MHZ),
      .RING_LOG2(STA_RING_LOG2)
  ) u_det_sta (
      .clk(clk),
      .rst_n(rst_n),
      .unit(det_unit_sta),
      .cfg(cfg),
      .samples(samples_sta),
      .agc(gain_sta),
      .ring(det_read_sta),
      .report(report_sta)
  );

  // Access-point instance built for an STF that changes sign at the lag, 1 MHz cases only
  kd_unit_if ring_unit_anti ();
  kd_unit_if det_unit_anti ();
  kd_ring_rd_if #(
      .CHAINS(AP_CHAINS),
      .WORD_ADDR_W(AP_RING_LOG2 - 2)
  ) det_read_anti ();
  kd_ring_rd_if #(
      .CHAINS(AP_CHAINS),
      .WORD_ADDR_W(AP_RING_LOG2 - 2)
  ) cfo_read_anti ();
  kd_ring_rd_if #(
      .CHAINS(AP_CHAINS),
      .WORD_ADDR_W(AP_RING_LOG2 - 2)
  ) burst_read_anti ();
  kd_det_if report_anti ();

  kd_ring #(
      .CHAINS(AP_CHAINS),
      .RING_LOG2(AP_RING_LOG2)
  ) u_ring_anti (
      .clk(clk),
      .rst_n(rst_n),
      .unit(ring_unit_anti),
      .samples(samples),
      .det_port(det_read_anti),
      .cfo_port(cfo_read_anti),
      .burst_port(burst_read_anti)
  );

  kd_det #(
      .CHAINS(AP_CHAINS),
      .MAX_BW(BW_8MHZ),
      .RING_LOG2(AP_RING_LOG2),
      .STF_1MHZ_ANTIPERIODIC(1'b1)
  ) u_det_anti (
      .clk(clk),
      .rst_n(rst_n),
      .unit(det_unit_anti),
      .cfg(cfg),
      .samples(samples),
      .agc(gain),
      .ring(det_read_anti),
      .report(report_anti)
  );

  assign cfo_read_anti.request = 1'b0;
  assign cfo_read_anti.word_address = '0;
  assign burst_read_anti.request = 1'b0;
  assign burst_read_anti.word_address = '0;

  // Idle ring readers
  assign cfo_read.request = 1'b0;
  assign cfo_read.word_address = '0;
  assign burst_read.request = 1'b0;
  assign burst_read.word_address = '0;
  assign cfo_read_sta.request = 1'b0;
  assign cfo_read_sta.word_address = '0;
  assign burst_read_sta.request = 1'b0;
  assign burst_read_sta.word_address = '0;

  assign samples_sta.valid = samples.valid;
  assign samples_sta.index = samples.index;
  assign samples_sta.re[0] = samples.re[0];
  assign samples_sta.im[0] = samples.im[0];
  assign gain_sta.sample_gain_low[0] = gain.sample_gain_low[0];
  assign gain_sta.sample_gain_high[0] = gain.sample_gain_high[0];

  // Standalone arctangent
  logic cordic_in_valid = 1'b0;
  logic signed [15:0] cordic_x = '0;
  logic signed [15:0] cordic_y = '0;
  logic cordic_out_valid;
  logic signed [15:0] cordic_angle;
  logic [16:0] cordic_magnitude;

  kd_cordic_vector u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .in_valid(cordic_in_valid),
      .x(cordic_x),
      .y(cordic_y),
      .out_valid(cordic_out_valid),
      .angle(cordic_angle),
      .magnitude(cordic_magnitude)
  );

  // Record detections
  int detections;
  int detections_sta;
  logic [INDEX_W-1:0] first_stf_end;
  logic signed [CFO_W-1:0] first_cfo;
  logic [15:0] first_metric;
  logic [INDEX_W-1:0] last_stf_end;
  logic [INDEX_W-1:0] last_stf_end_sta;
  logic [INDEX_W-1:0] first_stf_end_sta;
  logic signed [CFO_W-1:0] first_cfo_sta;
  logic sta_active;
  logic anti_active;
  int detections_anti;
  logic [INDEX_W-1:0] first_stf_end_anti;
  logic signed [CFO_W-1:0] first_cfo_anti;

  logic [INDEX_W-1:0] first_detect_index;
  int enable_cycle;
  int ready_cycles;
  logic ready_seen;

  // Restart both detectors while the access point's arctangent is in flight: 1 flush and hold the
  // detectors off until the case's enable, 2 receiver off for ANGLE_OFF_CYCLES
  int angle_restart;
  bit angle_armed;
  bit angle_pending;
  bit angle_restarted;
  bit angle_found_in_flight;

  always @(posedge clk) begin
    if (!rst_n) begin
      angle_pending = 1'b0;
    end else if (det_unit.enable) begin
      if (u_det.u_peak.cordic_start) begin
        angle_pending = 1'b1;
      end else if (u_det.u_peak.cordic_valid) begin
        angle_pending = 1'b0;
      end
    end
    if (rst_n && angle_armed && u_det.u_peak.cordic_start) begin
      angle_armed = 1'b0;
      fork
        restart_in_flight();
      join_none
    end
  end

  task automatic restart_in_flight();
    repeat (ANGLE_RESTART_DELAY) @(posedge clk);
    angle_found_in_flight = angle_pending;
    angle_restarted = 1'b1;
    if (angle_restart == 1) begin
      $display("tb_det:   flush %0d cycles into the arctangent", ANGLE_RESTART_DELAY);
      det_unit.flush <= 1'b1;
      det_unit_sta.flush <= 1'b1;
      @(posedge clk);
      det_unit.flush <= 1'b0;
      det_unit_sta.flush <= 1'b0;
      det_unit.enable <= 1'b0;
      det_unit_sta.enable <= 1'b0;
    end else begin
      $display("tb_det:   receiver off %0d cycles into the arctangent, for %0d cycles",
               ANGLE_RESTART_DELAY, ANGLE_OFF_CYCLES);
      cfg.rx_enable = 1'b0;
      ring_unit.enable <= 1'b0;
      ring_unit_sta.enable <= 1'b0;
      det_unit.enable <= 1'b0;
      det_unit_sta.enable <= 1'b0;
      repeat (ANGLE_OFF_CYCLES) @(posedge clk);
      cfg.rx_enable = 1'b1;
      ring_unit.enable <= 1'b1;
      ring_unit_sta.enable <= 1'b1;
      det_unit.enable <= 1'b1;
      det_unit_sta.enable <= sta_active;
    end
  endtask

  // Drop the enable of both detectors for one to three cycles every 37 cycles, so that the drop
  // meets every phase of the ring reads of a rebuild, as detections that follow one another do
  bit toggling = 1'b0;
  int toggles = 0;

  always @(posedge clk) begin
    if (rst_n && toggling && (cycles % 37 == 0)) begin
      fork
        begin
          det_unit.enable <= 1'b0;
          det_unit_sta.enable <= 1'b0;
          repeat (1 + toggles % 3) @(posedge clk);
          det_unit.enable <= 1'b1;
          det_unit_sta.enable <= sta_active;
        end
      join_none
      toggles++;
    end
  end

  // Find the largest distance in blocks from a summed sample with a complete window to the newest
  // sample, which the gain history of the access-point instance must reach
  int largest_lag;

  always @(posedge clk) begin
    if (rst_n && det_unit.enable && u_det.lane_active && u_det.lane_subtract
        && (int'(u_det.u_gain.lag) > largest_lag)) begin
      largest_lag = int'(u_det.u_gain.lag);
    end
  end

  // Time the rebuild from each entry to listen
  always @(posedge clk) begin
    if (!det_unit.enable || !rst_n) begin
      enable_cycle = cycles;
      ready_seen   = 1'b0;
    end else if (report.ready && !ready_seen) begin
      ready_seen   = 1'b1;
      ready_cycles = cycles - enable_cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && report.detect) begin
      if (detections == 0) begin
        first_stf_end = report.stf_end;
        first_cfo = report.coarse_cfo;
        first_metric = report.metric;
        first_detect_index = samples.index;
      end
      last_stf_end = report.stf_end;
      $display("tb_det:   detection at sample %0d, stf_end %0d, metric %0d",
               int'(INDEX_W'(samples.index - INDEX_BASE)),
               int'(INDEX_W'(report.stf_end - INDEX_BASE)), report.metric);
      detections++;
      det_unit.enable <= 1'b0;
    end
    if (rst_n && report_anti.detect) begin
      if (detections_anti == 0) begin
        first_stf_end_anti = report_anti.stf_end;
        first_cfo_anti = report_anti.coarse_cfo;
      end
      detections_anti++;
      det_unit_anti.enable <= 1'b0;
    end
    if (rst_n && report_sta.detect) begin
      if (detections_sta == 0) begin
        first_stf_end_sta = report_sta.stf_end;
        first_cfo_sta = report_sta.coarse_cfo;
      end
      last_stf_end_sta = report_sta.stf_end;
      $display("tb_det:   station detection at sample %0d, stf_end %0d, metric %0d",
               int'(INDEX_W'(samples.index - INDEX_BASE)),
               int'(INDEX_W'(report_sta.stf_end - INDEX_BASE)), report_sta.metric);
      detections_sta++;
      det_unit_sta.enable <= 1'b0;
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
      $display("tb_det:   pass  %s", what);
    end else begin
      failed++;
      $display("tb_det:   FAIL  %s", what);
    end
  endtask

  function automatic real cfo_hz(int bw, int value);
    real rate;
    rate = (bw == 4) ? 1.0e6 : (bw == 0) ? 2.0e6 : ((bw == 1) ? 4.0e6 : 8.0e6);
    return real'(value) * rate / 16777216.0;
  endfunction

  // Play one case file
  task automatic run_case(input string name);
    int file;
    int bw;
    int n;
    int expect_detections;
    int expect_stf_end;
    int expect_cfo;
    int enable_at;
    int rise_db;
    int reset_at;
    int flush_at;
    int second_stf_end;
    int first_error;
    int off_at;
    int on_at;
    int failed_before;
    int re[AP_CHAINS];
    int im[AP_CHAINS];
    int cycles_per_sample;
    int lag;
    int error_samples;
    real error_hz;
    int code;
    int antiperiodic;
    int with_gains;
    int gain_low[AP_CHAINS];
    int gain_high[AP_CHAINS];

    file = $fopen({build, "/det_", name, ".txt"}, "r");
    if (file == 0) begin
      failed++;
      $display("tb_det: FAIL  cannot open det_%s.txt", name);
      return;
    end
    code = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        bw,
        n,
        expect_detections,
        expect_stf_end,
        expect_cfo,
        enable_at,
        rise_db,
        reset_at,
        flush_at,
        second_stf_end,
        off_at,
        on_at,
        angle_restart,
        antiperiodic,
        with_gains
    );
    failed_before = failed;
    cfg.det_rise_db = 8'(rise_db);
    cycles_per_sample = (bw == 4) ? 32 : (bw == 0) ? 16 : ((bw == 1) ? 8 : 4);
    lag = (bw == 4) ? 8 : 16 << bw;
    sta_active = (bw <= 1) || (bw == 4);
    anti_active = (antiperiodic != 0);
    $display("tb_det: case %s, width code %0d, %0d samples, rise margin %0d dB", name, bw, n,
             rise_db);

    // Reset both instances between cases, with the gain loop on for the gain start cases
    rst_n = 1'b0;
    cfg.bw = kd_bw_e'(bw);
    cfg.agc_enable = (name.substr(0, 9) == "gain_start");
    cfg.rx_enable = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    ring_unit.enable <= 1'b1;
    ring_unit_sta.enable <= 1'b1;
    det_unit.enable <= 1'b1;
    det_unit_sta.enable <= sta_active;
    ring_unit_anti.enable <= anti_active;
    det_unit_anti.enable <= anti_active;
    detections = 0;
    detections_sta = 0;
    detections_anti = 0;
    angle_armed = (angle_restart != 0);
    largest_lag = 0;
    toggling = (name.substr(0, 5) == "toggle");
    toggles = 0;
    angle_restarted = 1'b0;
    angle_found_in_flight = 1'b0;

    for (int sample = 0; sample < n; sample ++) begin
      for (int chain = 0; chain < AP_CHAINS; chain++) begin
        code = $fscanf(file, "%d %d", re[chain], im[chain]);
      end
      for (int chain = 0; chain < AP_CHAINS; chain++) begin
        gain_low[chain]  = 64;
        gain_high[chain] = 64;
        if (with_gains != 0) code = $fscanf(file, "%d %d", gain_low[chain], gain_high[chain]);
      end
      if (sample == enable_at) begin
        det_unit.enable <= 1'b1;
        det_unit_sta.enable <= sta_active;
        det_unit_anti.enable <= anti_active;
      end
      if (sample == reset_at) begin
        $display("tb_det:   reset at sample %0d", sample);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      if (sample == off_at) begin
        $display("tb_det:   receiver off at sample %0d", sample);
        cfg.rx_enable = 1'b0;
        ring_unit.enable <= 1'b0;
        ring_unit_sta.enable <= 1'b0;
        det_unit.enable <= 1'b0;
        det_unit_sta.enable <= 1'b0;
        ring_unit_anti.enable <= 1'b0;
        det_unit_anti.enable <= 1'b0;
      end
      if (sample == on_at) begin
        $display("tb_det:   receiver on at sample %0d", sample);
        cfg.rx_enable = 1'b1;
        ring_unit.enable <= 1'b1;
        ring_unit_sta.enable <= 1'b1;
        det_unit.enable <= 1'b1;
        det_unit_sta.enable <= sta_active;
        ring_unit_anti.enable <= anti_active;
        det_unit_anti.enable <= anti_active;
      end
      if (sample == flush_at) begin
        $display("tb_det:   flush at sample %0d", sample);
        det_unit.flush <= 1'b1;
        det_unit_sta.flush <= 1'b1;
        det_unit_anti.flush <= 1'b1;
        @(posedge clk);
        det_unit.flush <= 1'b0;
        det_unit_sta.flush <= 1'b0;
        det_unit_anti.flush <= 1'b0;
      end
      @(posedge clk);
      samples.valid <= 1'b1;
      samples.index <= INDEX_BASE + INDEX_W'(sample);
      for (int chain = 0; chain < AP_CHAINS; chain++) begin
        samples.re[chain] <= ADC_W'(re[chain]);
        samples.im[chain] <= ADC_W'(im[chain]);
        gain.sample_gain_low[chain] <= GAIN_W'(gain_low[chain]);
        gain.sample_gain_high[chain] <= GAIN_W'(gain_high[chain]);
      end
      @(posedge clk);
      samples.valid <= 1'b0;
      repeat (cycles_per_sample - 2) @(posedge clk);
    end
    if (toggling) begin
      toggling = 1'b0;
      $display("tb_det:   %0d enable drops", toggles);
    end
    repeat (64) @(posedge clk);
    $fclose(file);
    $display("tb_det:   last entry to listen ready after %0d cycles", ready_cycles);
    check(largest_lag <= 15, $sformatf(
          "%s: largest lag of a complete window %0d blocks, at most 15", name, largest_lag));

    // Check the access-point instance
    if (angle_restart != 0) begin
      check(angle_restarted && angle_found_in_flight, $sformatf(
            "%s: restart with the arctangent in flight", name));
    end
    check(detections == expect_detections, $sformatf(
          "%s: %0d detections, expected %0d", name, detections, expect_detections));
    if (expect_detections > 0 && detections > 0) begin
      error_samples = int'($signed(first_stf_end - (INDEX_BASE + INDEX_W'(expect_stf_end))));
      error_hz = cfo_hz(bw, int'(first_cfo) - expect_cfo);
      $display("tb_det:   stf_end error %0d samples, coarse CFO error %0.0f Hz, metric %0d",
               error_samples, error_hz, first_metric);
      $display("tb_det:   reported %0d samples after the end of the STF", int'($signed
               (first_detect_index - (INDEX_BASE + INDEX_W'(expect_stf_end)))));
      check(error_samples >= -lag && error_samples <= lag / 4, $sformatf(
            "%s: stf_end error %0d within [-%0d, %0d]", name, error_samples, lag, lag / 4));
      if (!anti_active) begin
        check(error_hz >= -3000.0 && error_hz <= 3000.0, $sformatf(
              "%s: coarse CFO error %0.0f Hz within 3 kHz", name, error_hz));
      end
    end

    // Check the instance built for the anti-periodic STF
    if (anti_active) begin
      check(detections_anti == expect_detections, $sformatf(
            "%s (anti-periodic build): %0d detections, expected %0d",
            name,
            detections_anti,
            expect_detections
            ));
      if (expect_detections > 0 && detections_anti > 0) begin
        error_samples = int'($signed(first_stf_end_anti - (INDEX_BASE + INDEX_W'(expect_stf_end))));
        error_hz = cfo_hz(bw, int'(first_cfo_anti) - expect_cfo);
        $display(
            "tb_det:   anti-periodic build stf_end error %0d samples, coarse CFO error %0.0f Hz",
            error_samples, error_hz);
        check(error_samples >= -lag && error_samples <= lag / 4, $sformatf(
              "%s (anti-periodic build): stf_end error %0d", name, error_samples));
        check(error_hz >= -3000.0 && error_hz <= 3000.0, $sformatf(
              "%s (anti-periodic build): coarse CFO error %0.0f Hz", name, error_hz));
      end
    end
    if (second_stf_end >= 0 && detections > 1) begin
      first_error   = int'($signed(first_stf_end - (INDEX_BASE + INDEX_W'(expect_stf_end))));
      error_samples = int'($signed(last_stf_end - (INDEX_BASE + INDEX_W'(second_stf_end))));
      check(error_samples >= -lag && error_samples <= lag / 4, $sformatf(
            "%s: second stf_end error %0d within [-%0d, %0d]", name, error_samples, lag, lag / 4));
      // The second STF is the first one again, so its report must keep the same timing
      check(error_samples - first_error >= -lag / 8 && error_samples - first_error <= lag / 8,
            $sformatf(
            "%s: second stf_end error %0d within %0d of the first, %0d",
            name,
            error_samples,
            lag / 8,
            first_error
            ));
    end

    // Check the station instance on chain 0
    if (sta_active) begin
      check(detections_sta == expect_detections, $sformatf(
            "%s (station): %0d detections, expected %0d", name, detections_sta, expect_detections));
      if (expect_detections > 0 && detections_sta > 0) begin
        error_samples = int'($signed(first_stf_end_sta - (INDEX_BASE + INDEX_W'(expect_stf_end))));
        error_hz = cfo_hz(bw, int'(first_cfo_sta) - expect_cfo);
        $display("tb_det:   station stf_end error %0d samples, coarse CFO error %0.0f Hz",
                 error_samples, error_hz);
        check(error_samples >= -lag && error_samples <= lag / 4, $sformatf(
              "%s (station): stf_end error %0d", name, error_samples));
        if (!anti_active) begin
          check(error_hz >= -3000.0 && error_hz <= 3000.0, $sformatf(
                "%s (station): coarse CFO error %0.0f Hz", name, error_hz));
        end
      end
      if (second_stf_end >= 0 && detections_sta > 1) begin
        first_error   = int'($signed(first_stf_end_sta - (INDEX_BASE + INDEX_W'(expect_stf_end))));
        error_samples = int'($signed(last_stf_end_sta - (INDEX_BASE + INDEX_W'(second_stf_end))));
        check(error_samples >= -lag && error_samples <= lag / 4, $sformatf(
              "%s (station): second stf_end error %0d", name, error_samples));
        check(error_samples - first_error >= -lag / 8 && error_samples - first_error <= lag / 8,
              $sformatf(
              "%s (station): second stf_end error %0d within %0d of the first, %0d",
              name,
              error_samples,
              lag / 8,
              first_error
              ));
      end
    end
    $display("check: %s: %s", name, (failed == failed_before) ? "PASS" : "FAIL");
  endtask

  // Standalone gain history, played with random index steps
  localparam int unsigned HISTORY_CHAINS = 2;
  localparam int unsigned HISTORY_LAG_LIMIT = 15;
  localparam int HISTORY_STEP_WORST = 508;

  logic [2:0] history_log2 = 3'd4;
  logic history_valid = 1'b0;
  logic [7:0] history_index_bits = '0;
  logic [GAIN_W-1:0] history_low[HISTORY_CHAINS];
  logic [GAIN_W-1:0] history_high[HISTORY_CHAINS];
  logic [7:0] history_query_bits = '0;
  logic signed [9:0] history_step[HISTORY_CHAINS];

  kd_det_gain #(
      .CHAINS(HISTORY_CHAINS),
      .STEP_W(10)
  ) u_gain_history (
      .clk(clk),
      .rst_n(rst_n),
      .block_log2(history_log2),
      .long_window(1'b0),
      .sample_valid(history_valid),
      .sample_index_bits(history_index_bits),
      .sample_gain_low(history_low),
      .sample_gain_high(history_high),
      .query_enable(1'b1),
      .query_index_bits(history_query_bits),
      .gain_step(history_step)
  );

  // Play random runs of index steps, as the gain loop reports them with a range for the quarter
  // block after each change, a run every spacing_blocks on average, and query random blocks up to
  // 17 blocks behind the newest sample.
  // Per chain, the reported change in quarter decibels must never fall short of four times the
  // highest index of the 9 blocks of samples up to the queried one, less 40 log10 of the mean of
  // 10^(g/10) over the low ends g of the early blocks' samples, and must be 508 (127 dB) beyond
  // the lag limit. It must lie within 1 dB of that bound for at least exact_percent of the queries.
  task automatic run_gain_history(input string name, input int log2, input int count,
                                  input int spacing_blocks, input int exact_percent);
    int block_samples;
    int settle;
    int failed_before;
    int gain_now[HISTORY_CHAINS];
    int range_low[HISTORY_CHAINS];
    int range_high[HISTORY_CHAINS];
    int range_left[HISTORY_CHAINS];
    int planned_at[HISTORY_CHAINS][$];
    int planned_step[HISTORY_CHAINS][$];
    int lows[HISTORY_CHAINS][$];
    int highs[HISTORY_CHAINS][$];
    int queries;
    int reached;
    int exact;
    int short_steps;
    int far_wrong;
    real excess;
    failed_before = failed;
    block_samples = 1 << log2;
    settle = block_samples / 4;
    queries = 0;
    reached = 0;
    exact = 0;
    short_steps = 0;
    far_wrong = 0;
    excess = 0.0;
    $display("tb_det: gain history %s, blocks of %0d samples, %0d samples, a run every %0d blocks",
             name, block_samples, count, spacing_blocks);
    history_log2 <= 3'(log2);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    for (int chain = 0; chain < HISTORY_CHAINS; chain++) begin
      gain_now[chain] = 64;
      range_left[chain] = 0;
    end
    for (int sample = 0; sample < count; sample++) begin
      // Plan a step, a run of attack steps or a return, on one chain or both
      if ($urandom_range(spacing_blocks * block_samples) == 0) begin
        int kind = $urandom_range(9);
        int first = $urandom_range(HISTORY_CHAINS);
        int last = (first == HISTORY_CHAINS) ? HISTORY_CHAINS - 1 : first;
        if (first == HISTORY_CHAINS) first = 0;
        for (int chain = first; chain <= last; chain++) begin
          if (kind < 5) begin
            planned_at[chain].push_back(sample);
            planned_step[chain].push_back($urandom_range(6) + 1);
          end else if (kind == 5) begin
            planned_at[chain].push_back(sample);
            planned_step[chain].push_back(-1);
          end else if (kind < 9) begin
            for (int step = 0; step < 4; step++) begin
              planned_at[chain].push_back(sample + step * (3 * block_samples / 4)
                                          + $urandom_range(block_samples / 2));
              planned_step[chain].push_back((step < 2) ? -int'($urandom_range(20)) - 1
                                            : int'($urandom_range(8)) - 4);
            end
          end else begin
            planned_at[chain].push_back(sample);
            planned_step[chain].push_back(int'($urandom_range(40)) - 10);
          end
        end
      end

      // Apply the steps due and take each chain's range for this sample
      for (int chain = 0; chain < HISTORY_CHAINS; chain++) begin
        for (int plan = planned_at[chain].size() - 1; plan >= 0; plan--) begin
          if (planned_at[chain][plan] <= sample) begin
            int old = gain_now[chain];
            gain_now[chain] = old + planned_step[chain][plan];
            if (gain_now[chain] < 0) gain_now[chain] = 0;
            if (gain_now[chain] > 127) gain_now[chain] = 127;
            if (range_left[chain] == 0) begin
              range_low[chain]  = old;
              range_high[chain] = old;
            end
            if (gain_now[chain] < range_low[chain]) range_low[chain] = gain_now[chain];
            if (gain_now[chain] > range_high[chain]) range_high[chain] = gain_now[chain];
            range_left[chain] = settle;
            planned_at[chain].delete(plan);
            planned_step[chain].delete(plan);
          end
        end
        if (range_left[chain] > 0) begin
          lows[chain].push_back(range_low[chain]);
          highs[chain].push_back(range_high[chain]);
          range_left[chain]--;
        end else begin
          lows[chain].push_back(gain_now[chain]);
          highs[chain].push_back(gain_now[chain]);
        end
        history_low[chain]  = GAIN_W'(lows[chain][sample]);
        history_high[chain] = GAIN_W'(highs[chain][sample]);
      end
      // Drive between edges with blocking assignments. A nonblocking clear at the edge and the
      // next sample's set in the same step reached the history as a low valid for most samples.
      history_valid = 1'b1;
      history_index_bits = 8'(sample >> 4);
      @(posedge clk);
      #1;
      history_valid = 1'b0;

      // Query two random samples behind the newest one
      repeat (2) begin
        int lag = $urandom_range(HISTORY_LAG_LIMIT + 2);
        int block = sample / block_samples - lag;
        int queried;
        int window_first;
        if (block >= 14) begin
          queried = block * block_samples + $urandom_range(block_samples - 1);
          if (queried > sample) queried = sample;
          window_first = queried - 9 * block_samples + 1;
          history_query_bits = 8'(queried >> 4);
          @(posedge clk);
          #1;
          for (int chain = 0; chain < HISTORY_CHAINS; chain++) begin
            int window_high = 0;
            real early_mean = 0.0;
            real expected;
            for (int at = window_first; at <= queried; at++) begin
              if (highs[chain][at] > window_high) window_high = highs[chain][at];
            end
            for (int at = (block - 13) * block_samples; at < (block - 10) * block_samples;
                 at++) begin
              early_mean += 10.0 ** (real'(lows[chain][at]) / 10.0);
            end
            early_mean /= real'(3 * block_samples);
            expected = 4.0 * real'(window_high) - 40.0 * $log10(early_mean);
            queries++;
            if (lag > HISTORY_LAG_LIMIT) begin
              if (int'(history_step[chain]) != HISTORY_STEP_WORST) far_wrong++;
            end else if (real'(history_step[chain]) < expected - 1e-6) begin
              if (short_steps < 5) begin
                $display("tb_det:   sample %0d, block %0d back, chain %0d: %0d, at least %0.2f",
                         sample, lag, chain, history_step[chain], expected);
              end
              short_steps++;
            end else begin
              reached++;
              if (real'(history_step[chain]) < expected + 4.0) exact++;
              excess += real'(history_step[chain]) - expected;
            end
          end
        end
      end
    end
    $display("tb_det:   %0d chain queries, %0d within the lag limit, %0d of them within 1 dB",
             queries, reached, exact);
    $display("tb_det:   mean excess within the limit %0.2f dB",
             excess / 4.0 / real'((reached > 0) ? reached : 1));
    check(queries > 0 && short_steps == 0, $sformatf(
          "%s: %0d steps short of the sample ranges", name, short_steps));
    check(far_wrong == 0, $sformatf("%s: %0d queries beyond the lag limit not at 127 dB", name,
                                    far_wrong));
    check(exact * 100 >= reached * exact_percent, $sformatf(
          "%s: %0d of %0d queries within 1 dB of the bound, at least %0d %%", name, exact, reached,
          exact_percent));
    $display("check: %s: %s", name, (failed == failed_before) ? "PASS" : "FAIL");
  endtask

  // Sweep the arctangent against real arithmetic
  task automatic run_cordic();
    real reference_x[$];
    real reference_y[$];
    real worst_angle = 0.0;
    real worst_magnitude = 0.0;
    int sent = 0;
    int received = 0;
    $display("tb_det: arctangent sweep, %0d vectors", CORDIC_VECTORS);
    fork
      begin
        while (sent < CORDIC_VECTORS) begin
          @(posedge clk);
          cordic_in_valid <= ($urandom_range(3) != 0);
          if (sent < 4) begin
            cordic_x <= (sent[0]) ? -16'sd32768 : 16'sd32767;
            cordic_y <= (sent[1]) ? -16'sd32768 : 16'sd0;
          end else begin
            cordic_x <= 16'($urandom);
            cordic_y <= 16'($urandom);
          end
          #1;
          if (cordic_in_valid) begin
            reference_x.push_back(real'(cordic_x));
            reference_y.push_back(real'(cordic_y));
            sent++;
          end
        end
        @(posedge clk);
        cordic_in_valid <= 1'b0;
      end
      begin
        while (received < CORDIC_VECTORS) begin
          @(posedge clk);
          if (cordic_out_valid) begin
            real x;
            real y;
            real expect_angle;
            real expect_magnitude;
            real angle_error;
            real magnitude_error;
            x = reference_x.pop_front();
            y = reference_y.pop_front();
            expect_angle = $atan2(y, x) / (2.0 * 3.14159265358979) * 65536.0;
            expect_magnitude = $sqrt(x * x + y * y) * 1.6467602540312922;
            angle_error = real'(cordic_angle) - expect_angle;
            if (angle_error > 32768.0) angle_error -= 65536.0;
            if (angle_error < -32768.0) angle_error += 65536.0;
            if (angle_error < 0.0) angle_error = -angle_error;
            magnitude_error = real'(cordic_magnitude) - expect_magnitude;
            if (magnitude_error < 0.0) magnitude_error = -magnitude_error;
            if ($sqrt(x * x + y * y) >= 8192.0 && angle_error > worst_angle) begin
              worst_angle = angle_error;
            end
            if (magnitude_error > worst_magnitude) worst_magnitude = magnitude_error;
            received++;
          end
        end
      end
    join
    $display("tb_det:   worst angle error %0.2f LSB, worst magnitude error %0.2f LSB", worst_angle,
             worst_magnitude);
    check(worst_angle <= 2.0, "arctangent within 2 LSB for magnitudes from 2^13");
    check(worst_magnitude <= 2.0, "magnitude within 2 LSB");
  endtask

  initial begin
    int list;
    string name;
    int code;
    if (!$value$plusargs("build=%s", build)) build = ".";
    cfg = '0;
    cfg.rx_enable = 1'b1;
    cfg.det_threshold = 8'h80;
    cfg.det_rise_db = 8'd6;
    ring_unit.enable = 1'b0;
    ring_unit.flush = 1'b0;
    ring_unit.tag = '0;
    det_unit.enable = 1'b0;
    det_unit.flush = 1'b0;
    det_unit.tag = '0;
    ring_unit_sta.enable = 1'b0;
    ring_unit_sta.flush = 1'b0;
    ring_unit_sta.tag = '0;
    det_unit_sta.enable = 1'b0;
    det_unit_sta.flush = 1'b0;
    det_unit_sta.tag = '0;
    ring_unit_anti.enable = 1'b0;
    ring_unit_anti.flush = 1'b0;
    ring_unit_anti.tag = '0;
    det_unit_anti.enable = 1'b0;
    det_unit_anti.flush = 1'b0;
    det_unit_anti.tag = '0;
    samples.valid = 1'b0;
    samples.index = '0;
    for (int chain = 0; chain < AP_CHAINS; chain++) begin
      samples.re[chain] = '0;
      samples.im[chain] = '0;
      gain.sample_gain_low[chain] = GAIN_W'(64);
      gain.sample_gain_high[chain] = GAIN_W'(64);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    run_cordic();
    run_gain_history("gain_history_16", 4, 30000, 6, 0);
    run_gain_history("gain_history_64", 6, 60000, 6, 0);
    run_gain_history("gain_history_sparse", 4, 60000, 60, 90);

    list = $fopen({build, "/det_cases.txt"}, "r");
    if (list == 0) begin
      $display("tb_det: FAIL  no case list in %s, run gen.py first", build);
      failed++;
    end else begin
      while ($fscanf(
          list, "%s\n", name
      ) == 1) begin
        run_case(name);
      end
      $fclose(list);
    end

    $display("tb_det: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_det: failures");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 30_000_000) $fatal(1, "tb_det: watchdog expired");
  end

endmodule
