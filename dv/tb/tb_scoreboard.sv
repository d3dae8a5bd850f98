// Receive scoreboard

module tb_scoreboard
  import kd_pkg::*;
  import kd_tb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                rx_start,
    input logic                rx_end,
    input logic [         2:0] rx_end_reason,
    input logic                cca_busy,
    input logic                rxv_sig_valid,
    input logic                rxv_quality_valid,
    input logic [   TAG_W-1:0] rxv_seq,
    input logic [         1:0] rxv_format,
    input logic [         1:0] rxv_bw,
    input logic [   MCS_W-1:0] rxv_mcs,
    input logic [LENGTH_W-1:0] rxv_length,
    input logic                rxv_aggregated,
    input logic                rxv_short_gi,
    input logic [    ID_W-1:0] rxv_id,
    input logic                rxv_uplink,
    input logic [  RSSI_W-1:0] rxv_rssi,
    input logic [   CFO_W-1:0] rxv_cfo,
    input logic [   SNR_W-1:0] rxv_snr,
    input logic [   SFO_W-1:0] rxv_sfo
);

  exp_ppdu ppdus[$];
  exp_mpdu mpdus[$];
  localparam int NO_PPDU = -1;
  localparam int UNEXPECTED_PPDU = -2;
  int open_ppdu = NO_PPDU;
  int last_closed = -1;
  int next_mpdu;
  int starts;
  int ends;
  int aborted_open;
  int overflow_ends;
  int truncated_seen;
  int last_seq = -1;
  longint last_reset_cycle;
  longint last_clear_cycle = -1;
  int plan_index[$];
  int plan_length[$];
  bit plan_truncated[$];

  // Set by the test
  bit stream_stalled;
  bit expect_overflow;
  bit overflow_scenario;
  bit overflow_rule;
  bit optional_first;
  bit end_check;
  string outcome_letters;
  bit false_detections;
  int false_starts;
  int false_ends[6];

  // Track the sample period and the PPDU awaiting its cca_busy fall
  int sample_cycles = 16;
  int fall_ppdu = -1;

  // Set at an overflow end, cleared by the next beat the sink takes
  bit buffer_full;

  // SIG fields seen at rxv_sig_valid
  logic [31:0] sig_snapshot;

  function automatic logic [31:0] sig_word();
    return 32'({
      rxv_format, rxv_bw, rxv_mcs, rxv_length, rxv_aggregated, rxv_short_gi, rxv_id, rxv_uplink
    });
  endfunction

  // Copy the case's expectations for one play of the sample file
  function automatic void schedule_play(longint first_cycle, int cycles_per_sample, int play);
    int mpdu_base = mpdus.size();
    int ppdu_base = ppdus.size();
    exp_ppdu ppdu;
    exp_mpdu mpdu;
    sample_cycles = cycles_per_sample;
    foreach (case_ppdus[i]) begin
      ppdu = new case_ppdus[i];
      ppdu.play = play;
      ppdu.mpdu_first = mpdu_base + case_ppdus[i].mpdu_first;
      ppdu.start_cycle = first_cycle + longint'(ppdu.start_line) * cycles_per_sample;
      ppdu.end_cycle = first_cycle + longint'(ppdu.end_line) * cycles_per_sample;
      ppdu.last_sample_cycle = ppdu.end_cycle - cycles_per_sample;
      if (outcome_of(ppdu) == "E") ppdu.width_fail = 1'b0;
      if (i == 0 && play == 0 && corrupt("unexpected_detection")) begin
        ppdu.start_cycle = ppdu.end_cycle;
      end
      ppdus.push_back(ppdu);
    end
    foreach (case_mpdus[i]) begin
      mpdu = new case_mpdus[i];
      mpdu.ppdu = ppdu_base + case_mpdus[i].ppdu;
      mpdu.case_index = i;
      mpdus.push_back(mpdu);
    end
    if (play == 0 && corrupt("mpdu_unexpected") && mpdus.size() >= 1) begin
      void'(mpdus.pop_back());
    end
    if (play == 0 && corrupt("mpdu_order") && mpdus.size() >= 2) begin
      mpdu = mpdus[0];
      mpdus[0] = mpdus[1];
      mpdus[1] = mpdu;
    end
    if (play == 0 && corrupt("mpdu_once") && mpdus.size() >= 1) begin
      mpdus[0].delivered = 1'b1;
    end
    if (play == 0 && corrupt("missed_detection")) begin
      ppdu = new ppdus[ppdus.size()-1];
      ppdu.mpdu_count = 0;
      ppdu.start_cycle = ppdus[ppdus.size()-1].end_cycle + 64;
      ppdu.end_cycle = ppdu.start_cycle + 64;
      ppdu.last_sample_cycle = ppdu.end_cycle - cycles_per_sample;
      ppdus.push_back(ppdu);
    end
    note($sformatf(
         "play %0d scheduled: %0d PPDUs, %0d MPDUs, first sample at cycle %0d",
         play,
         case_ppdus.size(),
         case_mpdus.size(),
         first_cycle
         ));
  endfunction

  // Forget everything a reset cuts off
  function automatic void abort_all();
    last_reset_cycle = cycle;
    foreach (ppdus[i]) begin
      if (!ppdus[i].ended && !ppdus[i].aborted) begin
        ppdus[i].aborted = 1'b1;
        note($sformatf("reset aborts PPDU %0d of play %0d", ppdus[i].index, ppdus[i].play));
      end
    end
    foreach (mpdus[i]) begin
      if (!mpdus[i].delivered) mpdus[i].aborted = 1'b1;
    end
    if (open_ppdu != NO_PPDU) aborted_open++;
    open_ppdu = NO_PPDU;
    false_starts = 0;
    foreach (false_ends[k]) false_ends[k] = 0;
    last_seq  = -1;
  endfunction

  // Pick the PPDU in the air for a detection
  function automatic int match_start();
    int found = -1;
    foreach (ppdus[i]) begin
      if (ppdus[i].started || ppdus[i].aborted) continue;
      if (ppdus[i].start_cycle <= cycle && cycle <= ppdus[i].end_cycle + LISTEN_LIMIT_CYCLES)
        found = i;
    end
    return found;
  endfunction

  // Receive events, in the order they can meet in one cycle
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (rxv_quality_valid === 1'b1) take_quality();
      if (rx_end === 1'b1) take_end();
      if (rx_start === 1'b1) take_start();
      if (rxv_sig_valid === 1'b1) begin
        check(open_ppdu != NO_PPDU, "sig_valid", "rxv_sig_valid outside a PPDU");
        if (open_ppdu >= 0) check_sig(ppdus[open_ppdu]);
      end
    end
  end

  function automatic void take_start();
    int found;
    starts++;
    found = match_start();
    check(open_ppdu == NO_PPDU, "rx_pair", $sformatf(
          "rx_start while PPDU %0d has had no rx_end", open_ppdu));
    if (found < 0 && false_detections) begin
      false_starts++;
      note("rx_start with no PPDU in the air, which +false_detections allows");
    end else begin
      check(found >= 0, "unexpected_detection", "rx_start with no PPDU in the air");
    end
    if (found >= 0) begin
      for (int earlier = 0; earlier < found; earlier++) begin
        if (!ppdus[earlier].started && !ppdus[earlier].aborted && open_outcome(earlier)) begin
          drop_open(earlier);
        end else if (!ppdus[earlier].started && !ppdus[earlier].aborted) begin
          check(0, "missed_detection", $sformatf(
                "PPDU %0d of play %0d was never detected", ppdus[earlier].index, ppdus[earlier].play
                ));
          ppdus[earlier].aborted = 1'b1;
        end
      end
      ppdus[found].started = 1'b1;
      ppdus[found].rx_start_cycle = cycle;
      ppdus[found].started_on_full = buffer_full;
      ppdus[found].seq = $isunknown(rxv_seq) ? -1 : int'(rxv_seq);
      fall_ppdu = found;
      if (ppdus[found].reason != REASON_SIG_CRC && !ppdus[found].width_fail) hold_ppdu = found;
      note($sformatf(
           "rx_start for PPDU %0d of play %0d, %0d cycles after its first sample",
           ppdus[found].index,
           ppdus[found].play,
           cycle - ppdus[found].start_cycle
           ));
    end
    check(!$isunknown(rxv_seq), "seq", "rxv_seq unknown at rx_start");
    if (last_seq >= 0) begin
      check(rxv_seq === TAG_W'(last_seq + 1 + corrupt("seq")), "seq", $sformatf(
            "rxv_seq %0d after %0d", rxv_seq, last_seq));
    end
    last_seq  = $isunknown(rxv_seq) ? -1 : int'(rxv_seq);
    open_ppdu = (found >= 0) ? found : UNEXPECTED_PPDU;
  endfunction

  function automatic void take_end();
    ends++;
    check(open_ppdu != NO_PPDU, "rx_pair", "rx_end without an open rx_start");
    if (open_ppdu >= 0) close_ppdu(ppdus[open_ppdu], rx_end_reason);
    if (open_ppdu == UNEXPECTED_PPDU && !$isunknown(rx_end_reason)) false_ends[rx_end_reason]++;
    if (open_ppdu == UNEXPECTED_PPDU) begin
      note($sformatf(
           "rx_end reason %s for the unexpected detection", reason_name(int'(rx_end_reason))));
    end
    last_closed = open_ppdu;
    open_ppdu   = NO_PPDU;
  endfunction

  function automatic void take_quality();
    exp_ppdu ppdu;
    check(open_ppdu != NO_PPDU, "quality", "rxv_quality_valid outside a PPDU");
    check(rx_end === 1'b1, "quality", "rxv_quality_valid without rx_end in the same cycle");
    if (open_ppdu < 0) return;
    ppdu = ppdus[open_ppdu];
    check(!ppdu.quality_seen, "quality", $sformatf("PPDU %0d: second rxv_quality_valid", ppdu.index
          ));
    ppdu.quality_seen = 1'b1;
    check(!$isunknown({rxv_snr, rxv_sfo}), "quality", $sformatf(
          "PPDU %0d: snr %h sfo %h not known", ppdu.index, rxv_snr, rxv_sfo));
    if (ppdu.sig_seen) begin
      check(sig_word() === (sig_snapshot ^ 32'(corrupt("sig_hold"))), "sig_hold", $sformatf(
            "PPDU %0d: SIG fields changed between rxv_sig_valid and rxv_quality_valid", ppdu.index
            ));
    end
    note($sformatf("PPDU %0d quality: snr %0d sfo %0d", ppdu.index, rxv_snr, $signed(rxv_sfo)));
    if (ppdu.quality_given) check_quality_values(ppdu);
  endfunction

  // Reported SNR and SFO against the case's values, where the case gives them
  function automatic void check_quality_values(exp_ppdu ppdu);
    real snr = real'(rxv_snr) / 4.0;
    real sfo = real'($signed(rxv_sfo)) / 256.0;
    real snr_wanted = ppdu.snr_db + (corrupt("quality_snr") ? ppdu.snr_tolerance_db + 1.0 : 0.0);
    real sfo_wanted = ppdu.sfo_ppm + (corrupt("quality_sfo") ? ppdu.sfo_tolerance_ppm + 1.0 : 0.0);
    check(snr >= snr_wanted - ppdu.snr_tolerance_db && snr <= snr_wanted + ppdu.snr_tolerance_db,
          "quality_snr", $sformatf(
          "PPDU %0d: rxv_snr %.2f dB, expected %.2f +/- %.2f dB",
          ppdu.index,
          snr,
          snr_wanted,
          ppdu.snr_tolerance_db
          ));
    check(sfo >= sfo_wanted - ppdu.sfo_tolerance_ppm && sfo <= sfo_wanted + ppdu.sfo_tolerance_ppm,
          "quality_sfo", $sformatf(
          "PPDU %0d: rxv_sfo %.2f ppm, expected %.2f +/- %.2f ppm",
          ppdu.index,
          sfo,
          sfo_wanted,
          ppdu.sfo_tolerance_ppm
          ));
    note($sformatf("PPDU %0d quality: snr %.2f dB against %.2f +/- %.2f, sfo %.2f ppm against %.2f +/- %.2f",
                   ppdu.index, snr, ppdu.snr_db, ppdu.snr_tolerance_db, sfo, ppdu.sfo_ppm,
                   ppdu.sfo_tolerance_ppm));
  endfunction

  function automatic void check_sig(exp_ppdu ppdu);
    string where = $sformatf("PPDU %0d", ppdu.index);
    check(ppdu.reason != REASON_SIG_CRC, "sig_valid", {
          where, ": rxv_sig_valid although its SIG fails"});
    check(!ppdu.sig_seen, "sig_valid", {where, ": second rxv_sig_valid"});
    ppdu.sig_seen = 1'b1;
    check(ppdu.seq >= 0 && rxv_seq === TAG_W'(ppdu.seq), "seq", $sformatf(
          "%s: rxv_seq %0d at rxv_sig_valid, %0d at rx_start", where, rxv_seq, ppdu.seq));
    sig_snapshot = sig_word();
    check(rxv_format === (2'(ppdu.fmt_code) ^ 2'(corrupt("sig_format"))), "sig_format", $sformatf(
          "%s: rxv_format %b, expected %0d", where, rxv_format, ppdu.fmt_code));
    check(rxv_bw === 2'(bw_code(ppdu.bw_mhz) + corrupt("sig_bw")), "sig_bw", $sformatf(
          "%s: rxv_bw %0d, expected %0d (%0d MHz)", where, rxv_bw, bw_code(ppdu.bw_mhz), ppdu.bw_mhz
          ));
    check(rxv_mcs === MCS_W'(ppdu.mcs + corrupt("sig_mcs")), "sig_mcs", $sformatf(
          "%s: rxv_mcs %0d, expected %0d", where, rxv_mcs, ppdu.mcs));
    check(rxv_length === LENGTH_W'(ppdu.length + corrupt("sig_length")), "sig_length", $sformatf(
          "%s: rxv_length %0d, expected %0d", where, rxv_length, ppdu.length));
    check(rxv_aggregated === (ppdu.aggregated ^ corrupt("sig_aggregated")), "sig_aggregated",
          $sformatf("%s: rxv_aggregated %b, expected %b", where, rxv_aggregated, ppdu.aggregated));
    check(rxv_short_gi === (ppdu.short_gi ^ corrupt("sig_short_gi")), "sig_short_gi", $sformatf(
          "%s: rxv_short_gi %b, expected %b", where, rxv_short_gi, ppdu.short_gi));
    check(rxv_id === ID_W'(ppdu.id + corrupt("sig_id")), "sig_id", $sformatf(
          "%s: rxv_id %0d, expected %0d", where, rxv_id, ppdu.id));
    check(rxv_uplink === (ppdu.uplink ^ corrupt("sig_uplink")), "sig_uplink", $sformatf(
          "%s: rxv_uplink %b, expected %b", where, rxv_uplink, ppdu.uplink));
    check((!$isunknown(rxv_seq) && !$isunknown(rxv_rssi) && !$isunknown(rxv_cfo)) ^ corrupt(
          "sig_known"), "sig_known",
          $sformatf("%s: seq %h rssi %h cfo %h not all known", where, rxv_seq, rxv_rssi, rxv_cfo));
    if (ppdu.vector_given) check_vector_values(ppdu);
    note($sformatf(
         "%s SIG: fmt %0d bw %0d mcs %0d length %0d agg %0d sgi %0d id %0d uplink %0d seq %0d rssi %0d cfo %0d",
         where,
         rxv_format,
         rxv_bw,
         rxv_mcs,
         rxv_length,
         rxv_aggregated,
         rxv_short_gi,
         rxv_id,
         rxv_uplink,
         rxv_seq,
         $signed(
             rxv_rssi
         ),
         $signed(
             rxv_cfo
         )
         ));
  endfunction

  // Reported RSSI and CFO against the values that the case applied, where the case gives them
  function automatic void check_vector_values(exp_ppdu ppdu);
    real rssi = real'($signed(rxv_rssi));
    real cfo = real'($signed(rxv_cfo)) * real'(ppdu.bw_mhz) * 1.0e6 / 16777216.0;
    real rssi_wanted = ppdu.rssi_db + (corrupt("vector_rssi") ? ppdu.rssi_tolerance_db + 1.0 : 0.0);
    real cfo_wanted = ppdu.cfo_hz + (corrupt("vector_cfo") ? ppdu.cfo_tolerance_hz + 100.0 : 0.0);
    check(rssi >= rssi_wanted - ppdu.rssi_tolerance_db && rssi <= rssi_wanted + ppdu.rssi_tolerance_db,
          "vector_rssi", $sformatf("PPDU %0d: rxv_rssi %.0f dB, expected %.2f +/- %.2f dB", ppdu.index, rssi,
                                   rssi_wanted, ppdu.rssi_tolerance_db));
    check(cfo >= cfo_wanted - ppdu.cfo_tolerance_hz && cfo <= cfo_wanted + ppdu.cfo_tolerance_hz,
          "vector_cfo", $sformatf("PPDU %0d: rxv_cfo %.0f Hz, expected %.0f +/- %.0f Hz", ppdu.index, cfo,
                                  cfo_wanted, ppdu.cfo_tolerance_hz));
    note($sformatf("PPDU %0d vector: rssi %.0f dB against %.2f +/- %.2f, cfo %.0f Hz against %.0f +/- %.0f",
                   ppdu.index, rssi, ppdu.rssi_db, ppdu.rssi_tolerance_db, cfo, ppdu.cfo_hz,
                   ppdu.cfo_tolerance_hz));
  endfunction

  function automatic bit reason_ok(exp_ppdu ppdu, int seen);
    int expected = (ppdu.reason + corrupt("rx_end_reason")) % 6;
    if (seen == expected) return 1'b1;
    return expect_overflow && expected == REASON_GOOD && seen == REASON_OVERFLOW;
  endfunction

  function automatic void close_ppdu(exp_ppdu ppdu, logic [2:0] reason);
    longint latency;
    int limit;
    string where = $sformatf("PPDU %0d of play %0d", ppdu.index, ppdu.play);
    ppdu.ended = 1'b1;
    ppdu.rx_end_cycle = cycle;
    ppdu.seen_reason = $isunknown(reason) ? -1 : int'(reason);
    take_outcome(ppdu);
    if (ppdu.seen_reason == REASON_OVERFLOW) begin
      overflow_ends++;
      buffer_full = 1'b1;
    end
    check(reason_ok(ppdu, ppdu.seen_reason), "rx_end_reason", $sformatf(
          "%s: rx_end reason %s, expected %s",
          where,
          reason_name(
              ppdu.seen_reason
          ),
          reason_name(
              ppdu.reason
          )
          ));
    if (ppdu.reason inside {REASON_GOOD, REASON_CARRIER_LOST}) begin
      check(ppdu.quality_seen ^ corrupt("quality"), "quality", $sformatf(
            "%s: no rxv_quality_valid with rx_end", where));
    end
    if (ppdu.reason inside {REASON_SIG_CRC, REASON_UNSUPPORTED}) begin
      check(!ppdu.quality_seen, "quality", $sformatf(
            "%s: rxv_quality_valid for a PPDU that never reached its data", where));
    end
    if (ppdu.width_fail) begin
      check(!ppdu.sig_seen, "sig_valid", $sformatf(
            "%s: rxv_sig_valid for a PPDU of another width", where));
    end else if (ppdu.reason != REASON_SIG_CRC) begin
      check(ppdu.sig_seen ^ corrupt("sig_valid"), "sig_valid", $sformatf(
            "%s: no rxv_sig_valid by rx_end", where));
    end
    latency = cycle - ppdu.last_sample_cycle;
    limit   = corrupt("latency_end") ? 0 : LATENCY_LIMIT_CYCLES;
    if (latency_free(ppdu)) begin
      note($sformatf("%s: rx_end %0d cycles after the last sample, not checked at an iteration cap of %0d",
                     where, latency, ppdu.ldpc_cap));
    end else begin
      check(latency <= limit, "latency_end", $sformatf(
            "%s: rx_end %0d cycles after the last sample, limit %0d", where, latency, limit));
    end
    note($sformatf(
         "rx_end for %s, reason %s, %0d cycles after its last sample",
         where,
         reason_name(
             ppdu.seen_reason
         ),
         latency
         ));
  endfunction

  // A PPDU whose codewords may run to a cap above the reset cap of its width
  function automatic bit latency_free(exp_ppdu ppdu);
    int reset_cap;
    case (ppdu.bw_mhz)
      1: reset_cap = int'(LDPC_CAP_1MHZ_RESET);
      2: reset_cap = int'(LDPC_CAP_2MHZ_RESET);
      4: reset_cap = int'(LDPC_CAP_4MHZ_RESET);
      default: reset_cap = int'(LDPC_CAP_8MHZ_RESET);
    endcase
    return may_fail(ppdu) && ppdu.ldpc_cap > reset_cap;
  endfunction

  // A PPDU whose MPDUs may carry the wrong bits of a failed codeword
  function automatic bit may_fail(exp_ppdu ppdu);
    return (ppdu.ldpc_given && ppdu.ldpc_failed_max > 0) || outcome_of(ppdu) inside {"O", "F"};
  endfunction

  // Hold cca_busy from detection to the computed end. The receiver's end comes from its own
  // timing estimate, so it may lead the model's by up to the 64 cycles allowed for the release.
  int hold_ppdu = -1;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      hold_ppdu = -1;
    end else if (hold_ppdu >= 0 && cycle > ppdus[hold_ppdu].rx_start_cycle) begin
      if (cycle >= ppdus[hold_ppdu].end_cycle - LISTEN_LIMIT_CYCLES) begin
        check(1'b1, "cca_hold", "");
        hold_ppdu = -1;
      end else if (cca_busy !== (1'b1 ^ corrupt("cca_hold"))) begin
        check(0, "cca_hold", $sformatf(
              "PPDU %0d of play %0d: cca_busy fell %0d cycles before the computed end",
              ppdus[hold_ppdu].index,
              ppdus[hold_ppdu].play,
              ppdus[hold_ppdu].end_cycle - cycle
              ));
        hold_ppdu = -1;
      end
    end
  end

  // Time the fall of cca_busy after each detection against the PPDU's true end. With energy
  // detect idle, that fall is the receiver's computed end. The window is two samples either side
  // of the true end, plus the 1 to 4 cycles from the strobe of the end sample to the fall.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      fall_ppdu = -1;
    end else if (end_check && fall_ppdu >= 0 && cycle > ppdus[fall_ppdu].rx_start_cycle
                 && cca_busy === 1'b0) begin
      ppdus[fall_ppdu].cca_fall_cycle = cycle;
      note($sformatf("cca_busy fell for PPDU %0d of play %0d, %0d cycles from the strobe of its true end",
                     ppdus[fall_ppdu].index, ppdus[fall_ppdu].play, fall_offset(ppdus[fall_ppdu])));
      fall_ppdu = -1;
    end
  end

  function automatic longint fall_offset(exp_ppdu ppdu);
    return ppdu.cca_fall_cycle - ppdu.end_cycle + (corrupt("cca_end") ? 1000 : 0);
  endfunction

  function automatic int end_window_low();
    return -END_SAMPLES * sample_cycles + END_FALL_MIN_CYCLES;
  endfunction

  function automatic int end_window_high();
    return END_SAMPLES * sample_cycles + END_FALL_MAX_CYCLES;
  endfunction

  // Check the computed end of every good PPDU
  function automatic void check_end_falls();
    longint offset;
    string where;
    foreach (ppdus[i]) begin
      if (ppdus[i].aborted || !ppdus[i].ended || ppdus[i].seen_reason != REASON_GOOD) continue;
      where = $sformatf("PPDU %0d of play %0d", ppdus[i].index, ppdus[i].play);
      if (ppdus[i].cca_fall_cycle < 0) begin
        check(0, "cca_end", {where, ": no fall of cca_busy after its rx_start"});
        continue;
      end
      offset = fall_offset(ppdus[i]);
      check(offset >= end_window_low() && offset <= end_window_high(), "cca_end", $sformatf(
            "%s: cca_busy fell %0d cycles from the strobe of its true end, window %0d to %0d",
            where, offset, end_window_low(), end_window_high()));
    end
  endfunction

  // Release cca_busy after the computed end, before the next PPDU or the end of the run
  int next_release;
  bit release_waiting;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      release_waiting = 1'b0;
      while (next_release < ppdus.size() && ppdus[next_release].start_cycle <= cycle)
      next_release++;
    end else if (release_waiting) begin
      if (cca_busy === 1'b0) begin
        check(!(corrupt("cca_release") && cycle > release_deadline(next_release)), "cca_release",
              $sformatf(
              "PPDU %0d of play %0d: cca_busy fell %0d cycles after the computed end",
              ppdus[next_release].index,
              ppdus[next_release].play,
              cycle - ppdus[next_release].end_cycle
              ));
        note($sformatf(
             "cca_busy fell %0d cycles after the computed end of PPDU %0d of play %0d",
             cycle - ppdus[next_release].end_cycle,
             ppdus[next_release].index,
             ppdus[next_release].play
             ));
        release_waiting = 1'b0;
        next_release++;
      end else if (next_release + 1 < ppdus.size() && cycle >= ppdus[next_release+1].start_cycle) begin
        // A PPDU with no data symbol holds its term to its rx_end, and energy detect may then
        // take CCA_LIMIT_CYCLES more, so a PPDU that starts before both may keep cca_busy high
        if (listen_after_end(next_release) && (!ppdus[next_release].ended
            || cycle <= ppdus[next_release].rx_end_cycle + CCA_LIMIT_CYCLES)) begin
          note($sformatf(
               "PPDU %0d of play %0d: the next PPDU starts before its rx_end and the energy-detect bound, release not checked",
               ppdus[next_release].index,
               ppdus[next_release].play
               ));
        end else begin
          check(0, "cca_release", $sformatf(
                "PPDU %0d of play %0d: cca_busy still high when the next PPDU starts",
                ppdus[next_release].index,
                ppdus[next_release].play
                ));
        end
        release_waiting = 1'b0;
        next_release++;
      end
    end else if (next_release < ppdus.size() && cycle >= ppdus[next_release].end_cycle) begin
      if (ppdus[next_release].aborted || open_outcome(next_release)) next_release++;
      else release_waiting = 1'b1;
    end
  end

  // Energy detect lets cca_busy fall within CCA_LIMIT_CYCLES of the computed end of a PPDU that
  // only noise follows. The end of a SIG CRC PPDU is its air end from the case.
  int next_bound;
  longint bound_waiting = -1;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      bound_waiting = -1;
      while (next_bound < ppdus.size() && ppdus[next_bound].start_cycle <= cycle) next_bound++;
    end else if (bound_waiting >= 0) begin
      if (cca_busy === 1'b0 && cycle <= bound_waiting + (corrupt("cca_bound") ? -1 : CCA_LIMIT_CYCLES)) begin
        check(1'b1, "cca_bound", "");
        note($sformatf("cca_busy low %0d cycles after the computed end of PPDU %0d of play %0d",
                       cycle - bound_waiting, ppdus[next_bound].index, ppdus[next_bound].play));
        bound_waiting = -1;
        next_bound++;
      end else if (cycle > bound_waiting + CCA_LIMIT_CYCLES) begin
        check(0, "cca_bound", $sformatf(
              "PPDU %0d of play %0d: cca_busy still high %0d cycles after the computed end with only noise after it",
              ppdus[next_bound].index, ppdus[next_bound].play, CCA_LIMIT_CYCLES));
        bound_waiting = -1;
        next_bound++;
      end
    end else if (next_bound < ppdus.size() && cycle >= ppdus[next_bound].end_cycle) begin
      // A PPDU of another width is still in the air at its end here, so energy detect holds
      if (ppdus[next_bound].aborted || !ppdus[next_bound].started || next_in_bound(next_bound)
          || ppdus[next_bound].width_fail || open_outcome(next_bound)) begin
        next_bound++;
      end else if (!listen_after_end(next_bound)) begin
        bound_waiting = ppdus[next_bound].end_cycle;
      end else if (ppdus[next_bound].ended) begin
        bound_waiting = ppdus[next_bound].rx_end_cycle > ppdus[next_bound].end_cycle
                        ? ppdus[next_bound].rx_end_cycle : ppdus[next_bound].end_cycle;
      end
    end
  end

  // The next PPDU starts within the bound
  function automatic bit next_in_bound(int index);
    return index + 1 < ppdus.size()
        && ppdus[index+1].start_cycle <= ppdus[index].end_cycle + CCA_LIMIT_CYCLES;
  endfunction

  // Deadline used only by a corrupted run
  function automatic longint release_deadline(int index);
    return ppdus[index].end_cycle;
  endfunction

  function automatic longint release_due(int index);
    longint due = ppdus[index].end_cycle + LISTEN_LIMIT_CYCLES;
    if (break_name == "listen_status") due -= 1000;
    return due;
  endfunction

  // The next PPDU is already in the air at the release time
  function automatic bit next_in_air(int index);
    return index + 1 < ppdus.size() && ppdus[index+1].start_cycle <= release_due(index);
  endfunction

  // Delivered MPDUs
  always @(posedge clk) begin
    while (delivered_q.size() > 0) check_mpdu(delivered_q.pop_front());
  end

  // Compare delivered bytes with the expected ones. Past the expected bytes, up to extra more
  // bytes may follow, whose values are not defined.
  function automatic bit same_bytes(const ref byte unsigned seen[$],
                                    const ref byte unsigned wanted[$], input bit allow_prefix,
                                    input int extra = 0);
    if (seen.size() > wanted.size() + extra) return 1'b0;
    if (!allow_prefix && seen.size() != wanted.size()) return 1'b0;
    foreach (seen[i]) if (i < wanted.size() && seen[i] !== wanted[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Bytes that a receiver cut by carrier loss decodes from the two symbols below the floor
  function automatic int cut_extra(exp_mpdu wanted);
    exp_ppdu ppdu = ppdus[wanted.ppdu];
    if (!wanted.truncated || ppdu.reason != REASON_CARRIER_LOST) return 0;
    return (2 * data_bits_per_symbol(ppdu.bw_mhz, ppdu.mcs) + 7) / 8;
  endfunction

  // Find the expected MPDU a delivered one stands for. Only PPDUs whose rxv_seq equals the
  // MPDU's sequence number are searched, so an MPDU is never paired with a PPDU that delivered
  // nothing, such as a SIG CRC failure in front of it. The earliest pending one comes first.
  function automatic int find_mpdu(seen_mpdu mpdu, bit allow_prefix);
    int seq = int'(mpdu.first_user[TUSER_SEQ_LSB+:TAG_W]);
    int found = -1;
    for (int i = next_mpdu; i < mpdus.size() && found < 0; i++) begin
      if (mpdus[i].aborted || mpdus[i].delivered || ppdus[mpdus[i].ppdu].seq != seq) continue;
      if (same_bytes(mpdu.data, mpdus[i].data, allow_prefix || mpdus[i].truncated,
                     cut_extra(mpdus[i])))
        found = i;
    end

    // Then one delivered already, which mpdu_once reports
    for (int i = 0; i < mpdus.size() && found < 0; i++) begin
      if (mpdus[i].aborted || ppdus[mpdus[i].ppdu].seq != seq) continue;
      if (same_bytes(mpdu.data, mpdus[i].data, allow_prefix || mpdus[i].truncated,
                     cut_extra(mpdus[i])))
        found = i;
    end
    return found;
  endfunction

  // First pending expected MPDU of the PPDUs with a sequence number
  function automatic int pending_of(int seq);
    int found = -1;
    for (int i = next_mpdu; i < mpdus.size() && found < 0; i++) begin
      if (!mpdus[i].aborted && !mpdus[i].delivered && ppdus[mpdus[i].ppdu].seq == seq) found = i;
    end
    return found;
  endfunction

  // A PPDU whose rx_end says that it delivers nothing
  function automatic bit delivers_nothing(exp_ppdu ppdu);
    return ppdu.ended && ppdu.seen_reason inside {REASON_SIG_CRC, REASON_UNSUPPORTED, REASON_FILTERED};
  endfunction

  // List a captured MPDU for the capture check by the case's own index of the expected MPDU it
  // was paired with, or -1 when it was paired with none, so that the capture check follows the
  // stream and not a corrupted order of the expectations
  function automatic void add_to_plan(int case_index, seen_mpdu mpdu);
    plan_index.push_back(case_index);
    plan_length.push_back(mpdu.data.size());
    plan_truncated.push_back(mpdu.last_user[TUSER_TRUNCATED] === 1'b1);
  endfunction

  function automatic void check_mpdu(seen_mpdu mpdu);
    int position;
    exp_mpdu wanted;
    exp_ppdu ppdu;
    bit truncated = mpdu.last_user[TUSER_TRUNCATED] === 1'b1;
    bit matched;
    bit wrong_bits;
    bit same;
    string where;
    longint latency;

    // Skip expectations cut off by a reset
    while (next_mpdu < mpdus.size() && (mpdus[next_mpdu].aborted || mpdus[next_mpdu].delivered)) begin
      if (mpdus[next_mpdu].delivered && !mpdus[next_mpdu].aborted && corrupt("mpdu_once")) break;
      next_mpdu++;
    end

    note($sformatf(
         "MPDU of %0d bytes, tuser first %h last %h: %s",
         mpdu.data.size(),
         mpdu.first_user,
         mpdu.last_user,
         hex_bytes(
             mpdu.data, 24
         )
         ));
    position = find_mpdu(mpdu, expect_overflow && truncated);
    matched = position >= 0;
    if (!matched) position = pending_of(int'(mpdu.first_user[TUSER_SEQ_LSB+:TAG_W]));

    // Pair an MPDU with a bad FCS with the next one of a PPDU that may fail codewords
    wrong_bits = !matched && position >= 0 && may_fail(ppdus[mpdus[position].ppdu])
                 && mpdu.last_user[TUSER_FCS_OK] === 1'b0;
    if (position < 0) begin
      check(0, "mpdu_unexpected", $sformatf(
            "MPDU of %0d bytes with sequence number %0d after every expected MPDU of a PPDU with that rxv_seq",
            mpdu.data.size(), mpdu.first_user[TUSER_SEQ_LSB+:TAG_W]));
      add_to_plan(-1, mpdu);
      return;
    end
    if (!matched && !wrong_bits) begin
      check(0, "mpdu_bytes", $sformatf(
            "%0d bytes %s match no expected MPDU; next expected of its PPDU %0d bytes %s",
            mpdu.data.size(),
            hex_bytes(
                mpdu.data, 24
            ),
            mpdus[position].data.size(),
            hex_bytes(
                mpdus[position].data, 24
            )
            ));
    end else begin
      check(!mpdus[position].delivered, "mpdu_once", $sformatf(
            "MPDU %0d of PPDU %0d delivered twice",
            mpdus[position].subframe,
            ppdus[mpdus[position].ppdu].index
            ));
      check(position >= next_mpdu, "mpdu_order", $sformatf(
            "expected MPDU %0d delivered after later ones", position));
      for (int skipped = next_mpdu; skipped < position; skipped++) begin
        if (mpdus[skipped].aborted || mpdus[skipped].delivered) continue;
        if (ppdus[mpdus[skipped].ppdu].seen_reason == REASON_OVERFLOW) begin
          mpdus[skipped].aborted = 1'b1;
          note($sformatf("expected MPDU %0d lost to the overflow of its PPDU", skipped));
          continue;
        end

        // Left for mpdu_missing, because rx_end_reason has reported its PPDU
        if (delivers_nothing(ppdus[mpdus[skipped].ppdu])) continue;
        check(0, "mpdu_order", $sformatf(
              "expected MPDU %0d (%0d bytes) skipped", skipped, mpdus[skipped].data.size()));
      end
    end
    if (position >= next_mpdu) next_mpdu = position + 1;
    wanted = mpdus[position];
    wanted.delivered = 1'b1;
    add_to_plan(unplanned_bits(wrong_bits, ppdus[wanted.ppdu]) ? -1 : wanted.case_index, mpdu);
    ppdu  = ppdus[wanted.ppdu];
    where = $sformatf("MPDU %0d of PPDU %0d", wanted.subframe, ppdu.index);

    // Bytes and status
    if (corrupt("mpdu_bytes")) wanted.data[0] ^= 8'h01;
    same = same_bytes(mpdu.data, wanted.data, wanted.truncated || (expect_overflow && truncated),
                      cut_extra(wanted));
    if (wrong_bits) begin
      check(mpdu.data.size() == wanted.data.size() || wanted.truncated || (expect_overflow && truncated),
            "mpdu_bytes", $sformatf("%s: %0d bytes with a bad FCS, %0d expected", where,
                                    mpdu.data.size(), wanted.data.size()));
      note($sformatf("%s: FCS bad on a PPDU that may fail codewords, bytes not compared", where));
    end else begin
      check(same, "mpdu_bytes", $sformatf(
            "%s: bytes differ, %0d seen, %0d expected", where, mpdu.data.size(), wanted.data.size()));
    end
    check(!mpdu.user_changed ^ corrupt("axis_user"), "axis_user", $sformatf(
          "%s: tuser index, aggregation, resync or sequence changed inside the MPDU", where));
    check(mpdu.first_user[TUSER_SUBFRAME_LSB+:SUBFRAME_W] === SUBFRAME_W'(wanted.subframe + corrupt(
          "mpdu_subframe")), "mpdu_subframe", $sformatf(
          "%s: subframe index %0d", where, mpdu.first_user[TUSER_SUBFRAME_LSB+:SUBFRAME_W]));
    check(mpdu.first_user[TUSER_AGGREGATED] === (wanted.aggregated ^ corrupt("mpdu_aggregated")),
          "mpdu_aggregated", $sformatf(
          "%s: aggregated %b, expected %b",
          where,
          mpdu.first_user[TUSER_AGGREGATED],
          wanted.aggregated
          ));
    check(mpdu.first_user[TUSER_RESYNC] === (wanted.resync ^ corrupt("mpdu_resync")), "mpdu_resync",
          $sformatf(
          "%s: resynchronized %b, expected %b", where, mpdu.first_user[TUSER_RESYNC], wanted.resync
          ));
    if (!(expect_overflow && truncated)) begin
      automatic bit fcs_wanted = (wanted.fcs_good && (same || !may_fail(ppdu))) ^ corrupt("mpdu_fcs");
      check(mpdu.last_user[TUSER_FCS_OK] === fcs_wanted, "mpdu_fcs",
            $sformatf(
            "%s: FCS good %b, expected %b", where, mpdu.last_user[TUSER_FCS_OK], fcs_wanted));
      check(truncated === (wanted.truncated ^ corrupt("mpdu_truncated")), "mpdu_truncated",
            $sformatf("%s: truncated %b, expected %b", where, truncated, wanted.truncated));
    end else begin
      truncated_seen++;
      note($sformatf(
           "%s truncated after %0d of %0d bytes by the overflow",
           where,
           mpdu.data.size(),
           wanted.data.size()
           ));
    end
    check(ppdu.started, "mpdu_order", $sformatf("%s delivered before its rx_start", where));

    // Count the delivered and flagged MPDUs of the PPDU for the overflow rule
    ppdu.delivered++;
    if (truncated && !wanted.truncated) begin
      ppdu.flagged++;
      ppdu.flagged_bytes = mpdu.data.size();
      ppdu.flagged_wanted = wanted.data.size();
    end else if (ppdu.flagged > 0) begin
      ppdu.unflagged_after++;
    end
    check(ppdu.seq >= 0 && mpdu.first_user[TUSER_SEQ_LSB+:TAG_W] === TAG_W'(ppdu.seq + corrupt(
          "mpdu_seq")), "mpdu_seq", $sformatf(
          "%s: sequence %0d, rxv_seq of its PPDU %0d",
          where,
          mpdu.first_user[TUSER_SEQ_LSB+:TAG_W],
          ppdu.seq
          ));

    // Last byte of the PPDU
    if (position == ppdu.mpdu_first + ppdu.mpdu_count - 1) begin
      latency = mpdu.last_cycle - ppdu.last_sample_cycle;
      ppdu.last_byte_cycle = mpdu.last_cycle;
      if (stream_stalled) begin
        note($sformatf(
             "%s: last byte %0d cycles after the last sample (stream stalled, not checked)",
             where,
             latency
             ));
      end else if (latency_free(ppdu)) begin
        note($sformatf("%s: last byte %0d cycles after the last sample, not checked at an iteration cap of %0d",
                       where, latency, ppdu.ldpc_cap));
      end else begin
        check(latency <= (corrupt("latency_byte") ? 0 : LATENCY_LIMIT_CYCLES), "latency_byte",
              $sformatf(
              "%s: last byte %0d cycles after the last sample, limit %0d",
              where,
              latency,
              LATENCY_LIMIT_CYCLES
              ));
        note($sformatf("%s: last byte %0d cycles after the last sample", where, latency));
      end
    end
  endfunction

  // Outcome rules of single PPDUs, one letter per PPDU of the case: F good with any FCS, O any
  // outcome or none, E a data field with no symbol, and - as the case says

  function automatic byte outcome_of(exp_ppdu ppdu);
    if (ppdu.index < outcome_letters.len()) return outcome_letters[ppdu.index];
    return "-";
  endfunction

  function automatic bit open_outcome(int index);
    return outcome_of(ppdus[index]) == "O";
  endfunction

  // A PPDU with no data symbol has its computed end at the end of its SIG, before the SIG can be
  // decoded, so the listen probe and the cca_busy bound count from the later of its computed end
  // and its rx_end
  function automatic bit listen_after_end(int index);
    return outcome_of(ppdus[index]) == "E";
  endfunction

  // Take the reason seen where the letter of the PPDU allows it
  function automatic void take_outcome(exp_ppdu ppdu);
    string where = $sformatf("PPDU %0d of play %0d", ppdu.index, ppdu.play);
    byte letter = outcome_of(ppdu);
    if (ppdu.seen_reason < 0 || ppdu.seen_reason == ppdu.reason) return;
    if (letter == "O") begin
      ppdu.reason = reason_e'(ppdu.seen_reason);
      if (ppdu.reason == REASON_UNSUPPORTED && !ppdu.sig_seen) ppdu.width_fail = 1'b1;
      if (delivers_nothing(ppdu)) begin
        for (int k = 0; k < ppdu.mpdu_count; k++) mpdus[ppdu.mpdu_first+k].aborted = 1'b1;
      end
      note($sformatf("%s ended %s, which its open outcome allows", where, reason_name(ppdu.reason)));
    end
  endfunction

  // List an MPDU with a bad FCS of a PPDU whose outcome rule allows it as unpaired, so that the
  // capture check compares only its length and its bad-FCS flag
  function automatic bit unplanned_bits(bit wrong_bits, exp_ppdu ppdu);
    return wrong_bits && outcome_of(ppdu) inside {"O", "F"};
  endfunction

  // Drop a PPDU of open outcome that was not detected
  function automatic void drop_open(int index);
    ppdus[index].aborted = 1'b1;
    for (int k = 0; k < ppdus[index].mpdu_count; k++) mpdus[ppdus[index].mpdu_first+k].aborted = 1'b1;
    note($sformatf("PPDU %0d of play %0d was not detected, which its open outcome allows",
                   ppdus[index].index, ppdus[index].play));
  endfunction

  // Count the detections with no PPDU in the air that +false_detections allows
  function automatic void add_false_events(ref int counts[NUM_EVENT_COUNTERS]);
    counts[0] += false_starts;
    foreach (false_ends[k]) counts[1+k] += false_ends[k];
    if (false_starts > 0) note($sformatf("%0d detections with no PPDU in the air", false_starts));
  endfunction

  // A PPDU that the counters hold since the last reset
  function automatic bit counted_since_reset(int i);
    if (ppdus[i].aborted || ppdus[i].start_cycle <= last_reset_cycle) return 1'b0;
    return !(i == 0 && optional_first && !ppdus[i].started);
  endfunction

  // Expected event counts since the last reset, by reason, detections last
  function automatic void expected_events(ref int counts[NUM_EVENT_COUNTERS]);
    foreach (counts[k]) counts[k] = 0;
    foreach (ppdus[i]) begin
      if (!counted_since_reset(i)) continue;

      // A COUNT_CLEAR write of the test drops the events before it
      if (!ppdus[i].started || ppdus[i].rx_start_cycle > last_clear_cycle) counts[0]++;
      if (!ppdus[i].ended || ppdus[i].rx_end_cycle > last_clear_cycle) counts[1+int'(ppdus[i].reason)]++;
    end
    add_false_events(counts);
  endfunction

  // Bounds of the LDPC counters since the last reset and the last COUNT_CLEAR of the test. A
  // PPDU that ended in overflow may stop decoding anywhere, and one that a clear cut may have
  // lost any of its codewords, so only their maximum holds.
  function automatic void expected_ldpc(output int given, output int counted,
                                        output longint codewords_min, output longint codewords_max,
                                        output longint failed_min, output longint failed_max,
                                        output longint iterations_max, output int cap_min,
                                        output int cap_max);
    given = 0;
    counted = 0;
    codewords_min = 0;
    codewords_max = 0;
    failed_min = 0;
    failed_max = 0;
    iterations_max = 0;
    cap_min = 32;
    cap_max = 1;
    foreach (ppdus[i]) begin
      automatic exp_ppdu ppdu = ppdus[i];
      automatic bit partial = ppdu.seen_reason == REASON_OVERFLOW || !ppdu.started;
      if (!counted_since_reset(i)) continue;
      counted++;
      if (!ppdu.ldpc_given) continue;
      given++;

      // Skip a PPDU that the test made unsupported, or that a COUNT_CLEAR wiped
      if (ppdu.reason == REASON_UNSUPPORTED) continue;
      if (ppdu.ended && ppdu.rx_end_cycle <= last_clear_cycle) continue;
      if (ppdu.started && ppdu.rx_start_cycle <= last_clear_cycle) partial = 1'b1;
      codewords_min += partial ? 0 : ppdu.ldpc_codewords_min;
      codewords_max += ppdu.ldpc_codewords_max;
      failed_min += partial ? 0 : ppdu.ldpc_failed_min;
      failed_max += ppdu.ldpc_failed_max;
      iterations_max += longint'(ppdu.ldpc_cap) * ppdu.ldpc_codewords_max;
      if (ppdu.ldpc_codewords_max > 0) begin
        if (ppdu.ldpc_cap < cap_min) cap_min = ppdu.ldpc_cap;
        if (ppdu.ldpc_cap > cap_max) cap_max = ppdu.ldpc_cap;
      end
    end
    if (cap_min > cap_max) cap_min = cap_max;
  endfunction

  // Outcome of every PPDU that ended in overflow
  function automatic void check_overflow_rule();
    foreach (ppdus[i]) begin
      automatic exp_ppdu ppdu = ppdus[i];
      automatic string where = $sformatf("PPDU %0d of play %0d", ppdu.index, ppdu.play);
      if (ppdu.aborted || !ppdu.ended || ppdu.mpdu_count == 0) continue;
      if (ppdu.started_on_full) begin
        check(ppdu.seen_reason == REASON_OVERFLOW && ppdu.delivered <= 1 && ppdu.flagged == ppdu.delivered,
              "overflow_full_start", $sformatf(
              "%s started on a full buffer: reason %s, %0d MPDUs delivered, %0d flagged truncated",
              where, reason_name(ppdu.seen_reason), ppdu.delivered, ppdu.flagged));
        if (ppdu.seen_reason == REASON_OVERFLOW) overflow_kinds.push_back(OVERFLOW_FULL_START);
        continue;
      end
      if (ppdu.seen_reason != REASON_OVERFLOW) continue;
      check(ppdu.flagged == 1 && ppdu.unflagged_after == 0, "overflow_flag", $sformatf(
            "%s ended in overflow with %0d of %0d MPDUs delivered, %0d flagged truncated, %0d after the flagged one",
            where, ppdu.delivered, ppdu.mpdu_count, ppdu.flagged, ppdu.unflagged_after));
      for (int k = 0; k < ppdu.delivered && k < ppdu.mpdu_count; k++) begin
        check(mpdus[ppdu.mpdu_first+k].delivered, "overflow_flag", $sformatf(
              "%s: MPDU %0d lost without a flagged beat", where, k));
      end
      if (ppdu.flagged == 1) overflow_kinds.push_back(overflow_kind(ppdu));
    end
  endfunction

  // Where the overflow met the flagged MPDU, from the bytes it delivered
  function automatic overflow_e overflow_kind(exp_ppdu ppdu);
    overflow_e kind;
    if (ppdu.flagged_wanted <= 4) kind = OVERFLOW_FOUR_BYTES;
    else if (ppdu.flagged_bytes <= 4) kind = OVERFLOW_FIRST_WORD;
    else if (ppdu.flagged_bytes >= ppdu.flagged_wanted - 4) kind = OVERFLOW_AT_CLOSE;
    else kind = OVERFLOW_MID_MPDU;
    note($sformatf("PPDU %0d of play %0d overflowed (%s): flagged MPDU of %0d bytes delivered %0d",
                   ppdu.index, ppdu.play, kind.name(), ppdu.flagged_wanted, ppdu.flagged_bytes));
    return kind;
  endfunction

  overflow_e overflow_kinds[$];

  // Checks at the end of the run
  function automatic void final_check();
    int missing = 0;

    // A PPDU that may go undetected drops out of the expectations
    if (optional_first && ppdus.size() > 0 && !ppdus[0].started) begin
      note("PPDU 0 of play 0 was not detected, which the enable test allows");
      ppdus[0].aborted = 1'b1;
      for (int k = 0; k < ppdus[0].mpdu_count; k++) mpdus[ppdus[0].mpdu_first+k].aborted = 1'b1;
    end
    if (overflow_rule) check_overflow_rule();
    if (end_check) check_end_falls();
    foreach (ppdus[i]) if (!ppdus[i].started && !ppdus[i].aborted && open_outcome(i)) drop_open(i);
    foreach (ppdus[i]) begin
      if (ppdus[i].aborted) continue;
      check(ppdus[i].started, "missed_detection", $sformatf(
            "PPDU %0d of play %0d was never detected", ppdus[i].index, ppdus[i].play));
      if (ppdus[i].started) begin
        check(ppdus[i].ended, "rx_pair", $sformatf(
              "PPDU %0d of play %0d has no rx_end", ppdus[i].index, ppdus[i].play));
      end
    end
    foreach (mpdus[i]) begin
      if (mpdus[i].aborted || mpdus[i].delivered) continue;
      if (ppdus[mpdus[i].ppdu].seen_reason == REASON_OVERFLOW && !overflow_rule) continue;
      if (ppdus[mpdus[i].ppdu].seen_reason == REASON_OVERFLOW
          && ppdus[mpdus[i].ppdu].flagged > 0) continue;
      if (ppdus[mpdus[i].ppdu].started_on_full && ppdus[mpdus[i].ppdu].seen_reason == REASON_OVERFLOW) continue;
      missing++;
      check(0, "mpdu_missing", $sformatf(
            "MPDU %0d of PPDU %0d of play %0d (%0d bytes) never delivered",
            mpdus[i].subframe,
            ppdus[mpdus[i].ppdu].index,
            ppdus[mpdus[i].ppdu].play,
            mpdus[i].data.size()
            ));
    end
    if (corrupt("mpdu_missing")) check(0, "mpdu_missing", "one more MPDU expected");
    if (release_waiting) begin
      check(0, "cca_release", $sformatf(
            "PPDU %0d of play %0d: cca_busy still high at the end of the run",
            ppdus[next_release].index,
            ppdus[next_release].play
            ));
    end
    check(starts == ends + aborted_open + corrupt("rx_pair"), "rx_pair", $sformatf(
          "%0d rx_start, %0d rx_end, %0d cut by reset", starts, ends, aborted_open));
    if (overflow_scenario) begin
      check(overflow_ends > 32'(corrupt("overflow")), "overflow",
            "no PPDU ended with reason overflow");
      note($sformatf(
           "%0d PPDUs ended in overflow, %0d MPDUs truncated", overflow_ends, truncated_seen));
    end
  endfunction

endmodule
