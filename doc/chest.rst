Channel estimator
=================

``kd_chest`` turns the LTF1 symbols into the timing offset, the per-chain noise and the
combining weights that ``kd_eq`` reads, and checks that LTF1 belongs to the configured width.
For S1G_LONG it repeats the estimate on D-LTF and SIG-B, and at 1 MHz it averages four LTF1
symbols. It takes FFT tones tagged LTF1A to LTF1D, D-LTF and SIG-B and ignores every other tag.

Operation
---------

The LTF sequence (the S1G 1 MHz LTF at 1 MHz, HT-LTF at 2 MHz, VHT40 and VHT80 LTF at 4 and
8 MHz) is wiped off each tone as it arrives. The 1 MHz sequence is the S1G_1M LTF of IEEE Std
802.11-2020, 23.3.8 (S1G preamble), for tones -13 to 13 without DC. The first symbol of a pair (LTF1A or D-LTF) is held in a second memory, split into
even and odd bins, so that the weights memory sees one write per tone. When the second symbol
arrives, both are aligned to the larger block exponent, averaged and written back into the hold
memory. The difference of the two symbols gives each chain's noise sum over the used tones.
Adjacent even and odd bins arrive N/2 apart in bit-reversed order, and their correlation gives
the timing offset.

After the last LTF1B tone the unit finds the offset and then walks the bins once. Each averaged
estimate is rotated by the phase slope of (s + T_cp/4) samples, optionally smoothed, combined
into maximal-ratio weights with per-chain noise, and written to the weights memory.
``estimate_ready`` rises when the walk is complete, and the offset leaves on ``timing_offset`` in
the same cycle. D-LTF and SIG-B repeat the same steps without a rotation and without a timing
offset, and replace the estimate. ``estimate_ready`` is low from the first LTF1A tone and during
every walk.

The offset is held until the walk is done because ``kd_sync`` starts the SIG1 burst on it, and
does so at once when the SIG1 samples are already in the ring. The SIG1 tones then reach
``kd_eq`` N + 5 cycles after the offset, which is earlier than a walk ends.

Structure
---------

``kd_chest`` only connects two modules, so that each can be laid out as a block of its own.
``kd_chest_front`` holds the input pipeline, the LTF table (``kd_chest_ltf``), the hold
memories, the noise and correlation sums, the timing offset with its CORDIC, and the sequencing.
``kd_chest_weights`` holds the weights pass and the weights memory, and serves the read port of
``kd_eq``. The signals between them are flat ports.

.. list-table:: Ports between ``kd_chest_front`` and ``kd_chest_weights``
   :header-rows: 1

   * - Signal
     - From
     - Bits, access point
     - Bits, station
     - Source
   * - ``weights_start``, ``smooth_pass``, ``weights_done``
     - front, front, weights
     - 1 each
     - 1 each
     - register
   * - ``size_log2``
     - front
     - 4
     - 4
     - register
   * - ``increment``
     - front
     - 16
     - 16
     - register
   * - ``noise_floor``
     - front
     - 2 x 44
     - 43
     - register, the noise sums raised for the reference (see Weights)
   * - ``pass_data``
     - front
     - 64
     - 32
     - hold memory read data, even or odd bank chosen by a register
   * - ``pass_read``, ``pass_bin``
     - weights
     - 1, 8
     - 1, 8
     - pass state gated with ``enable``, and a register
   * - ``weights_busy``
     - weights
     - 1
     - 1
     - pass state decoded
   * - ``score_walk``
     - front
     - 1
     - 1
     - register
   * - ``score_met``
     - weights
     - 1
     - 1
     - compare of the two score sums
   * - ``rotated_valid``, ``rotated_bin``, ``rotated_data``
     - weights
     - 1, 8, 64
     - 1, 8, 32
     - rotation CORDIC outputs and the bin beside them
   * - Total
     -
     - 260
     - 151
     -

