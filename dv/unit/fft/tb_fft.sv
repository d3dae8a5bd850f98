// FFT unit testbench

module tb_fft;
  import kd_pkg::*;

  localparam int unsigned CHAINS = 2;
  localparam int unsigned FFT_LOG2_MAX = 8;
  localparam int unsigned MAX_WINDOWS = 1024;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // Access-point and station configurations, both fed the same windows
  localparam int unsigned CONFIGS = 2;
  localparam int unsigned CONFIG_CHAINS[CONFIGS] = '{2, 1};
  localparam int unsigned CONFIG_LOG2_MAX[CONFIGS] = '{8, 7};

  // A window's last tone leaves at most N + 4 cycles after its last sample
  localparam int DRAIN_EXTRA_CYCLES = 4;

  localparam int EVENT_NONE = 0;
  localparam int EVENT_FLUSH = 1;
  localparam int EVENT_RESET = 2;
  localparam int EVENT_DISABLE = 3;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;

  // Unit controls and window port as driven, before each configuration takes its share
  logic                    unit_enable;
  logic                    unit_flush;
  logic                    window_valid;
  logic                    window_first;
  logic                    window_last;
  logic        [      3:0] window_size_log2;
  logic        [EXP_W-1:0] window_exponent_drive;
  kd_sym_tag_t             window_tag;
  logic signed [WIN_W-1:0] window_re             [CHAINS];
  logic signed [WIN_W-1:0] window_im             [CHAINS];

  always #5 clk = ~clk;

  // Expected shape of every window, filled in by the driver
  int window_size[MAX_WINDOWS];
  int window_exponent[MAX_WINDOWS];
  int window_event[MAX_WINDOWS];
  int window_event_at[MAX_WINDOWS];
  int last_sample_cycle[MAX_WINDOWS];
  int window_count = 0;
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  string build_dir;

  task automatic fail(string message);
    failed++;
    $display("tb_fft: FAIL at cycle %0d: %s", cycle, message);
  endtask

  function automatic int bit_reverse(int value, int width);
    int result = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      result |= ((value >> bit_index) & 1) << (width - 1 - bit_index);
    end
    return result;
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_fft: watchdog expired after %0d cycles", cycle);
    end
  end

  always @(posedge clk) begin
    if (window_valid && window_last && unit_enable) begin
      last_sample_cycle[int'(window_tag.data_index)] = cycle;
    end
  end

  // One FFT per configuration. The station's FFT sees no window larger than its own.
  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int unsigned DUT_CHAINS = CONFIG_CHAINS[config_index];
    localparam int unsigned DUT_LOG2_MAX = CONFIG_LOG2_MAX[config_index];

    kd_unit_if unit_bus ();
    kd_win_if #(.CHAINS(DUT_CHAINS)) window_bus ();
    kd_tone_if #(.CHAINS(DUT_CHAINS)) tone_bus ();

    logic fits;
    logic idle;

    assign idle = unit_bus.idle;
    assign fits = int'(window_size_log2) <= DUT_LOG2_MAX;
    assign unit_bus.enable = unit_enable;
    assign unit_bus.flush = unit_flush;
    assign unit_bus.tag = '0;
    assign window_bus.valid = window_valid && fits;
    assign window_bus.first = window_first;
    assign window_bus.last = window_last;
    assign window_bus.size_log2 = window_size_log2;
    assign window_bus.exponent = window_exponent_drive;
    assign window_bus.tag = window_tag;

    for (genvar chain = 0; chain < DUT_CHAINS; chain++) begin : g_chain
      assign window_bus.re[chain] = window_re[chain];
      assign window_bus.im[chain] = window_im[chain];
    end

    kd_fft #(
        .CHAINS      (DUT_CHAINS),
        .FFT_LOG2_MAX(DUT_LOG2_MAX)
    ) dut (
        .clk   (clk),
        .rst_n (rst_n),
        .unit  (unit_bus),
        .window(window_bus),
        .tones (tone_bus)
    );

    // Record and check every tone
    int tones_seen[MAX_WINDOWS];
    int drain_worst = 0;
    int current_window = -1;
    int current_position = 0;
    int tone_file;

    always @(posedge clk) begin
      if (tone_bus.valid) begin
        int index;
        int points;
        index = int'(tone_bus.tag.data_index);
        if (!rst_n) begin
          fail("tone during reset");
        end
        if (tone_bus.first) begin
          current_window   = index;
          current_position = 0;
        end else begin
          current_position++;
        end
        if (index != current_window) begin
          fail($sformatf("tone tag %0d inside window %0d", index, current_window));
        end
        points = 1 << window_size[index];
        if (int'(tone_bus.size_log2) != window_size[index]) begin
          fail($sformatf("window %0d size %0d", index, tone_bus.size_log2));
        end
        if (int'(tone_bus.exponent) != window_exponent[index]) begin
          fail($sformatf("window %0d exponent %0d", index, tone_bus.exponent));
        end
        if (int'(tone_bus.bin) != bit_reverse(current_position, window_size[index])) begin
          fail($sformatf("window %0d tone %0d has bin %0d", index, current_position, tone_bus.bin));
        end
        if (tone_bus.last != (current_position == points - 1)) begin
          fail($sformatf("window %0d last flag at tone %0d", index, current_position));
        end
        tones_seen[index]++;
        if (tone_bus.last && window_event[index] == EVENT_NONE) begin
          if (cycle - last_sample_cycle[index] > points + DRAIN_EXTRA_CYCLES) begin
            fail($sformatf(
                 "window %0d drained %0d cycles after its last sample, limit %0d",
                 index,
                 cycle - last_sample_cycle[index],
                 points + DRAIN_EXTRA_CYCLES
                 ));
          end
          if (points == (1 << DUT_LOG2_MAX) && cycle - last_sample_cycle[index] > drain_worst) begin
            drain_worst = cycle - last_sample_cycle[index];
          end
        end
        $fwrite(tone_file, "%0d %0d %0d %0d", index, current_position, tone_bus.bin,
                tone_bus.exponent);
        for (int chain = 0; chain < DUT_CHAINS; chain++) begin
          $fwrite(tone_file, " %0d %0d", tone_bus.re[chain], tone_bus.im[chain]);
        end
        $fwrite(tone_file, "\n");
      end
    end

    // Every complete window gave all its tones, an aborted one none
    task automatic check_counts();
      for (int window_index = 0; window_index < window_count; window_index++) begin
        int points;
        bit aborted_in_window;
        bit cut_while_leaving;
        points = 1 << window_size[window_index];
        if (window_size[window_index] > DUT_LOG2_MAX) continue;
        aborted_in_window = window_event[window_index] inside {EVENT_FLUSH, EVENT_RESET} &&
            window_event_at[window_index] < points;
        cut_while_leaving = window_event[window_index] inside {EVENT_FLUSH, EVENT_RESET} &&
            window_event_at[window_index] >= points;
        if (aborted_in_window && tones_seen[window_index] != 0) begin
          fail($sformatf(
               "%0d-chain FFT: aborted window %0d gave %0d tones",
               DUT_CHAINS,
               window_index,
               tones_seen[window_index]
               ));
        end else if (cut_while_leaving && tones_seen[window_index] >= points) begin
          fail($sformatf(
               "%0d-chain FFT: cut window %0d gave all its tones", DUT_CHAINS, window_index));
        end else if (!aborted_in_window && !cut_while_leaving &&
                     tones_seen[window_index] != points) begin
          fail($sformatf(
               "%0d-chain FFT: window %0d gave %0d of %0d tones",
               DUT_CHAINS,
               window_index,
               tones_seen[window_index],
               points
               ));
        end else begin
          passed++;
        end
      end
      if (!idle) fail($sformatf("%0d-chain FFT not idle after the last window", DUT_CHAINS));
      $display("tb_fft: %0d chains: longest drain of a %0d-point window %0d cycles, limit %0d",
               DUT_CHAINS, 1 << DUT_LOG2_MAX, drain_worst,
               (1 << DUT_LOG2_MAX) + DRAIN_EXTRA_CYCLES);
    endtask
  end

  // Drive one cycle of the window port
  task automatic drive_idle();
    window_valid = 1'b0;
    window_first = 1'b0;
    window_last  = 1'b0;
    @(negedge clk);
  endtask

  task automatic apply_event(int event_kind, int length);
    case (event_kind)
      EVENT_FLUSH: begin
        unit_flush = 1'b1;
        @(negedge clk);
        unit_flush   = 1'b0;
        window_valid = 1'b0;
      end
      EVENT_RESET: begin
        rst_n = 1'b0;
        repeat (length) @(negedge clk);
        rst_n = 1'b1;
        window_valid = 1'b0;
      end
      EVENT_DISABLE: begin
        window_valid = 1'b0;
        unit_enable  = 1'b0;
        repeat (length) @(negedge clk);
        unit_enable = 1'b1;
      end
      default: ;
    endcase
  endtask

  initial begin
    int vectors;
    int size_log2;
    int exponent;
    int index;
    int gap;
    int event_kind;
    int event_at;
    int event_length;
    int sample_re[CHAINS];
    int sample_im[CHAINS];
    int fields;

    if (!$value$plusargs("build=%s", build_dir)) begin
      $fatal(1, "tb_fft: +build=<dir> is required");
    end
    vectors = $fopen({build_dir, "/fft_windows.txt"}, "r");
    if (vectors == 0) begin
      $fatal(1, "tb_fft: cannot open %s/fft_windows.txt", build_dir);
    end
    g_config[0].tone_file = $fopen({build_dir, "/fft_tones.txt"}, "w");
    g_config[1].tone_file = $fopen({build_dir, "/fft_tones_sta.txt"}, "w");

    unit_enable = 1'b1;
    unit_flush = 1'b0;
    window_valid = 1'b0;
    window_first = 1'b0;
    window_last = 1'b0;
    window_size_log2 = 4'(FFT_LOG2_MAX);
    window_exponent_drive = '0;
    window_tag = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      window_re[chain] = '0;
      window_im[chain] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    forever begin
      fields = $fscanf(
          vectors,
          "%d %d %d %d %d %d %d\n",
          size_log2,
          exponent,
          index,
          gap,
          event_kind,
          event_at,
          event_length
      );
      if (fields != 7) begin
        $fatal(1, "tb_fft: unreadable window header after %0d windows", window_count);
      end
      if (size_log2 == 0) break;
      window_size[index] = size_log2;
      window_exponent[index] = exponent;
      window_event[index] = event_kind;
      window_event_at[index] = event_at;
      window_count++;
      if (index % 10 == 0) begin
        $display("tb_fft: window %0d, %0d points, exponent %0d, cycle %0d", index, 1 << size_log2,
                 exponent, cycle);
      end

      repeat (gap) drive_idle();

      for (int sample = 0; sample < (1 << size_log2); sample ++) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          fields = $fscanf(vectors, "%d %d", sample_re[chain], sample_im[chain]);
          if (fields != 2) $fatal(1, "tb_fft: unreadable sample in window %0d", index);
        end
        if (event_kind != EVENT_NONE && event_kind != EVENT_DISABLE && event_at < sample) continue;
        window_valid = 1'b1;
        window_first = sample == 0;
        window_last = sample == (1 << size_log2) - 1;
        window_size_log2 = 4'(size_log2);
        window_exponent_drive = EXP_W'(exponent);
        window_tag.sym = SYM_DATA;
        window_tag.data_index = DATA_INDEX_W'(index);
        window_tag.tag = TAG_W'(index);
        for (int chain = 0; chain < CHAINS; chain++) begin
          window_re[chain] = WIN_W'(sample_re[chain]);
          window_im[chain] = WIN_W'(sample_im[chain]);
        end
        if (event_kind != EVENT_NONE && event_at == sample) begin
          // The sample offered in the event's cycles must be refused
          apply_event(event_kind, event_length);
        end else begin
          @(negedge clk);
        end
      end
      window_valid = 1'b0;
      window_first = 1'b0;
      window_last  = 1'b0;

      if (event_kind != EVENT_NONE && event_at >= (1 << size_log2)) begin
        repeat (event_at - (1 << size_log2)) drive_idle();
        apply_event(event_kind, event_length);
      end
    end

    // Let the last window drain
    repeat (2 * (1 << FFT_LOG2_MAX)) drive_idle();
    $fclose(g_config[0].tone_file);
    $fclose(g_config[1].tone_file);
    g_config[0].check_counts();
    g_config[1].check_counts();

    $display("tb_fft: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fft: %0d failures", failed);
    $finish;
  end

endmodule
