Synchronizer and symbol scheduler
=================================

``kd_sync`` starts on each accepted detection. It refines the carrier
frequency offset (CFO) from the STF history in the sample ring, then reads
one FFT window per OFDM symbol from the ring, derotates it with a 24-bit NCO
and hands it to ``kd_fft`` as a burst of one sample per cycle. It owns the
symbol schedule and tags every window with its symbol type.

Fine CFO
--------

The detector reports the STF end ``E`` (the first sample of LTF1) and the
coarse CFO as a phase increment per sample (a full turn is 2^24). With the
repetition ``L = T_u / 4`` (16, 32, 64 samples at 2, 4, 8 MHz), the unit
correlates STF samples that lie ``5L = T_s`` apart:

    C = sum over chains and pairs of conj(x[n]) * x[n + 5L]

The pairs take their early samples from the fifth repetition, after the gain
loop has settled, and their late partners from the tenth. With
``n0 = E - 6L`` the pairs are ``n = n0 ... n0 + 3L/4 - 1`` (12, 24 and 48
pairs at 2, 4 and 8 MHz), so the late partners end ``L/4`` samples before
``E``. An STF end estimate that is late by up to ``L/4`` samples (4, 8 and 16)
therefore keeps LTF1 out of the sum. The words are read from the ring over the
CFO port once the last late sample has arrived, and the lanes of the first and
last words that lie outside the pairs are skipped. The vectoring CORDIC gives
the angle of ``C``, the coarse part ``coarse_cfo * 5L`` is subtracted modulo a
turn, and the residual is divided by ``5L`` (a multiplication by 13107 / 2^16
and a shift). The reported CFO is

    cfo = coarse_cfo + residual / 5L

The residual must stay within half a turn over ``5L`` samples, which is
+/-12.5 kHz at 2, 4 and 8 MHz (0.4 subcarrier spacings). The estimate is ready
well before the LTF1A burst, and ``cfo_valid`` pulses with it.

At 1 MHz (``L`` = 8) the STF lasts 160 samples. Its tones may change sign
every 8 samples and repeat only every 16 (the tone set is listed in
``doc/known_issues.rst``), so the lag is 32 samples, a multiple of either
period, and the pairs are many more:

    C = sum over chains and pairs of conj(x[n]) * x[n + 32], n = E - 100 ... E - 37

The 64 late partners end 4 samples before ``E``, so an STF end that is late by
up to 4 samples keeps LTF1 out of the sum. The early samples start 60 samples
after the first 32 us of the STF, during which the gain may still move, and
stay after them when ``E`` comes up to 12 samples (1.5 ``T_cp``) early. The
residual is divided by 32 with a shift, and it must stay within +/-15.6 kHz.

Derotation
----------

The sample with index ``k`` is rotated by ``-cfo * (k - E)``, computed modulo a
turn. At the start of a window the unit computes the phase of the window's
first sample with one multiplication and then subtracts ``cfo`` once per
sample. The phase is rounded to 16 bits and fed to one rotation CORDIC per
chain. The window samples are 14 bits on the ADC scale (a 12-bit sample
sign-extended), and the 2 extra bits hold the growth of a rotated full-scale
sample.

Symbol schedule
---------------

All times are sample indices, compared modulo 2^24. ``N = T_u`` is 64, 128 or
256, ``T_cp = N / 4`` and ``T_s = N + T_cp``. ``s`` is the integer timing
offset from ``kd_chest``. At 1 MHz ``N`` is 32 and ``T_cp`` is 8.

.. list-table:: First sample of each window
   :header-rows: 1

   * - Window
     - First sample
   * - LTF1A
     - ``E + 2 T_cp - T_cp/2``
   * - LTF1B
     - ``E + 2 T_cp - T_cp/2 + N``
   * - LTF1C, LTF1D (1 MHz), SIG1 to SIG6, D-LTF, SIG-B, data
     - ``B + G - T_cp/4 + s``

