STF detector (kd_det)
=====================

``kd_det`` finds the short training field while the receiver listens. It correlates the received
signal with itself one STF period earlier, normalizes the correlation by the power over the same
window, and reports the end of the STF, a coarse CFO and the normalized peak. It updates only
while its enable is high, which ``kd_ctl`` grants in LISTEN.

The detector reads every sample it uses from the sample ring through its read port, four samples
per word. It does not take sample values from ``samples``; it uses the strobe and the index only to
know which ring words are complete and to which block the gain range of each sample belongs. A
word is processed once its last sample has arrived, at one sample per cycle.

Correlation and power
---------------------

The lag L is one STF period, T_u/4, which is 8 us at every width. The correlation window is the
whole overlap of the STF with itself delayed by L: 9 L samples for the ten periods of the STF at 2,
4 and 8 MHz, and 19 L samples for the twenty periods of the 1 MHz STF (160 us).

.. list-table::
   :header-rows: 1

   * - Width (``cfg.bw``)
     - L (samples)
     - Window (samples)
     - Block (samples)
     - Cycles per sample
   * - 1 MHz
     - 8
     - 152
     - 16
     - 32
   * - 2 MHz
     - 16
     - 144
     - 16
     - 16
   * - 4 MHz
     - 32
     - 288
     - 32
     - 8
   * - 8 MHz
     - 64
     - 576
     - 64
     - 4

A width that the build does not receive (16 MHz, and 8 MHz in the station build) is treated as
the build's widest. Both builds receive 1 MHz. For each sample n the detector keeps
these running sums over both chains, with W the window:

* C(n), the sum over k from n - W + 1 to n of x[k] conj(x[k - L]),
* P(n), the sum of \|x[k]\|^2 over the same k,
* E(n), the early power, the sum of \|x[k]\|^2 over three blocks. A block is one period, and two
  periods (16 us) at 1 MHz, so that the early blocks keep their place in time. Blocks are aligned
  to multiples of their length, and with b the block of sample n, the early blocks are b - 13 to
  b - 11. At the STF's last sample they lie within the 4 blocks before the STF (64 us at 1 MHz,
  32 us at the other widths).

The running sums add the newest product and subtract the one that leaves the window, so the ring
is read at lags 0, L, W and W + L, which is four words per four samples.

Peak qualification
------------------

A sample qualifies when all of these hold:

* the window is complete (``ready``),
* P >= 8 LSB^2 for every 16 samples of a block (8 LSB^2 at 1 and 2 MHz, 16 at 4 MHz and 32 at
  8 MHz) and 256 \|C\| >= ``cfg.det_threshold`` x P, so the threshold is a Q0.8 fraction of
  \|C\|/P, and a window of zeros or of sparse codes below the least power never passes,
* 10 log10(P) - 10 log10(sum over c of T_c) - R >= ``cfg.det_rise_db``, evaluated in quarter
  decibels with powers in LSB^2, where T_c is the early power E_c of chain c referred to the gain
  of the window (Gain steps below), and R the ratio of the window to the early blocks,
  10 log10(3) at 2 to 8 MHz and 5.0 dB at 1 MHz (152 against 48 samples, 5.01 dB).

The magnitude is approximated as max(h, 7/8 h + 1/2 l), with h and l the larger and smaller of
\|Re C\| and \|Im C\|. It is between 3 % low and 1 % high.

The first sample that passes the correlation test starts a peak search. The peak moves to any later
sample that passes it with a larger \|C\|. When L samples have passed since the current peak, the
peak is reported if a sample since the search started has passed both checks. A sample that
passes the rise check alone does not count. If none has, the peak is kept and the report waits
while the correlation test still passes: a sample that passes both checks then reports the peak
unless it drops the search (Tone under a signal), a sample with a larger \|C\| becomes the new
peak, and a sample that fails the correlation test ends the search without a report and leaves a
floor. After a report the detector waits for a sample that fails the correlation test before it
searches again. A noise-free STF puts the peak on its last sample.

The magnitude of C is the same whether the STF repeats or changes sign after L samples, so
detection works for both. Public sources leave open which of the two the 1 MHz STF does. The model
takes its tones at -12, -8, -4, 4, 8 and 12, which repeat every 8 samples, and both builds follow
it. For an STF that changes sign, the angle of C carries an extra pi, and the parameter
``STF_1MHZ_ANTIPERIODIC`` of ``kd_det`` (0 in both builds) adds half a turn to the coarse CFO at
1 MHz. The CFO range stays +/-62.5 kHz with either setting, because the lag is 8 us.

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

Tone under a signal
-------------------

