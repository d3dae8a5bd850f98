// SIG parser unit testbench

module tb_sig;
  import kd_pkg::*;

  localparam int unsigned NO_EVENT = 7;
  localparam int unsigned WATCHDOG_CYCLES = 200;
  localparam int unsigned OFFSET_NONE = 0;
  localparam int unsigned OFFSET_OWN = 1;
  localparam int unsigned OFFSET_OTHER = 2;
  localparam int unsigned OFFSET_OWN_THEN_OTHER = 3;
  localparam int unsigned OFFSET_STALE_MISSING = 4;
  localparam int unsigned OFFSET_STALE_LATE_PARSE = 5;
  localparam int unsigned OFFSET_STALE_LATE_DONE = 6;
  localparam int unsigned OFFSET_DISABLED = 7;
  localparam int unsigned PARAMS_SKIP = 0;
  localparam int unsigned PARAMS_MODEL = 1;
  localparam int unsigned PARAMS_ZERO = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  kd_cfg_t cfg;
  string build_dir;
  int passed = 0;
  int failed = 0;

  always #5 clk = !clk;

  kd_unit_if unit_ap ();
  kd_unit_if unit_sta ();
  kd_table_if tables ();
  kd_det_if detection ();
  kd_sto_if timing_offset ();
  kd_eq_status_if eq_status ();
  kd_bit_if bits ();
  kd_sig_if result_ap ();
  kd_sig_if result_sta ();
  kd_event_if event_ap ();
  kd_event_if event_sta ();

  // Access-point and station parameter sets side by side
  kd_sig #(
      .MAX_BW (BW_8MHZ),
      .MAX_MCS(9)
  ) u_sig_ap (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit_ap),
      .cfg(cfg),
      .tables(tables),
      .detection(detection),
      .timing_offset(timing_offset),
      .eq_status(eq_status),
      .bits(bits),
      .result(result_ap),
      .event_out(event_ap)
  );

  kd_sig #(
      .MAX_BW (BW_4MHZ),
      .MAX_MCS(7)
  ) u_sig_sta (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit_sta),
      .cfg(cfg),
      .tables(tables),
      .detection(detection),
      .timing_offset(timing_offset),
      .eq_status(eq_status),
      .bits(bits),
      .result(result_sta),
      .event_out(event_sta)
  );

  assign unit_sta.enable = unit_ap.enable;
  assign unit_sta.flush = unit_ap.flush;
  assign unit_sta.tag = unit_ap.tag;

  // Expected values of one build
  typedef struct {
    int supported;
    int id_match;
    int end_valid;
    int end_index;
    int data_start;
    int n_sym;
    int n_dbps;
    int n_data_bits;
    int event_code;
  } expect_t;

  // Expected LDPC flag and codeword layout, the same in both builds
  typedef struct {
    int ldpc;
    int mode;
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
  } layout_expect_t;

  // Captured result of one build
  typedef struct {
    logic done_seen;
    logic crc_ok;
    logic supported;
    logic id_match;
    logic end_valid;
    logic [INDEX_W-1:0] end_index;
    logic [INDEX_W-1:0] data_start;
    kd_ppdu_ctx_t ctx;
    int event_code;
    logic [TAG_W-1:0] event_tag;
  } capture_t;

  capture_t seen[2];

  // Cycles from the last SIG beat to done, the fewest seen
  int since_last_bit = -1;
  int fewest_cycles = 1 << 30;

  always @(posedge clk) begin
    if (bits.valid && bits.last && bits.sig_mode) since_last_bit <= 1;
    else if (since_last_bit > 0) since_last_bit <= since_last_bit + 1;
    if (result_ap.done && since_last_bit > 0) begin
      if (since_last_bit < fewest_cycles) fewest_cycles = since_last_bit;
      since_last_bit <= -1;
    end
  end

  task automatic capture_clear();
    for (int b = 0; b < 2; b++) begin
      seen[b].done_seen  = 1'b0;
      seen[b].event_code = NO_EVENT;
    end
  endtask

  always @(posedge clk) begin
    if (result_ap.done) begin
      seen[0].done_seen <= 1'b1;
      seen[0].crc_ok <= result_ap.crc_ok;
      seen[0].supported <= result_ap.supported;
      seen[0].id_match <= result_ap.id_match;
      seen[0].end_valid <= result_ap.end_valid;
      seen[0].end_index <= result_ap.end_index;
      seen[0].data_start <= result_ap.data_start;
      seen[0].ctx <= result_ap.ctx;
    end
    if (event_ap.valid) begin
      seen[0].event_code <= int'(event_ap.event_code);
      seen[0].event_tag  <= event_ap.tag;
    end
    if (result_sta.done) begin
      seen[1].done_seen <= 1'b1;
      seen[1].crc_ok <= result_sta.crc_ok;
      seen[1].supported <= result_sta.supported;
      seen[1].id_match <= result_sta.id_match;
      seen[1].end_valid <= result_sta.end_valid;
      seen[1].end_index <= result_sta.end_index;
      seen[1].data_start <= result_sta.data_start;
      seen[1].ctx <= result_sta.ctx;
    end
    if (event_sta.valid) begin
      seen[1].event_code <= int'(event_sta.event_code);
      seen[1].event_tag  <= event_sta.tag;
    end
  end

  // CRC configuration of each SIG length, chosen by the width as the controller does
  kd_crc_cfg_t crc_wide;
  kd_crc_cfg_t crc_narrow;

  // Load the layout and CRC tables
  task automatic load_tables();
    int file;
    int width;
    int offset;
    int crc;
    file = $fopen({build_dir, "/sig_tables.txt"}, "r");
    if (file == 0) $fatal(1, "tb_sig: cannot open sig_tables.txt");
    for (int fmt = 0; fmt < SIG_FORMATS; fmt++) begin
      for (int field = 0; field < SIG_FIELDS; field++) begin
        if ($fscanf(file, "%h %h", width, offset) != 2) $fatal(1, "tb_sig: bad table line");
        tables.sig_layout[fmt][field].width  = 4'(width);
        tables.sig_layout[fmt][field].offset = 6'(offset);
      end
    end
    if ($fscanf(file, "%h", crc) != 1) $fatal(1, "tb_sig: bad CRC line");
    crc_wide = kd_crc_cfg_t'(crc[29:0]);
    if ($fscanf(file, "%h", crc) != 1) $fatal(1, "tb_sig: bad 1 MHz CRC line");
    crc_narrow = kd_crc_cfg_t'(crc[29:0]);
    tables.crc <= crc_wide;
    $fclose(file);
  endtask

  task automatic idle_inputs();
    bits.valid <= 1'b0;
    bits.sig_mode <= 1'b0;
    bits.last <= 1'b0;
    bits.count <= '0;
    bits.bits <= '0;
    bits.tag <= '0;
    detection.detect <= 1'b0;
    timing_offset.valid <= 1'b0;
    eq_status.format_valid <= 1'b0;
    unit_ap.flush <= 1'b0;
  endtask

  // Send one timing offset pulse with the unit enabled, as the controller does, and often
  // disable the unit in the cycles around it
  task automatic send_offset(input int value, input logic [TAG_W-1:0] tag);
    if ($urandom_range(0, 3) != 0) begin
      unit_ap.enable <= 1'b0;
      repeat ($urandom_range(1, 2)) @(posedge clk);
    end
    unit_ap.enable <= 1'b1;
    timing_offset.offset <= STO_W'(value);
    timing_offset.tag <= tag;
    timing_offset.valid <= 1'b1;
    @(posedge clk);
    timing_offset.valid <= 1'b0;
    if ($urandom_range(0, 3) != 0) begin
      unit_ap.enable <= 1'b0;
      repeat ($urandom_range(1, 2)) @(posedge clk);
    end
    unit_ap.enable <= 1'b1;
  endtask

  // Send the own offset with the unit disabled, which must not take it
  task automatic send_offset_disabled(input int value, input logic [TAG_W-1:0] tag);
    unit_ap.enable <= 1'b0;
    @(posedge clk);
    timing_offset.offset <= STO_W'(value);
    timing_offset.tag <= tag;
    timing_offset.valid <= 1'b1;
    @(posedge clk);
    timing_offset.valid <= 1'b0;
    @(posedge clk);
    unit_ap.enable <= 1'b1;
  endtask

  // Send the offsets of one case before its SIG
  task automatic send_offsets(input int mode, input int value, input logic [TAG_W-1:0] tag);
    logic [TAG_W-1:0] other;
    other = tag + TAG_W'($urandom_range(1, (1 << TAG_W) - 1));
    case (mode)
      OFFSET_OWN: send_offset(value, tag);
      OFFSET_OTHER: send_offset(value, other);
      OFFSET_OWN_THEN_OTHER: begin
        send_offset(value, tag);
        send_offset(-value - 1, other);
      end
      OFFSET_DISABLED: send_offset_disabled(value, tag);
      default: ;
    endcase
  endtask

  // Detect a PPDU with the previous tag, send its offset and abandon it before its SIG
  task automatic abandon_previous(input int value, input logic [TAG_W-1:0] tag);
    unit_ap.enable <= 1'b0;
    unit_ap.tag <= tag - 1'b1;
    detection.stf_end <= INDEX_W'($urandom());
    detection.detect <= 1'b1;
    @(posedge clk);
    detection.detect <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    send_offset(-value - 1, tag - 1'b1);
    unit_ap.enable <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    unit_ap.tag <= tag;
    unit_ap.enable <= 1'b1;
  endtask

  // Report the STF end, with a detection pulse or on the port alone
  task automatic detect_ppdu(input int stf_end, input bit use_detect);
    detection.stf_end <= INDEX_W'(stf_end);
    if (use_detect) begin
      detection.detect <= 1'b1;
      @(posedge clk);
      detection.detect <= 1'b0;
    end
  endtask

  // Drive one SIG: format and its 48 or 36 bits in random beats
  task automatic drive_sig(input logic [SIG_BITS-1:0] word, input int fmt, input bit late_format,
                           input int stop_after);
    int position;
    int count;
    int length;
    length = (fmt == FMT_1M) ? SIG_1M_BITS : SIG_BITS;
    if (!late_format) begin
      eq_status.format <= kd_fmt_e'(fmt);
      eq_status.format_valid <= 1'b1;
      @(posedge clk);
      eq_status.format_valid <= 1'b0;
    end
    position = 0;
    while (position < length && position < stop_after) begin
      count = $urandom_range(1, MAX_BITS_PER_BEAT);
      if (position + count > length) count = length - position;
      // Hold the enable low now and then, nothing may move
      if ($urandom_range(0, 5) == 0) begin
        bits.valid <= 1'b0;
        unit_ap.enable <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        unit_ap.enable <= 1'b1;
      end
      bits.valid <= 1'b1;
      bits.sig_mode <= 1'b1;
      bits.count <= BEAT_COUNT_W'(count);
      bits.bits <= MAX_BITS_PER_BEAT'(word >> position);
      bits.last <= position + count == length;
      @(posedge clk);
      position += count;
      if ($urandom_range(0, 1) == 0 || position >= length || position >= stop_after) begin
        bits.valid <= 1'b0;
        bits.last  <= 1'b0;
        @(posedge clk);
      end
    end
    if (late_format && stop_after >= length) begin
      repeat (3) @(posedge clk);
      eq_status.format <= kd_fmt_e'(fmt);
      eq_status.format_valid <= 1'b1;
      @(posedge clk);
      eq_status.format_valid <= 1'b0;
    end
  endtask

  function automatic string compare(input int build, input logic [TAG_W-1:0] tag, input int crc_ok,
                                    input expect_t expected);
    string problem;
    capture_t got;
    got = seen[build];
    problem = "";
    if (!got.done_seen) problem = "no done";
    else if (int'(got.crc_ok) != crc_ok) problem = $sformatf("crc_ok %0d", got.crc_ok);
    else if (int'(got.supported) != expected.supported)
      problem = $sformatf("supported %0d", got.supported);
    else if (crc_ok != 0 && int'(got.id_match) != expected.id_match)
      problem = $sformatf("id_match %0d", got.id_match);
    else if (int'(got.end_valid) != expected.end_valid)
      problem = $sformatf("end_valid %0d", got.end_valid);
    else if (expected.end_valid != 0 && int'(got.end_index) != expected.end_index)
      problem = $sformatf("end_index %06x, expected %06x", got.end_index, expected.end_index);
    else if (expected.end_valid != 0 && int'(got.data_start) != expected.data_start)
      problem = $sformatf("data_start %06x, expected %06x", got.data_start, expected.data_start);
    else if (expected.end_valid != 0 && int'(got.ctx.n_sym) != expected.n_sym)
      problem = $sformatf("n_sym %0d, expected %0d", got.ctx.n_sym, expected.n_sym);
    else if (expected.supported != 0 && int'(got.ctx.n_dbps) != expected.n_dbps)
      problem = $sformatf("n_dbps %0d", got.ctx.n_dbps);
    else if (expected.supported != 0 && int'(got.ctx.n_data_bits) != expected.n_data_bits)
      problem = $sformatf(
          "n_data_bits %0d, expected %0d", got.ctx.n_data_bits, expected.n_data_bits
      );
    else if (got.ctx.tag != tag) problem = "ctx tag";
    else if (got.event_code != expected.event_code)
      problem = $sformatf("event %0d, expected %0d", got.event_code, expected.event_code);
    else if (got.event_code != NO_EVENT && got.event_tag != tag) problem = "event tag";
    if (problem != "") problem = {build == 0 ? string'("ap") : string'("sta"), " build ", problem};
    return problem;
  endfunction

  function automatic string compare_layout(input int build, input layout_expect_t expected);
    string problem;
    kd_ldpc_params_t got;
    got = seen[build].ctx.ldpc_params;
    problem = "";
    if (int'(seen[build].ctx.ldpc) != expected.ldpc) problem = "ctx.ldpc";
    else if (expected.mode == PARAMS_ZERO && got != '0) problem = "ldpc_params not zero";
    else if (expected.mode == PARAMS_MODEL) begin
      if (int'(got.length) != expected.length) problem = $sformatf("length %0d", got.length);
      else if (int'(got.n_cw) != expected.n_cw)
        problem = $sformatf("n_cw %0d, expected %0d", got.n_cw, expected.n_cw);
      else if (int'(got.shorten_base) != expected.shorten_base ||
               int'(got.shorten_extra) != expected.shorten_extra)
        problem = $sformatf(
            "shorten %0d+%0d, expected %0d+%0d",
            got.shorten_base,
            got.shorten_extra,
            expected.shorten_base,
            expected.shorten_extra
        );
      else if (int'(got.puncture_base) != expected.puncture_base ||
               int'(got.puncture_extra) != expected.puncture_extra)
        problem = $sformatf(
            "puncture %0d+%0d, expected %0d+%0d",
            got.puncture_base,
            got.puncture_extra,
            expected.puncture_base,
            expected.puncture_extra
        );
      else if (int'(got.repeat_base) != expected.repeat_base ||
               int'(got.repeat_extra) != expected.repeat_extra)
        problem = $sformatf(
            "repeat %0d+%0d, expected %0d+%0d",
            got.repeat_base,
            got.repeat_extra,
            expected.repeat_base,
            expected.repeat_extra
        );
      else if (int'(got.n_pld) != expected.n_pld)
        problem = $sformatf("n_pld %0d, expected %0d", got.n_pld, expected.n_pld);
      else if (int'(got.n_avbits) != expected.n_avbits)
        problem = $sformatf("n_avbits %0d, expected %0d", got.n_avbits, expected.n_avbits);
    end
    if (problem != "") problem = {build == 0 ? string'("ap") : string'("sta"), " build ", problem};
    return problem;
  endfunction

  // Report one case over both builds
  task automatic check(input string name, input logic [TAG_W-1:0] tag, input int crc_ok,
                       input expect_t expected[2], input layout_expect_t layout);
    string problem;
    problem = compare(0, tag, crc_ok, expected[0]);
    if (problem == "") problem = compare(1, tag, crc_ok, expected[1]);
    if (problem == "" && seen[0].done_seen) problem = compare_layout(0, layout);
    if (problem == "" && seen[1].done_seen) problem = compare_layout(1, layout);
    if (problem == "") begin
      passed++;
      $display("check: %s: PASS", name);
    end else begin
      failed++;
      $display("check: %s: FAIL %s", name, problem);
    end
  endtask

  task automatic wait_done();
    int cycles;
    cycles = 0;
    while (!(seen[0].done_seen && seen[1].done_seen) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    @(posedge clk);
  endtask

  initial begin
    int file;
    int fields;
    string name;
    int fmt;
    logic [SIG_BITS-1:0] word;
    int bw;
    int id_filter;
    int en0;
    int id0;
    int ul0;
    int en1;
    int id1;
    int ul1;
    int stf_end;
    int tag;
    int crc_ok;
    int offset;
    int offset_mode;
    int use_detect;
    int ldpc_enable;
    layout_expect_t layout;
    int vector;
    expect_t expected[2];

    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    $urandom(7);
    load_tables();
    idle_inputs();
    cfg = '0;
    unit_ap.enable <= 1'b1;
    unit_ap.tag <= '0;
    capture_clear();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    file = $fopen({build_dir, "/sig_vectors.txt"}, "r");
    if (file == 0) $fatal(1, "tb_sig: cannot open sig_vectors.txt");
    vector = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%s %d %h %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d",
          name,
          fmt,
          word,
          bw,
          id_filter,
          en0,
          id0,
          ul0,
          en1,
          id1,
          ul1,
          stf_end,
          tag,
          crc_ok,
          offset,
          offset_mode,
          use_detect,
          ldpc_enable
      );
      if (fields != 18) break;
      for (int b = 0; b < 2; b++) begin
        if ($fscanf(
                file,
                " %d %d %d %h %h %d %d %d %d",
                expected[b].supported,
                expected[b].id_match,
                expected[b].end_valid,
                expected[b].end_index,
                expected[b].data_start,
                expected[b].n_sym,
                expected[b].n_dbps,
                expected[b].n_data_bits,
                expected[b].event_code
            ) != 9) begin
          $fatal(1, "tb_sig: bad vector line %s", name);
        end
      end
      if ($fscanf(
              file,
              " %d %d %d %d %d %d %d %d %d %d %d %d",
              layout.ldpc,
              layout.mode,
              layout.length,
              layout.n_cw,
              layout.shorten_base,
              layout.shorten_extra,
              layout.puncture_base,
              layout.puncture_extra,
              layout.repeat_base,
              layout.repeat_extra,
              layout.n_pld,
              layout.n_avbits
          ) != 12) begin
        $fatal(1, "tb_sig: bad layout in vector line %s", name);
      end

      cfg.bw <= kd_bw_e'(bw);
      tables.crc <= (kd_bw_e'(bw) == BW_1MHZ) ? crc_narrow : crc_wide;
      cfg.ldpc_enable <= ldpc_enable[0];
      cfg.id_filter_enable <= id_filter[0];
      cfg.match_enable0 <= en0[0];
      cfg.match_id0 <= ID_W'(id0);
      cfg.match_uplink0 <= ul0[0];
      cfg.match_enable1 <= en1[0];
      cfg.match_id1 <= ID_W'(id1);
      cfg.match_uplink1 <= ul1[0];
      unit_ap.tag <= TAG_W'(tag);
      capture_clear();

      // Vary the order of detection, format and bits, and interrupt some SIGs first
      case (vector % 8)
        3: begin
          detect_ppdu(stf_end ^ 24'h5a5a5a, 1'b1);
          drive_sig(word, fmt, 1'b0, 20);
          unit_ap.flush <= 1'b1;
          @(posedge clk);
          unit_ap.flush <= 1'b0;
          @(posedge clk);
        end
        5: begin
          detect_ppdu(stf_end ^ 24'h123456, 1'b1);
          drive_sig(word, fmt, 1'b0, 30);
          rst_n <= 1'b0;
          @(posedge clk);
          rst_n <= 1'b1;
        end
        default: begin
        end
      endcase
      if (offset_mode >= OFFSET_STALE_MISSING) abandon_previous(offset, TAG_W'(tag));
      detect_ppdu(stf_end, use_detect != 0);
      send_offsets(offset_mode, offset, TAG_W'(tag));
      drive_sig(word, fmt, vector % 4 == 1, SIG_BITS);
      if (offset_mode == OFFSET_STALE_LATE_PARSE) send_offset(offset, TAG_W'(tag));
      wait_done();
      if (offset_mode == OFFSET_STALE_LATE_DONE) begin
        send_offset(offset, TAG_W'(tag));
        repeat (4) @(posedge clk);
      end
      check(name, TAG_W'(tag), crc_ok, expected, layout);
      vector++;
      if (vector % 100 == 0) $display("tb_sig: %0d vectors run", vector);
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
    $fclose(file);
    if (vector == 0) $fatal(1, "tb_sig: no vectors read");

    $display("tb_sig: done came %0d cycles after the last SIG beat at the earliest",
             fewest_cycles);
    $display("tb_sig: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sig: failures");
    $finish;
  end

endmodule
