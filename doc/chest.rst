Channel estimator
=================

``kd_chest`` turns the two LTF1 symbols into the timing offset, the per-chain noise and the
combining weights that ``kd_eq`` reads. For S1G_LONG it repeats the estimate on D-LTF and SIG-B.
It takes FFT tones tagged LTF1A, LTF1B, D-LTF and SIG-B and ignores every other tag.

Operation
---------

The LTF sequence (HT-LTF at 2 MHz, VHT40 and VHT80 LTF at 4 and 8 MHz) is wiped off each tone as
it arrives. The first symbol of a pair (LTF1A or D-LTF) is held in a second memory, split into
even and odd bins, so that the weights memory sees one write per tone. When the second symbol
arrives, both are aligned to the larger block exponent, averaged and written back into the hold
memory. The difference of the two symbols gives each chain's noise sum over the used tones.
Adjacent even and odd bins arrive N/2 apart in bit-reversed order, and their correlation gives
the timing offset.

After the last LTF1B tone the unit sends the offset on ``timing_offset`` and then walks the bins
once. Each averaged estimate is rotated by the phase slope of (s + T_cp/4) samples, optionally
smoothed, combined into maximal-ratio weights with per-chain noise, and written to the weights
memory. ``estimate_ready`` rises when the walk is complete. D-LTF and SIG-B repeat the same steps
without a rotation and without a timing offset, and replace the estimate. ``estimate_ready`` is
low from the first LTF1A tone and during every walk.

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
     - noise sums, a sum of zero replaced by one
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
   * - Total
     -
     - 185
     - 108
     -

``enable``, ``flush``, the clock and the reset go to both modules from ``kd_chest``. The
boundary is the one that ``kd_chest`` and ``kd_chest_weights`` had before the front was split
off, so it adds no register and no combinational path. The ports whose source is not a
register carry the same logic as before.

Timing offset
-------------

The offset s is ``-round(angle * N / 2^16 + N / 8)``, where angle is the phase of the summed
correlation of bins 2m+1 and 2m (2 pi = 2^16) over every pair with both bins used. It is clamped
to -128..127 and includes the delay centroid of the channel. One ``timing_offset.valid`` pulse is
sent per PPDU, with the tag of the LTF1 symbols.

Weights
-------

Each chain c gets a noise ratio r_c = sigma_q^2 / sigma_c^2, where q is the chain with the
smallest noise sum (r_q = 1, and every ratio is at most 1). A noise sum of zero counts as one.
Per bin, with the estimate H_c in FFT output units:

* the tone power is P = sum over c of ``r_c |H_c|^2``,
* the weight is w_c = r_c conj(H_c) / P, so one chain gives 1 / H,
* the CSI is P / sigma_q^2, the inverse noise variance of the combined tone in constellation
  units (sum over c of ``|H_c|^2 / sigma_c^2``).

The noise variance of a chain is sigma_c^2 = S_c / (2 U), where S_c is its difference energy and
U the number of used tones (56, 114 or 242 at 2, 4 and 8 MHz).

Weights interface
-----------------

Read data come exactly two cycles after ``read_enable`` (``READ_LATENCY``). ``kd_eq`` reads only
while ``estimate_ready`` is high, and the walk never writes the memory then, so a read always
returns ``read_valid``.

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
     - exponent p of the quietest chain's difference energy S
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

For S1G_SHORT the SIG is not known when the LTF1 walk runs, so the first estimate is
unsmoothed. When ``sig_result.done`` reports a good SIG with smoothing for the same tag, the walk
is run again from the held average with smoothing, and ``estimate_ready`` drops for about N + 40
cycles. The SIG must therefore be reported at least that long before the first data tone. For
S1G_LONG the D-LTF walk is smoothed if the SIG is known by then, and no second walk is run.

The estimate as seen by the data windows carries the phase slope of the T_cp/4 back-off (pi/8
per tone), which would lower the smoothed magnitude by (1 + cos(pi/8)) / 2 = 0.962 (0.34 dB) even
on a flat channel. The neighbours are therefore turned back by pi/8 before they are added. The
slope of the channel delay is not taken off.

Latency
-------

At LTF1B the offset leaves about 25 cycles after the last tone. A walk takes about N + 40 cycles.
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

Verification
------------

``dv/unit/eq/tb_eq.sv`` runs the estimator together with ``kd_eq``. Its cases and checks are
described in the equalizer guide (``doc/eq.rst``). The bound checker ``kd_chest_check`` asserts
that weight reads only meet a complete estimate and never a walk write, that read data return
two cycles after the request, and that the timing offset is a single pulse.

The estimator's mutants M04 and M19 survive their test and are proven equivalent on copies of
the mutated expressions in ``dv/mutants/equivalence`` (``m04.sv``, ``m19.sv``). You run the proof
as ``python3 dv/mutants/equivalence/prove.py m04 m19``, and ``make mutants`` runs it for them.