A tone more than 0 dB over the noise passes the correlation test on its own, because its \|C\|/P
is about S/(1 + S) with S its SNR, so it keeps a search going for as long as it lasts. When a
signal starts over the tone, the power rises while its first samples still pass the correlation
test on the tone alone. The first sample of a search that passes the rise check therefore drops
the search without a report in any of these cases:

* The search started 16 blocks or more before that sample, so its early blocks lie inside the
  search.
* L samples have passed since the peak, and the peak lies W samples or more before that sample.
* L samples have passed since the peak, and the power of the peak fails the rise check against
  the early power of that sample, referred to the gain of its window.

A late rise after an STF that closely follows a PPDU comes less than 14 blocks after the search
started and less than W samples after the peak, and the peak's own power passes it, so that STF
is still reported. After a drop the kept \|C\| is a floor, and so it is after a search that
ends without a report. A sample that passes both checks with more than twice that \|C\| starts a
new search, in which the rise counts as passed, and a sample whose \|C\| is less than half of it
ends the floor. The first samples of a signal over the tone lift \|C\| by less than the floor,
and the STF of a PPDU 10 dB or more over the tone passes it long before its end. A tone near
the noise breaks its correlation now and then, and the floor keeps the searches that would
follow from giving its power fluctuations another chance to pass the rise check.

The tone cases of ``tb_det`` play a tone on a pilot tone of the width (``tone_ppdu``) or at 2.5/L
cycles per sample (``tone_against``), whose correlation then opposes that of the STF, from the
first sample. The PPDU starts 60 blocks after the first sample, at a CFO of 12 kHz. Each case
runs at 2 and 8 MHz with the rise margin named, and the measured errors include the station
instance at 2 MHz.

.. list-table:: Tone cases of ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - Stimulus
     - Required
     - Measured
   * - ``tone_ppdu12_<width>_margin<1, 2, 3>``
     - Tone 10 dB over the noise, a PPDU 12 dB over the tone
     - One detection, ``stf_end`` within -L to +L/4, CFO within 3 kHz
     - -2 samples at 2 MHz, -9 to -8 at 8 MHz, CFO -1,571 to -960 Hz
   * - ``tone_ppdu24_<width>_margin<1, 2, 3>``
     - The same with the PPDU 24 dB over the tone
     - The same
     - -2 to -1 samples at 2 MHz, -9 to -8 at 8 MHz, CFO -102 to -64 Hz
   * - ``tone_against_<width>_margin<1, 2, 3>``
     - Tone 10 dB over the noise at 2.5/L cycles per sample, a PPDU 12 dB over it
     - The same
     - -2 to -1 samples at 2 MHz, -9 to -7 at 8 MHz, CFO 995 to 1,519 Hz
   * - ``tone_noise_<width>_margin<1, 2>``
     - Tone 3 dB over the noise alone, 40,000 samples
     - No detection
     - No detection

Gain steps
----------

P and E are summed at the ADC, while the gain loop sets the index of each chain. A step up of g
dB raises the power at the ADC by g dB while the power at the antenna stays, and for the 13
blocks in which the early blocks still hold samples at the old index a tone on the air would
pass the rise check. The check therefore refers the early power of each chain to the gain of the
window. For input whose power at the antenna is constant on each chain, the power of a set of
samples of chain c ahead of the ADC's rounding is proportional to the sum of 10^(g/10) over their
indices g. G_c is an upper bound, in dB, of the mean of 10^(g/10) over the window's samples of
that chain against its mean over the early samples. A step up counts against the rise by at
least the share of the early samples that it changed (Known limits give the excess), and a step
down counts for it.

The ADC rounds each component to the nearest code. For Gaussian input of s LSB^2 per sample the
rounded power is at most s + 1/6 LSB^2, and below about 1/6 LSB^2 it falls short of s, down to
zero. A tone whose components stay below half an LSB rounds to zero with up to 1/4 LSB^2 per
sample. Near zero the power at the ADC therefore does not follow the index. With N_e the early
samples of a chain (48 at 1 and 2 MHz, 96 at 4 MHz and 192 at 8 MHz), the rise check takes the
rounding noise n = N_e/6 LSB^2 as 37, 49 and 61 qdb and the least early power m = N_e/4 LSB^2 as
44, 56 and 68 qdb, all rounded up. The term of chain c is

* T_c = E_c where G_c = 0, because the early blocks and the window then round alike,
* T_c = max(E_c, m) 10^(G_c/10) + n otherwise.

For Gaussian input whose power at the antenna is constant on each chain, such as stationary
noise, the expected rise then never exceeds 0 dB, rounding included, so the margin covers only
its fluctuation. A step down that leaves the ADC at zero and a step up from a silent ADC read as
no rise, whether the step comes from a write of the manual index or from the loop. The least
power of the correlation test keeps windows of sparse codes below it, which noise that leaves
most codes at zero gives now and then, from passing both checks.

