Equalizer
=========

``kd_eq`` equalizes the SIG and data symbols with the weights of ``kd_chest``, tracks the pilot
phase, estimates the noise from the pilot residuals and hands tones to the demapper in
interleaver column order. It takes FFT tones tagged SIG1 to SIG6 and DATA. SIG3 to SIG6 occur
at 1 MHz only, and the 1 MHz differences are described under 1 MHz below.

Pass 1
------

For every tone, the weights of its bin are read from ``kd_chest``, the chains are combined, the
result is scaled to Q3.12 and written with its CSI into one bank of a ping-pong tone buffer. The
buffer keeps the estimator's CSI format (12-bit mantissa and 4-bit exponent, see
``doc/chest.rst``), so the pilot fit, the noise update, the SNR and pass 2 see CSI above 30 dB. A
tone whose tag differs from ``estimate_tag`` gets a CSI of zero. The next symbol must not start
until the last tone of the previous one has left the four-stage input pipeline, which the FFT
guarantees by its gap between windows.

When the last tone is written, the symbol waits for its pilot fit. SIG symbols go ahead at once.
A data symbol waits until ``sig_result.done`` has reported a good SIG whose ``ctx.tag`` matches
the tag of the symbols, because the context gives the traveling-pilot flag, the guard interval,
the symbol count and the modulation. The wait must end before the last tone of the next symbol
is written, or that symbol would be lost. At every width this leaves one symbol period (about
1,150 cycles) after the first data symbol for the SIG to be decoded.

Reads after a walk
------------------

Pass 1 reads the weights of every SIG and data tone in the cycle that the tone arrives, and the
tone port cannot be held, so the estimate must be ready by then (``a_weights_ready``). Three walks
of ``kd_chest`` end shortly before such a tone: the LTF1D walk at 1 MHz before SIG1, the D-LTF
walk of an S1G_LONG PPDU before data symbol 0, and the smoothing walk that a good SIG of an
S1G_SHORT or S1G_1M PPDU starts before data symbol 0. Nothing holds the tones for them. Their
margin follows from fixed cycle counts instead.

``kd_sync`` places consecutive windows T_s apart, which is 1,280 cycles at every width, and each
burst ends with the last sample of its window. The first tone of a symbol therefore comes
1,281 - N cycles after the last tone of the symbol before it. Data symbol 0 has the normal guard
interval in a short-GI PPDU too, and the timing offset moves every window from SIG1 on (from
LTF1C on at 1 MHz) alike, so neither the guard interval nor the window placement changes this
spacing. A window comes early against the previous one only if that one started late, and the
bursts before these symbols wait for nothing that comes late: the timing offset reaches
``kd_sync`` long before the LTF1C window is due (see ``doc/sync.rst``), and the ``format_valid``
that the D-LTF burst waits for comes from the SIG2 fit, two symbols before the D-LTF window ends.

The LTF1D and D-LTF walks start 5 cycles after the last tone of LTF1D or SIG-B and take N + 40
cycles. The smoothing walk starts 2 cycles after ``sig_result.done``, which comes D cycles after
the last tone of SIG2 (SIG6 at 1 MHz), and takes N + 40 cycles as well. The margin between the end
of the walk and the first tone of the next symbol is thus 1,236 - 2N cycles after the LTF1D and
D-LTF walks and 1,239 - 2N - D cycles after a smoothing walk.

.. list-table:: Cycles from the end of a walk to the first tone that reads it
   :header-rows: 1

   * - Walk
     - 1 MHz
     - 2 MHz
     - 4 MHz
     - 8 MHz
   * - LTF1D, before SIG1
     - 1,172
     - none
     - none
     - none
   * - D-LTF, before data symbol 0
     - none
     - 1,108
     - 980
     - 724
   * - Smoothing, before data symbol 0
     - 1,092
     - 1,001
     - 816 (bound)
     - 456
   * - D, SIG result after the last SIG tone
     - 83
     - 110
     - 167
     - 271

The figures were measured in the top-level tests ``smoothing_on``, ``smooth_rotation_w8``,
``w4_mcs0_long``, ``tp_wrapped_w4``, ``sweep_w8_mcs5_9``, ``w8_mcs9_sgi``, ``w1_early_timing``
and ``w1_ampdu_tp`` (this one also with ``+ctrl_set=8``, so that the 1 MHz PPDUs smooth), with
``dv/unit/eq/kd_eq_walk_probe.sv`` added to the bench's file list (see Running a test in
``doc/testbench.rst``). The probe prints the margin of every symbol that follows a walk and D of
every SIG. Each figure was the same in every PPDU of its width and agrees with the formulas above.
No top-level test smooths at 4 MHz, so that figure is the formula with the D measured at 4 MHz.
A smoothing walk is safe as long as D stays below 1,239 - 2N cycles (727 at 8 MHz).

