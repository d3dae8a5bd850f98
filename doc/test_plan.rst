Top-level test plan
===================

Each top-level test plays one case of the reference model, or a testbench scenario
built on one, into the access-point or the station receiver. The tests are the lines
of ``dv/tests/tests.txt``, and the testbench document describes the checks they run.
The tables below give the tests that check each feature, target and corner case of
the requirements and of the interface specification. "Not yet" means that no
top-level test checks the item today. Unit benches, formal proofs and the
sensitivity and listen-power measurements appear here only where no top-level test
exists.

Every test runs these checks on every PPDU it plays, so they are not repeated below:
``rx_start`` and ``rx_end`` alternate with one ``rx_end`` per ``rx_start``, the
reason is the expected one, MPDUs leave in air order and each exactly once with the
expected bytes and ``tuser`` status, the ``tuser`` sequence number equals ``rxv_seq``,
the SIG fields at ``rxv_sig_valid`` are the expected ones, ``rxv_quality_valid``
comes with ``rx_end``, the front state is LISTEN 64 cycles after the computed end,
``cca_busy`` is held from detection to the computed end and falls within 192 cycles of it
when only noise follows, ``rx_end`` and the last byte arrive within 768 cycles of the
last sample, the stream keeps its beat while stalled, ``fcs_ok`` and ``truncated`` are low
on every beat before an MPDU's last, the outputs are inactive in
reset, every table and configuration write completes without error, there is no
``rx_start`` outside a PPDU of the case, and the capture passes ``pcap_check.py``.

Reception
---------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - 2 MHz S1G_SHORT, MCS 0, one MPDU, no impairment
     - ``mcs0_clean``, ``sta_mcs0_clean``
   * - +50 kHz CFO, 25 ppm SFO, two-tap channel, 15 dB SNR
     - ``mcs0_impaired``, ``sta_mcs0_impaired``
   * - -50 kHz CFO
     - ``mcs0_cfo_neg``
   * - Single-user S1G_LONG with D-STF, D-LTF and SIG-A
     - ``mcs0_long``
   * - A-MPDU with EOF padding
     - ``ampdu``
   * - A-MPDU delimiter with a corrupted length, recovered by the signature scan
     - ``ampdu_resync``, ``sta_ampdu_resync``
   * - A-MPDU delimiter whose length runs past the PSDU, MPDU closed truncated
     - ``ampdu_len_past_end``
   * - A-MPDU whose only delimiter is corrupt, reason good with no MPDU
     - ``ampdu_only_delim_bad``
   * - PPDUs 200 samples apart
     - ``back_to_back``
   * - PPDUs 40 us apart, the second detected while the first is still decoded
     - ``back_to_back_short``
   * - MCS above 0 delivered
     - ``pilot_interferer`` (MCS 2), ``back_to_back_short`` (MCS 3), ``mrc_equal``
       (MCS 4), ``sgi_first_symbol`` (MCS 5), ``w2_mcs7_sgi``, ``w4_mcs7`` and
       ``sta_w4_mcs7`` (MCS 7), ``w8_mcs9_sgi`` and ``mrc_unequal`` (MCS 9)
   * - MCS 1, 6 and 8 delivered
     - The ``sweep_`` tests below, ``random_ap_w4_s1`` and ``random_sta_w2_s1``
       (MCS 1), ``random_sta_w2_s1`` (MCS 6)
   * - Every width and MCS of each build, in S1G_SHORT and S1G_LONG, with normal
       and short GI, one short PSDU of three data symbols or more each
     - Access point: ``sweep_w2``, ``sweep_w2_mcs8``, ``sweep_w4``,
       ``sweep_w4_mcs8_9``, ``sweep_w8_mcs0_4``, ``sweep_w8_mcs5_9``. Station:
       ``sweep_sta_w2``, ``sweep_sta_w4``.
   * - A-MPDU at 4 and 8 MHz
     - ``sweep_w4``, ``sweep_sta_w4``, ``sweep_w8_mcs5_9`` (MCS 5, three MPDUs)
   * - Random PPDU descriptors (width, MCS, format, guard interval, aggregation, lengths, own,
       group or foreign ID and address, out-of-range MCS) with random stalls and gaps
     - ``random_ap_w2_s1``, ``random_ap_w4_s1``, ``random_ap_w8_s1``, ``random_sta_w2_s1``,
       ``random_sta_w4_s1``. ``make random-long`` runs ten more seeds of 20 PPDUs per build
       and width outside CI.
   * - 4 MHz channel
     - ``w4_mcs7``, ``w4_mcs0_long``, ``sta_w4_mcs7``
   * - 8 MHz channel
     - ``w8_mcs9_sgi``, ``mrc_unequal``
   * - Two chains with maximal-ratio combining, equal and unequal chain SNR
     - ``mrc_equal``, ``mrc_unequal``. The other access-point tests play one chain's
       samples into both chains.
   * - Short guard interval, normal guard interval on the first data symbol
     - ``sgi_first_symbol``, ``w2_mcs7_sgi``, ``w8_mcs9_sgi``
   * - Traveling pilots, 511-symbol PPDU across the 14-pattern and 127-symbol wraps
     - ``tp_wrap``
   * - Narrowband interferer on a pilot tone
     - ``pilot_interferer``
   * - Channel smoothing allowed by ``CTRL.SMOOTHING`` and the SIG bit, with MCS 7 and S1G_LONG
       PPDUs received on a channel of little delay spread, and ``rxv_smoothing`` equal to the SIG
       bit with the register set and clear
     - ``smoothing_on``, ``sta_smoothing_on``, ``smoothing_off``
   * - No smoothing while either bit is clear, shown by MCS 7 PPDUs received behind a -3 dB tap
       at 8 samples, where a smoothed estimate would be 16 dB from the channel on average
     - ``smoothing_selective``, ``sta_smoothing_selective``, ``smoothing_selective_bit_clear``,
       ``sta_smoothing_selective_bit_clear``
   * - Cases played with the gain loop on (``+gain_loop``)
     - ``agc_mcs0_clean``, ``agc_mcs0_impaired``, ``agc_back_to_back``, ``agc_noise_after``,
       ``agc_w8_mcs9_sgi``, ``agc_mrc_unequal``, ``sta_agc_w4_mcs7``, ``sta_agc_mcs0_clean``.
       The other cases write ``CTRL`` = 1, which leaves the gain loop off at the manual gain
       index 64.
   * - Gain loop settling within four STF repetitions, gain steps, 12-bit clipping, on both
       chains of the access point, from the sensitivity floor to clipping
     - ``levels_w2``, ``levels_w4``, ``levels_w8`` (two chains, chain 1 6 dB below chain 0),
       ``sta_levels_w2``, ``sta_levels_w4``: MCS 0 PPDUs at 8, 16, 30, 45, 60 and 75 dB over noise
       of 20 dB at the antenna, with the gain loop on and ``gain_settle`` on every STF that the
       loop attacks
   * - Detection with the gain loop of the two PPDUs that it missed in ``make
       sensitivity`` (2 MHz MCS 4 PPDU 106 after PPDU 105, MCS 7 PPDU 33 after
       PPDUs 31 and 32)
     - ``sta_agc_sens_mcs4_ppdu106``, ``sta_agc_sens_mcs7_ppdu33``
   * - Detection with the gain loop from reset of the first PPDU of the two-chain 2 MHz
       MCS 0 BCC run of ``make sensitivity``, whose noise lies 1 dB below the gain target at
       the reset index
     - ``reset_sens_mcs0_ppdu0``
   * - The first STF after the gain loop starts, at the start bound of ``doc/agc.rst`` (100 us,
       counted from the first sample after ``CTRL.RX_EN`` is set with ``CTRL.AGC_EN`` after reset,
       or after ``CTRL.AGC_EN`` is set), one MCS 0 PPDU at 10 dB SNR over noise of 0, 25,
       50, 75 and 100 dB at the antenna, every width of each build
     - ``start_reset_w2``, ``start_enable_w2``, ``start_reset_w4``, ``start_reset_w8``,
       ``start_enable_w8``, ``sta_start_reset_w2``, ``sta_start_enable_w2``,
       ``sta_start_reset_w4``, ``sta_start_enable_w4``
   * - ``rxv_snr`` and ``rxv_sfo`` within the model's tolerance at 10, 20, 30 and
       40 dB SNR, fixed and traveling pilots
     - ``snr_steps``, ``sta_snr_steps``
   * - ``rxv_rssi``, ``rxv_cfo``, ``rxv_snr`` and ``rxv_sfo`` within the tolerances of the
       interface specification, on clean and impaired PPDUs (CFO up to 45 kHz either way, 25 ppm,
       a second tap, traveling pilots at 2 MHz, MCS 0 and 3) at every width of each build
     - ``vector_w2``, ``vector_w4``, ``vector_w8``, ``sta_vector_w2``, ``sta_vector_w4``, and
       RSSI and CFO in the ``levels_`` tests
   * - ``rxv_snr`` with traveling pilots and the SIG smoothing bit set while
       ``CTRL.SMOOTHING`` is clear, so the estimate is not smoothed, within the tolerance rule
       of the interface specification with s = 1/2
     - ``snr_steps_sig_smoothing``, ``sta_snr_steps_sig_smoothing``

Filters and early ends
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - ID filter drops a foreign ID, reason filtered, nothing delivered
     - ``filtered_id``
   * - RA filter drops a foreign receiver address
     - ``filtered_ra``
   * - RA filter on a short frame whose address is decoded after the computed end
     - ``short_frame_ra``, ``sta_short_frame_ra``
   * - Group address passes the RA filter
     - ``back_to_back`` (second PPDU)
   * - S1G Beacon (extension frame) passes the RA filter
     - ``beacon``
   * - Second ID pair (group ID)
     - ``group_id``
   * - Uplink indication in the ID filter: a PPDU of each enabled pair's ID received with the
       pair's uplink bit and filtered with the other
     - ``uplink_id``, ``sta_uplink_id``
   * - SIG-A CRC failure, and the D-STF behind it does not restart detection
     - ``long_dstf_sigfail``
   * - SIG CRC failure followed by a PPDU with the same MPDU and a bad FCS, each MPDU paired
       with its own PPDU by sequence number
     - ``sigcrc_then_fcs_bad``, ``sta_sigcrc_then_fcs_bad``
   * - Unsupported LDPC PPDU, sleeping to the computed end
     - ``ldpc_unsupported``
   * - MCS outside the build
     - ``sta_mcs8_unsupported``
   * - Width and MCS pair that does not exist, back in listen at once
     - ``mcs9_2mhz_invalid``
   * - Unsupported STBC over two streams, two streams, MU and a 4 MHz SIG on the 2 MHz channel,
       each asleep (front state SLEEP) with ``cca_busy`` held to the end its SIG gives, which lies
       after the air end, with energy detect idle, then back in listen for a good PPDU
     - ``unsupported_sig``, ``sta_unsupported_sig``
   * - Reserved MCS 11, STBC with one stream, and the NDP indication, each unsupported and back
       in LISTEN 64 cycles after its ``rx_end``
     - ``reserved_sig``, ``sta_reserved_sig``
   * - Signal stops mid-data, reason carrier lost, truncated MPDU, ``cca_busy`` held
       to the computed end
     - ``carrier_lost``, ``sta_carrier_lost``, the ``noise_rise_carrier_lost`` tests
   * - Carrier lost in the first data symbols with SNR and SFO of zero, then a good
       PPDU one symbol after the computed end whose receive vector carries its own
       SNR and SFO
     - ``quality_tag``, ``sta_quality_tag``
   * - No detection on noise after a PPDU (20 ms)
     - ``noise_after``
   * - ``cca_busy`` low within 192 cycles of the computed end at 6 dB SNR
     - ``cca_low_snr``, ``sta_cca_low_snr``
   * - Noise floor that follows a 10 dB rise of the noise within 12 ms, and carrier loss
       judged against it, with the gain loop on
     - ``noise_rise_carrier_lost`` (2 MHz), ``noise_rise_carrier_lost_w8``,
       ``sta_noise_rise_carrier_lost`` (2 MHz), ``sta_noise_rise_carrier_lost_w4``
   * - Computed end within two samples of the true end at 2 MHz MCS 0 near sensitivity,
       shown by ``cca_busy`` falling 1 to 4 cycles after the end sample's strobe with energy
       detect idle
     - ``cca_end_sens_mcs0``, ``sta_cca_end_sens_mcs0``. ``make sensitivity`` checks every
       decoded PPDU of its runs the same way.
   * - ``CTRL.RX_EN`` set two samples before the STF, the PPDU received or cleanly not detected
     - ``enable_before_stf``, ``sta_enable_before_stf``. In both simulators the PPDU was not
       detected, with no other detection, the event counters at 0 and the receiver back in
       listen.
   * - ``CTRL.RX_EN`` cleared and set again two samples before the STF, so the detector
       rebuilds from the ring, and the PPDU received
     - ``enable_restart``, ``sta_enable_restart``
   * - At most one false detection in 100 ms of noise
     - ``make false-detect`` (``doc/results.rst``). Of the top-level tests, ``noise_after``
       covers 20 ms and allows none.

Output stream and buffer
------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - MAC stalls at random
     - ``backpressure`` (50 %), ``backpressure_ampdu`` (80 %), ``sta_backpressure``,
       ``backpressure_random`` (90 % on a random case), and 30 % in every ``random_`` test
   * - Buffer overflow under a long stall, truncated last MPDU, recovery
     - ``overflow`` (22 held plays of ``back_to_back``, 1,034 words of MPDU data),
       ``overflow_mid_mpdu`` (14 held plays of a 300-byte MPDU, 1,050 words),
       ``sta_overflow`` (43 held plays of a 100-byte MPDU, 1,075 words)
   * - Buffer overflow on the first word of an MPDU, in its middle, at its close, on a
       four-byte MPDU, and a PPDU that starts on the full buffer, each with the overflowing MPDU
       flagged truncated and no MPDU lost without a flagged beat
     - ``fill_first_word``, ``fill_mid_mpdu``, ``fill_at_close``, ``fill_four_bytes``,
       ``sta_fill_first_word``, ``sta_fill_at_close``. Each holds the stream for one play of an
       A-MPDU whose MPDUs fill the buffer to the named point. The PPDU that follows it starts
       on the full buffer.
   * - ``tkeep`` on a last beat of 1 or 2 bytes
     - ``beacon`` (25 bytes), ``ampdu`` (a 50-byte MPDU)
   * - ``tkeep`` on a last beat of 3 bytes
     - ``ldpc_last_beat_w4``, ``sta_ldpc_last_beat_w4`` (see LDPC)