``B`` is the first sample of the symbol (its guard included) and ``G`` its
guard interval. SIG1 starts at ``B = E + 2 T_cp + 2N`` (LTF1C at 1 MHz), and
every later symbol follows the previous one at ``B + G + N``. ``G`` is ``T_cp``, except for data
symbols from the second on in a PPDU whose SIG has the short-GI bit set, where
it is ``T_cp / 2``. The guard interval of the second data symbol therefore
depends on the SIG result, so the unit plans no data window after the first
until the SIG result has arrived. A window whose last sample has already
arrived when it is planned starts at once (see Bursts), and the checker
requires its first sample to be still in the ring, at most the ring size less
16 samples old when the burst starts (``a_window_in_ring``).

The detector can report an STF whose end has already left the ring (see the
detector guide, Rebuild on entry to listen). Such a detection cannot be
synchronized. The unit runs its schedule as for any other
detection, and its windows read the newer samples that have taken their place,
so the PPDU ends at the LTF1 check, at the SIG or at the preamble time-out as
one whose preamble was not received. The checker judges a detection by the
age of its STF end at the first sample after it, and requires the windows in
the ring only for a detection whose STF end was still in the ring then.
The LTF1A window starts 1.5 ``T_cp`` (384 cycles at every width) after the
STF end, far longer than the CFO estimate that comes before its burst, so the
rule still covers every window of a detection whose STF end was in the ring.

At 2, 4 and 8 MHz the order of the windows is LTF1A, LTF1B, SIG1, SIG2, then

* S1G_SHORT: data 0, 1, 2, and so on;
* S1G_LONG: D-LTF, SIG-B, data 0, 1, 2, and so on. The D-STF gets no window,
  but its ``T_s`` samples are counted.

At 1 MHz every PPDU is S1G_1M, and the order is LTF1A, LTF1B, LTF1C, LTF1D,
SIG1 to SIG6, then data 0, 1, 2, and so on. There is no format test at 1 MHz,
so the unit does not wait for ``format_valid`` there.

The unit takes the timing offset only when its ``tag`` equals the unit's
``tag``, so that a late offset of an earlier PPDU is ignored. It waits for the
timing offset after LTF1B before it starts the next burst (SIG1, or LTF1C at
1 MHz), and at 2, 4 and 8 MHz for ``format_valid`` after SIG2 before it starts
the burst after SIG2. Data windows carry ``data_index`` 0, 1, 2, and so on.
After ``n_sym`` data windows (from the SIG result) the unit pulses
``schedule_done`` and stops. It also stops on a flush. The data index and
``n_sym`` have 10 bits, which holds the 684 data symbols of the longest 1 MHz
PPDU (511 bytes at MCS 10).

Only LTF1A and LTF1B sit behind the double guard interval. LTF1C and LTF1D
have a normal guard interval each, so an STF end that is early by more than
``3 T_cp/4`` (6 samples) would put their windows across the previous symbol if
they were placed from ``E`` alone. They are therefore placed like every later symbol,
with the timing offset that ``kd_chest`` estimates from LTF1A and LTF1B. Their
windows sit ``T_cp/4 + s`` samples later against their own symbols than the
LTF1A and LTF1B windows, and ``kd_chest`` rotates the LTF1A/B estimate by that
slope before it averages the four. With this placement every 1 MHz window
lies inside its own symbol for an STF end that is up to 12 samples
(1.5 ``T_cp``) early, where the LTF1A window starts at the first sample of
LTF1 and ``s`` is +12.

At 1 MHz the LTF1C burst starts when its last sample, ``E + 117 + s``, arrives.
The LTF1B tones leave ``kd_fft`` about 100 cycles after the LTF1B window's
last sample (``E + 75``) arrives, which leaves ``kd_chest`` about
``(42 + s) * 32 - 100`` cycles for the offset (1,240 cycles with ``s`` = 0). An
offset that comes later delays the LTF1C burst until it comes, and the burst
then starts at once.

Bursts
------

A burst reads the window's words from the ring and emits one sample per cycle.
A word is requested once all its samples in the window have arrived, and the
strobe of the last of them is enough, because the ring serves a sample strobed
in the grant cycle from its assembly register. The reader keeps up to four
words buffered. The unit starts the burst once

    r * S - c <= 2^size_log2 + 4 - k