Pilot fit
---------

The pilots of a data symbol are multiplied by their value P_n p_(n+2) (Psi with the pilot-count
rotation and the 127-entry polarity sequence, with wrap) and their phase is measured by a
vectoring CORDIC. The residual against the previous polynomial q_n feeds the least-squares sums,
and the affine fit r_(n+1) is solved with one reciprocal of the sums' determinant, so that
q_(n+1) = q_n + r_(n+1). Each pilot is weighted by its CSI, as in the model, because the phase
noise of a pilot is inverse to its CSI. The weight is the CSI mantissa shifted by the pilot's
exponent below the largest exponent of all the symbol's pilots, at least 1, so weights keep 12 bits
relative to the strongest pilot and do not depend on the order in which the pilots are listed.
That exponent is known only once the last pilot has been read, so the sums take the pilots in
order from then on, and the pilots whose angle has already left the CORDIC are taken from the
registers that the noise step reads. This costs P - 4 cycles at 4 and 8 MHz (2 and 4) and none at
1 and 2 MHz. With it, the 8 MHz MCS 9 PPDU with short GI took 732 cycles against the limit of 768
in ``make latency`` run with ``TARGET_ARGS='--builds ap --widths 8 --mcs 9 --coding bcc'``. The
first data symbol of an S1G_SHORT PPDU starts from the phase of SIG2 and a slope of zero, and that
of an S1G_LONG PPDU from zero, because the estimate was replaced.
Traveling-pilot patterns are read from the table between symbols (pattern n mod the pattern
count), and traveling pilots are expected at amplitude 1.5. The pilots of a pattern may be listed
in any tone order, and pilot k of the pattern carries pilot value k.

SIG1 and SIG2 are not fitted. The common phase of a SIG symbol is the angle of the CSI-weighted
sum of its pilots, each multiplied by its value, over every subchannel copy, and the slope is
zero. This is the rule of the model. Unlike a weighted mean of the pilot angles, the sum does not
wrap at 180 degrees, and a weak pilot with a wrong phase moves the result only by the share of its
weighted value in the sum. The pilots are weighted by their full-range CSI and summed as they are
read, in ``kd_eq_sig_sum``. The sum is then scaled down so that its larger part has at least 14
significant bits, and the vectoring CORDIC, which a SIG symbol does not use for its pilots, takes
its angle. The phase is set to that angle, not added to the previous one. An affine fit is not
used because a SIG symbol has only four pilots per subchannel, and one faded pilot would tilt the
whole symbol.

On SIG2 the real and imaginary energies of the data tones are compared. More real energy means
BPSK, so the PPDU is S1G_LONG and ``status.format`` is FMT_LONG. ``format_valid`` pulses when the
phase of SIG2 is known.

Noise update
------------

After the fit of a data symbol, the error of each pilot against the new polynomial is split into
an arc part (magnitude times phase error, the error clamped to pi/4) and a radial part (magnitude
minus the expected pilot magnitude). Their squares, weighted by the pilot's full-range CSI, are
summed over the data symbols of the PPDU. The fit takes two of the 2P real degrees of freedom of
a symbol with P pilots and the radial part none, so the degrees of freedom grow by P - 1 per
symbol. The scale is the ratio of the expected to the measured energy, so a symbol's ``scale``
uses every data symbol up to and including it. The sums restart at SIG1 and at the first data
symbol.

The scale is unsigned with 8 integer and 24 fraction bits, and it saturates at 256. A pilot that
carries an interferer can measure a noise far above the LTF noise, more than 24 dB above it when
the LTF SNR is high. The 24 fraction bits keep such a scale from rounding to zero, and even a
saturated energy sum leaves a scale of more than 30 LSB, so a corrupted pilot costs SNR but never
clears the weights of a symbol.

The error of the channel estimate scales with the tone's amplitude, so a traveling pilot at 1.5
carries 2.25 times the estimate error of a unit data tone. With traveling pilots the excess,
(1.5^2 - 1) times the estimate's share of the LTF noise per degree of freedom, is taken off the
energy before the ratio (a share of 1/2 for two averaged LTF symbols, 3/16 when the estimator
smoothed). The smoothing is that of the estimate that equalized the symbol, taken from
``weights.estimate_smoothed`` when the symbol starts pass 1, so an S1G_SHORT estimate smoothed
again after the SIG counts as smoothed, and the SIG smoothing bit alone does not. At most seven
eighths of the energy is taken off.