Reset, registers and interrupt
------------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - Reset in the middle of a PPDU, then a clean PPDU
     - ``reset_mid_ppdu``, ``sta_reset_mid_ppdu``
   * - Reset while an MPDU is on the stream
     - ``reset_mid_stream``
   * - Reset in each front state (LISTEN, PREAMBLE, DATA, SLEEP) and back state (IDLE, RUN,
       DRAIN), read from ``STATUS`` just before
     - ``reset_listen``, ``reset_preamble``, ``reset_data``, ``reset_sleep``, ``reset_drain``,
       ``sta_reset_drain``
   * - APB access in the first cycle after reset
     - ``reset_mid_ppdu``, ``reset_mid_stream``, ``sta_reset_mid_ppdu``
   * - Outputs inactive and gain index 64 in reset
     - Every test
   * - Register reset values and ``BUILD`` of each build
     - ``registers``, ``sta_registers``
   * - Every writable register written with ones and zeros and read back, ``SAMPLE_COUNT``
       advancing, every duty counter read
     - ``reg_read_back``, ``sta_reg_read_back``
   * - ``PSLVERR`` for an unmapped or unaligned address, a read-only register, a
       ``CHAN`` width the build lacks, a table write while enabled
     - ``registers``, ``sta_registers``
   * - No wait state outside the traveling-pilot table
     - Every test
   * - Random initial state of the design
     - ``random_init``, ``sta_random_init``
   * - Partial write with ``pstrb``
     - ``unit/ctl`` (one lane of ``DET_CFG``, ``LDPC_CFG`` and a traveling-pilot table
       entry). The top-level testbench writes with every strobe set.
   * - ``irq`` and ``IRQ_STATUS`` bits for good, SIG CRC and filtered outcomes,
       write-1-to-clear
     - ``irq_back_to_back``, ``irq_sigfail``, ``sta_irq_filtered``
   * - ``IRQ_STATUS`` bits for carrier lost and overflow
     - ``irq_carrier_lost``, ``sta_irq_carrier_lost``, ``irq_overflow``, ``sta_irq_overflow``
   * - Event counters, ``ERR_STATUS`` staying 0
     - Every test except ``overflow``
   * - Collisions of ``COUNT_CLEAR`` with an LDPC codeword report
     - ``ldpc_count_clear_meet`` (LDPC table below)
   * - Collisions of ``IRQ_STATUS`` and ``ERR_STATUS`` with hardware updates: a write of 1 and a
       read in the update cycle of the chain error and in the cycles around it
     - ``status_collide``
   * - Collisions of ``COUNT_CLEAR`` and of reads with event counter 0 (detection) and event
       counter 1 (``rx_end`` good), and the duty counters of always-enabled units read a given
       number of cycles after a clear
     - ``events_clear``, ``sta_events_clear``, ``duty_values``, ``sta_duty_values``,
       ``duty_unsupported``
   * - Values of the duty counters against the enabled cycles that ``doc/ctl.rst`` gives for one
       PPDU, in listen and for BCC, LDPC and unsupported PPDUs
     - ``duty_values``, ``sta_duty_values``, ``duty_unsupported``
   * - ``LDPC_CFG`` and ``CTRL.LDPC_EN`` written during an LDPC PPDU, ``CTRL.RX_EN`` cleared
       during an LDPC PPDU
     - ``ldpc_cap_meet``, ``ldpc_en_meet``, ``ldpc_rx_en_meet`` (LDPC table below)
   * - ``CTRL.RX_EN`` cleared during a BCC PPDU, in the data field and in the decode tail: the
       PPDU ends with its ``rx_end``, ``cca_busy`` stays low and ``STATUS`` reads idle while the
       receiver is stopped, also with a PPDU on the air
     - ``rx_en_stop_bcc``, ``sta_rx_en_stop_bcc``
   * - ``CTRL.ID_FILTER``, ``CTRL.RA_FILTER`` and the manual gain written during a BCC PPDU,
       which keeps the values of its detection, and the next PPDUs that follow them
     - ``config_meet``, ``sta_config_meet``
   * - Chain-1 strobe without a chain-0 strobe: sample dropped, ``ERR_STATUS`` bit 0, ``IRQ_STATUS``
       bit 5 and ``irq``
     - ``status_collide`` (access point)
   * - APB read of the pilot table while the equalizer reads it, with the booted data and at most
       one wait state
     - ``pilot_read_meet``, ``sta_pilot_read_meet``

LDPC
----

These tests play the ``ldpc_`` and ``random_ldpc_`` cases of the reference model
(``doc/model.rst``) into both builds, which hold ``kd_ldpc``. Each case was decoded by the
model's floating-point receiver with belief propagation, which delivers every MPDU of it as
expected, except ``ldpc_low_snr_w2``, whose MPDUs fail their FCS there too. Every case but
``ldpc_disabled`` sets ``CTRL.LDPC_EN`` (bit 5) and writes ``LDPC_CFG`` with an iteration
cap of 16 at every width, except the ``ldpc_cap`` and ``ldpc_low_snr`` cases, whose caps are
given below.

Every test that plays an LDPC case reads ``LDPC_CODEWORDS``, ``LDPC_FAILED`` and
``LDPC_ITERATIONS`` at its end and checks them against the ``ldpc`` lines of the case
(``ldpc_counters`` in ``doc/testbench.rst``). In the clean cases no codeword may fail.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - Every codeword length and rate (648, 1296, 1944; 1/2, 2/3, 3/4, 5/6) in both builds
     - ``ldpc_codes_w4`` (all twelve at 4 MHz), ``ldpc_codes_w2`` (every rate and length at
       2 MHz, MCS 0 to 7), ``sta_ldpc_codes_w4``, ``sta_ldpc_codes_w2``; 8 MHz in
       ``ldpc_w8_mcs9``, ``ldpc_two_codewords`` and ``ldpc_w8_ampdu``
   * - Unaggregated PPDUs and A-MPDUs
     - ``ldpc_codes_w4``, ``ldpc_codes_w2``, ``ldpc_w8_mcs9`` and the ``ldpc_npld_``
       tests unaggregated;
       ``ldpc_ampdu``, ``ldpc_w8_ampdu``, ``ldpc_two_codewords`` and
       ``ldpc_extra_symbol`` aggregated, and the ``sta_`` versions
   * - Short GI and S1G_LONG
     - ``ldpc_codes_w4``, ``ldpc_codes_w2``, ``ldpc_ampdu`` (S1G_LONG with short GI),
       ``ldpc_extra_symbol``, ``ldpc_two_codewords`` and the ``sta_`` versions
   * - The LDPC extra symbol, with LENGTH counting it for an A-MPDU
     - ``ldpc_extra_symbol``, ``sta_ldpc_extra_symbol``, and PPDUs of ``ldpc_codes_w4``
       and ``ldpc_codes_w2``
   * - Padding of an unaggregated PSDU to N_SYM_init N_DBPS: 14-, 75- and 76-byte PSDUs at
       8 MHz MCS 9 that give the same codeword with 1440, 952 and 944 padding bits
     - ``ldpc_w8_mcs9`` (access point)
   * - Padding that changes the layout against N_pld = 8 LENGTH + 8: the extra symbol, the
       codeword length or the codeword count, at each width
     - ``ldpc_npld_w2``, ``ldpc_npld_w4``, ``ldpc_npld_w8`` (access point),
       ``sta_ldpc_npld_w2``, ``sta_ldpc_npld_w4``
   * - The fewest LLRs against the most shortened positions: a 1-byte PSDU at 2 MHz MCS 7
       and a 2-byte PSDU at MCS 6, each in one symbol and the extra one, then a PPDU
       decoded after them
     - ``ldpc_w2_mcs7_1byte``, ``sta_ldpc_w2_mcs7_1byte``
   * - The heaviest repetition: 1314 repeated bits over 1494 sent (8 MHz MCS 7, one symbol
       and the extra one, the most by the transmitter's rule) and 1860 over 1884 (8 MHz
       MCS 9, one symbol with the extra bit set in the SIG, the most of any SIG)
     - ``ldpc_w8_repeat`` (access point)
   * - Repetition of a whole codeword once: one symbol at 4 MHz MCS 5 and 7 with the extra
       bit set in the SIG, 648 repeated bits over 648 sent
     - ``ldpc_w4_repeat``, ``sta_ldpc_w4_repeat``
   * - Two codewords: a 300-byte PSDU at 8 MHz MCS 9 (1560 and 1560 information bits), an
       A-MPDU at 8 MHz MCS 2 whose odd shortening gives 877 and 878, and a 306-byte PSDU at
       8 MHz MCS 2 padded to 8 symbols, 1228 and 1229. No PPDU splits 1603 and 1604,
       because every rate-5/6 N_pld is even (``doc/ldpc.rst``).
     - ``ldpc_two_codewords`` (access point)
   * - A-MPDU delimiter with a corrupted length, recovered by the signature scan
     - ``ldpc_ampdu_resync``, ``sta_ldpc_ampdu_resync``
   * - Foreign receiver address with the RA filter on
     - ``ldpc_filtered_ra``, ``sta_ldpc_filtered_ra``
   * - LDPC disabled (``CTRL.LDPC_EN`` clear): ``rx_end`` unsupported and sleep to the
       computed end, then a BCC PPDU decoded
     - ``ldpc_disabled``, ``sta_ldpc_disabled``; ``ldpc_unsupported`` (coding bit on BCC
       data)
   * - An LDPC PPDU right after a BCC PPDU, and the reverse
     - ``ldpc_bcc_mix``, ``sta_ldpc_bcc_mix``
   * - A PPDU that stops in the middle of its second codeword
     - ``ldpc_carrier_lost``, ``sta_ldpc_carrier_lost``
   * - Reset while codewords are decoded, with an APB access in the first cycle after
     - ``ldpc_reset_mid_decode`` (reset at sample line 4200 of ``ldpc_w8_ampdu``, about 200
       samples after the fourth of seven codewords has arrived), ``sta_ldpc_reset_mid_decode``
       (line 3600 of ``ldpc_w4_ampdu``, about 120 samples after the fourth of six)
   * - MAC stalls that overflow the buffer during a decoded burst, and recovery
     - ``ldpc_overflow`` (four held plays of a 1,212-byte A-MPDU, then a free one),
       ``sta_ldpc_overflow`` (the same at 4 MHz MCS 7)
   * - Random MAC stalls on a decoded burst
     - ``ldpc_backpressure`` (50 % on ``ldpc_codes_w4``), and 30 % in the ``random_ldpc_``
       tests
   * - MPDUs that end on last beats of 1, 2, 3 and 4 bytes, unaggregated and in A-MPDUs:
       PSDUs of 3 and 45 bytes with pad bits behind them and of 134, 107 and 80 bytes that
       end with the data field, MPDUs of 1 to 4 bytes and a 14-byte ACK as subframes,
       delimiter padding of 0 to 3 bytes, and A-MPDUs whose last MPDU ends with the PSDU on
       a partial word of 3, 2 and 1 bytes
     - ``ldpc_last_beat_w4`` (no stall, so the last byte is held to 768 cycles),
       ``sta_ldpc_last_beat_w4`` (``tready`` toggling every cycle)
   * - A MAC that holds ``tready`` low from the first beat of a burst until after its
       ``rx_end``, so that MPDUs of exactly 1,023 words wait in the buffer at once, the most
       that the Output buffer section of the interface allows without an overflow. Then a
       PPDU written after the pointers have passed the end of the buffer.
     - ``ldpc_stall_hold`` (8 MHz MCS 9, held 34,000 cycles), ``sta_ldpc_stall_hold``
       (4 MHz MCS 7, held 82,000 cycles). In the last runs the hold ended 7,075 and 6,430
       cycles after the burst's ``rx_end``, before the next PPDU wrote its first word, and the
       1,023 beats then left back to back.
   * - ``tready`` in single-cycle pulses and toggling every cycle on a decoded burst
     - ``ldpc_stall_pulse`` (one cycle high in 32), ``ldpc_stall_toggle``,
       ``sta_ldpc_last_beat_w4``
   * - Random sequences that mix BCC and LDPC
     - ``random_ldpc_ap_w2_s1``, ``random_ldpc_ap_w4_s1``, ``random_ldpc_ap_w8_s1``,
       ``random_ldpc_sta_w2_s1``, ``random_ldpc_sta_w4_s1``
   * - LDPC counters: the codewords of each PPDU from its layout, none failed in a clean
       case, and the iterations between the codewords and the caps' sum; none for a PPDU
       that is unsupported, filtered by ID, BCC or LDPC with ``CTRL.LDPC_EN`` clear
     - Every test of this section
   * - LDPC counters after a reset mid-PPDU and over plays of one case
     - ``ldpc_reset_mid_decode``, ``sta_ldpc_reset_mid_decode``, ``ldpc_overflow``,
       ``sta_ldpc_overflow``
   * - LDPC counters of a PPDU that stops early: 1 to N_CW codewords when filtered by
       receiver address, 0 to N_CW when cut by carrier loss (bounds only)
     - ``ldpc_filtered_ra``, ``ldpc_carrier_lost`` and their ``sta_`` versions, and the
       PPDUs filtered by address in the ``random_ldpc_`` tests
   * - A cap of 1, and a cap field of 0 counted as 1, at 18 dB SNR: codewords fail, the
       iterations equal the codewords, the PPDUs end good, and each MPDU with wrong bits
       leaves with ``fcs_ok`` low
     - ``ldpc_cap1_w2``, ``ldpc_cap0_w4`` and their ``sta_`` versions
   * - Caps that differ per width: the cap of the channel's width, not another field of
       ``LDPC_CFG``, bounds the iterations of the failed codewords. The three cases hold
       caps of 1, 5 and 9, of 5, 0 and 9, and of 1, 0 and 4 at 2, 4 and 8 MHz.
     - ``ldpc_cap1_w2`` (2 MHz), ``ldpc_cap0_w4`` (4 MHz), ``ldpc_cap4_w8`` (8 MHz, cap 4,
       at least 4 of 6 codewords failed at 15 dB, access point)
   * - The largest cap, 31, at 12 dB SNR, where every codeword fails after 31 iterations and
       every PPDU still ends good with one MPDU of bad FCS
     - ``ldpc_low_snr_w2``, ``sta_ldpc_low_snr_w2``
   * - ``CTRL.LDPC_EN`` cleared 200 cycles after ``rxv_sig_valid`` and again once ``STATUS``
       shows the front in LISTEN with the PPDU still open, each time with the PPDU decoded
       whole and ``LDPC_CODEWORDS`` grown by its 7 codewords, and set right after the
       ``rx_start`` of a PPDU that found it clear, which still ends unsupported with no codeword
       counted (``doc/registers.rst``, Concurrent requests and LDPC_CFG)
     - ``ldpc_en_meet`` (three plays of ``ldpc_w8_ampdu``)
   * - ``LDPC_CFG`` written right after ``rx_start`` and in the decode tail: each codeword runs
       under the cap that its PPDU found at detection, and the next PPDU takes the new cap. At a
       cap of 1 every codeword counts exactly one iteration, and at 16 the same PPDU counts more
       iterations than codewords.
     - ``ldpc_cap_meet`` (``ldpc_w8_ampdu``, 7 codewords, 14 iterations at cap 16),
       ``sta_ldpc_cap_meet`` (``ldpc_w4_ampdu_noisy``, 27 dB SNR)
   * - ``COUNT_CLEAR`` written at edges from 3 before to 3 after the first read that shows each
       codeword report, with the LDPC counters read 16 to 22 edges after the clear: the count
       survives a clear 2 or more edges early and is lost at the edge of that read or later
     - ``ldpc_count_clear_meet`` (five plays of ``ldpc_w8_ampdu``)
   * - ``CTRL.RX_EN`` cleared 200 cycles after ``rxv_sig_valid`` and in the decode tail: the PPDU
       ends good with every MPDU, ``STATUS`` is idle 64 cycles after its ``rx_end``, and a play
       with the receiver off is not detected
     - ``ldpc_rx_en_meet``
   * - Reset around the decoder's start on the first codeword, 56 and 64 cycles before the first
       beat of a reference play, and while the last codeword is delivered (beat 290 of 300),
       each with a read of ``BUILD`` in the first cycle after reset and a clean play after it
     - ``ldpc_reset_first_decode``, ``ldpc_reset_last_codeword``,
       ``sta_ldpc_reset_last_codeword``
   * - Bank handoff: one unit per bank, one writer per line port, every codeword decoded
       once and delivered in order, and a full or decoded bank passed on within its bound
     - ``kd_ldpc_handoff_check`` in every test above; ``make formal``
       (``ldpc_handoff``, ``ldpc_handoff_cover``, ``ldpc_handoff_output``)

