Reference model
===============

The reference model is a Python package, ``kdmodel``, in ``dv/model``. It holds a
transmitter that turns a PPDU descriptor into complex baseband samples, a channel,
and a floating-point receiver that decodes samples back into MPDUs with the
algorithms the receiver is specified to use. The testbench reads the cases that
the model writes, and the unit benches compare against its decisions. It was
written from the specification and IEEE Std 802.11ah-2016 without reference to
the RTL.

You need Python 3.11 with NumPy, SciPy and scapy. CRC-32 checks use ``zlib`` from
the standard library, so they do not depend on the model's own CRC code.

Running it
----------

Run every command from the repository root.

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``python3 dv/model/gen_cases.py``
     - Writes every case into ``dv/tests/cases``. Give case names to write only those.
   * - ``python3 dv/model/test_model.py``
     - Runs the self-test (about a minute) and ends with ``N passed, N failed``.
   * - ``cd dv/model && python3 -m kdmodel.per --mcs 0 --snr 2 4 6``
     - Prints the packet error rate of the floating-point receiver on the
       sensitivity channel (100-byte PSDU, +/-50 kHz CFO, 25 ppm SFO, two taps).

The generator is deterministic. Every case has a fixed seed, and the self-test
regenerates all cases into a scratch folder and fails if any committed file
differs, so a change to the model that moves the cases shows up at once.

Package contents
----------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``phy``
     - Tone plans for 1, 2, 4 and 8 MHz, STF and LTF sequences, pilots, MCS table with
       MCS 10 and its repetition, interleaver and constellations
   * - ``coding``
     - Scrambler, BCC encoder, puncturing, Viterbi decoder, CRC-8 and FCS
   * - ``ldpc``
     - Reader for ``dv/tables/ldpc_matrices.txt``, the twelve LDPC codes with a
       systematic encoder and a sum-product decoder, the codeword layout of an
       LDPC PPDU (``codeword_params``), and the tone mapper
   * - ``ldpc_fixed``
     - Bit-exact model of ``kd_ldpc`` as ``doc/ldpc.rst`` specifies it: codeword
       assembly from the LLR stream, the layered normalized min-sum decoder with
       its stop rule and iteration count, and the output bit stream
   * - ``tables``
     - Reader for ``dv/tables/kd_tables.txt`` and SIG packing and parsing
   * - ``tx``
     - ``Ppdu`` descriptor and ``transmit``
   * - ``channel``
     - AWGN, multipath, CFO, a linear CFO drift, SFO by resampling, a tone
       interferer, the testbench gain model
   * - ``rx``
     - ``RxConfig`` and ``Receiver``
   * - ``quality``
     - The SNR and SFO that the receive vector must report for a PPDU, with their
       tolerances
   * - ``mac``
     - MPDUs built with scapy, S1G Beacon, A-MPDU packing and delimiter parsing
   * - ``cases``
     - Readers and writers of the ``.smp``, ``.cfg`` and ``.exp`` files
   * - ``per``
     - Packet error rate of the floating-point receiver

Transmitter
-----------

``tx.transmit(Ppdu(...))`` returns the samples at the Nyquist rate with unit
average power, the SIG bits, the symbol count and the start of every data
symbol. The descriptor covers S1G_SHORT and single-user S1G_LONG at 2, 4 and
8 MHz, MCS 0 to 9 where the pair is valid, S1G_1M at MCS 0 to 10 (see 1 MHz
channels below), short GI, traveling pilots, aggregation, smoothing, ID, uplink
indication and the scrambler seed. Setting
``corrupt_crc`` flips one CRC bit of the SIG so that you can build a SIG failure.
Entries of ``extra`` override SIG fields as sent (``{"CODING": 1}`` announces
LDPC while the data stays BCC-coded).

``ldpc=True`` codes the data field with LDPC (``doc/ldpc.rst``). The SIG then
carries coding 1, and the LDPC extra-symbol bit is set by the transmitter's rule
unless ``ldpc_extra`` forces it. The data field is SERVICE, PSDU and zero pad bits
up to N_pld = N_SYM_init N_DBPS, with N_SYM_init = ``tx.ldpc_symbols_for(width, mcs,
bytes)``, for both aggregation values. With aggregation the PSDU must fill
``tx.ldpc_psdu_capacity(width, mcs, n_sym_init)`` = floor((N_SYM_init N_DBPS - 8) / 8)
bytes, and LENGTH is N_SYM_init plus the extra symbol. The bits are
scrambled as for BCC, encoded, shortened, punctured and repeated as the layout says,
grouped into constellation points in order without the BCC interleaver, and point k
of a symbol goes to data tone t(k) = D_TM (k mod (N_SD / D_TM)) + floor(k D_TM / N_SD),
counted upward over the symbol's data tones, with D_TM 4, 6 and 9 at 2, 4 and 8 MHz.
``TxResult.ldpc_params`` holds the layout.

A width and MCS pair that does not exist (2 MHz MCS 9, the only one with one
spatial stream) is refused
unless ``allow_invalid`` is set. The SIG then announces the pair, the symbol
count uses N_DBPS rounded down, and the data symbols are those of the MCS one
lower, which has the same constellation. A PSDU that does not fit is cut.

The model follows these conventions, and the RTL must match them.

* The SERVICE field is 8 bits (N_service of the S1G PHY). For aggregation 0,
  N_sym = ceil((8 LENGTH + 14) / N_DBPS).
* For aggregation 0 the six tail bits follow the PSDU directly, and scrambled
  zero pad bits fill the last symbol. For aggregation 1 the PSDU fills
  floor((N_sym N_DBPS - 14) / 8) bytes, pad bits follow, and the tail ends the
  last symbol.
* SIG1, SIG2 and SIG-A1 are QBPSK, and SIG-A2 is BPSK. Pilots of the SIG are
  never rotated and carry p_0 and p_1 times (1, 1, 1, -1).
* SIG bits that no field of the layout table claims are sent as 1.
* Data symbol n carries pilots P_n p_(n+2), and traveling pilots carry 1.5 times
  that value on the positions of pattern n mod count from the table file.
* Pilot k of a traveling-pilot pattern is the k-th position in the table (pilots 2j and
  2j+1 in word j) and carries pilot value k, whatever the order of the positions. The
  data tones are the remaining used tones in ascending order. The transmitter and the
  receiver both follow this, so a table whose patterns are not ascending decodes when
  the same table is used on both sides.
* 4 and 8 MHz fields carry the per-subchannel phase rotation of the S1G PHY
  (j above DC at 4 MHz, -1 from subcarrier -64 up at 8 MHz), and the SIG is
  repeated on every 2 MHz subchannel.
* Every field is scaled by 1/sqrt(N_tone). No time-domain window is applied.

Receiver
--------

``rx.Receiver(RxConfig(...)).receive(samples)`` takes one chain as a 1-D array
or several chains as columns, and returns one ``RxPpdu`` per detection with the
reason, format, SIG fields, symbol count, computed end, CFO, STO and SNR estimates
and the delivered MPDUs. ``RxConfig.from_writes`` builds the configuration from
the writes of a ``.cfg`` file.