Pass 2
------

Pass 2 starts as soon as the phase polynomial of the symbol is fitted and the previous pass 2 has
finished, so it does not wait for the noise update or the drift. The noise update delivers the
symbol's ``scale`` before pass 2 reads the first tone, and the checker asserts that no beat is
queued before it. Pass 2 reads data tone rho * c + b for b = 0 to rho - 1 and c = 0 to N_COL - 1
(rho = 4, 6, 9 at 2, 4, 8 MHz, and rho = 3 with 16 columns for the SIG). Data tones are mapped to
bins by skipping the pilots. When pass 2 starts, each pilot gets a threshold, its used-tone index
less the number of the symbol's pilots below it, and a data tone moves up by one for every threshold
at or below its index. Each tone is rotated by -q_(n+1)(k). SIG1 and the SIG2 of S1G_SHORT are also
turned by -90 degrees, so that the demapper sees BPSK. As a tone is read, its full-range CSI is
multiplied by the scale of its symbol, rounded to Q10.6 and saturated at 65535, which makes it the
tone's inverse noise variance. A SIG symbol has a scale of 1.0, so its tones keep the estimator's
CSI, saturated. At 4 and 8 MHz the SIG copies of each subchannel are combined with CSI weights. The
beat carries sum(CSI_i * z_i) / sum(CSI_i), within one LSB, and a CSI of sum(CSI_i) saturated to
65535. A SIG tone whose copies are all above 30 dB therefore carries a CSI of 65535, as at 2 MHz.
The division uses a pipelined reciprocal with a 16-bit mantissa. A single copy (2 MHz and every data
tone) is not divided and does not wait for the reciprocal.

The hand-over to the demapper is on the receiver's latency path. Every data beat carries the scale
in its CSI, so pass 2 of a data symbol issues its first read in the cycle that the noise step
delivers the scale. The rotation CORDIC runs eight iterations per cycle, so the tone reaches the
output queue five cycles after its read.

A ``flush`` clears every valid of pass 1, the fit and pass 2, the output queue included, and the
flush input of each CORDIC and reciprocal empties its pipeline. After a flush no beat leaves
until a new symbol has arrived, and the checker asserts this.

Output
------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``re``, ``im``
     - Q3.12, saturated to +/-32767
   * - ``csi``
     - Q10.6, the estimator's CSI times the scale of the symbol, saturated at 65535, 0 for a tone
       without its own estimate
   * - ``modulation``
     - BPSK for the SIG, ``sig_result.ctx.modulation`` for data
   * - ``sig_mode``, ``symbol_last``, ``tag``
     - as received

A beat's ``csi`` / 2^6 is the inverse noise variance of the tone in constellation units. It is
formed from the full-range CSI before the saturation, so it is capped at 30.1 dB whatever the
scale. A 32-beat output queue absorbs backpressure, and pass 2 issues reads only while the queue has
room.

Status
------

``quality_valid`` pulses after the fit of data symbol ``n_sym - 1``.

.. list-table::
   :header-rows: 1

   * - Result
     - Definition
   * - ``snr``
     - 10 log10(mean data-tone CSI * scale of the last symbol), unsigned Q6.2, with the
       full-range CSI. The mean runs over every data tone of the PPDU. The logarithms are taken in
       base 2 with eight fraction bits, the fraction f corrected by 0.3466 f (1 - f).
   * - ``sfo``
     - (slope of the first data symbol - slope of the last) / (n_sym - 1) in ppm, signed Q8.8,
       with a slope of 2 pi per subcarrier per symbol equal to N / (N + G) * 10^6 ppm (G = T_cp,
       or N/8 with short GI). A fast receiver clock gives a positive value. With one data symbol
       it is zero.

The SNR is defined, with its tolerance, in ``doc/interface.rst`` (``rxv_snr``). Against the same
rule computed in floating point on the same tones, the scale is within 0.2 dB (the fixed-point error
of the noise update), the ``csi`` of a data beat within 0.2 dB of the estimator's CSI times that
scale, and ``snr`` within 0.3 dB (three logarithms within 0.05 dB each and the Q6.2 rounding), each
plus 10 log10(1 + 10^((SNR - 60) / 10)), because the quantization noise of the formats (below -60 dB
of a unit tone, see the testbench below) adds to the noise that the pilots measure. At 50 dB this
term is 0.41 dB. The slope difference uses two symbols only, so ``sfo`` is noisy on short PPDUs.