The reset lines put the reset shortly after a codeword has arrived, when the decoder is
expected to be busy with it. They were chosen from the model's layout and the receiver's
latency of about 700 cycles before the decoder, not from a run of ``kd_ldpc``.

The tests above play about 5.7 million clock cycles of samples in all (each test's samples
times its cycles per sample, times its plays), plus the drain after each:

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles of samples
   * - ``ldpc_codes_w4``, ``sta_ldpc_codes_w4``, ``ldpc_backpressure``
     - 172,000 each
   * - ``ldpc_codes_w2``, ``sta_ldpc_codes_w2``
     - 141,000 each
   * - ``ldpc_npld_w2``, ``sta_ldpc_npld_w2``
     - 126,000 each
   * - ``ldpc_npld_w4``, ``sta_ldpc_npld_w4``, ``ldpc_npld_w8``
     - 71,000, 71,000 and 84,000
   * - ``ldpc_carrier_lost``, ``ldpc_bcc_mix`` and their ``sta_`` versions
     - 82,000 and 74,000
   * - ``ldpc_disabled``, ``ldpc_filtered_ra``, ``ldpc_extra_symbol``, ``ldpc_w8_mcs9``,
       ``ldpc_two_codewords``, ``ldpc_ampdu``, ``ldpc_ampdu_resync``, ``ldpc_w8_ampdu``,
       ``sta_ldpc_w4_ampdu``, ``ldpc_w2_mcs7_1byte``, ``ldpc_w8_repeat``,
       ``ldpc_w4_repeat`` and the other ``sta_`` versions
     - 23,000 to 53,000 each
   * - ``ldpc_en_meet``, ``ldpc_rx_en_meet``, ``ldpc_cap_meet`` (three plays each)
     - 69,000 each
   * - ``ldpc_count_clear_meet`` (five plays), ``ldpc_reset_first_decode`` (four plays),
       ``ldpc_reset_last_codeword`` (two plays)
     - 115,000, 92,000 and 46,000
   * - ``sta_ldpc_cap_meet`` (three plays), ``sta_ldpc_reset_last_codeword`` (two plays)
     - 121,000 and 81,000
   * - ``ldpc_reset_mid_decode``, ``sta_ldpc_reset_mid_decode`` (two plays)
     - 46,000 and 81,000
   * - ``ldpc_overflow``, ``sta_ldpc_overflow`` (five plays)
     - 115,000 and 202,000
   * - ``ldpc_last_beat_w4``, ``sta_ldpc_last_beat_w4``
     - 112,000 each
   * - ``ldpc_stall_hold``, ``ldpc_stall_pulse``, ``ldpc_stall_toggle``,
       ``sta_ldpc_stall_hold``
     - 65,000 each, and 119,000
   * - ``random_ldpc_ap_w2_s1``, ``_w4_s1``, ``_w8_s1``
     - 263,000, 176,000 and 145,000
   * - ``random_ldpc_sta_w2_s1``, ``_w4_s1``
     - 335,000 and 228,000
   * - ``ldpc_cap1_w2``, ``ldpc_low_snr_w2`` and their ``sta_`` versions
     - 79,000 each
   * - ``ldpc_cap0_w4``, ``sta_ldpc_cap0_w4``, ``ldpc_cap4_w8``
     - 64,000, 64,000 and 60,000

Beside these tests, the stall cases were run outside the list with ``dv/run_tests.py
--tests`` on a list in the build folder, which is not committed. ``ldpc_stall_w8`` ran with
pulses of one cycle in 3 and in 64, ``tready`` high for 2 and 3 cycles in every 3 and 4,
95 % random stalls, one hold of 15,000 cycles that ends in the middle of the burst, and holds
of 4,000 cycles with 200 cycles high between them. ``ldpc_stall_w4`` ran with the pulses of one
cycle in 32 and the toggling in the station build and with the hold in the access-point build, and
``ldpc_last_beat_w4`` with pulses of one cycle in 4 and with 90 % random stalls. Every run
passed. A hold of 45,000 cycles on ``ldpc_stall_w8`` reaches into the second PPDU while the
1,023 words still wait. That PPDU then delivered one beat with its first four bytes,
``truncated`` set and ``fcs_ok`` clear, and ended with ``rx_end`` overflow, as the Output
buffer section of ``doc/interface.rst`` requires, so one word more than the tests hold
overflows the buffer. The six new tests also passed in the four-state simulator, run by the
script of ``make test-sim`` with their names.

Listen from reset
-----------------

These tests play the cases of ``dv/model/gen_listen.py`` in the ``bring_up`` scenario with the gain
loop on. The noise of the case, and its tone where it has one, is on the air before the reset and
through the boot, as it is for a receiver in the field. Levels are antenna referred, as in the
interface specification. The expected results come from the interface specification and the
detector and gain-loop guides. ``python3 dv/model/gen_listen.py --check`` regenerates the cases,
compares them with the committed files and decodes them with the model's floating-point
receiver, which must find every PPDU of the case with its expected reason and bytes from the line
where the receiver starts. It leaves out the PPDUs of open outcome, decodes the ``det_noise_``
cases at its own detection threshold, because it takes no ``DET_CFG``, and decodes the second
PPDU of the ``enable_mid_ppdu_`` cases with the first one taken out of the air, because its
carrier-loss floor comes from the four symbols before a detection and would still hold the end
of the first PPDU.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - An aggregated BCC PPDU whose data field leaves no bit after the tail (LENGTH 0 at 2, 4
       and 8 MHz in both formats, LENGTH 1 at 1 MHz MCS 10) ends unsupported after its SIG, and
       the receiver is back in listen at the computed end, so the PPDU 200 us later is received.
       At 1 MHz, MCS 10 with LENGTH 2 and 3 and MCS 0 with LENGTH 1 and 2 end good with no MPDU.
     - ``empty_data_w2``, ``sta_empty_data_w2``, ``sta_empty_data_w4``, ``empty_data_w8``,
       ``empty_data_w1``, ``sta_empty_data_w1``
   * - A tone of 12 or 15 dB on a pilot tone, over noise of 12 dB and present from before the reset,
       is never reported: not while the gain loop starts on it, not in its first millisecond
       and not after the PPDUs that follow 400 us apart, which are all received
     - ``tone_w2``, ``sta_tone_w2``, ``tone_w4``, ``sta_tone_w4``, ``tone_w8``
   * - The same tone at 8 MHz with each PPDU answered 160 us (SIFS) after its end, every
       response received
     - ``tone_sifs_w8``
   * - A tone of 9 to 15 dB on a pilot tone and, in a second case, on a data tone, over noise of
       3 to 12 dB from before the reset, at every width: six BCC and LDPC PPDUs at several MCS,
       400 us apart, are received and nothing else is detected
     - ``tone_pilot_w1``, ``tone_data_w1``, ``tone_pilot_w2``, ``tone_data_w2``,
       ``tone_pilot_w4``, ``tone_data_w4`` and their ``sta_`` forms, ``tone_pilot_w8``,
       ``tone_data_w8``
   * - With a tone of 9 dB on the air, noise of 18 dB steps down by 3 to 10 dB, so that the gain
       loop climbs in listen, and up again, by -3, +3, -10, -10, +4 and +6 dB, 250 us apart,
       with a PPDU 400 us after every second step. Each fall of 10 dB is followed by a climb of
       3 dB, the second with the tone 11 dB over the noise.
     - ``tone_decay_w1``, ``tone_decay_w2``, ``tone_decay_w4`` and their ``sta_`` forms,
       ``tone_decay_w8``
   * - With the tone on the air, signals that end while the loop listens, each followed by 1 ms
       of the tone and noise alone and a PPDU: a PPDU whose SIG fails its CRC, a 1 MHz PPDU in a
       wider channel, which the width check ends, and 200 us of noise 30 dB over the noise
     - ``tone_end_w1``, ``tone_end_w2``, ``tone_end_w4`` and their ``sta_`` forms,
       ``tone_end_w8``
   * - With ``DET_CFG`` rise margins of 1 and 2 dB and the tone on a data tone, a PPDU whose SIG
       fails its CRC, and with 2 dB at 2, 4 and 8 MHz also the noise burst, each followed by 1 ms
       of the tone and noise alone and a PPDU at 16-QAM or below
     - ``tone_margin1_w2``, ``sta_tone_margin1_w2``, ``tone_margin1_w4``,
       ``sta_tone_margin1_w4``, ``tone_margin1_w8``, ``tone_margin2_w1``,
       ``sta_tone_margin2_w1``, ``tone_margin2_w2``, ``sta_tone_margin2_w2``,
       ``sta_tone_margin2_w4``, ``tone_margin2_w8``
   * - With the tone on the air, four PPDUs at 2 and 4 MHz, each answered by a response 160 us
       (SIFS) after its end, every response received
     - ``tone_sifs_w2``, ``sta_tone_sifs_w2``, ``tone_sifs_w4``, ``sta_tone_sifs_w4``
   * - The receiver starts with the tone on the air: ``CTRL.AGC_EN`` set while the receiver
       listens at the manual gain after a PPDU, ``CTRL.RX_EN`` set 500 us after the reset with
       ``CTRL.AGC_EN`` set at the boot, and ``CTRL.RX_EN`` cleared for 300 us after 1 ms of
       listening. The PPDUs that follow are received and nothing else is detected.
     - ``tone_agc_on_w2``, ``sta_tone_agc_on_w2``, ``tone_agc_on_w8``, ``tone_rx_on_w1``,
       ``sta_tone_rx_on_w1``, ``tone_rx_on_w4``, ``sta_tone_rx_on_w4``, ``tone_rx_again_w2``,
       ``sta_tone_rx_again_w2``, ``tone_rx_again_w8``
   * - A PPDU 4 dB over the noise 200 us after ``CTRL.AGC_EN`` and ``CTRL.RX_EN`` are set
       together is received, with its FCS good or bad
     - ``start_weak_w2``, ``sta_start_weak_w2``
   * - A PPDU 56 dB over the noise 210 us after the start, and one 15 dB over it 50 us after
       its end (80 us at 1 MHz), both received
     - ``start_strong_w2``, ``sta_start_strong_w2``, ``start_strong_w1``,
       ``sta_start_strong_w1``, ``start_strong_w4``, ``sta_start_strong_w4``,
       ``start_strong_w8``
   * - ``CTRL.RX_EN`` set a third into a 511-byte PPDU 55 dB over the noise, with the gain
       loop enabled before it: that PPDU is not detected, and the PPDU 100 us after its end is
       received
     - ``enable_mid_ppdu_w2``, ``sta_enable_mid_ppdu_w2``, ``enable_mid_ppdu_w4``,
       ``sta_enable_mid_ppdu_w4``, ``enable_mid_ppdu_w8``
   * - ``DET_CFG`` at threshold 0 and a rise margin of 0 dB over noise of 15 dB: detections on
       noise follow one another with no assertion of the receiver, each ends with its
       ``rx_end``, and after ``DET_CFG`` is written back to its reset value a PPDU is received.
       The PPDU 1 ms into the noise has an open outcome, because a detection on noise may hold
       the receiver when it starts.
     - ``det_noise_w2``, ``sta_det_noise_w2`` (8 ms), ``det_noise_w8`` (4 ms)
   * - Two transmitters overlap: an MCS 4 PPDU starting 0 to 11 STF periods before the last
       sample of an MCS 0 PPDU 9 dB weaker. Both have an open outcome, because the receiver
       may lose either, but every detection ends with its ``rx_end``, the receiver returns to
       listen and the clean PPDU 400 us later is received, with no assertion of the receiver.
     - ``sta_overlap_w4``, ``overlap_w8``
   * - Noise of 20 dB from before the reset falls to 12 dB 160 us after ``CTRL.AGC_EN`` and
       ``CTRL.RX_EN`` are set, so the loop climbs soon after its start. An MCS 2 PPDU at 55 dB
       whose STF starts 30 to 60 us after the fall is received, in 16 placements per width with
       their own noise, and at 8 MHz also with the STF 1,585 samples after the write. The same
       PPDU 45 us after a fall 460 us and 1.5 ms after the write is received too.
     - ``step_fall_w<width>_p00`` to ``step_fall_w<width>_p15`` at every width and their
       ``step_sta_`` forms at 1, 2 and 4 MHz, ``step_fall_w8_s1585``, ``step_fall460_w<width>``,
       ``step_fall1500_w<width>`` and their ``step_sta_`` forms
   * - The same fall with noise of its own on each chain, ``CTRL`` written 60 us after the first
       sample, right after the boot, and the STF 30 to 60 us after the fall in 24 placements per
       width at 1, 2 and 4 MHz. The station build plays chain 0 alone.
     - ``step_fall2c_w<width>_p00`` to ``step_fall2c_w<width>_p23`` and their ``step_sta_`` forms
   * - After the noise falls by 8 dB 40 us into the start, a PPDU whose STF starts at the start's
       second bound (100 us after the write, 140 us at 1 MHz) is received, and so are two PPDUs
       whose STFs start exactly four STF periods (32 us, 64 us at 1 MHz) after the end of the
       PPDU before them, at which the loop returns from that PPDU's index
     - ``step_bound_w1``, ``step_bound_w2``, ``step_bound_w4`` and their ``step_sta_`` forms,
       ``step_bound_w8``
   * - Noise of 15 dB rises to 25 dB 1 ms after the start, so the loop backs off by 1 dB about
       every millisecond. MCS 1 PPDUs of 300 bytes at 55 dB are received whose STFs start 0 to 4
       blocks after a back-off step: at 2 MHz the first one 2 blocks after the step from index 77
       to 76, about 9.4 ms after the rise, and five more after a fall of the noise to 15 dB and a
       new rise, and at 8 MHz five after such rises. The placements were taken from the gain
       index of a run of the access-point receiver, which put the STFs 2, 0.75, 1.25, 2.25,
       2.75 and 4.25 blocks after a step at 2 MHz and 0.1, 0.6, 1.1, 2.1 and 3.1 blocks after
       one at 8 MHz.
     - ``step_backoff_w2``, ``step_sta_backoff_w2``, ``step_backoff_w8``