where ``r`` is the number of window samples still to come, ``c`` the cycles
since the latest strobe, ``S`` the widest strobe spacing seen since the
detection (at least 32, 16, 8 or 4 cycles at 1, 2, 4 and 8 MHz) and ``k`` the lane of
the window's last sample (its index modulo 4). With regular strobes the burst
then reads the window's last sample ``k + 3`` cycles after its strobe, the
earliest the ring can return it. Strobes that come late raise ``S`` so that
later bursts start earlier. The burst has no spare cycle at its end, so a
strobe that comes later than ``S`` after the burst has started leaves the
burst without data, which the checker reports (``a_burst_no_gap``). The checker
also requires every word the burst reads to hold the window's samples already
written (``a_burst_read_written``).

If the unit reaches a window whose last sample has already arrived (a late
timing offset or format), it starts the burst at once.

.. list-table:: Window's last sample, cycles after its strobe
   :header-rows: 1

   * - Step
     - Cycles
   * - Grant in the strobe cycle, two cycles of ring read, one in the word buffer
     - 3
   * - Earlier samples of the window in the last word
     - ``k``, 0 to 3
   * - Rotation CORDIC
     - 20
   * - At the window port
     - 23 to 26

With no timing offset, the back-off of ``T_cp/4`` puts the window's last sample
64 cycles before the last sample of its symbol at every width, so the window's
last sample leaves the unit 41 to 38 cycles before the symbol's last sample
arrives. None of the 23 to 26 cycles is a margin. The ring cannot return a
sample before its strobe, and the rotation CORDIC has a fixed latency of
``STAGES + 2`` cycles (see Rotation CORDIC). If you plan a stage budget from the
window end, start from these figures rather than from the window's last strobe.
The start rule only times the read. It does not move the window, so the
back-off that absorbs a timing offset and the drift of the sampling clock is
unchanged.

