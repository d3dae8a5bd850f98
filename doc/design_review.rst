Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan raised five more cases (R1 to R5), and a
review of the landed RTL raised the cases L1 to L28. Each row gives the failing
case, its severity, the fix now in the design, and the test or run that covers
it. A row whose test does not exist yet, or whose test still fails, says so.

Microarchitecture
-----------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - Access-point build, 8 MHz, MCS 9, short GI, last byte at the end of the
       last symbol. One FFT shared by both chains drains two 256-point frames
       in 512 cycles, and a single radix-4 layer needs 780 cycles for 1,560
       bits, so the last byte comes after more than 1,200 cycles against 768.
     - high
     - One SDF datapath per chain with shared control, twiddles and scaling.
       Two cascaded radix-4 layers per clock in the access-point build. The
       equalizer hands tones over in interleaver column order so decoding
       starts after the first column group.
     - ``unit/fft`` (both datapaths); ``top/w8_mcs9_sgi``, whose scoreboard
       holds the last byte to 768 cycles after the last sample (616 cycles
       seen)

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Any PPDU with perfect timing. LTF1 windows started T_cp before the
       useful part and later windows T_cp/2, so SIG and data kept a residual
       phase slope and the SIG CRC failed on nearly every PPDU.
     - high
     - One back-off rule for the LTF1 windows and a fixed, known offset for
       every later window (see R3). The STO is measured against the LTF1
       back-off, later windows move by its integer part, and the channel
       estimate is rotated by the slope of the total shift as it is written.
       The pilot polynomial starts at zero.
     - ``unit/eq`` (timing offset); ``unit/sync``; ``top/mcs0_clean``
   * - F2
     - First PPDU. PREAMBLE enabled no unit that decodes the SIG, so the
       receiver never left PREAMBLE.
     - high
     - The equalizer, demapper, deinterleaver, decoder and SIG parser are
       enabled from the SIG1 window until the SIG is parsed.
     - ``unit/ctl``; ``top/mcs0_clean``
   * - F3
     - Any filtered or unsupported PPDU. SLEEP disabled the ring, whose
       sample counter fed the end comparator, so the end was never reached.
     - high
     - The sample counter and end comparator form an always-on timebase in
       the controller, compared modulo 2^24 as "reached or passed".
     - ``unit/ctl``; ``top/filtered_id``; ``top/ldpc_unsupported``
   * - F4
     - A PPDU ends while the back end still decodes its last symbol for up to
       720 cycles. One state machine could not be back in listen within 64
       cycles.
     - high
     - Separate front and back state machines with a tag per PPDU.
     - ``unit/ctl``; the controller proof of ``make formal``;
       ``top/back_to_back_short``
   * - F5
     - 2 MHz, MCS 7, a 20-byte unaggregated frame with a foreign receiver
       address. The address is known about 150 cycles after the computed
       end, when nothing could end the PPDU any more, so no ``rx_end`` came.
       An early end followed by the last byte could also give two.
     - high
     - The first terminal event per tag is latched, terminal events are taken
       in every state, and exactly one ``rx_end`` is issued.
     - ``unit/ctl`` (event after the end); ``top/short_frame_ra``
   * - F6
     - Access-point build, 8 MHz. A 512-sample ring lost the start of the
       640-sample STF before detection, so the fine CFO paired LTF1 with STF
       samples.
     - high
     - 1,024-sample ring in the access-point build. The fine CFO finishes
       before the LTF1A burst.
     - ``unit/sync`` (8 MHz schedule); ``top/w8_mcs9_sgi``;
       ``top/mrc_unequal``; ``top/w8_repeat``
   * - F7
     - Access-point build, 8 MHz, MCS 9. One read per cycle from a survivor
       memory of four trellis steps per word gives at most 1.8 bits per cycle
       after a 96-step traceback.
     - high
     - The traceback reads at least twice the write rate. The final
       traceback and ordered flush take at most 50 cycles.
     - ``unit/vit`` (4 bits per cycle sustained, final flush within 34
       cycles)
   * - F8
     - A station receives an S1G Beacon. Bytes 4 to 9 are the sender's
       address, so the early address check dropped every beacon. PV1 frames
       have no receiver address there either.
     - high
     - The address filter applies only to protocol version 0 data,
       management and control frames.
     - ``unit/mpdu``; ``top/beacon``
   * - F9
     - Listen-power mix. With 20 addressed PPDUs drawn at random their
       airtime share ranged from 14 % to 27 %, and the duty ratio exceeded
       25 % on about one seed in three.
     - high
     - The addressed PPDUs are every fifth in order of airtime, and the SIG
       chain is enabled only for the two SIG symbols.
     - ``make listen-power`` (``doc/results.rst``)
   * - F10
     - A 2 MHz MCS 0 PPDU with two streams and length 256 is unsupported.
       With single-stream N_DBPS the receiver slept 39 symbols past the real
       end. LDPC with length 103 slept one symbol too long.
     - high
     - N_DBPS over every width, MCS and stream count, the LDPC and STBC
       rules, and the extra training symbols.
     - ``unit/sig``
   * - F11
     - A station receives 2 MHz MCS 8, or the access-point build 2 MHz MCS 9
       with one stream (an invalid pair). The end was undefined.
     - medium
     - The end covers every SIG-encodable MCS. Invalid pairs and reserved
       values are unsupported and return to listen at once.
     - ``unit/sig``; ``top/mcs9_2mhz_invalid``; ``top/sta_mcs8_unsupported``
   * - F12
     - A MAC stall fills the buffer. Closing the MPDU needed a word that did
       not exist, so the truncated last beat or the next PPDU's first word
       was lost. At an MPDU boundary a good MPDU was marked truncated.
     - high
     - One word is kept for the close of the MPDU at which the buffer
       overflows, and ``rx_end`` follows that write. The rule for where that
       word goes is now the one of L12.
     - ``unit/mpdu`` (overflow mid-MPDU and at a boundary); ``top/overflow``;
       ``top/overflow_mid_mpdu``; ``top/sta_overflow``
   * - F13
     - After any PPDU the detector's running sums, held while disabled,
       subtracted products they never added, and the power-rise check after
       a SIG-A CRC failure used a stale power.
     - high
     - On each entry to listen the detector rebuilds its sums and power
       history from the ring before it qualifies a peak.
     - ``unit/det`` (replay cases at 2, 4 and 8 MHz);
       ``top/long_dstf_sigfail``; ``top/back_to_back``; ``top/w8_repeat``
   * - F14
     - Access-point build, 8 MHz, LTF1B. A one-port weights memory needed a
       read and a write per tone to average with LTF1A.
     - medium
     - LTF1A is held in a separate memory, so the weights memory takes one
       write per tone.
     - ``unit/eq`` (``w8_long_mrc``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An aggregated PPDU whose only delimiter is corrupt, an unaggregated
       PSDU under ten bytes, or a delimiter whose length runs past the PPDU.
       No terminal event occurred, so the back end never left RUN and every
       later ``rx_start`` waited.
     - high
     - The deaggregator raises a terminal event once it has consumed the last
       decoded bit. An open MPDU closes as truncated, held bytes are
       released with their FCS result, and ``rx_end`` good follows unless an
       earlier event was latched.
     - ``unit/mpdu`` (PPDU cut mid-MPDU); ``top/ampdu_only_delim_bad``;
       ``top/ampdu_len_past_end``
   * - R2
     - Access-point build, 8 MHz MCS 9, chain 0 at 35 dB SNR and chain 1 at
       15 dB. Both AGCs bring the chains to the same level, so weights of
       ``conj(H_c)/sum|H_c|^2`` split evenly and the combined SNR falls to about
       21 dB.
     - high
     - Maximal-ratio weights with each chain's own noise:
       ``w_c = (conj(H_c)/sigma_c^2) / sum(|H_c|^2/sigma_c^2)`` and
       ``CSI = sum(|H_c|^2/sigma_c^2)``.
     - ``top/mrc_unequal`` (8 MHz MCS 9, chains at 35 and 15 dB)
   * - R3
     - 8 MHz short GI. Windows starting T_cp/2 before the end of the guard
       began at the first sample of the 32-sample short guard, so a 4-sample
       echo or 25 ppm drift over 511 symbols pulled the previous symbol in.
     - high
     - Windows after LTF1 start T_cp/4 before the end of their guard. The
       channel estimate is rotated by the extra T_cp/4 together with the STO
       shift.
     - ``unit/eq`` (timing offset); ``top/w8_mcs9_sgi``;
       ``top/sgi_first_symbol``
   * - R4
     - A station with the ID filter on receives an S1G Beacon or broadcast
       frame. Its SIG ID is the group one, so the PPDU was filtered before
       the address filter could pass it.
     - high
     - Two programmable ID and uplink pairs, each with an enable. A PPDU is
       filtered only if it matches no enabled pair.
     - ``unit/ctl``; ``unit/sig`` (both pairs); ``top/group_id``
   * - R5
     - A 1,500-byte MPDU of an A-MPDU leaves while the rest is on the air.
       A last-MPDU-of-PPDU flag on its first beats cannot be known, so the
       hardware had to guess.
     - medium
     - The flag is replaced by a 4-bit PPDU sequence number on every beat,
       also given in the receive vector.
     - ``unit/mpdu``; ``top/back_to_back``, whose scoreboard matches every
       beat's sequence number with ``rxv_seq``

Review of the landed RTL
------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Station build in synthesis. The eight survivor banks of 24 x 128 bits
       were under the RAM wrapper's 4,096-bit threshold, so about 25,000 flip-
       flops held them and the station build came out larger than the access-
       point build.
     - medium
     - The station writes two groups per word through a one-group holding
       register, so both builds have four banks of 24 x 256 bits in memory
       macros. The traceback still reads one word per cycle.
     - ``unit/vit`` (final flush 38 cycles); the holding-register assertions of
       the decoder's checker; ``make synth``
   * - L2
     - Access-point build, 8 MHz MCS 9, short GI, a 388-byte PSDU whose tail
       ends with the last symbol. The last byte and ``rx_end`` came 765 cycles
       after the last sample against 768, because the FFT drain and the hand-
       over from the equalizer's second pass to the decoder ran over their
       budgets.
     - high
     - FFT registers only after the input shift, each twiddle multiplier and
       the output (drain 2^size + 4 cycles). The pilot fit and pass 2 CORDICs
       run several iterations per clock. A single copy skips the reciprocal.
       Pass 2 reads from the cycle its noise scale arrives. The window burst
       ends as the ring returns the window's last sample.
     - ``unit/fft`` (drain limit); ``unit/cordic``;
       ``top/latency_w8_mcs9_sgi``; ``make latency``. The stages are still over
       the plan's budgets (see the known issues).
   * - L3
     - The macro tiling functions of ``kd_ram_sp`` and ``kd_ram_1r1w`` were the
       same code twice.
     - low
     - One package, ``kd_ram_tiling_pkg``, serves both wrappers.
     - ``unit/ram``; ``make lint``; ``make elab``
   * - L4
     - A flush while the estimator's weight pass has rotations in flight. The
       weights took the CORDIC's own valid, so a rotated tone could leave after
       the flush, and the equalizer kept a flushed copy of every CORDIC valid.
     - medium
     - Both CORDICs and the reciprocal have a flush input, and the copies are
       gone.
     - ``unit/cordic`` (20 flushes in mid-operation); ``unit/eq``
       (``w2_flush``)
   * - L5
     - A PPDU whose tones are mostly above 30.1 dB. ``rxv_snr`` read 26.5 dB
       for a true 30.2 dB, because the SNR used the CSI saturated at 30.1 dB.
     - medium
     - The estimator sends the CSI as a 12-bit mantissa with a 4-bit exponent.
       The pilot fit, noise sum and SNR take it in full, and pass 2 keeps the
       saturated Q10.6 form for the LLR weights.
     - ``unit/eq`` (``w2_data_noise``, ``w8_flush_rotate``, ``w2_clean``);
       ``top/snr_steps``
   * - L6
     - Traveling pilots at 20 dB. The pilot noise estimate read 3.9 dB high.
       The fit counted P - 2 degrees of freedom instead of P - 1, the estimate
       error grows with the 1.5 amplitude, and the unweighted phase fit leaked
       the noise of weak pilots.
     - high
     - P - 1 degrees of freedom, a CSI-weighted fit, and the traveling-pilot
       excess taken off the noise sum.
     - ``unit/eq`` (``w2_traveling``, ``w8_traveling_low_snr``);
       ``top/snr_steps``
   * - L7
     - A PPDU that loses its carrier in its first data symbols, closely
       followed by a good one. The equalizer's quality report carried no tag,
       so the controller credited it to whichever PPDU the equalizer was
       working on.
     - medium
     - The status interface carries the PPDU tag, and the controller drops a
       report whose tag is not its PPDU's.
     - ``unit/ctl`` (report of another PPDU); ``top/quality_tag``
   * - L8
     - 2 MHz MCS 0 sensitivity run. The antenna-referred noise lay 7.4 dB above
       the reset energy-detect threshold, so ``cca_busy`` was still high when
       the next PPDU started after 191 of 200 PPDUs.
     - medium
     - The interface says how to program the threshold 8 dB over the radio's
       noise floor, and the target runs and low-SNR cases program it so. The
       RTL was not at fault.
     - The ``cca_bound`` check in every top-level test; ``top/cca_low_snr``;
       ``make sensitivity``
   * - L9
     - 2 MHz MCS 4 PPDU 106 and MCS 7 PPDU 33 of the sensitivity runs with the
       gain loop on. An attack on the previous PPDU's tail was followed by an
       acquisition that raised the gain on noise alone, so the next STF showed
       no power rise.
     - high
     - Acquisition never raises the gain index above the one held before the
       attack.
     - ``unit/agc`` (burst end after the freeze);
       ``top/sta_agc_sens_mcs4_ppdu106``; ``top/sta_agc_sens_mcs7_ppdu33``
   * - L10
     - 2 MHz MCS 0 at 6.85 dB. Eight of 200 PPDUs ended with SIG CRC where the
       floating-point receiver lost two. The rotation test on SIG2 ran on tones
       not yet turned by the fitted pilot phase, so S1G_SHORT was read as
       S1G_LONG.
     - high
     - The CSI-weighted squares of the SIG data tones are summed as complex
       numbers and turned by twice the fitted phase before the test.
     - ``top/sig_sens_mcs0_ppdu0``; ``make sensitivity`` with ``--float-sig``
   * - L11
     - A SIG result that arrives after the second data window was planned. That
       window kept the normal guard interval.
     - medium
     - The scheduler plans no data window after the first until the SIG result
       has arrived, and the checker asserts it.
     - ``unit/sync`` (``late_sig_2mhz``, ``late_sig_8mhz``)
   * - L12
     - A MAC stall fills the buffer. A normal close could take the spare word,
       so the next MPDU's first word was dropped with no beat, and an MPDU of
       four bytes or less was lost at its close, unflagged.
     - high
     - Every word is written normally only with two words free. The word that
       finds one word free ends its MPDU as a truncated last beat in the spare
       word, and ``rx_end`` (overflow) follows. This replaces the boundary rule
       of F12.
     - ``unit/mpdu``; the checker's ``a_spare_word_truncates``; ``make
       formal``; ``top/fill_first_word``, ``top/fill_mid_mpdu``,
       ``top/fill_at_close``, ``top/fill_four_bytes``
   * - L13
     - The receiver is switched off and on. The detector's rebuild read ring
       words that were not written while it was off, so a tone could be taken
       for an STF.
     - medium
     - The detector drops its history in every cycle with the receive enable
       low and rebuilds as after a reset.
     - ``unit/det`` (``receiver_off`` cases); ``top/enable_restart``
   * - L14
     - The boot table's SIG CRC took the upper four bits of the HT-SIG CRC-8,
       which misses the published example of 26 bits whose CRC-4 is 0101.
     - high
     - The table runs the CRC-4 with generator D^4 + D + 1, register preset to
       ones, remainder complemented. The model and the RTL read the same table,
       and every case was regenerated.
     - ``model/self`` (``test_sig_crc_known_answer``)
   * - L15
     - The proof covered the output buffer alone, bounded at 26 cycles, not the
       deaggregator.
     - medium
     - The deaggregator and the buffer are proven together, unbounded, by
       k-induction and PDR, with cover reachability.
     - ``make formal``; the MPDU checker in every test
   * - L16
     - A PPDU ends with SIG CRC and delivers nothing. The scoreboard paired the
       next PPDU's MPDU with it and reported a false latency and sequence
       failure.
     - low
     - The scoreboard pairs MPDUs with PPDUs by the sequence number of
       ``tuser`` and ``rxv_seq``.
     - ``top/sigcrc_then_fcs_bad``
   * - L17
     - A 90 dB level step at 2 MHz. The gain loop settled 3.0 dB above its
       target, outside the settling band, because its band was as wide as the
       band the specification allows.
     - medium
     - The settling rule is specified, and the loop's band is 2.5 dB.
     - ``unit/agc``
   * - L18
     - Equalizer bench limits that no stimulus could reach (EVM -25 dB at 20 dB
       noise, SIG CSI against the equalized noise).
     - medium
     - EVM against the model's equalizer on the same tones plus a -60 dB
       quantization floor, and SIG CSI against the LTF noise.
     - ``unit/eq``
   * - L19
     - The equivalence reference of the station build had x findings. A short
       flip-flop RAM could be read past its end, and indexes in the FFT and the
       deinterleaver could run past their arrays.
     - medium
     - The RAM is read by comparison, and the FFT and deinterleaver indexes
       stay inside their arrays.
     - ``make pnr`` (equivalence of each block); ``unit/ram``; ``unit/fft``;
       ``unit/dint``
   * - L20
     - The reset was never timed, because its false path held at every stage of
       the layout.
     - medium
     - The false path is removed before the clock tree, and the buffered reset
       is timed at its data pins.
     - The reset-slack column of ``make pnr``
   * - L21
     - Gate-level run of either build from unknown state. The pilot table's
       read enable was unknown for about 100 edges after rx_start, because the
       equalizer's fitted symbol size had no reset, and the macro models
       checked their enables before the first reset.
     - high
     - The fitted symbol size is reset. The macro models check an enable from
       the first edge at which it is known, and an enable never known fails the
       run.
     - ``make gate-sim`` (both builds)
   * - L22
     - A PPDU 200 samples after a PPDU whose SIG CRC failed. The receiver
       listened while the first PPDU's data was still on the air, its windows
       entered the noise floor, and the second PPDU ended as carrier lost.
     - high
     - Once 64 windows are averaged, a window more than 3 dB above the floor is
       left out of it and raises the floor by 1/256 dB instead (see L25).
     - ``unit/agc``; ``top/sigcrc_then_fcs_bad``;
       ``top/sta_sigcrc_then_fcs_bad``
   * - L23
     - 8 MHz, a PPDU 124 samples after the previous one. The rise check passed
       only after the correlation peak, so the peak search restarted late,
       ``stf_end`` and the computed end came late, and the front end was still
       in DATA 65 cycles after the end.
     - medium
     - The peak search follows the correlation test alone, and the report waits
       for the rise check while the correlation holds.
     - ``unit/det`` (close PPDUs, repeated STF timing); ``make random-long``
   * - L24
     - Four-state simulation, the receiver switched off and on in front of an
       STF. A ring word never written since reset could bring an unknown value
       into the detector's sums.
     - medium
     - The detector drops its history while the receiver is off (L13), and its
       checker asserts that no unknown value reaches the correlation, power or
       early-power sums.
     - ``make test-sim`` (``enable_restart``, ``enable_restart_early``)
   * - L25
     - The noise rises by 10 dB while the receiver listens. The 3 dB gate of
       L22 left every window out, the floor stayed at the old level, and a
       PPDU whose signal vanished midway ran to its computed end instead of
       ending as carrier lost.
     - high
     - A window above the gate raises the floor by 1/256 dB, so a rise of
       10 dB is followed within 12 ms. The listen gain backs off 1 dB when most
       windows lie within 16 dB of the target, so the noise does not creep up.
     - ``unit/agc`` (``floor_rise``, ``floor_fall``, ``early_listen``,
       ``creep``); ``top/noise_rise_carrier_lost`` and its ``_w8``, ``sta_``
       and ``sta_..._w4`` forms
   * - L26
     - 2 MHz MCS 0 near sensitivity. The detector's STF end came up to five
       samples early, and the computed end, counted from it, let ``cca_busy``
       fall 77 cycles before the PPDU's end.
     - medium
     - The end is counted from the STF end plus the timing offset measured on
       LTF1, the same timing that places the FFT windows.
     - ``unit/sig``; ``top/cca_end_sens_mcs0``;
       ``top/sta_cca_end_sens_mcs0``; the end check of ``make sensitivity``
   * - L27
     - 2 MHz MCS 0, PPDU 122 of the sensitivity set. A SIG1 pilot had faded to
       0.13 of its estimate, and the affine pilot fit took its angle at full
       weight, tilted SIG1 by 3.7 degrees per subcarrier and failed the SIG
       CRC.
     - medium
     - The SIG symbols fit the common phase only, taken as the angle of the
       CSI-weighted sum of the pilots.
     - ``top/sig_sens_mcs0_ppdu122``; ``top/sta_sig_sens_mcs0_ppdu122``;
       ``unit/eq`` (``w2_faded_sig_pilot``)
   * - L28
     - A synchronizer flush in the middle of a window burst. Ring reads granted
       just before the flush returned after it, the stale word entered the
       burst buffer, and the next PPDU's schedule stalled after its first
       window.
     - high
     - Ring words granted before a flush are dropped.
     - ``unit/sync`` (``flush_mid_burst``)

LDPC change
-----------

The plan's LDPC section was reviewed in the same way before its design work,
and raised the cases D1 to D5.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Access-point build, 8 MHz MCS 9 rate 5/6, short GI, an A-MPDU of 26
       full codewords that ends with the last symbol. Decoding ends near cycle
       670, and then 51 words each need a write and a read of the one-port
       output buffer, so the last beat leaves at about cycle 772.
     - high
     - The output buffer is a one-read one-write memory that takes a word and
       gives a word in the same cycle, with the read FIFO kept. The LDPC
       latency is measured where the last byte leaves the AXI4-Stream.
     - ``unit/mpdu`` (``ldpc_ampdu_burst_no_stall``,
       ``ldpc_psdu_burst_no_stall``: the last beat leaves 6 and 7 cycles after
       the last input bit, 887 with the one-port read rule); the latency check
       of every top-level LDPC test; ``make latency`` and ``make throughput``
       with LDPC (``doc/results.rst``).
   * - D2
     - 8 MHz MCS 9, a 400-byte unaggregated PSDU in two codewords. The second
       codeword does not start on a byte, and in an A-MPDU the first
       delimiter spans two decoder words behind SERVICE, so word logic on the
       decoder's beats fails every delimiter CRC and the FCS.
     - high
     - ``kd_mpdu`` descrambles the continuous stream and realigns it through a
       shift register into PSDU-aligned 32-bit words, for BCC and LDPC alike.
     - ``unit/mpdu`` (``ldpc_psdu_two_codewords``, ``ldpc_ampdu_two_codewords``
       with 1,604 and 1,603 bits, ``ldpc_ampdu_delimiter_spans_beats``);
       ``unit/ldpc`` (``ppdu_400_bytes``, ``ampdu_8mhz_mcs2``);
       ``top/ldpc_two_codewords``. No PPDU splits its information bits 1,603
       and 1,604 under N_pld in whole symbols (``doc/ldpc.rst``), so the
       top-level test splits them 1,228 and 1,229 (8 MHz MCS 2).
   * - D3
     - Access-point build, 8 MHz MCS 9, a 14-byte ACK. 1,428 repeated bits
       against a shortened codeword of 444 transmitted bits, which the plan
       made unsupported. N_pld also differs between unaggregated and
       aggregated PPDUs.
     - medium
     - The first fix wrapped repeated bits over the codeword. It was replaced
       when N_pld was settled in whole symbols for both aggregation values
       (row E2): the 14-byte ACK then has no repetition, and no SIG repeats
       more bits than a codeword sends.
     - ``unit/sig`` (``ldpc_pld_*`` against the model); ``unit/ldpc``
       (``repeat_extra``, ``repeat_g8_*``, ``repeat_g31_*``);
       ``top/ldpc_w8_mcs9``, ``top/ldpc_npld_w8``
   * - D4
     - 2 MHz MCS 4, a 150-byte PPDU to another station in one 1,944-bit
       codeword. Its receiver address is known only after all 8 data symbols
       and the decode, so the plan's listen-power model does not cover LDPC.
     - low
     - Listen power is measured again with LDPC PPDUs in the mix. A check
       on the systematic bits before decoding was not adopted, because a wrong
       early drop loses a frame.
     - ``make listen-power`` with the LDPC mix (``doc/results.rst``)
   * - D5
     - Each posterior bank (15,552 bits) and the check messages are above the
       4,096-bit limit of the RAM wrappers, and a one-read one-write macro gives
       one block column per cycle, about 88 cycles an iteration at rate 5/6.
     - low
     - Each bank is kept in flops as column groups of lines of 81 x 8 bits
       (row E3). The check messages, which are read and written a layer at a
       time, moved to a one-read one-write RAM of one word per layer.
     - ``make synth``; the cycles per iteration in ``doc/ldpc.rst``, checked
       against the schedule ROM by ``unit/ldpc_core``

LDPC storage change
-------------------

The first decoder filled its banks through ports that could each reach any
position, which made it about 800,000 cells. The plan moved to line-wide ports
on banks kept as column groups, and the change was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Access-point build, 8 MHz rate 1/2, a last codeword of 1,944 bits at 5
       iterations. Consecutive layers share three to five block columns, so
       with two cycles from a layer's last read to its first write an
       iteration takes at least 36 cycles and the last byte lands near cycle
       773.
     - medium
     - A line written back is bypassed to a read of the same cycle within its
       slot, and each slot writes back first the columns that the next layer
       reads. The generator orders the groups under these rules and reaches
       the least issue-group count for every code, 24 cycles an iteration for
       1,944 bits at rate 1/2 with four slots.
     - ``unit/ldpc_core`` (every code's cycles per iteration against the
       generator's figure, both builds); ``make latency`` with LDPC
       (``doc/results.rst``).
   * - E2
     - Under N_pld = N_SYM_init N_DBPS no SIG repeats a codeword more than
       once, so wrap and scaling logic would be unreachable and its tests would
       exercise nothing.
     - medium
     - N_pld is taken in whole symbols for both aggregation values, the
       assembly has no wrap logic, and an assertion holds the repeat count
       within the bits sent. The heaviest repetition of the extra-symbol rule
       (8 MHz MCS 7, 1,314 over 1,494) is the repetition test.
     - ``unit/ldpc`` (``repeat_g8_*``, ``repeat_g31_*`` against ``plain_*``);
       ``top/ldpc_w8_repeat``; ``model/self``
   * - E3
     - Station build: the banks, the messages, the fill-or-slot select on every
       bank bit and the slots' read muxes do not shrink with the slot count, so
       a 180,000-cell budget leaves no room for the rest.
     - medium
     - The station budget is 220,000 cells. A station bank group may be a
       one-read one-write RAM if that is smaller.
     - ``make synth`` (``doc/implementation.rst``); the budget is met in
       both builds since each bank line has a clock gate
   * - E4
     - The plan gave 25 issue groups an iteration for 648 bits at rate 1/2 with
       four slots, where a balanced map reaches 24, so a check written from the
       plan would fail.
     - low
     - Every code reaches the least issue-group count at two and four slots.
     - ``rtl/ldpc/gen_ldpc_rom.py`` (fails on a code above the least count)


1 MHz channels
--------------

The plan for 1 MHz channels, S1G_1M and MCS 10 was reviewed in the same way before its design
work. Each row names the tests that cover it. Every top-level test named in the rows passed in
Verilator on commit ``212394f``, whose RTL is the final one, and the ``w2_rx_w1_ppdu`` tests also
on ``10f889b``. The notes of older runs in the rows say where they failed before the 1 MHz
equalizer was built. The make targets that the rows name were not run.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - With no ID field every foreign 1 MHz PPDU pays the channel estimator over LTF1 and
       five units over six SIG symbols, which a cost model put at 25.1 to 27.0 % listen duty
       against the 25 % target. A-MPDUs of 1,500 bytes cannot be signalled at MCS 0 or 10.
     - high
     - The SIG units are enabled for each SIG symbol's burst only, and ``kd_chest`` for the
       LTF1 windows only. The 1 MHz mix caps its lengths to what LENGTH can signal.
     - ``make listen-power`` at 1 MHz, not yet run. Every 1 MHz top-level test plays the six
       SIG bursts (``top/w1_sweep``, ``top/w1_sig_errors``).
   * - F2
     - Coarse timing early by more than T_cp/2 puts LTF1C and LTF1D across the previous
       symbol, so both enter the four-symbol average and the noise estimate.
     - medium
     - The STO is estimated from LTF1A/B and applied from LTF1C on, and the A/B estimate is
       rotated to match.
     - ``top/w1_early_timing`` and ``top/sta_w1_early_timing`` (STF drawn out 4, 8 and 12
       samples early). At 12 samples the A/B phase slope reaches half a turn per tone, which
       the model reads as early; ``model/self`` checks that the case reaches it. At unit
       level ``unit/sync`` cases ``stf_end_early_1mhz``, ``stf_end_late_1mhz`` and
       ``late_sto_1mhz``, which were not run for this table.
   * - F3
     - An own A-MPDU of six MPDUs whose first Address 1 has a decoder error is filtered by an
       early check on the first address, losing five good MPDUs.
     - medium
     - The early check drops an A-MPDU on its first address only if the first delimiter has
       EOF set, otherwise at the first MPDU with a good FCS.
     - ``top/w1_ampdu_ra`` and ``top/sta_w1_ampdu_ra`` (foreign A-MPDUs of one and of three
       MPDUs, own ones of one and three, and an own one of three with a flipped Address 1
       bit); the random cases with foreign A-MPDUs at every width, whose eight top-level
       tests passed at ``865828c`` (``top/random_ap_w4_s1``, ``top/random_sta_w4_s1``,
       ``top/backpressure_random`` and the ``random_ldpc_`` tests at 2, 4 and 8 MHz).
       ``top/sta_w1_ampdu_ra`` failed there, at the 1 MHz SIG.
   * - F4
     - A 511-byte PSDU at MCS 10 takes 684 data symbols (27.9 ms). A symbol count sized from
       the 9-bit LENGTH wraps and ends the PPDU at symbol 172, and the pilot-slope range was
       too small.
     - medium
     - N_SYM, the symbol index and the end arithmetic are sized for 684, and the slope loop's
       range for 1.75 rad at tone 13.
     - ``top/w1_long_mcs10`` and ``top/w1_long_mcs10_ldpc`` in both builds (traveling
       pilots over 52 pattern wraps and 5 polarity wraps, 25 ppm SFO). At unit level
       ``unit/sync`` case ``longest_1mhz``, not run for this table.
   * - F5
     - The in-band tones of a 2 MHz STF are periodic at 8 samples in a 1 MHz channel, and one
       SIG in sixteen of such a PPDU passes the CRC-4 and sleeps the receiver for up to 27.9 ms.
       A 1 MHz PPDU in a 2 MHz channel does the same.
     - medium
     - ``kd_chest`` scores LTF1 against the configured width's sequence at every width, and a
       PPDU that fails ends ``rx_end`` unsupported before its SIG, back in listen at once.
     - ``top/w1_rx_w2_ppdu`` and ``top/w2_rx_w1_ppdu`` in both builds, which expect no
       ``rxv_sig_valid`` and listen again within 64 cycles of the end of the would-be first SIG
       symbol. ``top/w2_rx_w1_ppdu`` and ``top/sta_w2_rx_w1_ppdu`` passed at ``865828c``;
       ``top/w1_rx_w2_ppdu`` failed there.