The tone cases with names of the form ``tone_<kind>_w<width>`` carry for each PPDU the LDPC
codewords it decodes, none failing, and at 2, 4 and 8 MHz, for each PPDU that ends good, the RSSI
and CFO of the receive vector with the tolerances of the interface specification. The RSSI counts
the tone's power with the PPDU's, and the CFO tolerance comes from the PPDU alone. Their PPDUs
lie 33 dB or more over the noise, and 256-QAM PPDUs at 51 dB or more. No quality line is given,
because the tone is not part of the SNR that ``rxv_snr`` estimates, and the interface
specification gives no RSSI or CFO tolerance at 1 MHz.

The ``step_`` cases come from ``dv/model/gen_steps.py``, whose ``--check`` regenerates and decodes
them as ``gen_listen.py --check`` does. The model's receiver misses the second PPDU of
``step_bound_w2``, ``step_bound_w4`` and ``step_bound_w8``, which starts four STF periods after
the end of a PPDU 11 dB stronger, so ``--check`` fails on these three cases. Their expected
outcome is the interface specification's, which requires that PPDU to be detected.

A tone that passes the correlation test keeps the detector's peak search open, so the detection
rule itself can report it when the power rises by the margin for another reason than the gain: the
tone's own noise at small margins, or the onset of a signal over a tone far above the noise.
``gen_listen.py`` therefore writes a tone case only when that rule, run on the antenna signal with
every gain step taken out and with the rise margin less 0.5 dB, reports nothing but the STFs of the
case's PPDUs. That is why the cases with margins of 1 and 2 dB hold the noise at the levels given
in their summaries, leave out the PPDU of another width, whose onset through the resampling filter
the rule reports, and leave out the burst where the rule reports its onset. At 1 MHz no PPDU of
another width is played, because a 2 MHz STF is shorter than the 1 MHz detector's window and can be
found again once the width check has ended it. The model's floating-point receiver detects at a
lower threshold than ``DET_CFG`` and may also find the tone, at a noise step or at the onset of the
burst, so ``--check`` allows it detections outside the case's PPDUs in the tone cases as long as
they deliver no MPDU, and prints them. It does not hold the model to the 1 MHz PPDU in a wider
channel either, whose expected outcome comes from the interface specification alone, because the
model's detector misses it at 4 MHz.

A PPDU whose SIG gives no data symbol has its computed end at the end of its SIG, before the
SIG can be decoded. The interface specification lets its ``cca_busy`` term fall with its
``rx_end`` then, and says nothing of the return to listen, so the tests count the 64 cycles of the
return to listen and the 192 cycles of the ``cca_busy`` bound from the later of the computed end
and the ``rx_end`` (``+outcome=E``). An S1G_LONG PPDU sleeps past its ``rx_end`` to a computed end
that includes its D-STF and D-LTF. The open outcome
(``+outcome=O``) lets such a PPDU go undetected or end with any reason, and compares the bytes of
its MPDUs only when their FCS is good. Detections outside the case's PPDUs are allowed only in
the ``det_noise_`` tests (``+false_detections``). The tone tests count every ``rx_start``
outside a PPDU as an error, as the other tests do.

Tone across gain steps
~~~~~~~~~~~~~~~~~~~~~~

These tests play the two-chain cases of ``dv/model/gen_tone_steps.py`` in the ``bring_up``
scenario with the gain loop on and ``CTRL`` written at 250 us (``+start_line``), or, in the
``tstep_again_`` tests, with the receiver on from the boot. The station build plays chain 0. A tone on a pilot or a data tone is on the air while the loop steps, and
every PPDU of the case must be detected once with its expected reason, and nothing else. The
generator writes a case only when the detection rule of ``doc/det.rst``, run on the sum of the
chains at the antenna with the rise margin less 0.5 dB, passes both checks nowhere while the
receiver listens, so any other ``rx_start`` comes from the way the gain steps enter the rise
check. That rule itself passes at a rise of non-periodic power under a tone more than about
9 dB over the noise, so the noise in these cases rises only where the tone is buried by the new
noise or hardly changes the total power. ``python3 dv/model/gen_tone_steps.py --check``
regenerates the cases, compares them and their test lines with the committed ones, and decodes
them with the model's floating-point receiver, which may also detect at the onset of a burst
or a rise of the noise, where it delivers nothing.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - A tone 12 to 27 dB over the noise on chain 1 alone, while chain 0, with no tone, climbs
       after its noise falls by 14 dB and backs off after its noise rises by 6 or 12 dB, with a
       PPDU refused at its SIG CRC and five PPDUs received
     - ``tstep_split_w1``, ``tstep_split_w2``, ``tstep_split_w4``, ``tstep_split_w8``
   * - A tone at different levels on the two chains, under noise that rises by 6 dB and then
       falls to 3 to 9 dB, leaving the tone 3 to 18 dB over it, then an STBC PPDU (unsupported)
       and a filtered PPDU, or two SIG CRC failures at 1 MHz, each followed by 600 us of tone and
       noise alone
     - ``tstep_both_w1``, ``tstep_both_w2``, ``tstep_both_w4`` and their ``sta_`` forms,
       ``tstep_both_w8``
   * - A tone 3 to 9 dB over the noise, noise bursts 30 dB over the noise of 100 to 300 us,
       which the loop attacks and returns from, a SIG CRC failure and a filtered PPDU (a second
       SIG CRC failure at 1 MHz), each followed by 600 us of tone and noise alone and a PPDU
     - ``tstep_burst_w1``, ``tstep_burst_w2``, ``tstep_burst_w4`` and their ``sta_`` forms,
       ``tstep_burst_w8``
   * - A tone 3 to 30 dB over the noise that switches on 16 samples and two and a half windows
       after the gain loop's start, before the start's eighth window, then three PPDUs from
       300 us after the start
     - ``tstep_onset3_w1``, ``tstep_onset30_w2``, ``tstep_onset15_data_w2``,
       ``tstep_onset9_w4`` and their ``sta_`` forms, ``tstep_onset21_data_w8``
   * - A tone on chain 0 while chain 1 gives I = Q = 0, so that its early power is 0, with a
       fall of the noise by 18 dB, a SIG CRC failure and a noise burst 30 dB over the noise
     - ``tstep_dead_w2``, ``tstep_dead_w4`` and their ``sta_`` forms, ``tstep_dead_w8``
   * - A tone on both chains with ``CTRL.RX_EN`` cleared for 300 us: the noise falls 100 us
       into that time at 2 MHz, so that the loop climbs after the enable, and 7 us before it at
       8 MHz, in the loop's climb
     - ``tstep_again_w2``, ``sta_tstep_again_w2``, ``tstep_again_w8``
   * - A tone 3 to 6 dB over the noise through 16 noise bursts 30 dB over the noise, of 20 to
       60 us at random and 150 to 250 us apart, so that the loop's attack and return fall at
       many phases of the detector's blocks
     - ``tstep_train_w2``, ``tstep_train_w4`` and their ``sta_`` forms, ``tstep_train_w8``
   * - The 2 MHz train drawn with seed 4661, with the tone and without it. Its bursts of 41
       and 45 samples are followed by an ``rx_start`` about 140 samples after their end, in the
       station build after both and in the access point after the first, with or without the
       tone (a known issue).
     - ``tstep_train_w2_s4661``, ``tstep_train_notone_w2_s4661`` and their ``sta_`` forms
   * - A tone 3 dB over the noise while the noise rises by 24 or 25 dB, which the loop attacks,
       and falls back, which it climbs from in two or three steps, ten times at random spacings
       of 150 to 300 us
     - ``tstep_toggle_w2``, ``tstep_toggle_w4`` and their ``sta_`` forms, ``tstep_toggle_w8``

Gain loop steps to the ADC floor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests play the two-chain cases of ``dv/model/gen_floor_loop.py`` in the ``bring_up``
scenario with the gain loop on and ``CTRL`` written at 250 us (``+start_line``). The station build
plays chain 0. Nothing but noise and noise bursts is on the air until the last two PPDUs, which
lie 40 to 50 dB over the stronger chain's noise and must be received. Any other ``rx_start``
fails the test. The loop attacks each burst, so when the burst ends the noise at the ADC lies far
under the listen band, at or near 1 LSB squared, until the loop returns. Burst lengths are given
in STF periods (8 us). As in the tone tests, the generator writes a case only when the detection
rule of ``doc/det.rst``, run on the sum of the chains at the antenna with the rise margin less
0.5 dB, passes both checks nowhere while the receiver listens. A burst of one to two periods can
pass that rule as it leaves the window, so only seeds whose draws pass nowhere are kept, and the
seed is part of the test name. ``python3 dv/model/gen_floor_loop.py --check`` regenerates the
cases, compares them and their test lines with the committed ones, and decodes them with the
model's floating-point receiver, which may also detect at the onset of a burst, where it delivers
nothing.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - Six noise bursts 20 to 60 dB over a floor of 0 to 10 dB at the reset ``AGC_CFG``, 0.25 to
       1, 2.5 to 3 or 3 to 6 periods long and 150 to 250 us apart. After the attack the noise at
       the ADC lies down to 9 dB under 1 LSB squared.
     - ``floor_loop_train_w1_s4100``, ``floor_loop_train_w1_s4103``,
       ``floor_loop_train_w2_s4200``, ``floor_loop_train_w2_s4202``,
       ``floor_loop_train_w4_s4400``, ``floor_loop_train_w4_s4401`` and their ``sta_`` forms,
       ``floor_loop_train_w8_s4801``
   * - The same bursts over the floor of chain 0 with chain 1 20 dB stronger, so that after the
       attack chain 0 lies near its floor and chain 1 does not
     - ``floor_loop_train_split_w1_s4150``, ``floor_loop_train_split_w2_s4250``,
       ``floor_loop_train_split_w4_s4450``, ``floor_loop_train_split_w8_s4850``
   * - Six bursts of 0.25 to 1 period with an ``AGC_CFG`` target of 20 dB, which puts the noise
       in listen near 1 LSB squared. An attack of more than 35 dB leaves the noise at the ADC
       15 dB or more under 1 LSB squared, where almost every code is 0.
     - ``floor_loop_low_w1_s5100``, ``floor_loop_low_w2_s5200``, ``floor_loop_low_w4_s5400``
       and their ``sta_`` forms, ``floor_loop_low_w8_s5800``
   * - The same with chain 1 25 dB over chain 0 and bursts 45 to 60 dB over chain 0, so that
       only chain 0 reaches its floor
     - ``floor_loop_split_w2_s5204``
   * - An ``AGC_CFG`` target of 14 dB and a rise of the noise by 5 dB 300 us after the start,
       into the band where the listen back-off lowers the gain by 1 dB about every millisecond
       toward 16 dB under the target (2 dB under 1 LSB squared), with 2.5 ms of nothing else on
       the air. In the split form chain 1 lies 25 dB over chain 0.
     - ``floor_loop_backoff_w1``, ``floor_loop_backoff_w2``, ``floor_loop_backoff_w4`` and
       their ``sta_`` forms, ``floor_loop_backoff_w8``, ``floor_loop_backoff_split_w2``

