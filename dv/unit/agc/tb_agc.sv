// Gain loop unit bench

module tb_agc;
  import kd_pkg::*;

  localparam int unsigned CHAINS = 2;
  localparam int unsigned RF_DELAY = 32;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TARGET_DB = 51.0;
  localparam real NOISE_DB = 20.0;
  localparam int ED_RELEASE_CYCLES = 190;
  localparam real CREEP_LOW_DB = 23.0;
  localparam real CREEP_HIGH_DB = 13.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  kd_cfg_t cfg;
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int seed = 11;
  string build_dir = ".";
  int creep_blocks = 10;
  string case_name = "";
  int case_failed = 0;
  real noise_db = NOISE_DB;
  real start_levels[] = '{-35.0, -10.0, 20.0, 50.0, 60.0, 80.0, 102.0};
  kd_bw_e widths[] = '{BW_1MHZ, BW_2MHZ, BW_4MHZ, BW_8MHZ};

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  kd_unit_if agc_unit ();
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_agc_if #(.CHAINS(CHAINS)) status ();

  kd_agc #(
      .CHAINS(CHAINS)
  ) u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .unit(agc_unit),
      .cfg(cfg),
      .samples(samples),
      .status(status)
  );

  // Gain seen by the RF model, 32 cycles after the index
  logic [GAIN_W-1:0] gain_delay[CHAINS][RF_DELAY];
  always @(posedge clk) begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      gain_delay[chain][0] <= status.gain[chain];
      for (int stage = 1; stage < RF_DELAY; stage++) begin
        gain_delay[chain][stage] <= gain_delay[chain][stage-1];
      end
    end
  end

  // Track gain changes and clipping
  int last_change_cycle[CHAINS];
  int clipped[CHAINS];
  logic [GAIN_W-1:0] previous_gain[CHAINS];
  always @(posedge clk) begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      previous_gain[chain] <= status.gain[chain];
      if (rst_n && (status.gain[chain] != previous_gain[chain])) last_change_cycle[chain] = cycle;
    end
  end

  // Check that the index range reported with each sample holds the index that the RF model
  // applied to it
  logic [GAIN_W-1:0] applied_gain[CHAINS];
  int gain_range_samples = 0;
  int gain_range_misses = 0;
  always @(posedge clk) begin
    if (rst_n && samples.valid) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        gain_range_samples++;
        if (applied_gain[chain] < status.sample_gain_low[chain]
            || applied_gain[chain] > status.sample_gain_high[chain]) begin
          if (gain_range_misses < 5) begin
            $display("tb_agc:   sample %0d chain %0d at index %0d, reported range %0d to %0d",
                     sample_index, chain, applied_gain[chain], status.sample_gain_low[chain],
                     status.sample_gain_high[chain]);
          end
          gain_range_misses++;
        end
      end
    end
  end

  // Time the release of energy detect
  int   signal_off_cycle = 0;
  int   busy_fall_cycle = -1;
  bit   busy_at_release = 1'b0;
  logic busy_before = 1'b0;
  always @(posedge clk) begin
    busy_before <= status.energy_busy;
    if (busy_before && !status.energy_busy && busy_fall_cycle < 0) busy_fall_cycle = cycle;
  end

  // Count energy-detect cycles while the unit is disabled
  int   busy_while_off = 0;
  logic enable_before = 1'b0;
  always @(posedge clk) begin
    enable_before <= agc_unit.enable;
    if (rst_n && !agc_unit.enable && !enable_before && status.energy_busy) busy_while_off++;
  end

  // Count symbol power reports
  int  symbol_reports = 0;
  int  stray_reports = 0;
  real symbol_db_sum = 0.0;
  always @(posedge clk) begin
    if (rst_n && status.symbol_power_valid) begin
      symbol_reports++;
      symbol_db_sum += real'(status.symbol_power_db);
      if (!status.data_phase) stray_reports++;
    end
  end

  // Name a bench case for the runner
  task automatic begin_case(input string name);
    case_name   = name;
    case_failed = failed;
  endtask

  task automatic end_case();
    $display("check: %s: %s", case_name, (failed == case_failed) ? "PASS" : "FAIL");
  endtask

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
      $display("tb_agc:   pass  %s", what);
    end else begin
      failed++;
      $display("tb_agc:   FAIL  %s", what);
    end
  endtask

  // Periodic test signal with twelve tones, one period is T_u/4
  int lag;
  int cycles_per_sample;
  int unsigned sample_index = 0;
  real signal_db[CHAINS];
  bit signal_on = 1'b0;
  bit spike_next = 1'b0;
  real adc_power_sum[CHAINS];
  int adc_power_count = 0;

  // Constant tone on a pilot tone (tone 7 of 64 at 2 MHz), and a record of the ADC codes
  real tone_db = -100.0;
  bit recording = 1'b0;
  int recorded_re[CHAINS][$];
  int recorded_im[CHAINS][$];

  // At 1 MHz the six STF tones at -12, -8, -4, 4, 8 and 12 of the 32-point FFT, which are the
  // tones -3 to 3 of one 8-sample period
  function automatic void stf_value(int n, output real re, output real im);
    int tones[12] = '{-6, -5, -4, -3, -2, -1, 1, 2, 3, 4, 5, 6};
    int signs[12] = '{1, -1, 1, -1, -1, 1, -1, -1, 1, 1, 1, 1};
    int tones_1mhz[6] = '{-3, -2, -1, 1, 2, 3};
    int signs_1mhz[6] = '{1, -1, 1, -1, -1, 1};
    int count;
    count = (lag == 8) ? 6 : 12;
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < count; k++) begin
      real phase;
      real sign;
      phase = TWO_PI * real'((lag == 8) ? tones_1mhz[k] : tones[k]) * real'(n % lag) / real'(lag);
      sign  = real'((lag == 8) ? signs_1mhz[k] : signs[k]);
      re += sign * ($cos(phase) - $sin(phase));
      im += sign * ($sin(phase) + $cos(phase));
    end
    re = re / $sqrt(2.0 * real'(count));
    im = im / $sqrt(2.0 * real'(count));
  endfunction

  // STF period and sample spacing of a width
  function automatic int lag_of(kd_bw_e bw);
    return (bw == BW_1MHZ) ? 8 : 16 << bw;
  endfunction

  function automatic int cycles_of(kd_bw_e bw);
    return (bw == BW_1MHZ) ? 32 : 16 >> bw;
  endfunction

  function automatic int clip12(real value);
    int rounded;
    rounded = (value >= 0.0) ? int'(value + 0.5) : -int'(-value + 0.5);
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  // Play samples through the RF gain model
  task automatic play(input int count);
    for (int n = 0; n < count; n++) begin
      @(posedge clk);
      samples.valid <= 1'b1;
      samples.index <= INDEX_W'(sample_index);
      for (int chain = 0; chain < CHAINS; chain++) begin
        real re;
        real im;
        real scale;
        int  code_re;
        int  code_im;
        re = $sqrt(0.5) * $pow(10.0, noise_db / 20.0) * real'($dist_normal(seed, 0, 1000)) / 1000.0;
        im = $sqrt(0.5) * $pow(10.0, noise_db / 20.0) * real'($dist_normal(seed, 0, 1000)) / 1000.0;
        if (tone_db > -100.0) begin
          re += $pow(10.0, tone_db / 20.0) * $cos(TWO_PI * 7.0 * real'(sample_index) / 64.0);
          im += $pow(10.0, tone_db / 20.0) * $sin(TWO_PI * 7.0 * real'(sample_index) / 64.0);
        end
        if (signal_on) begin
          real tone_re;
          real tone_im;
          stf_value(int'(sample_index), tone_re, tone_im);
          re += $pow(10.0, signal_db[chain] / 20.0) * tone_re;
          im += $pow(10.0, signal_db[chain] / 20.0) * tone_im;
        end
        scale = $pow(10.0, (real'(gain_delay[chain][RF_DELAY-1]) - 64.0) / 20.0);
        applied_gain[chain] = gain_delay[chain][RF_DELAY-1];
        if (spike_next) re += 4096.0 / scale;
        code_re = clip12(re * scale);
        code_im = clip12(im * scale);
        samples.re[chain] <= ADC_W'(code_re);
        samples.im[chain] <= ADC_W'(code_im);
        if (code_re == 2047 || code_re == -2048 || code_im == 2047 || code_im == -2048) begin
          clipped[chain]++;
        end
        adc_power_sum[chain] += real'(code_re * code_re + code_im * code_im);
        if (recording) begin
          recorded_re[chain].push_back(code_re);
          recorded_im[chain].push_back(code_im);
        end
      end
      adc_power_count++;
      spike_next = 1'b0;
      sample_index++;
      @(posedge clk);
      samples.valid <= 1'b0;
      repeat (cycles_per_sample - 2) @(posedge clk);
    end
  endtask

  function automatic real db(real value);
    return 10.0 * $log10(value);
  endfunction

  task automatic measure_start();
    for (int chain = 0; chain < CHAINS; chain++) adc_power_sum[chain] = 0.0;
    adc_power_count = 0;
  endtask

  // One run per channel width
  task automatic run_width(input kd_bw_e bw, input real step_db);
    int  step_cycle;
    int  settle_deadline;
    real level;
    int  expected_reports;
    lag = lag_of(bw);
    cycles_per_sample = cycles_of(bw);
    $display("tb_agc: width code %0d, step to %0.0f dB", bw, step_db);

    // Reset and listen to noise
    rst_n <= 1'b0;
    cfg.bw = bw;
    cfg.agc_enable = 1'b1;
    status.freeze <= 1'b0;
    status.data_phase <= 1'b0;
    signal_on = 1'b0;
    for (int chain = 0; chain < CHAINS; chain++) clipped[chain] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    agc_unit.enable <= 1'b1;
    play(12 * lag);
    check(status.noise_floor_db >= NOISE_DB - 2 && status.noise_floor_db <= NOISE_DB + 2, $sformatf(
          "noise floor %0d dB after 24 windows, expected %0.0f", status.noise_floor_db, NOISE_DB));
    play(68 * lag);
    check(status.settled, "settled on noise");
    check(!status.energy_busy, "energy detect idle on noise");
    check(status.noise_floor_db >= NOISE_DB - 2 && status.noise_floor_db <= NOISE_DB + 2, $sformatf(
          "noise floor %0d dB, expected %0.0f", status.noise_floor_db, NOISE_DB));

    // Step the level up at the start of an STF
    signal_db[0] = step_db;
    signal_db[1] = step_db - 6.0;
    signal_on = 1'b1;
    step_cycle = cycle;
    settle_deadline = step_cycle + 4 * lag * cycles_per_sample;
    play(4 * lag);
    measure_start();
    play(6 * lag);
    for (int chain = 0; chain < CHAINS; chain++) begin
      level = db(adc_power_sum[chain] / real'(adc_power_count));
      check(last_change_cycle[chain] + RF_DELAY <= settle_deadline, $sformatf(
            "chain %0d gain settled %0d cycles after the step, limit %0d",
            chain,
            last_change_cycle[chain] + RF_DELAY - step_cycle,
            settle_deadline - step_cycle
            ));
      check(
          level >= TARGET_DB - 3.0 && level <= TARGET_DB + 3.0, $sformatf(
          "chain %0d level %0.2f dB in the last six periods, target %0.0f", chain, level, TARGET_DB
          ));
    end
    check(status.settled, "settled flag after the step");
    check(status.energy_busy, "energy detect busy on the signal");

    // Freeze as at a detection
    status.freeze <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(status.rssi >= $rtoi(step_db) - 2 && status.rssi <= $rtoi(step_db) + 2, $sformatf(
          "RSSI %0d dB from the stronger chain, expected %0.0f", status.rssi, step_db));
    check(status.noise_floor_db >= NOISE_DB - 2 && status.noise_floor_db <= NOISE_DB + 2, $sformatf(
          "noise floor %0d dB at freeze, not raised by the STF", status.noise_floor_db));

    // Data phase: symbol powers, frozen gain despite a level change
    status.data_phase <= 1'b1;
    symbol_reports = 0;
    symbol_db_sum  = 0.0;
    signal_db[0]   = step_db - 10.0;
    signal_db[1]   = step_db - 16.0;
    play(8 * 5 * lag);
    repeat (4) @(posedge clk);
    status.data_phase <= 1'b0;
    check(symbol_reports == 8, $sformatf("%0d symbol power reports in eight symbols", symbol_reports
          ));
    if (symbol_reports > 0) begin
      level = symbol_db_sum / real'(symbol_reports);
      check(level >= step_db - 10.0 - 1.5 && level <= step_db - 10.0 + 1.5, $sformatf(
            "symbol power %0.1f dB, expected %0.0f", level, step_db - 10.0));
    end

    // Release and let the signal go
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    signal_off_cycle = cycle + 1;
    busy_fall_cycle = -1;
    busy_at_release = status.energy_busy;
    play(60 * lag);
    check(!status.energy_busy, "energy detect idle after the signal");
    if (busy_at_release) begin
      check(busy_fall_cycle >= 0 && busy_fall_cycle - signal_off_cycle <= ED_RELEASE_CYCLES,
            $sformatf(
            "energy detect fell %0d cycles after the signal, limit %0d",
            busy_fall_cycle - signal_off_cycle,
            ED_RELEASE_CYCLES
            ));
    end else begin
      $display("tb_agc:   energy detect already idle at the release, level below the threshold");
    end

    // Compare saturation counts
    for (int chain = 0; chain < CHAINS; chain++) begin
      check(status.saturation_count[chain] == 16'(clipped[chain]), $sformatf(
            "chain %0d saturation count %0d, bench %0d",
            chain,
            status.saturation_count[chain],
            clipped[chain]
            ));
    end
  endtask

  // End a burst at the fall of freeze, after it grew louder while frozen
  task automatic run_burst_end();
    logic [GAIN_W-1:0] listen_gain;
    logic [GAIN_W-1:0] burst_gain;
    int largest_rise;
    real level;
    $display("tb_agc: burst ending at the fall of freeze");
    repeat (2) @(posedge clk);
    rst_n <= 1'b0;
    cfg.bw = BW_2MHZ;
    cfg.agc_enable = 1'b1;
    lag = 16;
    cycles_per_sample = 16;
    status.freeze <= 1'b0;
    status.data_phase <= 1'b0;
    signal_on = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    play(80 * lag);
    listen_gain = status.gain[0];

    signal_db[0] = 60.0;
    signal_db[1] = 54.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    signal_db[0] = 66.0;
    signal_db[1] = 60.0;
    play(20 * lag);
    burst_gain = status.gain[0];

    // Drop freeze a few samples before the signal, as at a computed end
    status.freeze <= 1'b0;
    play(4);
    signal_on = 1'b0;

    // The index may return to the listen index held before the burst, but not far above it
    largest_rise = 0;
    for (int n = 0; n < 40 * 12; n++) begin
      play(1);
      if (int'(status.gain[0]) - int'(listen_gain) > largest_rise) begin
        largest_rise = int'(status.gain[0]) - int'(listen_gain);
      end
    end
    check(largest_rise <= 3, $sformatf(
          "index after the burst at most %0d dB above the listen index %0d, limit 3 dB",
          largest_rise,
          listen_gain
          ));

    measure_start();
    play(6 * lag);
    level = db(adc_power_sum[0] / real'(adc_power_count));
    check(level >= TARGET_DB - 23.0 && level <= TARGET_DB - 3.0, $sformatf(
          "noise at %0.1f dB after the burst, range %0.0f to %0.0f",
          level,
          TARGET_DB - 23.0,
          TARGET_DB - 3.0
          ));
  endtask

  // Listen again while the rest of a PPDU is on the air, as after a SIG failure
  task automatic run_early_listen();
    $display("tb_agc: noise floor after an early return to listen");
    repeat (2) @(posedge clk);
    rst_n <= 1'b0;
    cfg.bw = BW_2MHZ;
    cfg.agc_enable = 1'b1;
    lag = 16;
    cycles_per_sample = 16;
    status.freeze <= 1'b0;
    status.data_phase <= 1'b0;
    signal_on = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    play(80 * lag);

    // STF, preamble and SIG while frozen
    signal_db[0] = 50.0;
    signal_db[1] = 44.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    play(30 * lag);

    // The SIG fails and the data goes on for 32 symbols
    status.freeze <= 1'b0;
    play(32 * 5 * lag);
    signal_on = 1'b0;
    play(200);

    // Next detection
    status.freeze <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(status.noise_floor_db >= NOISE_DB - 2 && status.noise_floor_db <= NOISE_DB + 2, $sformatf(
          "noise floor %0d dB 200 samples after a PPDU left early, expected %0.0f",
          status.noise_floor_db,
          NOISE_DB
          ));
    status.freeze <= 1'b0;
  endtask

  // Reset the unit and listen at one width
  task automatic restart(input kd_bw_e bw, input real level_db);
    repeat (2) @(posedge clk);
    rst_n <= 1'b0;
    cfg.bw = bw;
    cfg.agc_enable = 1'b1;
    lag = lag_of(bw);
    cycles_per_sample = cycles_of(bw);
    noise_db = level_db;
    status.freeze <= 1'b0;
    status.data_phase <= 1'b0;
    signal_on = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Step the noise and time the floor until it lies within 1 dB of the new level
  task automatic run_floor_step(input kd_bw_e bw, input real from_db, input real to_db,
                                input real limit_ms);
    int  start_floor;
    int  expected;
    int  windows;
    int  followed;
    real followed_ms;
    $display("tb_agc: width code %0d, noise from %0.0f to %0.0f dB", bw, from_db, to_db);
    restart(bw, from_db);
    play(250 * lag / 2);
    start_floor = status.noise_floor_db;
    expected = start_floor + $rtoi(to_db - from_db);

    // Play one window at a time, 4 us at every width
    noise_db = to_db;
    windows = $rtoi(limit_ms * 250.0);
    followed = -1;
    for (int window = 0; window < windows; window++) begin
      play(lag / 2);
      if (followed < 0 && status.noise_floor_db >= expected - 1
          && status.noise_floor_db <= expected + 1) begin
        followed = window + 1;
      end
      if (window % 500 == 499) begin
        $display("tb_agc:   %0d windows, noise floor %0d dB", window + 1, status.noise_floor_db);
      end
    end
    followed_ms = real'(followed) / 250.0;
    if (followed >= 0) begin
      check(1'b1, $sformatf(
            "noise floor %0d dB reached %0d +/- 1 dB after %0.2f ms, limit %0.1f ms",
            start_floor,
            expected,
            followed_ms,
            limit_ms
            ));
    end else begin
      check(1'b0, $sformatf(
            "noise floor %0d dB never reached %0d +/- 1 dB within %0.1f ms",
            start_floor,
            expected,
            limit_ms
            ));
    end
    check(status.noise_floor_db >= expected - 1 && status.noise_floor_db <= expected + 1, $sformatf(
          "noise floor %0d dB at %0.1f ms, expected %0d", status.noise_floor_db, limit_ms, expected
          ));
    noise_db = NOISE_DB;
  endtask

  // Listen to noise for a long run and hold its level at the ADC below the creep bound
  task automatic run_creep(input int blocks);
    real level  [CHAINS];
    real lowest [CHAINS];
    real highest[CHAINS];
    $display("tb_agc: %0d ms of noise at 2 MHz", 10 * blocks);
    restart(BW_2MHZ, NOISE_DB);
    play(2000);
    for (int chain = 0; chain < CHAINS; chain++) begin
      lowest[chain]  = 1000.0;
      highest[chain] = -1000.0;
    end

    // Measure the level over every 10 ms
    for (int block = 0; block < blocks; block++) begin
      measure_start();
      play(20_000);
      for (int chain = 0; chain < CHAINS; chain++) begin
        level[chain] = db(adc_power_sum[chain] / real'(adc_power_count));
        if (level[chain] < lowest[chain]) lowest[chain] = level[chain];
        if (level[chain] > highest[chain]) highest[chain] = level[chain];
      end
      $display("tb_agc:   %0d ms, gain %0d %0d, noise at the ADC %0.2f %0.2f dB", 10 * block + 11,
               status.gain[0], status.gain[1], level[0], level[1]);
    end
    for (int chain = 0; chain < CHAINS; chain++) begin
      check(
          lowest[chain] >= TARGET_DB - CREEP_LOW_DB && highest[chain] <= TARGET_DB - CREEP_HIGH_DB,
          $sformatf(
          "chain %0d noise at the ADC %0.2f to %0.2f dB over 10 ms blocks, range %0.0f to %0.0f",
          chain,
          lowest[chain],
          highest[chain],
          TARGET_DB - CREEP_LOW_DB,
          TARGET_DB - CREEP_HIGH_DB
          ));
    end
  endtask

  // Evaluate the detector's two tests on the recorded codes at sample n of the record, both
  // chains summed: the normalized correlation over 9 L samples at lag L, and the rise of the
  // window power over the three blocks of L samples that end 10 blocks before the block of n
  function automatic void detector_tests(int n, int first_index, output real metric,
                                         output real rise_db);
    real corr_re = 0.0;
    real corr_im = 0.0;
    real power = 0.0;
    real early = 0.0;
    int  block_start;
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int k = n - 9 * lag + 1; k <= n; k++) begin
        real a_re = real'(recorded_re[chain][k]);
        real a_im = real'(recorded_im[chain][k]);
        real b_re = real'(recorded_re[chain][k-lag]);
        real b_im = real'(recorded_im[chain][k-lag]);
        corr_re += a_re * b_re + a_im * b_im;
        corr_im += a_im * b_re - a_re * b_im;
        power += a_re * a_re + a_im * a_im;
      end
      block_start = ((n + first_index) / lag) * lag - first_index;
      for (int k = block_start - 13 * lag; k < block_start - 10 * lag; k++) begin
        early += real'(recorded_re[chain][k] * recorded_re[chain][k]
                       + recorded_im[chain][k] * recorded_im[chain][k]);
      end
    end
    metric  = $sqrt(corr_re * corr_re + corr_im * corr_im) / power;
    rise_db = db(power) - db(early) - db(3.0);
  endfunction

  // A constant tone on a pilot tone over noise, a PPDU frozen at a lower index, and noise and
  // tone again after it. The loop must not raise the gain in a way that the detector reads as a
  // power rise while the tone passes its correlation test, and an STF at SIFS must pass both.
  task automatic run_tone_after_ppdu();
    int  end_at;
    int  stf_at;
    int  first_index;
    int  false_samples;
    real worst_rise;
    real metric;
    real rise;
    $display("tb_agc: tone on a pilot tone, a PPDU, then tone and noise again");
    restart(BW_2MHZ, 12.0);
    tone_db = 15.0;
    play(2000);
    $display("tb_agc:   listen index %0d %0d", status.gain[0], status.gain[1]);

    // PPDU at 50 dB, detected at the end of its STF, with a data phase
    signal_db[0] = 50.0;
    signal_db[1] = 50.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    play(20 * lag);
    status.data_phase <= 1'b1;
    play(100 * lag - 14 * lag);
    for (int chain = 0; chain < CHAINS; chain++) begin
      recorded_re[chain].delete();
      recorded_im[chain].delete();
    end
    first_index = int'(sample_index);
    recording   = 1'b1;
    play(14 * lag);
    $display("tb_agc:   frozen index %0d %0d", status.gain[0], status.gain[1]);

    // The computed end: freeze and the data phase fall with the last sample
    end_at = int'(sample_index) - first_index;
    status.data_phase <= 1'b0;
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    play(320);

    // Response STF at SIFS (160 us), 45 dB
    stf_at = int'(sample_index) - first_index;
    signal_db[0] = 45.0;
    signal_db[1] = 45.0;
    signal_on = 1'b1;
    play(10 * lag);
    signal_on = 1'b0;
    recording = 1'b0;
    $display("tb_agc:   index %0d %0d after the response STF", status.gain[0], status.gain[1]);

    // No sample between the end and the response passes both tests
    false_samples = 0;
    worst_rise = -100.0;
    for (int n = end_at + 9 * lag; n < stf_at; n++) begin
      detector_tests(n, first_index, metric, rise);
      if (metric >= 0.5 && rise > worst_rise) worst_rise = rise;
      if (metric >= 0.5 && rise >= 3.0) false_samples++;
    end
    check(false_samples == 0, $sformatf(
          "%0d samples after the PPDU pass the correlation test with a rise of 3 dB, largest rise %0.2f dB",
          false_samples,
          worst_rise
          ));
    detector_tests(stf_at + 10 * lag - 1, first_index, metric, rise);
    check(metric >= 0.5 && rise >= 3.0, $sformatf(
          "response STF at SIFS: metric %0.2f, rise %0.2f dB, required 0.5 and 3 dB", metric, rise
          ));
    tone_db = -100.0;
  endtask

  // Start the loop while a strong signal is on the air, then a PPDU 100 us after its end
  task automatic run_floor_seed(input kd_bw_e bw);
    $display("tb_agc: width code %0d, loop started during a signal 55 dB over the noise", bw);
    restart(bw, 12.0);
    signal_db[0] = 67.0;
    signal_db[1] = 67.0;
    signal_on = 1'b1;
    play(500 * lag / 2);
    signal_on = 1'b0;
    play(100 * lag / 8);

    // Next PPDU, 43 dB over the noise, detected at the end of its STF
    signal_db[0] = 55.0;
    signal_db[1] = 55.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(status.noise_floor_db >= 10 && status.noise_floor_db <= 14, $sformatf(
          "noise floor %0d dB at the next detection 100 us after the signal, noise 12 dB",
          status.noise_floor_db
          ));
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    noise_db  = NOISE_DB;
  endtask

  // A PPDU 61 dB over the noise 100 us after the start, then 50 us after its end the STF of a
  // PPDU 15 dB over the noise. At the strong PPDU's index the noise lies below the ADC's LSB.
  // The floor at the second STF's detection must still lie on the noise.
  task automatic run_floor_after_strong(input kd_bw_e bw);
    real floor_before;
    real floor_after;
    $display("tb_agc: width code %0d, floor after a PPDU 61 dB over the noise", bw);
    restart(bw, 15.0);
    play(100 * lag / 8);
    floor_before = real'(u_agc.floor_reported) / 256.0;
    signal_db[0] = 76.0;
    signal_db[1] = 76.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    play(20 * lag);
    status.data_phase <= 1'b1;
    play(60 * lag);
    status.data_phase <= 1'b0;
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    play(50 * lag / 8);
    signal_db[0] = 30.0;
    signal_db[1] = 30.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    floor_after = real'(u_agc.floor_reported) / 256.0;
    check(
        floor_after - floor_before <= 1.0 && status.noise_floor_db >= 14
          && status.noise_floor_db <= 16,
        $sformatf(
        "noise floor %0.2f dB before the PPDU and %0.2f dB at the next detection, noise 15 dB",
        floor_before,
        floor_after
        ));
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    noise_db  = NOISE_DB;
  endtask

  // A weak STF 200 us after the start: its windows must not raise the floor
  task automatic run_floor_early_stf(input kd_bw_e bw);
    real floor_before;
    real floor_after;
    $display("tb_agc: width code %0d, STF 4 dB over the noise 200 us after the start", bw);
    restart(bw, 15.0);
    play(200 * lag / 8);
    floor_before = real'(u_agc.floor_reported) / 256.0;
    signal_db[0] = 19.0;
    signal_db[1] = signal_db[0];
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    floor_after = real'(u_agc.floor_reported) / 256.0;
    check(
        floor_after - floor_before <= 0.5 && status.noise_floor_db >= 14 && status.noise_floor_db <= 16,
        $sformatf(
        "noise floor %0.2f dB before the STF and %0.2f dB at the detection, noise 15 dB",
        floor_before,
        floor_after
        ));
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    noise_db  = NOISE_DB;
  endtask

  // Stop the unit with energy detect busy and start it again, as CTRL.RX_EN does
  task automatic run_energy_off();
    int busy_after_enable;
    int busy_cycle;
    $display("tb_agc: energy detect while the unit is disabled");
    restart(BW_2MHZ, NOISE_DB);
    play(80 * lag);
    signal_db[0] = 60.0;
    signal_db[1] = 54.0;
    signal_on = 1'b1;
    play(20 * lag);
    check(status.energy_busy, "energy detect busy on a 60 dB signal");

    // Disable with the signal still on
    busy_while_off = 0;
    agc_unit.enable <= 1'b0;
    play(1);
    check(!status.energy_busy, "energy detect low one sample after the unit is disabled");
    play(40 * lag);
    check(busy_while_off == 0, $sformatf(
          "%0d cycles of energy detect while disabled with the signal on", busy_while_off));

    // Enable on noise alone, no stale report allowed
    signal_on = 1'b0;
    busy_after_enable = 0;
    agc_unit.enable <= 1'b1;
    for (int n = 0; n < 20 * lag; n++) begin
      play(1);
      if (status.energy_busy) busy_after_enable++;
    end
    check(busy_after_enable == 0, $sformatf(
          "energy detect busy at %0d samples after enabling on noise, expected none",
          busy_after_enable
          ));

    // Disable and enable again with the signal on
    signal_on = 1'b1;
    play(20 * lag);
    agc_unit.enable <= 1'b0;
    play(10 * lag);
    agc_unit.enable <= 1'b1;
    busy_cycle = -1;
    for (int n = 0; n < 2 * lag; n++) begin
      play(1);
      if (status.energy_busy && busy_cycle < 0) busy_cycle = (n + 1) * cycles_per_sample;
    end
    check(busy_cycle >= 0 && busy_cycle <= ED_RELEASE_CYCLES, $sformatf(
          "energy detect busy %0d cycles after enabling on the signal, limit %0d",
          busy_cycle,
          ED_RELEASE_CYCLES
          ));
    check(busy_while_off == 0, $sformatf(
          "%0d cycles of energy detect while disabled", busy_while_off));
    signal_on = 1'b0;
  endtask

  // Start the loop on noise at one level and play a weak STF at the detection bound
  task automatic run_start(input kd_bw_e bw, input real level_db, input bit from_manual,
                           input logic [GAIN_W-1:0] manual_gain);
    int  band_bound;
    int  stf_bound;
    int  lead;
    int  block;
    real level;
    real early  [CHAINS];
    real rise   [CHAINS];
    restart(bw, level_db);
    case (bw)
      BW_1MHZ: begin
        band_bound = 76;
        stf_bound  = 140;
      end
      BW_2MHZ: begin
        band_bound = 136;
        stf_bound  = 200;
      end
      BW_4MHZ: begin
        band_bound = 264;
        stf_bound  = 400;
      end
      default: begin
        band_bound = 528;
        stf_bound  = 800;
      end
    endcase
    if (from_manual) begin
      cfg.agc_enable  = 1'b0;
      cfg.manual_gain = manual_gain;
      play(lag * 3 + 5);
      cfg.agc_enable = 1'b1;
    end

    // Noise level at the ADC from the index at the bound
    play(band_bound);
    for (int chain = 0; chain < CHAINS; chain++) begin
      level = level_db + real'(status.gain[chain]) - 64.0;
      check(level >= TARGET_DB - 23.0 && level <= TARGET_DB - 13.0, $sformatf(
            "width code %0d, noise %0.0f dB%s, chain %0d at %0.0f dB after %0d samples, band %0.0f to %0.0f",
            bw,
            level_db,
            from_manual ? $sformatf(
                " from manual index %0d", manual_gain
            ) : "",
            chain,
            level,
            band_bound,
            TARGET_DB - 23.0,
            TARGET_DB - 13.0
            ));
    end

    // STF 4 dB over the noise from the second bound, power rise as the detector sees it. Its
    // blocks are one period long, two at 1 MHz, and its window spans all periods but the first.
    block = (bw == BW_1MHZ) ? 2 * lag : lag;
    lead  = stf_bound - band_bound - 4 * block;
    if (lead > 0) play(lead);
    measure_start();
    play(3 * block);
    for (int chain = 0; chain < CHAINS; chain++)
      early[chain] = db(adc_power_sum[chain] / real'(adc_power_count));
    play(block);
    signal_db[0] = level_db + 4.0;
    signal_db[1] = level_db + 4.0;
    signal_on = 1'b1;
    play(lag);
    measure_start();
    play(((bw == BW_1MHZ) ? 19 : 9) * lag);
    signal_on = 1'b0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      rise[chain] = db(adc_power_sum[chain] / real'(adc_power_count)) - early[chain];
      check(rise[chain] >= 3.0, $sformatf(
            "chain %0d STF 4 dB over the noise rises by %0.2f dB at the ADC, at least 3",
            chain,
            rise[chain]
            ));
    end
    noise_db = NOISE_DB;
    cfg.manual_gain = 7'd64;
  endtask

  // Flush the unit while the loop acquires an STF
  task automatic run_flush();
    real level;
    $display("tb_agc: flush during acquisition");
    restart(BW_2MHZ, NOISE_DB);
    play(80 * lag);
    signal_db[0] = 70.0;
    signal_db[1] = 64.0;
    signal_on = 1'b1;
    play(2 * lag);
    @(posedge clk);
    agc_unit.flush <= 1'b1;
    @(posedge clk);
    agc_unit.flush <= 1'b0;
    @(posedge clk);
    check(!status.settled, "settled cleared by the flush");
    play(8 * lag);
    measure_start();
    play(6 * lag);
    for (int chain = 0; chain < CHAINS; chain++) begin
      level = db(adc_power_sum[chain] / real'(adc_power_count));
      check(level >= TARGET_DB - 3.0 && level <= TARGET_DB + 3.0, $sformatf(
            "chain %0d level %0.2f dB after a flush during acquisition, target %0.0f",
            chain,
            level,
            TARGET_DB
            ));
    end
    signal_on = 1'b0;
  endtask

  // Play one clipped sample and look for a step of -6 dB on chain 0 within the next window
  task automatic play_spike(output bit seen);
    logic [GAIN_W-1:0] last_gain;
    seen = 1'b0;
    last_gain = status.gain[0];
    spike_next = 1'b1;
    for (int n = 0; n < 16; n++) begin
      play(1);
      if (status.gain[0] != last_gain) begin
        if (int'(status.gain[0]) - int'(last_gain) == -6) seen = 1'b1;
        last_gain = status.gain[0];
      end
    end
  endtask

  // Clip one sample of a window below the target, in the start and in listen. A clipped window
  // lies below the target only when the target is high, so the case raises it.
  task automatic run_spike();
    bit seen;
    $display("tb_agc: one clipped sample in a window below the target");
    restart(BW_2MHZ, -30.0);
    cfg.agc_target_db = 7'd100;
    play(16 + 3);
    play_spike(seen);
    check(seen, "clip step of 6 dB on a spike in the first start window");
    play(80 * lag);
    play_spike(seen);
    check(seen, "clip step of 6 dB on a spike in listen");
    cfg.agc_target_db = 7'($rtoi(TARGET_DB));
    noise_db = NOISE_DB;
  endtask

  // Drive the reports to their limits
  task automatic run_report_limits();
    $display("tb_agc: report limits");

    // No window yet, so the RSSI reads its lowest value
    restart(BW_2MHZ, NOISE_DB);
    status.freeze <= 1'b1;
    repeat (3) @(posedge clk);
    check(status.rssi == -8'sd128, $sformatf(
          "RSSI %0d dB before the first window, expected -128", status.rssi));
    status.freeze <= 1'b0;

    // A signal beyond the gain range reads the highest value
    signal_db[0] = 130.0;
    signal_db[1] = 130.0;
    signal_on = 1'b1;
    play(40 * lag);
    check(status.gain[0] == 7'd0, $sformatf("index %0d at 130 dB, expected 0", status.gain[0]));
    status.freeze <= 1'b1;
    repeat (3) @(posedge clk);
    check(status.rssi == 8'sd127, $sformatf("RSSI %0d dB at 130 dB, expected 127", status.rssi));
    status.freeze <= 1'b0;
    signal_on = 1'b0;

    // Noise below 0 dB at the antenna
    restart(BW_2MHZ, -30.0);
    play(400 * lag);
    check(status.gain[0] == 7'd127, $sformatf("index %0d at -30 dB, expected 127", status.gain[0]));
    check(status.noise_floor_db == 0, $sformatf(
          "noise floor %0d dB at -30 dB, expected 0", status.noise_floor_db));
    status.freeze <= 1'b1;
    status.data_phase <= 1'b1;
    symbol_reports = 0;
    symbol_db_sum  = 0.0;
    play(4 * 5 * lag);
    check(symbol_reports == 4 && status.symbol_power_db == 0, $sformatf(
          "%0d symbol reports, last %0d dB at -30 dB, expected 4 at 0 dB",
          symbol_reports,
          status.symbol_power_db
          ));
    status.data_phase <= 1'b0;
    status.freeze <= 1'b0;

    // Chain 1 the stronger one in the data phase
    restart(BW_2MHZ, NOISE_DB);
    play(80 * lag);
    signal_db[0] = 40.0;
    signal_db[1] = 50.0;
    signal_on = 1'b1;
    play(10 * lag);
    status.freeze <= 1'b1;
    status.data_phase <= 1'b1;
    symbol_reports = 0;
    symbol_db_sum  = 0.0;
    play(4 * 5 * lag);
    check(symbol_reports == 4 && symbol_db_sum / 4.0 >= 48.5 && symbol_db_sum / 4.0 <= 51.5,
          $sformatf(
          "symbol power %0.1f dB with chain 1 at 50 dB and chain 0 at 40 dB", symbol_db_sum / 4.0));
    status.data_phase <= 1'b0;
    status.freeze <= 1'b0;
    signal_on = 1'b0;
    noise_db  = NOISE_DB;
  endtask

  // A 1 MHz MCS 10 STF 3 dB above the fields that follow
  task automatic run_boost();
    int  step_cycle;
    int  clipped_before;
    real level;
    $display("tb_agc: 1 MHz STF boosted by 3 dB");
    restart(BW_1MHZ, NOISE_DB);
    play(80 * lag);
    signal_db[0] = 65.0;
    signal_db[1] = 59.0;
    signal_on = 1'b1;
    step_cycle = cycle;
    play(4 * lag);
    measure_start();
    play(6 * lag);
    for (int chain = 0; chain < CHAINS; chain++) begin
      level = db(adc_power_sum[chain] / real'(adc_power_count));
      check(last_change_cycle[chain] + RF_DELAY <= step_cycle + 4 * lag * cycles_per_sample,
            $sformatf(
            "chain %0d gain settled %0d cycles into the STF, limit 32 us (%0d cycles)",
            chain,
            last_change_cycle[chain] + RF_DELAY - step_cycle,
            4 * lag * cycles_per_sample
            ));
      check(level >= TARGET_DB - 3.0 && level <= TARGET_DB + 3.0, $sformatf(
            "chain %0d level %0.2f dB in STF periods 5 to 10, target %0.0f", chain, level, TARGET_DB
            ));
    end

    // Detection at the end of the 20 periods, then the other fields 3 dB lower
    play(10 * lag);
    status.freeze <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(status.rssi >= 63 && status.rssi <= 67, $sformatf(
          "RSSI %0d dB from the boosted STF, expected 65", status.rssi));
    signal_db[0]   = 62.0;
    signal_db[1]   = 56.0;
    clipped_before = clipped[0] + clipped[1];
    status.data_phase <= 1'b1;
    symbol_reports = 0;
    symbol_db_sum  = 0.0;
    play(8 * 5 * lag);
    repeat (4) @(posedge clk);
    status.data_phase <= 1'b0;
    status.freeze <= 1'b0;
    check(symbol_reports == 8 && symbol_db_sum / 8.0 >= 60.5 && symbol_db_sum / 8.0 <= 63.5,
          $sformatf(
          "%0d symbol reports at %0.1f dB after the boosted STF, expected 8 at 62 dB",
          symbol_reports,
          symbol_db_sum / 8.0
          ));
    check(clipped[0] + clipped[1] == clipped_before, $sformatf(
          "%0d clipped samples in the fields after the boosted STF",
          clipped[0] + clipped[1] - clipped_before
          ));
    signal_on = 1'b0;
  endtask

  // Hold a steady level 1 dB from the threshold on either side
  task automatic run_energy_level(input real level_db);
    int low_samples;
    int high_samples;
    $display("tb_agc: energy detect at %0.1f dB, manual gain", level_db);
    repeat (2) @(posedge clk);
    cfg.bw = BW_2MHZ;
    cfg.agc_enable = 1'b0;
    cfg.manual_gain = 7'd64;
    lag = 16;
    cycles_per_sample = 16;
    signal_db[0] = level_db;
    signal_db[1] = level_db - 6.0;
    signal_on = 1'b1;
    play(4 * lag);

    cfg.ed_threshold_db = 7'($rtoi(level_db) - 1);
    low_samples = 0;
    for (int block = 0; block < 40; block++) begin
      play(lag / 4);
      if (!status.energy_busy) low_samples++;
    end
    check(low_samples == 0, $sformatf(
          "energy detect busy at every update, threshold %0d dB, %0d updates idle",
          cfg.ed_threshold_db,
          low_samples
          ));

    cfg.ed_threshold_db = 7'($rtoi(level_db) + 1);
    high_samples = 0;
    for (int block = 0; block < 40; block++) begin
      play(lag / 4);
      if (status.energy_busy) high_samples++;
    end
    check(high_samples == 0, $sformatf(
          "energy detect idle at every update, threshold %0d dB, %0d updates busy",
          cfg.ed_threshold_db,
          high_samples
          ));

    signal_on = 1'b0;
    cfg.ed_threshold_db = 7'd40;
    cfg.agc_enable = 1'b1;
  endtask

  // End the data phase in the cycle after a symbol's last sample
  task automatic run_data_end();
    $display("tb_agc: data phase ending right after a symbol");
    status.freeze <= 1'b1;
    status.data_phase <= 1'b1;
    symbol_reports = 0;
    stray_reports  = 0;
    play(5 * lag - 1);
    @(posedge clk);
    samples.valid <= 1'b1;
    samples.index <= INDEX_W'(sample_index);
    sample_index++;
    @(posedge clk);
    samples.valid <= 1'b0;
    status.data_phase <= 1'b0;
    repeat (8) @(posedge clk);
    status.freeze <= 1'b0;
    check(stray_reports == 0, $sformatf(
          "%0d symbol reports after the data phase ended", stray_reports));
  endtask

  // Play the burst file through the RF model and log codes and gain indices
  task automatic run_bursts();
    int in_file;
    int out_file;
    int count;
    int frozen;
    int phase;
    real re;
    real im;
    string path;
    lag = 16;
    cycles_per_sample = 16;
    path = {build_dir, "/agc_bursts.txt"};
    in_file = $fopen(path, "r");
    if (in_file == 0) begin
      check(1'b0, {"open ", path});
      return;
    end
    out_file = $fopen({build_dir, "/agc_codes.txt"}, "w");
    void'($fscanf(in_file, "%d", count));
    $display("tb_agc: %0d samples of OFDM bursts from %s", count, path);

    rst_n <= 1'b0;
    cfg.bw = BW_2MHZ;
    cfg.agc_enable = 1'b1;
    status.freeze <= 1'b0;
    status.data_phase <= 1'b0;
    stray_reports = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    agc_unit.enable <= 1'b1;

    for (int n = 0; n < count; n++) begin
      void'($fscanf(in_file, "%f %f %d %d", re, im, frozen, phase));
      @(posedge clk);
      status.freeze <= frozen != 0;
      status.data_phase <= phase != 0;
      samples.valid <= 1'b1;
      samples.index <= INDEX_W'(sample_index);
      for (int chain = 0; chain < CHAINS; chain++) begin
        real scale;
        scale = $pow(10.0, (real'(gain_delay[chain][RF_DELAY-1]) - 64.0) / 20.0);
        applied_gain[chain] = gain_delay[chain][RF_DELAY-1];
        samples.re[chain] <= ADC_W'(clip12(re * scale));
        samples.im[chain] <= ADC_W'(clip12(im * scale));
        if (chain == 0) begin
          $fwrite(out_file, "%0d %0d %0d\n", clip12(re * scale), clip12(im * scale),
                  status.gain[0]);
        end
      end
      sample_index++;
      if (n % 4000 == 3999) $display("tb_agc:   %0d samples played", n + 1);
      @(posedge clk);
      samples.valid <= 1'b0;
      repeat (cycles_per_sample - 2) @(posedge clk);
    end
    $fclose(in_file);
    $fclose(out_file);
    status.freeze <= 1'b0;
    status.data_phase <= 1'b0;
    check(stray_reports == 0, $sformatf("%0d symbol reports outside the data phase", stray_reports
          ));
    check(status.gain[0] == status.gain[1], "equal chains at equal gain");
    $display("tb_agc:   codes written, check.py judges settling and detectability");
  endtask

  initial begin
    void'($value$plusargs("build=%s", build_dir));
    void'($value$plusargs("creep_blocks=%d", creep_blocks));
    cfg = '0;
    cfg.agc_target_db = 7'($rtoi(TARGET_DB));
    cfg.ed_threshold_db = 7'd40;
    cfg.manual_gain = 7'd64;
    agc_unit.enable = 1'b0;
    agc_unit.flush = 1'b0;
    agc_unit.tag = '0;
    status.freeze = 1'b0;
    status.data_phase = 1'b0;
    samples.valid = 1'b0;
    samples.index = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      samples.re[chain] = '0;
      samples.im[chain] = '0;
      last_change_cycle[chain] = 0;
      previous_gain[chain] = '0;
    end

    run_width(BW_2MHZ, 60.0);
    run_width(BW_4MHZ, 55.0);
    run_width(BW_8MHZ, 75.0);
    run_width(BW_2MHZ, 90.0);
    run_width(BW_1MHZ, 60.0);
    run_width(BW_1MHZ, 85.0);
    run_data_end();
    run_burst_end();

    begin_case("early_listen");
    run_early_listen();
    end_case();

    begin_case("tone_after_ppdu");
    run_tone_after_ppdu();
    end_case();

    begin_case("floor_seed");
    run_floor_seed(BW_2MHZ);
    run_floor_seed(BW_8MHZ);
    end_case();

    begin_case("floor_after_strong");
    run_floor_after_strong(BW_1MHZ);
    run_floor_after_strong(BW_2MHZ);
    run_floor_after_strong(BW_4MHZ);
    end_case();

    begin_case("floor_early_stf");
    run_floor_early_stf(BW_2MHZ);
    run_floor_early_stf(BW_4MHZ);
    end_case();

    begin_case("floor_rise");
    run_floor_step(BW_1MHZ, 20.0, 30.0, 12.0);
    run_floor_step(BW_2MHZ, 20.0, 30.0, 12.0);
    run_floor_step(BW_4MHZ, 20.0, 30.0, 12.0);
    run_floor_step(BW_8MHZ, 20.0, 30.0, 12.0);
    end_case();

    begin_case("creep");
    run_creep(creep_blocks);
    end_case();

    begin_case("floor_fall");
    run_floor_step(BW_1MHZ, 30.0, 20.0, 1.0);
    run_floor_step(BW_2MHZ, 30.0, 20.0, 1.0);
    run_floor_step(BW_4MHZ, 30.0, 20.0, 1.0);
    run_floor_step(BW_8MHZ, 30.0, 20.0, 1.0);
    end_case();
    run_energy_level(45.0);

    begin_case("energy_off");
    run_energy_off();
    end_case();

    begin_case("flush");
    run_flush();
    end_case();

    begin_case("spike");
    run_spike();
    end_case();

    begin_case("report_limits");
    run_report_limits();
    end_case();

    begin_case("start_reset");
    foreach (widths[width]) begin
      foreach (start_levels[level]) run_start(widths[width], start_levels[level], 1'b0, 7'd64);
    end
    end_case();

    begin_case("start_manual");
    foreach (widths[width]) begin
      run_start(widths[width], 50.0, 1'b1, 7'd64);
      run_start(widths[width], 0.0, 1'b1, 7'd10);
      run_start(widths[width], 95.0, 1'b1, 7'd110);
    end
    end_case();

    begin_case("boost_1mhz");
    run_boost();
    end_case();

    run_bursts();

    // Manual gain
    $display("tb_agc: manual gain");
    cfg.agc_enable  = 1'b0;
    cfg.manual_gain = 7'd70;
    play(4);
    for (int chain = 0; chain < CHAINS; chain++) begin
      check(status.gain[chain] == 7'd70, $sformatf("chain %0d at the manual gain", chain));
    end

    // Reset in mid-traffic, then the first sample right after it
    $display("tb_agc: reset in mid-traffic");
    cfg.agc_enable = 1'b1;
    signal_on = 1'b1;
    fork
      play(40);
      begin
        repeat (100) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        check(status.gain[0] == 7'd64 && status.gain[1] == 7'd64, "gain back to 64 after reset");
        check(status.saturation_count[0] == 0, "saturation count cleared by reset");
      end
    join

    begin_case("sample_gain_range");
    check(gain_range_samples > 0 && gain_range_misses == 0, $sformatf(
          "%0d chain samples, %0d outside the reported index range",
          gain_range_samples,
          gain_range_misses
          ));
    end_case();

    $display("tb_agc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_agc: failures");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > 20_000_000 + 640_000 * creep_blocks) $fatal(1, "tb_agc: watchdog expired");
  end

endmodule
