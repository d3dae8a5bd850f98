Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. The test runner reads the first table: a test named there may fail
without failing ``make test``, and the runner says so when it does. A test
that passes while it is still listed is reported too.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``unit/agc``
     - After a 90 dB level step at 2 MHz, chain 1 settles 3.0x dB above the
       target, just outside the bench's +/-3 dB band (printed as 54.0 dB
       against 51 dB). The loop's dead band is +/-3 dB on half-period
       windows, while the bench measures over six periods. Every other
       check of the bench passes.
   * - ``unit/eq:w4_short_mrc``
     - The case adds noise only 20 dB below the signal, so the noise alone
       gives an EVM of -18.2 dB and the bench's -25 dB limit cannot be met.
       The stimulus or the limit needs a decision. The equalized EVM is
       -16.9 dB, 1.3 dB above the noise alone.
   * - ``unit/eq:w2_traveling``
     - The same stimulus problem as above (-16.4 dB against -16.9 dB for the
       noise alone). With traveling pilots the pilot-based noise estimate
       also reads 3.9 dB high, beyond its 3.4 dB limit. About 1.5 dB of it
       comes from the 1.5 amplitude of traveling pilots. The rest is not
       understood.
   * - ``unit/eq:w8_flush_rotate``
     - The reported SNR is 36.75 dB against 40.2 +/- 3.4 dB expected, for the
       same reason as ``w2_data_noise`` below (noise 40 dB down). The flush
       part of the case passes.
   * - ``unit/eq:w2_data_noise``
     - The reported SNR is 26.5 dB against 30.2 dB expected. The CSI format
       saturates at 30.1 dB, so when most tones are above that the reported
       SNR reads low.

Missed targets and checks not run
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Latency margin, access-point build
     - ``make latency`` measures 765 cycles at 8 MHz MCS 9 with short GI
       against 768, a margin of 3 cycles. The FFT drain and the hand-over
       from the equalizer's second pass to the decoder are over the plan's
       budgets. The manual-gain sweep was not run again after the last
       equalizer change.
   * - Sensitivity margin at MCS 0
     - ``make sensitivity`` gives a PER of 0.095 at 2 MHz MCS 0 against 0.10,
       within the 95 % interval of a 200-PPDU estimate (5.4 to 13.6 %), so
       another draw could fail.
   * - Targets in CI
     - The four targets run outside CI (``make sensitivity``,
       ``make listen-power``, ``make false-detect``, ``make latency``), because
       together they take over an hour. Listen power was measured on the
       station build only, and the sensitivity at 2 MHz on the station build
       only.
   * - ``cca_busy`` at low SNR
     - In the MCS 0 sensitivity run ``cca_busy`` was still high when the next
       PPDU started after 191 of 200 PPDUs, in both gain modes. Where it
       fell, that was 502 to 20,278 cycles after the computed end. The cause
       has not been analysed.
   * - Detection with the gain loop
     - In the 200-PPDU sensitivity runs at 2 MHz MCS 4 and MCS 7, one PPDU
       each was not detected with the gain loop on, and none with the manual
       gain.
   * - Scoreboard pairing
     - When a PPDU ends in SIG CRC with nothing delivered, the scoreboard can
       pair the next PPDU's MPDU with it and report a false latency and
       sequence failure. Seen only in the low-SNR sensitivity log.

Weaknesses found by reasoning or by probes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Boot tables
     - The 4 and 8 MHz traveling-pilot patterns in ``dv/tables/kd_tables.txt``
       are stand-ins built by a rule, not the standard's values. The position
       of the traveling-pilot bit in SIG-A and the choice of c7 to c4 for the
       CRC-4 are typed in without the standard's text and not checked against it. The
       model and the RTL read the same file, so they agree with each other.
   * - LTF sequences
     - The 4 and 8 MHz LTF sequences in the channel estimator and the model
       were typed in and not checked against the standard.
   * - Equalizer
     - The CSI format saturates at 30.1 dB, so the reported SNR reads low on
       clean channels. A SIG context that arrives more than about one symbol
       after the first data symbol drops a symbol; the checker flags it.
   * - Synchronizer
     - A SIG result that arrives after the second data window is planned is
       not checked for, and that window keeps the normal guard interval.
   * - Gain loop
     - A signal less than 23 dB above the noise is left at its own level. The
       headroom, decay limit and acquisition length are fixed in the RTL.
   * - Detector
     - After the receiver is switched off and on, the rebuild reads ring words
       that were not written while it was off (stale, not unknown).
   * - Output buffer
     - An MPDU whose first word finds the buffer full is dropped whole, with
       no truncated beat. An MPDU of four bytes or less whose close finds no
       room is lost.
   * - Demapper
     - The per-axis max-log is simplified. Against the exact max-log, outer
       bits of 64 and 256-QAM differ by up to 22 of 31 LSB on noise-free
       points. Its effect on sensitivity is part of the measured figures only.
   * - Receive vector
     - The equalizer's quality report carries no PPDU tag. The controller
       credits it to the PPDU the equalizer works on at that moment.
   * - Mutants
     - Ten mutants of the channel estimator and equalizer (M01, M04, M05,
       M06, M11, M14, M15, M19, M26, M27) and both of the gain loop (M08,
       M20) survive their unit benches. Those benches have listed failing
       cases, so the units are not yet in the CI share of ``make mutants``
       (see ``doc/mutants.rst``). M04 looks equivalent (a saturation bound
       compared with ``<`` or ``<=`` gives the same value) but is not proven.
   * - Coverage
     - ``make coverage`` measures 96.7 % of lines and 96.5 % of branches, but
       it fails because the testbench has no cover points yet, so it is not
       in CI.

Features not yet built or not shown
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Layout of the whole design
     - Only the sample ring has been placed and routed (``make pnr``). Both
       builds are far above 40,000 cells, and no other unit has been laid out
       on its own yet.
   * - Equivalence of the whole design
     - Not proven. The check refuses the station build's reference, and the
       access-point build was not tried.
   * - Timing of the whole design
     - ``make synth`` reports the worst slack of port paths only. Internal
       register-to-register paths are not reported, and the reset is not
       timed.