The gain loop reports with every sample on the sample bus the lowest and highest index that can
apply to it (``sample_gain_low`` and ``sample_gain_high`` of ``kd_agc_if``, ``doc/agc.rst``).
``kd_det_gain`` follows these ranges on the free clock, whether the detector is enabled or not,
because a rebuild reads samples that arrived while it was disabled. It keeps these records per
chain and block, for the open block and the 13 closed blocks before it:

.. list-table::
   :header-rows: 1

   * - Record
     - Contents
   * - Highest index
     - The highest ``sample_gain_high`` of the block's samples.
   * - Early bound
     - The larger of the lowest ``sample_gain_low`` of the block and t + 10 log10(n/N), with t
       the highest ``sample_gain_low``, n the number of samples whose low end is t and N the
       block length, and only the lowest low end when n < N/16. n/N is taken as floor(16 n/N)/16
       and the logarithm is rounded down to a quarter decibel, so the bound never exceeds the
       block's mean of 10^(g/10) in dB.

For a summed sample of block b the early blocks are b - 13 to b - 11, and the window is taken as
b - 9 to b at 2, 4 and 8 MHz and b - 10 to b at 1 MHz, which holds it. G_c is the highest index of
the window blocks less a lower bound of the early blocks' mean gain, in quarter decibels and
signed. With the three early bounds sorted as e1 <= e2 <= e3, that bound is the largest of e1,
e2 - 2.0 dB and e3 - 5.0 dB, because the mean of three blocks is at least two thirds of the second
and a third of the highest (10 log10(3/2) and 10 log10(3) rounded up to a quarter decibel). G_c is
computed for each block as the block closes and kept for the 15 newest closed blocks. A sample of
the open block takes G_c from the records so far, which hold every sample up to it. A sample more
than 15 blocks behind the newest arrived sample takes 127 dB and fails the rise check. ``tb_det``
requires that no sample with a complete window of the access-point instance lies more than
15 blocks behind, and reports the largest lag of each case. After reset every record holds 127 as
its highest index and 0 as its early bound, so that nothing from before the first block after
reset can lower G_c.

``kd_det_sums`` keeps the block powers per chain. ``kd_det_rise`` takes the early power of each
chain in quarter decibels. Where G_c is not 0 it raises that to m, adds G_c and then n. It adds
the chains, all in the log domain with the correction 10 log10(1 + 10^(-d/10)) for a difference
of d dB, from a table rounded up to the next quarter decibel. The station build has one chain and
compares with that chain's term alone. A step of a weak chain therefore costs the rise only that
chain's share of the early power. G_c is queried in the lane stage and the early power is summed
there too, so that each chain's term is registered in the product stage and the log-add of the
chains meets the rise check in the sum stage.

The checker asserts that the early reference of every complete window is at least 0 qdb
(``a_reference_floor``), and that no sample with P below the least power passes the correlation
test (``a_low_power_unqualified``) or is reported as the peak (``a_low_power_unreported``).

The gain loop still returns to its listen index in one step after a PPDU (``doc/agc.rst``,
Return after a signal), so the step lies where the early blocks hold the end of the PPDU anyway.

``tb_det`` writes the index range of every sample next to its codes. The ADC applies a new index
32 cycles after it is set, and the range holds the old and the new index for the L/4 samples
after the change, as the gain loop reports it. The cases below run at every width, on both
chains of the access point and on chain 0 in the station instance, with noise of 12 dB at the
antenna and, where named, a tone on a pilot tone.

.. list-table:: Gain step cases of ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - Stimulus
     - Required
   * - ``decay_tone_<width>``
     - Tone at 15 dB, index steps of +2, +3, +1, +6, -1, +4 and +5 dB in listen, 20 blocks
       apart, some on one chain only
     - No detection
   * - ``gain_start_last_<width>``
     - Tone at 15 dB, the start's steps from index 64 (``cfg.agc_enable`` set), its last step of
       +5 dB at block 11
     - No detection
   * - ``listen_end_tone_<width>``
     - Tone at 27 dB, rise margin 1 dB, a signal 30 dB over the tone with random phases, attacked
       by 6 dB, and steps of +4 and +2 dB two blocks after its end
     - No detection
   * - ``stf_after_step_<width>``
     - STF 5 dB over the noise, two blocks after a step of +3 dB
     - One detection
   * - ``stf_after_steps_<width>``
     - STF 5 dB over the noise, 12 and two blocks after steps of +2 dB
     - One detection
   * - ``stf_attack_<width>``
     - STF 33 dB over the noise, clipped at the listen index, turned down by 14 and 6 dB and up
       by 4 dB in its first periods, one block (2 MHz) or four blocks after a step of +3 dB
     - One detection
   * - ``gain_start_stf_<width>``
     - The start's steps, its last at the first bound, and an STF 4 dB over the noise from the
       second bound (``doc/agc.rst``, Start)
     - One detection