``enable``, ``flush``, the clock and the reset go to both modules from ``kd_chest``. The width
check adds ``width_event`` (``kd_event_if.src``) to the ports of ``kd_chest``, which the top level
connects to the ``chest_event`` input of ``kd_ctl``. The
boundary is the one that ``kd_chest`` and ``kd_chest_weights`` had before the front was split
off, so it adds no register and no combinational path. The ports whose source is not a
register carry the same logic as before.

1 MHz
-----

A 1 MHz PPDU has four long training symbols. LTF1A and LTF1B are averaged as above and give the
timing offset s. The walk that follows rotates the A/B average by the slope of
(s + T_cp/4) samples and writes the rotated average back into the hold memory, so that it sits in
the window position of every later symbol. Only then is the offset sent, because ``kd_sync``
applies it from LTF1C on. That walk also writes the weights memory, but ``estimate_ready`` stays
low.

LTF1C is stored above the 16 words that a 32-point symbol uses, in the bank of the other bin
parity. Each LTF1D tone therefore reads the rotated A/B average of its bin from one bank and its
LTF1C tone from the other in the same cycle. The four are aligned to the largest block exponent
and averaged as (2 AB + C + D) / 4, which is written back for the final walk. That walk uses no
rotation, like the D-LTF walk. The noise sum is the difference energy of A and B plus that of C
and D, the first shifted to the final exponent. The pairs are differenced rather than the
four-symbol mean, so that a residual rotation between the two halves does not count as noise.
With two pairs the noise variance is S_c / (4 U), and U is 26.

Timing offset
-------------

The offset s is ``-round(angle * N / 2^16 + N / 8)``, where angle is the phase of the summed
correlation of bins 2m+1 and 2m (2 pi = 2^16) over every pair with both bins used. At 1 MHz an
offset below -8 is read 32 samples later, so that s covers -8 to 23. A coarse timing of 1.5 T_cp
(12 samples) early turns the A/B slope by half a turn, and LTF1C, which has a single guard
interval, needs that offset. It is clamped
to -128..127 and includes the delay centroid of the channel. One ``timing_offset.valid`` pulse is
sent per PPDU, with the tag of the LTF1 symbols.

Weights
-------

Each chain c gets a noise ratio r_c = sigma_q^2 / sigma_c^2, limited to 1, where q is the
reference chain (r_q = 1). A noise sum of zero counts as one, so no reciprocal is ever taken of
zero. Per bin, with the estimate H_c in FFT output units:

* the tone power is P = sum over c of ``r_c |H_c|^2``,
* the weight is w_c = r_c conj(H_c) / P, so one chain gives 1 / H,
* the CSI is P / sigma_q^2, the inverse noise variance of the combined tone in constellation
  units (sum over c of ``|H_c|^2 / sigma_c^2``).

The noise variance of a chain is sigma_c^2 = S_c / (2 U), where S_c is its difference energy and
U the number of used tones (56, 114 or 242 at 2, 4 and 8 MHz). At 1 MHz it is S_c / (4 U) with
U = 26 (see 1 MHz).

The reference chain must carry a signal, or the ratios of the other chains underflow to zero
and the weights of a live chain are lost. A chain that is switched off or not fitted gives
zeros, and so a noise sum of zero. The front therefore also sums the energy E_c of each chain's
averaged estimate over the used tones, restarted with every pair of symbols, and ranks the
chains as below. It raises the noise sum of every chain below the best rank present to at least
the smallest sum of that rank, and the weights pass takes the chain with the smallest sum it is
given as the reference.

.. list-table:: Rank of a chain for the reference
   :header-rows: 1

   * - Rank
     - Condition
   * - Live
     - 2 E_c > S_c with two symbols, 4 E_c > S_c with four (1 MHz)
   * - Silent
     - E_c = 0
   * - Other
     - neither

