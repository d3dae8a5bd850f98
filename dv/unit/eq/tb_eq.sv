// Channel estimator and equalizer bench

`timescale 1ns / 1ps

module tb_eq_harness
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 1,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter string CASE_NAME = "w2_short",
    parameter int unsigned SEED = 1,
    // 0 plain, 1 flush in mid-symbol, 2 enable low after each data symbol, 3 reset in mid-traffic,
    // 4 flush while the readout has rotations in flight
    parameter int unsigned MODE = 0
) (
    input logic clk,
    input logic rst_n,
    input string build_dir,
    input logic go,
    output logic finished,
    output int errors
);

  localparam int unsigned SYMBOL_CYCLES = 1280;
  localparam int unsigned DISTURB_TONE = 350;
  localparam int unsigned SIG_DONE_CYCLES = 400;

  logic local_rst_n;
  logic disturb_reset;
  logic flush_armed;
  logic flush_done;
  logic quiet;
  logic traveling;
  logic smoothing;
  logic sig_smoothing;
  logic ldpc;
  int   pattern_total [4];
  int   pattern_table [4] [32][8];

  assign local_rst_n = rst_n && !disturb_reset;

  kd_unit_if chest_unit ();
  kd_unit_if eq_unit ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_sig_if sig_result ();
  kd_weight_if #(.CHAINS(CHAINS)) weights ();
  kd_sto_if timing_offset ();
  kd_event_if width_event ();
  kd_table_if tables ();
  kd_eq_if equalized ();
  kd_eq_status_if eq_status ();
  kd_cfg_t cfg;

  int config_chains;
  int expected_offset;
  int n_data;
  int long_format;
  int tone_count;
  int offset_seen;
  int beats;
  int quality_seen;
  logic [1:0] read_history;
  int out_file;
  int status_file;
  bit checked_pass;

  kd_chest #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_chest (
      .clk(clk),
      .rst_n(local_rst_n),
      .unit(chest_unit),
      .cfg(cfg),
      .tones(tones),
      .sig_result(sig_result),
      .weights(weights),
      .timing_offset(timing_offset),
      .width_event(width_event)
  );

  kd_eq #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_eq (
      .clk(clk),
      .rst_n(local_rst_n),
      .unit(eq_unit),
      .tones(tones),
      .weights(weights),
      .tables(tables),
      .sig_result(sig_result),
      .out(equalized),
      .status(eq_status)
  );

  // Drive the fixed context
  initial begin
    cfg = '0;
    chest_unit.enable = 1'b1;
    chest_unit.flush = 1'b0;
    chest_unit.tag = 4'd3;
    eq_unit.enable = 1'b1;
    eq_unit.flush = 1'b0;
    eq_unit.tag = 4'd3;
    sig_result.done = 1'b0;
    sig_result.crc_ok = 1'b1;
    sig_result.supported = 1'b1;
    sig_result.id_match = 1'b1;
    sig_result.end_valid = 1'b0;
    sig_result.end_index = '0;
    sig_result.data_start = '0;
    sig_result.fields = '0;
    sig_result.ctx = '0;
    sig_result.ctx.modulation = MOD_QPSK;
    sig_result.ctx.tag = 4'd3;
    disturb_reset = 1'b0;
    flush_armed = 1'b0;
    flush_done = 1'b0;
    quiet = 1'b0;
    tables.crc = '0;
    tables.sig_layout = '{default: '0};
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

  // Serve the case's traveling-pilot table one cycle after each read
  initial begin
    int handle;
    int count;
    int width;
    int total;
    handle = $fopen({build_dir_at_start(), "/", CASE_NAME, ".patterns"}, "r");
    if (handle == 0) $fatal(1, "tb_eq: no traveling-pilot patterns for %s", CASE_NAME);
    for (int row = 0; row < 4; row++) begin
      count = $fscanf(handle, "%d %d", width, total);
      pattern_total[row] = total;
      tables.tp_count[row] = (TP_PATTERN_W + 1)'(total);
      for (int pattern = 0; pattern < total; pattern++) begin
        for (int pilot = 0; pilot < 8; pilot++) begin
          count = $fscanf(handle, "%d", pattern_table[row][pattern][pilot]);
        end
      end
    end
    $fclose(handle);
  end

  always @(posedge clk) begin
    if (tables.tp_read) begin
      for (int pilot = 0; pilot < TP_MAX_PILOTS; pilot++) begin
        tables.tp_pilot[pilot] <= SUBCARRIER_W'(pattern_table[int'(width_index(tables.tp_bw))][tables.tp_pattern][pilot]);
      end
    end
  end

  function automatic string build_dir_at_start();
    string folder;
    if (!$value$plusargs("build=%s", folder)) folder = ".";
    return folder;
  endfunction

  // Apply random backpressure
  initial begin
    int unsigned state;
    state = SEED;
    equalized.ready = 1'b0;
    forever begin
      @(posedge clk);
      state = state * 1103515245 + 12345;
      equalized.ready <= (state[20:18] != 3'd0);
    end
  end

  task automatic play(input bit disturb);
    int handle;
    int fields[11];
    int count;
    int previous_sym;
    previous_sym = -1;
    if (out_file != 0) $fclose(out_file);
    out_file = $fopen({build_dir, "/", CASE_NAME, ".out"}, "w");
    handle   = $fopen({build_dir, "/", CASE_NAME, ".tones"}, "r");
    if (handle == 0) $fatal(1, "tb_eq: no tones for %s", CASE_NAME);
    $display("tb_eq: %s: playing %0d tones", CASE_NAME, tone_count);
    flush_armed = disturb && MODE == 4;
    for (int tone = 0; tone < tone_count; tone++) begin
      if (flush_armed && flush_done) break;
      if (disturb && MODE != 4 && tone == DISTURB_TONE) begin
        tones.valid <= 1'b0;
        @(posedge clk);
        if (MODE == 1) begin
          chest_unit.flush <= 1'b1;
          eq_unit.flush <= 1'b1;
          @(posedge clk);
          chest_unit.flush <= 1'b0;
          eq_unit.flush <= 1'b0;
        end else if (MODE == 3) begin
          disturb_reset <= 1'b1;
          repeat (3) @(posedge clk);
          disturb_reset <= 1'b0;
        end
        if (MODE != 2) break;
      end
      if (MODE == 2 && disturb && fields[4] == 1 && fields[0] == int'(SYM_DATA)) begin
        tones.valid <= 1'b0;
        chest_unit.enable <= 1'b0;
        eq_unit.enable <= 1'b0;
        repeat (300) @(posedge clk);
        chest_unit.enable <= 1'b1;
        eq_unit.enable <= 1'b1;
      end
      count = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10]
      );
      if (fields[3] == 1) begin
        tones.valid <= 1'b0;
        if ((previous_sym == int'(SYM_SIG2) && fields[6] != 5) ||
            previous_sym == int'(SYM_SIG6)) begin
          // Report the SIG a decoding time after its last symbol, as the SIG parser would
          repeat (SIG_DONE_CYCLES) @(posedge clk);
          sig_result.done <= 1'b1;
          @(posedge clk);
          sig_result.done <= 1'b0;
          repeat (SYMBOL_CYCLES - (1 << fields[6]) - SIG_DONE_CYCLES - 1) @(posedge clk);
        end else begin
          wait_gap(SYMBOL_CYCLES - (1 << fields[6]));
        end
        if (flush_armed && flush_done) break;
      end
      previous_sym = fields[0];
      quiet <= 1'b0;
      tones.valid <= 1'b1;
      tones.tag.sym <= kd_sym_e'(fields[0]);
      tones.tag.data_index <= DATA_INDEX_W'(fields[1]);
      tones.tag.tag <= 4'd3;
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
    tones.valid <= 1'b0;
    flush_armed = 1'b0;
    $fclose(handle);
  endtask

  // Wait out a tone gap, flushing once a data symbol's readout has rotations in flight
  task automatic wait_gap(input int gap_cycles);
    for (int cycle = 0; cycle < gap_cycles; cycle++) begin
      if (flush_armed && !flush_done && u_eq.u_reorder.busy && !u_eq.u_reorder.sig &&
          u_eq.u_reorder.track_valid != '0) begin
        $display("tb_eq: %s: flush with rotations in flight", CASE_NAME);
        chest_unit.flush <= 1'b1;
        eq_unit.flush <= 1'b1;
        flush_done = 1'b1;
        @(posedge clk);
        chest_unit.flush <= 1'b0;
        eq_unit.flush <= 1'b0;
        quiet <= 1'b1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // Play the tone file
  initial begin
    int handle;
    int count;
    out_file = 0;
    status_file = 0;
    checked_pass = 1'b0;
    finished = 1'b0;
    errors = 0;
    offset_seen = 0;
    wait (go);
    handle = $fopen({build_dir, "/", CASE_NAME, ".config"}, "r");
    if (handle == 0) $fatal(1, "tb_eq: no config for %s", CASE_NAME);
    count = $fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d",
        config_chains,
        expected_offset,
        n_data,
        long_format,
        tone_count,
        traveling,
        smoothing,
        sig_smoothing,
        ldpc
    );
    $fclose(handle);
    sig_result.ctx.n_sym = NSYM_W'(n_data);
    sig_result.ctx.traveling = traveling;
    sig_result.ctx.smoothing = sig_smoothing;
    sig_result.ctx.ldpc = ldpc;
    cfg.smoothing_enable = smoothing;
    // Flush and reset disturb the first pass, enable holds disturb the checked second pass
    if (MODE != 0) begin
      $display("tb_eq: %s: first pass (mode %0d)", CASE_NAME, MODE);
      play(MODE != 2);
      repeat (2 * SYMBOL_CYCLES) @(posedge clk);
      if ((MODE == 1 || MODE == 4) && !(chest_unit.idle && eq_unit.idle)) begin
        $display("tb_eq: %s: FAIL units not idle after the flush", CASE_NAME);
        errors++;
      end
      if (MODE == 4 && !flush_done) begin
        $display("tb_eq: %s: FAIL no flush with rotations in flight", CASE_NAME);
        errors++;
      end
      // Only a first pass that reaches its last data symbol reports a quality
      if (quality_seen != ((MODE == 2) ? 1 : 0)) begin
        $display("tb_eq: %s: FAIL %0d quality reports in the first pass", CASE_NAME, quality_seen);
        errors++;
      end
      offset_seen = 0;
      beats = 0;
      $display("tb_eq: %s: checked pass", CASE_NAME);
    end
    status_file  = $fopen({build_dir, "/", CASE_NAME, ".status"}, "w");
    checked_pass = 1'b1;
    play(MODE == 2);
    tones.valid <= 1'b0;
    repeat (3 * SYMBOL_CYCLES) @(posedge clk);
    $fclose(out_file);
    $fclose(status_file);
    if (offset_seen != 1) begin
      $display("tb_eq: %s: FAIL timing offset pulses %0d", CASE_NAME, offset_seen);
      errors++;
    end
    $display("tb_eq: %s: %0d beats out", CASE_NAME, beats);
    finished = 1'b1;
  end

  // Check the timing offset
  always @(posedge clk) begin
    if (rst_n && timing_offset.valid) begin
      offset_seen++;
      if (int'(timing_offset.offset) != expected_offset) begin
        $display("tb_eq: %s: FAIL timing offset %0d, expected %0d", CASE_NAME,
                 timing_offset.offset, expected_offset);
        errors++;
      end else begin
        $display("tb_eq: %s: timing offset %0d as expected", CASE_NAME, timing_offset.offset);
      end
      if (checked_pass) $fdisplay(status_file, "offset %0d", timing_offset.offset);
    end
  end

  // Every case plays its own width, so the width check must pass
  always @(posedge clk) begin
    if (rst_n && width_event.valid) begin
      $display("tb_eq: %s: FAIL width check failed (tag %0d)", CASE_NAME, width_event.tag);
      errors++;
    end
  end

  // Check that weight data come only two enabled cycles after a read
  initial read_history = '0;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      read_history <= '0;
    end else if (chest_unit.enable) begin
      read_history <= {read_history[0], weights.read_enable};
      if (weights.read_valid && !read_history[1]) begin
        $display("tb_eq: %s: FAIL weight data without a read", CASE_NAME);
        errors++;
      end
    end
  end

  // Check that the walk never writes the weights while the estimate is ready
  always @(posedge clk) begin
    if (local_rst_n && weights.estimate_ready && u_chest.u_weights.write_valid) begin
      $display("tb_eq: %s: FAIL weights written while the estimate is ready", CASE_NAME);
      errors++;
    end
  end

  // Record every beat
  initial beats = 0;
  initial quality_seen = 0;

  always @(posedge clk) begin
    int beat_re;
    int beat_im;
    if (local_rst_n && quiet && equalized.valid) begin
      $display("tb_eq: %s: FAIL beat after the flush", CASE_NAME);
      errors++;
    end
    if (local_rst_n && eq_unit.enable && equalized.valid && equalized.ready) begin
      beat_re = int'($signed(equalized.re));
      beat_im = int'($signed(equalized.im));
      $fdisplay(out_file, "%0d %0d %0d %0d %0d %0d %0d", beat_re, beat_im, equalized.csi,
                equalized.sig_mode, equalized.symbol_last, equalized.tag.sym,
                equalized.tag.data_index);
      beats++;
    end
    if (rst_n && eq_status.format_valid) begin
      $display("tb_eq: %s: format %s", CASE_NAME, eq_status.format.name());
      if (checked_pass) $fdisplay(status_file, "format %0d", eq_status.format);
      if (int'(eq_status.format) != long_format) begin
        $display("tb_eq: %s: FAIL format", CASE_NAME);
        errors++;
      end
    end
    if (rst_n && eq_status.quality_valid) begin
      quality_seen++;
      $display("tb_eq: %s: snr %0d quarter-dB, sfo %0d ppm/256", CASE_NAME, eq_status.snr,
               eq_status.sfo);
      if (checked_pass) $fdisplay(status_file, "quality %0d %0d", eq_status.snr, eq_status.sfo);
    end

    // Log the noise scale of each data symbol as the noise step delivers it
    if (local_rst_n && eq_unit.enable && u_eq.pilot_scaled && !u_eq.fit_sig && checked_pass) begin
      $fdisplay(status_file, "scale %0d %0d", u_eq.fit_tag.data_index, u_eq.fit_scale);
    end
  end

endmodule

module tb_eq;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string build_dir;
  logic  go = 1'b0;
  localparam int unsigned CASES = 31;

  logic finished[CASES];
  int   errors  [CASES];
  int   passed;
  int   failed;

  always #15.625 clk = ~clk;

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_short"),
      .SEED(1),
      .MODE(0)
  ) u_case_0 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[0]),
      .errors(errors[0])
  );

  tb_eq_harness #(
      .CHAINS(2),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_long_mrc"),
      .SEED(2),
      .MODE(0)
  ) u_case_1 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[1]),
      .errors(errors[1])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_multipath"),
      .SEED(3),
      .MODE(0)
  ) u_case_2 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[2]),
      .errors(errors[2])
  );

  tb_eq_harness #(
      .CHAINS(2),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w4_short_mrc"),
      .SEED(4),
      .MODE(0)
  ) u_case_3 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[3]),
      .errors(errors[3])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_traveling"),
      .SEED(5),
      .MODE(0)
  ) u_case_4 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[4]),
      .errors(errors[4])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_flush"),
      .SEED(6),
      .MODE(1)
  ) u_case_5 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[5]),
      .errors(errors[5])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_enable_hold"),
      .SEED(7),
      .MODE(2)
  ) u_case_6 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[6]),
      .errors(errors[6])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_reset"),
      .SEED(8),
      .MODE(3)
  ) u_case_7 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[7]),
      .errors(errors[7])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(7),
      .MAX_BW(kd_pkg::BW_4MHZ),
      .CASE_NAME("sta_w4_short"),
      .SEED(9),
      .MODE(0)
  ) u_case_8 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[8]),
      .errors(errors[8])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_data_noise"),
      .SEED(10),
      .MODE(0)
  ) u_case_9 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[9]),
      .errors(errors[9])
  );

  tb_eq_harness #(
      .CHAINS(2),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_flush_rotate"),
      .SEED(11),
      .MODE(4)
  ) u_case_10 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[10]),
      .errors(errors[10])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_low_snr"),
      .SEED(12),
      .MODE(0)
  ) u_case_11 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[11]),
      .errors(errors[11])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_traveling_low_snr"),
      .SEED(13),
      .MODE(0)
  ) u_case_12 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[12]),
      .errors(errors[12])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_traveling_clean"),
      .SEED(14),
      .MODE(0)
  ) u_case_13 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[13]),
      .errors(errors[13])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_clean"),
      .SEED(15),
      .MODE(0)
  ) u_case_14 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[14]),
      .errors(errors[14])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_traveling_sig_smoothing"),
      .SEED(16),
      .MODE(0)
  ) u_case_15 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[15]),
      .errors(errors[15])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_faded_sig_pilot"),
      .SEED(17),
      .MODE(0)
  ) u_case_16 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[16]),
      .errors(errors[16])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_clean"),
      .SEED(18),
      .MODE(0)
  ) u_case_17 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[17]),
      .errors(errors[17])
  );

  tb_eq_harness #(
      .CHAINS(2),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_sfo_mrc"),
      .SEED(19),
      .MODE(0)
  ) u_case_18 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[18]),
      .errors(errors[18])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_traveling"),
      .SEED(20),
      .MODE(0)
  ) u_case_19 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[19]),
      .errors(errors[19])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_long"),
      .SEED(21),
      .MODE(0)
  ) u_case_20 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[20]),
      .errors(errors[20])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_ldpc"),
      .SEED(22),
      .MODE(0)
  ) u_case_21 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[21]),
      .errors(errors[21])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_traveling_descending"),
      .SEED(23),
      .MODE(0)
  ) u_case_22 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[22]),
      .errors(errors[22])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w4_traveling_wrapped"),
      .SEED(24),
      .MODE(0)
  ) u_case_23 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[23]),
      .errors(errors[23])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_traveling_wrapped"),
      .SEED(25),
      .MODE(0)
  ) u_case_24 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[24]),
      .errors(errors[24])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_traveling_descending"),
      .SEED(26),
      .MODE(0)
  ) u_case_25 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[25]),
      .errors(errors[25])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_pilot_tone"),
      .SEED(27),
      .MODE(0)
  ) u_case_26 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[26]),
      .errors(errors[26])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w2_traveling_pilot_tone"),
      .SEED(28),
      .MODE(0)
  ) u_case_27 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[27]),
      .errors(errors[27])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w1_pilot_tone"),
      .SEED(29),
      .MODE(0)
  ) u_case_28 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[28]),
      .errors(errors[28])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w4_selective"),
      .SEED(27),
      .MODE(0)
  ) u_case_29 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[29]),
      .errors(errors[29])
  );

  tb_eq_harness #(
      .CHAINS(1),
      .FFT_LOG2_MAX(8),
      .MAX_BW(kd_pkg::BW_8MHZ),
      .CASE_NAME("w8_selective"),
      .SEED(28),
      .MODE(0)
  ) u_case_30 (
      .clk(clk),
      .rst_n(rst_n),
      .build_dir(build_dir),
      .go(go),
      .finished(finished[30]),
      .errors(errors[30])
  );

  // Cycle watchdog
  initial begin
    repeat (1000000) @(posedge clk);
    $fatal(1, "tb_eq: watchdog expired");
  end

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    $display("tb_eq: build folder %s", build_dir);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    go <= 1'b1;
    for (int index = 0; index < CASES; index++) wait (finished[index]);
    passed = 0;
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      if (errors[index] == 0) passed++;
      else failed++;
    end
    $display("tb_eq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_eq: failures");
    $finish;
  end

endmodule