Note that a word that the ring returns after ``enable`` has dropped is still
taken, because the ring keeps running and will not send it again. A word of a
read granted before a flush is dropped instead (see Flush). The
registers that capture ring words (the burst's word buffer and counter, the
CFO reader's word registers) are therefore clocked on ``enable`` or
``read_valid``, and a clock gate for the unit must keep them enabled for two
cycles after the last granted request.

Block exponent
--------------

The exponent of a window is chosen when its burst starts, from the largest
magnitude ``P`` of any real or imaginary part read in this PPDU so far (the
STF samples of the CFO estimate and every earlier window, before derotation).
With ``b`` the bit length of ``P``:

    exponent = max(0, b - 10) for 256 points, max(0, b - 11) for 64 and 128,
    max(0, b - 12) for 32

This keeps the tones below 2^15 for any window whose parts stay below 2^b
before derotation. A 12-bit input gives an exponent of at most 2, and of 0 at
1 MHz.

Status
------

.. list-table:: Status port
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``cfo_valid``, ``cfo``
     - Pulse with the total CFO (coarse plus fine), per sample, a full turn
       is 2^24
   * - ``sig_start``
     - Pulse when the SIG1 burst starts
   * - ``window_issue``, ``window_tag``
     - Pulse when a burst starts, with the tag of its window
   * - ``schedule_done``
     - Pulse after the last data window

Pulses are presented only in cycles with ``enable`` high, and every output is
inactive during reset. ``idle`` is high before the first detection, after
``schedule_done`` and after a flush, once the last burst has left.

Flush
-----

A ``flush`` stops the schedule and the CFO estimate, ends the burst and empties
the word buffer. It also drives the flush input of the rotation CORDICs, so no
sample of the cut window leaves after it. Reads that the burst was granted
before the flush still return, in the flush cycle or the cycle after it, and
the burst drops them. Taken into the buffer, such a word would lead the next window by one word
and stop the next PPDU's schedule after its first window.

The vectoring CORDIC of the CFO estimate has no flush. Its angle is taken only
in the estimate's angle state, which a flush leaves. After the next detection
the estimate reads at least three word pairs from the ring before it starts a
new angle, no sooner than 27 enabled cycles, while the CORDIC empties in 16. An
angle left by a flush therefore leaves the CORDIC unused, also when the enable
is held low until the next detection.

.. list-table:: Checker assertions on the flush
   :header-rows: 1

   * - Assertion
     - Requirement
   * - ``a_angle_start_empty``
     - The CFO CORDIC is empty when an estimate starts its angle.
   * - ``a_nco_valid_after_flush``, ``a_nco_quiet_after_flush``
     - No derotated sample leaves that entered before a flush.
   * - ``a_burst_word_fresh``
     - No word enters the burst buffer whose read was granted before a flush.

Area
----

The 1 MHz mode costs 158 cells in the access-point block and 46 in the station block. The
blocks synthesize to 24,555 and 16,896 cells with at least 5.1 ns of setup slack
(``make synth-blocks PNR_BLOCK=kd_sync_%``), against 24,397 and 16,850 before. The cells go to
the wider strobe spacing count, the CFO lag and divisor of 1 MHz and the longer schedule.

Rotation CORDIC
---------------

``kd_cordic_rotate`` rotates one complex sample per cycle by a given angle.
It is shared by the units that need a phase rotation.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``W``
     - 16
     - Width of ``x``, ``y``, ``x_out`` and ``y_out`` (signed)
   * - ``ANGLE_W``
     - 16
     - Width of ``angle`` (signed, a full turn is 2^ANGLE_W)
   * - ``STAGES``
     - 18
     - Micro-rotations, at most 32

The output is ``(x + jy) * exp(+j angle)``. The CORDIC gain is removed,
the result is rounded to the nearest integer and saturated to ``W`` bits.
The latency is ``STAGES + 2`` cycles (20 with the defaults), counted in
cycles with ``enable`` high. With ``enable`` low every register holds, so
a sample in flight leaves later by the number of held cycles.

With the defaults, each output component is meant to be within 1 LSB of the
exactly rotated, rounded and saturated value. No testbench in the repository
measures this yet.

Testbench
---------

The unit bench (``dv/unit/sync``) connects ``kd_ring``, ``kd_sync`` and
``kd_fft`` of the access-point build (two chains, 1,024-sample ring) and
drives the detector, the timing offset, the format and the SIG result from
stand-ins. ``gen.py`` writes the streams with the reference model's
transmitter (MCS 0, chain 1 is chain 0 times 0.7 at 0.9 rad) and computes
every window's first sample from the formulas above. The model has no 1 MHz
transmitter yet, so ``gen.py`` builds the 1 MHz PPDUs itself from the 32-point
tone plan, with LTF, SIG and data tones drawn at random. It plays both
candidate STF tone sets: tones at multiples of 4 (period 8 samples) and tones
at 2 plus a multiple of 4 (sign change every 8 samples, period 16). The
detector stand-in removes half a turn from the coarse CFO of the second set,
as ``kd_det`` is to do. The SIG stand-in answers after SIG6 at 1 MHz. For the
1 MHz cases whose timing offset undoes the STF end error, ``gen.py`` also
checks that every window lies inside its own symbol at the true timing. The bench derotates the
stream by the reported CFO and requires every window sample within 2 LSB of
it, and it reports a misplaced window with the start it found. ``check.py``
holds the tones of every complete window to NumPy (40 dB) and lists the CFO
errors. You run it as the test runner does::

    python3 dv/unit/sync/gen.py <build>
    verilator --binary --assert --timing -j 0 -Wno-fatal --top-module tb_sync \
        -Mdir <build>/obj -f rtl/kd_rx_ap.f -f rtl/kd_check.f dv/unit/sync/tb_sync.sv
    <build>/obj/Vtb_sync +build=<build>
    python3 dv/unit/sync/check.py <build>

.. list-table:: Bench cases
   :header-rows: 1

   * - Case
     - Stimulus
     - CFO bound
   * - ``short_2mhz_on_time``
     - 2 MHz S1G_SHORT, indices wrap modulo 2^24, STO +1 in time
     - 150 Hz
   * - ``long_2mhz_late_sto``
     - 2 MHz S1G_LONG, STO -2 after the SIG1 window's last sample, preceded by
       an offset with the previous PPDU's tag
     - 150 Hz
   * - ``cfo_plus_50k``, ``cfo_minus_50k``
     - +50 and -50 kHz, coarse part 6 kHz off toward zero
     - 150 Hz
   * - ``noise_10db``
     - six PPDUs at 10 dB SNR on chain 0 (6.9 dB on chain 1)
     - 1 kHz
   * - ``gain_settling``
     - first four STF repetitions 1.8 times larger and 0.6 rad rotated
     - 150 Hz
   * - ``stf_end_early``, ``stf_end_late``
     - STF end reported 3 samples early and late
     - 400 Hz
   * - ``short_gi``
     - short GI from the second data symbol
     - 150 Hz
   * - ``late_sig_2mhz``, ``late_sig_8mhz``
     - short GI, SIG result 9,000 and 2,600 cycles after the SIG2 burst
       starts, after the second data window is due
     - 150 Hz
   * - ``width_4mhz``, ``width_8mhz``
     - 4 MHz S1G_SHORT, 8 MHz S1G_LONG with short GI and STO -3
     - 150 Hz
   * - ``strobe_jitter_8mhz``
     - 8 MHz strobes 4 or 5 cycles apart at random
     - 150 Hz
   * - ``flush_mid_schedule``
     - flush after the fifth window, then a clean PPDU
     - 150 Hz
   * - ``flush_mid_cfo``
     - flush six cycles into the CFO angle of a PPDU at +30 kHz, units held
       off until the next PPDU at -25 kHz
     - 150 Hz
   * - ``flush_mid_burst``
     - 4 MHz, flush in a burst with a ring read in flight, then a clean PPDU
     - 150 Hz
   * - ``reset_mid_burst``
     - reset of 3 cycles in a burst, the next PPDU detected in the first
       cycle after it
     - 150 Hz
   * - ``late_detection``
     - 2 MHz, one PPDU detected 1,100 samples after its STF end and flushed
       after LTF1B (windows and CFO not compared), then one detected 860
       samples after its STF end
     - 150 Hz
   * - ``enable_low``
     - enable low for 300 cycles from the cycle after a burst read is granted
     - 150 Hz
   * - ``burst_lanes_4mhz``, ``burst_lanes_8mhz``
     - four short-GI PPDUs with STO 0 to 3, so that the windows end in every
       lane of a ring word
     - 150 Hz
   * - ``short_1mhz_on_time``
     - 1 MHz, indices wrap modulo 2^24, STO +1 1,100 cycles after the LTF1B
       burst starts
     - 150 Hz
   * - ``stf_period8_1mhz``
     - 1 MHz, STF with period 8, -20 kHz, STO -1
     - 150 Hz
   * - ``cfo_plus_45k_1mhz``, ``cfo_minus_45k_1mhz``
     - +45 and -45 kHz (one with each STF), coarse part 6 kHz off toward zero
     - 150 Hz
   * - ``noise_10db_1mhz``
     - four PPDUs at 10 dB SNR, both STFs, coarse part 4 kHz off
     - 1 kHz
   * - ``gain_settling_1mhz``
     - first 32 samples 1.8 times larger and 0.6 rad rotated, coarse part
       10 kHz off
     - 150 Hz
   * - ``stf_end_early_1mhz``
     - STF end 12 samples (1.5 ``T_cp``) early with STO +12, coarse part
       10 kHz off
     - 400 Hz
   * - ``stf_end_late_1mhz``
     - STF end 4 samples late with STO -4
     - 400 Hz
   * - ``late_sto_1mhz``
     - STO -2 3,000 cycles after the LTF1B burst starts, after the LTF1C window
       is due, preceded by an offset with the previous PPDU's tag
     - 150 Hz
   * - ``short_gi_1mhz``, ``late_sig_1mhz``
     - short GI, SIG result 400 and 3,000 cycles after the SIG6 burst starts
     - 150 Hz
   * - ``burst_lanes_1mhz``
     - four short-GI PPDUs with STO 0 to 3
     - 150 Hz
   * - ``strobe_jitter_1mhz``
     - strobes 32 or 33 cycles apart at random
     - 150 Hz
   * - ``flush_mid_schedule_1mhz``
     - flush in the SIG windows, then a clean PPDU
     - 150 Hz
   * - ``longest_1mhz``
     - 684 data symbols, indices wrap modulo 2^24
     - 150 Hz

The 1 kHz bound is about three standard deviations of the estimate for 12
pairs on two chains at these SNRs, and about six for the 64 pairs of 1 MHz. The other bounds cover quantization, and
for the timing cases the STF samples lost to the shifted pairs. Every case
also requires the window order and tags, ``sig_start`` with SIG1,
``schedule_done`` after the last data window, ``idle`` within 64 cycles of
``schedule_done`` and within 8 cycles of a flush, and no window after a flush
or reset. The bench does not measure the rotation CORDIC alone, and it does
not drive strobes that come late after a burst has started.
