// Synchronizer unit testbench

module tb_sync;
  import kd_pkg::*;

  localparam int unsigned CHAINS = 2;
  localparam int unsigned RING_LOG2 = 10;
  localparam int unsigned FFT_LOG2_MAX = 8;
  localparam int unsigned WORD_ADDR_W = RING_LOG2 - 2;
  localparam int MAX_SAMPLES = 32768;
  localparam int MAX_PPDUS = 8;
  localparam int MAX_WINDOWS = 700;
  localparam int MAX_EVENTS = 4;
  localparam int MAX_POINTS = 256;
  localparam int DRAIN_CYCLES = 3000;
  localparam int WATCHDOG_CYCLES = 6000000;
  localparam int SAMPLE_TOLERANCE = 2;
  localparam int IDLE_AFTER_DONE = 64;
  localparam int IDLE_AFTER_FLUSH = 8;
  localparam int DETECT_DELAY = 2;
  localparam int RESET_EARLIEST = 2;
  localparam int RESET_LATEST = 9;
  localparam longint INDEX_MASK = (longint'(1) << INDEX_W) - 1;
  localparam real TWO_PI = 6.283185307179586;

  localparam int EVENT_FLUSH = 1;
  localparam int EVENT_RESET = 2;
  localparam int EVENT_DISABLE = 3;
  localparam int EVENT_FLUSH_CFO = 4;
  localparam int EVENT_FLUSH_BURST = 5;

  // Outcome of a PPDU, as gen.py marks it
  localparam int PPDU_COMPLETE = 1;
  localparam int PPDU_LATE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Units under test and their interfaces
  kd_unit_if ring_unit ();
  kd_unit_if sync_unit ();
  kd_unit_if fft_unit ();
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_ring_rd_if #(
      .CHAINS     (CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) det_read ();
  kd_ring_rd_if #(
      .CHAINS     (CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) cfo_read ();
  kd_ring_rd_if #(
      .CHAINS     (CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) burst_read ();
  kd_det_if detection ();
  kd_sto_if timing_offset ();
  kd_sig_if sig_result ();
  kd_eq_status_if eq_status ();
  kd_sync_if sync_status ();
  kd_win_if #(.CHAINS(CHAINS)) window ();
  kd_tone_if #(.CHAINS(CHAINS)) tones ();
  kd_cfg_t cfg;

  kd_ring #(
      .CHAINS   (CHAINS),
      .RING_LOG2(RING_LOG2)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit      (ring_unit),
      .samples   (samples),
      .det_port  (det_read),
      .cfo_port  (cfo_read),
      .burst_port(burst_read)
  );

  kd_sync #(
      .CHAINS   (CHAINS),
      .MAX_BW   (BW_8MHZ),
      .RING_LOG2(RING_LOG2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .unit         (sync_unit),
      .cfg          (cfg),
      .samples      (samples),
      .detection    (detection),
      .cfo_ring     (cfo_read),
      .burst_ring   (burst_read),
      .timing_offset(timing_offset),
      .sig_result   (sig_result),
      .eq_status    (eq_status),
      .window       (window),
      .status       (sync_status)
  );

  kd_fft #(
      .CHAINS      (CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .unit(fft_unit),
      .window(window),
      .tones(tones)
  );

  // Case description from gen.py
  string case_name;
  int bw_code;
  longint base;
  int jitter;
  int ppdu_count;
  int event_count;
  int sample_count;
  int stream_re[CHAINS][MAX_SAMPLES];
  int stream_im[CHAINS][MAX_SAMPLES];

  int ppdu_detect_at[MAX_PPDUS];
  longint ppdu_stf_end[MAX_PPDUS];
  longint ppdu_coarse[MAX_PPDUS];
  longint ppdu_true_cfo[MAX_PPDUS];
  longint ppdu_bound[MAX_PPDUS];
  int ppdu_sto[MAX_PPDUS];
  int ppdu_sto_delay[MAX_PPDUS];
  int ppdu_stale_sto[MAX_PPDUS];
  int ppdu_format[MAX_PPDUS];
  int ppdu_format_delay[MAX_PPDUS];
  int ppdu_n_sym[MAX_PPDUS];
  int ppdu_sgi[MAX_PPDUS];
  int ppdu_sig_delay[MAX_PPDUS];
  int ppdu_window_count[MAX_PPDUS];
  int ppdu_complete[MAX_PPDUS];
  int window_sym[MAX_PPDUS][MAX_WINDOWS];
  int window_index[MAX_PPDUS][MAX_WINDOWS];
  longint window_start[MAX_PPDUS][MAX_WINDOWS];
  int event_kind[MAX_EVENTS];
  int event_at[MAX_EVENTS];
  int event_length[MAX_EVENTS];

  // Results of the current case
  int case_failures;
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int window_file;
  int tone_file;
  int cfo_file;

  // Progress of the current PPDU
  int current;
  int detected;
  bit cut;
  bit cfo_seen[MAX_PPDUS];
  longint cfo_reported[MAX_PPDUS];
  int windows_seen[MAX_PPDUS];
  bit done_seen[MAX_PPDUS];
  int done_cycle;
  int flush_cycle;

  task automatic fail(string message);
    case_failures++;
    $display("tb_sync: FAIL %s at cycle %0d: %s", case_name, cycle, message);
  endtask

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_sync: watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic int period_of(int code);
    case (code)
      4: return CYCLES_PER_SAMPLE_1MHZ;
      0: return CYCLES_PER_SAMPLE_2MHZ;
      1: return CYCLES_PER_SAMPLE_4MHZ;
      default: return CYCLES_PER_SAMPLE_8MHZ;
    endcase
  endfunction

  function automatic longint wrap(longint value);
    return value & INDEX_MASK;
  endfunction

  // Read one case description and its samples
  function automatic bit read_case(int handle, string build_dir);
    string keyword;
    string file_name;
    int fields;
    int samples_file;
    fields = $fscanf(handle, "%s", keyword);
    if (fields != 1 || keyword == "end") return 0;
    if (keyword != "case") $fatal(1, "tb_sync: unreadable case header '%s'", keyword);
    fields = $fscanf(
        handle,
        "%s %d %d %d %d %d %s",
        case_name,
        bw_code,
        base,
        jitter,
        ppdu_count,
        event_count,
        file_name
    );
    if (fields != 7) $fatal(1, "tb_sync: unreadable case line");
    for (int ppdu = 0; ppdu < ppdu_count; ppdu++) begin
      fields = $fscanf(
          handle,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          keyword,
          ppdu_detect_at[ppdu],
          ppdu_stf_end[ppdu],
          ppdu_coarse[ppdu],
          ppdu_true_cfo[ppdu],
          ppdu_bound[ppdu],
          ppdu_sto[ppdu],
          ppdu_sto_delay[ppdu],
          ppdu_stale_sto[ppdu],
          ppdu_format[ppdu],
          ppdu_format_delay[ppdu],
          ppdu_n_sym[ppdu],
          ppdu_sgi[ppdu],
          ppdu_sig_delay[ppdu],
          ppdu_window_count[ppdu],
          ppdu_complete[ppdu]
      );
      if (fields != 16 || keyword != "ppdu") $fatal(1, "tb_sync: unreadable PPDU line");
      for (int index = 0; index < ppdu_window_count[ppdu]; index++) begin
        fields = $fscanf(
            handle,
            "%s %d %d %d",
            keyword,
            window_sym[ppdu][index],
            window_index[ppdu][index],
            window_start[ppdu][index]
        );
        if (fields != 4 || keyword != "win") $fatal(1, "tb_sync: unreadable window line");
      end
    end
    for (int index = 0; index < event_count; index++) begin
      fields = $fscanf(handle, "%s %d %d %d", keyword, event_kind[index], event_at[index],
                       event_length[index]);
      if (fields != 4 || keyword != "event") $fatal(1, "tb_sync: unreadable event line");
    end
    samples_file = $fopen({build_dir, "/", file_name}, "r");
    if (samples_file == 0) $fatal(1, "tb_sync: cannot open %s", file_name);
    sample_count = 0;
    while (!$feof(
        samples_file
    )) begin
      int re0, im0, re1, im1;
      fields = $fscanf(samples_file, "%d %d %d %d\n", re0, im0, re1, im1);
      if (fields != 4) break;
      if (sample_count >= MAX_SAMPLES) $fatal(1, "tb_sync: stream too long");
      stream_re[0][sample_count] = re0;
      stream_im[0][sample_count] = im0;
      stream_re[1][sample_count] = re1;
      stream_im[1][sample_count] = im1;
      sample_count++;
    end
    $fclose(samples_file);
    return 1;
  endfunction

  // Window capture
  int capture_re[CHAINS][MAX_POINTS];
  int capture_im[CHAINS][MAX_POINTS];
  int capture_count;
  int capture_ppdu;
  int capture_slot;
  int capture_exponent;

  // Compare a finished window with the derotated stream
  function automatic int window_errors(int ppdu, longint first, int points, output int worst);
    int errors = 0;
    worst = 0;
    for (int n = 0; n < points; n++) begin
      longint index;
      longint position;
      longint distance;
      longint phase;
      real angle;
      index = wrap(first + n);
      position = wrap(index - base);
      if (position >= sample_count) return points;
      distance = wrap(index - ppdu_stf_end[ppdu]);
      phase = wrap(-(cfo_reported[ppdu] * distance));
      angle = TWO_PI * real'(phase) / real'(longint'(1) << INDEX_W);
      for (int chain = 0; chain < CHAINS; chain++) begin
        real expect_re;
        real expect_im;
        int  error_re;
        int  error_im;
        expect_re = stream_re[chain][position] * $cos(angle) -
            stream_im[chain][position] * $sin(angle);
        expect_im = stream_re[chain][position] * $sin(angle) +
            stream_im[chain][position] * $cos(angle);
        error_re = capture_re[chain][n] - int'($rtoi(expect_re + (expect_re < 0 ? -0.5 : 0.5)));
        error_im = capture_im[chain][n] - int'($rtoi(expect_im + (expect_im < 0 ? -0.5 : 0.5)));
        if (error_re < 0) error_re = -error_re;
        if (error_im < 0) error_im = -error_im;
        if (error_re > worst) worst = error_re;
        if (error_im > worst) worst = error_im;
        if (error_re > SAMPLE_TOLERANCE || error_im > SAMPLE_TOLERANCE) errors++;
      end
    end
    return errors;
  endfunction

  task automatic check_window(int ppdu, int slot, int points);
    int worst;
    int errors;
    longint first;
    first  = window_start[ppdu][slot];
    errors = window_errors(ppdu, first, points, worst);
    $fwrite(window_file, "%s %0d %0d %0d %0d %0d %0d %0d\n", case_name, ppdu,
            window_sym[ppdu][slot], window_index[ppdu][slot], first, capture_exponent, points,
            worst);
    if (errors == 0) return;

    // Find where the window really started
    for (int shift = -40; shift <= 40; shift++) begin
      int shifted_worst;
      if (window_errors(ppdu, first + shift, points, shifted_worst) == 0) begin
        fail($sformatf(
             "PPDU %0d window %0d (%s %0d) starts at %0d, expected %0d",
             ppdu,
             slot,
             kd_sym_e'(window_sym[ppdu][slot]),
             window_index[ppdu][slot],
             wrap(
                 first + shift
             ),
             first
             ));
        return;
      end
    end
    fail($sformatf(
         "PPDU %0d window %0d (%s %0d): %0d sample errors, worst %0d LSB",
         ppdu,
         slot,
         kd_sym_e'(window_sym[ppdu][slot]),
         window_index[ppdu][slot],
         errors,
         worst
         ));
  endtask

  // Watch the outputs of one cycle
  task automatic observe();
    if (sync_status.cfo_valid && detected > 0 && ppdu_complete[current] == PPDU_LATE) begin
      cfo_seen[current] = 1'b1;
      cfo_reported[current] = longint'(sync_status.cfo);
      $display("tb_sync:   %s PPDU %0d detected after its STF end left the ring, CFO not bounded",
               case_name, current);
    end else if (sync_status.cfo_valid && detected > 0) begin
      longint error;
      cfo_seen[current] = 1'b1;
      cfo_reported[current] = longint'(sync_status.cfo);
      error = cfo_reported[current] - ppdu_true_cfo[current];
      if (error < 0) error = -error;
      $fwrite(cfo_file, "%s %0d %0d %0d %0d\n", case_name, current, cfo_reported[current],
              ppdu_true_cfo[current], ppdu_bound[current]);
      $display("tb_sync:   %s PPDU %0d CFO %0d, true %0d, error %0d (bound %0d)", case_name,
               current, cfo_reported[current], ppdu_true_cfo[current], error, ppdu_bound[current]);
      if (error > ppdu_bound[current]) begin
        fail($sformatf("PPDU %0d CFO error %0d above %0d", current, error, ppdu_bound[current]));
      end
    end

    if (sync_status.window_issue) begin
      int slot = windows_seen[current];
      if (detected == 0 || cut) begin
        fail("window issued with no PPDU in progress");
      end else if (slot >= ppdu_window_count[current]) begin
        fail($sformatf("PPDU %0d: extra window %s", current, sync_status.window_tag.sym.name()));
      end else begin
        if (int'(sync_status.window_tag.sym) != window_sym[current][slot] ||
            int'(sync_status.window_tag.data_index) != window_index[current][slot] ||
            sync_status.window_tag.tag != sync_unit.tag) begin
          fail($sformatf(
               "PPDU %0d window %0d tagged %s %0d, expected %s %0d",
               current,
               slot,
               sync_status.window_tag.sym.name(),
               sync_status.window_tag.data_index,
               kd_sym_e'(window_sym[current][slot]),
               window_index[current][slot]
               ));
        end
        if (sync_status.sig_start != (sync_status.window_tag.sym == SYM_SIG1)) begin
          fail("sig_start not with the SIG1 window");
        end
        if (!cfo_seen[current]) fail("window issued before the CFO estimate");
        windows_seen[current]++;
        stand_in_window(sync_status.window_tag.sym);
      end
    end

    if (window.valid) begin
      if (window.first) begin
        capture_count = 0;
        capture_ppdu = current;
        capture_slot = windows_seen[current] - 1;
        capture_exponent = int'(window.exponent);
        if (window.tag.tag != sync_unit.tag) fail("window port carries a stale tag");
      end
      if (capture_count < MAX_POINTS) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          capture_re[chain][capture_count] = int'(window.re[chain]);
          capture_im[chain][capture_count] = int'(window.im[chain]);
        end
      end
      capture_count++;
      if (window.last) begin
        if (capture_count != (1 << window.size_log2)) fail("window length");
        if (capture_slot >= 0 && !cut && ppdu_complete[capture_ppdu] != PPDU_LATE) begin
          check_window(capture_ppdu, capture_slot, capture_count);
        end
      end
    end

    if (tones.valid) begin
      $fwrite(tone_file, "%s %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", case_name, current,
              tones.tag.sym, tones.tag.data_index, tones.bin, tones.exponent, tones.re[0],
              tones.im[0], tones.re[1], tones.im[1]);
    end

    if (sync_status.schedule_done) begin
      if (detected == 0 || cut) begin
        fail("schedule_done with no PPDU in progress");
      end else begin
        done_seen[current] = 1'b1;
        done_cycle = cycle;
        if (windows_seen[current] != ppdu_window_count[current]) begin
          fail($sformatf(
               "PPDU %0d done after %0d of %0d windows",
               current,
               windows_seen[current],
               ppdu_window_count[current]
               ));
        end
      end
    end
    if (done_cycle >= 0 && cycle - done_cycle > IDLE_AFTER_DONE) begin
      if (!sync_unit.idle) fail("not idle after schedule_done");
      done_cycle = -1;
    end
    if (flush_cycle >= 0 && cycle - flush_cycle > IDLE_AFTER_FLUSH) begin
      if (!sync_unit.idle) fail("not idle after the flush");
      flush_cycle = -1;
    end
  endtask

  // Stand-ins for the timing offset, the format and the SIG
  int sto_countdown;
  int format_countdown;
  int sig_countdown;

  // The SIG result of a 1 MHz PPDU follows its sixth SIG symbol
  task automatic stand_in_window(kd_sym_e sym);
    if (sym == SYM_LTF1B) sto_countdown = ppdu_sto_delay[current];
    if ((sym == SYM_SIG2 && bw_code != int'(BW_1MHZ)) || sym == SYM_SIG6) begin
      format_countdown = ppdu_format_delay[current];
      sig_countdown = ppdu_sig_delay[current];
    end
  endtask

  // The units behind the stand-ins are gated with the synchronizer
  task automatic drive_stand_ins();
    if (!sync_unit.enable) return;
    if (sto_countdown > 0) begin
      sto_countdown--;
      if (ppdu_stale_sto[current] != 0 && sto_countdown == ppdu_sto_delay[current] / 2) begin
        // A late offset of the previous PPDU must be ignored
        timing_offset.valid  = 1'b1;
        timing_offset.offset = STO_W'(9);
        timing_offset.tag    = sync_unit.tag - 1'b1;
      end
      if (sto_countdown == 0) begin
        timing_offset.valid  = 1'b1;
        timing_offset.offset = STO_W'(ppdu_sto[current]);
        timing_offset.tag    = sync_unit.tag;
      end
    end
    if (format_countdown > 0) begin
      format_countdown--;
      if (format_countdown == 0) begin
        eq_status.format_valid = 1'b1;
        eq_status.format = kd_fmt_e'(ppdu_format[current]);
      end
    end
    if (sig_countdown > 0) begin
      sig_countdown--;
      if (sig_countdown == 0) begin
        sig_result.done = 1'b1;
        sig_result.fields.sgi = ppdu_sgi[current][0];
        sig_result.ctx.sgi = ppdu_sgi[current][0];
        sig_result.ctx.n_sym = NSYM_W'(ppdu_n_sym[current]);
        sig_result.ctx.tag = sync_unit.tag;
      end
    end
  endtask

  // Hold the units off after a flush until the next detection, as the receiver's control does
  bit held_off;

  task automatic start_ppdu(int ppdu);
    if (held_off) begin
      held_off = 1'b0;
      sync_unit.enable = 1'b1;
      fft_unit.enable = 1'b1;
    end
    current = ppdu;
    detected++;
    cut = 1'b0;
    sto_countdown = 0;
    format_countdown = 0;
    sig_countdown = 0;
    sync_unit.tag = sync_unit.tag + 1'b1;
    fft_unit.tag = sync_unit.tag;
    detection.detect = 1'b1;
    detection.stf_end = INDEX_W'(ppdu_stf_end[ppdu]);
    detection.coarse_cfo = CFO_W'(ppdu_coarse[ppdu]);
  endtask

  task automatic flush_units(string what);
    sync_unit.flush = 1'b1;
    fft_unit.flush = 1'b1;
    cut = 1'b1;
    flush_cycle = cycle;
    sto_countdown = 0;
    format_countdown = 0;
    sig_countdown = 0;
    $display("tb_sync:   %s flush %s after %0d windows", case_name, what, windows_seen[current]);
  endtask

  task automatic clear_pulses();
    samples.valid = 1'b0;
    detection.detect = 1'b0;
    timing_offset.valid = 1'b0;
    eq_status.format_valid = 1'b0;
    sig_result.done = 1'b0;
    sync_unit.flush = 1'b0;
    fft_unit.flush = 1'b0;
  endtask

  // Run one case from reset
  task automatic run_case();
    int position = 0;
    int strobe_wait = 0;
    int since_strobe = 0;
    int next_ppdu = 0;
    int detect_wait = -1;
    int event_next = 0;
    int reset_left = 0;
    int disable_left = 0;
    bit disable_armed = 1'b0;
    int cfo_flush_wait = -1;
    bit cfo_flush_found = 1'b0;
    int drain = 0;
    int period;

    period = period_of(bw_code);
    case_failures = 0;
    detected = 0;
    current = 0;
    cut = 1'b0;
    done_cycle = -1;
    flush_cycle = -1;
    held_off = 1'b0;
    capture_slot = -1;
    for (int ppdu = 0; ppdu < MAX_PPDUS; ppdu++) begin
      cfo_seen[ppdu] = 1'b0;
      windows_seen[ppdu] = 0;
      done_seen[ppdu] = 1'b0;
    end
    cfg = '0;
    cfg.bw = kd_bw_e'(bw_code);

    // Reset at the start of every case
    rst_n = 1'b0;
    clear_pulses();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (drain < DRAIN_CYCLES) begin
      @(negedge clk);
      clear_pulses();
      if (position >= sample_count) drain++;

      // Sample strobe, late by up to the jitter
      since_strobe++;
      if (strobe_wait == 0 && position < sample_count) begin
        samples.valid = 1'b1;
        samples.index = INDEX_W'(wrap(base + position));
        for (int chain = 0; chain < CHAINS; chain++) begin
          samples.re[chain] = ADC_W'(stream_re[chain][position]);
          samples.im[chain] = ADC_W'(stream_im[chain][position]);
        end
        if (next_ppdu < ppdu_count && ppdu_detect_at[next_ppdu] == position) begin
          detect_wait = DETECT_DELAY;
        end
        position++;
        since_strobe = 0;
        strobe_wait  = period - 1;
        if (jitter != 0) strobe_wait += $urandom_range(jitter);
      end else if (strobe_wait > 0) begin
        strobe_wait--;
      end

      // Detector stand-in
      if (detect_wait == 0) begin
        start_ppdu(next_ppdu);
        next_ppdu++;
        detect_wait = -1;
      end else if (detect_wait > 0) begin
        detect_wait--;
      end

      drive_stand_ins();

      // Reset, flush and enable events
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1'b1;
          if (next_ppdu < ppdu_count && ppdu_detect_at[next_ppdu] < 0) begin
            start_ppdu(next_ppdu);
            next_ppdu++;
          end
        end
      end
      if (disable_left > 0) begin
        disable_left--;
        if (disable_left == 0) begin
          sync_unit.enable = 1'b1;
          fft_unit.enable  = 1'b1;
        end
      end
      if (cfo_flush_wait == 0) begin
        // Flush with the CFO angle still in the CORDIC
        cfo_flush_found = dut.u_cfo.busy;
        flush_units("with the CFO angle in flight,");
        held_off = 1'b1;
        cfo_flush_wait = -1;
        event_next++;
      end else if (cfo_flush_wait > 0 && sync_unit.enable) begin
        cfo_flush_wait--;
      end
      if (held_off && !sync_unit.flush) begin
        sync_unit.enable = 1'b0;
        fft_unit.enable  = 1'b0;
      end
      if (disable_armed) begin
        disable_armed = 1'b0;
        sync_unit.enable = 1'b0;
        fft_unit.enable = 1'b0;
        disable_left = event_length[event_next-1];
        $display("tb_sync:   %s enable low for %0d cycles with a ring read in flight", case_name,
                 disable_left);
      end
      if (event_next < event_count && position > event_at[event_next]) begin
        case (event_kind[event_next])
          EVENT_FLUSH: begin
            if (since_strobe == 3) begin
              sync_unit.flush = 1'b1;
              fft_unit.flush = 1'b1;
              cut = 1'b1;
              flush_cycle = cycle;
              sto_countdown = 0;
              format_countdown = 0;
              sig_countdown = 0;
              event_next++;
              $display("tb_sync:   %s flush after %0d windows", case_name, windows_seen[current]);
            end
          end
          EVENT_RESET: begin
            if (window.valid && since_strobe >= RESET_EARLIEST && since_strobe <= RESET_LATEST) begin
              rst_n = 1'b0;
              reset_left = event_length[event_next];
              cut = 1'b1;
              sto_countdown = 0;
              format_countdown = 0;
              sig_countdown = 0;
              event_next++;
              $display("tb_sync:   %s reset in a burst after %0d windows", case_name,
                       windows_seen[current]);
            end
          end
          EVENT_FLUSH_CFO: begin
            if (cfo_flush_wait < 0 && sync_unit.enable && dut.u_cfo.cordic_valid) begin
              cfo_flush_wait = event_length[event_next];
            end
          end
          EVENT_FLUSH_BURST: begin
            if (window.valid && !window.first && !window.last && dut.u_burst.in_flight != '0) begin
              flush_units("in a burst,");
              event_next++;
            end
          end
          default: ;
        endcase
      end

      #1;
      observe();

      // Drop the enable in the cycle after a burst read is granted
      if (event_next < event_count && event_kind[event_next] == EVENT_DISABLE &&
          position > event_at[event_next] && burst_read.grant) begin
        disable_armed = 1'b1;
        event_next++;
      end
    end

    // Every PPDU ran its schedule, or stopped at its event
    for (int ppdu = 0; ppdu < ppdu_count; ppdu++) begin
      if (ppdu >= detected) begin
        fail($sformatf("PPDU %0d never detected", ppdu));
      end else if (ppdu_complete[ppdu] == PPDU_COMPLETE) begin
        if (!cfo_seen[ppdu]) fail($sformatf("PPDU %0d: no CFO estimate", ppdu));
        if (!done_seen[ppdu]) begin
          fail($sformatf(
               "PPDU %0d: no schedule_done after %0d of %0d windows",
               ppdu,
               windows_seen[ppdu],
               ppdu_window_count[ppdu]
               ));
        end
      end
    end
    if (event_next != event_count) fail("an event never happened");
    for (int index = 0; index < event_count; index++) begin
      if (event_kind[index] == EVENT_FLUSH_CFO && !cfo_flush_found) begin
        fail("the flush missed the CFO angle");
      end
    end
  endtask

  initial begin
    string build_dir;
    int case_file;

    if (!$value$plusargs("build=%s", build_dir)) begin
      $fatal(1, "tb_sync: +build=<dir> is required");
    end
    case_file = $fopen({build_dir, "/cases.txt"}, "r");
    if (case_file == 0) $fatal(1, "tb_sync: cannot open %s/cases.txt", build_dir);
    window_file = $fopen({build_dir, "/sync_windows.txt"}, "w");
    tone_file = $fopen({build_dir, "/sync_tones.txt"}, "w");
    cfo_file = $fopen({build_dir, "/sync_cfo.txt"}, "w");
    void'($urandom(20240917));

    ring_unit.enable = 1'b1;
    ring_unit.flush = 1'b0;
    ring_unit.tag = '0;
    sync_unit.enable = 1'b1;
    sync_unit.tag = '0;
    fft_unit.enable = 1'b1;
    fft_unit.tag = '0;
    det_read.request = 1'b0;
    det_read.word_address = '0;
    detection.stf_end = '0;
    detection.coarse_cfo = '0;
    detection.metric = '0;
    detection.ready = 1'b1;
    timing_offset.offset = '0;
    timing_offset.tag = '0;
    sig_result.crc_ok = 1'b1;
    sig_result.supported = 1'b1;
    sig_result.id_match = 1'b1;
    sig_result.end_valid = 1'b0;
    sig_result.end_index = '0;
    sig_result.data_start = '0;
    sig_result.fields = '0;
    sig_result.ctx = '0;
    eq_status.format = FMT_SHORT;
    eq_status.quality_valid = 1'b0;
    eq_status.snr = '0;
    eq_status.sfo = '0;
    samples.index = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      samples.re[chain] = '0;
      samples.im[chain] = '0;
    end
    clear_pulses();

    while (read_case(
        case_file, build_dir
    )) begin
      $display("tb_sync: case %s, %0d samples, %0d PPDUs, cycle %0d", case_name, sample_count,
               ppdu_count, cycle);
      run_case();
      if (case_failures == 0) begin
        passed++;
        $display("tb_sync: PASS %s", case_name);
      end else begin
        failed++;
        $display("tb_sync: FAIL %s (%0d errors)", case_name, case_failures);
      end
      $display("check: %s: %s", case_name, (case_failures == 0) ? "PASS" : "FAIL");
    end
    $fclose(window_file);
    $fclose(tone_file);
    $fclose(cfo_file);

    $display("tb_sync: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sync: %0d failures", failed);
    $finish;
  end

endmodule