Structure
---------

``kd_eq`` only connects its stages, each of which is a module in a file of its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kd_eq_combine``
     - Input pipeline, weight read, chain combining and scaling to Q3.12, and the symbol in pass 1
   * - ``kd_eq_buffer``
     - Ping-pong tone buffer with one read port for the pilot fit and one for pass 2
   * - ``kd_eq_rotation``
     - Weighted sums of squares of the SIG data tones and the rotation test
   * - ``kd_eq_schedule``
     - Hold of a written symbol until its fit, pilot sequences, traveling-pilot prefetch, the
       pass-2 queue with its noise scale, and ``unit.idle``
   * - ``kd_eq_pilot``
     - Pilot fit, SIG common phase (with the pilot sum in ``kd_eq_sig_sum``) and noise update
   * - ``kd_eq_reorder``
     - Pass 2 and the output queue
   * - ``kd_eq_quality``
     - Format and quality report on ``status``

The stages are cut at registers. A few signals leave a stage without a register of their own:
the fit request and the state strobes of ``kd_eq_schedule``, the read data of the tone buffer, the
weight and pattern reads, and ``unit.idle``. Each stage decodes the start of a symbol from the tone
port itself, so that no start strobe passes through another stage.

1 MHz
-----

A 32-point symbol selects the 1 MHz mode. The width follows from the symbol size, so no
configuration is read. The 24 data tones and the pilots at -7 and 7 use the same tone buffer,
pass 1 and pass 2 as the other widths.

Each of the six SIG symbols is corrected by its common phase only, the angle of the
CSI-weighted pilot sum with pilot values p_i on tone -7 and -p_i on tone 7 for SIG symbol i
(signs swapped for odd i). No rotation test is made and no quarter turn is applied, because
every 1 MHz SIG symbol is BPSK. ``status.format`` reports FMT_1M after SIG2. Pass 2 reads a SIG
symbol like a data symbol, in the order of the 1 MHz interleaver (rho = 3 and 8 columns).

Data symbol n carries p_(n+6) on tone -7 and -p_(n+6) on tone 7 for even n, with the signs
swapped for odd n. With two pilots the affine fit is exactly determined, so it cannot be trusted
for the slope of a single symbol. The fit is solved as at the other widths, and then:

* the slope moves by one eighth of the fitted slope step, which makes a first-order loop filter
  across symbols,
* the common phase step is solved again through the CSI-weighted centroid of the two pilots
  against that slope step s, as (sum_phi - s * sum_k) / sum_weight, with a second pass through
  the shared reciprocal.

The first data symbol starts from a phase and slope of zero, as in the model. The 24-bit slope
accumulator covers the slope of a 684-symbol PPDU at 25 ppm (about 1.75 rad at tone 13) many
times over. The loop lags a constant drift by about eight symbols of slope change, so
``sfo`` is taken from the unfiltered slopes (the slope before the update plus the fitted step)
of the first and last data symbols.

The noise update uses the errors of both pilots against the reduced fit. The two radial parts
are left in full and the arc parts keep (1 - 1/8)^2 / 2 of their energy, so a symbol adds 11/8
complex degrees of freedom, counted in eighths. The sums start from the LTF1 estimate as four
such symbols of noise at the LTF level, so a short PPDU still has a scale near 1. With
traveling pilots the estimate's share of the LTF noise is 1/4 for four averaged symbols (6/64
when smoothed).

Traveling pilots use pattern n mod 13 of the table row ``width_index(BW_1MHZ)``, and pass 2 skips
the two current pilots when it maps data tones to bins.

At 2, 4 and 8 MHz the column order of pass 2 is also the order of the LDPC tone mapper, because
D_TM equals rho there. At 1 MHz D_TM is 8, so for a PPDU whose ``sig_result.ctx.ldpc`` is set,
pass 2 reads data tone 8 c + b for b = 0 to 7 and c = 0 to 2 instead.

Testbench
---------

