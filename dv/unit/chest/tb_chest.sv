// Channel estimator bench

module tb_chest_harness
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter string CASE_NAME = "w1_mrc"
) (
    input  logic  clk,
    input  logic  rst_n,
    input  string build_dir,
    input  logic  go,
    output logic  finished,
    output int    errors
);

  localparam int unsigned SYMBOL_GAP = 600;
  localparam int unsigned OFFSET_WAIT = 2000;
  localparam int unsigned TAG = 5;

  kd_unit_if chest_unit ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_sig_if sig_result ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();
  kd_sto_if timing_offset ();
  kd_event_if width_event ();
  kd_cfg_t cfg;

  int config_chains;
  int expected_offset;
  int foreign;
  int tone_count;
  int fft_size;
  int offset_seen;
  int events_seen;
  int offset_tolerance;
  int smoothing;
  int offset_cycle;
  int offset_value;
  int last_tone_cycle;
  int cycle;

  // Weight reads of the SIG1 tones and of the dump
  logic sig_read;
  logic [BIN_W-1:0] sig_bin;
  logic sig_reads_done;
  logic dump_read;
  logic [BIN_W-1:0] dump_bin;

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
      .width_event(width_event)
  );

  // Tie off the context
  initial begin
    cfg = '0;
    chest_unit.enable = 1'b1;
    chest_unit.flush = 1'b0;
    chest_unit.tag = TAG_W'(TAG);
    sig_result.done = 1'b0;
    sig_result.crc_ok = 1'b0;
    sig_result.supported = 1'b0;
    sig_result.id_match = 1'b0;
    sig_result.end_valid = 1'b0;
    sig_result.end_index = '0;
    sig_result.data_start = '0;
    sig_result.fields = '0;
    sig_result.ctx = '0;
    sig_read = 1'b0;
    sig_bin = '0;
    dump_read = 1'b0;
    dump_bin = '0;
    tones.valid = 1'b0;
    tones.first = 1'b0;
    tones.last = 1'b0;
    tones.bin = '0;
    tones.size_log2 = '0;
    tones.exponent = '0;
    tones.tag = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      tones.re[chain] = '0;
      tones.im[chain] = '0;
    end
  end

  assign weights.read_enable = sig_read || dump_read;
  assign weights.read_bin = sig_read ? sig_bin : dump_bin;

  // Count cycles and watch the outputs
  initial cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && timing_offset.valid) begin
      offset_seen++;
      offset_cycle = cycle;
      offset_value = int'(timing_offset.offset);
      $display("tb_chest: %s: timing offset %0d", CASE_NAME, timing_offset.offset);
      if (!foreign && (int'(timing_offset.offset) > expected_offset + offset_tolerance ||
                       int'(timing_offset.offset) < expected_offset - offset_tolerance)) begin
        $display("tb_chest: %s: FAIL timing offset %0d, expected %0d", CASE_NAME,
                 timing_offset.offset, expected_offset);
        errors++;
      end
      if (timing_offset.tag != TAG_W'(TAG)) begin
        $display("tb_chest: %s: FAIL timing offset tag %0d", CASE_NAME, timing_offset.tag);
        errors++;
      end
    end
    if (rst_n && width_event.valid) begin
      events_seen++;
      $display("tb_chest: %s: width event %s, tag %0d", CASE_NAME, width_event.event_code.name(),
               width_event.tag);
      if (width_event.event_code != EV_UNSUPPORTED || width_event.tag != TAG_W'(TAG)) begin
        $display("tb_chest: %s: FAIL width event fields", CASE_NAME);
        errors++;
      end
    end
  end

  // Read the weights for SIG1 as the equalizer would at the earliest. The synchronizer may start
  // the SIG1 burst in the cycle after the offset, when its samples are already in the ring, and
  // its tones leave the FFT 5 cycles after the burst's last sample, in bit-reversed order.
  initial begin
    logic [BIN_W-1:0] position;
    int log2;
    int ready_misses;
    sig_reads_done = 1'b0;
    wait (go);
    wait (rst_n && timing_offset.valid);
    if (fft_size == 32) begin
      sig_reads_done = 1'b1;
    end else begin
      log2 = $clog2(fft_size);
      repeat (fft_size + 5) @(posedge clk);
      ready_misses = 0;
      for (int tone = 0; tone < fft_size; tone++) begin
        for (int bit_index = 0; bit_index < BIN_W; bit_index++) begin
          position[bit_index] = (bit_index < log2) ? 1'(tone >> (log2 - 1 - bit_index)) : 1'b0;
        end
        // Leave out a read that the estimate is not ready for, so that the checker lets the
        // other cases finish, and count it here
        if (!weights.estimate_ready) begin
          ready_misses++;
          sig_read <= 1'b0;
        end else begin
          sig_read <= 1'b1;
          sig_bin  <= position;
        end
        @(posedge clk);
        #1;
        if (tone >= 1 && ready_misses == 0 && !weights.read_valid) begin
          $display("tb_chest: %s: FAIL no read data for SIG1 tone %0d", CASE_NAME, tone - 1);
          errors++;
        end
      end
      sig_read <= 1'b0;
      @(posedge clk);
      #1;
      if (ready_misses == 0 && !weights.read_valid) begin
        $display("tb_chest: %s: FAIL no read data for the last SIG1 tone", CASE_NAME);
        errors++;
      end
      if (ready_misses != 0) begin
        $display("tb_chest: %s: FAIL %0d SIG1 tones before the estimate was ready", CASE_NAME,
                 ready_misses);
        errors++;
      end
      repeat (2) @(posedge clk);
      sig_reads_done = 1'b1;
    end
  end

  // Play one symbol of the tone file
  task automatic play_symbol(input int handle);
    int fields[11];
    int count;
    for (int tone = 0; tone < fft_size; tone++) begin
      count = $fscanf(handle, "%d %d %d %d %d %d %d %d %d %d %d", fields[0], fields[1], fields[2],
                      fields[3], fields[4], fields[5], fields[6], fields[7], fields[8], fields[9],
                      fields[10]);
      tones.valid <= 1'b1;
      tones.tag.sym <= kd_sym_e'(fields[0]);
      tones.tag.data_index <= '0;
      tones.tag.tag <= TAG_W'(TAG);
      tones.bin <= BIN_W'(fields[2]);
      tones.first <= 1'(fields[3]);
      tones.last <= 1'(fields[4]);
      tones.exponent <= EXP_W'(fields[5]);
      tones.size_log2 <= 4'(fields[6]);
      for (int chain = 0; chain < CHAINS; chain++) begin
        tones.re[chain] <= TONE_W'(fields[7+2*chain]);
        tones.im[chain] <= TONE_W'(fields[8+2*chain]);
      end
      @(posedge clk);
    end
    last_tone_cycle = cycle;
    tones.valid <= 1'b0;
    repeat (SYMBOL_GAP) @(posedge clk);
  endtask

  // Read every bin of the weights memory
  task automatic dump_weights();
    int handle;
    handle = $fopen({build_dir, "/", CASE_NAME, ".weights"}, "w");
    $fdisplay(handle, "%0d %0d", weights.estimate_exponent, offset_value);
    for (int bin = 0; bin < fft_size; bin++) begin
      dump_read <= 1'b1;
      dump_bin  <= BIN_W'(bin);
      @(posedge clk);
      dump_read <= 1'b0;
      @(posedge clk);
      @(negedge clk);
      if (!weights.read_valid) begin
        $display("tb_chest: %s: FAIL no read data for bin %0d", CASE_NAME, bin);
        errors++;
      end
      $fdisplay(handle, "%0d %0d %0d %0d %0d %0d %0d", bin, weights.weight_re[0],
                weights.weight_im[0], weights.weight_re[CHAINS-1], weights.weight_im[CHAINS-1],
                weights.weight_shift, weights.csi);
      @(posedge clk);
    end
    $fclose(handle);
  endtask

  // Play the case
  initial begin
    int handle;
    int count;
    int symbols;
    int start_cycle;
    finished = 1'b0;
    errors = 0;
    offset_seen = 0;
    events_seen = 0;
    wait (go);
    handle = $fopen({build_dir, "/", CASE_NAME, ".config"}, "r");
    if (handle == 0) $fatal(1, "tb_chest: no configuration for %s", CASE_NAME);
    count = $fscanf(handle, "%d %d %d %d %d %d %d", config_chains, expected_offset, foreign,
                    tone_count, fft_size, offset_tolerance, smoothing);
    cfg.smoothing_enable = 1'(smoothing);
    $fclose(handle);
    symbols = tone_count / fft_size;
    $display("tb_chest: %s: playing %0d symbols of %0d tones", CASE_NAME, symbols, fft_size);
    handle = $fopen({build_dir, "/", CASE_NAME, ".tones"}, "r");
    @(posedge clk);
    play_symbol(handle);
    play_symbol(handle);
    start_cycle = last_tone_cycle;

    // At 1 MHz the synchronizer starts LTF1C only once the offset has arrived
    if (symbols > 2) begin
      if (offset_seen == 0) begin
        $display("tb_chest: %s: FAIL no timing offset before LTF1C", CASE_NAME);
        errors++;
      end
      play_symbol(handle);
      play_symbol(handle);
    end
    $fclose(handle);

    // Report a good SIG with smoothing, S1G_1M after SIG6 or S1G_SHORT after SIG2
    wait (sig_reads_done);
    if (smoothing != 0) begin
      sig_result.ctx.tag <= TAG_W'(TAG);
      sig_result.ctx.fmt <= (fft_size == 32) ? FMT_1M : FMT_SHORT;
      sig_result.ctx.smoothing <= 1'b1;
      sig_result.crc_ok <= 1'b1;
      sig_result.done <= 1'b1;
      @(posedge clk);
      sig_result.done <= 1'b0;
      repeat (SYMBOL_GAP) @(posedge clk);
      if (!weights.estimate_smoothed) begin
        $display("tb_chest: %s: FAIL estimate not smoothed after the SIG", CASE_NAME);
        errors++;
      end
    end
    if (offset_seen != 1) begin
      $display("tb_chest: %s: FAIL %0d timing offsets", CASE_NAME, offset_seen);
      errors++;
    end else begin
      $display("tb_chest: %s: offset %0d cycles after the last LTF1B tone", CASE_NAME,
               offset_cycle - start_cycle);
    end
    if (events_seen != foreign) begin
      $display("tb_chest: %s: FAIL %0d width events, expected %0d", CASE_NAME, events_seen,
               foreign);
      errors++;
    end
    if (!weights.estimate_ready) begin
      $display("tb_chest: %s: FAIL estimate not ready", CASE_NAME);
      errors++;
    end else begin
      dump_weights();
    end
    $display("tb_chest: %s: %s", CASE_NAME, errors == 0 ? "done" : "FAIL");
    finished = 1'b1;
  end

endmodule

module tb_chest;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string build_dir;
  logic  go = 1'b0;
  localparam int unsigned CASES = 25;
  localparam string NAMES[CASES] = '{
      "w1_mrc",
      "w1_single",
      "w1_early",
      "w1_early_12",
      "w1_smoothing",
      "sta_w1_single",
      "w1_low_snr",
      "w1_low_snr_mrc",
      "w1_gets_2mhz_up",
      "w1_gets_2mhz_down",
      "w2_gets_1mhz_up",
      "w2_gets_1mhz_down",
      "w2_low_snr",
      "w4_low_snr",
      "w8_low_snr_mrc",
      "w2_smoothing",
      "w4_smoothing",
      "w8_smoothing",
      "w8_smoothing_two_taps",
      "w2_silent_chain0",
      "w2_silent_chain1",
      "w8_silent_chain1",
      "w1_silent_chain0",
      "w2_faint_chain0",
      "w4_noiseless_chain1"
  };

  localparam int unsigned CHAIN_COUNT[CASES] = '{
      2, 1, 2, 2, 2, 1, 1, 2, 1, 2, 1, 2, 1, 1, 2, 2, 2, 2, 1, 2, 2, 2, 2, 2, 2
  };
  // The station build's estimator holds at most 128 bins
  localparam int unsigned LOG2_MAX[CASES] = '{
      8, 8, 8, 8, 8, 7, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8
  };

  logic finished[CASES];
  int   errors  [CASES];
  int   failed;

  always #15.625 clk = ~clk;

  // One harness per case with the chains of the case
  for (genvar index = 0; index < CASES; index++) begin : g_case
    tb_chest_harness #(
        .CHAINS(CHAIN_COUNT[index]),
        .FFT_LOG2_MAX(LOG2_MAX[index]),
        .CASE_NAME(NAMES[index])
    ) u_case (
        .clk(clk),
        .rst_n(rst_n),
        .build_dir(build_dir),
        .go(go),
        .finished(finished[index]),
        .errors(errors[index])
    );
  end

  // Cycle watchdog
  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "tb_chest: watchdog expired");
  end

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    $display("tb_chest: build folder %s", build_dir);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    go <= 1'b1;
    for (int index = 0; index < CASES; index++) wait (finished[index]);
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      if (errors[index] != 0) failed++;
    end
    $display("tb_chest: %0d of %0d cases passed", CASES - failed, CASES);
    if (failed != 0) $fatal(1, "tb_chest: %0d cases failed", failed);
    $finish;
  end

endmodule