In most of the burst-train tests the receiver reports an ``rx_start`` about one detector window
after a burst of 2.5 to 6 STF periods, at the sample whose window starts just after the attack
step. ``doc/known_issues.rst`` lists each of them with the cause.

By the rules of ``doc/agc.rst`` the loop returns from an attack within a few of its windows at the
reset target, and at a target of 20 dB its acquisition climbs back from most attacks within four
windows. These cases therefore do not hold the ADC at zero for a whole detector window with the
early blocks at a higher index, as a lowered manual index does.

Gaps after refused PPDUs
------------------------

These tests play the cases of ``dv/model/gen_gaps.py`` in the ``bring_up`` scenario with the gain
loop on. Each case has two chains with the same PPDUs, each under its own noise of 12 dB at the
antenna (27 dB on chain 1 of ``gap_ldpc_noisy_w8``), and the station build plays chain 0.
``CTRL.ID_FILTER`` is set with ``ID_MATCH0`` enabled for ID 0x0C3 downlink. The first PPDU follows
1 ms of noise, which the receiver listens to from about 40 us on. The expected results come from
the interface specification: an STF that follows at least four STF periods of noise (32 us, 64 us
at 1 MHz) is detected, and a PPDU refused at its SIG ends with the reason and front state of its
row of the PPDU outcomes table. ``+front_after_end`` reads that state from ``STATUS`` after each
refusal: asleep (``S``) after the ID filter, STBC and an empty LDPC SIG, and back in listen
(``L``) after a SIG CRC failure. An STBC PPDU and an empty LDPC PPDU are sent up to the end that
their SIG gives, so the gap to the next PPDU counts from the computed end.

``python3 dv/model/gen_gaps.py --check`` regenerates the cases and compares them with the committed
files. It then runs the detection rule of the detector guide on the antenna signal of each chain,
with the gain steps taken out, and requires every STF of a case to pass it with a rise of 3.5 dB,
the reset rise margin plus the headroom of ``gen_listen.py``. The STFs rise by 22 to 47 dB there,
and by 8 dB or more on the noisier chain of ``gap_ldpc_noisy_w8``. Last, the model's floating-point
receiver decodes every second PPDU with the others taken out of the air, then the rest, and must
find each PPDU with its reason and bytes. It cannot decode a case whole, because its own detector
asks for a rise over the symbol before the peak, which a PPDU four periods behind a stronger one
does not give.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - CI
   * - Six pairs 600 us apart of a BCC PPDU A at MCS 1 to 3, 60 to 120 bytes and 50 to 59 dB,
       refused at its SIG by turns for ID 0x1AA (filtered), STBC over two streams (unsupported)
       and one flipped SIG CRC bit, and a PPDU B of 60 bytes at MCS 1 to 3 and 40 to 49 dB whose
       STF starts exactly four STF periods after the last sample of A. The 1 MHz SIG has no ID,
       so A is refused there for STBC and SIG CRC only. Every A ends with its reason and front
       state, and every B is received.
     - ``gap_four_w1``, ``gap_four_w2``, ``gap_four_w4``, their ``_sta`` forms, and
       ``gap_four_w8``
     - ``gap_four_w2_sta``, ``gap_four_w8``
   * - The same pairs with B 100 us after A in the first pair of each kind and 160 us after it
       in the next
     - ``gap_late_w1``, ``gap_late_w2``, ``gap_late_w4``, their ``_sta`` forms, and
       ``gap_late_w8``
     - no
   * - 4 MHz: twenty such pairs with B at 40 to 43 dB
     - ``gap_more_w4``, ``gap_more_w4_sta``
     - no
   * - 8 MHz: 22 PPDUs at 50 dB, MCS 3 to 5 and 14 to 40 bytes, each 264 samples (33 us) after
       the one before, every seventh with one SIG CRC bit flipped. Every other PPDU is received.
     - ``gap_sigcrc_w8``
     - no
   * - 8 MHz with ``CTRL.LDPC_EN`` set, six times: an S1G_LONG LDPC SIG with LENGTH 0 at 55 dB,
       unsupported and asleep to its computed end, an STBC PPDU at 34 to 45 dB whose STF starts
       497 samples (62 us) after the last sample of the first, which gives ``rx_start`` and ends
       unsupported, and a PPDU 300 us later, received. The last three LDPC PPDUs stay on the air
       for 2, 4 and 6 symbols past the end that their SIG gives, so the receiver listens to
       their rest, and their expected end is the air end. ``gap_ldpc_noisy_w8`` has noise of
       27 dB on chain 1, so that by the rules of the gain-loop guide that chain climbs back by
       3 dB a window after the LDPC PPDU while chain 0 returns in one step. The tests do not
       check the indices of that climb.
     - ``gap_ldpc_empty_w8``, ``gap_ldpc_noisy_w8``
     - no
   * - 2 MHz: twelve pairs of 60-byte PPDUs at MCS 1 to 3, the second 11 dB stronger than the
       first and 67 samples (4.2 STF periods) after its end. Both are received.
     - ``gap_stronger_w2``, ``gap_stronger_w2_sta``
     - no

Manual gain at the ADC floor
----------------------------

These tests play the two-chain cases of ``dv/model/gen_floor.py`` in the ``bring_up`` scenario with
the gain loop off, so that the manual index of ``AGC_CFG`` applies, and the station build plays
chain 0. Each test writes ``AGC_CFG`` once while the receiver listens (``+late_write``), with the
value of the boot except the manual index, which takes effect at once because the front state is
LISTEN. The index and the sample line of the write are drawn for each test with a fixed seed and
stand in its line of ``dv/tests/tests.txt``. Levels are antenna referred. Every PPDU reaches the
ADC at 35 to 49 dB at the index written and must be received, and no ``rx_start`` is allowed
outside the PPDUs. The boot sets the energy-detect threshold of ``AGC_CFG`` to 60 dB and leaves the
other fields at their reset values, because the interface specification asks for a threshold 8 dB
or more over the radio's noise floor referred to the antenna, and the ADC's own floor lies at about
46 dB there at index 10. The rule behind the detection checks is the requirement of at most one
false detection in 100 ms of noise, with the detector guide's statement that the expected rise of
stationary noise never exceeds 0 dB (``doc/det.rst``, Gain steps).

``python3 dv/model/gen_floor.py --check`` regenerates the cases and compares them and their test
lines with the committed ones. For each test it then runs the detection rule of the detector
guide on the ADC codes of that test's index, from the write to the first STF, with the exact mean
gain of the early samples in place of the detector's lower bound. A window with no power fails
the rule there, and no line may pass both checks. For the tests on zeros it also requires that a
window of zeros, with its power taken as 1 LSB^2, would rise by at least 3.5 dB against the early
power referred to the window's gain, so that each of them meets the floor. It prints that rise,
which is 20 to 33 dB at 2 MHz. Last, the model's floating-point receiver decodes the PPDUs from
the ADC codes at the index of the first test of each build and must find each with its bytes.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - CI
   * - Noise of 0 dB on each chain, index 10 to 19 written a detector window and eight blocks
       (136 us, 280 us at 1 MHz) before the first STF, at a random phase within two blocks, so
       that the ADC gives zeros from the write on. No ``rx_start`` comes before the first STF,
       and an MCS 1 and an MCS 3 PPDU are received.
     - ``floor_w<width>_d<nn>`` (16 at 2 MHz, 4 at 1 and 4 MHz, 6 at 8 MHz) and their ``sta_``
       forms at 1, 2 and 4 MHz (16 at 2 MHz, 4 at 1 and 4 MHz)
     - ``floor_w2_d00``, ``sta_floor_w2_d00``
   * - The first two of these draws at 2 MHz with ``+false_detections`` and the first PPDU open
       (``+outcome=O-``). A detection on the zeros is allowed there, but it must end with its
       ``rx_end`` and be counted, and the second PPDU must be received.
     - ``floor_allow_w2_d00``, ``floor_allow_w2_d01`` and their ``sta_`` forms
     - no
   * - Index 10 to 19 written 4 L + 4 to 4 L + 7 samples, about halfway, and a window and four
       blocks before the first STF, so that the early blocks of its window still hold noise at
       index 64. The PPDU must be detected.
     - ``floor_low_w<width>_d00`` to ``_d02`` at every width and their ``sta_`` forms at 1, 2
       and 4 MHz
     - no
   * - Noise of 24 dB on each chain and index 30 to 39, which leaves the noise 10 to 1 dB under
       1 LSB^2 at the ADC, so that the codes are sparse and their power no longer follows the
       gain
     - ``floor_sparse_w<width>_d00``, ``_d01`` at every width and their ``sta_`` forms at 1, 2
       and 4 MHz
     - no
   * - Noise of 0 dB on chain 0 and 26 dB on chain 1, index 30 to 39, so that chain 0 gives
       zeros and chain 1 lies 8 dB under to 1 dB over 1 LSB^2 at the ADC
     - ``floor_split_w<width>_d00`` to ``_d02`` at every width
     - no
   * - ``AGC_CFG`` written at the boot with index 12, so that the receiver listens to zeros from
       the start, then index 54 to 64 written, which brings the noise back at 10 dB under to
       1 LSB^2 at the ADC. PPDUs at 45 dB.
     - ``floor_up_w<width>_d00``, ``_d01`` at every width and their ``sta_`` forms at 1, 2 and
       4 MHz
     - ``floor_up_w2_d00``
   * - The same step up written 4 L + 4 to 4 L + 7 samples, and a window and four blocks, before
       the first STF. The PPDU must be detected, because four STF periods at the new index
       precede it.
     - ``floor_up_low_w<width>_d00``, ``_d01`` at every width and their ``sta_`` forms at 1, 2
       and 4 MHz
     - no

The testbench takes one ``+late_write``, so no test lowers the index and raises it again in one
run. The step up is tested from an index written at the boot instead. The ``floor_split_`` cases
run on the access point only, although the station build would hear chain 0 at the floor there.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Tests
   * - Back in listen within 2 us (64 cycles) of the computed end
     - Every test, through the front state in ``STATUS``
   * - Last byte and ``rx_end`` within 768 cycles of the last data sample
     - Every test. ``w8_mcs9_sgi`` plays 8 MHz MCS 9 with short GI, which the
       architecture names as the worst case. A PSDU whose last byte falls at the end
       of the last symbol is not built on purpose.
   * - Last byte and ``rx_end`` within 768 cycles at 8 MHz MCS 9 short GI, with the
       last byte 2 bits before the tail, +/-50 kHz CFO, 25 ppm SFO and two taps on
       each chain, at the manual gain and with the gain loop
     - ``latency_w8_mcs9_sgi``, ``agc_latency_w8_mcs9_sgi``
   * - Sensitivity, PER of 10 % or less at 1 dB above the floating-point receiver
     - ``make sensitivity`` (``doc/results.rst``), no top-level test
   * - Post-FFT duty with filters on at most 25 % of the same mix with filters off
     - ``make listen-power`` (``doc/results.rst``), no top-level test
   * - LDPC A-MPDU of 511 symbols at 8 MHz MCS 9 short GI with no stall of pass 2 and every
       MPDU good
     - ``make throughput`` (``doc/results.rst``), no top-level test

LDPC decoder unit bench
-----------------------

Besides the top-level LDPC tests, ``kd_ldpc`` is checked by its unit bench,
``unit/ldpc`` in ``dv/unit/ldpc``. The bench runs the access-point decoder (``COLUMNS`` 4)
and the station decoder (``COLUMNS`` 2) side by side on the same cases. Its expected
results come from the bit-exact model ``dv/model/kdmodel/ldpc_fixed.py``, which follows
``doc/ldpc.rst`` and was written without the RTL. The stimulus is encoded by the model's
encoder (``kdmodel.ldpc``) with layouts from its codeword-parameter process or set
directly, sent over BPSK with Gaussian noise and quantized to 6-bit LLRs.

.. list-table:: Bench files
   :header-rows: 1

   * - File
     - Contents
   * - ``gen.py``
     - Writes ``ldpc_stimulus.txt`` (case header and LLRs) and ``ldpc_expected.txt``
       (information bits and the status of every codeword) into the build folder
   * - ``tb_ldpc.sv``
     - Drives both decoders, checks the handshakes, the enable, flush and reset rules
       and ``idle``, and writes ``ldpc_out_c4.txt`` and ``ldpc_out_c2.txt``
   * - ``tb_ldpc.sv`` (line log)
     - Writes every line write, ``start`` and ``done`` of the core's port
       (``u_dut.u_core``), every LLR beat taken and the place of every block column
       from ``LDPC_PLACE_4`` and ``LDPC_PLACE_2`` into ``ldpc_fill_c4.txt`` and
       ``ldpc_fill_c2.txt``
   * - ``check.py``, ``fill.py``
     - Compares the results and the line writes with the model and prints
       ``check: <case>: PASS`` or ``FAIL`` with the reason, per case

To run the bench, use ``python3 dv/run_tests.py --build build/t --jobs 2 --only unit/ldpc``.
The generator prints the model's iteration counts and failed codewords of every case, and
the bench prints one line per case with its bits, codewords and stall cycles.

For every case and both decoders the checker requires the model's hard decisions bit for
bit, the model's ``parity_ok`` and iteration count for every codeword in order, the PPDU
tag on every beat and status pulse, ``sig_mode`` 0, beats of 1 to 32 bits, ``last``
exactly once, and ``idle`` high within 64 cycles after the PPDU and never between its
first LLR and its last beat. After its first LLR is taken, the bench puts random values
on ``sig_result.ctx`` and on the iteration caps of ``cfg``, which the unit must have
taken with that beat. Once the last LLR is taken, ``in.ready`` must stay low until the
last beat. With ``enable`` low, no LLR may be taken and no beat or status pulse shown.

