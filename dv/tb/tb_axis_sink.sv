// AXI4-Stream sink with stalls

module tb_axis_sink
  import kd_pkg::*;
  import kd_tb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tvalid,
    output logic                   tready,
    input  logic [AXIS_DATA_W-1:0] tdata,
    input  logic [AXIS_KEEP_W-1:0] tkeep,
    input  logic                   tlast,
    input  logic [    TUSER_W-1:0] tuser
);

  localparam logic [TUSER_W-1:0] BEAT_FIELDS = TUSER_W'((1 << TUSER_FCS_OK) | (1 << TUSER_TRUNCATED));
  localparam longint LONG_LOW_CYCLES = 256;

  int unsigned                   stall_percent;
  int unsigned                   random_state = 32'h1234_5678;
  bit                            hold;
  bit                            protocol_break;

  // Fixed stall pattern
  int unsigned                   pattern_low;
  int unsigned                   pattern_high;
  int unsigned                   pattern_runs;
  bit                            pattern_started;
  int unsigned                   pattern_phase;
  int unsigned                   runs_done;
  longint                        low_since;
  int unsigned                   release_beats;
  bit                            release_counting;
  int unsigned                   last_keep_counts[AXIS_KEEP_W+1];

  // Beat history for the stability check
  logic                          last_waiting;
  logic        [AXIS_DATA_W-1:0] last_data;
  logic        [AXIS_KEEP_W-1:0] last_keep;
  logic                          last_last;
  logic        [    TUSER_W-1:0] last_user;
  logic                          last_reset;

  seen_mpdu                      assembling;
  int unsigned                   beats;
  int unsigned                   stalled_cycles;
  int unsigned                   dropped_partial;
  int                            pcap_fd;
  longint                        pcap_bytes;

  initial begin
    tready = 1'b0;
    last_waiting = 1'b0;
    last_reset = 1'b0;
    low_since = -1;
  end

  task automatic configure(int unsigned percent, int unsigned seed);
    stall_percent = percent;
    random_state  = (seed == 0) ? 32'h1234_5678 : seed;
  endtask

  task automatic configure_pattern(int unsigned low, int unsigned high, int unsigned runs);
    pattern_low  = low;
    pattern_high = (high == 0) ? 1 : high;
    pattern_runs = runs;
  endtask

  // Draw the ready line
  always @(posedge clk) begin
    if (hold) tready <= 1'b0;
    else if (pattern_low > 0) tready <= pattern_ready();
    else if (stall_percent == 0) tready <= 1'b1;
    else tready <= (xorshift(random_state) % 100) >= stall_percent;
  end

  // Step through the low and high runs, then stay ready after the last low run
  function automatic bit pattern_ready();
    bit ready;
    if (!pattern_started) begin
      if (rst_n !== 1'b1 || tvalid !== 1'b1) return 1'b0;
      pattern_started = 1'b1;
      pattern_phase = 0;
      note($sformatf("stall pattern starts, tready low for %0d and high for %0d cycles in turn, %0s",
                     pattern_low, pattern_high,
                     pattern_runs == 0 ? "repeated" : $sformatf("%0d low runs", pattern_runs)));
    end
    if (pattern_runs > 0 && runs_done >= pattern_runs) return 1'b1;
    ready = pattern_phase >= pattern_low;
    pattern_phase++;
    if (pattern_phase == pattern_low + pattern_high) begin
      pattern_phase = 0;
      runs_done++;
    end
    return ready;
  endfunction

  // Report each long low run and how many beats leave back to back after it
  always @(posedge clk) begin
    if (rst_n === 1'b1 && pattern_started) begin
      if (tready !== 1'b1) begin
        if (low_since < 0) low_since = cycle;
        release_counting = 1'b0;
      end else if (low_since >= 0) begin
        if (cycle - low_since >= LONG_LOW_CYCLES) begin
          note($sformatf("tready released after %0d cycles low", cycle - low_since));
          release_beats = 0;
          release_counting = 1'b1;
        end
        low_since = -1;
      end
      if (release_counting) begin
        if (tvalid === 1'b1) begin
          release_beats++;
        end else begin
          note($sformatf("%0d beats left back to back after the release", release_beats));
          release_counting = 1'b0;
        end
      end
    end
  end

  // Check reset and the handshake rules
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      // Skip the first reset cycle, which may still show the old beat
      if (last_reset) begin
        check(tvalid === corrupt("axis_reset"), "axis_reset", $sformatf(
              "tvalid is %b during reset", tvalid));
      end
      if (assembling != null) begin
        dropped_partial++;
        note($sformatf("reset drops a partial MPDU of %0d bytes at the sink", assembling.data.size()
             ));
        assembling = null;
      end
      last_waiting <= 1'b0;
      last_reset   <= 1'b1;
    end else begin
      last_reset <= 1'b0;
      if ($isunknown(tvalid)) begin
        check(0, "axis_protocol", "tvalid unknown out of reset");
      end
      // Format the message only on a failure, because this runs every stalled cycle
      if (last_waiting) begin
        if (tvalid === 1'b1 && tdata === (last_data ^ AXIS_DATA_W'(corrupt(
                "axis_protocol"
            ))) && tkeep === last_keep && tlast === last_last && tuser === last_user) begin
          pass_count++;
        end else begin
          check(0, "axis_protocol", $sformatf(
                "beat changed or dropped while stalled: valid %b data %08x->%08x keep %h->%h last %b->%b user %h->%h",
                tvalid,
                last_data,
                tdata,
                last_keep,
                tkeep,
                last_last,
                tlast,
                last_user,
                tuser
                ));
        end
      end
      last_waiting <= (tvalid === 1'b1) && (tready !== 1'b1);
      last_data <= tdata;
      last_keep <= tkeep;
      last_last <= tlast;
      last_user <= tuser;
      if (tvalid === 1'b1 && tready !== 1'b1) stalled_cycles++;
      if (tvalid === 1'b1 && tready === 1'b1) take_beat();
    end
  end

  // Collect one beat
  function automatic void take_beat();
    int keep_count = 0;
    bit keep_ok;
    if (assembling == null) begin
      assembling = new();
      assembling.first_user = tuser;
      assembling.first_cycle = cycle;
    end
    beats++;

    // Keep bits must be all set, or contiguous from byte 0 on the last beat
    for (int lane = 0; lane < AXIS_KEEP_W; lane++) if (tkeep[lane] === 1'b1) keep_count++;
    keep_ok = tlast ? (keep_count > 0 && tkeep === AXIS_KEEP_W'((1 << keep_count) - 1))
                    : (tkeep === '1);
    check(keep_ok ^ corrupt("axis_keep"), "axis_keep", $sformatf(
          "tkeep %b with tlast %b", tkeep, tlast));
    if ((tuser & ~BEAT_FIELDS) !== (assembling.first_user & ~BEAT_FIELDS)) begin
      assembling.user_changed = 1'b1;
    end

    // Status bits belong to the last beat only
    if (tlast !== 1'b1) begin
      check(((tuser & BEAT_FIELDS) === '0) ^ corrupt("axis_status"), "axis_status", $sformatf(
            "fcs_ok %b truncated %b on beat %0d of an MPDU before its last", tuser[TUSER_FCS_OK],
            tuser[TUSER_TRUNCATED], assembling.data.size() / AXIS_KEEP_W));
    end else if (keep_ok) begin
      last_keep_counts[keep_count]++;
    end
    for (int lane = 0; lane < AXIS_KEEP_W; lane++) begin
      if (tkeep[lane] === 1'b1) assembling.data.push_back(tdata[8*lane+:8]);
    end

    if (tlast === 1'b1) begin
      assembling.last_user  = tuser;
      assembling.last_cycle = cycle;
      write_pcap(assembling);
      delivered_q.push_back(assembling);
      assembling = null;
    end
  endfunction

  // Write one little-endian word
  function automatic void put_word(int unsigned value);
    for (int shift = 0; shift < 32; shift += 8) $fwrite(pcap_fd, "%c", 8'(value >> shift));
  endfunction

  // Open the capture, radiotap link type
  function automatic void open_pcap(string path);
    pcap_fd = $fopen(path, "wb");
    if (pcap_fd == 0) begin
      check(0, "pcap", $sformatf("cannot write %s", path));
      return;
    end
    put_word(32'ha1b2c3d4);
    put_word(32'h0004_0002);
    put_word(0);
    put_word(0);
    put_word(65535);
    put_word(127);
    pcap_bytes = 24;
  endfunction

  // Append one MPDU with a radiotap header carrying the FCS flags
  function automatic void write_pcap(seen_mpdu mpdu);
    byte unsigned flags;
    longint microseconds;
    if (pcap_fd == 0) return;
    microseconds = mpdu.last_cycle / 32;
    flags = 8'h10;
    if (mpdu.last_user[TUSER_FCS_OK] !== 1'b1) flags |= 8'h40;
    put_word(int'(microseconds / 1000000));
    put_word(int'(microseconds % 1000000));
    put_word(9 + mpdu.data.size());
    put_word(9 + mpdu.data.size());
    $fwrite(pcap_fd, "%c%c%c%c", 8'h00, 8'h00, 8'h09, 8'h00);
    put_word(32'h0000_0002);
    $fwrite(pcap_fd, "%c", flags);
    foreach (mpdu.data[i]) $fwrite(pcap_fd, "%c", mpdu.data[i]);
    pcap_bytes += longint'(16 + 9 + mpdu.data.size());
  endfunction

  // Compare the file size with the bytes written, then close
  function automatic void close_pcap();
    longint size;
    if (pcap_fd == 0) return;
    size = longint'($ftell(pcap_fd));
    check(size == pcap_bytes + longint'(corrupt("pcap")), "pcap", $sformatf(
          "capture holds %0d bytes, %0d written", size, pcap_bytes));
    $fclose(pcap_fd);
    pcap_fd = 0;
  endfunction

endmodule