Noise alone leaves E_c = S_c / 4 with two symbols and S_c / 16 with four, so a chain is live
from an LTF SNR of about -3 dB (two symbols) or -1 dB (four). The reference is therefore the
chain with the smallest noise sum among the live chains, else among the others, else chain 0.
A chain whose sum was raised to the reference's gets a ratio of 1, as a quieter chain would.
The combinations of interest are as follows:

* A chain of zeros is silent, and its sum is raised to that of the live chain. Its weights are
  zero, and the other chains combine as if it were absent.
* A chain with a signal and no noise (a noiseless test input) is live, and with its sum of one
  it is the reference. The other chains' ratios fall to zero, and the CSI reads 65535.
* A chain with a small nonzero noise sum and no signal (a few LSB of noise) is not live. A
  live chain is the reference, and the quiet chain is weighted as if it had the reference's
  noise, which adds next to nothing to the combined tone.

With every chain of the reference's rank and every noisier chain weighted exactly, the combined
SNR is never below that of the best live chain alone. A chain that is quieter than the
reference but not live gets a ratio of 1 and is weighted less than maximal-ratio combining
would.

Width check
-----------

A PPDU of another width can pass the detector, and its SIG then has only a CRC to fail. The
estimator therefore scores the LTF1 estimate against the configured width's sequence during the
walk that follows the timing offset (the LTF1 walk, and the A/B walk at 1 MHz). The score is the
coherence of adjacent tones after the wipe-off:

    pair = sum over chains and adjacent used tones k - 1, k of Re(H[k] conj(H'[k - 1]))

    energy = sum over chains and used tones of abs(H[k])^2

where H is the rotated estimate of the walk and H' the left neighbour turned by pi/8 as for
smoothing, so that the remaining slope is the rounding of the offset (at most pi/N per tone). The
check passes when ``8 pair >= 3 energy``, a threshold of 3/8. When it fails, ``width_event``
pulses with ``EV_UNSUPPORTED`` and the PPDU's tag at the end of that walk. That is before the
first SIG tone at every width, and ``kd_ctl`` ends the PPDU and returns to listen.

With the right sequence the wiped-off tones follow the smooth channel, and the score is close
to the fraction of tones with a used left neighbour (24/26 at 1 MHz, 54/56 at 2 MHz) less the
noise. With another width's sequence the wiped-off tones carry the product of two sequences. For
a 2 MHz PPDU seen through a 1 MHz receiver (2 MHz tones 16 up or down from the 1 MHz tones), and
for a 1 MHz PPDU on either half of a 2 MHz channel, that product has an adjacent-tone coherence
of 0.04 on a flat channel. The energy ratio is taken over every adjacent pair rather than over
the pairs (2m, 2m + 1) of the timing offset, because on those pairs the product with the other
sequence shifted up by 16 tones has a coherence of 0.45. ``dv/unit/chest/score_study.py``
prints both figures.

The threshold was chosen from a floating-point study of the score on the two-tap channel of the
sensitivity runs (second tap at -10 dB one sample late), with the timing offset found, rounded
and applied as above. ``python3 dv/unit/chest/score_study.py`` prints the figures below, from
4,000 draws per own-width point and 2,000 per foreign point (half with the other PPDU 16 tones
up, half 16 tones down), seed 2.

.. list-table:: Score of the A/B average, ``dv/unit/chest/score_study.py``
   :header-rows: 1

   * - Case
     - SNR
     - One chain
     - Two chains
   * - Own 1 MHz LTF, lowest score
     - 1 dB / 3 dB
     - 0.324 / 0.530
     - 0.496 / 0.622
   * - Own 2 MHz LTF, lowest score
     - 1 dB / 3 dB
     - 0.498 / 0.654
     - 0.605 / 0.715
   * - 2 MHz PPDU at a 1 MHz receiver, highest score
     - 0 dB / 10 dB / 40 dB
     - 0.439 / 0.269 / 0.184
     - 0.321 / 0.241 / 0.182
   * - 1 MHz PPDU at a 2 MHz receiver, highest score
     - 0 dB / 10 dB / 40 dB
     - 0.362 / 0.312 / 0.161
     - 0.270 / 0.220 / 0.159

The sensitivity points lie about 1 dB above the floating-point 10 % SNR. For MCS 0 and MCS 10
that is above 3 dB with one chain and above 1 dB with two, where the lowest own score is 0.50 or
more. At 3/8 an own PPDU therefore passes at every sensitivity point, and a foreign PPDU fails
from about 8 dB SNR on. Below that a foreign PPDU can pass at times, and then the SIG CRC is the
only check left, as before. An own 1 MHz PPDU with one chain at 1 dB, below every sensitivity
point, can fail the check (lowest score 0.324). Note that a strongly frequency-selective channel
lowers the own score as well. The channel of ``unit/eq`` with taps at 0, 2 and 5 samples passes.
The 1 MHz check does not use LTF1C and LTF1D, because a 2 MHz PPDU has its SIG there, and
averaging it in only adds spread to the foreign score.

Weights interface
-----------------

Read data come exactly two cycles after ``read_enable`` (``READ_LATENCY``). ``kd_eq`` must read
only while ``estimate_ready`` is high, and the walk never writes the memory then, so a read
always returns ``read_valid``. ``kd_eq`` reads on every SIG and data tone, so this rests on the
order of the symbols. The SIG1 tones at 2, 4 and 8 MHz cannot come before the offset, which
leaves with ``estimate_ready``. The SIG1 tones after LTF1D at 1 MHz, the data after SIG-B of an
S1G_LONG PPDU and the data after a good SIG with smoothing rely on the real-time spacing of the
symbols instead (see Smoothing).

.. list-table::
   :header-rows: 1

   * - Field
     - Format
   * - ``weight_re[c]``, ``weight_im[c]``
     - signed mantissa W, saturated to +/-32767. The weight is W * 2^-(15 + T) relative to an
       estimate at ``estimate_exponent``.
   * - ``weight_shift``
     - T, the weight shift of this bin (0 to 15), half the reciprocal's exponent
   * - ``csi``
     - the CSI in Q10.6 (1.0 = 64), rounded, then packed as a 12-bit mantissa m (bits 11:0) and
       a 4-bit exponent e (bits 15:12) for a value of m * 2^e. Values below 4096 have e = 0 and
       keep every bit, and values of 2^27 or more read as 65535 (63 dB).
   * - ``estimate_exponent``
     - block exponent of the estimate, the larger of the two symbols
   * - ``estimate_tag``
     - PPDU tag of the symbols behind the estimate
   * - ``noise[15:10]``
     - exponent p of the reference chain's difference energy S
   * - ``noise[9:0]``
     - fraction f, so that S = (1 + f/1024) * 2^p

``kd_eq`` applies a weight to tones with block exponent e as
``sum_c(W_c x_c) >> (3 + T + estimate_exponent - e)``, which gives Q3.12. The ``noise`` field is
for observation and is not used by ``kd_eq``.

Smoothing
---------

With ``cfg.smoothing_enable`` and the SIG smoothing bit both set, each chain's estimate is
filtered with the taps (1, 2, 1) / 4 across adjacent used tones during the walk. A neighbour that
is unused (the band edge, DC, the 4 and 8 MHz null tones) is replaced by the centre tone.

The tone rotation of IEEE Std 802.11-2020, 23.3.7 (Mathematical description of signals), is
part of the estimated channel, so a neighbour across a change of the rotation is replaced by the
centre tone too. At 8 MHz the rotation is -1 from tone -64 up, so tones -65 and -64 are not
smoothed together. At 4 MHz it changes at DC, between unused tones, and at 1 and 2 MHz there is
none. The width check leaves out the same pair, and the pairs (2m, 2m + 1) of the timing offset
never straddle a change.

For S1G_SHORT and S1G_1M the SIG is not known when the LTF1 walk (the LTF1D walk at 1 MHz)
runs, so the first estimate is unsmoothed. When ``sig_result.done`` reports a good SIG with
smoothing for the same tag, the walk is run again from the held average with smoothing, and
``estimate_ready`` drops for about N + 40 cycles. The SIG must therefore be reported at least
that long before the first data tone. At 1 MHz the estimator must be enabled in the cycle of
``sig_result.done``, or the request is missed. For S1G_LONG the D-LTF walk is smoothed if the
SIG is known by then, and no second walk is run.

The estimate as seen by the data windows carries the phase slope of the T_cp/4 back-off (pi/8
per tone), which would lower the smoothed magnitude by (1 + cos(pi/8)) / 2 = 0.962 (0.34 dB) even
on a flat channel. The neighbours are therefore turned back by pi/8 before they are added. The
slope of the channel delay is not taken off.

Latency
-------

The offset leaves at the end of the LTF1 walk (the A/B walk at 1 MHz), together with the width
event. A walk takes about N + 40 cycles. ``unit/chest`` prints the offset's delay after the last
LTF1B tone for each case.
The reciprocal (``kd_recip``) returns the mantissa in Q1.15 (1.0 = 32768) and the exponent
floor(log2(x)) five cycles after its input, so that 1/x = mantissa * 2^-(15 + exponent). An input
of zero is treated as one.

Flush
-----

A ``flush`` clears the input pipeline, the sums, the state and the weights pass. The rotation
CORDICs and the reciprocal of the weights pass take the flush and drop their results in flight.

The vectoring CORDIC of the timing offset has no flush. Its angle is taken only in the angle
state that follows the last LTF1B tone, and a flush leaves that state. The next angle needs the
last tone of another LTF1B, at least N accepted tones (64 or more) later, while the CORDIC
empties in 16 enabled cycles. A disable without a flush holds the state and the CORDIC together,
so the angle still meets its own state.

.. list-table:: Checker assertions on the CORDICs
   :header-rows: 1

   * - Assertion
     - Requirement
   * - ``a_vector_start_empty``
     - The timing offset's CORDIC is empty when an angle starts.
   * - ``a_rotate_valid_after_flush``, ``a_recip_valid_after_flush``
     - No result of the weights pass leaves that entered before a flush.

The assertions run wherever the estimator is simulated with the checkers, in ``unit/eq`` and the
top-level tests. No unit bench flushes the estimator while the timing angle is in flight.

Area
----

The four-symbol average, the write-back of the A/B walk and the width check add the cells below.
They were measured by ``make synth-blocks PNR_BLOCK='kd_chest_%'`` on the estimator's layout
blocks, before (commit ``6f09510``) and after (commit ``d7a8957``). The width check's two
multipliers per chain are most of the growth. Every block meets the 32 MHz clock with more than
5.7 ns of setup slack.

.. list-table:: Cells after synthesis, ``make synth-blocks``
   :header-rows: 1

   * - Block
     - Before
     - After
   * - ``kd_chest_front_ap_pnr``
     - 12,735
     - 13,623
   * - ``kd_chest_weights_ap_pnr``
     - 33,067
     - 35,664
   * - ``kd_chest_front_sta_pnr``
     - 24,602
     - 24,541
   * - ``kd_chest_weights_sta_pnr``
     - 15,288
     - 16,889
   * - Estimator, access point
     - 45,802
     - 49,287 (+3,485)
   * - Estimator, station
     - 39,890
     - 41,430 (+1,540)

Verification
------------

``dv/unit/eq/tb_eq.sv`` runs the estimator together with ``kd_eq``. Its cases and checks are
described in the equalizer guide (``doc/eq.rst``), and it fails a case on any width event.

``dv/unit/chest`` runs the estimator alone on LTF1 tones that its own NumPy generator
(``gen.py``) writes, because the reference model has no 1 MHz format yet. Each case plays LTF1A
and LTF1B, and at 1 MHz waits for the timing offset before LTF1C and LTF1D, as ``kd_sync`` does.
The generator applies the tone rotation of each width. The bench requires one timing offset
with the generator's value (within one sample below 20 dB SNR), a width event exactly for the
foreign cases, a ready estimate, and a smoothed one after the SIG where the case reports one.
At 2, 4 and 8 MHz it also reads the weights of every SIG1 tone as ``kd_eq`` would at the
earliest, with the SIG1 burst started in the cycle after the offset, and requires the estimate
to be ready for each read and every read to return data. ``check.py`` reads the weights memory
back and requires sum_c(w_c H_c) = 1 against the generator's floating-point average (four
symbols at 1 MHz) within -30 dB on average and -15 dB on the worst tone. It also requires the
CSI to match sum_c(|H_c|^2 / sigma_c^2), with sigma_c^2 from the generator's symbol
differences, within 0.5 dB in the median and 1.5 dB on every tone, and to read 65535 where
that value is past the packed maximum.

.. list-table:: Cases of ``unit/chest``
   :header-rows: 1

   * - Case
     - Played
     - Expected
   * - ``w1_mrc``, ``w1_single``, ``w1_early``, ``w1_early_12``
     - 1 MHz LTF, 25 or 20 dB, timing error 2.2, -1.3, -5.2 and -12.2 samples
     - offset, no event, four-symbol weights
   * - ``w1_smoothing``
     - 1 MHz LTF, then a good S1G_1M SIG with smoothing
     - smoothed four-symbol weights from the second walk
   * - ``sta_w1_single``
     - 1 MHz LTF into the station build's estimator (128-bin maximum)
     - offset, no event, four-symbol weights
   * - ``w1_low_snr``, ``w1_low_snr_mrc``
     - 1 MHz LTF at 3 dB (one chain) and 0 dB (two chains)
     - no event
   * - ``w1_gets_2mhz_up``, ``w1_gets_2mhz_down``
     - 2 MHz PPDU at a 1 MHz receiver, LTF1C/D carrying its SIG, 25 and 12 dB
     - width event
   * - ``w2_gets_1mhz_up``, ``w2_gets_1mhz_down``
     - 1 MHz PPDU on the upper or lower half of a 2 MHz channel, 25 and 12 dB
     - width event
   * - ``w2_low_snr``, ``w4_low_snr``, ``w8_low_snr_mrc``
     - own LTF at 3, 3 and 0 dB
     - no event, weights
   * - ``w2_smoothing``, ``w4_smoothing``, ``w8_smoothing``
     - own LTF on a flat channel at 30 dB, then a good S1G_SHORT SIG with smoothing
     - smoothed weights, no smoothing across the 8 MHz rotation change
   * - ``w8_smoothing_two_taps``
     - as ``w8_smoothing`` with one chain on the two-tap channel
     - as ``w8_smoothing``
   * - ``w2_silent_chain0``, ``w2_silent_chain1``, ``w8_silent_chain1``, ``w1_silent_chain0``
     - own LTF on one chain, zeros on the other
     - weights and CSI of the live chain alone
   * - ``w2_faint_chain0``
     - own LTF on chain 1, noise of 0.25 LSB rms and no signal on chain 0
     - weights and CSI of chain 1
   * - ``w4_noiseless_chain1``
     - own LTF on both chains, chain 1 without noise
     - weights of chain 1, CSI at 65535

You run it as the test runner does, with
``python3 dv/run_tests.py --build build/test --only 'unit/chest$'``. The bound checker
``kd_chest_check`` asserts that weight reads only meet a complete estimate and never a walk
write, that read data return two cycles after the request, and that the timing offset is a
single pulse.

The estimator's mutants M04 and M19 survive their test and are proven equivalent on copies of
the mutated expressions in ``dv/mutants/equivalence`` (``m04.sv``, ``m19.sv``). You run the proof
as ``python3 dv/mutants/equivalence/prove.py m04 m19``, and ``make mutants`` runs it for them.
