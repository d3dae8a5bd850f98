// Testbench shared state

package kd_tb_pkg;

  localparam int LISTEN_LIMIT_CYCLES = 64;
  localparam int LATENCY_LIMIT_CYCLES = 768;
  localparam int CCA_LIMIT_CYCLES = 192;
  localparam int END_SAMPLES = 2;
  localparam int END_FALL_MIN_CYCLES = 1;
  localparam int END_FALL_MAX_CYCLES = 4;
  localparam int GAIN_DELAY_CYCLES = 32;
  localparam int TB_CHAINS = 2;
  localparam int REPORT_LIMIT = 10;

  typedef enum int {
    OVERFLOW_FIRST_WORD,
    OVERFLOW_MID_MPDU,
    OVERFLOW_AT_CLOSE,
    OVERFLOW_FOUR_BYTES,
    OVERFLOW_FULL_START
  } overflow_e;

  typedef enum int {
    REASON_GOOD         = 0,
    REASON_SIG_CRC      = 1,
    REASON_UNSUPPORTED  = 2,
    REASON_FILTERED     = 3,
    REASON_CARRIER_LOST = 4,
    REASON_OVERFLOW     = 5
  } reason_e;

  // One PPDU of the expected-result file
  class exp_ppdu;
    int      index;
    int      play;
    int      start_line;
    int      end_line;
    reason_e reason;
    bit      fmt_long;
    int      fmt_code;
    bit      width_fail;
    int      bw_mhz;
    int      mcs;
    int      length;
    bit      aggregated;
    bit      short_gi;
    int      id;
    bit      uplink;
    int      n_sym;
    bit      smoothing;
    int      mpdu_first;
    int      mpdu_count;
    bit      quality_given;
    real     snr_db;
    real     snr_tolerance_db;
    real     sfo_ppm;
    real     sfo_tolerance_ppm;
    bit      ldpc_given;
    int      ldpc_codewords_min;
    int      ldpc_codewords_max;
    int      ldpc_failed_min;
    int      ldpc_failed_max;
    int      ldpc_cap;
    bit      vector_given;
    real     rssi_db;
    real     rssi_tolerance_db;
    real     cfo_hz;
    real     cfo_tolerance_hz;

    // Filled in as the PPDU is played and received
    longint  start_cycle;
    longint  end_cycle;
    longint  last_sample_cycle;
    bit      started;
    bit      ended;
    bit      aborted;
    bit      sig_seen;
    bit      quality_seen;
    longint  rx_start_cycle;
    longint  rx_end_cycle;
    longint  last_byte_cycle;
    int      seq;
    int      seen_reason;
    bit      started_on_full;
    int      delivered;
    int      flagged;
    int      flagged_bytes;
    int      flagged_wanted;
    int      unflagged_after;
    longint  cca_fall_cycle = -1;
  endclass

  // One MPDU of the expected-result file
  class exp_mpdu;
    int           ppdu;
    int           subframe;
    bit           aggregated;
    bit           resync;
    bit           fcs_good;
    bit           truncated;
    byte unsigned data       [$];
    bit           delivered;
    bit           aborted;
    int           case_index;
  endclass

  // One MPDU as the stream delivered it
  class seen_mpdu;
    byte unsigned                       data         [$];
    logic         [kd_pkg::TUSER_W-1:0] first_user;
    logic         [kd_pkg::TUSER_W-1:0] last_user;
    bit                                 user_changed;
    longint                             first_cycle;
    longint                             last_cycle;
  endclass

  // Run state
  longint cycle;
  string test_name = "unnamed";
  string break_name = "";
  int unsigned pass_count;
  int unsigned fail_count;
  int unsigned break_hits;
  int unsigned failures_by_check[string];

  // Case data, one entry per sample line and chain
  int file_chains;
  int sample_re[TB_CHAINS][$];
  int sample_im[TB_CHAINS][$];
  exp_ppdu case_ppdus[$];
  exp_mpdu case_mpdus[$];
  int write_addr[$];
  int write_data[$];
  int cfg_addr[$];
  int cfg_data[$];
  int channel_width;
  string case_header[$];
  logic [31:0] reset_values[int];

  // Stream to scoreboard
  seen_mpdu delivered_q[$];

  // Return 1 when the named check is the one to corrupt
  function automatic bit corrupt(string name);
    if (break_name == name) begin
      break_hits++;
      return 1;
    end
    return 0;
  endfunction

  // Count one check and report a failure
  function automatic void check(bit ok, string name, string message);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      if (failures_by_check.exists(name)) failures_by_check[name]++;
      else failures_by_check[name] = 1;
      if (failures_by_check[name] <= REPORT_LIMIT) begin
        $display("[%0d] ERROR check %s: %s", cycle, name, message);
      end
      if (failures_by_check[name] == REPORT_LIMIT) begin
        $display("[%0d] ERROR check %s: further failures are counted but not shown", cycle, name);
      end
    end
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic string reason_name(int reason);
    case (reason)
      REASON_GOOD:         return "good";
      REASON_SIG_CRC:      return "sig_crc";
      REASON_UNSUPPORTED:  return "unsupported";
      REASON_FILTERED:     return "filtered";
      REASON_CARRIER_LOST: return "carrier_lost";
      REASON_OVERFLOW:     return "overflow";
      default:             return $sformatf("code%0d", reason);
    endcase
  endfunction

  function automatic int reason_code(string name);
    for (int code = 0; code < 6; code++) begin
      if (reason_name(code) == name) return code;
    end
    return -1;
  endfunction

  function automatic int bw_code(int bw_mhz);
    case (bw_mhz)
      1: return 0;
      2: return 0;
      4: return 1;
      8: return 2;
      default: return 3;
    endcase
  endfunction

  // Index of a width in the per-width tables and caps
  function automatic int table_index(int bw_mhz);
    return (bw_mhz == 1) ? 3 : bw_code(bw_mhz);
  endfunction

  // Data bits per symbol of one spatial stream with BCC
  function automatic int data_bits_per_symbol(int bw_mhz, int mcs);
    int tones = (bw_mhz == 8) ? 234 : (bw_mhz == 4) ? 108 : (bw_mhz == 1) ? 24 : 52;
    int bits[10] = '{1, 2, 2, 4, 4, 6, 6, 6, 8, 8};
    int rate_top[10] = '{1, 1, 3, 1, 3, 2, 3, 5, 3, 5};
    int rate_bottom[10] = '{2, 2, 4, 2, 4, 3, 4, 6, 4, 6};
    if (bw_mhz == 1 && mcs == 10) return 6;
    if (mcs < 0 || mcs > 9) return 0;
    return tones * bits[mcs] * rate_top[mcs] / rate_bottom[mcs];
  endfunction

  function automatic string hex_bytes(const ref byte unsigned data[$], input int limit);
    string text = "";
    for (int i = 0; i < data.size() && i < limit; i++) text = {text, $sformatf("%02x", data[i])};
    if (data.size() > limit) text = {text, "..."};
    return text;
  endfunction

  // Strip a comment and surrounding blanks
  function automatic string strip_line(string line);
    int stop = line.len();
    int first = 0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        stop = i;
        break;
      end
    end
    while (stop > 0 && (line[stop-1] == " " || line[stop-1] == "\t" || line[stop-1] == "\n"
                        || line[stop-1] == "\r"))
    stop--;
    while (first < stop && (line[first] == " " || line[first] == "\t")) first++;
    if (first >= stop) return "";
    return line.substr(first, stop - 1);
  endfunction

  // Read '<addr hex> <data hex>' lines
  function automatic int read_writes(string path, ref int addresses[$], ref int values[$]);
    int fd;
    string line;
    string body;
    int address;
    int value;
    int line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, "file", $sformatf("cannot open %s", path));
      return -1;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      body = strip_line(line);
      if (body.len() == 0) continue;
      if ($sscanf(body, "%h %h", address, value) != 2) begin
        check(0, "file", $sformatf("%s:%0d unparsed line '%s'", path, line_number, body));
        continue;
      end
      addresses.push_back(address);
      values.push_back(value);
    end
    $fclose(fd);
    return addresses.size();
  endfunction

  // Split a line of blank-separated integers, -1 on a bad word
  function automatic int split_integers(string line, ref int values[4]);
    int count = 0;
    int first = -1;
    string word;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\t") begin
        if (first >= 0) begin
          word = line.substr(first, i - 1);
          if (count >= 4 || $sscanf(word, "%d", values[count]) != 1) return -1;
          count++;
          first = -1;
        end
      end else if (first < 0) begin
        first = i;
      end
    end
    return count;
  endfunction

  // Read the sample file
  function automatic int read_samples(string path);
    int fd;
    string line;
    string body;
    int values[4];
    int count;
    int line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, "file", $sformatf("cannot open %s", path));
      return -1;
    end
    file_chains = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() > 0 && line[0] == "#") begin
        case_header.push_back(strip_line(line.substr(1, line.len() - 1)));
        continue;
      end
      body = strip_line(line);
      if (body.len() == 0) continue;
      count = split_integers(body, values);
      if (file_chains == 0 && (count == 2 || count == 4)) file_chains = count / 2;
      if (count != 2 * file_chains) begin
        check(0, "file", $sformatf("%s:%0d unparsed sample line '%s'", path, line_number, body));
        continue;
      end
      for (int chain = 0; chain < file_chains; chain++) begin
        sample_re[chain].push_back(values[2*chain]);
        sample_im[chain].push_back(values[2*chain+1]);
      end
    end
    $fclose(fd);
    return sample_re[0].size();
  endfunction

  function automatic int hex_value(byte character);
    int code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  // Read the expected-result file
  // Find a piece of text in a line
  function automatic bit has_text(string line, string text);
    for (int i = 0; i + text.len() <= line.len(); i++) begin
      if (line.substr(i, i + text.len() - 1) == text) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int read_expected(string path);
    int fd;
    string line;
    string body;
    string word;
    string hex;
    string fmt_text;
    string reason_text;
    int count;
    int line_number = 0;
    int high;
    int low;
    exp_ppdu ppdu;
    exp_mpdu mpdu;
    int subframe, aggregated, resync, fcs, truncated;
    int index, start_line, bw, mcs, length, agg, sgi, id, uplink, n_sym, end_line;
    real snr, snr_tolerance, sfo, sfo_tolerance;
    int codewords_min, codewords_max, failed_min, failed_max, cap;
    real rssi, rssi_tolerance, cfo, cfo_tolerance;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, "file", $sformatf("cannot open %s", path));
      return -1;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      body = strip_line(line);
      if (body.len() == 0) continue;
      void'($sscanf(body, "%s", word));
      if (word == "ppdu") begin
        count = $sscanf(
            body,
            "ppdu %d start %d reason %s fmt %s bw %d mcs %d length %d agg %d sgi %d id %d uplink %d nsym %d end %d",
            index,
            start_line,
            reason_text,
            fmt_text,
            bw,
            mcs,
            length,
            agg,
            sgi,
            id,
            uplink,
            n_sym,
            end_line
        );
        if (count != 13 || reason_code(
                reason_text
            ) < 0 || !(fmt_text inside {"short", "long", "1m"})) begin
          check(0, "file", $sformatf("%s:%0d unparsed ppdu line '%s'", path, line_number, body));
          ppdu = null;
          continue;
        end
        ppdu = new();
        ppdu.index = index;
        ppdu.start_line = start_line;
        ppdu.reason = reason_e'(reason_code(reason_text));
        ppdu.fmt_long = (fmt_text == "long");
        ppdu.fmt_code = (fmt_text == "1m") ? 2 : int'(ppdu.fmt_long);
        ppdu.width_fail = ppdu.reason == REASON_UNSUPPORTED && n_sym == 0;
        ppdu.bw_mhz = bw;
        ppdu.mcs = mcs;
        ppdu.length = length;
        ppdu.aggregated = agg[0];
        ppdu.short_gi = sgi[0];
        ppdu.id = id;
        ppdu.uplink = uplink[0];
        ppdu.n_sym = n_sym;
        ppdu.end_line = end_line;
        ppdu.smoothing = has_text(body, " smooth 1");
        ppdu.mpdu_first = case_mpdus.size();
        ppdu.mpdu_count = 0;
        ppdu.seq = -1;
        ppdu.seen_reason = -1;
        case_ppdus.push_back(ppdu);
      end else if (word == "mpdu") begin
        count = $sscanf(
            body,
            "mpdu %d agg %d resync %d fcs %d trunc %d %s",
            subframe,
            aggregated,
            resync,
            fcs,
            truncated,
            hex
        );
        if (count != 6 || ppdu == null || hex.len() % 2 != 0) begin
          check(0, "file", $sformatf("%s:%0d unparsed mpdu line", path, line_number));
          continue;
        end
        mpdu = new();
        mpdu.ppdu = case_ppdus.size() - 1;
        mpdu.subframe = subframe;
        mpdu.aggregated = aggregated[0];
        mpdu.resync = resync[0];
        mpdu.fcs_good = fcs[0];
        mpdu.truncated = truncated[0];
        for (int i = 0; i < hex.len(); i += 2) begin
          high = hex_value(hex[i]);
          low  = hex_value(hex[i+1]);
          if (high < 0 || low < 0) begin
            check(0, "file", $sformatf("%s:%0d bad hex in mpdu line", path, line_number));
            break;
          end
          mpdu.data.push_back(byte'(high * 16 + low));
        end
        case_mpdus.push_back(mpdu);
        ppdu.mpdu_count++;
      end else if (word == "quality") begin
        count = $sscanf(
            body, "quality snr %f %f sfo %f %f", snr, snr_tolerance, sfo, sfo_tolerance
        );
        if (count != 4 || ppdu == null) begin
          check(0, "file", $sformatf("%s:%0d unparsed quality line", path, line_number));
          continue;
        end
        ppdu.quality_given = 1'b1;
        ppdu.snr_db = snr;
        ppdu.snr_tolerance_db = snr_tolerance;
        ppdu.sfo_ppm = sfo;
        ppdu.sfo_tolerance_ppm = sfo_tolerance;
      end else if (word == "ldpc") begin
        count = $sscanf(body, "ldpc codewords %d %d failed %d %d cap %d", codewords_min,
                        codewords_max, failed_min, failed_max, cap);
        if (count != 5 || ppdu == null || codewords_min > codewords_max || failed_min > failed_max
            || cap < 1) begin
          check(0, "file", $sformatf("%s:%0d unparsed ldpc line '%s'", path, line_number, body));
          continue;
        end
        ppdu.ldpc_given = 1'b1;
        ppdu.ldpc_codewords_min = codewords_min;
        ppdu.ldpc_codewords_max = codewords_max;
        ppdu.ldpc_failed_min = failed_min;
        ppdu.ldpc_failed_max = failed_max;
        ppdu.ldpc_cap = cap;
      end else if (word == "vector") begin
        count = $sscanf(body, "vector rssi %f %f cfo %f %f", rssi, rssi_tolerance, cfo, cfo_tolerance);
        if (count != 4 || ppdu == null) begin
          check(0, "file", $sformatf("%s:%0d unparsed vector line '%s'", path, line_number, body));
          continue;
        end
        ppdu.vector_given = 1'b1;
        ppdu.rssi_db = rssi;
        ppdu.rssi_tolerance_db = rssi_tolerance;
        ppdu.cfo_hz = cfo;
        ppdu.cfo_tolerance_hz = cfo_tolerance;
      end else if (word == "endppdu") begin
        ppdu = null;
      end else begin
        check(0, "file", $sformatf("%s:%0d unparsed line '%s'", path, line_number, body));
      end
    end
    $fclose(fd);
    return case_ppdus.size();
  endfunction

  // Seeded generator, the same sequence in every simulator
  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

endpackage