Every STF of these cases was reported with ``stf_end`` within -9 to +2 samples of its end, inside
the limits of -L to +L/4, and its CFO within 719 Hz.

The ``tail_`` cases play an STF that starts 150 us (1 MHz) or 160 us (2, 4 and 8 MHz) after
the end of a strong signal, with the steps that the gain loop made between two PPDUs of a
top-level tone case at 1 MHz. The signal lies 40 dB over the noise of 12 dB, at 16 dB below the
listen index. At its end the index returns in one step, the next window steps chain 0 down by
5 dB, and chain 0 steps up by 2 dB 24 us and 146 us after the end. The STF lies 40 dB over the
noise and is attacked as in ``stf_attack_<width>``.

.. list-table:: Cases after a signal of ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - Stimulus
     - Measured
   * - ``tail_stf_1mhz``
     - Noise, STF 150 us after the end
     - ``stf_end`` error -2 (station -2), CFO error 59 Hz (station 88 Hz)
   * - ``tail_tone_1mhz``
     - As above, with a tone at 21 dB
     - -2 and -1 samples, 25 and -76 Hz
   * - ``tail_stf_2mhz``
     - Noise, STF 160 us after the end
     - -2 and -2 samples, -145 and -271 Hz
   * - ``tail_tone_2mhz``
     - As above, with a tone at 21 dB
     - -2 and -2 samples, -208 and -484 Hz
   * - ``tail_stf_4mhz``
     - Noise, STF 160 us after the end
     - -4 and -4 samples, 84 and 98 Hz
   * - ``tail_tone_4mhz``
     - As above, with a tone at 21 dB
     - -4 and -4 samples, 78 and 157 Hz
   * - ``tail_stf_8mhz``
     - Noise, STF 160 us after the end
     - -8 samples, 113 Hz
   * - ``tail_tone_8mhz``
     - As above, with a tone at 21 dB
     - -8 samples, -202 Hz

The cases below play the loop's steps around an STF at 40 to 55 dB, attacked as in
``stf_attack_<width>`` (by 19 dB in ``backoff_stf_<width>``), and tones across steps. They run at
every width on both chains of the access point and on chain 0 in the station instance, with a
rise margin of 3 dB. ``backoff_edge_2mhz`` runs at 2 MHz only, with a weak STF and no attack.

.. list-table:: Cases after the loop's steps of ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - Stimulus
     - Measured
   * - ``return_stf_<width>``
     - Noise at 12 dB, a PPDU at 55 dB attacked from index 83 to 64 and the return in one step
       at its end, 1/8 block before a block boundary, an STF at 45 dB 4 blocks after the end
     - ``stf_end`` error -2 (1 and 2 MHz), -4 (4 MHz) and -9 samples (8 MHz), the same at the
       station, CFO errors -71 to 40 Hz
   * - ``return_edge_<width>``
     - Noise at 12 dB, a PPDU at 51 dB attacked from 83 to 64, the return set one block after
       its end at 45/64 of a block, an STF at 40 dB 4 blocks and one sample after the end
     - -2, -2, -4 and -8 samples, the same at the station, -98 to 95 Hz
   * - ``backoff_edge_2mhz``
     - Noise at 12 dB at index 75, a step of -1 dB set 4 samples before an STF 1.5 dB over the
       noise that starts at sample 2 of its block, without an attack
     - Missed at both instances (Known limits)
   * - ``gain_start_climb_<width>``
     - Noise at 20 dB from reset, the start's steps from index 64, the noise at 12 dB from 160 us,
       steps of +3, +3 and +2 dB in the next windows and +2 dB three blocks later, and an STF at
       45 dB within L/4 of that step (about 40 us after the fall, 64 us at 1 MHz)
     - -2, -2, -4 and -8 samples, the same at the station, -324 to 128 Hz
   * - ``backoff_stf_<width>``
     - Noise at 25 dB at index 75, a step of -1 dB two blocks before an STF at 55 dB
     - -1, -2, -4 and -9 samples, the same at the station, -60 to 160 Hz
   * - ``chain_return_stf_<width>``
     - Noise at 12 dB, a PPDU at 55 dB attacked from 83 to 61 on both chains, at its end chain 0
       returns in one step and chain 1 climbs by 3 dB per window, an STF at 45 dB 62 us after
       the end
     - -1 (station -2), -2, -4 and -9 samples, -95 to 60 Hz
   * - ``tone_step_edge_<width>``
     - Tone at 15 dB, steps of +19, -19 and +19 dB at 7/8, 1/8 and 1/2 of a block
     - No detection
   * - ``tone_chain_step_<width>``
     - Tone at 15 dB on chain 0 only, a step of +20 dB on chain 0
     - No detection
   * - ``gain_start_climb_tone_<width>``
     - The steps and the fall of ``gain_start_climb_<width>`` under a tone at 15 dB, no STF
     - No detection

