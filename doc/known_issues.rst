Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. The test runner reads the failing tests below: a test named there may
fail without failing ``make test``, and the runner says so when it does. A
test that passes while it is still listed is reported too.

Failing tests
-------------

The tests below fail. The runner reads this table, so they do not fail ``make test`` or CI.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``unit/det:backoff_edge_2mhz``
     - A back-off of 1 dB set 4 samples before an STF 1.5 dB over the noise. The early bound of
       the block that holds the step counts up to about 0.75 dB more gain change than its samples
       had, and the window takes the old index, so the STF fails the rise check at both
       instances (``doc/det.rst``, Known limits). The same STF without the step is detected.
   * - ``unit/det:floor_quiet_stf_2mhz``
     - An STF at -3 dB at the ADC, 12 blocks after a step down to silence. Both instances detect
       it, but the access point reports ``stf_end`` 6 samples late, past the limit of +L/4
       (4 samples). The STF is rounded to a few codes there. The cause of the late peak was not
       analysed.
   * - ``unit/det:floor_pattern_2mhz``
     - On a silent ADC, two pairs of codes of 1 and a pair of 1 + j at the lag hold P = 8 LSB^2,
       which meets the least power of the correlation test at 2 MHz, and \|C\| = 4. Both checks
       pass at one sample and the station reports the pattern, as it would a periodic signal
       that switches on. The case requires no detection.
   * - ``unit/det:floor_tone_quarter_2mhz``
     - A tone at a quarter of the sample rate stepped down by 40 dB to 0.52 LSB per component,
       with no noise to dither it. Every sample rounds to one LSB, 5.7 dB over the tone's power,
       and the rise check passes across the step at both instances (``doc/det.rst``, Known
       limits).
   * - ``unit/det:floor_tone_quarter_4mhz``
     - The case above at 4 MHz, with the same fault.
   * - ``unit/det:floor_tone_quarter_8mhz``
     - The case above at 8 MHz, with the same fault at the access point.
   * - ``top/tstep_train_w2_s4661``
     - A train of noise bursts 30 dB over the noise at 2 MHz under a tone. About 140 samples
       after a burst of 41 or 45 samples the receiver reports ``rx_start`` with no PPDU on the
       air (then ``rx_end`` unsupported), where the detector's two checks on the antenna signal
       pass at no sample. The same happens on the RTL before the present gain rule. The cause is
       that of ``floor_loop_train_w1_s4100`` below. The other 14 bursts of the case, and the
       trains of three other draws, give no detection.
   * - ``top/sta_tstep_train_w2_s4661``
     - The station form of the test above, with the same fault.
   * - ``top/tstep_train_notone_w2_s4661``
     - The same train without the tone, with the same fault.
   * - ``top/sta_tstep_train_notone_w2_s4661``
     - The station form of the test above, with the same fault.
   * - ``top/floor_loop_train_w1_s4100``
     - Noise bursts 20 to 60 dB over the noise with the gain loop on. About one detector window
       after a burst of 2.5 to 6 STF periods that the loop attacked, the receiver reports
       ``rx_start`` with no PPDU on the air (then ``rx_end`` unsupported), where the detector's
       two checks on the antenna signal pass at no sample. The window's oldest samples then lie
       after the attack step, while their partners one STF period earlier, which the correlation
       sums and the window power does not, still carry the old index. \|C\| then reaches P or
       more, and the rise check passes on the burst's own power. The cause was found with a model
       of the detection rule at the ADC, not in the RTL. The listed ``tstep_train_*_s4661`` tests
       show the same signature.
   * - ``top/sta_floor_loop_train_w1_s4100``
     - The station form of the test above, with the same fault.
   * - ``top/floor_loop_train_w1_s4103``
     - The fault of ``floor_loop_train_w1_s4100``, after bursts of 21 and 36 samples at 1 MHz.
   * - ``top/sta_floor_loop_train_w1_s4103``
     - The station form of the test above, with the same fault after four of its bursts.
   * - ``top/floor_loop_train_w2_s4200``
     - The fault of ``floor_loop_train_w1_s4100``, after a burst of 46 samples at 2 MHz.
   * - ``top/sta_floor_loop_train_w2_s4200``
     - The station form of the test above, with the same fault.
   * - ``top/sta_floor_loop_train_w2_s4202``
     - The fault of ``floor_loop_train_w1_s4100``, after bursts of 59 and 93 samples at 2 MHz.
       The access-point form passes.
   * - ``top/floor_loop_train_w4_s4400``
     - The fault of ``floor_loop_train_w1_s4100``, after a burst of 82 samples at 4 MHz.
   * - ``top/sta_floor_loop_train_w4_s4400``
     - The station form of the test above, with the same fault after three of its bursts.
   * - ``top/floor_loop_train_w8_s4801``
     - The fault of ``floor_loop_train_w1_s4100``, after a burst of 182 samples at 8 MHz.
   * - ``top/floor_loop_train_split_w1_s4150``
     - The fault of ``floor_loop_train_w1_s4100`` with chain 1 20 dB over chain 0, after bursts
       of 21 and 26 samples at 1 MHz.
   * - ``top/floor_loop_train_split_w2_s4250``
     - The same with bursts of 45 and 46 samples at 2 MHz.
   * - ``top/floor_loop_train_split_w4_s4450``
     - The same with a burst of 81 samples at 4 MHz.