Detection runs a state machine over the delay-and-correlate metric at lag
T_u/4. It takes the first point where the normalized metric exceeds
``detect_threshold``, follows the correlation magnitude to its peak, and accepts
the peak only if the power has risen by ``rise_db`` over the interval one symbol
earlier. The D-STF of an S1G_LONG PPDU fails that rise test. After a PPDU the
search starts again at the computed end, or at once after a SIG failure.

CFO is estimated in two steps, at lag T_u/4 and then over T_s between the STF
symbols. The channel comes from both LTF1 symbols, and the STO from the phase of
the adjacent-tone product of that estimate. Every preamble window starts
T_cp/2 before the end of its guard interval. Data windows use their own
back-off, ``data_backoff`` (a fraction of T_cp, 0.25 by default), and the model
adds the matching phase slope to the channel estimate. Chains are combined by
maximal-ratio combining with the noise of each chain. That noise is the energy
of the difference between the two LTF1 symbols (D-LTF and SIG-B for S1G_LONG),
and each chain is weighted by the inverse of its noise relative to the quietest
chain, so one chain gives exactly the single-chain result.

A PPDU is cut short when two data symbols in a row have less power than the
noise floor plus ``carrier_margin_db``. The floor is the mean power over up to
four symbols of quiet before the detection. The model then delivers the bytes
that are at least 48 decoded bits ahead of the cut, flagged as truncated.

Pilot tracking fits an affine phase to the pilots of every data symbol after
removing q_n and sets q_(n+1) = q_n + r_(n+1). The fitted update is scaled by
``phase_gain`` and ``slope_gain``, both 1 by default. The common phase q_n[0]
of every symbol is kept in ``RxPpdu.common_phase``. LLRs are max-log values
weighted by the combined channel power and scaled by the noise power measured
on the pilot residuals over the whole PPDU.

``RxPpdu.snr_db`` is the mean combined channel power of the data tones over the
noise of a data tone. That noise comes from the same pilot residuals, corrected
for the two real degrees of freedom that the fit takes from the 2 N_p of each
symbol, and referred from the pilot to a data tone of unit power, because the
estimate noise enters a traveling pilot of 1.5 with 2.25 times its weight. The
estimate does not feed the decisions. The LLR scale above keeps its own
correction of N_p / (N_p - 2), which reads the noise about 1.8 dB high but only
scales every LLR alike.

An LDPC PPDU (SIG coding 1) is decoded when ``ldpc_enable`` is set (CTRL bit 5 in
``RxConfig.from_writes``) and the SIG gives a layout; otherwise it is unsupported and
the receiver sleeps to the end of N_SYM = N_SYM_init + extra symbols. The layout is
``ldpc.codeword_params`` of the SIG. The receiver undoes the tone mapping, takes the
max-log LLRs of each codeword, adds every repeated copy to the position it repeats,
gives shortened bits a large LLR for 0 and punctured bits 0, and runs
``ldpc_iterations`` (50) iterations of sum-product decoding with a stop when every check
holds. ``RxPpdu.ldpc_params`` and ``RxPpdu.ldpc_failed`` (codewords that did not
converge) report it. A PPDU cut before its end keeps the information bits of its
complete codewords.

``max_mcs`` is the highest MCS of the build (``BUILD_MAX_MCS``: 9 for ``ap``,
7 for ``sta``). A higher MCS of a valid pair is reported as unsupported, and
the search resumes at the computed end. MCS 10 at 1 MHz is taken in both builds.

Before the SIG the receiver checks that LTF1 has the configured width. It wipes the
LTF sequence off the channel estimate and takes the coherence of adjacent tones,
``abs(sum(h[k+1] conj(h[k]))) / sum(abs(h[k+1] h[k]))``. A PPDU of the configured width scores near 1
(0.95 or more at 5 dB SNR with two taps), a 2 MHz PPDU seen at 1 MHz and a 1 MHz PPDU
seen at 2 MHz score 0.1 to 0.5. Below ``WIDTH_CHECK_THRESHOLD`` (0.6) the PPDU ends
unsupported with no SIG and the search resumes at once. ``RxPpdu.width_score`` holds the
score. The threshold is the model's choice, not the specification's.

With the RA filter on, an A-MPDU is decided on one MPDU, because all its MPDUs carry the
same receiver address. If the first delimiter is valid, has EOF set and a nonzero length, its
MPDU decides as for an unaggregated PPDU, and a foreign address filters the PPDU with nothing
delivered. Otherwise the first MPDU of 10 bytes or more with a good FCS decides. Its bytes
leave before its FCS is known, so a foreign one is delivered, and the PPDU ends filtered with
nothing after it. The MPDUs before it stay delivered.

The settings of ``RxConfig`` that are not registers are listed below with
their defaults.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - ``detect_threshold``
     - 0.4
     - normalized correlation that starts a detection
   * - ``rise_db``
     - 3
     - power rise needed over the interval one symbol before the peak
   * - ``carrier_margin_db``
     - 2.0
     - margin over the noise floor for the carrier-loss test
   * - ``preamble_backoff``
     - 0.5
     - window back-off of every preamble symbol, in units of T_cp
   * - ``data_backoff``
     - 0.25
     - window back-off of every data symbol, in units of T_cp
   * - ``sig_pilot_phase``
     - true
     - removes the common phase of the SIG pilots before the SIG is decoded
   * - ``phase_gain``, ``slope_gain``
     - 1, 1
     - scale of the fitted pilot update r_(n+1)
   * - ``max_mcs``
     - 9
     - highest MCS of the build
   * - ``width_check``
     - true
     - ends a PPDU whose LTF1 does not fit the configured width

Viterbi decisions
-----------------

``coding.viterbi_decisions(llrs, rate, n_bits, terminated=True)`` returns the
maximum-likelihood bits for a punctured stream of 6-bit signed LLRs (-32 to 31).
A positive LLR favours a 0 bit. ``rate`` is one of (1, 2), (2, 3), (3, 4) and
(5, 6), and punctured positions are filled with zero before decoding. With
``terminated`` set, the traceback starts from state 0. Ties between equal path
metrics are broken by the lower predecessor index, so compare decoded bits, not
internal state.

LDPC decisions
--------------

``ldpc_fixed.decode(code, posteriors, cap)`` runs the decoder of ``doc/ldpc.rst``
on one assembled codeword and returns its hard decisions, the iteration count,
whether the stop rule held (``settled``) and ``parity_ok``, which is 1 when the
delivered hard decisions satisfy every parity check, also at the cap.
``ldpc_fixed.assemble`` adds each repeated bit once to the position it repeats and
rejects a layout that repeats more bits than the codeword sends. Unlike ``ldpc``'s floating-point decoder it follows the
RTL's arithmetic exactly (8-bit posteriors, check-node magnitudes limited to 63,
messages scaled by 3/4), so ``unit/ldpc`` and ``unit/ldpc_core`` compare against it
bit for bit. The self-test checks it against a row-by-row decoder written
separately from the same text.

Case files
----------