The ``floor_`` cases play input near the last bit of the ADC. Unless the table says otherwise,
they play noise at 0 dB, so that the ADC gives samples of about one LSB, and steps down from
index 64 that leave the ADC at zero, each drawn from 40 to 55 dB per case and chain. The cases
run at every width, or at the width named, on both chains of the access point and on chain 0 in
the station instance, with a rise margin of 3 dB unless named. An STF in these cases lies 15 dB
over 1 LSB^2 at the ADC after the step, and 3 dB lower on chain 1.

.. list-table:: Cases at the ADC floor of ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - Stimulus
     - Required
     - Measured
   * - ``floor_manual_<width>``
     - Both chains stepped down, as a write of the manual index does, and an STF 30 blocks later
     - One detection, the STF
     - -2, -2, -2 and -9 samples, the same at the station, CFO errors -43 to 45 Hz
   * - ``floor_attack_<width>``
     - Steps of -24 and -21 dB on the two chains, -10 and -4 dB in the next two windows, and a
       back-off of 1 dB six blocks later
     - No detection
     - No detection
   * - ``floor_one_chain_<width>``
     - Chain 0 alone stepped down
     - No detection
     - No detection
   * - ``floor_chains_<width>``
     - Chain 0 stepped down, and chain 1 by a step of its own two blocks later
     - No detection
     - No detection
   * - ``floor_stf_<width>``
     - Both chains stepped down, and an STF 3 to 4 blocks later, before any window holds only
       zeros
     - One detection
     - -2, -2, -4 and -9 samples, the same at the station, CFO errors -14 to 35 Hz
   * - ``floor_quiet_stf_<width>``
     - Both chains stepped down, and an STF at -3 dB at the ADC 12 to 13 blocks later
     - One detection
     - -3, +6, -6 and -9 samples, station -3, -2 and -5, CFO errors -1,092 to 1,960 Hz. The
       access point's +6 at 2 MHz fails the limit of +L/4 (``doc/known_issues.rst``).
   * - ``floor_rise_tone_<width>``
     - A tone at -10 dB and noise at -30 dB, which leave every code at zero, and a step up of
       20 dB on both chains
     - No detection
     - No detection
   * - ``floor_rise_noise_<width>``
     - Noise at -12 dB, which leaves most codes at zero, and a step up of 20 dB on both chains
     - No detection
     - No detection
   * - ``floor_tone_step_<width>``
     - Noise at 0 dB and a tone at 35.6 dB, and a step down of 40 dB on both chains, which
       leaves the tone at 0.6 LSB with no noise to dither it
     - No detection
     - No detection
   * - ``floor_tone_quarter_<width>``
     - Noise at 0 dB and a tone of 52 LSB at a quarter of the sample rate with no phase offset,
       and a step down of 40 dB, after which every sample holds one component of 0.52 LSB
     - No detection
     - Reported at both instances at 2, 4 and 8 MHz (``doc/known_issues.rst``), no detection at
       1 MHz
   * - ``floor_pattern_2mhz``
     - Zeros, and 40 blocks apart three patterns of codes of 1 and 2 LSB: a pair at the lag
       and five single codes 8 to 14 samples after it, two pairs of 1 and a pair of 1 + j at
       the lag, and a pair on chain 0 with three codes of 2 LSB on chain 1, no index step
     - No detection
     - The station reports the second pattern, whose P of 8 LSB^2 meets the least power
       (``doc/known_issues.rst``)
   * - ``floor_pattern_1mhz``
     - Zeros, a pair at the lag and six single codes 2 to 7 samples after it
     - No detection
     - No detection
   * - ``floor_noise_2mhz_margin<1, 3>``
     - Noise at -10.5 dB, which leaves most codes at zero, for 100 ms, no step, rise margin 1 and
       3 dB
     - No detection
     - No detection

