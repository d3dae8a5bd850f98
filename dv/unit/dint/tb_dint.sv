// Demapper, deinterleaver and decoder chain testbench

`timescale 1ns / 1ps

module tb_dint;
  import kd_pkg::*;

  logic clk = 1'b0;
  int   passed_access;
  int   failed_access;
  int   passed_station;
  int   failed_station;
  logic done_access;
  logic done_station;

  always #15.625 clk = ~clk;

  // Access-point and station parameters
  tb_dint_lane #(
      .MAX_BW(BW_8MHZ),
      .LAYERS(2),
      .NAME  ("ap"),
      .SEED  (7)
  ) u_access (
      .clk(clk),
      .passed(passed_access),
      .failed(failed_access),
      .done(done_access)
  );

  tb_dint_lane #(
      .MAX_BW(BW_4MHZ),
      .LAYERS(1),
      .NAME  ("sta"),
      .SEED  (8)
  ) u_station (
      .clk(clk),
      .passed(passed_station),
      .failed(failed_station),
      .done(done_station)
  );

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("tb_dint: watchdog expired");
    $fatal(1, "tb_dint: %0d passed, %0d failed", passed_access + passed_station,
           failed_access + failed_station + 1);
  end

  initial begin
    wait (done_access && done_station);
    $display("tb_dint: %0d passed, %0d failed", passed_access + passed_station,
             failed_access + failed_station);
    if (failed_access + failed_station != 0) begin
      $fatal(1, "tb_dint: failures");
    end
    $finish;
  end

endmodule

module tb_dint_lane
  import kd_pkg::*;
#(
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned LAYERS = 2,
    parameter string NAME = "ap",
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int unsigned STEPS = 2 * LAYERS;
  localparam int unsigned MAX_REPORTS = 10;

  logic rst_n;
  kd_unit_if demap_unit ();
  kd_unit_if dint_unit ();
  kd_unit_if vit_unit ();
  kd_sig_if sig_result ();
  kd_cfg_t cfg;
  kd_eq_if tones ();
  kd_llr_if llrs ();
  kd_llr_if ldpc_llrs ();
  kd_code_if #(.STEPS(STEPS)) code ();
  kd_bit_if bits ();

  kd_demap u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .unit(demap_unit),
      .sig_result(sig_result),
      .in(tones),
      .out(llrs),
      .ldpc_out(ldpc_llrs)
  );

  // Take no LDPC beat, as every PPDU here is BCC
  assign ldpc_llrs.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && ldpc_llrs.valid) begin
      failed++;
      $display("tb_dint %s: FAIL LLR beat on the LDPC port", NAME);
    end
  end

  kd_dint #(
      .MAX_BW(MAX_BW),
      .STEPS (STEPS)
  ) u_dint (
      .clk(clk),
      .rst_n(rst_n),
      .unit(dint_unit),
      .sig_result(sig_result),
      .in(llrs),
      .out(code)
  );

  kd_vit #(
      .LAYERS(LAYERS)
  ) u_vit (
      .clk(clk),
      .rst_n(rst_n),
      .unit(vit_unit),
      .sig_result(sig_result),
      .in(code),
      .out(bits)
  );

  string build;
  int    llr_file;
  int    step_file;
  int    bit_file;
  int    random_state;
  int    llr_errors;
  int    step_errors;
  int    tones_checked;
  int    steps_checked;
  int    streams_checked;
  int    streams_expected;
  int    steps_expected;
  int    symbols_seen;
  int    symbols_expected;
  logic  settle;
  logic  checking;
  string received_bits;

  function automatic int draw(int limit);
    random_state = random_state * 1103515245 + 12345;
    return ((random_state >>> 8) & 32'h7fffff) % limit;
  endfunction

  task automatic check(logic condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_dint %s: FAIL %s", NAME, message);
    end
  endtask

  // Compare demapper output with the expected LLRs
  always @(posedge clk) begin
    if (rst_n && checking && llrs.valid && llrs.ready) begin
      int count;
      int value;
      void'($fscanf(llr_file, "%d", count));
      if (int'(llrs.count) != count) begin
        llr_errors++;
        if (llr_errors < MAX_REPORTS)
          $display(
              "tb_dint %s: tone %0d count %0d, expected %0d", NAME, tones_checked, llrs.count, count
          );
      end
      for (int position = 0; position < count; position++) begin
        void'($fscanf(llr_file, "%d", value));
        if (int'(llrs.llr[position]) != value) begin
          llr_errors++;
          if (llr_errors < MAX_REPORTS) begin
            $display("tb_dint %s: tone %0d bit %0d LLR %0d, expected %0d", NAME, tones_checked,
                     position, llrs.llr[position], value);
          end
        end
      end
      tones_checked++;
    end
  end

  // Compare depunctured steps in code order
  always @(posedge clk) begin
    if (rst_n && checking && code.valid && code.ready) begin
      int expected_a;
      int expected_b;
      for (int step = 0; step < int'(code.count); step++) begin
        void'($fscanf(step_file, "%d %d", expected_a, expected_b));
        if (int'(code.llr_a[step]) != expected_a || int'(code.llr_b[step]) != expected_b) begin
          step_errors++;
          if (step_errors < MAX_REPORTS) begin
            $display("tb_dint %s: step %0d (%0d, %0d), expected (%0d, %0d)", NAME, steps_checked,
                     code.llr_a[step], code.llr_b[step], expected_a, expected_b);
          end
        end
        steps_checked++;
      end
      if (code.symbol_last) symbols_seen++;
    end
  end

  // Compare decoded bits per stream
  always @(posedge clk) begin
    if (rst_n && checking && bits.valid) begin
      for (int position = 0; position < int'(bits.count); position++) begin
        received_bits = {received_bits, bits.bits[position] ? "1" : "0"};
      end
      if (bits.last) begin
        string expected;
        void'($fscanf(bit_file, "%s", expected));
        check(received_bits == expected, $sformatf(
              "stream %0d: %0d bits decoded, %0d expected, contents %s",
              streams_checked,
              received_bits.len(),
              expected.len(),
              received_bits == expected ? "equal" : "differ"
              ));
        received_bits = "";
        streams_checked++;
      end
    end
  end

  // Drop enables now and then to back-pressure the chain
  always @(posedge clk) begin
    if (rst_n && !settle) begin
      vit_unit.enable  <= (draw(10) != 0);
      dint_unit.enable <= (draw(16) != 0);
    end
  end

  // Send tones, flush all three units in mid-traffic, then reset in mid-traffic
  task automatic prelude(int main_file);
    int file;
    int count;
    int fields[10];
    logic skipping;
    int stall_cycles;
    string line;
    file = $fopen({build, "/", NAME, "_tones.txt"}, "r");
    void'($fscanf(file, "%d", count));
    for (int field = 0; field < 7; field++) void'($fscanf(file, "%d", fields[field]));
    for (int index = 0; index < count + 1; index++) void'($fgets(line, file));
    sig_result.ctx.bw <= kd_bw_e'(fields[1]);
    sig_result.ctx.rate <= kd_rate_e'(fields[2]);
    sig_result.ctx.n_data_bits <= DATA_BITS_W'(fields[4]);
    skipping = 1'b0;
    for (int index = 0; index < 400; index++) begin
      for (int field = 0; field < 10; field++) void'($fscanf(file, "%d", fields[field]));

      // Resume at a symbol boundary after the flush, as the equalizer would
      if (skipping) begin
        skipping = !fields[5][0];
        continue;
      end
      tones.valid <= 1'b1;
      tones.re <= EQ_W'(fields[0]);
      tones.im <= EQ_W'(fields[1]);
      tones.csi <= CSI_W'(fields[2]);
      tones.modulation <= kd_mod_e'(fields[3]);
      tones.sig_mode <= fields[4][0];
      tones.symbol_last <= fields[5][0];
      cfg.bw <= kd_bw_e'(fields[9]);
      tones.tag <= '{
          sym: kd_sym_e'(fields[6]),
          data_index: DATA_INDEX_W'(fields[7]),
          tag: TAG_W'(fields[8])
      };
      @(posedge clk);
      while (!tones.ready) @(posedge clk);
      if (index == 150) begin
        // Stall the decoder until the demapper and the deinterleaver both hold a beat
        settle = 1'b1;
        vit_unit.enable   <= 1'b0;
        dint_unit.enable  <= 1'b1;
        tones.symbol_last <= 1'b0;
        stall_cycles = 0;
        while (!(llrs.valid && !llrs.ready && code.valid) && stall_cycles < 2000) begin
          @(posedge clk);
          stall_cycles++;
        end
        check(stall_cycles < 2000, "demapper and deinterleaver beats stalled before the flush");

        // Flush with both beats stalled, as the receiver does after an early end
        tones.valid <= 1'b0;
        demap_unit.flush <= 1'b1;
        dint_unit.flush <= 1'b1;
        vit_unit.flush <= 1'b1;
        vit_unit.enable <= 1'b1;
        @(posedge clk);
        demap_unit.flush <= 1'b0;
        dint_unit.flush  <= 1'b0;
        vit_unit.flush   <= 1'b0;
        #1;
        check(!llrs.valid && !code.valid, "stalled beats dropped by the flush");
        repeat (3) @(posedge clk);
        check(demap_unit.idle && dint_unit.idle && vit_unit.idle,
              "chain idle three cycles after a flush in mid-traffic");
        settle   = 1'b0;
        skipping = 1'b1;
      end
    end

    // Reset with tones still offered
    tones.valid <= 1'b1;
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!tones.ready && !llrs.valid && !code.valid && !bits.valid, "ports quiet during reset");
    end
    $fclose(file);
    checking = 1'b1;
    rst_n <= 1'b1;
  endtask

  initial begin
    int file;
    int ppdu_total;
    int tone_total;
    int context_tag[32];
    int context_bw[32];
    int context_rate[32];
    int context_modulation[32];
    int context_bits[32];
    int context_tones[32];
    int context_mcs[32];
    int width;
    int llr_beats;
    int re;
    int im;
    int csi;
    int modulation;
    int sig;
    int last;
    int symbol_type;
    int data_index;
    int tag;
    int ppdu;

    passed = 0;
    failed = 0;
    done = 1'b0;
    settle = 1'b0;
    checking = 1'b0;
    random_state = SEED;
    llr_errors = 0;
    step_errors = 0;
    tones_checked = 0;
    steps_checked = 0;
    streams_checked = 0;
    symbols_seen = 0;
    received_bits = "";
    rst_n = 1'b0;
    demap_unit.tag = '0;
    demap_unit.enable = 1'b1;
    demap_unit.flush = 1'b0;
    dint_unit.enable = 1'b1;
    dint_unit.flush = 1'b0;
    dint_unit.tag = '0;
    vit_unit.enable = 1'b1;
    vit_unit.flush = 1'b0;
    vit_unit.tag = '0;
    sig_result.done = 1'b0;
    sig_result.crc_ok = 1'b1;
    sig_result.supported = 1'b1;
    sig_result.id_match = 1'b1;
    sig_result.end_valid = 1'b0;
    sig_result.end_index = '0;
    sig_result.data_start = '0;
    sig_result.fields = '0;
    sig_result.ctx = '0;
    cfg = '0;
    tones.valid = 1'b0;
    tones.re = '0;
    tones.im = '0;
    tones.csi = '0;
    tones.modulation = MOD_BPSK;
    tones.sig_mode = 1'b0;
    tones.symbol_last = 1'b0;
    tones.tag = '0;

    if (!$value$plusargs("build=%s", build)) build = ".";
    file = $fopen({build, "/", NAME, "_tones.txt"}, "r");
    llr_file = $fopen({build, "/", NAME, "_llrs.txt"}, "r");
    step_file = $fopen({build, "/", NAME, "_steps.txt"}, "r");
    bit_file = $fopen({build, "/", NAME, "_bits.txt"}, "r");
    if (file == 0 || llr_file == 0 || step_file == 0 || bit_file == 0) begin
      $fatal(1, "tb_dint: vector files for %s missing in %s", NAME, build);
    end
    void'($fscanf(file, "%d", ppdu_total));
    for (int index = 0; index < ppdu_total; index++) begin
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d",
          context_tag[index],
          context_bw[index],
          context_rate[index],
          context_modulation[index],
          context_bits[index],
          context_tones[index],
          context_mcs[index]
      ));
    end
    void'($fscanf(file, "%d", tone_total));
    void'($fscanf(llr_file, "%d", llr_beats));
    void'($fscanf(step_file, "%d %d", steps_expected, symbols_expected));
    void'($fscanf(bit_file, "%d", streams_expected));
    $display("tb_dint %s: %0d PPDUs, %0d tones, %0d steps, %0d bit streams", NAME, ppdu_total,
             tone_total, steps_expected, streams_expected);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    prelude(file);

    ppdu = -1;
    for (int index = 0; index < tone_total; index++) begin
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d",
          re,
          im,
          csi,
          modulation,
          sig,
          last,
          symbol_type,
          data_index,
          tag,
          width
      ));

      // Publish the PPDU context before its data, as the SIG parser would
      if (!sig && (ppdu < 0 || context_tag[ppdu] != tag || sig_result.ctx.tag != TAG_W'(tag))) begin
        ppdu++;
        sig_result.ctx.tag <= TAG_W'(tag);
        sig_result.ctx.bw <= kd_bw_e'(context_bw[ppdu]);
        sig_result.ctx.rate <= kd_rate_e'(context_rate[ppdu]);
        sig_result.ctx.modulation <= kd_mod_e'(context_modulation[ppdu]);
        sig_result.ctx.n_data_bits <= DATA_BITS_W'(context_bits[ppdu]);
        sig_result.ctx.mcs <= MCS_W'(context_mcs[ppdu]);
        $display("tb_dint %s: PPDU %0d data, width code %0d, rate code %0d", NAME, ppdu,
                 context_bw[ppdu], context_rate[ppdu]);
      end

      if (index > 0 && draw(6) == 0) begin
        tones.valid <= 1'b0;
        repeat (1 + draw(3)) @(posedge clk);
      end
      tones.valid <= 1'b1;
      tones.re <= EQ_W'(re);
      tones.im <= EQ_W'(im);
      tones.csi <= CSI_W'(csi);
      tones.modulation <= kd_mod_e'(modulation);
      tones.sig_mode <= sig[0];
      tones.symbol_last <= last[0];
      cfg.bw <= kd_bw_e'(width);
      tones.tag <= '{
          sym: kd_sym_e'(symbol_type),
          data_index: DATA_INDEX_W'(data_index),
          tag: TAG_W'(tag)
      };
      @(posedge clk);
      while (!tones.ready) @(posedge clk);
    end
    tones.valid <= 1'b0;

    // Wait for the last decoded stream
    fork
      wait (streams_checked == streams_expected && steps_checked == steps_expected);
      repeat (20000) @(posedge clk);
    join_any
    disable fork;
    repeat (10) @(posedge clk);
    settle = 1'b1;
    @(posedge clk);
    vit_unit.enable  <= 1'b1;
    dint_unit.enable <= 1'b1;
    repeat (2) @(posedge clk);

    check(streams_checked == streams_expected, $sformatf(
          "%0d of %0d decoded streams seen", streams_checked, streams_expected));
    check(tones_checked == llr_beats && llr_errors == 0, $sformatf(
          "%0d demapper beats of %0d tones, %0d expected, %0d LLR mismatches",
          tones_checked,
          tone_total,
          llr_beats,
          llr_errors
          ));
    check(steps_checked == steps_expected && step_errors == 0, $sformatf(
          "%0d code steps, %0d expected, %0d mismatches", steps_checked, steps_expected, step_errors
          ));
    check(symbols_seen == symbols_expected, $sformatf(
          "%0d symbol ends, %0d expected", symbols_seen, symbols_expected));
    check(demap_unit.idle && dint_unit.idle && vit_unit.idle, "chain idle at the end");
    $display("tb_dint %s: %0d tones, %0d steps, %0d symbol ends, %0d streams checked", NAME,
             tones_checked, steps_checked, symbols_seen, streams_checked);
    done = 1'b1;
  end

endmodule
