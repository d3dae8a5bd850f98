STF detector (kd_det)
=====================

``kd_det`` finds the short training field while the receiver listens. It correlates the received
signal with itself one STF period earlier, normalizes the correlation by the power over the same
window, and reports the end of the STF, a coarse CFO and the normalized peak. It updates only
while its enable is high, which ``kd_ctl`` grants in LISTEN.

The detector reads every sample it uses from the sample ring through its read port, four samples
per word. It does not take sample values from ``samples``; it uses the strobe and the index only to
know which ring words are complete. A word is processed once its last sample has arrived, at one
sample per cycle.

Correlation and power
---------------------

The lag L is one STF period, T_u/4. The correlation window is 9 L samples, the whole overlap of
the STF with itself delayed by L.

.. list-table::
   :header-rows: 1

   * - Width (``cfg.bw``)
     - L (samples)
     - Window (samples)
     - Cycles per sample
   * - 2 MHz
     - 16
     - 144
     - 16
   * - 4 MHz
     - 32
     - 288
     - 8
   * - 8 MHz
     - 64
     - 576
     - 4

A width above the build's maximum is treated as the maximum. For each sample n the detector keeps
these running sums over both chains:

* C(n), the sum over k from n - 9L + 1 to n of x[k] conj(x[k - L]),
* P(n), the sum of \|x[k]\|^2 over the same k,
* E(n), the early power, the sum of \|x[k]\|^2 over three blocks of L samples. Blocks are aligned to
  multiples of L, and with b the block of sample n, the early blocks are b - 13 to b - 11. At the
  STF's last sample they lie within the 4 L samples before the STF.

The running sums add the newest product and subtract the one that leaves the window, so the ring
is read at lags 0, L, 9 L and 10 L, which is four words per four samples.

Peak qualification
------------------

A sample qualifies when all of these hold:

* the window is complete (``ready``),
* 256 \|C\| >= ``cfg.det_threshold`` x P, so the threshold is a Q0.8 fraction of \|C\|/P,
* 10 log10(P / 9) - 10 log10(E / 3) >= ``cfg.det_rise_db``, evaluated in quarter decibels.

The magnitude is approximated as max(h, 7/8 h + 1/2 l), with h and l the larger and smaller of
\|Re C\| and \|Im C\|. It is between 3 % low and 1 % high.

The first sample that passes the correlation test starts a peak search. The peak moves to any
later sample that passes it with a larger \|C\|. When L samples have passed since the current
peak, the peak is reported if the rise check has passed at any sample since the search started.
If it has not, the peak is kept and the report waits while the correlation test still passes: a
sample that passes the rise check then reports the peak, a sample with a larger \|C\| becomes the
new peak, and a sample that fails the correlation test ends the search without a report. After a
report the detector waits for a sample that fails the correlation test before it searches again.
A noise-free STF puts the peak on its last sample.

The wait matters when a PPDU ends shortly before the next STF. The early blocks lie 1 L to 4 L
before the STF, so at the end of an STF that starts less than about 3 L after the end of a PPDU
of similar power they still hold that PPDU's last samples, and the rise check passes only some
samples later. A search that started only once both checks passed then put the peak on that
later sample, after the STF, and ``stf_end`` and the computed end derived from it were late. In
the random top-level case ``random_ap_w8_s3`` (8 MHz, 124 samples from the end of PPDU 16 to
PPDU 17), ``rx_start`` of PPDU 17 came 143 cycles later after its first sample than that of PPDU
16, the front was still in DATA 65 cycles after the computed end, and the MPDU failed its FCS.

The rise check is what rejects periodic content inside a PPDU, such as the D-STF of an S1G_LONG
PPDU, also after an early return to listen: the early blocks then lie inside the PPDU and the
power does not rise.

Report
------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``detect``
     - One-cycle pulse. It is raised only if the enable was high in the cycle before.
   * - ``stf_end``
     - Peak sample index + 1 - L/8. Without noise this is L/8 samples before the first sample of
       LTF1's double guard.
   * - ``coarse_cfo``
     - angle(C) at the peak, divided by L, as a phase increment per sample (2 pi = 2^24). The
       range is +/-62.5 kHz. angle(C) has 16 bits (2 pi = 2^16), so the step is 2^8 / L.
   * - ``metric``
     - floor(256 \|C\| / P) at the peak, same scale as ``cfg.det_threshold`` (256 = 1.0),
       saturated to 1023.
   * - ``ready``
     - High once the sums are complete after the last entry to listen. Low while disabled.

``stf_end`` is reported L/8 early on purpose. The LTF1 windows tolerate an early error of up to
about 1.5 T_cp (1.5 L), and a late error of much less, so the bias buys margin for noise and for a
channel whose delay spread pulls the peak late. The synchronizer refines the timing from LTF1.

Rebuild on entry to listen
--------------------------