Missed targets and checks not run
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 1 MHz LDPC iteration cap
     - The reset value of 11 for the 1 MHz cap of ``LDPC_CFG`` is reasoned from the 2 MHz
       measurement in ``doc/ldpc.rst`` (1 MHz channels), not measured. ``make latency`` has not
       run at 1 MHz, and a cap of 12 might also meet the 768-cycle limit there.
   * - Latency budget per stage
     - ``make latency`` measured 729 cycles at 8 MHz MCS 9 with short GI
       (limit 768) and 466 in the station build for BCC PPDUs on release 1.0,
       clean and impaired, with the gain loop and with manual gain, and 729 and
       465 clean with the gain loop at the release commit e389405, and 732 and 466 clean and impaired
       with the gain loop and at the manual gain at ``7e64b07``, whose pilot fit adds 4 cycles at
       8 MHz. The stages are still over the plan's
       budgets, whose worst case was about 720 cycles. Before the second
       attempt the FFT's last tone came 236 cycles after the last sample
       (budget 208) and the first column group reached the decoder at 318
       (budget 260), because pass 2 waits about 25 cycles after the phase fit
       for its noise scale and the fit starts only after the last tone. The
       second attempt moved the window burst 13 to 16 cycles earlier.
   * - Targets in CI
     - ``make targets-ci`` runs the BCC latency sweep at 2 MHz and 20,000
       samples of noise on both builds. The LDPC latency files at 2 MHz took
       54 s (station) and 131 s (access point) of simulation each on a loaded
       machine at e389405, more than CI has room for, and are not run there. ``make sensitivity``, ``make listen-power``, ``make
       false-detect``, ``make latency`` and ``make throughput`` run outside CI,
       because together they take over an hour. ``doc/results.rst`` says which of
       them were run on the final RTL.
   * - Four-state runs in CI
     - CI runs the 62 top-level tests of ``dv/tests/sim4_ci.txt`` in the
       four-state simulator, to keep within its time. ``make test-sim`` runs
       every top-level test there, outside CI. On the RTL of release 1.1
       (commit e389405) it passed 162 of 162 in 17 minutes, before
       ``top/reset_sens_mcs0_ppdu0`` was added, so a change that only the
       four-state simulator shows in one of the other tests is found only when
       it is run again. ``make test-sim`` was not run on the RTL after release 1.1.
   * - Conditions the target runs leave out
     - ``make sensitivity`` runs with the gain loop only, not at the manual
       gain, and does not split the LDPC losses by cause. At 2 MHz MCS 0 the
       floating-point receiver lost more SIGs than the RTL, which lowers the
       SNR that the RTL is held to. ``make false-detect`` plays one noise level
       at 2 MHz with the gain loop on. ``make latency`` plays S1G_SHORT PPDUs
       without aggregation only.
       The ``--echo`` checks of the target scripts were made on an earlier RTL
       and never on the LDPC files, ``make throughput`` or ``make
       listen-power``.
   * - Top-level checks
     - The testbench checks RSSI and CFO against their values only in the ``levels_`` and
       ``vector_`` cases, and SNR and SFO only in the cases with ``quality`` lines, and elsewhere
       for being known (``doc/testbench.rst``).
   * - Checks of the test plan's former open rows
     - Smoothing is shown at the top level only by delivery: no PPDU with both smoothing bits
       set is played on a channel where smoothing changes the bytes, and the ``rxv_snr``
       tolerance cannot tell a smoothed estimate from an unsmoothed one. The collisions of
       ``IRQ_STATUS`` are provoked only with bit 5, whose cause the testbench places to the edge,
       not with the bits that the PPDU events set. ``duty`` checks eq, demap, dint, vit and sig
       only against one another, because the first cycle of the SIG window shows at no port.
       A pilot-table read that met an equalizer read shows only when it waited, so a run without
       a wait state does not prove that the two met. The LDPC codeword counts of a PPDU that
       overflows before its computed end, and the rule that a cut PPDU counts no codeword with
       bits after its ``rx_end``, are checked only as the bounds of the ``ldpc`` line. An NDP SIG
       gives no data symbol, so its computed end comes before its SIG is decoded, and its
       return to LISTEN is counted from its ``rx_end`` (interface specification).
       ``reserved_sig`` checks only that the receiver is back in LISTEN 64 cycles after the
       ``rx_end``. The model's receiver counts the SIGs of ``unsupported_sig`` as one stream of the
       configured width, so the case generator computes their ends by the rule of
       ``doc/sig.rst`` on its own.
   * - Coverage kinds
     - Line, branch and cover-point coverage are collected (``doc/coverage.rst``). Toggle,
       expression and state-machine coverage are not.
   * - Tools of the CI machine
     - ``.ci/run`` installs its Debian and Python packages. The simulators, the
       proof tools, slang and the vendor tools come with the machine image and
       are only checked, so a machine without them fails CI at its first step.
   * - Layout
     - All 74 layout blocks met every check of ``make pnr``, each on its present sources
       (``doc/implementation.rst``, Synthesis and blocks after the tone fixes, and Detector gain
       rule). The runs were
       made block by block (``make pnr-<block>``), one or two at a time, and their summary
       was printed with ``make pnr-summary``. One call of ``make pnr`` over every block was
       not run. The thinnest hold slack is 4 ps at ``BC`` (``kd_ldpc_read_sta_pnr``) and
       6 ps (``kd_mpdu_pnr``).
   * - Layout between blocks
     - Each block is timed alone, with 40% of the period at its ports. The
       last range of FFT stages feeds the frame's rounding without a register
       between them, and the frame's ``advance`` and ``clear`` reach the
       registers of every range within the cycle. No run times such a path
       across the blocks. Timed alone with an ideal clock at their ports, the
       ``kd_ldpc_write`` blocks (about 99,000 of 118,255 cells) and the
       ``kd_ldpc_messages`` blocks (56,880 of 77,229 cells) are mostly hold
       buffers, which stand in for the clock delay of the registers that drive
       them in the core. ``kd_ldpc_slot`` and ``kd_ldpc_line_select`` hold no
       register, so their paths run from port to port (1,616 ps of setup slack
       in the slot block after its layout alone), which the wires between blocks
       may use up.
   * - Macro placement
     - ``syn/macro_place.tcl`` places macros only where they fit in two
       columns on the core edges. The Viterbi decoder and the access point
       ring are left to the macro placer, which routed them clean. The pin
       edge offsets of the script were found in two runs, not derived from
       the PDK's rules, so a block with another macro or core size can still
       meet the corner spacing faults of the first FFT attempt.
   * - Source hash of a layout
     - The hash follows module, interface and package names through the
       file list. It does not cover the synthesis script, the flow, the
       settings of single blocks in ``syn/block_settings.mk`` or the tool
       versions, and it would miss a file that the RTL reads by
       ``include`` or ``$readmemh`` (the RTL has none today).
   * - Equivalence of the full builds
     - Each layout block's routed netlist is checked against its RTL. Neither
       full build is checked as a whole.
   * - LDPC matrices against the standard's text
     - ``dv/tables/ldpc_matrices.txt`` was checked entry by entry against two
       public restatements and, for one entry where they differ, a third and
       fourth (``doc/ldpc.rst``, Sources). The standard's own Annex F tables
       were not at hand, so a transcription error shared by every public copy
       would not be seen.
   * - N_pld of an unaggregated S1G LDPC PPDU
     - The receiver takes N_pld = N_SYM_init N_DBPS for both aggregation
       values, so the PSDU of an unaggregated PPDU is followed by padding
       bits inside the codewords. The reading rests on one public S1G
       implementation that cites IEEE Std 802.11-2024 23.3.9.4.4
       (Equations 23-45 to 23-47) and on the VHT form of the process. No
       public statement of the HT form (N_pld = 8 LENGTH + N_service) for
       S1G was found, and the standard's text was not at hand
       (``doc/ldpc.rst``, Sources). A transmitter that used the HT form would
       give another layout for the same SIG (2 MHz MCS 0, 100 bytes: no
       extra symbol, N_shrt 164 and N_punc 116, against the extra symbol,
       N_shrt 140 and N_punc 88), and its PPDUs would not decode.
   * - LDPC tone mapping distance at 4 and 8 MHz
     - D_TM 6 and 9 at 4 and 8 MHz are the VHT 40 and 80 MHz values. No
       public statement of the S1G values themselves was found; D_TM 4 at
       2 MHz and the formula were.
   * - Latency above the reset iteration caps
     - The interface specification gives its 768-cycle limit for the reset caps of
       ``LDPC_CFG``, and no limit for higher caps. ``latency_end`` and ``latency_byte``
       are therefore printed only, not checked, for a PPDU that may fail codewords at a
       cap above the reset cap of its width. At a cap of 31, ``rx_end`` came 909 to 926
       cycles after the last sample in ``ldpc_low_snr_w2`` and 1,659 to 1,676 in
       ``sta_ldpc_low_snr_w2``.
   * - LDPC counters of a PPDU that stops early
     - ``doc/ldpc.rst`` (Codewords of a PPDU that ends early) gives the codewords that a
       PPDU filtered by receiver address, cut by carrier loss or ended by an overflow
       counts. The count is exact for the address filter on the first MPDU. After an
       overflow before the computed end, or an address filter on a later MPDU of an
       A-MPDU, codeword ``k + 1`` counts only when its iterations let it finish before
       the flush, and after carrier loss the same holds for the codewords that
       end in the last data symbol before ``rx_end``. The ports do not show the
       iterations of a single codeword, so a test can check these counts only as one
       of two values, or choose cases in which no codeword ends in that window. An
       output gap between codewords would make those counts exact, at the cost of
       latency at the end of a PPDU, and was not built.

