// LDPC decoder testbench

`timescale 1ns / 1ps

module tb_ldpc;
  import kd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1500000;

  logic  clk = 1'b0;
  logic  done_access;
  logic  done_station;
  string case_access;
  string case_station;

  always #15.625 clk = ~clk;

  // Access-point and station widths side by side
  tb_ldpc_lane #(
      .COLUMNS(4),
      .SEED   (41)
  ) u_access (
      .clk(clk),
      .current_case(case_access),
      .done(done_access)
  );

  tb_ldpc_lane #(
      .COLUMNS(2),
      .SEED   (42)
  ) u_station (
      .clk(clk),
      .current_case(case_station),
      .done(done_station)
  );

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    if (!done_access) $display("check: %s: FAIL columns 4: cycle watchdog expired", case_access);
    if (!done_station) $display("check: %s: FAIL columns 2: cycle watchdog expired", case_station);
    $fatal(1, "tb_ldpc: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    wait (done_access && done_station);
    $display("tb_ldpc: both lanes done, results go to check.py");
    $finish;
  end

endmodule

module tb_ldpc_lane
  import kd_pkg::*;
#(
    parameter int unsigned COLUMNS = 4,
    parameter int unsigned SEED    = 1
) (
    input  logic  clk,
    output string current_case,
    output logic  done
);

  localparam int unsigned MAX_LLRS = 20000;
  localparam int unsigned MAX_BITS = 20000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned IDLE_LIMIT = 64;
  localparam int unsigned FLUSH_IDLE_LIMIT = 32;
  localparam int unsigned FLUSH_WATCH_CYCLES = 300;
  localparam int unsigned START_LIMIT = 20000;
  localparam int unsigned CODEWORD_LIMIT = 6000;
  localparam int PACE_FULL = 0;
  localparam int PACE_FIXED = 10;
  localparam int CODES = 12;
  localparam int BLOCK_COLUMNS = 24;
  localparam int LANES = 81;
  localparam int ABORT_NONE = 0;
  localparam int ABORT_FLUSH = 1;
  localparam int ABORT_RESET = 2;

  logic            rst_n;
  kd_cfg_t         cfg;
  kd_unit_if       unit ();
  kd_sig_if        sig_result ();
  kd_llr_if        llrs ();
  kd_bit_if        bits ();
  kd_ldpc_status_if status ();

  kd_ldpc #(
      .COLUMNS(COLUMNS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .sig_result(sig_result),
      .in(llrs),
      .out(bits),
      .status(status)
  );

  string build;
  int    dump;
  int    fill_log;
  int    cycle;
  int    random_state;
  int    chaos_state;

  // Case under test, shared by the driver and the monitor
  string case_name;
  int    case_tag;
  logic  case_open;
  logic  in_flight;
  int    in_flight_cycles;
  int    case_llrs;
  int    taken_llrs;
  int    first_codeword_llrs;
  int    first_codeword_cycle;
  int    first_done_cycle;
  int    reset_cycles;
  logic  after_abort;
  logic  enable_chaos;
  int    chaos_hold;
  int    received;
  logic  received_bits[MAX_BITS];
  int    last_count;
  int    status_ok[$];
  int    status_iterations[$];
  int    status_tag[$];
  string errors[$];
  int    error_total;
  int    stall_cycles;
  int    enable_low_cycles;
  int    flush_idle_cycles;
  int    idle_wait_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int draw(int limit);
    random_state = random_state * 1103515245 + 12345;
    return ((random_state >>> 8) & 32'h7fffff) % limit;
  endfunction

  function automatic int chaos_draw(int limit);
    chaos_state = chaos_state * 1103515245 + 12345;
    return ((chaos_state >>> 8) & 32'h7fffff) % limit;
  endfunction

  function automatic void error(string message);
    error_total++;
    if (errors.size() < MAX_ERRORS) errors.push_back($sformatf("cycle %0d: %s", cycle, message));
  endfunction

  // Monitor outputs, handshakes and idle
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_cycles == 0 && case_open) after_abort = 1'b1;
      in_flight = 1'b0;
      reset_cycles++;
      if (reset_cycles > 1) begin
        if (bits.valid) error("out.valid in reset");
        if (status.codeword_done) error("codeword_done in reset");
        if (llrs.ready) error("in.ready in reset");
      end
    end else begin
      reset_cycles = 0;
      if (llrs.valid && llrs.ready && case_open && !after_abort) begin
        in_flight = 1'b1;
        taken_llrs += int'(llrs.count);
        $fdisplay(fill_log, "beat %0d %0d", cycle, llrs.count);
        if (first_codeword_cycle < 0 && taken_llrs >= first_codeword_llrs) begin
          first_codeword_cycle = cycle;
        end
      end else if (in_flight && taken_llrs >= case_llrs && last_count == 0 && llrs.ready) begin
        error("in.ready high after the last LLR, before the last beat");
      end
      if (!unit.enable) begin
        enable_low_cycles++;
        if (bits.valid) error("out.valid while enable is low");
        if (status.codeword_done) error("codeword_done while enable is low");
        if (llrs.valid && llrs.ready) error("LLR beat taken while enable is low");
      end
      if (llrs.valid && !llrs.ready && unit.enable) stall_cycles++;
      if (bits.valid) begin
        if (after_abort) error($sformatf("output beat with tag %0d after the abort", bits.tag));
        else if (!case_open) error("output beat with no PPDU open");
        if (int'(bits.tag) != case_tag) error($sformatf("output beat with tag %0d", bits.tag));
        if (bits.sig_mode) error("output beat with sig_mode set");
        if (bits.count == 0 || int'(bits.count) > MAX_BITS_PER_BEAT) begin
          error($sformatf("output beat of %0d bits", bits.count));
        end
        if (last_count != 0) error("output beat after last");
        for (int position = 0; position < int'(bits.count); position++) begin
          if (received < MAX_BITS) received_bits[received] = bits.bits[position];
          received++;
        end
        if (bits.last) begin
          last_count++;
          in_flight = 1'b0;
        end
      end
      if (status.codeword_done) begin
        if (after_abort) error($sformatf("codeword_done with tag %0d after the abort", status.tag));
        else if (!case_open) error("codeword_done with no PPDU open");
        status_ok.push_back(int'(status.parity_ok));
        status_iterations.push_back(int'(status.iterations));
        status_tag.push_back(int'(status.tag));
        if (first_done_cycle < 0) first_done_cycle = cycle;
      end

      // Anything of the PPDU after its flush cycle is an error
      if (unit.flush) begin
        $fdisplay(fill_log, "flush %0d", cycle);
        if (case_open) after_abort = 1'b1;
        in_flight = 1'b0;
      end
    end

    // The unit must not report idle between the first beat and the last output beat
    if (in_flight) begin
      in_flight_cycles++;
      if (in_flight_cycles > 2 && unit.idle) begin
        error("idle high while the PPDU is in flight");
      end
    end else begin
      in_flight_cycles = 0;
    end
  end

  // Log the core's line writes, starts and ends for the layout check
  always @(posedge clk) begin
    if (rst_n && u_dut.u_core.enable) begin
      if (u_dut.u_core.fill_write) begin
        $fwrite(fill_log, "write %0d %0d %0d %0d", cycle, u_dut.u_core.fill_bank,
                u_dut.u_core.fill_group, u_dut.u_core.fill_line);
        for (int lane = 0; lane < LANES; lane++) begin
          if (u_dut.u_core.fill_lanes[lane]) begin
            $fwrite(fill_log, " %0d:%0d", lane, $signed(u_dut.u_core.fill_data[lane]));
          end
        end
        $fwrite(fill_log, "\n");
      end
      if (u_dut.u_core.start) begin
        $fdisplay(fill_log, "start %0d %0d", cycle, u_dut.u_core.start_bank);
      end
      if (u_dut.u_core.done) $fdisplay(fill_log, "done %0d", cycle);
    end
  end

  // Write the place of every block column of every code
  task automatic dump_places();
    for (int code = 0; code < CODES; code++) begin
      for (int column = 0; column < BLOCK_COLUMNS; column++) begin
        if (COLUMNS == 4) begin
          $fdisplay(fill_log, "place %0d %0d %0d %0d", code, column,
                    kd_ldpc_rom_pkg::LDPC_PLACE_4[code][column].group,
                    kd_ldpc_rom_pkg::LDPC_PLACE_4[code][column].line);
        end else begin
          $fdisplay(fill_log, "place %0d %0d %0d %0d", code, column,
                    kd_ldpc_rom_pkg::LDPC_PLACE_2[code][column].group,
                    kd_ldpc_rom_pkg::LDPC_PLACE_2[code][column].line);
        end
      end
    end
  endtask

  // Drop the enable at random for the cases that ask for it
  always @(posedge clk) begin
    if (enable_chaos && rst_n) begin
      if (chaos_hold > 0) begin
        chaos_hold--;
        if (chaos_hold == 0) unit.enable <= 1'b1;
      end else if (chaos_draw(12) == 0) begin
        unit.enable <= 1'b0;
        chaos_hold = 1 + chaos_draw(4);
      end
    end
  end

  // Write the results of the case and clear them for the next one
  task automatic close_case();
    $fdisplay(dump, "case %s", case_name);
    $fwrite(dump, "bits ");
    if (received == 0) $fwrite(dump, "-");
    for (int position = 0; position < received && position < MAX_BITS; position++) begin
      $fwrite(dump, "%0d", received_bits[position]);
    end
    $fwrite(dump, "\n");
    foreach (status_ok[index]) begin
      $fdisplay(dump, "cw %0d %0d %0d", status_ok[index], status_iterations[index],
                status_tag[index]);
    end
    $fdisplay(dump, "last %0d", last_count);
    $fdisplay(dump, "stats %0d %0d %0d %0d", stall_cycles, enable_low_cycles, flush_idle_cycles,
              idle_wait_cycles);
    $fdisplay(dump, "timing %0d %0d", first_codeword_cycle, first_done_cycle);
    foreach (errors[index]) $fdisplay(dump, "error %s", errors[index]);
    if (error_total > MAX_ERRORS) $fdisplay(dump, "error %0d more", error_total - MAX_ERRORS);
    $fdisplay(dump, "end");
    $display("tb_ldpc C%0d [%0d]: %s: %0d bits, %0d codewords, %0d stall cycles, %0d errors",
             COLUMNS, cycle, case_name, received, status_ok.size(), stall_cycles, error_total);
    received = 0;
    last_count = 0;
    status_ok.delete();
    status_iterations.delete();
    status_tag.delete();
    errors.delete();
    error_total = 0;
    stall_cycles = 0;
    enable_low_cycles = 0;
    flush_idle_cycles = -1;
    idle_wait_cycles = -1;
  endtask

  // Put a random context on the port once the first beat is taken
  task automatic scramble_context();
    logic [$bits(kd_ppdu_ctx_t)-1:0] noise;
    noise = '0;
    for (int offset = 0; offset < $bits(kd_ppdu_ctx_t); offset += 16) begin
      noise = (noise << 16) | ($bits(kd_ppdu_ctx_t))'(draw(65536));
    end
    sig_result.ctx <= kd_ppdu_ctx_t'(noise);
  endtask

  initial begin
    int file;
    int case_total;
    string name;
    int tag;
    int bw;
    int rate;
    int caps[LDPC_WIDTHS];
    int length;
    int n_cw;
    int shorten_base;
    int shorten_extra;
    int puncture_base;
    int puncture_extra;
    int repeat_base;
    int repeat_extra;
    int n_pld;
    int n_avbits;
    int pace;
    int abort;
    int abort_at;
    int abort_wait;
    int abort_bits;
    int enable_drops;
    int llr_values[MAX_LLRS];
    int position;
    int count;
    int waited;
    logic release_reset;
    logic first_taken;

    done = 1'b0;
    random_state = SEED;
    chaos_state = SEED * 7 + 3;
    case_name = "start";
    current_case = case_name;
    case_tag = 0;
    case_open = 1'b0;
    in_flight = 1'b0;
    in_flight_cycles = 0;
    reset_cycles = 0;
    case_llrs = 0;
    taken_llrs = 0;
    first_codeword_llrs = 0;
    first_codeword_cycle = -1;
    first_done_cycle = -1;
    after_abort = 1'b0;
    enable_chaos = 1'b0;
    chaos_hold = 0;
    received = 0;
    last_count = 0;
    error_total = 0;
    stall_cycles = 0;
    enable_low_cycles = 0;
    flush_idle_cycles = -1;
    idle_wait_cycles = -1;
    release_reset = 1'b0;
    rst_n = 1'b0;
    cfg = '0;
    cfg.ldpc_enable = 1'b1;
    unit.enable = 1'b1;
    unit.flush = 1'b0;
    unit.tag = '0;
    sig_result.done = 1'b0;
    sig_result.crc_ok = 1'b1;
    sig_result.supported = 1'b1;
    sig_result.id_match = 1'b1;
    sig_result.end_valid = 1'b0;
    sig_result.end_index = '0;
    sig_result.data_start = '0;
    sig_result.fields = '0;
    sig_result.ctx = '0;
    llrs.valid = 1'b0;
    llrs.count = '0;
    llrs.sig_mode = 1'b0;
    llrs.symbol_last = 1'b0;
    llrs.tag = '0;
    for (int lane = 0; lane < MAX_BPSCS; lane++) llrs.llr[lane] = '0;

    if (!$value$plusargs("build=%s", build)) build = ".";
    file = $fopen({build, "/ldpc_stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "tb_ldpc: no ldpc_stimulus.txt in %s", build);
    dump = $fopen({build, $sformatf("/ldpc_out_c%0d.txt", COLUMNS)}, "w");
    fill_log = $fopen({build, $sformatf("/ldpc_fill_c%0d.txt", COLUMNS)}, "w");
    dump_places();
    if ($fscanf(file, "%d", case_total) != 1) $fatal(1, "tb_ldpc: bad stimulus header");
    $display("tb_ldpc C%0d: %0d cases", COLUMNS, case_total);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int index = 0; index < case_total; index++) begin
      if ($fscanf(
              file,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              name,
              tag,
              bw,
              rate,
              caps[0],
              caps[1],
              caps[2],
              caps[3],
              length,
              n_cw,
              shorten_base,
              shorten_extra,
              puncture_base,
              puncture_extra,
              repeat_base,
              repeat_extra,
              n_pld,
              n_avbits,
              pace,
              abort,
              abort_at,
              abort_wait,
              abort_bits,
              enable_drops
          ) != 24) begin
        $fatal(1, "tb_ldpc: bad case header after case %s", case_name);
      end
      if (n_avbits > MAX_LLRS) $fatal(1, "tb_ldpc: case %s has too many LLRs", name);
      for (int llr = 0; llr < n_avbits; llr++) begin
        if ($fscanf(file, "%d", llr_values[llr]) != 1) $fatal(1, "tb_ldpc: short case %s", name);
      end

      // Wait until nothing is in flight, unless the previous case left the unit in reset
      if (!release_reset) begin
        waited = 0;
        while (!unit.idle && waited < START_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        if (!unit.idle) error($sformatf("not idle %0d cycles after the case", START_LIMIT));
      end
      close_case();

      // Open the case with its context, configuration and tag
      case_name = name;
      current_case = name;
      case_tag = tag;
      after_abort = 1'b0;
      in_flight = 1'b0;
      taken_llrs = 0;
      case_llrs = n_avbits;
      first_codeword_llrs = 24 * (length == 0 ? 27 : length == 1 ? 54 : 81)
          - shorten_base - (shorten_extra > 0 ? 1 : 0)
          - puncture_base - (puncture_extra > 0 ? 1 : 0)
          + repeat_base + (repeat_extra > 0 ? 1 : 0);
      first_codeword_cycle = -1;
      first_done_cycle = -1;
      case_open = 1'b1;
      $fdisplay(fill_log, "case %s %0d", name, cycle);
      for (int width = 0; width < LDPC_WIDTHS; width++) begin
        cfg.ldpc_iteration_cap[width] <= LDPC_ITER_W'(caps[width]);
      end
      unit.tag <= TAG_W'(tag);
      sig_result.ctx <= '0;
      sig_result.ctx.tag <= TAG_W'(tag);
      sig_result.ctx.bw <= kd_bw_e'(bw);
      sig_result.ctx.rate <= kd_rate_e'(rate);
      sig_result.ctx.ldpc <= 1'b1;
      sig_result.ctx.ldpc_params <= '{
          length: kd_ldpc_len_e'(length),
          n_cw: LDPC_CW_W'(n_cw),
          shorten_base: LDPC_BIT_W'(shorten_base),
          shorten_extra: LDPC_CW_W'(shorten_extra),
          puncture_base: LDPC_BIT_W'(puncture_base),
          puncture_extra: LDPC_CW_W'(puncture_extra),
          repeat_base: LDPC_REPEAT_W'(repeat_base),
          repeat_extra: LDPC_CW_W'(repeat_extra),
          n_pld: DATA_BITS_W'(n_pld),
          n_avbits: DATA_BITS_W'(n_avbits)
      };
      if (!release_reset) @(posedge clk);
      enable_chaos = enable_drops != 0;
      $display("tb_ldpc C%0d [%0d]: %s: tag %0d, %0d codewords, %0d LLRs, pace %0d, abort %0d",
               COLUMNS, cycle, name, tag, n_cw, n_avbits, pace, abort);

      // Offer the LLRs, the first one in the cycle after a reset if one is pending
      position = 0;
      first_taken = 1'b0;
      while (position < n_avbits) begin
        if (abort != ABORT_NONE && position >= abort_at) break;
        if (pace >= PACE_FIXED) count = pace - PACE_FIXED;
        else if (pace == PACE_FULL) count = MAX_BPSCS;
        else count = 1 + draw(MAX_BPSCS);
        if (count > n_avbits - position) count = n_avbits - position;
        if (pace != PACE_FULL && pace < PACE_FIXED && !release_reset && draw(4) == 0) begin
          llrs.valid <= 1'b0;
          repeat (1 + draw(3)) @(posedge clk);
        end
        llrs.valid <= 1'b1;
        llrs.count <= 4'(count);
        llrs.sig_mode <= 1'b0;
        llrs.symbol_last <= position + count == n_avbits;
        llrs.tag <= '{sym: SYM_DATA, data_index: DATA_INDEX_W'(position / 256), tag: TAG_W'(tag)};
        for (int lane = 0; lane < MAX_BPSCS; lane++) begin
          llrs.llr[lane] <= (lane < count) ? LLR_W'(llr_values[position+lane]) : LLR_W'(draw(64));
        end
        if (release_reset) begin
          rst_n <= 1'b1;
          release_reset = 1'b0;
        end
        @(posedge clk);
        while (!llrs.ready) @(posedge clk);
        if (!first_taken) begin
          first_taken = 1'b1;
          scramble_context();
          for (int width = 0; width < LDPC_WIDTHS; width++) begin
            cfg.ldpc_iteration_cap[width] <= LDPC_ITER_W'(draw(32));
          end
        end
        position += count;
      end
      llrs.valid <= 1'b0;

      // Let the given cycles pass and the given bits leave before an abort
      if (abort != ABORT_NONE) begin
        repeat (abort_wait) @(posedge clk);
        waited = 0;
        while (received < abort_bits && waited < CODEWORD_LIMIT * (n_cw + 1)) begin
          @(posedge clk);
          waited++;
        end
        if (received < abort_bits) error($sformatf("%0d bits before the abort", received));
      end

      if (abort == ABORT_FLUSH) begin
        // Flush, then watch that nothing of the PPDU comes out
        unit.flush <= 1'b1;
        @(posedge clk);
        unit.flush <= 1'b0;
        flush_idle_cycles = 0;
        @(posedge clk);
        while (!unit.idle && flush_idle_cycles < FLUSH_WATCH_CYCLES) begin
          @(posedge clk);
          flush_idle_cycles++;
        end
        if (flush_idle_cycles > FLUSH_IDLE_LIMIT) begin
          error($sformatf("idle %0d cycles after the flush, limit %0d", flush_idle_cycles,
                          FLUSH_IDLE_LIMIT));
        end
        repeat (FLUSH_WATCH_CYCLES) @(posedge clk);
      end else if (abort == ABORT_RESET) begin
        // Reset and leave it asserted for the next case to release
        $fdisplay(fill_log, "reset %0d", cycle);
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        release_reset = 1'b1;
      end else begin
        // Wait for the last beat and every codeword's status
        waited = 0;
        while ((last_count == 0 || status_ok.size() < n_cw) &&
               waited < CODEWORD_LIMIT * (n_cw + 1)) begin
          @(posedge clk);
          waited++;
        end
        if (last_count == 0) error("no last beat");
        if (status_ok.size() < n_cw) error("codeword status missing");
        enable_chaos = 1'b0;
        chaos_hold = 0;
        unit.enable <= 1'b1;
        idle_wait_cycles = 0;
        @(posedge clk);
        while (!unit.idle && idle_wait_cycles < IDLE_LIMIT) begin
          @(posedge clk);
          idle_wait_cycles++;
        end
        if (!unit.idle) error($sformatf("not idle %0d cycles after the PPDU", IDLE_LIMIT));
      end
    end

    // Catch late beats of the last case
    repeat (FLUSH_WATCH_CYCLES) @(posedge clk);
    close_case();
    $fclose(dump);
    $fclose(fill_log);
    $fclose(file);
    done = 1'b1;
  end

endmodule