Samples are in units of 1/16 ADC LSB at gain index 64, and each PPDU sits at
-15 dBFS rms on each of I and Q (full scale 2048 LSB). A line holds I and Q of
one chain, or of chain 0 and then chain 1 in a two-chain case, at the width's
Nyquist rate. Cases without an SNR carry noise 50 dB below the PPDU between
PPDUs only. All cases write CHAN with their width, program ID_MATCH0 with ID 90,
downlink, and the MAC address 02:00:00:00:00:01, then write CTRL last.
``group_id`` also programs ID_MATCH1 with ID 341, downlink. ``snr_steps`` also writes
AGC_CFG with an energy-detect threshold of 50 dB, above the 44 dB of noise of its
10 dB steps, so that ``cca_busy`` can fall between its PPDUs. The ``ldpc_`` cases and
the ``random_ldpc_`` cases set CTRL bit 5 (LDPC enable), except ``ldpc_disabled``,
and write LDPC_CFG with an iteration cap of 16 at every width.

The expected results of the two-chain and 8 MHz cases hold for the
access-point build, those of ``mcs8_sta_unsupported`` for the station build
(its ``.exp`` header says so), and those of every other case for both builds.
The self-test decodes each case with the MCS limit of every build it holds for.

.. list-table::
   :header-rows: 1

   * - Case
     - Air
     - CTRL
     - Expected
   * - ``mcs0_clean``
     - S1G_SHORT MCS 0, one 100-byte MPDU to the own address
     - RX_EN
     - good, MPDU delivered
   * - ``mcs0_impaired``
     - As above, +50 kHz CFO, 25 ppm SFO, taps 0 dB and -10 dB at one sample, SNR 15 dB
     - RX_EN
     - good, MPDU delivered
   * - ``mcs0_cfo_neg``
     - As ``mcs0_clean`` with -50 kHz CFO
     - RX_EN
     - good, MPDU delivered
   * - ``back_to_back``
     - Three MCS 0 PPDUs 200 samples apart, the middle one to the broadcast address, SNR 30 dB
     - RX_EN, RA filter
     - three times good, three MPDUs
   * - ``carrier_lost``
     - The 100-byte PPDU cut after its fifth data symbol
     - RX_EN
     - carrier_lost, one MPDU with trunc 1 and fcs 0
   * - ``filtered_id``
     - SIG ID 171, SNR 30 dB
     - RX_EN, ID filter
     - filtered, nothing delivered
   * - ``filtered_ra``
     - A 40-byte MPDU to 02:00:00:00:00:77, SNR 30 dB
     - RX_EN, RA filter
     - filtered, nothing delivered
   * - ``short_frame_ra``
     - A 14-byte ACK to a foreign address at MCS 7, SNR 35 dB
     - RX_EN, RA filter
     - filtered, nothing delivered
   * - ``beacon``
     - An S1G Beacon from a foreign sender, SNR 30 dB
     - RX_EN, RA filter
     - good, beacon delivered
   * - ``ampdu``
     - Aggregation 1, MPDUs of 40, 60 and 50 bytes, EOF padding, SNR 30 dB
     - RX_EN, ID filter
     - good, three MPDUs with agg 1
   * - ``ampdu_resync``
     - As ``ampdu`` (40, 60 and 52 bytes) with a length bit of the second delimiter flipped
     - RX_EN, ID filter
     - good, subframe 0, then the third MPDU with resync 1
   * - ``long_dstf_sigfail``
     - S1G_LONG MCS 0 whose SIG-A CRC fails, SNR 30 dB
     - RX_EN
     - sig_crc, no second detection
   * - ``noise_after``
     - The 100-byte PPDU, then 20 ms of noise, SNR 20 dB throughout
     - RX_EN
     - good, no second detection
   * - ``mcs0_long``
     - S1G_LONG MCS 0, the 100-byte MPDU, SNR 30 dB
     - RX_EN
     - good, MPDU delivered
   * - ``mrc_equal``
     - MCS 4, 100 bytes, two chains at 20 dB SNR, second taps of -3 dB at one
       and two samples, +20 kHz CFO
     - RX_EN
     - good, MPDU delivered
   * - ``mrc_unequal``
     - 8 MHz MCS 9, 60 bytes, chain 0 at 35 dB and chain 1 at 15 dB, second taps
       of -15 dB, -15 kHz CFO
     - RX_EN
     - good, MPDU delivered, which needs weights that follow each chain's noise
   * - ``w4_mcs7``
     - 4 MHz MCS 7, 100 bytes, +20 kHz CFO, SNR 30 dB
     - RX_EN
     - good, MPDU delivered
   * - ``w8_mcs9_sgi``
     - 8 MHz MCS 9 short GI, 300 bytes, two chains at 35 dB with -15 dB second
       taps, +10 kHz CFO
     - RX_EN
     - good, MPDU delivered
   * - ``w2_mcs7_sgi``
     - MCS 7 short GI, 100 bytes, -25 kHz CFO, SNR 35 dB
     - RX_EN
     - good, MPDU delivered
   * - ``w4_mcs0_long``
     - 4 MHz S1G_LONG MCS 0, 100 bytes, +30 kHz CFO, SNR 25 dB
     - RX_EN
     - good, MPDU delivered
   * - ``tp_wrap``
     - A 511-symbol A-MPDU at MCS 0 (four 400-byte MPDUs) with traveling
       pilots, CFO drifting from +40 kHz to +40.3 kHz, 10 ppm SFO, SNR 25 dB
     - RX_EN, ID filter
     - good, four MPDUs with agg 1
   * - ``sgi_first_symbol``
     - MCS 5 short GI, 100 bytes, SNR 30 dB
     - RX_EN
     - good, MPDU delivered
   * - ``pilot_interferer``
     - MCS 2 with traveling pilots, 100 bytes, a tone at -20 dB on subcarrier
       -12 over the whole file, SNR 25 dB
     - RX_EN
     - good, MPDU delivered
   * - ``ampdu_only_delim_bad``
     - An A-MPDU of one 80-byte MPDU whose delimiter has a length bit flipped,
       SNR 30 dB
     - RX_EN, ID filter
     - good, nothing delivered
   * - ``ampdu_len_past_end``
     - An A-MPDU of a 40-byte MPDU, then a delimiter with a valid CRC and
       length 300 in front of a 60-byte MPDU and 7 zero bytes that end the PSDU,
       SNR 30 dB
     - RX_EN, ID filter
     - good, the first MPDU, then the second with trunc 1 and fcs 0
   * - ``group_id``
     - SIG ID 341, a 60-byte MPDU to the broadcast address, SNR 30 dB
     - RX_EN, ID filter
     - good, MPDU delivered
   * - ``mcs8_sta_unsupported``
     - MCS 8, 100 bytes, SNR 30 dB
     - RX_EN
     - unsupported in the station build, asleep to the computed end
   * - ``mcs9_2mhz_invalid``
     - MCS 9, which does not exist at 2 MHz, 100 bytes, SNR 30 dB
     - RX_EN
     - unsupported, back in listen at once
   * - ``ldpc_unsupported``
     - MCS 0, 100 bytes, SIG coding bit set (the data is BCC), SNR 30 dB
     - RX_EN
     - unsupported, asleep to the computed end
   * - ``ldpc_codes_w4``
     - Twelve LDPC PPDUs at 4 MHz, one per codeword length and rate, MCS 1 to 7,
       30 to 135 bytes, every third in S1G_LONG, every fourth from the second with
       short GI, +12 kHz CFO, SNR 30 dB
     - RX_EN, LDPC
     - good twelve times
   * - ``ldpc_codes_w2``
     - Seven LDPC PPDUs at 2 MHz, MCS 0, 3, 5, 6, 7, 7, 3 (648 1/2 twice, 1296
       2/3, 1944 3/4, 1296 5/6, 648 5/6, 1944 1/2), mixed formats and guard
       intervals, -8 kHz CFO, SNR 30 dB
     - RX_EN, LDPC
     - good seven times
   * - ``ldpc_w8_mcs9``
     - 8 MHz MCS 9 LDPC: a 14-byte ACK and 75- and 76-byte MPDUs, each padded
       to one symbol and one 1944 codeword (60 shortened, 12 punctured), SNR
       35 dB (access point)
     - RX_EN, LDPC
     - good three times
   * - ``ldpc_two_codewords``
     - 8 MHz: a 300-byte MPDU at MCS 9 (two codewords of 1560 information
       bits), an S1G_LONG A-MPDU of two 100-byte MPDUs at MCS 2 (two 1296
       codewords of 877 and 878), and a 306-byte MPDU at MCS 2 (two 1944
       codewords of 1228 and 1229), SNR 35 dB (access point)
     - RX_EN, LDPC
     - good three times
   * - ``ldpc_ampdu``
     - 2 MHz S1G_LONG MCS 4 short GI LDPC A-MPDU of three MPDUs, SNR 30 dB
     - RX_EN, ID filter, LDPC
     - good, three MPDUs
   * - ``ldpc_ampdu_resync``
     - 4 MHz MCS 3 LDPC A-MPDU with the second delimiter's length corrupted
     - RX_EN, ID filter, LDPC
     - good, the first MPDU, then the third with resync 1
   * - ``ldpc_extra_symbol``
     - 2 MHz MCS 7 LDPC A-MPDU of 3 + 1 symbols (LENGTH 4), then a 37-byte MPDU
       at MCS 4 in S1G_LONG with short GI, both with the extra symbol
     - RX_EN, LDPC
     - good twice
   * - ``ldpc_filtered_ra``
     - 2 MHz MCS 2 LDPC: a 40-byte MPDU to a foreign address, then one to the own
     - RX_EN, RA filter, LDPC
     - filtered, then good
   * - ``ldpc_disabled``
     - A 2 MHz MCS 1 LDPC PPDU of 60 bytes, then a 40-byte BCC PPDU 200 samples
       later
     - RX_EN
     - unsupported, asleep to the computed end, then good
   * - ``ldpc_bcc_mix``
     - 2 MHz BCC MCS 3, LDPC MCS 3, LDPC MCS 5 in S1G_LONG, BCC MCS 5, 50 bytes
       each, 200 samples apart
     - RX_EN, LDPC
     - good four times
   * - ``ldpc_carrier_lost``
     - 2 MHz MCS 3 LDPC, 200 bytes in two codewords, cut after 13 of 17 data
       symbols in the second codeword, low noise
     - RX_EN, LDPC
     - carrier_lost, one MPDU with trunc 1 (the whole PSDU, whose information
       bits were all sent before the cut)
   * - ``ldpc_w8_ampdu``
     - 8 MHz MCS 9 LDPC A-MPDU of three 400-byte MPDUs, seven codewords, SNR
       35 dB (access point)
     - RX_EN, ID filter, LDPC
     - good, three MPDUs
   * - ``ldpc_w4_ampdu``
     - 4 MHz MCS 7 LDPC A-MPDU of three 400-byte MPDUs, six codewords, SNR 32 dB
     - RX_EN, ID filter, LDPC
     - good, three MPDUs
   * - ``ldpc_w4_ampdu_noisy``
     - The same A-MPDU at 27 dB SNR, where a codeword can need a second iteration
     - RX_EN, ID filter, LDPC
     - good, three MPDUs
   * - ``ldpc_w2_mcs7_1byte``
     - 2 MHz LDPC: a 1-byte PSDU at MCS 7 (one symbol and the extra one, a 648
       codeword with 280 shortened and 256 repeated bits), a 2-byte PSDU at
       MCS 6, then a 40-byte MPDU at MCS 7, SNR 30 dB
     - RX_EN, LDPC
     - good three times, the first two with one MPDU of bad FCS
   * - ``ldpc_npld_w2``, ``ldpc_npld_w4``, ``ldpc_npld_w8``
     - Three unaggregated LDPC PPDUs at each width whose padding to
       N_SYM_init N_DBPS changes the extra symbol, the codeword length or the
       codeword count against N_pld = 8 LENGTH + 8 (the summary line of each
       case lists them), SNR 32 dB (``ldpc_npld_w8`` access point)
     - RX_EN, LDPC
     - good three times
   * - ``ldpc_w8_repeat``
     - 8 MHz LDPC: 40- and 145-byte MPDUs at MCS 7 (one symbol and the extra
       one, 1314 repeated bits over 1494 sent), and a 60-byte MPDU at MCS 9
       whose SIG sets the extra bit (1860 over 1884), SNR 35 dB (access point)
     - RX_EN, LDPC
     - good three times
   * - ``ldpc_w4_repeat``
     - 4 MHz LDPC: 40- and 60-byte MPDUs at MCS 5 and 7 in one symbol, the SIG
       setting the extra bit, so that each 648 codeword is repeated whole
       once, SNR 32 dB
     - RX_EN, LDPC
     - good twice
   * - ``ldpc_cap1_w2``, ``ldpc_cap0_w4``, ``ldpc_cap4_w8``
     - Three unaggregated LDPC PPDUs at MCS 5 of 100, 200 and 300 bytes at 2, 4 or 8 MHz,
       SNR 18, 18 and 15 dB. ``LDPC_CFG`` holds caps of 1, 5 and 9, of 5, 0 and 9, and of 1,
       0 and 4 at 2, 4 and 8 MHz, so the cap of the case's own width is 1, 0 (counted as 1)
       and 4 (``ldpc_cap4_w8`` access point)
     - RX_EN, LDPC
     - good three times, and codewords that fail their parity checks
   * - ``ldpc_low_snr_w2``
     - The same three PPDUs at 2 MHz and SNR 12 dB, with a cap of 31 at 2 MHz and an
       energy-detect threshold of 50 dB, above the 42 dB of its noise
     - RX_EN, LDPC
     - good three times, every codeword failed
   * - ``ldpc_last_beat_w4``
     - 4 MHz LDPC: PSDUs of 3 and 45 bytes at MCS 7, and of 134 (MCS 7), 107
       (MCS 5) and 80 bytes (MCS 3) that fill their symbols with no pad bits.
       Then three A-MPDUs whose last MPDU ends with the PSDU on a partial word
       of 3, 2 and 1 bytes: MPDUs of 1, 2, 3 and 4 bytes, an ACK, 49, 50, 51
       and 247 bytes at MCS 7, of 48, 45 and 134 bytes at MCS 4, and of 46, 53
       and 45 bytes at MCS 5. -6 kHz CFO, SNR 32 dB
     - RX_EN, LDPC
     - good eight times, the MPDUs of 1 to 4 bytes with a bad FCS
   * - ``ldpc_stall_w8``, ``ldpc_stall_w4``
     - An LDPC A-MPDU at 8 MHz MCS 9 (22 symbols) or 4 MHz MCS 7 (62 symbols)
       of nine MPDUs (an ACK, 997, 31, 998, 1, 999, 34, 1,000 and 4 bytes)
       that take exactly 1,023 words of the output buffer, then a 203-byte
       MPDU 200 us later, +4 kHz CFO, SNR 34 dB (``ldpc_stall_w8`` access point)
     - RX_EN, LDPC
     - good twice, the MPDUs of 1 and 4 bytes with a bad FCS
   * - ``back_to_back_short``
     - A 60-byte MPDU at MCS 3, 80 samples (40 us) of noise, a 40-byte MPDU at
       MCS 0, SNR 30 dB
     - RX_EN
     - twice good, two MPDUs
   * - ``sweep_w2``, ``sweep_w4``
     - MCS 0 to 7 at 2 or 4 MHz, each in S1G_SHORT and S1G_LONG with normal and
       short GI, two symbols apart, +10 kHz CFO, SNR 35 dB. ``sweep_w4`` ends with
       an A-MPDU of three MPDUs at MCS 5.
     - RX_EN
     - good, one MPDU each (32 PPDUs, and the A-MPDU)
   * - ``sweep_w2_mcs8``, ``sweep_w4_mcs8_9``
     - The same for 2 MHz MCS 8 and for 4 MHz MCS 8 and 9
     - RX_EN
     - good, one MPDU each
   * - ``sweep_w8_mcs0_4``, ``sweep_w8_mcs5_9``
     - The same for 8 MHz MCS 0 to 4 and MCS 5 to 9. ``sweep_w8_mcs5_9`` ends
       with an A-MPDU of three MPDUs at MCS 5.
     - RX_EN
     - good, one MPDU each, and three from the A-MPDU
   * - ``snr_steps``
     - MCS 0, 100 bytes, at 10, 20, 30 and 40 dB SNR, each with fixed and then
       traveling pilots, each PPDU in 300 samples of its own noise, +20 kHz CFO
     - RX_EN
     - good eight times, with the SNR of each PPDU
   * - ``quality_tag``
     - A 150-byte MPDU at MCS 7 cut after its first data symbol, then a 100-byte
       MPDU at MCS 0 one symbol after the first one's computed end, -20 kHz CFO,
       25 ppm SFO, SNR 30 dB
     - RX_EN
     - carrier_lost with SNR and SFO of zero, then good with its own SNR and SFO
   * - ``latency_w8_mcs9_sgi``
     - 8 MHz MCS 9 short GI, two 388-byte MPDUs (the last byte ends 2 bits before
       the tail), two chains with their own -10 dB second tap, 25 ppm SFO, +50 kHz
       and then -50 kHz CFO, SNR 35 dB
     - RX_EN
     - good twice
   * - ``agc_sens_mcs4_ppdu106``, ``agc_sens_mcs7_ppdu33``
     - PPDUs 105 and 106 of the 2 MHz MCS 4 stimulus of ``make sensitivity``, and
       PPDUs 31 to 33 of its MCS 7 stimulus, cut out of that stimulus with the
       noise around them
     - RX_EN
     - good two and three times
   * - ``noise_rise_carrier_lost``, ``noise_rise_carrier_lost_w4``,
       ``noise_rise_carrier_lost_w8``
     - MCS 0 at 2, 4 and 8 MHz (100, 100 and 300 bytes) cut after 16, 8 and 10 of its 32, 16
       and 21 data symbols. Noise 30 dB under the PPDU for 1 ms, then 20 dB under it from
       12.5 ms before the PPDU to the end. Energy detect at 43 dB, 8 dB over the risen noise.
     - RX_EN
     - carrier_lost, one MPDU with trunc 1 and fcs 0
   * - ``cca_end_sens_mcs0_ppdu149``
     - PPDU 149 of the 2 MHz MCS 0 stimulus of ``make sensitivity``, cut out as above, with
       energy detect at 127 dB, above the PPDU
     - RX_EN
     - good
   * - ``reset_sens_mcs0_ppdu0``
     - PPDU 0 of the two-chain 2 MHz MCS 0 BCC stimulus of ``make sensitivity``, at 4.02 dB
       on each chain, from the first sample of the stimulus (the STF starts at line 940),
       with energy detect at 127 dB. Access-point build only.
     - RX_EN
     - good
   * - ``snr_steps_sig_smoothing``
     - MCS 0, 100 bytes, traveling pilots and the SIG smoothing bit set, at 10, 20, 30 and
       40 dB SNR, each PPDU in 300 samples of its own noise, +20 kHz CFO
     - RX_EN (SMOOTHING clear)
     - good four times, with the SNR of each PPDU
   * - ``unsupported_sig``
     - MCS 0, 40 bytes, 30 dB SNR, with SIGs that announce STBC over two streams, two streams
       (LENGTH 80), MU in S1G_LONG, and 4 MHz on the 2 MHz channel (LENGTH 87), then a good
       60-byte PPDU. Energy detect at 127 dB.
     - RX_EN
     - unsupported four times, each with the end that its SIG gives, then good
   * - ``reserved_sig``
     - MCS 0, 40 bytes, 30 dB SNR, with SIGs that announce MCS 11, STBC with one stream and the
       NDP indication, then a good 60-byte PPDU
     - RX_EN
     - unsupported three times with their air ends, then good
   * - ``uplink_id``
     - MCS 2, 60 bytes, 30 dB SNR: ID 90 downlink, ID 90 uplink, ID 341 uplink, ID 341
       downlink. ID_MATCH1 holds ID 341 with the uplink bit set.
     - RX_EN, ID filter
     - good, filtered, good, filtered
   * - ``smoothing_mix``
     - 100-byte MPDUs behind a -10 dB tap at one sample, 30 dB SNR: MCS 7 with and without
       the SIG smoothing bit, S1G_LONG MCS 5, MCS 2 with traveling pilots and MCS 7 with short
       GI, the last three with the bit
     - RX_EN, SMOOTHING
     - good five times
   * - ``smoothing_selective``
     - MCS 7, 100 bytes, with and without the SIG smoothing bit, behind a -3 dB tap at 8
       samples, 35 dB SNR, energy detect at 127 dB because the echo outlasts the PPDU by 8
       samples
     - RX_EN (SMOOTHING clear)
     - good twice
   * - ``smoothing_selective_bit_clear``
     - The same channel, one MCS 7 PPDU without the bit
     - RX_EN, SMOOTHING
     - good
   * - ``config_meet``
     - MCS 7, 30 dB SNR: a 14-byte ACK with a foreign ID and receiver address, whose address
       is decoded after its computed end, then 60-byte MPDUs with a foreign ID, a foreign
       address, and the own ones
     - RX_EN
     - good four times