The ``gain_history_`` cases of ``tb_det`` play random runs of steps on two chains into a
``kd_det_gain`` of its own, as the gain loop reports them, and query random samples up to
17 blocks behind the newest one. G_c must never be lower than the highest index of the blocks that
hold the window's samples up to the queried one, less 10 log10 of the mean of 10^(g/10) over the
low ends g of the early samples, and must be 127 dB beyond the lag limit. With a run every
6 blocks (blocks of 16 and 64 samples) and every 60 blocks (16 samples), none of the 525,502 chain
queries within the limit fell short, and all 65,890 beyond it gave 127 dB. With a run every
60 blocks, G_c lay within 1 dB of that bound for 97.5 % of the queries within the limit (the bench
requires 90 %), and exceeded it by 0.10 dB on average. With a run every 6 blocks, it lay within
1 dB for 79.3 % (blocks of 16 samples) and 80.0 % (64 samples) of the queries within the limit,
and exceeded it by 0.71 and 0.68 dB on average.

Report
------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``detect``
     - One-cycle pulse. It is raised only if the enable was high in the cycle before.
   * - ``stf_end``
     - Peak sample index + 1 - B, with the bias B = L/8, and L/4 (2 samples) at 1 MHz. Without
       noise this is B samples before the first sample of LTF1's double guard.
   * - ``coarse_cfo``
     - angle(C) at the peak, divided by L, as a phase increment per sample (2 pi = 2^24). The
       range is +/-62.5 kHz. angle(C) has 16 bits (2 pi = 2^16), so the step is 2^8 / L.
   * - ``metric``
     - floor(256 \|C\| / P) at the peak, same scale as ``cfg.det_threshold`` (256 = 1.0),
       saturated to 1023.
   * - ``ready``
     - High once the sums are complete after the last entry to listen. Low while disabled.

``stf_end`` is reported early on purpose. The LTF1 windows tolerate an early error of up to
about 1.5 T_cp (1.5 L), and a late error of much less, so the bias buys margin for noise and for a
channel whose delay spread pulls the peak late. The synchronizer refines the timing from LTF1.
The 1 MHz STF has only six tones, and the first products with the OFDM that follows it can lift
\|C\| for a few samples past its end. With a bias of L/8 (1 sample) the ``receiver_off_1mhz``
case of ``tb_det`` reported 3 samples late, so the bias at 1 MHz is L/4.

Rebuild on entry to listen
--------------------------

A rising enable, a ``flush`` or a change of ``cfg.bw`` restarts the detector. It clears the sums
and ``ready`` and then rebuilds them from the ring, oldest word first, until it has caught up with
the newest complete word:

* If it has been ready before and the width has not changed, it starts at the beginning of a
  block before the newest complete word, 13 blocks back at 1, 2 and 4 MHz and 8 blocks back at
  8 MHz. The ring holds this history because it is written in every state. Only the newest
  samples are read for the first 4 blocks, both the newest and the lagged samples for the next
  9 blocks (152 samples at 1 MHz), and all four taps from then on.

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
  (13 L samples, 216 samples at 1 MHz) after the first sample.

* The gain loop's start runs after reset and whenever ``cfg.agc_enable`` rises, and its first
  steps raise the power at the ADC by up to tens of dB while the power at the antenna stays. A
  rise of ``cfg.agc_enable`` therefore restarts the detector and drops its history, and the first
  rebuild without history that runs with ``cfg.agc_enable`` set after either event starts 7
  blocks later (3 at 1 MHz). ``ready`` then comes 20 blocks (16 at 1 MHz) after the first
  sample, so the early blocks hold no sample from before the start's eighth window, and an STF
  that starts at the start's second bound (``doc/agc.rst``, Start) still ends after ``ready``.

The ring takes no sample while the receiver is off, so the words that a rebuild with history
would read are older than they seem. The detector therefore drops its history in every cycle with
``cfg.rx_enable`` low, whether or not it is enabled itself. After the receiver is switched on, an
STF whose first sample comes 4 blocks or more after the enable is detected, because its early
blocks and its window then hold only samples written since. An earlier STF can be missed, or
reported too late for the synchronizer to use it.

``ready`` rises with the first sample whose window is complete, so an STF that starts while the
detector is still catching up is found. No peak qualifies before ``ready``.

The ``tb_det`` case ``gain_start_tone_2mhz`` plays a tone 3 dB over the noise from reset with
``cfg.agc_enable`` set, and raises the level at the ADC by 18 dB 42 samples after the reset and
by 1 dB more at sample 100, as the start does. The bench reports a constant index with these
samples, so the skipped blocks alone keep the samples before the first step out of the early
blocks. No detection is allowed. Start steps after the skipped blocks count as gain steps (Gain
steps).

The checker also asserts that no unknown value reaches the correlation, power and early-power
sums, or the early power referred to the gain of a complete window. In the four-state simulator a
ring word that was never written since reset reads as unknown, so a rebuild that read one would
fail this check, as a rebuild with history across a time with the receiver off did before the
history was dropped.