``dv/unit/eq/tb_eq.sv`` runs ``kd_chest`` and ``kd_eq`` on FFT-domain tones written by
``dv/unit/eq/gen.py``, with random backpressure on ``out``. Each case has its own instance and
its own traveling-pilot table, and all run at once. A pattern lists its pilots in ascending tone
order unless stated. The tones carry a channel (three taps unless stated), a timing error, a
phase drift of 0.05 rad per data symbol unless stated, the phase slope of a -50 ppm sampling
offset unless stated, and noise. The SIG is reported 400 cycles after its last symbol (SIG2, or
SIG6 at 1 MHz).

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``w2_short``
     - 2 MHz S1G_SHORT, one chain, 6 data symbols, noise 40 dB below a unit tone
   * - ``w8_long_mrc``
     - 8 MHz S1G_LONG, two chains, 4 data symbols, D-LTF re-estimation
   * - ``w2_multipath``
     - 2 MHz, one chain, taps 1.0 and 0.7 one sample apart
   * - ``w4_short_mrc``
     - 4 MHz, two chains (gains 1.0 and 0.6), noise 20 dB below a unit tone
   * - ``w2_traveling``
     - 2 MHz, 16 data symbols with the table's traveling-pilot patterns, noise 20 dB below a
       unit tone
   * - ``w2_flush``
     - flush in mid-symbol, then a checked pass
   * - ``w8_flush_rotate``
     - 8 MHz, two chains, a flush while pass 2 of a data symbol has rotations in flight, then a
       checked pass. Any beat between the flush and the next tone fails the case.
   * - ``w8_low_snr``, ``w8_traveling_low_snr``
     - 8 MHz, one chain, 12 data symbols, fixed or traveling pilots, SNR about 10 dB
   * - ``w2_traveling_clean``
     - 2 MHz, 16 data symbols with traveling pilots, SNR about 40 dB
   * - ``w2_clean``
     - 2 MHz, 16 data symbols, SNR about 50 dB
   * - ``w2_enable_hold``
     - a first pass, then a checked pass with enable low for 300 cycles after each data symbol
   * - ``w2_reset``
     - reset of both units in mid-symbol, then a checked pass
   * - ``sta_w4_short``
     - station parameters (one chain, 128-point maximum), 4 MHz
   * - ``w2_data_noise``
     - data noise four times the LTF noise, 12 data symbols, +25 ppm, smoothing on
   * - ``w2_traveling_sig_smoothing``
     - 2 MHz, 16 data symbols with traveling pilots, noise 20 dB below a unit tone, the SIG
       smoothing bit set and smoothing off in the configuration, so that the estimator does not
       smooth
   * - ``w2_faded_sig_pilot``
     - 2 MHz, the channel on pilot 7 lowered by 8 dB and the value of that pilot turned by
       3 rad in both SIG symbols
   * - ``w1_clean``
     - 1 MHz, one chain, six SIG symbols and 16 data symbols, no sampling offset, SNR about
       50 dB
   * - ``w1_sfo_mrc``
     - 1 MHz, two chains, 40 data symbols, +25 ppm, a phase drift of 0.2 rad per data symbol,
       noise 30 dB below a unit tone
   * - ``w1_traveling``
     - 1 MHz, one chain, 30 data symbols with traveling pilots, noise 30 dB below a unit tone
   * - ``w1_long``
     - 1 MHz, one chain, 684 data symbols (the longest PPDU) with traveling pilots, -25 ppm,
       noise 30 dB below a unit tone
   * - ``w1_ldpc``
     - 1 MHz, one chain, 12 data symbols of an LDPC PPDU, expected in the order of the LDPC
       tone mapper, noise 30 dB below a unit tone
   * - ``w2_traveling_descending``, ``w1_traveling_descending``
     - 2 or 1 MHz, one chain, 3 data symbols with traveling pilots, each pattern listed from its
       highest tone down, noise 30 dB below a unit tone
   * - ``w4_traveling_wrapped``, ``w8_traveling_wrapped``
     - 4 or 8 MHz, one chain, 3 data symbols with traveling pilots, each half of pattern m
       turned by 1 + m mod (P/2 - 1) places for P pilots, as where a pilot of the standard's
       tables wraps within its segment, noise 30 dB below a unit tone
   * - ``w8_pilot_tone``
     - 8 MHz, one chain, 4 data symbols, noise 53 dB below a unit tone, and a tone of amplitude
       0.4 on pilot +75, 0.05 subcarrier spacings off its bin
   * - ``w2_traveling_pilot_tone``
     - 2 MHz, one chain, 8 data symbols with traveling pilots, noise 50 dB below a unit tone, and
       a tone of amplitude 0.4 on tone -28, a pilot of the first pattern
   * - ``w1_pilot_tone``
     - 1 MHz, one chain, 6 data symbols, noise 55 dB below a unit tone, and a tone of amplitude
       0.25 on pilot 7
   * - ``w4_selective``, ``w8_selective``
     - 4 or 8 MHz, one chain, 12 data symbols with fixed pilots, a four-tap channel (up to 14
       samples at 4 MHz, 11 at 8 MHz) under which the pilots read last are 10 to 20 dB stronger
       than those read first, noise 30 dB below a unit tone