In the ``.exp`` files, ``start`` and ``end`` count sample lines from 0 and skip
comment lines. ``end`` is the first line after the PPDU as its SIG defines it.
The subframe index counts the MPDUs the receiver has found in the PPDU, so an
MPDU found by the signature scan takes the next index, not its position in the
A-MPDU. A ``trunc 1`` MPDU lists every byte the air carried before the cut, and
the receiver is correct if it delivers any prefix of them. For a pair that does
not exist, ``nsym`` and ``end`` are those of the transmitter, which the receiver
cannot know.

A ``ppdu`` line ends with ``smooth 1`` when the SIG smoothing bit of the PPDU is set, and the
SIG fields of the line are those sent, where ``extra`` overrides them. The PPDUs of
``unsupported_sig`` give as ``end`` the end that the SIG parser guide (``doc/sig.rst``, PPDU end)
derives from the SIG as sent, which the generator computes on its own: N_LTF from N_STS, the
N_DBPS of the SIG's width for N_STS streams or N_STS / 2 with STBC, an even symbol count with
STBC, and no data symbol for an NDP. The model's receiver counts these PPDUs as one stream of
the configured width, so it ends the two-stream PPDU 13 symbols later than the SIG does, and the
case leaves it 1,200 samples of noise. The reserved values and the NDP of ``reserved_sig`` give
their air end, because their SIG gives no end after the SIG itself.