The block powers of the rise check are kept in registers that are not reset. Each rebuild counts
the blocks it has written, and the early power counts as valid only when all 13 blocks have been
written since the restart. A value left from before a reset or a restart therefore never enters
the rise check. The first complete window coincides with the first valid early power, and the
checker asserts that no complete window is seen without it.

.. list-table:: Rebuild and report times measured by ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - 1 MHz
     - 2 MHz
     - 4 MHz
     - 8 MHz
   * - Entry to listen with history, cycles to ``ready``
     - 430
     - 414
     - 816
     - 1,620
   * - After reset, cycles to ``ready``
     - 7,534
     - 3,646
     - 3,622
     - 3,434
   * - Receiver switched on, cycles to ``ready``
     - 7,374
     - 3,566
     - 3,582
     - 3,590
   * - ``detect`` after the end of the STF, samples
     - 8 to 14
     - 17 to 20
     - 35
     - 71

Ring port
---------

The detector raises ``request`` with a word address and holds both until ``grant``. It withdraws
a request that has not been granted when its enable drops or when it restarts, and ignores data
of any read issued before a restart. Read data are expected exactly two cycles after the grant.
The checker asserts that the data arrive then (``a_return_on_time``) in every enabled cycle
except a restart. A read granted one or two cycles before the enable falls returns while the
detector is disabled, and the flag that marks its return holds until the restart, which discards
it. The ``tb_det`` cases ``toggle_2mhz`` and ``toggle_8mhz`` drop the enable for one to three
cycles every 37 cycles on noise, so that the drop meets every phase of the rebuild's reads.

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

1 MHz
-----

The ``tb_det`` generator builds its 1 MHz STF from the tone set that the model uses, not from
the model's transmitter, and a second set with the same values on tones -10, -6, -2, 2, 6 and 10,
which changes sign every 8 samples. A third access-point instance, built with
``STF_1MHZ_ANTIPERIODIC`` set, runs the cases with that second set. Each case plays two chains
and the station instance takes chain 0.

.. list-table:: 1 MHz cases of ``tb_det`` (``make test``)
   :header-rows: 1

   * - Case
     - Stimulus
     - Measured
   * - ``stf_1mhz``
     - +40 kHz, 10 dB, a flush three periods into the STF
     - ``stf_end`` error -1 (station -1), CFO error -56 Hz (station -140 Hz)
   * - ``stf_1mhz_low_snr``
     - -30 kHz, 3 dB
     - -2 and -1 samples, 594 and 278 Hz
   * - ``stf_1mhz_edge_cfo``
     - -60 kHz, 15 dB
     - -2 and -2 samples, -15 and 20 Hz
   * - ``stf_1mhz_mcs10``
     - +25 kHz, 0 dB after the STF, STF boosted by 3 dB
     - -1 and -5 samples, -365 and -1,025 Hz
   * - ``dstf_1mhz``
     - +10 kHz, 20 dB, five more periods four symbols later
     - one detection, -1 and -2 samples
   * - ``stf_1mhz_antiperiodic``
     - the second tone set, +35 kHz, 10 dB
     - -1 sample at every instance, CFO error -46 Hz with the parameter set, -62.5 kHz without
   * - ``stf_1mhz_antiperiodic_low_snr``
     - the second tone set, -45 kHz, 3 dB after a 3 dB boost
     - -1 sample, -399 Hz with the parameter set
   * - ``replay_1mhz``
     - a PPDU with two STFs, then an STF 800 samples later
     - -1 and -2 samples, the second within 1 of the first
   * - ``receiver_off_1mhz``
     - the receiver off for 50 periods, an STF 64 samples (4 blocks) after the enable
     - 2 samples late at both instances, the limit of the check
   * - ``noise_1mhz``
     - 100 ms of noise at -15 dBFS
     - no detection

With the window of 152 samples the chance that noise passes the threshold is about exp(-152 t^2),
far below the 2 MHz figure, so the false-detection target holds at 1 MHz with the reset
threshold.

Known limits
------------

* The power rises by 10 log10(1 + SNR). With the reset margin of 3 dB the detector needs an SNR
  of about 0 dB or more in the STF. The ``stf_2mhz_low_snr`` case (3 dB) is detected with it,
  and would be missed with a margin of 6 dB.
* A reset of the detector alone, or the receiver switched off, leaves the ring's history untrusted
  until 13 blocks have passed.