Weaknesses found by reasoning or by probes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - 1 MHz slope loop lag
     - The slope loop of ``kd_eq`` at 1 MHz (gain 1/8, the model's) lags a sampling-offset
       drift by about eight symbols of slope change. In a ``unit/eq`` run of ``w1_clean`` at
       -50 ppm and 50 dB SNR, both the model's equalizer and the RTL reached a data EVM of only
       -36.3 dB, and the reported SNR was 39 dB. The case now runs without a sampling offset.
       The 25 ppm cases at 30 dB SNR (``w1_sfo_mrc``, ``w1_long``) pass.
   * - 1 MHz noise rule
     - The 11/8 degrees of freedom per symbol and the LTF1 start of four such symbols in
       ``kd_eq`` at 1 MHz come from reasoning (``doc/eq.rst``), not from a fit to runs. With
       traveling pilots the scale reads low against the added noise by 1.5 to 2.0 dB
       (``w1_traveling``, ``w1_long``), inside the bench's limit, so traveling pilots at 1 MHz
       understate the SNR. The smoothed estimate's share (6/64) is assumed from the 2 MHz
       filter and was not run.
   * - Interferer on a pilot
     - A narrowband interferer on a pilot enters the pilot fit and the noise update with the
       pilot's full CSI weight, as in the model, because neither rule rejects an outlier. The
       noise scale then follows the interferer, so ``rxv_snr`` reports the pilot's interference
       and not the noise of the data tones, and every data tone of the symbol is weighted by it
       (in ``top/tone_w8`` the PPDUs at 45 to 53 dB report 13.75 to 25 dB). The slope of each
       symbol carries the interferer's phase error, so ``rxv_sfo`` is off by up to about 100 ppm
       on short PPDUs (-104 ppm on the 2-symbol PPDU 1 of ``top/tone_w8``, sent without a
       sampling offset). Neither report has a specified accuracy with an interferer.
   * - Interferer on a 1 MHz pilot
     - With two pilots the 1 MHz fit has no spare degree of freedom, so a tone on one pilot
       turns the phase of every data tone. In a ``unit/eq`` run with a tone of amplitude 0.6 on
       pilot 7 (55 dB SNR), made before the noise scale got its 24 fraction bits (which leave the
       fit as it was), the model's equalizer and the RTL both reached a data EVM of only -6.4 dB,
       and ``rxv_sfo`` saturated at -128 ppm against -585 ppm from the model's slopes.
       ``w1_pilot_tone`` now uses an amplitude of 0.25 (-15.4 dB EVM).
   * - Noise scale limits
     - The equalizer's noise scale saturates at 256, so where an interferer raises the LTF noise
       estimate more than 24 dB above the noise that the pilots measure, csi * scale and
       ``rxv_snr`` read low by the excess. The 48-bit energy sum of the noise update saturates
       for a pilot error of one unit at a CSI above about 62 dB, and the scale then reads high.
       Both come from reasoning on the formats, and no case was run at those levels.
   * - Weight reads against a walk
     - ``kd_eq`` reads the weights of each SIG and data tone as the tone arrives, and nothing
       holds a tone until the estimate is ready. The LTF1D walk at 1 MHz, the D-LTF walk of
       S1G_LONG and the smoothing walk after a good SIG therefore rest on the window spacing of
       ``kd_sync`` and on the time that the SIG takes to decode. ``doc/eq.rst`` (Reads after a
       walk) derives the margin from the RTL's cycle counts and gives the values measured in
       top-level tests, the smallest before data symbol 0 of a smoothed 8 MHz PPDU. A change to
       the window timing, the walk length or the SIG decoding time must keep that bound. No test
       makes a symbol come early, and the smoothing walk at 4 MHz was not run at top level.
   * - Width check
     - The adjacent-tone coherence of ``kd_chest`` (threshold 3/8, ``doc/chest.rst``) was
       set from a floating-point study of the two-tap channel of the sensitivity runs, not
       from PER runs of the RTL. It ends a 1 MHz PPDU at a wider receiver and a 2 MHz PPDU
       centred in a 4 or 8 MHz channel. A foreign-width PPDU of that kind below about 8 dB SNR can
       pass it (its highest score at 0 dB was 0.439 in ``dv/unit/chest/score_study.py``), and
       then only the SIG CRC is left. A 2 MHz PPDU at a receiver set to 1 MHz passed it in
       about one case in ten at 43 dB SNR and then ended with SIG CRC. A 2 MHz PPDU in one half
       of a 4 MHz channel or off the centre of an 8 MHz channel, and a 4 MHz PPDU anywhere in an
       8 MHz channel, centred or not, pass it at any SNR and are refused at their SIG as another
       width. An own 1 MHz PPDU with one chain at
       1 dB SNR, below every sensitivity point, can fail it (lowest score 0.324). A channel
       with strong delay spread lowers the score of an own PPDU as well. The top-level tests
       of a foreign width are ``top/w2_rx_w1_ppdu`` and ``top/sta_w2_rx_w1_ppdu``.
   * - 1 MHz channel estimate
     - ``unit/chest`` plays tones from its own NumPy generator, not from the reference
       model, and tones straight into ``kd_chest`` rather than through ``kd_sync`` and
       ``kd_fft``. The LTF1C/D windows placed by ``kd_sync`` with the offset, the early
       coarse timing of up to 1.5 T_cp in the time domain and the block exponents of real
       FFT windows (the bench plays exponent 0) were not run. The noise of a 1 MHz
       estimate uses the A/B and C/D differences only, so a channel change between the two
       halves does not show in it.
   * - Boot tables
     - The 4 and 8 MHz traveling-pilot patterns in ``dv/tables/kd_tables.txt``
       are stand-ins built by a rule, not the standard's values, and no public
       statement of them was found. The position of the traveling-pilot bit
       in SIG-A (SIG-A2 B13) was not found in a public source either, so it is
       unchecked. The model and the RTL read the same file, so they agree
       with each other. ``doc/model.rst`` lists what was checked and against
       what.
   * - Synchronizer at 1 MHz
     - No public source settles the tones of the 1 MHz STF. ``kd_sync`` pairs its
       samples 32 samples apart, which serves an STF that repeats every 8 samples and
       one that changes sign every 8 samples, and ``unit/sync`` plays both. The fine
       stage then takes a residual of at most +/-15.6 kHz, so the coarse CFO of
       ``kd_det`` must be that close at 1 MHz. The 1 MHz PPDUs of ``unit/sync`` are
       built by its own generator from the 32-point tone plan, not by the reference
       model, with a flat channel. Its check that every window lies inside its own
       symbol at an STF end up to 1.5 ``T_cp`` early holds for a flat channel only.
       The LTF1C window waits for the timing offset of ``kd_chest``, which has to come
       after LTF1B at 1 MHz; the unit bench drives it from a stand-in, and no
       top-level 1 MHz test had run on this branch.
   * - Duty counters
     - The enable rule of ``doc/ctl.rst`` (Duty counters) fixes every duty counter of a PPDU at
       2, 4 and 8 MHz from cycles a verifier sees at the ports, except the first cycle of the
       SIG window, which follows the measured timing of the PPDU through the burst rule of
       ``kd_sync``. The counters of eq, demap, dint, vit and sig carry that uncertainty. The
       table was compared with the enables of three played PPDUs and one filtered PPDU in a
       simulation with a monitor that is not part of the repository, not with a test.
   * - Controller at 1 MHz
     - The per-burst enables of the SIG units and of ``kd_chest`` rely on each unit keeping
       ``idle`` low while it holds work for the next unit, and on ``kd_fft`` doing so from
       32 cycles after the burst start. ``unit/ctl`` models the units, and no top-level
       1 MHz test was run on this RTL. In this branch ``kd_rx_core`` ties the width-check
       event off, because ``kd_chest`` does not yet drive it, so a PPDU of another width is
       not ended at LTF1 there.
   * - SIG parser at 1 MHz
     - ``unit/sig`` takes the 1 MHz N_DBPS and N_CBPS rows from the format's documentation,
       not from the reference model, which has no 1 MHz rates on this branch, and applies the
       model's layout rule to them. The received reserved bit of the S1G_1M SIG is not
       checked.
   * - 1 MHz LDPC cap
     - The reset value 11 of the 1 MHz field of ``LDPC_CFG`` is the 2 MHz value. It has not
       been measured against the latency target at 1 MHz, and the reference model's
       ``RESET_CAPS`` lists no 1 MHz cap, so ``unit/regs`` skips that comparison and says so.
   * - S1G_1M format
     - The standard's text was not read, so ``doc/format_1m.rst`` takes the 1 MHz
       figures from public restatements and public receivers. These rest on the
       project's reading alone: the STF tone values (six tones at -12, -8, -4, 4, 8
       and 12, periodic at 8 samples; a detector that also handles an STF that is
       anti-periodic at 8 samples is not exercised by any case), the pilots of the SIG
       symbols, D_TM = 8 for LDPC at 1 MHz and its use at MCS 10, and MCS 9 at 1 MHz
       with one stream being valid. The 1 MHz traveling-pilot patterns
       (``0x60C`` and ``0xE00`` up) are stand-ins built by a rule. The interleaver
       (8 columns) and the data pilot rule were checked only against a public
       receiver, whose pilot tracking falls back to none. The 3 dB STF boost at
       MCS 10 was not read in the clause. The model and the RTL read the same tables,
       so they agree with each other whatever the standard says.
   * - MCS 10 repetition combiner
     - ``kd_demap`` halves the sum of the two copies to fit the 6-bit LLR ports, which costs
       half an LSB of resolution. Its effect on the 1 MHz MCS 10 sensitivity was not measured
       (``make sensitivity`` was not run). The combiner takes tone i of a repeated symbol as
       coded bit i, which holds only if the equalizer delivers 1 MHz BPSK tones in the
       8-column order and LDPC tones after the D_TM = 8 mapping, and a repeated symbol must
       arrive whole. The 1 MHz top-level tests pass through it with both codes, on the
       equalizer's order as it is.
   * - 36-bit SIG in the Viterbi decoder
     - ``kd_vit`` starts every SIG stream at 48 steps and cuts it to 36 at the first beat
       tagged ``SYM_SIG3`` to ``SYM_SIG6``. A 1 MHz SIG whose later symbols carried other tags
       would be decoded as 48 steps with the next PPDU's beats. It also reports idle between
       the symbols of a SIG stream, which the controller's burst enable relies on at 1 MHz.
   * - 1 MHz verification
     - The 1 MHz cases carry no ``quality`` line, so ``rxv_snr`` and ``rxv_sfo`` at 1 MHz are
       not checked, and the testbench does not check the response indication of the receive
       vector at any width. The width and MCS cover group leaves S1G_1M PPDUs out and no 1 MHz
       group replaces it yet, because its bins would stay unhit while the 1 MHz path fails. The
       model's width check uses a threshold of its own (0.6 on the adjacent-tone coherence),
       and the F5 cases were drawn at 35 dB only. The width-change tests play no PPDU of the
       other width while it is set. The random 1 MHz cases draw no reserved MCS (11 to 15).
       The early-timing case draws the STF out by at most 12 samples with one channel, and
       the overflow and stall tests at 1 MHz use one 511-byte MPDU at MCS 7.
   * - Equalizer
     - A SIG context that arrives more than about one symbol after the first
       data symbol drops a symbol, and the checker flags it. ``rxv_snr`` reads
       0.4 dB low at 50 dB and reads high below 10 dB. The equalizer takes a
       SIG report only while it is enabled, so a report that came while it was
       disabled would leave a data symbol waiting for its fit until a flush
       (reasoned, not simulated). The top-level SNR step tests cannot see an
       error of 1 dB in the noise, because the tolerance of
       ``doc/interface.rst`` is about 4 dB at 32 symbols. The smoothing decision
       of the noise correction is checked to 0.2 dB by ``unit/eq``
       (``w2_traveling_sig_smoothing``) only.
   * - Gain loop
     - A signal less than 23 dB above the noise is left at its own level. A
       PPDU heard in listen, such as the rest of one whose SIG failed, raises
       the noise floor by about 1 dB per millisecond, so after such a PPDU of
       more than about 2 ms the floor is too high until it falls back, and a
       weak PPDU that follows can be ended early as carrier lost (reasoned). A
       fall of the noise by 10 to 12 dB is followed at the weight of 1/64 only,
       within 0.5 ms in ``unit/agc`` (calculated up to about 1 ms). The
       early-listen case of ``unit/agc`` reads the
       floor 22.0 to 22.2 dB over four seeds against its limit of 22 dB after
       rounding, so its margin is thin. The listen back-off also lowers a weak
       signal that stays in listen for more than about 1 ms by 1 dB per 255
       windows, down to 16 dB below the target, and on noise the listen gain
       moves by 1 to 3 dB every few to tens of milliseconds. ``unit/agc`` runs
       the two-chain configuration only, and the station build's gain loop is
       run by the top-level tests only. The creep of the noise level was
       measured over 1 s, not over months.
   * - Gain steps seen by the detector
     - The rise check refers each chain's early power to the gain change that the samples of
       its early blocks and its window had (``doc/det.rst``, Gain steps), with bounds that count
       on the safe side. A step up inside the window counts in full for every sample of it, and
       a block that holds a step counts its samples at the lower index in sixteenths of the
       block, so an STF within about 1 dB of the detector's own limit can be lost next to a
       step (``unit/det:backoff_edge_2mhz`` above). How often the rule costs an STF over long
       runs of the gain loop has not been measured. The top-level ``gap_``, ``step_`` and
       ``tstep_`` tests play STFs four STF periods after refused PPDUs, after the start's steps
       and a fall of the noise, next to back-off steps, and tones across steps. The correlation
       test takes no account of the gain, so a step inside the correlation window can lift the
       correlation over the window power for a while. The listed ``floor_loop_train_`` and
       ``tstep_train_`` tests show it after bursts that the loop attacks.
   * - Detector at the ADC floor
     - Across a step the rise check counts the ADC's rounding with bounds for Gaussian input and
       for a tone that rounds to zero (``doc/det.rst``, Gain steps). It does not cover an
       undithered tone near half an LSB, which rounds to up to 5.7 dB more power than it has,
       sparse codes that reach the least power of the correlation test, a DC offset at the ADC
       or a tone that clips before a step down, and it misses an STF under about 0.4 LSB^2 per
       sample that ends within 13 blocks of a step down to silence (``doc/det.rst``, Known
       limits, figures from a numerical model of the rule). The top-level ``floor_`` tests play
       PPDUs 35 to 49 dB over 1 LSB^2 at the written index, not the weaker PPDUs that reach the
       ADC under 1 LSB^2. With the energy-detect threshold at its reset value of 40 dB, which is
       less than 8 dB over the ADC's own floor referred to the antenna at manual indices of about
       24 and lower, ``cca_busy`` was seen to stay high after every PPDU at 1 MHz in two runs.
       The ``floor_`` tests set it to 60 dB, and this was not followed up.
   * - Gain loop start
     - The start rule steers whatever the antenna holds during its 12 windows
       toward 18 dB below the target, so an STF that arrives before the bound
       of ``doc/agc.rst`` (Start) is pulled down with the noise and can be
       missed. Its last steps rest on the mean of four windows, so the level
       it leaves is random. ``unit/agc`` plays one seed per noise level and
       width (ten levels, 32 to 35 dB at the ADC away from the ends of the
       gain range). A model of the rule with the bench's quantizer left up
       to 0.07 % of 3,000 starts per noise level outside the listen band with
       the 4-sample windows of 1 MHz, and none with 8 samples or more
       (calculated, not simulated in RTL). Clearing and setting
       ``CTRL.RX_EN`` does not restart it, so noise that rose near the target
       while the receiver was off is lowered again only by the back-off of
       1 dB per millisecond (reasoned, not simulated).
   * - Detector
     - An STF that starts less than 4 blocks (4 L samples, 8 L at 1 MHz)
       after an enable or a reset can be missed or reported about one period
       late, as ``doc/det.rst`` states. Public sources leave open whether the
       1 MHz STF repeats or changes sign every 8 samples. Both builds take the
       model's reading (it repeats); with the other reading the coarse CFO
       at 1 MHz is off by 62.5 kHz until ``STF_1MHZ_ANTIPERIODIC`` is set,
       which ``unit/det`` checks on an instance of its own. The 1 MHz stimulus
       of ``unit/det`` and ``unit/agc`` comes from the benches' own generators
       built from the tone set, not from the model's transmitter, and the
       burst test of ``unit/agc`` runs at 2 MHz only. The rise check at 1 MHz
       takes 5.0 dB for the window's 5.01 dB against the early blocks. The
       1 MHz ``stf_end`` is biased 2 samples early, and ``receiver_off_1mhz``
       still reports it 2 samples late, at the limit of the bench's check
       (L/4), so a 1 MHz STF followed by strong OFDM can be reported later
       than the synchronizer's placement of LTF1 expects.
       A tone that passes the correlation test on its own can be reported at a
       rise margin of 1 dB in the first search after the detector starts, and
       a PPDU less than about 7 dB over such a tone is missed or reported with
       a CFO more than 3 kHz off (trial cases, not kept, ``doc/det.rst``,
       Known limits).
   * - Computed end
     - The end is counted from the STF end plus the timing offset measured on
       LTF1, which includes the channel's delay centroid. A channel whose
       centroid lies later than the bound of ``doc/interface.rst`` would move
       the computed end past it (reasoned, not simulated). A PPDU
       whose offset never arrives, or arrives later than two cycles before its
       SIG result, keeps the end counted from the STF end alone
       (``doc/sig.rst``). In the 2 MHz MCS 0 runs of ``make sensitivity`` the
       earliest fall of ``cca_busy`` was -29 cycles (window -31 to 36) with BCC on
       both builds, and the latest was 35 cycles with LDPC on both builds, so
       these runs keep only 2 and 1 cycles of margin.
   * - SIG parser
     - An unaggregated LDPC SIG with LENGTH 0 is unsupported, as the
       reference model has it, while a BCC SIG with LENGTH 0 is decoded (a
       data field of SERVICE alone). ``unit/sig`` checks the LDPC codeword
       layout against the model on 428 SIGs (every width and MCS at the
       LENGTH extremes, the selection limits and margins, the N_pld cases,
       random SIGs), not on all 61,440 LDPC SIGs of the three widths. The
       parser drops a latched timing offset at a detection only if it is
       enabled then, which it is not in the receiver, so an offset that
       arrived after its result is kept until the next flush or result. The
       tag comparison keeps it from any other PPDU until the 4-bit tag wraps
       (reasoned).
   * - SIG at MCS 0
     - PPDU 122 of ``make sensitivity`` at 2 MHz MCS 0 once ended SIG CRC on
       the access-point build, because one faded SIG1 pilot tilted the pilot
       fit. The SIG common phase is now the angle of the CSI-weighted pilot
       sum, the rule of the reference model (``doc/eq.rst``). In the 2 MHz MCS 0
       runs of ``make sensitivity`` at e389405 no SIG was lost in the BCC runs of
       either build or in the access point's LDPC run, and one SIG of the
       station's LDPC run (PPDU 83) passed its CRC-4 but was read as S1G_LONG and
       ended unsupported. The receiver then slept to the end computed from that
       SIG, which lies after the true end, so the PPDU also failed the
       testbench's listen and ``cca_busy`` bounds.
       The fine CFO still comes from 12 STF pairs where the model uses 64,
       and it was 991 Hz from the model's on this PPDU (-48,742 Hz against
       -49,734 Hz, with -50 kHz sent). A SIG pilot whose equalized value
       saturates at the Q3.12 limit of 8 counts less in the sum than in the
       model (reasoned, not simulated).
   * - First PPDU after reset at low SNR
     - The start rule of ``doc/agc.rst`` (Start) brings the noise into the listen band within
       12 windows after reset and whenever ``CTRL.AGC_EN`` rises, and ``top/reset_sens_mcs0_ppdu0``
       (noise 0.8 dB below the target at the reset index, STF 940 samples after the first
       sample) passes. An STF that arrives before the start's bound is pulled down with the
       noise and can be missed (Gain loop start above). Switching the receiver off and on
       again does not run the start, so noise that changed by more than the listen rules
       follow while the receiver was off is brought down only by the listen back-off of
       1 dB per millisecond (reasoned, not simulated).
   * - CORDIC flush
     - The detector's angle CORDIC, the synchronizer's CFO CORDIC and the
       estimator's timing-offset CORDIC take no flush, because their next
       start comes at least 27 enabled cycles after a flush and they empty in
       16. That margin is guarded by assertions in simulation only
       (``doc/det.rst``, ``doc/sync.rst``, ``doc/chest.rst``).
   * - Start queue of ``kd_mpdu``
     - A PPDU's first data beat may follow the previous PPDU's last beat in the next
       cycle. It waits with the beats behind it in an 8-beat start queue until the
       framer has finished the PPDU before (``doc/mpdu.rst``). The queue fills by up to 4
       beats for each PPDU start and empties only in cycles without a beat, so three or
       more PPDUs in a row with no free cycle at all between any of them would overflow
       it. The decoders leave far more than 4 free cycles between their PPDUs, and the
       checker asserts that no beat is dropped, but the bit ports still have no ready.
   * - Output buffer
     - An MPDU whose last word lands in the spare word is flagged truncated
       with its FCS not good, and the PPDU ends with ``rx_end`` (overflow),
       although every byte was delivered. A PPDU that starts while an earlier
       overflow word is still unread delivers nothing. Both follow the rule
       of ``doc/interface.rst``.
   * - Stall tests
     - The sink does not see how many words wait in the buffer, so the holds of
       ``ldpc_stall_hold`` and ``sta_ldpc_stall_hold`` are cycle counts chosen from the
       timing of their cases. If the time from the first beat to the burst's ``rx_end``
       grew by more than about 6,400 cycles, the hold would end before the last words are
       written, and the test would still pass with fewer words held at once. The log
       gives both cycles. The rate at which held words leave after a
       release is printed, not checked, at the top level. ``doc/interface.rst`` (Output
       buffer) now gives it, and ``unit/mpdu`` checks it after every overflow stall. The
       last byte is not held to 768 cycles while the sink stalls.
   * - MPDU of four bytes
     - By the residue rule of ``doc/mpdu.rst``, a four-byte MPDU that is the FCS
       of no data (four zero bytes) leaves with ``fcs_ok`` set. No test plays one,
       and ``doc/interface.rst`` does not state the case.
   * - MPDU proof
     - The proofs of ``make formal`` run a four-word buffer, MPDUs under 16
       bytes and fewer than 63 MPDUs per PPDU. The checker's assertion that
       the beats of an MPDU leave in order sees the buffer's ports only, so a
       fault inside the read FIFO alone is caught by the proof and not in
       simulation.
   * - Demapper
     - The per-axis max-log is simplified. Against the exact max-log, outer
       bits of 64 and 256-QAM differ by up to 22 of 31 LSB on noise-free
       points. Its effect on sensitivity is part of the measured figures only.
   * - Mutants
     - M11 and M29 survive and are waived (``dv/mutants/waivers.txt``), M11
       because it is equivalent in use but not proven so, and M29 because it is
       equivalent by an argument on the rotation shift that no tool checked. M04 and M19 survive and are
       proven equivalent on their expressions, and M31 on a miter of the
       LDPC status registers. M38 is killed by ``unit/mpdu`` only because the
       simulator does not ignore a write past the end of a word, as the
       language requires (``doc/mutants.rst``).
   * - Mutant relocation
     - ``run_mutants.py --relocate`` moves a row whose text is not unique to
       the nearest line of the same text, and leaves a row in place when its
       old line still holds the same text after the code above it moved. Every
       relocation is therefore checked by reading the line.
   * - LDPC shortened positions and line timing
     - In every case of ``unit/ldpc`` no constant line follows a codeword's last LLR or
       repetition line, 2 MHz MCS 6 to 8 with a PSDU of 1 and 2 bytes included. The
       decoder starts in the cycle that writes the codeword's last line, which is the
       cycle of the beat with the last LLR. When that beat completes two lines, as at the
       end of a punctured parity range that starts a new block column, the two lines
       take consecutive cycles and the start comes one cycle after the beat
       (``random_10`` and the second codeword of ``random_04`` in the access-point
       build). ``doc/ldpc.rst`` does not say how a beat that completes two
       lines is written. At eight LLRs per cycle, faster than the demapper gives them at
       2 MHz MCS 0, the 22 constant lines of a 1-byte PSDU hold the last LLR line, and
       the decoder starts 14 cycles after the last beat (``short_mcs0_full_rate``). ``make
       latency`` plays 1- and 2-byte PSDUs at 2 MHz MCS 6 to 8 through the demapper, which
       gives at most 200 cycles, and does not play the full-rate case.
   * - LDPC unit bench
     - ``unit/ldpc`` sends BPSK LLRs with Gaussian noise, not the demapper's, and drives
       the same tag on ``unit.tag``, ``ctx.tag`` and the LLR beats. Its limits on
       ``idle`` after a flush (32 cycles) and after a PPDU (64 cycles) are its own. It
       prints the decoder's cycles per iteration but checks no throughput. It checks the
       decoder's start against the last LLR beat only in the ``short_`` cases, and prints
       the delay of every other case. It takes the bank of a PPDU's first codeword from
       the first line write, because ``doc/ldpc.rst`` does not say which bank a PPDU
       starts in. The repetition cases decode only 8 PPDUs per LLR gain with and
       without repetition in the RTL. None has bit errors with repetition, against 3
       at a gain of 8 and 2 at a gain of 31 without, in both builds. The generator
       counts 60 PPDUs per gain in the model alone (0 against 22 and 16). With the
       decoder rebuilt on line ports, ``python3 dv/run_tests.py --jobs 2 --only
       '^unit/ldpc$'`` took 65 s, of which 7 to 8 s were the simulation of both builds.
   * - LDPC decode time in the station build
     - The station decoder takes 40 to 48 cycles per iteration (``doc/ldpc.rst``).
       ``make latency`` measures 728 cycles at 4 MHz for a 1,944-bit codeword at rate
       1/2 that runs the default cap of 8 with a full check pass, and 742 cycles at
       2 MHz with the default cap of 11. The 2 MHz reset cap was lowered from 12,
       with which the same PPDU took 790 cycles at commit 16b647e against the
       limit of 768. A 2 MHz cap of 12 or more written to ``LDPC_CFG`` in the
       station build exceeds that latency again when the last codeword runs to the
       cap. The reset value is shared by both builds, so a 2 MHz codeword of the
       access-point build also runs one iteration less before it is delivered with
       failing checks, although that build took only 452 cycles at the cap of 11.
   * - LDPC check pass at the cap
     - A codeword that reaches its cap without the stop rule holding is read once
       more to decide ``parity_ok`` on its delivered hard decisions. The pass stops
       at the first layer with a failing row, so a codeword that fails costs a few
       cycles, but one whose hard decisions hold its checks costs up to one
       iteration's read groups more (24 cycles for 1,944 bits at rate 1/2 in the
       access-point build, 48 in the station build). ``make latency`` measures both
       kinds of pass at every width of both builds (``doc/results.rst``). The full
       pass at 2 MHz in the station build leaves 26 cycles of margin at the default
       cap of 11. No ``unit/ldpc_core`` limit applies to the pass. The PPDUs whose last codeword
       converges at the cap are found with the bit-exact decoder model on uniform
       LLR magnitudes, so a change in the demapper's LLR scale can make them converge
       earlier, and ``make latency`` then fails the file as not measured.
   * - Gain settling at the top level
     - ``gain_settle`` sees the loop only through the ADC codes and the gain indices, not its
       windows, so an STF whose half-period windows straddle the attack level is checked only if
       the loop lowered its index. An STF that the loop does not attack is printed, not checked,
       because ``doc/agc.rst`` gives it no settling rule. The station build plays chain 0 of the
       two-chain ``levels_`` cases.
   * - Receive-vector tolerances
     - The RSSI window holds only L/2 samples (8 at 2 MHz), and the power of such a window of the
       STF varies by several dB with its phase, so the RSSI tolerance is 2.5 dB at high SNR and
       9.1 dB at 8 dB SNR at 2 MHz (``levels_w2``). The SFO tolerance of a PPDU of few data
       symbols is hundreds of ppm (283 ppm for 13 symbols at 15 dB SNR), so only the long PPDU of
       each ``vector_`` case holds the SFO to 8 to 15 ppm. In ``vector_w2`` and ``sta_vector_w2`` the MCS 3 PPDU of
       4 data symbols reported -128.00 ppm, the end of the field's range, within its tolerance of
       495.5 ppm. The 150 Hz term of the CFO tolerance is the clean bound of the synchronizer's unit
       bench, not derived from its arithmetic. The tolerances were not narrowed from the receiver's
       readings.
   * - Gain-start tests
     - The case files hold antenna values in 1/16 LSB at gain index 64, so noise much below 0 dB
       at the antenna cannot be played, and the ``start_`` tests play 0, 25, 50, 75 and 100 dB of
       the -35 to 102 dB that ``doc/agc.rst`` (Start) brings into the listen band.
   * - Receiver stopped by ``CTRL.RX_EN``
     - ``stopped_cca`` starts to watch ``cca_busy`` 64 cycles after the computed end or after the
       write, whichever is later, because the specification gives no latency for the stop. A
       ``cca_busy`` that fell up to 64 cycles late would pass.
   * - Register writes and resets that meet an LDPC PPDU
     - The ``meet`` tests place their writes and resets from the ports, and no port shows
       the decoder's start or a codeword report. ``ldpc_count_clear_meet`` times its clears
       from reads of three reference plays and relies on the reports coming at the same
       edge of every play, which it checks. A clear one edge before the first read that
       shows a report left the report lost in all four runs, which matches the rule of
       ``doc/registers.rst`` if a read in the report's cycle returns the count before it.
       The specification does not say what such a read returns, so that outcome is printed,
       not checked. ``ldpc_reset_first_decode`` resets 56 and 64 cycles before the first
       beat of a reference play, an estimate of the decoder's start on the first codeword
       from the 20 cycles per iteration of ``doc/ldpc.rst``, two iterations and the drain to
       the stream. Offsets of 40 to 80 cycles in steps of 4 were run once outside CI and
       passed. Only ``sta_ldpc_cap_meet`` and ``sta_ldpc_reset_last_codeword`` run the
       station build. In the station's cap test one codeword of six takes a second
       iteration at the cap of 16, so only that codeword tells the two caps apart. The
       eight tests were run once in Verilator and once in the four-state simulator, with the
       same outcome in both.
   * - LDPC decoder core checks
     - The assertions of ``kd_ldpc_core_check`` run in simulation only, in
       ``unit/ldpc_core`` and ``unit/ldpc``. The handoff proof of ``make formal``
       takes the core's banks but not its decoder.
   * - CPU time of CI
     - ``.ci/run`` misses its aim of about 30 minutes and 120 CPU-minutes (7,200 s) on 8 cores.
       On commit ``f301891`` (the final RTL), from a fresh clone with an empty home folder on 8
       cores, it passed in 2,430 s (40.5 minutes) of wall time and 10,427 s (174 minutes) of CPU
       time, of which the coverage step, which runs every CI test, took 6,123 s
       (``doc/test_plan.rst``, Continuous integration). A run on 2 cores was not made, and is
       estimated at about 90 to 100 minutes, within the 120-minute limit but with little room. To come this far, the
       mutant step plays the killing run of each row first, the self-check step runs 35 of the
       87 entries, and 16 long top-level tests run in ``make test`` only (``doc/test_plan.rst``).
       Reaching the aim needs either fewer top-level tests in CI or a faster coverage build.
       On commit ``1703402`` (the rule at the ADC floor), on another machine with 8 slower cores,
       it passed in 4,918 s of wall time and 21,493 s of CPU time (coverage 12,736 s, mutants
       4,993 s), so on 2 cores of that speed it would take about three hours, past the limit.
   * - Drain limit and a PPDU overtaken in DRAIN
     - Every PPDU that enters its data is ended carrier lost 4,096 cycles after its data if it
       has no terminal event by then, also when the next PPDU has entered its data
       (``doc/ctl.rst``, Drain limit). The limit rests on ``make latency`` at the reset caps
       and on the decoder's cycles per iteration for the cap of 31. Of the drains at the cap of
       31 only 2 MHz ones were run (``ldpc_low_snr_w2``, ``sta_ldpc_low_snr_w2``), and none at
       4 or 1 MHz. The overtaken drain, the back end that goes quiet as the next PPDU enters and
       endless codeword reports are shown by ``unit/ctl`` only, because no top-level test can
       make a unit hang. The proof of the bound runs at a limit of 16 cycles.
   * - Bounds counted in samples
     - The 4,096-sample limit on the SIG report and the computed end are counted in samples, so
       a PPDU in PREAMBLE, DATA or SLEEP waits for as long as the chain-0 strobes stop. Only the
       drain limit is counted in cycles. Found by reasoning and not changed, because the
       interface specification gives both bounds in samples.

   * - Listen tests of the receiver start
     - ``start_weak_w2`` and the ``start_strong_`` tests do not fail on an RTL whose noise floor
       lets its first windows in unchecked (the RTL of ``47a0c61``), although the same cases were
       reported to end carrier lost there. Their bring-up has the noise on the air through the
       reset and the boot, and one chain's samples are played into both chains of the access
       point. Only the ``enable_mid_ppdu_`` tests show that floor fault.
   * - Tilted channels
     - Over the four-tap channels of the ``tp_tilt_`` tests, which leave the pilots below DC 10
       to 20 dB under those above it, the receiver needs up to about 3 dB more SNR than the
       model's floating-point receiver for BCC MCS 9 with fixed pilots at 8 MHz (``doc/test_plan.rst``).
       The sensitivity target's two-tap channel is not tilted that far, and the cause of the gap
       was not looked for.
   * - Tone tests across gain steps
     - The ``tone_decay_`` tests show a climb of the gain loop read as a rise only at 2 MHz;
       at 1, 4 and 8 MHz they also passed on the RTL before the rise check took the gain
       out. The tone cases are written only where the detector rule of ``doc/det.rst``, run
       on the antenna signal, reports nothing but the STFs, so they do not test rise margins
       of 1 and 2 dB at the tone levels where that rule itself reports the tone. The model's
       receiver detects at a lower threshold than ``DET_CFG`` and misses a 1 MHz PPDU in a
       4 MHz channel, so ``gen_listen.py --check`` accepts extra detections of the model that
       deliver nothing. The 1 MHz tone cases have no RSSI or CFO line, because the interface
       specification gives no tolerance there.
   * - Overlap tests
     - ``sta_overlap_w4`` and ``overlap_w8`` do not meet the detector's restart race of
       ``a_return_on_time`` on the RTL of ``47a0c61``, which depends on the cycle at which the
       detector is disabled. The ``det_noise_`` tests meet it, a few times in 8 ms at 2 MHz.
   * - Model carrier-loss floor
     - The model's receiver takes its floor from up to four symbols before each detection, not
       from an average over the listen as the interface specification does. In the
       ``enable_mid_ppdu_`` cases those symbols still hold the end of the PPDU during which the
       receiver started, so ``gen_listen.py --check`` decodes their second PPDU with the first
       taken out of the air. The expected result of these cases is the specification's.
   * - Model detection four STF periods after a PPDU
     - The model's detector asks for a rise over the symbol before the peak, which a PPDU four
       STF periods behind a stronger one does not give, so it misses the second PPDU of such
       pairs. ``gen_gaps.py --check`` therefore decodes every second PPDU of a case with the
       others taken out of the air, and ``gen_steps.py --check`` fails on ``step_bound_w2``,
       ``step_bound_w4`` and ``step_bound_w8``. The expected results of these cases are the
       specification's four-period rule.
   * - Empty data fields in the model
     - The model's receiver ends an aggregated 1 MHz MCS 10 PPDU of LENGTH 1 good with no MPDU,
       where the interface specification makes it unsupported. The ``empty_data_w1`` case gives
       the specification's reason, and ``gen_listen.py --check`` accepts either from the model.