The ``.exp`` file of a case that enables LDPC or sends an LDPC PPDU gives an ``ldpc`` line
in every PPDU, ``ldpc codewords <min> <max> failed <min> <max> cap <cap>``. It holds the
codewords that the receiver decodes of the PPDU, how many of them may fail their parity
checks, and the iteration cap of the PPDU's width, where a cap field of 0 is written as 1. A
PPDU that is received whole decodes the N_CW of its layout. A PPDU that is not decoded
(unsupported, SIG CRC, filtered by ID, BCC) decodes none. A PPDU filtered by receiver address
decodes 1 to N_CW, because the address lies in codeword 0, and a PPDU cut by carrier loss 0 to
N_CW. Other cases have no ``ldpc`` line, and the testbench then skips its counter check.

The PPDUs of the ``ldpc_cap`` and ``ldpc_low_snr`` cases may fail codewords, so their
``ldpc`` lines allow failures up to N_CW. The fewest failures come from the model. The
generator decodes the case with the floating-point receiver, turns its LLRs into those of the
demapper (twice the max-log LLR, positive for bit 1, saturated to 31) at scales of 0.5, 1 and
2, runs ``ldpc_fixed`` at the case's cap on each, and writes the fewest failed codewords of
the three. ``ldpc_cap1_w2``, ``ldpc_cap0_w4`` and ``ldpc_low_snr_w2`` fail every codeword
that way, and ``ldpc_cap4_w8`` at least 4 of its 6. The floating-point receiver itself
decodes every MPDU of the ``ldpc_cap`` cases and none of ``ldpc_low_snr_w2``, and the
self-test accepts an MPDU of such a PPDU with other bytes of the same length when its FCS
is bad.