A tone is added to its bin in every symbol with the phase that it has at the symbol's first
sample, the two LTF1 windows following each other without a guard interval.

``gen.py`` also runs the model's floating-point equalizer (``kdmodel.rx``: its chain weights,
combining and CSI-weighted pilot fit, with the estimator's smoothing where the case smooths) on
the same quantized tones, and applies the noise rule above to its pilots in floating point. It
runs the model's SIG equalizer on the SIG symbols with the unsmoothed estimate, which is the one
that the SIG symbols see.
``dv/unit/eq/check.py`` reads the beats and status of the checked pass of each case (the only
pass, or the second) and checks:

* every SIG decision,
* the common phase of each SIG symbol, as the angle of the sum over its beats of the beat times
  the conjugate of the model's equalized SIG tone, within 1 degree of zero,
* the data EVM against the model's on the same tones, with the allowed fixed-point loss below,
* no SIG beat with a CSI of 0, and the median ratio of the SIG CSI to the saturated sum of the
  copies' channel power over the LTF noise, within four standard deviations of the LTF noise
  estimate plus 0.5 dB,
* on tones whose CSI is below 4.0 (256 LSB), the mean difference of the data beat's ``csi`` to the
  model's CSI times the logged noise scale within a quarter LSB, because the Q10.6 rounding has no
  bias and the other fixed-point errors are far smaller there (in cases with at least 100 such
  tones),
* exactly one timing offset, equal to the one ``gen.py`` derives from the channel,
* exactly one format report, with the sent format,
* the ``csi`` of the data beats of the last symbol against the tone's inverse noise, saturated
  (median of the ratio in dB),
* the ``csi`` of the data beats of the last symbol against the model's CSI times the logged noise
  scale of the symbol (median of the ratio in dB), and the logged noise scale against the
  floating-point rule, both within the limit given under Status. The bench logs the scale of
  every data symbol from inside ``kd_eq``, because the beats carry it only within ``csi``.
* ``snr`` within the ``rxv_snr`` tolerance of ``doc/interface.rst`` of the mean per-tone SNR that
  the bench added, and against the floating-point rule within the limit given under Status,
* ``sfo`` against the sampling offset of the case, and against the model's fitted slopes within
  2 ppm.

A tone on a pilot adds to the noise that the LTF and the pilots measure, beyond the noise that
the bench added. For the cases with a tone, the SIG CSI is therefore checked only for zeros, and
the data ``csi``, ``snr`` and ``sfo`` are held to the floating-point rule and the model's slopes
only.

The per-tone SNR that the bench expects counts the noise of the estimate as well as the noise
of the data symbol, because both reach an equalized tone (half the LTF noise from the two averaged
symbols, and 6/16 of that with smoothing). The SFO limit is four standard deviations of the slope
difference (from the pilot phase noise and spread) plus 2 ppm. ``gen.py`` writes the limits of
each case to ``<case>.limits``.

The allowed fixed-point loss is the quantization noise of the unit's formats, taken as -60 dB of
a unit tone, the SQNR that the FFT guarantees (Q3.12 tones add -79 dB, 16-bit weight mantissas
and 16-bit angles less). Such noise can at most add its RMS amplitude to the RMS error, so the
RMS error of the equalized tones must stay below the model's RMS error plus 10^(-60/20).

The bench itself checks that weight data come only two enabled cycles after a read, that the
weights are never written while ``estimate_ready`` is high, that no case fails the estimator's
width check (every case plays its own width), and that a first pass cut by a flush or
reset reports no quality (the enable-hold case, whose first pass is whole, reports one).

The bound checker ``kd_eq_check`` asserts the symbol spacing, that no symbol is dropped while a
fit is in progress, that pass 1 never writes a bank that the fit, the queue or pass 2 holds, that
the SIG context of the PPDU is known before a data symbol is fitted, that the CORDIC takes the SIG
pilot sum only after the last pilot was added, that the fit sums no pilot of a data symbol while
pilots are still being read, that a SIG symbol leaves the slope at zero, that
weights are read only against a complete estimate, that the scale of a data symbol reaches pass 2
before its first beat is queued, that pass 2 holds no beat between its read and its output queue
once it is idle, and that output beats hold until taken or flushed.