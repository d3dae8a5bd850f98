// Demapper port steering testbench

`timescale 1ns / 1ps

module tb_demap;
  import kd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned MAX_TONES = 4096;
  localparam int unsigned TONE_FIELDS = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  kd_cfg_t cfg;
  kd_unit_if unit ();
  kd_sig_if sig_result ();
  kd_eq_if tones ();
  kd_llr_if out ();
  kd_llr_if ldpc_out ();

  kd_demap dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .unit(unit),
      .sig_result(sig_result),
      .in(tones),
      .out(out),
      .ldpc_out(ldpc_out)
  );

  always #15.625 clk = ~clk;

  int    passed = 0;
  int    failed = 0;
  int    cycle = 0;
  int    reports = 0;
  string build;
  int    beat_file;
  int    beats_expected;
  int    beats_seen = 0;
  int    ldpc_beats = 0;
  int    stalled_ldpc = 0;
  int    stalled_out = 0;
  logic  checking = 1'b0;
  logic  random_ready = 1'b1;
  int    random_state = 99;
  int    tone_count;
  int    tone_fields[MAX_TONES][TONE_FIELDS];
  int    ldpc_llrs[16];
  int    ldpc_llrs_seen[16];

  function automatic int draw(int limit);
    random_state = random_state * 1103515245 + 12345;
    return ((random_state >>> 8) & 32'h7fffff) % limit;
  endfunction

  task automatic check(logic condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_demap: FAIL [%0d] %s", cycle, message);
    end
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_demap: watchdog expired");
      $fatal(1, "tb_demap: %0d passed, %0d failed", passed, failed + 1);
    end
  end

  // Stall both ports at random, the LDPC port in longer runs
  always @(posedge clk) begin
    if (random_ready) begin
      out.ready <= (draw(4) != 0);
      if (ldpc_out.ready) begin
        ldpc_out.ready <= (draw(6) != 0);
      end else begin
        ldpc_out.ready <= (draw(3) == 0);
      end
    end
  end

  // Compare every beat with the next expected one
  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (out.valid && !out.ready) stalled_out++;
      if (ldpc_out.valid && !ldpc_out.ready) stalled_ldpc++;
      if (out.valid && ldpc_out.valid) begin
        check(1'b0, "both ports valid");
      end
      if ((out.valid && out.ready) || (ldpc_out.valid && ldpc_out.ready)) begin
        int   port;
        int   count;
        int   last;
        int   symbol_type;
        int   data_index;
        int   tag;
        int   value;
        logic ldpc_beat;
        logic match;
        ldpc_beat = ldpc_out.valid && ldpc_out.ready;
        void'($fscanf(
            beat_file, "%d %d %d %d %d %d", port, count, last, symbol_type, data_index, tag
        ));
        match = (port == int'(ldpc_beat));
        if (ldpc_beat) begin
          match = match && int'(ldpc_out.count) == count && int'(ldpc_out.symbol_last) == last &&
              int'(ldpc_out.tag.sym) == symbol_type && int'(ldpc_out.tag.data_index) == data_index &&
              int'(ldpc_out.tag.tag) == tag && !ldpc_out.sig_mode;
          ldpc_llrs_seen[tag] += int'(ldpc_out.count);
        end else begin
          match = match && int'(out.count) == count && int'(out.symbol_last) == last &&
              int'(out.tag.sym) == symbol_type && int'(out.tag.data_index) == data_index &&
              int'(out.tag.tag) == tag;
        end
        for (int index = 0; index < count; index++) begin
          void'($fscanf(beat_file, "%d", value));
          if (ldpc_beat) begin
            match = match && int'(ldpc_out.llr[index]) == value;
          end else begin
            match = match && int'(out.llr[index]) == value;
          end
        end
        if (!match && reports < MAX_REPORTS) begin
          reports++;
          $display("tb_demap: beat %0d on port %0d differs from the expected beat on port %0d",
                   beats_seen, ldpc_beat, port);
        end
        check(match, $sformatf("beat %0d", beats_seen));
        beats_seen++;
        if (ldpc_beat) ldpc_beats++;
      end
    end
  end

  // Offer one tone and wait until it is taken
  task automatic send_tone(int index);
    tones.valid <= 1'b1;
    tones.re <= EQ_W'(tone_fields[index][0]);
    tones.im <= EQ_W'(tone_fields[index][1]);
    tones.csi <= CSI_W'(tone_fields[index][2]);
    tones.modulation <= kd_mod_e'(tone_fields[index][3]);
    tones.sig_mode <= tone_fields[index][4][0];
    tones.symbol_last <= tone_fields[index][5][0];
    tones.tag <= '{
        sym: kd_sym_e'(tone_fields[index][6]),
        data_index: DATA_INDEX_W'(tone_fields[index][7]),
        tag: TAG_W'(tone_fields[index][8])
    };
    sig_result.ctx.ldpc <= tone_fields[index][9][0];
    sig_result.ctx.tag <= TAG_W'(tone_fields[index][10]);
    sig_result.ctx.mcs <= MCS_W'(tone_fields[index][11]);
    sig_result.ctx.bw <= kd_bw_e'(tone_fields[index][12]);
    cfg.bw <= kd_bw_e'(tone_fields[index][13]);
    @(posedge clk);
    while (!tones.ready) @(posedge clk);
  endtask

  task automatic read_inputs();
    int file;
    int summary_count;
    int tag;
    int ldpc;
    int count;
    file = $fopen({build, "/demap_tones.txt"}, "r");
    check(file != 0, "tone file opened");
    void'($fscanf(file, "%d", tone_count));
    for (int index = 0; index < tone_count; index++) begin
      for (int field = 0; field < TONE_FIELDS; field++) begin
        void'($fscanf(file, "%d", tone_fields[index][field]));
      end
    end
    $fclose(file);
    file = $fopen({build, "/demap_ppdus.txt"}, "r");
    void'($fscanf(file, "%d", summary_count));
    for (int index = 0; index < 16; index++) begin
      ldpc_llrs[index] = 0;
      ldpc_llrs_seen[index] = 0;
    end
    for (int index = 0; index < summary_count; index++) begin
      void'($fscanf(file, "%d %d %d", tag, ldpc, count));
      ldpc_llrs[tag] += count;
    end
    $fclose(file);
    beat_file = $fopen({build, "/demap_beats.txt"}, "r");
    void'($fscanf(beat_file, "%d", beats_expected));
  endtask

  // Stall an LDPC beat in both stages, then flush it
  task automatic flush_stalled();
    int waited;
    $display("tb_demap: flush with an LDPC beat stalled");
    random_ready <= 1'b0;
    @(posedge clk);
    ldpc_out.ready <= 1'b0;
    out.ready <= 1'b1;
    sig_result.ctx.ldpc <= 1'b1;
    sig_result.ctx.tag <= 4'd9;
    sig_result.ctx.bw <= BW_2MHZ;
    cfg.bw <= BW_2MHZ;
    tones.valid <= 1'b1;
    tones.sig_mode <= 1'b0;
    tones.modulation <= MOD_QPSK;
    tones.tag <= '{sym: SYM_DATA, data_index: '0, tag: 4'd9};
    waited = 0;
    @(posedge clk);
    while (tones.ready && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    check(!tones.ready && ldpc_out.valid && !out.valid,
          "LDPC port stall reaches the equalizer with both stages full");
    tones.valid <= 1'b0;
    unit.flush  <= 1'b1;
    @(posedge clk);
    unit.flush <= 1'b0;
    #1;
    check(!ldpc_out.valid && !out.valid && unit.idle, "flush drops the stalled beats");
    random_ready <= 1'b1;
  endtask

  // Reset with a tone offered, then offer one in the first cycle after reset
  task automatic reset_mid_traffic();
    $display("tb_demap: reset in mid-traffic");
    random_ready <= 1'b0;
    @(posedge clk);
    ldpc_out.ready <= 1'b0;
    tones.valid <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1;
      check(!tones.ready && !out.valid && !ldpc_out.valid, "ports quiet during reset");
    end
    rst_n <= 1'b1;
    sig_result.ctx.ldpc <= 1'b1;
    sig_result.ctx.bw <= BW_2MHZ;
    tones.sig_mode <= 1'b0;
    #1;
    check(tones.ready, "tone taken in the first cycle after reset");
    @(posedge clk);
    tones.valid <= 1'b0;
    @(posedge clk);
    #1;
    check(ldpc_out.valid && !out.valid, "tone after reset reaches the LDPC port");
    ldpc_out.ready <= 1'b1;
    @(posedge clk);
    #1;
    check(!ldpc_out.valid && unit.idle, "LDPC port drained after reset");
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build)) build = ".";
    unit.enable = 1'b1;
    unit.flush = 1'b0;
    unit.tag = '0;
    sig_result.ctx = '0;
    cfg = '0;
    tones.valid = 1'b0;
    out.ready = 1'b1;
    ldpc_out.ready = 1'b1;
    read_inputs();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    checking <= 1'b1;
    @(posedge clk);

    // Play every tone with random gaps
    $display("tb_demap: %0d tones of BCC and LDPC PPDUs at 2 and 1 MHz under random stalls",
             tone_count);
    for (int index = 0; index < tone_count; index++) begin
      send_tone(index);
      if (draw(8) == 0) begin
        tones.valid <= 1'b0;
        repeat (1 + draw(4)) @(posedge clk);
      end
    end
    tones.valid <= 1'b0;
    repeat (50) @(posedge clk);
    check(beats_seen == beats_expected, $sformatf(
          "%0d beats seen, %0d expected", beats_seen, beats_expected));
    check(stalled_ldpc > 0 && stalled_out > 0, $sformatf(
          "both ports stalled (%0d and %0d cycles)", stalled_out, stalled_ldpc));
    for (int tag = 0; tag < 16; tag++) begin
      check(ldpc_llrs_seen[tag] == ldpc_llrs[tag], $sformatf(
            "tag %0d: %0d LLRs on the LDPC port, %0d expected",
            tag,
            ldpc_llrs_seen[tag],
            ldpc_llrs[tag]
            ));
    end
    $display("tb_demap: %0d beats, %0d on the LDPC port", beats_seen, ldpc_beats);
    checking <= 1'b0;

    flush_stalled();
    reset_mid_traffic();

    $display("tb_demap: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_demap: failures");
    end
    $finish;
  end

endmodule