A ``quality`` line after the MPDUs of a PPDU gives the ``rxv_snr`` in dB and
``rxv_sfo`` in ppm that the receiver must report, each with its tolerance. Only
``snr_steps``, ``snr_steps_sig_smoothing`` and ``quality_tag`` carry it. The expected SNR is the mean over the
data tones of the per-tone SNR of the channel after equalization. It is the SNR of
the file scaled by N_fft / N_used (the noise fills every bin, the PPDU only the
used tones), times the power gain of the channel on the tone, divided by 1.5
because the two averaged LTF symbols add half the noise again to every equalized
tone. The expected SFO is the SFO of the channel, or zero for a PPDU with one data
symbol. A PPDU that is cut before its end expects zero for both with no
tolerance, as the interface specification gives for a PPDU that ends before it is
measured.

The interface specification gives no tolerance for ``rxv_snr`` or ``rxv_sfo``, so
the model takes the limits of the equalizer guide, which are four standard
deviations of each estimator plus a fixed margin. For the SNR that is
4 x 10 log10(1 + sqrt(1 / (2 N_sym (N_p - 2)) + 1 / N_used)) + 0.5 dB, which is
3.1 dB for the 32 data symbols of a 100-byte MPDU at 2 MHz MCS 0. For the SFO it is
four times the standard deviation of the slope difference between the first and the
last data symbol, from the pilot phase noise at the expected SNR (traveling pilots at
1.5 times the amplitude) and the spread of the pilot positions, plus 2 ppm.
The self-test compares the expected SNR of every measured PPDU with the
floating-point receiver's estimate on the samples of the case, within the same
tolerance.

``snr_steps_sig_smoothing`` takes its SNR tolerance from the rule of the interface
specification instead (``quality.interface_expected``). The estimate is smoothed only when
both ``CTRL.SMOOTHING`` and the SIG bit are set, so the estimate error s is 1/2 in this case
and would be 3/16 with both set. D is the data symbol count times one less than the pilot count, T the
distinct traveling-pilot tones of the PPDU's symbols and U the used tones. For the 32 data
symbols of a 100-byte MPDU at 2 MHz MCS 0 with traveling pilots, that gives 4.2 dB. The
expected value is the same as under the model's rule. The SFO keeps the model's rule.

Level cases
~~~~~~~~~~~

``dv/model/gen_levels.py`` writes the cases that the tests play with the gain loop on at levels
other than -15 dBFS. Their samples are antenna values in 1/16 LSB at gain index 64 over noise of a
given level on every chain, so most of them clip at the manual gain, and ``make cases`` runs it
after ``gen_cases.py``. ``gen_levels.py --check`` regenerates them into a scratch folder, compares
them with the committed files and decodes them with the floating-point receiver (the model's
self-test runs it as ``test_level_cases``). The access-point cases give two chains, and the
station build plays chain 0 of them.

.. list-table::
   :header-rows: 1

   * - Case
     - Air
     - Expected
   * - ``levels_w2``, ``levels_w4``, ``levels_w8``
     - MCS 0 PPDUs of 32 bytes at 8, 16, 30, 45, 60 and 75 dB over noise of 20 dB at the
       antenna, 800 samples apart, chain 1 6 dB below chain 0, CFO from -45 to +45 kHz
       (``levels_w8`` access point)
     - good six times, RSSI and CFO of each
   * - ``vector_w2``, ``vector_w4``, ``vector_w8``
     - Four PPDUs over noise of 14 dB: 40 bytes at 40 dB SNR and +10 kHz, 40 bytes at 15 dB,
       -45 kHz, 25 ppm and a second tap at -10 dB, 100, 150 or 250 bytes at 30 dB, +30 kHz,
       25 ppm and a tap at -6 dB (traveling pilots at 2 MHz), 40 bytes at MCS 3, 22 dB and
       -20 kHz (``vector_w8`` access point)
     - good four times, RSSI, CFO, SNR and SFO of each
   * - ``start_w2``, ``start_w4``, ``start_w8``
     - One MCS 0 PPDU of 32 bytes at 10 dB SNR whose STF starts 1,000, 2,000 or 4,000
       samples after the first sample, over noise of 60 dB, to be played at other levels, with
       energy detect at 127 dB, above every level
     - good

A ``vector`` line after the MPDUs of a PPDU gives the ``rxv_rssi`` in dB and the ``rxv_cfo`` in
Hz that the receiver must report, each with its tolerance, by the rules of the interface
specification (``kdmodel/vector.py``). The RSSI is the mean power of STF periods 5 to 10 plus the
noise on the stronger chain, and its tolerance is found on the noise-free signal of the case.
The CFO is the applied offset. The check decodes each PPDU with the floating-point receiver and
requires its CFO estimate within the same tolerance, and its SNR within the tolerance of the
``quality`` line, which the ``vector_`` cases give by the interface rule.

