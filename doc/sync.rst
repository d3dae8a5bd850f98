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

The pairs start at ``n0 = (E - 6L - L/8)`` rounded down to a multiple of 4
and cover ``L - 4`` samples, so the late partners end ``L/8 + 4`` or more
samples before ``E``. The sum is read from the ring over the CFO port once the
last late sample has arrived. The vectoring CORDIC gives the angle of ``C``,
the coarse part ``coarse_cfo * 5L`` is subtracted modulo a turn, and the
residual is divided by ``5L`` (a multiplication by 13107 / 2^16 and a shift).
The reported CFO is

    cfo = coarse_cfo + residual / 5L

The residual must stay within half a turn over ``5L`` samples, that is
+/-12.5, 25 and 50 kHz at 2, 4 and 8 MHz. The estimate is ready well before the
LTF1A burst, and ``cfo_valid`` pulses with it.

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
offset from ``kd_chest``.

.. list-table:: First sample of each window
   :header-rows: 1

   * - Window
     - First sample
   * - LTF1A
     - ``E + 2 T_cp - T_cp/2``
   * - LTF1B
     - ``E + 2 T_cp - T_cp/2 + N``
   * - SIG1, SIG2, D-LTF, SIG-B, data
     - ``B + G - T_cp/4 + s``

``B`` is the first sample of the symbol (its guard included) and ``G`` its
guard interval. SIG1 starts at ``B = E + 2 T_cp + 2N``, and every later symbol
follows the previous one at ``B + G + N``. ``G`` is ``T_cp``, except for data
symbols from the second on in a PPDU whose SIG has the short-GI bit set, where
it is ``T_cp / 2``. Until the SIG result arrives the unit schedules with the
normal guard interval.

The order of the windows is LTF1A, LTF1B, SIG1, SIG2, then

* S1G_SHORT: data 0, 1, 2, and so on;
* S1G_LONG: D-LTF, SIG-B, data 0, 1, 2, and so on. The D-STF gets no window,
  but its ``T_s`` samples are counted.

The unit waits for the timing offset after LTF1B before it starts the SIG1
burst, and for ``format_valid`` after SIG2 before it starts the next burst.
Data windows carry ``data_index`` 0, 1, 2, and so on. After ``n_sym`` data
windows (from the SIG result) the unit pulses ``schedule_done`` and stops. It
also stops on a flush.

Bursts
------

A burst reads the window's words from the ring and emits one sample per cycle.
It is timed to end about 12 cycles after the window's last sample arrives, so
that the last word is read from the ring's assembly register. To hit that
time, the unit waits for the sample that lies a fixed lead before the window's
last sample and then for a fixed delay:

.. list-table:: Burst timing
   :header-rows: 1

   * - Width
     - Window size
     - Lead (samples)
     - Delay (cycles)
   * - 2 MHz
     - 64
     - 4
     - 12
   * - 4 MHz
     - 128
     - 15
     - 4
   * - 8 MHz
     - 256
     - 61
     - 0

A word is requested only after all its samples in the window have arrived,
and the reader keeps up to four words buffered. If the unit reaches a window
after its lead sample has passed (a late timing offset or format), it waits
for the window's last sample and starts the burst at once. The rotation CORDIC
adds 20 cycles between the ring read and the window port.

Block exponent
--------------

The exponent of a window is chosen when its burst starts, from the largest
magnitude ``P`` of any real or imaginary part read in this PPDU so far (the
STF samples of the CFO estimate and every earlier window, before derotation).
With ``b`` the bit length of ``P``:

    exponent = max(0, b - 10) for 256 points, max(0, b - 11) for 64 and 128

This keeps the tones below 2^15 for any window whose parts stay below 2^b
before derotation. A 12-bit input gives an exponent of at most 2.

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

Verification status
-------------------

``kd_sync`` is lint-clean and its checker is bound, but no testbench in the
repository drives it yet. Its schedule, burst timing and CFO estimate are
not yet covered by a committed test.