The checker also follows every line write of the core's fill port. It finds the block
column of each write from its column group and line in ``LDPC_PLACE_<COLUMNS>``, and
classes the write by the positions it covers. A write of only shortened or punctured
positions is a constant line, a first write of transmitted positions is an LLR line, and
a second write of repeated positions, after their first, is a repetition line. Any other
write fails the case. The written values must be the model's: +127 and 0 for constant
lines, the negated LLRs for LLR lines, and the model's assembled posterior for
repetition lines. The banks alternate between codewords from the bank of the first
write. Every codeword of a PPDU that is not aborted must be written in full, no constant
line may follow its last LLR or repetition line, and its ``start`` must name its bank,
come no earlier than its last write, and come no later than two cycles after the beat
that carries its last LLR, or one cycle after the previous codeword's ``done``. No write may
come more than one cycle after a flush. The checker prints the line counts of every case
and how many cycles after the last beat each codeword was complete.

.. list-table:: Cases
   :header-rows: 1
   :widths: 30 70

   * - Cases
     - What they cover
   * - ``code_<n>_r<rate>``
     - The twelve codes, two codewords each with one extra shortened bit, light noise
   * - ``map_<n>_r<rate>``
     - The column map of each of the twelve codes: one codeword of uniform random LLRs
       without shortening, so that every position is written and every information bit
       delivered after the decoder runs to the cap
   * - ``noiseless``, ``no_shorten``
     - A clean codeword that stops after iteration 1, and three codewords without
       shortening
   * - ``threshold_*``, ``hopeless``
     - Noise near the threshold, where some codewords fail at the cap, and random LLRs
   * - ``shorten_max_648``, ``shorten_max_1944``
     - 16 and 8 information bits left in the codeword
   * - ``puncture_r56``, ``puncture_max``
     - Puncturing with remainders, and 30 % of the parity bits punctured (2 MHz MCS 0,
       244 bytes, extra symbol)
   * - ``repeat_extra``, ``repeat_strong``
     - Repetition with remainders, and every transmitted bit repeated once with LLRs of
       31 and -32, so that sums reach 64
   * - ``repeat_g8_<t>``, ``plain_g8_<t>``, ``repeat_g31_<t>``, ``plain_g31_<t>``
     - The heaviest repetition of the extra-symbol rule (8 MHz MCS 7, 145 bytes, 1,314
       repeated bits over 1,494 sent) at LLR gains of 8 and 31, sigma 0.56, 8 PPDUs per
       gain, and the same first 1,494 LLRs as a codeword without repetition. Besides bit
       exactness, the PPDUs with bit errors with repetition must not outnumber those
       without, per gain and decoder. The generator also counts both over 60 PPDUs per
       gain in the model alone and stops if repetition has more.
   * - ``flush_repeat``, ``reset_repeat``, ``after_flush_repeat``, ``after_reset_repeat``
     - A flush and a reset in the middle of the repeated LLRs of the same layout, each
       followed by a clean repeated codeword
   * - ``short_mcs<m>_<b>_bytes``, ``short_mcs0_full_rate``
     - The heaviest shortening and puncturing: 2 MHz MCS 6, 7 and 8 with a PSDU of 1 and
       2 bytes (a PSDU of 0 bytes has no layout), and 2 MHz MCS 0 with 1 and 2 bytes and
       the extra symbol (298 shortened and 246 punctured bits, 22 constant lines against
       4 LLR lines). The LLRs of one tone arrive in every cycle, and ``start`` must come
       in the cycle of the last beat. ``short_mcs0_full_rate`` offers the same
       layout at eight LLRs per cycle, faster than the demapper gives it.
   * - ``port_busy``
     - Three 648-bit rate-5/6 codewords with 116 bits sent and repeated and 20 constant
       lines, at eight LLRs per cycle. An LLR line, a constant line and a repetition line
       must be written in three consecutive cycles.
   * - ``ppdu_400_bytes``, ``ampdu_8mhz_mcs2``, ``multi_codeword``, ``beat_straddle``
     - Several codewords per PPDU: three of 1,560 information bits, an A-MPDU with the
       extra symbol whose codewords carry 1,228 and 1,229, and directed remainders with LLR
       beats that straddle codeword boundaries
   * - ``early_stop``, ``stop_after_change``, ``cap_reached``, ``cap_zero``, ``cap_31``
     - The stop rule, including an iteration whose checks held while a hard decision
       changed, the cap with the hard decisions delivered, and caps 0 and 31
   * - ``cap_valid_codeword``, ``cap_invalid_codeword``
     - A codeword that reaches the cap without the stop rule holding, with hard decisions
       that satisfy every check (``parity_ok`` 1) and with ones that do not
       (``parity_ok`` 0)
   * - ``backpressure``, ``full_rate_clean``
     - Eight LLRs every cycle against codewords that run to cap 31, so both banks fill
       and ``in.ready`` must drop, and a clean full-rate PPDU
   * - ``enable_low``
     - ``enable`` dropped for 1 to 4 cycles at random while LLRs arrive, while decoding
       and while bits leave
   * - ``flush_mid``, ``flush_input``, ``flush_output``, ``after_flush``,
       ``after_flush_output``
     - A flush in mid-iteration, while the first codeword arrives and while bits leave,
       each followed by a clean PPDU. Bits and status seen before the flush must be a
       prefix of the model's, nothing may appear from the cycle after the flush, and
       ``idle`` must rise within 32 cycles.
   * - ``reset_mid``, ``after_reset``
     - A reset in mid-decode, then a clean PPDU whose first LLR is offered in the first
       cycle after reset
   * - ``random_00`` to ``random_11``
     - Random code, codeword count, shortening, puncturing or repetition, noise, caps and
       pacing
   * - ``w1_mcs10_511_bytes``, ``w1_mcs10_1_bytes``, ``w1_mcs10_3_bytes``,
       ``w1_mcs10_ampdu_extra``, ``w1_mcs0_100_bytes``, ``w1_mcs7_200_bytes``,
       ``w1_mcs9_511_bytes``
     - 1 MHz layouts (``ctx.bw`` 1 MHz): MCS 10's combined LLRs one per cycle for the
       longest PSDU (five codewords of 1,944 bits) and for the heaviest puncturing of 1
       and 3 bytes, an A-MPDU with the extra symbol, and MCS 0, 7 and 9 at one tone per
       cycle. ``gen.py`` computes the layouts with the 1 MHz N_CBPS and N_DBPS.
   * - ``w1_cap_low``, ``w1_cap_high``, ``w2_after_w1``
     - The 1 MHz cap, field 3 of ``cfg.ldpc_iteration_cap``, at 2 and 9 against 31 and 1 at
       the other widths, on random LLRs that run to the cap, then a 2 MHz PPDU with its own
       cap

Every case except the full-rate and ``short_`` ones offers beats of 1 to 8 LLRs with
random gaps, and every case fills the unused LLR lanes with random values. The bench drives ``unit.tag``,
``ctx.tag`` and the LLR beats' tag with the same PPDU tag, so it does not tell which of
them the unit copies. It changes the configuration and the context only as described
above, and it starts a PPDU only when ``idle`` is high. The 64-cycle and 32-cycle limits
on ``idle`` are the bench's own, because ``doc/ldpc.rst`` gives no figure.

Review findings
---------------

The rows U1 to L24 of the review table in ``doc/design_review.rst`` are covered by the tests
and runs below. The rows from L25 on and the rows of the LDPC review (D1 to D5, E1 to E4)
name their tests in the review table itself.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Tests and runs
   * - U1
     - ``unit/fft`` (both datapaths); ``top/w8_mcs9_sgi``, whose scoreboard holds the last
       byte to 768 cycles after the last sample (616 cycles seen)
   * - F1
     - ``unit/eq`` (timing offset); ``unit/sync``; ``top/mcs0_clean``
   * - F2
     - ``unit/ctl``; ``top/mcs0_clean``
   * - F3
     - ``unit/ctl``; ``top/filtered_id``; ``top/ldpc_unsupported``
   * - F4
     - ``unit/ctl``; the controller proof of ``make formal``; ``top/back_to_back_short``
   * - F5
     - ``unit/ctl`` (event after the end); ``top/short_frame_ra``
   * - F6
     - ``unit/sync`` (8 MHz schedule); ``top/w8_mcs9_sgi``; ``top/mrc_unequal``;
       ``top/w8_repeat``
   * - F7
     - ``unit/vit`` (4 bits per cycle sustained, final flush within 34 cycles)
   * - F8
     - ``unit/mpdu``; ``top/beacon``
   * - F9
     - ``make listen-power`` (``doc/results.rst``)
   * - F10
     - ``unit/sig``
   * - F11
     - ``unit/sig``; ``top/mcs9_2mhz_invalid``; ``top/sta_mcs8_unsupported``
   * - F12
     - ``unit/mpdu`` (overflow mid-MPDU and at a boundary); ``top/overflow``;
       ``top/overflow_mid_mpdu``; ``top/sta_overflow``
   * - F13
     - ``unit/det`` (replay cases at 2, 4 and 8 MHz); ``top/long_dstf_sigfail``;
       ``top/back_to_back``; ``top/w8_repeat``
   * - F14
     - ``unit/eq`` (``w8_long_mrc``)
   * - R1
     - ``unit/mpdu`` (PPDU cut mid-MPDU); ``top/ampdu_only_delim_bad``;
       ``top/ampdu_len_past_end``
   * - R2
     - ``top/mrc_unequal`` (8 MHz MCS 9, chains at 35 and 15 dB)
   * - R3
     - ``unit/eq`` (timing offset); ``top/w8_mcs9_sgi``; ``top/sgi_first_symbol``
   * - R4
     - ``unit/ctl``; ``unit/sig`` (both pairs); ``top/group_id``
   * - R5
     - ``unit/mpdu``; ``top/back_to_back``, whose scoreboard matches every beat's sequence
       number with ``rxv_seq``
   * - L1
     - ``unit/vit`` (final flush 38 cycles); the holding-register assertions of the
       decoder's checker; ``make synth``
   * - L2
     - ``unit/fft`` (drain limit); ``unit/cordic``; ``top/latency_w8_mcs9_sgi``; ``make
       latency``. The stages are still over the plan's budgets (see the known issues).
   * - L3
     - ``unit/ram``; ``make lint``; ``make elab``
   * - L4
     - ``unit/cordic`` (20 flushes in mid-operation); ``unit/eq`` (``w2_flush``)
   * - L5
     - ``unit/eq`` (``w2_data_noise``, ``w8_flush_rotate``, ``w2_clean``);
       ``top/snr_steps``
   * - L6
     - ``unit/eq`` (``w2_traveling``, ``w8_traveling_low_snr``); ``top/snr_steps``
   * - L7
     - ``unit/ctl`` (report of another PPDU); ``top/quality_tag``
   * - L8
     - The ``cca_bound`` check in every top-level test; ``top/cca_low_snr``; ``make
       sensitivity``
   * - L9
     - ``unit/agc`` (burst end after the freeze); ``top/sta_agc_sens_mcs4_ppdu106``;
       ``top/sta_agc_sens_mcs7_ppdu33``
   * - L10
     - ``top/sig_sens_mcs0_ppdu0``; ``make sensitivity`` with ``--float-sig``
   * - L11
     - ``unit/sync`` (``late_sig_2mhz``, ``late_sig_8mhz``)
   * - L12
     - ``unit/mpdu``; the checker's ``a_spare_word_truncates``; ``make formal``;
       ``top/fill_first_word``, ``top/fill_mid_mpdu``, ``top/fill_at_close``,
       ``top/fill_four_bytes``
   * - L13
     - ``unit/det`` (``receiver_off`` cases); ``top/enable_restart``
   * - L14
     - ``model/self`` (``test_sig_crc_known_answer``)
   * - L15
     - ``make formal``; the MPDU checker in every test
   * - L16
     - ``top/sigcrc_then_fcs_bad``
   * - L17
     - ``unit/agc``
   * - L18
     - ``unit/eq``
   * - L19
     - ``make pnr`` (equivalence of each block); ``unit/ram``; ``unit/fft``; ``unit/dint``
   * - L20
     - The reset-slack column of ``make pnr``
   * - L21
     - ``make gate-sim`` (both builds)
   * - L22
     - ``unit/agc``; ``top/sigcrc_then_fcs_bad``; ``top/sta_sigcrc_then_fcs_bad``
   * - L23
     - ``unit/det`` (close PPDUs, repeated STF timing); ``make random-long``
   * - L24
     - ``make test-sim`` (``enable_restart``, ``enable_restart_early``)

Cover points
------------