The ``noise_rise_`` cases raise the noise at the end of their first millisecond by adding
independent noise of the difference in power from that sample on. The floating-point
receiver takes its floor from the quiet before each detection, so it expects the carrier
loss whatever the noise did before.

``cca_end_sens_mcs0_ppdu149`` is cut from the same stimulus as the ``agc_sens_`` cases. Its
energy-detect threshold of 127 dB keeps energy detect idle, so that ``cca_busy`` shows the
receiver's computed end. PPDU 149 was chosen because its ``cca_busy`` fell earliest, 77 cycles
before its true end on both builds, in a ``make sensitivity`` run of the 2 MHz MCS 0 point
(``TARGET_ARGS="--points 2mhz_mcs0"``) on an RTL that counted the end from the detector's
STF end.

The cases of ``make sensitivity`` are cut out of the stimulus that
``dv/targets/sensitivity.py`` draws, with its seed, its channel and the SNR of its
last run, which is the floating-point 10 % point plus 1 dB (16.18 dB at MCS 4 and
22.82 dB at MCS 7). The generator keeps the two 10 % points to full precision and
runs that script's own stimulus function, so the samples are exactly those of the
run. Each cut starts four symbols of noise before the padding of its first PPDU and
ends at the end of the stimulus. ``reset_sens_mcs0_ppdu0`` is drawn from the
two-chain stimulus of the access-point run instead, at its own 10 % point plus 1 dB
(4.02 dB on each chain), and starts at the first sample of the stimulus, so that its
STF comes as long after reset as in that run.

The ``random_ldpc_`` cases of ``dv/model/gen_random.py`` draw like the ``random_``
cases and code each valid PPDU with LDPC with probability one half, from their own
seeds, so the BCC sets keep their draws.

The self-test checks the LDPC code on its own: every encoded word of the twelve codes
satisfies H c = 0 (``test_ldpc_encoder``), the codeword layout matches worked examples,
including the 14-, 75-, 76- and 400-byte PSDUs at 8 MHz MCS 9 of ``doc/ldpc.rst`` and the
two examples of the public S1G implementation named there, and adds up for every width,
MCS and a spread of lengths (``test_ldpc_codeword_params``), and clean LDPC PPDUs of every
width, both formats, short GI, aggregation, the extra symbol and repetition go
through the transmitter and the floating-point receiver (``test_ldpc_loopback``).

The self-test also checks that the cases test what they are named for. A receiver
whose 8 MHz tone mapping distance is 1 fails a 400-byte LDPC PPDU at 8 MHz MCS 9. A copy
of the receiver that combines chains as if their noise were equal fails
``mrc_unequal``, a copy that gives the first data symbol the short guard fails
``sgi_first_symbol``, ``w2_mcs7_sgi`` and ``w8_mcs9_sgi``, and the common pilot
phase of ``tp_wrap`` must move by more than one turn.

Decode path cases
~~~~~~~~~~~~~~~~~

``dv/model/gen_decode.py`` writes cases of antenna levels, as ``gen_levels.py`` does, for the
traveling-pilot order, smoothing at 8 MHz, a width change while listening and an access-point
chain that gives zeros. ``make cases`` runs it last. It also writes two table files of its own
from the traveling-pilot patterns of ``dv/tables/kd_tables.txt``, which the tests boot after
the shipped file with ``+pilot_tables``:

* ``kd_tables_tp_descending.txt`` lists every pattern from the highest tone down.
* ``kd_tables_tp_wrapped.txt`` rotates the pilots of each half of the band of pattern m by
  m mod (pilots per half), so each pilot keeps its half and a pattern is ascending only when
  the rotation is 0. At 1 MHz, with one pilot per half, it equals the shipped patterns.

The cases of those tables are transmitted with the same table, so pilot k carries pilot value
k. ``gen_decode.py --check`` regenerates the tables and the cases into a scratch folder and
compares them with the committed files. It loops a PPDU at every width through the model with
each reordered table, which must decode, and with the shipped table at the receiver, which must
not where the patterns differ. It then decodes every case with the floating-point receiver in
each build it holds for. For the cases with a dead or noise-only chain 1, chain 0 alone must
also decode, with the noise as given and 3 dB higher.

.. list-table::
   :header-rows: 1

   * - Case
     - Air
     - Expected
   * - ``tp_wrapped_w4``, ``tp_descending_w2``
     - 511-byte MPDUs with traveling pilots at MCS 3 and 7, 50 dB over noise of 20 dB, patterns
       wrapped at 4 MHz and descending at 2 MHz
     - good twice
   * - ``tp_descending_w4``, ``tp_wrapped_w4_more``, ``tp_wrapped_w2``, ``tp_descending_w8``,
       ``tp_wrapped_w8``, ``tp_descending_w1``
     - As above at MCS 3 to 7, 4 to 6, 3, 5 and 7, 3 and 7 (8 MHz access point), 3 and 7
       (1 MHz, S1G_1M)
     - good for every PPDU
   * - ``smooth_rotation_w8``
     - 300-byte MPDUs with the SIG smoothing bit, fixed pilots at MCS 7 to 9 and traveling pilots
       at MCS 2 to 4, 56 dB over noise of 10 dB, flat channel, ``CTRL.SMOOTHING`` set (access
       point)
     - good six times
   * - ``smooth_rotation_w8_more``
     - The same six PPDUs three times over, with other noise
     - good 18 times
   * - ``chan_first_w1``, ``chan_first_w2``
     - A 20-byte RTS at MCS 1, 50 dB over noise of 15 dB, with 300 us of noise after it
     - good
   * - ``chan_next_w4``, ``chan_next_w8``
     - A 60-byte MPDU at MCS 1, 50 dB over noise of 15 dB, whose STF starts 400 us after the
       first sample (``chan_next_w8`` access point)
     - good
   * - ``dead_chain_w2``, ``dead_chain_w4``, ``dead_chain_w8``
     - Three 100-byte MPDUs at MCS 1, 25, 30 and 38 dB on chain 0 over noise of 15 dB, chain 1
       at 0 in every sample, the first after 1 ms of noise (access point, gain loop on)
     - good three times
   * - ``noise_chain_w2``, ``noise_chain_w4``, ``noise_chain_w8``
     - The same chain 0, chain 1 with noise of 15 dB alone
     - good three times

The floating-point receiver decodes the ``dead_chain_`` cases with both chains as it does with
chain 0 alone. A chain of zeros has a noise energy of 0, which the receiver replaces by 1, and a
channel estimate of 0, so it adds nothing to the combined tones.

1 MHz channels
--------------

``Ppdu(width=1, fmt="1m")`` builds an S1G_1M PPDU at MCS 0 to 10 with either code, as
``doc/format_1m.rst`` gives it: a four-symbol STF (3 dB up at MCS 10), LTF1 with its double
guard and four long training symbols, six SIG symbols at MCS 10, and the data with short GI
from the second data symbol. ``phy.repetition`` gives the copies of each coded bit (2 at MCS
10), and ``phy.mcs_params`` gives N_CBPS before the repetition, so that the LDPC layout takes
12 coded and 6 data bits per symbol at MCS 10. ``RxConfig.from_writes`` reads the 1 MHz
``CHAN`` value (4), and ``phy.TABLE_INDEX`` gives the per-width table index (3 at 1 MHz).