Features not yet built or not shown
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - 1 MHz PPDUs in a wider channel
     - The receiver takes PPDUs of its configured width only. A 1 MHz PPDU on the primary 1
       MHz channel of a 2 MHz or wider channel is not received, because selecting and
       decimating it belongs to the digital front end. At 2 MHz such a PPDU ends unsupported
       by the width check (``top/w2_rx_w1_ppdu``).
   * - Closure of the 1 MHz channel
     - Built in every unit and shown by the 1 MHz top-level tests of both builds and the unit
       benches. Not run: ``make sensitivity``, ``make latency``, ``make false-detect`` and
       ``make listen-power`` at 1 MHz (and the 2, 4 and 8 MHz targets again on this RTL), mutant
       rows on the 1 MHz logic, cover points for the 1 MHz modes (no 1 MHz cover group exists, and
       S1G_1M PPDUs are kept out of the width and MCS group), and the layout of the blocks that
       changed for 1 MHz. ``unit/eq`` has no 1 MHz case with smoothing, and the 1 MHz cases carry
       no quality line, so ``rxv_snr`` and ``rxv_sfo`` are unchecked at 1 MHz at the top level.
   * - Traveling pilots at 1, 4 and 8 MHz
     - Built, and decoded between the model and the RTL, but with stand-in
       patterns in place of the standard's tables (see Boot tables above, and
       ``doc/format_1m.rst`` for 1 MHz).
   * - LDPC targets
     - Every target of ``doc/results.rst`` runs LDPC PPDUs and met its figure
       on the RTL of release 1.1. The LDPC latency files were run clean and with
       +50 kHz CFO, 25 ppm SFO and two taps with the gain loop, and clean at the
       manual gain. The throughput run was made at 40 dB only, where the decoder
       stops after one or two iterations, so it does not show throughput at the
       cap.
   * - LDPC proof stand-in
     - The handoff proofs read a pass-through stand-in for ``kd_clock_gate``,
       with every posterior held at zero, so the gated clocks of the bank lines
       take part in no proof. The gates run in every simulation.
   * - LDPC proof
     - The bank handoff of ``kd_ldpc`` is proven by ``make formal`` with the
       assembly, the decoder and the output replaced by environments that keep
       the rules of their ports, and with the decoder's job bounded at 4 cycles
       and a drain at 6 beats, and again with the real output on codewords of
       at most 100 information bits. The progress bounds at the real 4,096
       cycles and 51 beats are checked in simulation only (``doc/ldpc.rst``).
       The assembly and the decoder take part in no proof.
   * - LDPC cover points reached only by the unit bench
     - Both banks busy (``cg_ldpc_banks``) and LLR and repetition lines written from a
       line register (``cg_ldpc_writes``) are hit only by ``unit/ldpc``. In the CI run at
       ``1dd127e`` the iteration cap reached, the stop rule in the iteration at the cap and
       the check pass (``cg_ldpc_outcomes``) were also hit at the top level, by the
       ``ldpc_cap``, ``ldpc_low_snr`` and ``cap_meet`` tests. Both banks
       busy cannot happen at the top level at any cap, by the reasoning in the test
       plan's cover points, which was not checked by a top-level run. The
       cover module reads ``kd_ldpc_assemble`` (``bypass``, ``write_constant``,
       ``write_repeat``) and ``kd_ldpc_decode`` by name, so a rename there breaks its
       bind.