A rising enable, a ``flush`` or a change of ``cfg.bw`` restarts the detector. It clears the sums
and ``ready`` and then rebuilds them from the ring, oldest word first, until it has caught up with
the newest complete word:

* If it has been ready before and the width has not changed, it starts at the beginning of a
  block before the newest complete word, 13 blocks back at 2 and 4 MHz and 8 blocks back at
  8 MHz. The ring holds this history because it is written in every state. Only the newest
  samples are read for the first 4 blocks, both the newest and the lagged samples for the next
  9 blocks, and all four taps from then on.

  The depth is the largest that keeps every tap read inside the ring. The oldest read is that of
  tap 3 (10 blocks back) when the subtraction starts, 13 blocks into the rebuild, and by then the
  writer has moved on by the words that arrived during the catch-up. The detector fetches a word
  with four taps in at most 11 cycles (10, plus one grant lost to a ring write), and at 8 MHz a word
  arrives every 16 cycles, so a rebuild of 13 blocks would read up to about 265 words back from a
  256-word ring. The depth is computed at elaboration from the ring size, so the station's 128-word
  ring keeps 13 blocks at 4 MHz. The checker asserts that no granted read is 256 words (the ring
  size) or more behind the newest complete word. At 8 MHz the shallower rebuild does not delay
  ``ready``, because the fetch rate, not the history, bounds the catch-up.

* Otherwise (after reset, a width change or a time with the receiver off) the ring history is
  not trusted, and the detector starts at the next block boundary, so ``ready`` comes 13 blocks
  (13 L samples) after the first sample.

The ring takes no sample while the receiver is off, so the words that a rebuild with history
would read are older than they seem. The detector therefore drops its history in every cycle with
``cfg.rx_enable`` low, whether or not it is enabled itself. After the receiver is switched on, an
STF whose first sample comes 4 L samples or more after the enable is detected, because its early
blocks and its window then hold only samples written since. An earlier STF can be missed, or
reported too late for the synchronizer to use it.

``ready`` rises with the first sample whose window is complete, so an STF that starts while the
detector is still catching up is found. No peak qualifies before ``ready``.

The checker also asserts that no unknown value reaches the correlation, power and early-power
sums. In the four-state simulator a ring word that was never written since reset reads as
unknown, so a rebuild that read one would fail this check, as a rebuild with history across a time
with the receiver off did before the history was dropped.

The block powers of the rise check are kept in registers that are not reset. Each rebuild counts
the blocks it has written, and the early power counts as valid only when all 13 blocks have been
written since the restart. A value left from before a reset or a restart therefore never enters
the rise check. The first complete window coincides with the first valid early power, and the
checker asserts that no complete window is seen without it.

.. list-table:: Rebuild and report times measured by ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - 2 MHz
     - 4 MHz
     - 8 MHz
   * - Entry to listen with history, cycles to ``ready``
     - 414
     - 816
     - 1,620
   * - After reset, cycles to ``ready``
     - 3,646
     - 3,622
     - 3,434
   * - Receiver switched on, cycles to ``ready``
     - 3,566
     - 3,582
     - 3,590
   * - ``detect`` after the end of the STF, samples
     - 17 to 20
     - 35
     - 71

Ring port
---------

The detector raises ``request`` with a word address and holds both until ``grant``. It withdraws
a request that has not been granted when its enable drops or when it restarts, and ignores data
of any read issued before a restart. Read data are expected exactly two cycles after the grant.

Restart with an angle in flight
-------------------------------

The vectoring CORDIC that computes the angle of the peak has no flush. A restart can leave an
angle in its pipeline, and while the enable is low the angle stays there. No flush is needed,
because the angle is taken only in the report state, which a restart leaves, and the next report
needs a complete window and L samples of peak search, far more than the 16 enabled cycles in
which the CORDIC empties. The checker asserts that the CORDIC is empty whenever a report starts
an angle (``a_angle_start_empty``).

The ``tb_det`` cases ``angle_flush_4mhz`` and ``angle_off_2mhz`` play an STF at +40 kHz and,
60 L samples after its end, a second one at -35 kHz. Six cycles into the first STF's angle the
bench flushes both detectors and holds them off until 30 L samples after the first STF, or
switches the receiver off for 400 cycles. Only the second STF may be reported, with its own
CFO within 3 kHz, and the bench requires that the angle was in flight at the restart.

False detection on noise
------------------------

The requirement is at most one false detection in 100 ms of noise. On white Gaussian noise,
\|C\|^2 / P^2 is close to exponential with mean 1/(9 L), so the chance that one sample passes a
threshold t is about exp(-9 L t^2). With the reset threshold 0x80 (t = 0.5, about 0.495 with the
magnitude approximation) this is exp(-36) at 2 MHz, about 2e-16 per sample, or 5e-11 in the
200,000 samples of 100 ms. The wider widths have larger windows and lower figures. The rise
check adds a second condition that stationary noise almost never meets, because the reset margin of 3 dB
needs the mean of 144 samples to be twice the mean of the 48 samples before. ``tb_det``
plays 100 ms of noise at -15 dBFS at 2 MHz and counts no detection.