The 1 MHz receiver detects with a span of the whole STF less one lag, because the STF lasts
four symbols. It estimates the timing from LTF1A and LTF1B, reads the phase slope as an
offset from N/4 late to 3N/4 early, places LTF1C and LTF1D with it, rotates the A/B
estimate to match and averages the four. The chain noise comes from the spread of the four.
With two pilots, each data symbol takes the common phase in full, and the phase slope moves
by ``SLOPE_LOOP_GAIN`` (1/8) of the two-pilot slope. The LLR noise weighs the pilot residuals
of that reduced fit with the LTF1 noise, counted as eight pilot samples.

The 1 MHz cases are written by ``cases_1mhz`` in ``dv/model/gen_cases.py`` and the random
ones by ``case_set_1mhz`` in ``dv/model/gen_random.py``. Two fields of ``Item`` serve them:
``lead`` draws the STF out that many samples earlier (the STF repeats every 8 samples), and
``rate`` resamples a PPDU of the other width to the receiver's rate with a polyphase filter.
A PPDU that the width check ends is written with reason ``unsupported``, ``nsym 0``, the
receiver's format and width, and an end one symbol after LTF1 as the receiver counts it
(360 samples after the start at 1 MHz, 400 at 2 MHz). The testbench expects no
``rxv_sig_valid`` from it.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
     - Expected
   * - ``w1_sweep``
     - 40-byte MPDUs at MCS 0 to 7 and 10, each with normal and then short GI, +10 kHz CFO,
       SNR 35 dB
     - good 18 times
   * - ``w1_sweep_mcs8_9``
     - 60-byte MPDUs at MCS 8 and 9, normal and short GI, -8 kHz CFO, SNR 38 dB (access point)
     - good 4 times
   * - ``w1_ldpc_sweep``, ``w1_ldpc_mcs8_9``
     - LDPC, 60-byte MPDUs at MCS 0 to 7 and 10, and 80-byte ones at MCS 8 and 9 (access
       point), short GI on every second, SNR 35 and 38 dB
     - good 9 and 2 times
   * - ``w1_ampdu_tp``
     - A-MPDUs with traveling pilots: three MPDUs at MCS 2 with the smoothing bit, two at MCS
       10 with short GI, two LDPC ones at MCS 4, then a 120-byte MPDU at MCS 5 with short GI,
       +12 kHz CFO, 10 ppm SFO, SNR 32 dB
     - good 4 times, 8 MPDUs
   * - ``w1_long_mcs10``, ``w1_long_mcs10_ldpc``
     - One 511-byte MPDU at MCS 10 over 684 data symbols with traveling pilots, BCC or LDPC,
       +20 kHz CFO, 25 ppm SFO, SNR 25 dB
     - good
   * - ``w1_early_timing``
     - MCS 0, 10, 5 and 3 with the STF drawn out 4, 8, 12 and 12 samples earlier, second tap
       at -10 dB, -15 kHz CFO, SNR 30 dB
     - good 4 times
   * - ``w1_rx_w2_ppdu``
     - A 2 MHz MCS 0 PPDU resampled to 1 Msps, then a 1 MHz MCS 0 PPDU, SNR 35 dB
     - unsupported with no SIG, then good
   * - ``w2_rx_w1_ppdu``
     - A 1 MHz MCS 0 PPDU resampled to 2 Msps at a 2 MHz receiver, then a 2 MHz MCS 0 PPDU
     - unsupported with no SIG, then good
   * - ``w1_ampdu_ra``
     - RA filter on, MCS 3: a foreign A-MPDU of one MPDU (EOF set) and of three, an own one of
       one and of three, and an own one of three whose first Address 1 has bit 2 of its
       second byte flipped
     - filtered with nothing delivered, filtered after its first MPDU, then good three
       times, the last with MPDU 0 of bad FCS
   * - ``w1_sig_errors``
     - A SIG with a wrong CRC, SIGs announcing two streams, STBC and NDP, then a good PPDU
     - sig_crc, unsupported three times, good
   * - ``w1_ra_filter``
     - RA filter on: a foreign MPDU at MCS 0, then an own one at MCS 10
     - filtered, good
   * - ``w1_sta_mcs8_unsupported``
     - MCS 8 and 9, then MCS 10 (station build)
     - unsupported twice, good
   * - ``w1_carrier_lost``, ``w1_stop_mid_data``
     - A 200-byte MPDU at MCS 10 cut after 120 of 270 symbols, and an LDPC 300-byte MPDU at
       MCS 4 cut after 24 symbols, each followed by a good PPDU
     - carrier_lost with a truncated MPDU, good
   * - ``w1_mcs0_clean``, ``w1_mcs7_511``
     - One 100-byte MPDU at MCS 0 with no impairment, and one 511-byte MPDU at MCS 7, for
       the reset, stall, overflow and width-change scenarios
     - good

The self-test sends every 1 MHz MCS with both codes clean and through two taps, 25 ppm SFO and
+40 kHz CFO (``test_1mhz_loopback``), the 684-symbol PPDU with both codes
(``test_1mhz_longest_ppdu``), packs and reads the 36-bit SIG (``test_1mhz_sig_layout``), and
checks that ``w1_rx_w2_ppdu`` passes its SIG to a receiver without the width check, that
``w1_ampdu_ra`` delivers foreign MPDUs to one without the A-MPDU address check, and that
``w1_early_timing`` reaches a 12-sample offset (``test_1mhz_cases_need_their_feature``).

Known limits
------------

The values in ``dv/tables/kd_tables.txt`` were compared with public restatements
of the standard, because the text of IEEE Std 802.11ah-2016 was not at hand:

* The SIG field positions agree with the public "S1G_SHORT Preamble (2 MHz) + NDP
  Preamble, Implementation Digest", section 4.1.
* The CRC-4 follows the same digest, section 4.2: generator D^4 + D + 1 over B0 to
  B37, register preset to ones, remainder complemented, c3 sent first. The
  model's self-test holds the digest's example of 26 bits, whose CRC is 0101.
* The SIG-A layout places Traveling Pilots at SIG-A2 B13 with B12 reserved. No
  public statement of that position was found, so it is unchecked.
* The 2 MHz traveling-pilot patterns come from a public transcription of the
  standard's table, not from the standard itself. They visit every used
  subcarrier once in 14 symbols, which is a necessary property.
* The 4 and 8 MHz traveling-pilot patterns are stand-ins built by a rule (19 and
  30 patterns that step through the used subcarriers). They are not the
  standard's values, so a PPDU with traveling pilots at those widths decodes
  only between the model and the RTL.

The LDPC matrices of ``dv/tables/ldpc_matrices.txt``, the unaggregated N_pld and the
tone mapping distances at 4 and 8 MHz were likewise checked only against public
restatements; ``doc/ldpc.rst``, Sources, and ``doc/known_issues.rst`` say how far.

The model has these further limits:

* The VHT40 and VHT80 LTF sequences used at 4 and 8 MHz agree with the
  sequences of the open IEEE 802.11ac implementation gr-ieee80211
  (``tools/phy80211header.py``, LTF_VHT_58 and LTF_VHT_122). IEEE Std
  802.11-2016, clause 21, itself was not read.