* A tone that passes the correlation test on its own is reported when the fluctuations of its
  power pass the rise check in a search without a floor, which is the first search after the
  detector starts or after \|C\| has fallen below half the floor. In trial cases that were not
  kept, with about 50 blocks of tone after ``ready``, this happened at a rise margin of 1 dB in
  10 of 120 cases (a tone 3 dB over the noise at 1 and 2 MHz, and 10 dB at 1 MHz on the station
  instance), and in none of 240 cases at margins of 2 and 3 dB.
* The STF of a PPDU less than about 7 dB over such a tone is missed, because its \|C\| stays
  below twice the floor, and at 7 dB it is reported with its coarse CFO pulled by the tone's
  share of C. In trial cases that were not kept, with a tone 3 to 20 dB over the noise, 1 of 72
  PPDUs 3 dB over the tone and 2 of 72 at 5 dB were detected, and at 7 dB all 72 were detected
  with a CFO more than 3 kHz off. No kept case plays a PPDU less than 12 dB over a tone.
* G_c takes the highest index of the window blocks for every sample of the window, so a step up
  inside the window counts in full although only part of the window carries it. An STF whose
  window holds a step up of g dB needs g dB more rise than without the step.
* The early bound of a block counts only the samples at its highest low end, in sixteenths of the
  block rounded down, and the L/4 samples after a change at the low end of their range. A block
  with a step up in its last sixteenth counts at its old index. A block that holds a single step
  costs up to about 0.75 dB against the exact mean. The sorted bounds of the three early blocks
  take the two lower ones at most 2.0 and 5.0 dB below the highest, so after a climb of +3, +3 and
  +2 dB over the early blocks G_c can exceed the exact ratio by about 2 dB, and a weak STF there
  needs about 1.75 dB more SNR than with the exact ratio (reasoned with an expected-power model,
  not a bench case). In ``backoff_edge_2mhz`` a back-off of 1 dB set 4 samples before an STF
  1.5 dB over the noise makes the STF fail the rise check, while the same STF without the back-off
  is detected in a trial run that was not kept.
* P and every E_c are taken to quarter decibels with an error of at most 0.3 dB either way
  (``doc/agc.rst``), as P and E were with one early power, so the check can lie up to about
  0.6 dB either side of the exact rule. The correction of the log-add is rounded up, which with
  two chains adds up to a quarter decibel to the rise needed.
* How often the rule costs an STF in listen over long runs of the gain loop has not been
  measured. The bench cases above play single schedules of steps.
* Until the early blocks lie wholly after a step, the terms m and n count in the reference.
  After a step down to silence the window at 2 MHz then needs at least 53 LSB^2 at the reset
  margin on one chain (0.37 LSB^2 per sample) and 112 LSB^2 on two, so a weaker STF that ends
  within 13 blocks of the step is missed. After that it needs the least power of 8 LSB^2 and a
  rise over the early power at the same index (reasoned, not measured).
* The rounding bounds hold for Gaussian input and for a tone that rounds to zero. A tone with no
  noise to dither it rounds to up to 3.2 dB more power than it has near 0.6 LSB, and to up to
  5.7 dB more at a quarter of the sample rate with every component at about 0.52 LSB. Across a
  step down to such a level it can pass the rise check. The review's numerical model of the
  present rule reports the tone at a quarter of the sample rate at 0.52 and 0.55 LSB after a
  step of -40 dB at the reset margin, at 2 and 4 MHz, and ``floor_tone_quarter_<width>`` plays
  it in ``tb_det``.
* Sparse codes at the least power pass the correlation test. In the review's model, patterns of
  pairs at the lag with P of 8 and 10 LSB^2 on a silent ADC are reported, as
  ``floor_pattern_2mhz`` shows in ``tb_det``.
* The rule refers powers across a step as the RF model of ``doc/agc.rst`` does, with the ADC's
  rounding as its only change near zero. A DC offset at the ADC does not follow the index, and
  leaves a constant code after a step down. With 0.6 LSB of DC, noise at 0 dB and a step of
  -40 dB the review's model reported once per step in 8 of 8 draws (0.3 and 1.2 LSB gave none).
  A tone that clips at the ADC before a step down and not after it shows the power that the
  clipping hid as a rise. A tone at 75 dB with noise at 12 dB at the antenna and a step of
  -10 dB reported in 12 of 12 draws of the model, also with the rounding terms.
* Across a step inside a burst, the oldest samples of the window carry the new index while
  their partners L samples earlier carry the old one, so \|C\| can exceed P. A burst just under
  one window long that the loop attacks can then pass both checks 85 to 151 samples after its
  end, while the early blocks hold the noise before it. Burst-train tests at the top level show
  this, and the listed ``tstep_train_*_s4661`` tests (``doc/known_issues.rst``) have the same
  signature. The cause was found with a numerical model, and the RTL was not changed for it.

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