The ``tb_det`` cases ``replay_2mhz``, ``replay_4mhz`` and ``replay_8mhz`` play a PPDU with two
periodic fields, keep the enable low from the detection to the end of the PPDU as the receiver's
control does, and then play a second STF 1,600 samples later. Both detections must report
``stf_end`` within -L to +L/4 of the true end, and the second error must lie within L/8 of the
first, because the second STF repeats the first. The cases ``close_8mhz`` and ``close_4mhz`` do
the same with the second STF 124 and 62 samples (about 2 L) after the end of the PPDU. In
``close_8mhz`` both errors are -9 samples. Before the report waited for the rise check, the
second one was +14, which this check rejects.

The cases ``receiver_off_2mhz``, ``receiver_off_4mhz`` and ``receiver_off_8mhz`` play strong OFDM
with the receiver on, switch the receiver off for 50 periods (ring and detector disabled,
``cfg.rx_enable`` low), switch it on 5 samples into a block and play an STF 4 L samples after the
enable. The STF must be detected with ``stf_end`` within -L to +L/4 of the true end. In
``receiver_off_tone_2mhz`` the input is quiet with the receiver on, and a tone at -20 dBFS starts
while it is off and stays on. No detection is allowed, whereas quiet words read as history would
show a rise of more than 30 dB.

A signal that is periodic at every lag, such as a CW tone that switches on, does pass both checks
at its onset and is reported once. A tone that is already present when the detector starts must
not be reported. The ``tb_det`` case ``tone_reset_2mhz`` plays 600 samples of quiet input, which
leave quiet blocks in the power history, then resets both detectors and plays a tone at -20 dBFS
from the first sample after the reset. The rise margin is set to 1 dB for this case, because a
quiet block in the early power would show a rise of 1.8 dB. No detection is allowed.

Known limits
------------

* The power rises by 10 log10(1 + SNR). With the reset margin of 3 dB the detector needs an SNR
  of about 0 dB or more in the STF. The ``stf_2mhz_low_snr`` case (3 dB) is detected with it,
  and would be missed with a margin of 6 dB.
* A reset of the detector alone, or the receiver switched off, leaves the ring's history untrusted
  until 13 blocks have passed.

Vectoring CORDIC (kd_cordic_vector)
-----------------------------------

The detector, the synchronizer and the equalizer share ``rtl/common/kd_cordic_vector.sv``. It
takes one vector per cycle and returns its angle and magnitude STAGES + 2 cycles later.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``IN_W``
     - 16
     - Width of the signed inputs ``x`` and ``y``.
   * - ``ANGLE_W``
     - 16
     - Width of ``angle``, with 2 pi = 2^ANGLE_W.
   * - ``STAGES``
     - 14
     - Micro-rotations, 25 at most. ``ANGLE_W`` may be 28 at most.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset of the valid pipeline.
   * - ``flush``
     - in
     - Clears every valid of the pipeline, whatever ``enable``. Tied low when left open.
   * - ``enable``
     - in
     - With ``enable`` low every register holds.
   * - ``in_valid``, ``x``, ``y``
     - in
     - Input vector, full range including -2^(IN_W-1).
   * - ``out_valid``
     - out
     - High STAGES + 2 enabled cycles after ``in_valid``.
   * - ``angle``
     - out
     - atan2(y, x) in all four quadrants, signed, rounded. atan2(0, 0) is 0, and on the negative
       x axis the result may come out as either end of the range.
   * - ``magnitude``
     - out
     - sqrt(x^2 + y^2) times the CORDIC gain, unsigned IN_W + 1 bits, rounded. The gain is
       1.6468 for 14 stages (the product of sqrt(1 + 2^-2i) over the stages).

Vectors in the left half-plane are first turned by a quarter turn, so the stages cover every
quadrant. The datapath carries three fraction bits and the angle four guard bits. With the
defaults, the ``tb_det`` sweep of 4,000 random vectors (``make test``) measured an angle error of
at most 1.86 LSB for magnitudes of 2^13 or more and a magnitude error of at most 1.30 LSB. Scale
small vectors up before the CORDIC where the angle matters.

The unit bench ``dv/unit/cordic`` runs both CORDICs and the reciprocal against real arithmetic
with random traffic, enable gaps and flushes. In each of its cases it also flushes 20 times in
mid-operation and holds the enable low 20 times in mid-operation, for 50 to 487 cycles. Every
result must leave exactly once, ``STAGES + 2`` enabled cycles after its input (5 for the
reciprocal), and nothing may leave after a flush.
