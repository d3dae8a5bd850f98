// Viterbi decoder testbench

`timescale 1ns / 1ps

module tb_vit;
  import kd_pkg::*;

  logic clk = 1'b0;
  int   passed_station;
  int   failed_station;
  int   passed_access;
  int   failed_access;
  logic done_station;
  logic done_access;

  always #15.625 clk = ~clk;

  // One lane per build
  tb_vit_lane #(
      .LAYERS(1),
      .SEED  (11)
  ) u_station (
      .clk(clk),
      .passed(passed_station),
      .failed(failed_station),
      .done(done_station)
  );

  tb_vit_lane #(
      .LAYERS(2),
      .SEED  (22)
  ) u_access (
      .clk(clk),
      .passed(passed_access),
      .failed(failed_access),
      .done(done_access)
  );

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("tb_vit: watchdog expired");
    $fatal(1, "tb_vit: %0d passed, %0d failed", passed_station + passed_access,
           failed_station + failed_access + 1);
  end

  initial begin
    wait (done_station && done_access);
    $display("tb_vit: %0d passed, %0d failed", passed_station + passed_access,
             failed_station + failed_access);
    if (failed_station + failed_access != 0) begin
      $fatal(1, "tb_vit: failures");
    end
    $finish;
  end

endmodule

module tb_vit_lane
  import kd_pkg::*;
#(
    parameter int unsigned LAYERS = 2,
    parameter int unsigned SEED   = 1
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int unsigned STEPS = 2 * LAYERS;
  localparam int unsigned MAX_STREAM_STEPS = 8192;
  localparam int unsigned FLUSH_LIMIT = 50;

  logic rst_n;
  kd_unit_if unit ();
  kd_sig_if sig_result ();
  kd_code_if #(.STEPS(STEPS)) code ();
  kd_bit_if bits ();

  kd_vit #(
      .LAYERS(LAYERS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .sig_result(sig_result),
      .in(code),
      .out(bits)
  );

  string build;
  int    stream_total;
  int    cycle;
  int    random_state;

  // Stream under test, shared by driver and monitor
  int    current_index;
  int    current_out;
  int    current_exact;
  int    current_tag;
  logic  current_sig;
  string current_expected;
  logic  stream_open;
  logic  stream_closed;
  int    end_cycle;
  int    last_cycle;
  int    max_flush;
  int    stall_cycles;
  int    full_rate_steps;
  int    full_rate_cycles;
  int    received;
  logic  received_bits[MAX_STREAM_STEPS];
  int    mismatches;
  int    low_snr_mismatches;
  int    low_snr_bits;
  int    dump;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int draw(int limit);
    random_state = random_state * 1103515245 + 12345;
    return ((random_state >>> 8) & 32'h7fffff) % limit;
  endfunction

  task automatic check(logic condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_vit L%0d: FAIL %s", LAYERS, message);
    end
  endtask

  // Reset the lane and hold the first beat ready for the cycle after release
  task automatic pulse_reset();
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (code.ready || bits.valid) begin
        failed++;
        $display("tb_vit L%0d: FAIL port active during reset", LAYERS);
      end
    end
    rst_n <= 1'b1;
  endtask

  // Monitor decoded bits
  always @(posedge clk) begin
    if (rst_n && bits.valid) begin
      if (!stream_open) begin
        failed++;
        $display("tb_vit L%0d: FAIL output beat with no stream open", LAYERS);
      end else begin
        if (bits.sig_mode != current_sig || int'(bits.tag) != current_tag) begin
          failed++;
          $display("tb_vit L%0d: FAIL stream %0d beat sig_mode/tag %0d/%0d", LAYERS, current_index,
                   bits.sig_mode, bits.tag);
        end
        if (!bits.last && bits.count != 4'd8) begin
          failed++;
          $display("tb_vit L%0d: FAIL stream %0d short beat of %0d bits", LAYERS, current_index,
                   bits.count);
        end
        for (int position = 0; position < int'(bits.count); position++) begin
          if (received < MAX_STREAM_STEPS) received_bits[received] = bits.bits[position];
          received++;
        end
        if (bits.last) begin
          last_cycle = cycle;
          stream_closed = 1'b1;
        end
      end
    end
  end

  // Compare one finished stream
  task automatic finish_stream(int aborted);
    int errors;
    string text;
    errors = 0;
    text   = "";
    for (int position = 0; position < received && position < current_out; position++) begin
      if ((received_bits[position] ? "1" : "0") != string'(current_expected[position])) errors++;
      text = {text, received_bits[position] ? "1" : "0"};
    end
    $fdisplay(dump, "%0d %0d %0d %s", current_index, aborted, received, text);
    if (aborted) begin
      check(received <= current_out && errors == 0, $sformatf(
            "stream %0d aborted: %0d bits out, %0d wrong", current_index, received, errors));
      return;
    end
    check(received == current_out, $sformatf(
          "stream %0d delivered %0d bits, expected %0d", current_index, received, current_out));
    if (current_exact) begin
      check(errors == 0, $sformatf(
            "stream %0d differs from the model in %0d bits", current_index, errors));
    end else begin
      low_snr_mismatches += errors;
      low_snr_bits += current_out;
    end
    check(last_cycle - end_cycle <= FLUSH_LIMIT, $sformatf(
          "stream %0d final flush took %0d cycles", current_index, last_cycle - end_cycle));
    if (last_cycle - end_cycle > max_flush) max_flush = last_cycle - end_cycle;
  endtask

  // Tag the symbols of a SIG, six of them at 1 MHz
  function automatic kd_sym_e narrow_symbol(int sig, int symbol);
    if (sig == 0) return SYM_DATA;
    if (sig == 1 || symbol == 0) return SYM_SIG1;
    if (symbol == 1) return SYM_SIG2;
    return kd_sym_e'(int'(SYM_SIG3) + symbol - 2);
  endfunction

  initial begin
    int file;
    int index;
    int sig;
    int tag;
    int n_out;
    int n_end;
    int n_steps;
    int pace;
    int abort;
    int abort_at;
    int exact;
    int llr_a[MAX_STREAM_STEPS];
    int llr_b[MAX_STREAM_STEPS];
    int position;
    int count;
    int first_cycle;
    int stream_stalls;
    logic aborted;
    int symbol_steps;
    int symbol_end;

    passed = 0;
    failed = 0;
    done = 1'b0;
    max_flush = 0;
    full_rate_steps = 0;
    full_rate_cycles = 0;
    stall_cycles = 0;
    low_snr_mismatches = 0;
    low_snr_bits = 0;
    random_state = SEED;
    stream_open = 1'b0;
    stream_closed = 1'b0;
    rst_n = 1'b0;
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
    code.valid = 1'b0;
    code.count = '0;
    code.sig_mode = 1'b0;
    code.symbol_last = 1'b0;
    code.tag = '0;
    for (int step = 0; step < STEPS; step++) begin
      code.llr_a[step] = '0;
      code.llr_b[step] = '0;
    end

    if (!$value$plusargs("build=%s", build)) build = ".";
    file = $fopen({build, "/vit_streams.txt"}, "r");
    if (file == 0) $fatal(1, "tb_vit: no vit_streams.txt in %s", build);
    dump = $fopen({build, $sformatf("/vit_out_l%0d.txt", LAYERS)}, "w");
    void'($fscanf(file, "%d", stream_total));
    $display("tb_vit L%0d: %0d streams", LAYERS, stream_total);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int stream = 0; stream < stream_total; stream++) begin
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d",
          index,
          sig,
          tag,
          n_out,
          n_end,
          n_steps,
          pace,
          abort,
          abort_at,
          exact
      ));
      for (int step = 0; step < n_steps; step++) begin
        void'($fscanf(file, "%d %d", llr_a[step], llr_b[step]));
      end
      void'($fscanf(file, "%s", current_expected));
      if (sig) current_expected = current_expected.substr(0, n_out - 1);

      // Open the stream for the monitor
      current_index = index;
      current_out = n_out;
      current_exact = exact;
      current_tag = tag;
      current_sig = (sig != 0);
      received = 0;
      stream_closed = 1'b0;
      stream_open = 1'b1;
      sig_result.ctx.n_data_bits = DATA_BITS_W'(sig ? 0 : n_out);
      $display("tb_vit L%0d: stream %0d, %0d steps, sig %0d, pace %0d, abort %0d", LAYERS, index,
               n_steps, sig, pace, abort);

      position = 0;
      aborted = 1'b0;
      first_cycle = cycle;
      stream_stalls = 0;
      while (position < n_steps) begin
        if (abort != 0 && position >= abort_at) begin
          aborted = 1'b1;
          break;
        end
        count = (pace == 0) ? STEPS : 1 + draw(STEPS);
        if (count > n_steps - position) count = n_steps - position;

        // Keep each beat of a 1 MHz SIG inside its symbol
        symbol_steps = SIG_1M_BITS / SIG_SYMBOLS_1M;
        symbol_end   = (position / symbol_steps + 1) * symbol_steps;
        if (sig == 2 && count > symbol_end - position) count = symbol_end - position;
        if (pace != 0) begin
          repeat (draw(
              4
          ) == 0 ? draw(
              3
          ) : 0) begin
            code.valid <= 1'b0;
            @(posedge clk);
          end
        end
        code.valid <= 1'b1;
        code.count <= 3'(count);
        code.sig_mode <= (sig != 0);
        code.symbol_last <= (sig == 2) && (position + count == symbol_end);
        code.tag <= '{
            sym: narrow_symbol(sig, position / symbol_steps),
            data_index: '0,
            tag: TAG_W'(tag)
        };
        for (int step = 0; step < STEPS; step++) begin
          code.llr_a[step] <= (step < count) ? LLR_W'(llr_a[position+step]) : LLR_W'(0);
          code.llr_b[step] <= (step < count) ? LLR_W'(llr_b[position+step]) : LLR_W'(0);
        end
        if (pace != 0 && draw(8) == 0) begin
          unit.enable <= 1'b0;
          repeat (1 + draw(3)) @(posedge clk);
          unit.enable <= 1'b1;
        end
        @(posedge clk);
        while (!code.ready) begin
          stream_stalls++;
          @(posedge clk);
        end
        if (position < n_end && position + count >= n_end) end_cycle = cycle;
        position += count;

        // Disable the decoder between 1 MHz SIG symbols once it reports idle
        if (sig == 2 && position == symbol_end && position < n_steps) begin
          code.valid <= 1'b0;
          code.symbol_last <= 1'b0;
          repeat (40) @(posedge clk);
          check(unit.idle, $sformatf(
                "stream %0d idle after SIG symbol %0d", index, position / symbol_steps));
          unit.enable <= 1'b0;
          repeat (200) @(posedge clk);
          unit.enable <= 1'b1;
          @(posedge clk);
        end
      end
      code.valid <= 1'b0;
      code.symbol_last <= 1'b0;
      if (pace == 0 && !aborted) begin
        full_rate_steps += n_steps;
        full_rate_cycles += cycle - first_cycle;
        stall_cycles += stream_stalls;
      end

      if (aborted && abort == 1) begin
        // Flush in mid-stream and wait for idle
        @(posedge clk);
        unit.flush <= 1'b1;
        @(posedge clk);
        unit.flush <= 1'b0;
        @(posedge clk);
        while (!unit.idle) @(posedge clk);
        repeat (20) @(posedge clk);
        finish_stream(1);
      end else if (aborted) begin
        pulse_reset();
        finish_stream(1);
      end else begin
        fork
          begin
            wait (stream_closed);
          end
          begin
            repeat (2000) @(posedge clk);
          end
        join_any
        disable fork;
        @(posedge clk);
        finish_stream(0);
      end
      stream_open = 1'b0;
    end

    // Idle after the last stream
    repeat (4) @(posedge clk);
    check(unit.idle, "decoder idle at the end");
    $display("tb_vit L%0d: throughput %0d steps in %0d cycles at full rate, %0d stalls", LAYERS,
             full_rate_steps, full_rate_cycles, stall_cycles);
    check(stall_cycles == 0, $sformatf("%0d input stalls at full rate", stall_cycles));
    $display("tb_vit L%0d: longest final flush %0d cycles", LAYERS, max_flush);
    $display("tb_vit L%0d: low-noise-margin streams differ from the model in %0d of %0d bits",
             LAYERS, low_snr_mismatches, low_snr_bits);
    $fclose(dump);
    $fclose(file);
    done = 1'b1;
  end

endmodule