The cover points are the covergroups of ``dv/tb/tb_cover.sv``, which the testbench document
describes, and those of ``rtl/ldpc/kd_ldpc_cover.sv``, which ``kd_ldpc_cover_bind`` binds into
every ``kd_ldpc`` instance (both builds at the top level, and both decoders of ``unit/ldpc``).
``make coverage`` merges their bins over the unit benches and the top-level tests and fails
while a bin is unhit. The table gives the tests that hit each group of bins, read from each
test's own database (``cover.txt`` of a run lists every bin). Some rows were written from
earlier runs and were not read again from the run of the coverage document at ``dd1f728``, in
which every bin was hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Tests
   * - Width x MCS x format x guard interval, access-point build (``cg_ap_modes``)
     - 149 of 149 bins at ``dd1f728``. In an earlier run, before the sweep tests (``sweep_``),
       the tests of the Reception table and the ``random_ap_`` tests hit 33 of them.
   * - The same for the station build (``cg_sta_modes``)
     - 84 of 84 bins at ``dd1f728``. In an earlier run, before the sweep tests, the ``sta_``
       tests and the ``random_sta_`` tests hit 19 of them.
   * - Unaggregated MPDU, A-MPDU subframes 0, 1 and 2 (``cg_subframes``)
     - ``ampdu``, ``ampdu_resync``, ``backpressure_ampdu``, ``fill_mid_mpdu``, the ``random_``
       tests and others
   * - A-MPDU subframe 3 or later
     - ``tp_wrap``, ``fill_mid_mpdu``, ``random_ap_w4_s1``
   * - ``rx_end`` good, filtered, unsupported
     - Most tests. Filtered and unsupported also in ``filtered_id``, ``filtered_ra``,
       ``ldpc_unsupported``, ``mcs9_2mhz_invalid``, ``sta_mcs8_unsupported`` and the
       ``random_`` tests.
   * - ``rx_end`` SIG CRC
     - ``long_dstf_sigfail``, ``irq_sigfail``, ``sigcrc_then_fcs_bad``
   * - ``rx_end`` carrier lost
     - ``carrier_lost``, ``sta_carrier_lost``
   * - ``rx_end`` overflow
     - ``overflow``, ``overflow_mid_mpdu``, ``sta_overflow``, ``fill_mid_mpdu``
   * - Overflow mid-MPDU, and a PPDU that starts on a full buffer (``cg_overflows``)
     - ``fill_mid_mpdu``
   * - Overflow on the first word, at the close, on a four-byte MPDU
     - ``fill_first_word``, ``fill_at_close``, ``fill_four_bytes``, ``sta_fill_first_word``,
       ``sta_fill_at_close``
   * - Stalls of 1, 2 to 15 and 16 or more cycles on the first, a middle and the last beat,
       and holds of 256 cycles or more (``cg_stalls``)
     - ``backpressure``, ``backpressure_ampdu``, the ``random_`` tests (short stalls),
       ``reset_mid_stream``, the ``overflow`` tests and ``fill_mid_mpdu`` (long stalls and
       holds). A long stall on a last beat only in ``backpressure_random``, added after the
       run.
   * - Reset in LISTEN, PREAMBLE, DATA and SLEEP, and in IDLE, RUN and DRAIN (``cg_resets``)
     - ``reset_listen``, ``reset_preamble``, ``reset_data`` (DATA and RUN), ``reset_sleep``,
       ``reset_drain`` and ``sta_reset_drain`` (LISTEN and DRAIN)
   * - Every writable register written and read back (``cg_writes``, ``cg_read_back``)
     - ``reg_read_back``, ``sta_reg_read_back``. The boot writes of every test reach ``CTRL``,
       ``CHAN``, ``ID_MATCH0``, ``MAC_LO`` and ``MAC_HI`` as well.
   * - Every read-only register and counter read (``cg_reads``)
     - ``reg_read_back``, ``sta_reg_read_back`` (duty counters, ``SAMPLE_COUNT``),
       ``registers`` (receive vector), every test but ``overflow`` (event counters)
   * - Traveling-pilot pattern wrap, pilot polarity wrap (``cg_pilots``)
     - ``tp_wrap``
   * - LDPC code of every decoded codeword, by decoder (access point with 4 slots, station
       with 2) x length (648, 1,296, 1,944) x rate (1/2, 2/3, 3/4, 5/6), 24 bins
       (``cg_ldpc_codes``). Both builds receive all twelve codes.
     - ``ldpc_codes_w4`` (all twelve in the access-point build), ``sta_ldpc_codes_w4`` (all
       twelve in the station build), the other ``ldpc_`` tests, and ``unit/ldpc``
       (all 24)
   * - LDPC layout of every PPDU: shortening, puncturing and repetition, each none, the same
       in every codeword, or one more in the first codewords (``cg_ldpc_layouts``)
     - Most ``ldpc_`` tests and ``unit/ldpc``. One more shortened bit in the first codewords
       in ``ldpc_npld_w2``, ``sta_ldpc_npld_w2``, ``ldpc_two_codewords``,
       ``random_ldpc_ap_w8_s1`` and ``random_ldpc_sta_w4_s1``; one more punctured bit in
       ``ldpc_two_codewords`` and ``random_ldpc_sta_w4_s1``; one more repeated bit in
       ``ldpc_two_codewords`` and ``random_ldpc_ap_w8_s1``
   * - Every transmitted bit of a codeword repeated (the longest repetition). Under the
       adopted N_pld reading (``doc/ldpc.rst``) a repetition never wraps, so no bin is kept
       for a wrap.
     - ``ldpc_w4_repeat``, ``sta_ldpc_w4_repeat``, ``unit/ldpc`` (``repeat_strong``)
   * - LDPC extra symbol set and clear
     - ``ldpc_extra_symbol``, ``sta_ldpc_extra_symbol`` and most ``ldpc_`` tests. The unit
       bench gives no symbol count in the context, so it does not sample this point.
   * - Stop rule before the cap (early stop), stop rule in the iteration at the cap, cap
       reached without the stop rule, and the check pass after it finding the parity held or
       failed (``cg_ldpc_outcomes``)
     - Early stop in every ``ldpc_`` test that decodes. The cap reached and the check pass
       finding the parity failed in the ``ldpc_cap`` and ``ldpc_low_snr`` tests, the check
       pass finding it held in ``ldpc_cap4_w8`` and the ``cap_meet`` tests, and the stop rule
       at the cap in ``ldpc_cap4_w8`` and ``sta_ldpc_cap_meet`` (CI run at ``1dd127e``). All
       four also in ``unit/ldpc`` (``cap_reached``, ``cap_valid_codeword``,
       ``cap_invalid_codeword``, ``hopeless``, ``threshold_*``, ``map_*`` and others).
   * - Both banks busy: the assembly holding LLRs while the bank it fills is not free, with
       the beat taken into the line registers and with ``in.ready`` low, which at the top
       level stalls pass 2 of the equalizer (``cg_ldpc_banks``)
     - Only ``unit/ldpc`` (``backpressure``, ``cap_31``, ``port_busy`` and the full-rate
       cases). See the note below.
   * - Line-write port users: an LLR line and a repetition line, each from a line register
       or from the beat that seals it, and a constant line (``cg_ldpc_writes``), and a
       decoder slot's write-back, alone and in the same cycle as a fill-port write to the
       other bank (``cg_ldpc_write_backs``)
     - LLR and repetition lines from the beat, constant lines and write-backs in most
       ``ldpc_`` tests. Write-backs beside a fill-port write in ``ldpc_two_codewords``, the
       ``ldpc_npld_`` tests, ``ldpc_carrier_lost``, ``ldpc_ampdu_resync`` and the
       ``random_ldpc_`` tests. LLR and repetition lines from a line register only in
       ``unit/ldpc``, where a beat of 8 LLRs seals two lines or the bank is not free.

Both banks busy cannot happen at the top level, so its bins are hit only by the unit bench,
which sends 8 LLRs in every cycle. This was reasoned from the figures of ``doc/ldpc.rst`` and
not shown by a test. The bank of codeword ``i`` is needed again only by codeword ``i + 2``,
which starts when codeword ``i + 1`` is complete. With three codewords or more, N_CW is
``ceil(N_pld / (1944 R))`` with N_pld above ``2 x 1944 R``, so every codeword sends more than
1,296 bits. It also sends at least N_CBPS bits, because N_DBPS is below ``1944 R`` at every MCS,
so N_CW is at most N_SYM_init. Codeword ``i + 1`` therefore takes at least one symbol period to
arrive in the access-point build (1,152 cycles with the short GI) and at least two in the
station build (N_CBPS is at most 648), as pass 2 gives every symbol its tones at the same
pace. At the cap of 31 the access-point decoder is done about 780 cycles after its start
(31 iterations of 24 cycles and a check pass) and the station decoder about 1,550 cycles
after (48 cycles an iteration), and the bits of a codeword leave in about 55 more cycles. The
decoder is then idle when each codeword completes, and the bank of codeword ``i`` is free
before codeword ``i + 2`` starts, with a margin of about 300 cycles in the access-point build
and 700 in the station build.

Pilot order, smoothing at 8 MHz, width growth and a silent chain
-----------------------------------------------------------------

These tests play the cases of ``dv/model/gen_decode.py`` (see the reference model document).
The traveling-pilot tests boot a reordered pattern table after the shipped one
(``+pilot_tables``), and the model transmits with the same table, so pilot k of a pattern
carries pilot value k whatever the order of its positions. The interface specification gives
no order rule for the patterns, so the tests take any order as legal. The width tests play a
case at one width and then, after a ``CHAN`` write while listening, a case at a width four or
more times larger (``+next_case``). The silent-chain tests run the gain loop, hold chain 1 of
the access point at 0 in every sample, and expect what the model receives on chain 0 alone,
at levels where it still does so with 3 dB more noise. The ``noise_chain_`` tests play the
same chain 0 with noise alone on chain 1.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - CI
   * - Traveling-pilot patterns not in ascending tone order: each half of the band rotated at
       4 MHz, descending at 2 MHz, 511-byte MPDUs at MCS 3 and 7, 50 dB over noise of 20 dB
     - ``tp_wrapped_w4``, ``sta_tp_wrapped_w4``, ``tp_descending_w2``, ``sta_tp_descending_w2``
     - all four
   * - The same at MCS 3 to 7 at 4 MHz descending, MCS 4 to 6 at 4 MHz wrapped, 2 MHz
       wrapped, 8 MHz both orders, and 1 MHz descending
     - ``tp_descending_w4``, ``sta_tp_descending_w4``, ``tp_wrapped_w4_more``,
       ``tp_wrapped_w2``, ``tp_descending_w8``, ``tp_wrapped_w8``, ``tp_descending_w1``,
       ``sta_tp_descending_w1``
     - no
   * - Smoothing allowed at 8 MHz, where the tone rotation changes sign between tones -65 and
       -64: fixed pilots at MCS 7 to 9 and traveling pilots at MCS 2 to 4, 300 bytes, 56 dB over
       noise of 10 dB, flat channel. ``smooth_rotation_w8_more`` plays each PPDU three times
       with other noise, and ``smooth_off_w8`` plays the first case with ``CTRL.SMOOTHING``
       clear.
     - ``smooth_rotation_w8``, ``smooth_rotation_w8_more``, ``smooth_off_w8``
     - ``smooth_rotation_w8``
   * - ``CHAN`` written while listening to a width four or eight times larger, the ADC at the
       new rate from the write, after a good PPDU at the old width: 1 to 4 MHz, 1 to 8 MHz and 2
       to 8 MHz, and 2 to 4 MHz
     - ``chan_grow_w1_w4``, ``sta_chan_grow_w1_w4``, ``chan_grow_w1_w8``, ``chan_grow_w2_w8``,
       ``chan_grow_w2_w4``
     - all but ``chan_grow_w2_w4``
   * - Access point with chain 1 at I = Q = 0 and the gain loop on, MCS 1 PPDUs of 100 bytes at
       25 dB (2 MHz), 30 dB (4 MHz) and 38 dB (8 MHz) over noise of 15 dB on chain 0, received
       as by chain 0 alone
     - ``dead_chain_w2``, ``dead_chain_w4``, ``dead_chain_w8``, and with chain 1 hearing noise
       alone ``noise_chain_w2``, ``noise_chain_w4``, ``noise_chain_w8``
     - ``dead_chain_w2``, ``dead_chain_w8``

1 MHz channels
--------------

These tests play the 1 MHz cases of the reference model (``doc/format_1m.rst`` gives the
format). The ``sta_`` tests run the station build and the others the access-point build. A
test whose line in ``dv/tests/tests.txt`` carries ``+make_test_only`` runs in ``make test``
but not in the coverage run that CI makes. The CI column says which ones CI runs. The tests
left out of CI reach no line, branch or cover point that the CI tests miss, but no cover point
counts the 1 MHz modes, so the 1 MHz features of the rows marked no are checked only by ``make
test``.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - CI
   * - MCS 0 to 7 and 10, BCC, each with normal and short GI
     - ``w1_sweep``, ``sta_w1_sweep``
     - ``w1_sweep``
   * - MCS 8 and 9, BCC, normal and short GI
     - ``w1_sweep_mcs8_9``
     - no
   * - LDPC at MCS 0 to 7 and 10, and at MCS 8 and 9
     - ``w1_ldpc_sweep``, ``sta_w1_ldpc_sweep``, ``w1_ldpc_mcs8_9``
     - no
   * - A-MPDUs of BCC and LDPC with traveling pilots, the smoothing bit and short GI, 10 ppm
       SFO
     - ``w1_ampdu_tp``, ``sta_w1_ampdu_tp``
     - no
   * - The 684-symbol 511-byte PPDU at MCS 10 with traveling pilots past the 13-pattern and
       127-symbol wraps, 25 ppm SFO (F4)
     - ``w1_long_mcs10``, ``w1_long_mcs10_ldpc`` and their ``sta_`` tests
     - no
   * - Coarse timing 4, 8 and 12 samples early (up to 1.5 T_cp, F2)
     - ``w1_early_timing``, ``sta_w1_early_timing``
     - ``w1_early_timing``
   * - A 2 MHz PPDU at a receiver set to 1 MHz, and a 1 MHz PPDU at one set to 2 MHz, each
       unsupported with no SIG and back in listen at once, then a PPDU of the right width (F5)
     - ``w1_rx_w2_ppdu``, ``w2_rx_w1_ppdu`` and their ``sta_`` tests
     - ``w1_rx_w2_ppdu``, ``sta_w2_rx_w1_ppdu``
   * - Foreign and own A-MPDUs of one and of three MPDUs, and an own one whose first Address 1
       has a bit error, with the RA filter on (F3)
     - ``w1_ampdu_ra``, ``sta_w1_ampdu_ra``
     - ``sta_w1_ampdu_ra``
   * - SIG CRC failure, and SIGs announcing two streams, STBC and NDP
     - ``w1_sig_errors``, ``sta_w1_sig_errors``
     - ``w1_sig_errors``
   * - MCS 8 and 9 at 1 MHz in the station build, unsupported
     - ``sta_w1_mcs8_unsupported``
     - no
   * - RA filter on an unaggregated PPDU
     - ``w1_ra_filter``, ``sta_w1_ra_filter``
     - no
   * - Carrier lost in mid-data (BCC at MCS 10), and an LDPC PPDU that stops in mid-data
     - ``w1_carrier_lost``, ``w1_stop_mid_data`` and their ``sta_`` tests
     - no
   * - Buffer overflow under a held MAC stall, and random stalls
     - ``w1_overflow``, ``sta_w1_overflow``, ``w1_backpressure``
     - no
   * - Reset in mid-PPDU and a register read in the first cycle after it
     - ``w1_reset_mid_ppdu``, ``sta_w1_reset_mid_ppdu``
     - ``sta_w1_reset_mid_ppdu``
   * - Width changed between PPDUs: ``CHAN`` set to another width for 64 sample lines between
       plays and back (``+chan_between``)
     - ``w1_width_change``, ``sta_w1_width_change``, ``w2_width_change``
     - no
   * - A random mix of six 1 MHz PPDUs on fixed seeds, BCC alone and with LDPC, with random
       stalls
     - ``random_ap_w1_s1``, ``random_sta_w1_s1``, ``random_ldpc_ap_w1_s1``,
       ``random_ldpc_sta_w1_s1``. ``make random-long`` adds ten seeds of 20 PPDUs per build.
     - ``random_ldpc_sta_w1_s1``

The width-change tests play the same case after each change, so the receiver meets no PPDU of
the other width while it is set to it. The F5 tests cover that case.

Eight of these tests run in CI.

Tones, long LDPC drains and pilot order
---------------------------------------

These tests play the cases of ``dv/model/gen_stress.py``. The head of each sample file lists its
PPDUs with their levels, gaps and outcome letters, and the letters come from the model's
receiver. ``python3 dv/model/gen_stress.py --check`` regenerates the cases into a scratch
folder, compares them with the committed files, and checks that each test line carries the
plusargs and outcome letters that the generator gives.

A PPDU that the model decodes must be received good with every MPDU's FCS good. For an LDPC
PPDU the decision is taken by the fixed-point decoder of ``doc/ldpc.rst`` at the case's iteration
cap on the floating-point receiver's LLRs at the three scales of ``gen_cases.py`` (0.5, 1 and 2),
and the PPDU counts as decoded when every codeword clears at each scale. The floating-point
sum-product decoder is not used for this, because a strong tone drives its unclipped LLRs out of
range where the clipped fixed-point decoder still converges. A PPDU that the model does not
decode is marked ``F``: it must end good, and its MPDU may have a bad FCS and failed codewords.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - CI
   * - A constant tone over noise of 12 dB on two chains, each with its own noise and tone phase,
       on the air from before the reset, with the gain loop on, and five PPDUs 250 us apart
       (150 us at 1 MHz): BCC MCS 1 with fixed pilots at 49 dB,
       BCC MCS 4 with traveling pilots at 45 dB, LDPC MCS 2 with fixed pilots at 51 dB, BCC
       MCS 7 with short GI at 53 dB and LDPC MCS 5 with traveling pilots at 47 dB. The tone lies
       on a fixed pilot (``pilot``), a traveling pilot of the first patterns (``tp``), a data
       tone that no traveling pilot takes in the first eight symbols (``data``), the edge tone
       (``edge``) or the tone next to DC (``dc``), at 9 to 20 dB as the name says, at 1, 2, 4
       and 8 MHz. Every PPDU is received with a good FCS, except PPDU 1 of ``tone_pilot20_w4``,
       which the model does not decode either. The station build plays chain 0.
     - ``tone_pilot9_w1``, ``tone_pilot20_w1``, ``tone_pilot13_w2``, ``tone_pilot20_w2``,
       ``tone_pilot17_w4``, ``tone_pilot20_w4``, ``tone_pilot15_w8``, ``tone_pilot20_w8``,
       ``tone_tp13_w1``, ``tone_tp17_w2``, ``tone_tp20_w4``, ``tone_tp9_w8``,
       ``tone_data17_w1``, ``tone_data20_w2``, ``tone_data9_w4``, ``tone_data13_w8``,
       ``tone_edge20_w1``, ``tone_edge9_w2``, ``tone_edge13_w4``, ``tone_edge17_w8``,
       ``tone_dc9_w1``, ``tone_dc13_w2``, ``tone_dc17_w4``, ``tone_dc20_w8``, and the ``sta_``
       form of each test below 8 MHz
     - ``tone_pilot20_w8``
   * - The same with one chain, which the access point plays into both chains with the same
       noise, as in ``tone_w8``, for the tones that fail most often that way
     - ``tone_pilot20_w2_shared``, ``tone_tp17_w2_shared``, ``tone_pilot17_w4_shared``
     - no
   * - ``LDPC_CFG`` caps of 31 at every width. Unaggregated LDPC PPDUs of 511 bytes (250 bytes
       at 1 MHz) at the lowest level at which the model decodes them, and at a level at which it
       does not, so that their codewords run to the cap, back to back with gaps of 160 us (SIFS),
       80, 40, 36 and 16 us. Then a BCC PPDU, and twice an aggregated BCC PPDU with LENGTH 0,
       followed 60 us (120 us at 1 MHz) and 0 us later by a PPDU. Every PPDU ends exactly once
       with its reason, every MPDU that the model decodes is delivered with a good FCS, and the
       receiver is back in listen 64 cycles after each computed end. A PPDU less than four STF
       periods behind the last one has an open outcome. The ``_stall`` tests play the same cases
       with ``m_axis_tready`` low in 40 % of the cycles.
     - ``drain_w2``, ``sta_drain_w2``, ``drain_w8``, ``sta_drain_w1``, ``drain_w8_stall``,
       ``sta_drain_w2_stall``
     - no
   * - Traveling-pilot patterns in the shipped ascending order, with each half of the band
       rotated (``kd_tables_tp_wrapped.txt``) and descending (``kd_tables_tp_descending.txt``),
       over a three-tap channel with notches of about 35 dB on a pilot that the descending or
       the wrapped order reads first in one of the first three symbols (+41 and -18 at 4 MHz,
       +92 and -91 at 8 MHz). Five PPDUs of 300 bytes at BCC and LDPC MCS 3 to 7 (5 to 9 at
       8 MHz), each 0.5 dB and 2 dB over the lowest level at which the model decodes it in every
       order. The PPDUs 2 dB over it must be received with a good FCS in every order, and those
       0.5 dB over it are marked ``F``, so that the logs show how each order does at the edge.
     - ``tp_order_ascending_w4``, ``tp_order_wrapped_w4``, ``tp_order_descending_w4``, their
       ``sta_`` forms, ``tp_order_ascending_w8``, ``tp_order_wrapped_w8``,
       ``tp_order_descending_w8``
     - ``sta_tp_order_descending_w4``
   * - The three orders at 8 MHz over four taps that leave the pilots below DC 10 to 20 dB under
       those above it, so that the pilots read first weigh in a fit against a partial maximum
       exponent. BCC MCS 7 and 9 and LDPC MCS 9 PPDUs of 300 bytes with fixed and then with
       traveling pilots, each 0.5 dB (``F``) and 3 dB over the lowest level at which the model
       decodes it in every order. Those 3 dB over it must be received with a good FCS. The
       margin is what the receiver needs over the floating-point model on this channel for BCC
       MCS 9 with fixed pilots.
     - ``tp_tilt_ascending_w8``, ``tp_tilt_wrapped_w8``, ``tp_tilt_descending_w8``
     - no

The tone tests count every ``rx_start`` outside a PPDU as an error, as the other tests do. The
drain and pilot-order cases run at the manual gain.

These tests have two known limits. At caps of up to 31 the LDPC decoder keeps up with the air,
so in the drain tests the last PPDU's drain ends long before the next PPDU reaches its data, and
no drain is overtaken by the next PPDU. A drain that never ends needs a unit that hangs, which
only ``unit/ctl`` provides. The ``tp_order_`` tests passed on the equalizer of commit
``1d8abc8``, whose pilot-fit weights depend on the order in which the pilots are read, also
with the PPDUs 0.5 dB over the model's edge, so they do not show that fault. A notched pilot
read first has a small CSI mantissa, so it carries little weight in the fit even when it is
weighed against its own exponent. The ``tp_tilt_`` tests show it through the fixed pilots,
which are read from the lowest tone up, and not through the order of the traveling pilots.

Continuous integration
----------------------

``.ci/run`` installs what the checks use and runs each check once, with ``JOBS`` set to
``nproc``. The tests run only in the coverage build, which has assertions on and judges a
failure as ``make test`` does. CI must finish within 120 minutes on a machine that may have
only two cores, so the run aims at about 30 minutes on 8 cores and 120 minutes of CPU time.

.. list-table:: Steps of ``.ci/run``
   :header-rows: 1

   * - Step
     - Make target
     - What it runs
   * - lint
     - ``make -j lint``
     - Verilator ``-Wall`` and slang on both builds
   * - elab
     - ``make -j elab``
     - The synthesis front end's structural checks on both builds
   * - formal
     - ``make -j formal``
     - Every proof of ``dv/formal``, side by side
   * - test-sim
     - ``make test-sim-ci``
     - The top-level tests of ``dv/tests/sim4_ci.txt`` in the four-state simulator, with
       the design compiled once for each build and set of simulator options.
       ``make test-sim`` runs all of them outside CI (162 of 162 passed at e389405, in
       17 minutes and 36 minutes of CPU time with two jobs).
   * - coverage
     - ``make coverage``
     - Every unit bench, the model's self-test and every top-level test without
       ``+make_test_only`` once, then line, branch and cover-point coverage. ``make test`` is
       not run in CI.
   * - selftest
     - ``make selftest-ci``
     - The testbench self-checks named in ``dv/tb/selftest_ci.txt`` (35 of the 87 of
       ``dv/tb/selftest.txt``) against the behavioural receiver, on the top-level benches of
       the coverage step. ``make selftest`` runs all of them outside CI, and
       ``doc/testbench.rst`` names the others.
   * - mutants
     - ``make mutants``
     - The mutants, each against the killing run of ``dv/mutants/killers.tsv`` first and the
       full list of its test where that run does not kill, after those tests pass on the
       unmutated tree (``doc/mutants.rst``)
   * - targets
     - ``make targets-ci``
     - The latency sweep at 2 MHz and 20,000 samples of noise on both builds, with the two
       benches compiled side by side

To keep CI within its time, 16 long top-level tests carry ``+make_test_only``, some of them
with a sibling that stays in CI: ``overflow`` (``sta_overflow`` stays),
``agc_noise_after`` (``noise_after`` stays), ``noise_rise_carrier_lost_w8`` and
``sta_noise_rise_carrier_lost_w4`` (the 2 MHz forms stay), ``snr_steps`` (``sta_snr_steps``
stays), ``sta_overlap_w4``, ``backpressure_random``, ``start_reset_w2``, ``random_ap_w2_s1``,
``random_ap_w4_s1``, ``random_ldpc_ap_w2_s1``, ``random_ldpc_sta_w2_s1``,
``w1_long_mcs10_ldpc``, ``sta_w1_ldpc_sweep``, ``w1_ampdu_tp`` and ``w1_width_change``. In a
coverage run of every other CI test and unit bench, the lines, branches and cover points that
they reach were all reached without them, so the coverage figures do not change, but a fault
that only their stimulus shows is found only by ``make test``.

Every top-level bench is compiled once for each build and shared by all of that build's tests.
The test runner queues the top-level tests by their cycle limit (``+max_cycles``), longest
first, so that a long test does not start at the end. It prints the wall time of every build and
test and writes them, longest first, to ``times.txt`` in its build folder
(``build/coverage/run/times.txt`` in CI). The coverage step compiles the unit benches at
``-O0``, except those whose simulation outweighs the longer compile at ``-O1``: ``unit/agc``,
``unit/det``, ``unit/eq``, ``unit/ldpc``, ``unit/ldpc_core`` and ``unit/sync``. The
self-check step compiles nothing. The mutants compile their unit benches at the same levels,
except ``unit/eq`` at ``-O0`` (``doc/mutants.rst``), through the compiler cache, with every
C++ file of the model compiled apart (``--output-groups 0``), so that a mutant recompiles only
the files that its change reaches.
On ``unit/eq`` and mutant ``M01`` this took the mutant's run from 60 s to 38 s and the
unmutated run from 88 s to 98 s (``run_mutants.py --only M01`` at commit ``4b8bc38``).

``dv/tests/sim4_ci.txt`` holds every test that resets mid-run, starts from a random state,
reads every register back or toggles the receive enable, because an unknown value shows
there first, and one test of each group of ``dv/tests/tests.txt`` on each build.

The table below was measured by ``.ci/run`` at commit ``f301891``, whose RTL is the final one,
in one piece from a fresh clone with an empty home folder::

   git clone <repository> ci-clone && cd ci-clone
   time env HOME=$(mktemp -d) CI=true bash .ci/run

The machine has 8 cores and ran nothing else. The run passed in 2,430 s (40.5 minutes) and
10,427 s (174 minutes) of CPU time, with ``285 passed, 0 failed`` as the test runner's closing
line. That is within the 120-minute limit but past the aim of about 30 minutes and 120 minutes
of CPU time (``doc/known_issues.rst``, CPU time of CI).

.. list-table:: ``.ci/run`` on 8 cores at ``f301891``
   :header-rows: 1

   * - Step
     - Wall time (s)
     - CPU time (s)
   * - lint
     - 7
     - 13
   * - elab
     - 1
     - 2
   * - formal
     - 121
     - 182
   * - test-sim
     - 111
     - 563
   * - coverage
     - 973
     - 6,123
   * - selftest
     - 52
     - 306
   * - mutants
     - 794
     - 2,373
   * - targets
     - 368
     - 862
   * - Whole run
     - 2,430
     - 10,427

A run on two cores was not made. At half the CPU time of each step it would take about 87
minutes, plus the longest serial parts: the two top-level builds at the start of the coverage
step, which compile side by side with one job each, and the full list of ``unit/eq`` for the
waived mutant M11 (about 620 s of CPU time), which runs beside the other mutants. The estimate
is within the 120-minute limit.

The top-level and target benches compile their C++ at ``-O2``. Each bank line of the LDPC
decoder is read by its index and each slot holds its stages and shifters at zero while it issues
nothing, so that the simulator skips the idle decoder's logic. The four-state tests compile once
per build and option set, each C++ file of a mutant's unit bench compiles apart so that the
compiler cache reuses the unchanged ones, the two target benches build side by side, and the
top-level tests are queued longest first.
