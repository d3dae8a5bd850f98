Gain control (kd_agc)
=====================

``kd_agc`` sets the 7-bit RF gain index of each chain, counts saturated samples, and reports the
energy-detect state, the RSSI, the noise floor and the per-symbol power to ``kd_ctl``. Each chain
has its own loop (``kd_agc_chain``). The chains share the configuration and the ``freeze`` and
``data_phase`` inputs.

The loop assumes the RF model of the testbench: a gain index g scales the antenna signal by
10^((g - 64)/20), so one index step is 1 dB and index 64 is unity, and a new index takes effect 32
cycles after it changes.

Power scale
-----------

Every power is the mean of \|x\|^2 in dB relative to 1 ADC LSB squared. A full-scale sine is
about 66 dB. Powers are measured in quarter decibels with a leading-one detector and a 32-entry
table (error at most 0.3 dB). Antenna-referred power is the measured power minus (g - 64) dB, so 0
dB at the antenna is 1 LSB squared at gain index 64.

Gain loop
---------

The loop measures windows of L/2 samples, where L is the STF period. After a gain change it skips
L/4 samples so that the RF change has taken effect before the next window starts.

.. list-table::
   :header-rows: 1

   * - Width
     - Window (samples)
     - Skip after a change (samples)
     - Symbol (samples)
   * - 1 MHz
     - 4
     - 2
     - 40
   * - 2 MHz
     - 8
     - 4
     - 80
   * - 4 MHz
     - 16
     - 8
     - 160
   * - 8 MHz
     - 32
     - 16
     - 320

At the end of each window the error is e = ``cfg.agc_target_db`` - measured power, and the gain
index g moves by a step s. The loop is in acquisition for the four windows that follow a window
with a negative step other than a back-off, and in listen otherwise. g_a is the index held before
the latest such step. g_l, the listen index, is the index after the latest window outside
``freeze`` that lay at least 13 dB below the target without a clipped sample (the manual index
while the loop is off). The first matching row applies:

.. list-table::
   :header-rows: 1

   * - Window
     - Step s (dB)
   * - Any sample at -2048 or 2047 in I or Q
     - min(round(e), 0) - 6
   * - e < -2.5 dB (too strong, attack)
     - round(e)
   * - Acquisition and e > +2.5 dB
     - min(ceil(e / 2), g_a - g)
   * - e - 20 dB > +3 dB (decay)
     - The largest of min(ceil((e - 20 dB) / 2), 3), of g_l - g when e - 20 dB > +10 dB, and of
       round(e - 18 dB) when e - 20 dB > +20 dB
   * - Listen, e < 16 dB and the back-off count at 255 (back-off)
     - -1
   * - Otherwise
     - 0

In listen the loop therefore raises the gain by at most 3 dB per window and stops when the level
is within 20 to 23 dB below the target, unless a window lies far below the listen band (Return
after a signal). Noise settles about 20 dB below the target, so an STF that
is attacked down to the target still rises by up to 20 dB over the noise that preceded it, and the
detector's power-rise check can pass. A weaker signal is left at its level, between the noise and
the target, unless it lasts long enough for a back-off (see Creep in listen). Acquisition lets the
loop undo the 6 dB clipping back-off within the STF.

Acquisition never raises the index above g_a, because at g_a the signal was already too strong.
The limit matters when the signal ends during acquisition. The first window after ``freeze``
falls at the end of a PPDU can still hold its last samples and cause an attack. Without the
limit, the raise that follows would lift the noise to the target, and the next STF, attacked
down to the target, would show no power rise and be missed. ``tb_agc`` ends a burst 4 samples
after ``freeze`` falls, with the burst 6 dB above the level it was frozen at. It requires that
the index never rises more than 3 dB above the listen index held before the burst, and that the
noise then lies 3 to 23 dB below the target.

The attack and acquisition rows hold a window's level within 2.5 dB of the target, not 3 dB,
because the power measurement can read 0.3 dB off and the settled level must stay inside the
band given under Settling.

The index is clamped to 0..127. The index after reset is 64, and the first 16 samples after
reset are skipped. The first windows after reset, and after the loop is switched on, follow the
start rule below instead of these rows. ``settled`` is high when the last window of every chain
left its index unchanged outside the start, and it drops with any change.

With ``cfg.agc_enable`` low the index follows ``cfg.manual_gain`` one cycle later and ``settled``
is high. While ``freeze`` is high the index holds, and the loop keeps measuring for the reports
below. The loop resumes when ``freeze`` drops.

Return after a signal
---------------------

The detector takes every gain step out of its rise check (``doc/det.rst``, Gain steps). A climb
of 3 dB per window from a PPDU's frozen index back to the listen index would count in full against
the rise of an STF whose early blocks lie in the climb and whose window lies above it. The loop
therefore returns in one step, where the early blocks still hold the end of the PPDU:

* When ``freeze`` falls after a data phase (``data_phase`` was high during the freeze), the PPDU
  has ended at its computed end, and the index returns to g_l in that cycle if g_l is higher.
  The window in progress is dropped and the loop skips L/4 samples as after any step. The early
  blocks then hold the PPDU's last samples, which are louder than the noise, and at most the
  samples of the RF delay and the error of the computed end (three samples) at the old index. The
  first window after the return steps by round(e - 18 dB) if it lies above the listen band
  without a clipped sample, because the noise can have risen during the PPDU and a level within
  2.5 dB of the target would otherwise stay there. Like a start step, it starts no acquisition.
* After a signal that ends while the loop listens (a PPDU after a SIG failure, or one heard in
  listen), the first window more than 10 dB below the listen band returns the index to g_l, and
  one more than 20 dB below it to the middle of the band (decay row above). Up to about one
  window of noise at the old index can then lie in the early blocks, and the detector counts
  the step against the rise of the samples whose early blocks hold it.

In listen g_l equals g, so a dip of the noise more than 10 dB below the listen band moves the
index no further than a decay step. Noise in the middle of the band reads more than 20 dB below
the band in a window 22 dB below its mean, which at 1 MHz, with four samples per window, comes
with a chance of about 2e-8 per window.

``tb_agc`` plays the ``tone_after_ppdu`` case at 2 MHz: noise 12 dB and a constant tone at 15 dB
on tone 7, a PPDU at 50 dB with a data phase, and a response STF at 45 dB 160 us (SIFS) after its
end. It evaluates the detector's two tests on the logged ADC codes and requires that no sample
between the end and the response passes the correlation test (0.5) with a rise of 3 dB, and that
the response STF passes both.

Creep in listen
---------------

In listen the decay acts on any window that dips more than 23 dB below the target, and at 2 MHz
a window holds only 8 samples, so noise alone dips often. Each dip raises the gain by 2 or 3 dB.
Without a step down below the attack threshold, the noise at the ADC would creep toward the
target at an ever lower rate, and the power rise of an STF over the noise would shrink with it.

Each chain therefore counts its listen windows. The count goes up on a window that lies within
16 dB of the target without being attacked, and down on any other window. A gain step, ``freeze``,
``flush`` and acquisition clear it. When a loud window finds the count at 255, the loop lowers
the index by 1 dB. A back-off does not start acquisition. The count fills only while loud
windows are the majority, after at least 255 windows (1 ms at every width).

The noise at the ADC, averaged over 10 ms, must stay at least 13 dB below ``cfg.agc_target_db`` and
no more than 23 dB below it. The back-off keeps most windows at least 16 dB below the target, and
one decay step adds at most 3 dB. A weak signal heard in listen for more than about 1 ms is lowered
by 1 dB per 255 or more windows in the same way, until it lies 16 dB below the target.

.. list-table:: Noise at the ADC over 10 ms blocks, 2 MHz, noise 20 dB at the antenna,
   ``AGC_CFG`` at reset (target 51 dB), measured by ``tb_agc`` (``make test``)
   :header-rows: 1

   * - Loop
     - Run
     - Chain 0
     - Chain 1
   * - Without the back-off
     - 100 ms
     - 34.07 to 38.11 dB
     - 35.10 to 39.11 dB
   * - Without the back-off
     - 1 s
     - 34.07 to 38.13 dB
     - 35.10 to 39.14 dB
   * - With the back-off
     - 100 ms
     - 34.30 to 35.65 dB
     - 35.04 to 36.08 dB
   * - With the back-off
     - 1 s
     - 35.03 to 36.53 dB
     - 35.01 to 36.36 dB

The first block starts 1 ms after reset. ``make test`` plays 100 ms as the ``creep`` case of
``tb_agc``. Without the back-off the level rose by 4 dB within 60 ms and then held to 1 s, because
a dip below the listen band becomes rarer with every step. Dips of 10 dB and more still come over
hours and months of listening, which was not simulated. The 1 s rows come from the same
testbench, run for 100 blocks::

   python3 dv/run_tests.py --only '^unit/agc$'
   build/test/unit/agc/obj/Vtb_agc +build=build/test/unit/agc +creep_blocks=100

Start
-----

The listen rules raise a weak noise into the listen band within a few windows, but they lower a
noise that lies within 2.5 dB of the target only by the back-off of 1 dB per millisecond. At such
a level an STF is attacked down to the level of the noise before it, shows no power rise, and is
missed. Each chain therefore starts with 12 windows that steer the noise to 18 dB below
``cfg.agc_target_db``, the middle of the listen band. The listen band is 13 to 23 dB below the
target, the band that the listen rules keep the noise in (Creep in listen).

The start runs after reset and whenever ``cfg.agc_enable`` rises, in which case it starts from the
manual index. In the receiver the loop runs only while the receiver is enabled, so after reset the
start begins when you set ``CTRL.RX_EN`` with ``CTRL.AGC_EN`` set. Switching the receiver off and
on again does not restart it. A rise of ``CTRL.AGC_EN`` while the receiver is stopped runs the
start when ``CTRL.RX_EN`` is next set. With e the error of the window as above and e_s = e - 18 dB, the
first matching row applies:

.. list-table::
   :header-rows: 1

   * - Start window
     - Step s (dB)
   * - Any sample at -2048 or 2047 in I or Q
     - min(round(e_s), 0) - 6
   * - 1 to 4
     - round(e_s)
   * - 8 and 12
     - round of the mean e_s of the last four windows
   * - 5 to 7 and 9 to 11
     - 0

The first four windows take the level close to the aim in one or two steps from anywhere in the
gain range. A single window of L/2 samples of noise reads its power with a spread of about
1.6 dB at 2 MHz and 2.3 dB at 1 MHz, so the last two steps use the mean of four windows. A clipped window also
restarts that mean. Start steps never start acquisition, the back-off count stays clear, and
``freeze`` holds the start as it holds the loop. Antenna noise from 86 dB below to 51 dB above
the target (-35 to 102 dB at the reset target) ends the start inside the listen band. Outside that
range the index ends at 0 or 127.

The bounds below are counted from the first sample after the start begins. By the first bound the
last start step has taken effect. An STF that starts at the second bound or later is detected as
it is in listen, because the detector's early blocks (up to 4 L samples before the STF, 8 L at
1 MHz, ``doc/det.rst``) then hold noise inside the band. The detector also leaves the samples of
the start's first eight windows out of its early blocks, and counts the later start steps as
gain steps in its rise check, because a tone that is on the air from the start would otherwise
read the start steps as a power rise.

.. list-table:: Start bounds
   :header-rows: 1

   * - Width
     - Noise in the listen band after
     - STF detected from
   * - 1 MHz
     - 76 samples (76 us)
     - 140 samples (140 us)
   * - 2 MHz
     - 136 samples (68 us)
     - 200 samples (100 us)
   * - 4 MHz
     - 264 samples (66 us)
     - 400 samples (100 us)
   * - 8 MHz
     - 528 samples (66 us)
     - 800 samples (100 us)

The first bound is the longer of two cases. After reset the unit skips 16 samples and then runs 12
windows with at most six steps, each followed by a skip of L/4 samples. When the loop is switched
on, the window in progress and a skip can add 3 L/4 samples in place of the 16.

``tb_agc`` plays the ``start_reset`` and ``start_manual`` cases at every width, with both chains
on the same noise: antenna noise of -35, -10, 20, 50, 60, 80 and 102 dB after reset, and 50, 0 and
95 dB with the loop switched on from the manual indices 64, 10 and 110. Each case takes the noise
level at the ADC from the index at the first bound and requires it inside the listen band. It
then plays a periodic STF 4 dB above the noise from the second bound and requires a power rise of
at least 3 dB at the ADC from the three blocks that end one block before the STF to all of its
periods but the first, which is what the detector's rise check compares (a block is one period,
two at 1 MHz). Every level lay at 32 to 35 dB (16 to 19 dB below the target), and at 31 to 36 dB
at 1 MHz, except at -35 and 102 dB, where the index ended at 127 and 0 and the level at 28 and
38 dB. The rises were 4.06 to 8.41 dB. Before the start rule, noise at 50 dB
and above stayed within 3 dB of the target and the rise was -1.53 to 2.99 dB.

Settling
--------

The loop must settle within the first four STF periods (32 us at every width), which are four
of the ten repetitions at 2 to 8 MHz and four of the twenty at 1 MHz. An STF is settled when
the last gain change takes effect (32 cycles after the index changes) before the end of its
fourth period, and the mean ADC power over the six periods that follow lies within +/-3 dB of
``cfg.agc_target_db``. The level is measured over whole periods because the power of an STF
varies within a period, so a shorter window would measure its own phase along with the level.
The band keeps a settled STF at least 12 dB below a full-scale sine at the reset target, which
leaves room for the peaks of the OFDM symbols that follow.

The rule applies to every STF that the loop attacks, that is one whose first window lies more
than 2.5 dB above the target at the listen gain. A weaker STF is left at its level.

.. list-table:: Settling measured by ``tb_agc`` (``make test``), chain 1 6 dB below chain 0,
   target 51 dB, limit four STF periods (1,024 cycles at every width)
   :header-rows: 1

   * - Width
     - Step at the antenna
     - Last change plus 32 cycles, chain 0 and 1
     - Level over periods 5 to 10, chain 0 and 1
   * - 2 MHz
     - 20 dB noise to 60 dB STF
     - 340, 84 cycles
     - 51.02, 51.02 dB
   * - 4 MHz
     - 20 dB noise to 55 dB STF
     - 348, 156 cycles
     - 49.02, 51.04 dB
   * - 8 MHz
     - 20 dB noise to 75 dB STF
     - 480, 288 cycles
     - 49.02, 51.01 dB
   * - 2 MHz
     - 20 dB noise to 90 dB STF
     - 468, 468 cycles
     - 51.01, 51.01 dB
   * - 1 MHz
     - 20 dB noise to 60 dB STF
     - 580, 580 cycles
     - 52.00, 52.05 dB
   * - 1 MHz
     - 20 dB noise to 85 dB STF
     - 644, 644 cycles
     - 52.01, 52.01 dB

The STF of a 1 MHz MCS 10 PPDU is 3 dB above the fields that follow it. The loop settles on the
STF, so those fields sit 3 dB below the target, and the RSSI, latched from the STF's windows,
reads 3 dB above their power. The 3 dB come out of the headroom that the settling band leaves, so
no field clips. The ``boost_1mhz`` case of ``tb_agc`` plays a 65 dB STF (59 dB on chain 1) and
then the other fields 3 dB lower while frozen. It requires the last gain change to take effect
within 32 us of the STF start (measured 516 and 132 cycles), the level of periods 5 to 10 within
3 dB of the target (52.00 and 52.01 dB), an RSSI of 63 to 67 dB (63), symbol powers within
1.5 dB of 62 dB (62.0) and no clipped sample after the STF.

Reports
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``gain[c]``
     - Gain index of chain c.
   * - ``saturation_count[c]``
     - Samples of chain c with I or Q at -2048 or 2047, saturating at 65,535. Cleared by reset
       only.
   * - ``energy_busy``
     - Antenna-referred power of the stronger chain above ``cfg.ed_threshold_db``, measured over
       the last L/2 samples and updated every L/4 samples (64 cycles at every width). Low while
       the unit is disabled.
   * - ``rssi``
     - Signed antenna-referred power in dB of the latest window of the stronger chain, latched
       when ``freeze`` rises, saturated to -128..127.
   * - ``noise_floor_db``
     - Average of the stronger chain's antenna-referred window power while ``freeze`` is low, in
       dB, clamped to 0..255. The rules are given under Noise floor. It holds while ``freeze``
       is high.
   * - ``symbol_power_valid``, ``symbol_power_db``
     - While ``data_phase`` is high, one report per symbol length of samples counted from the
       rise of ``data_phase``: the antenna-referred mean power of that symbol in dB, the stronger
       chain, clamped to 0..255. The report comes three cycles after the strobe of the symbol's last
       sample. A report whose cycle finds ``data_phase`` low is dropped, so ``symbol_power_valid``
       is never high outside the data phase.
   * - ``settled``
     - See above.
   * - ``sample_gain_low[c]``, ``sample_gain_high[c]``
     - Lowest and highest index of chain c that can apply to the sample on the sample bus in
       this cycle. For the L/4 samples after a change of the index, in which the new index
       reaches the ADC, they span the old and the new index and any index set meanwhile, and for
       the 16 samples after reset they span 0 to 127. Otherwise both are the index. They run on
       the free clock, also while the unit is disabled, for the detector (``doc/det.rst``, Gain
       steps).

The energy-detect window is separate from the loop window and runs during skips and while
frozen. ``energy_busy`` therefore falls at most 132, 164, 180 and 188 cycles (1, 2, 4 and 8 MHz)
after the strobe of the first sample that follows a signal. ``tb_agc`` (``make test``) measured
101, 117, 125 and 129 cycles.

Energy detect compares the measured power with the threshold, so it is exact to the 0.3 dB of the
measurement. ``tb_agc`` holds a steady level of 45 dB at the manual gain and requires
``energy_busy`` high at every update with a threshold of 44 dB and low at every update with
46 dB.

The unsigned reports clamp antenna-referred power below 0 dB to 0, so a noise floor below 1 LSB
squared at gain index 64 reads as 0 dB.

Noise floor
-----------

The floor is updated once per window of chain 0 outside ``freeze``, with these rules:

* Only a window that left the index of every chain unchanged enters the average. A window that
  steps the gain lies outside the listen band, for example one taken at a strong PPDU's low
  index, where ADC quantization reads several dB high at the antenna.
* The n-th window of an average has a weight between 1/(2n) and 1/n, down to 1/64 from the 64th
  window on.
* From the fifth window of an average on, a window more than 3 dB above the average does not
  enter it and raises it by 1/256 dB instead.
* Any window more than 12 dB below the average empties it. That window is the average until the
  next window that enters, which then counts as the first.
* The average is sampled every 32 windows. The report is the lower of the live average and the
  sample before the latest one, which is 32 to 64 windows old. Until the second sample the live
  average is reported.

The old sample keeps the STF that leads to a detection from raising the report, and the live
average lets a fall be followed at once. The empty rule starts the average again after a signal
that was on the air when the loop started, or after any fall of more than 12 dB, which the weight
of 1/64 would take milliseconds to follow.

The 3 dB gate keeps the floor on the noise when the receiver listens while a PPDU is still on the
air, and from the fifth window on it keeps an STF or a PPDU heard soon after the start out of
it. After a SIG failure ``freeze`` falls at once, and the data symbols that follow would
otherwise enter the average as noise and make the next PPDU's symbols read as lost carrier. A
window above the gate still raises the average by 1/256 dB, so a real rise of the noise is
followed at 1/256 dB per window until the noise lies within 3 dB of the average, and from there
at the full weight of 1/64. Windows are 4 us at every width. The raises alone close a gap of
10 dB in 2,560 windows and the windows that enter close it faster, so with the report delay of 32
to 64 windows a rise of 10 dB is followed within 10.5 ms. A fall is followed at the weight of
1/64 from the first window and reported without the delay, and a fall of more than 12 dB is
followed at once. ``tb_agc`` plays the cases below as ``floor_rise``, ``floor_fall``,
``early_listen``, ``floor_seed``, ``floor_after_strong`` and ``floor_early_stf``.

.. list-table:: Noise floor requirements
   :header-rows: 1

   * - Case
     - Requirement
   * - Noise rises by 10 dB in listen
     - ``noise_floor_db`` within 1 dB of its reading before the rise plus 10 dB within 12 ms, at
       every width
   * - Noise falls by 10 dB in listen
     - ``noise_floor_db`` within 1 dB of its reading before the fall minus 10 dB within 1 ms, at
       every width
   * - After a SIG failure, a 32-symbol PPDU 30 dB above the noise, then 200 samples of noise
       (2 MHz)
     - ``noise_floor_db`` within 2 dB of the noise at the next ``freeze``
   * - The loop started while a signal 55 dB above the noise is on the air for 2 ms, then
       100 us of noise and an STF 43 dB above it (2 and 8 MHz)
     - ``noise_floor_db`` within 2 dB of the noise at the ``freeze`` after the STF
   * - A PPDU 61 dB above the noise 100 us after the start, with a data phase, then 50 us of
       noise and an STF 15 dB above it (1, 2 and 4 MHz)
     - The reported floor rises by 1 dB at most from before the first PPDU to the ``freeze``
       after the STF, and ``noise_floor_db`` lies within 1 dB of the noise
   * - An STF 4 dB above the noise 200 us after the start (2 and 4 MHz)
     - The reported floor rises by 0.5 dB at most from the start of the STF to the ``freeze``
       after it, and lies within 1 dB of the noise

A PPDU heard in listen raises the floor by 1/256 dB per window, which is about 1 dB per
millisecond, and the floor returns at the weight of 1/64 once the PPDU has ended. In the
early-listen case the PPDU's 340 unfrozen windows raise it by 1.3 dB, and ``tb_agc`` reads 22 dB
against the limit of 22 dB, so the case has less than 1 dB to spare. A fall of 10 dB takes longer
than one that empties the average, because the weight of 1/64 closes the gap by a factor of e
every 64 windows.

.. list-table:: Noise floor measured by ``tb_agc`` (``make test``), noise 20 and 30 dB at the
   antenna, floor readings in whole dB, which change every 32 windows (0.128 ms)
   :header-rows: 1

   * - Width
     - 10 dB rise, floor within 1 dB after
     - 10 dB fall, floor within 1 dB after
   * - 1 MHz
     - 6.46 ms
     - 0.07 ms
   * - 2 MHz
     - 6.46 ms
     - 0.11 ms
   * - 4 MHz
     - 6.84 ms
     - 0.47 ms
   * - 8 MHz
     - 6.83 ms
     - 0.44 ms

Flush and idle
--------------

``flush`` restarts the window and symbol counters and clears ``settled``. The gain, the noise
floor, the RSSI and the saturation counts are kept. The unit holds no work in flight, so ``idle``
is always high.

While the unit is disabled, energy detect is off. ``energy_busy`` is low from the cycle after
the enable falls, and the half windows of energy detect restart as on a flush. The first update
after the enable therefore comes one half window (64 cycles) later, holds only samples taken
since, and reads 3 dB low because the other half is still empty. The receiver
disables the unit when ``CTRL.RX_EN`` is clear and the front is back in listen, so ``cca_busy``
stays low while the receiver is stopped, as ``doc/interface.rst`` requires (Clear channel
assessment). The gain, the noise floor, the RSSI and the loop state hold while disabled.
``tb_agc`` plays the ``energy_off`` case: a 60 dB signal with energy detect busy, the unit
disabled for 40 periods with the signal on, enabled on noise alone, and disabled and enabled again
on the signal. It requires ``energy_busy`` low in every disabled cycle after the first, low after
the enable on noise, and high again within 190 cycles of the enable on the signal (measured: 64).

Checks
------

``kd_agc_check`` (bound with ``kd_agc_bind``) asserts that the index is never unknown, follows
``cfg.manual_gain`` when the loop is off, holds while frozen or disabled, that two loop steps
are at least one skip and one window apart, and that ``energy_busy`` is low in every cycle that
follows a disabled one. It also asserts that ``symbol_power_valid`` is high
only in cycles where ``data_phase`` is high, that ``noise_floor_db`` holds while ``freeze`` is
high or the unit is disabled, and that once 64 windows are averaged no window raises the live
average by more than 3/64 dB. ``kd_agc_chain_check`` (bound with ``kd_agc_chain_bind``) asserts
that a back-off lowers the index by exactly 1 dB, comes at least 255 listen windows after the
previous gain step, and does not start acquisition, that no start step starts acquisition, and
that the sample index range holds the index in use and, in the cycle after a change, the old
index. ``tb_agc`` checks in all its cases that the index that its RF model applied to a sample
lies in the range reported with it (1,131,188 chain samples, none outside).

Burst test
----------

``tb_agc`` also plays a stream of 2 MHz S1G_SHORT MCS 0 PPDUs from the Python transmitter, written
by ``dv/unit/agc/gen.py``, through the same RF model. The stream holds a burst 40 dB above the
noise after 6,000 noise samples, a second one after a 960-sample gap, a burst 25 dB weaker 64
samples after a strong one, two bursts after 96-sample gaps, and a burst 20 dB above noise at
-35 dBFS. ``freeze`` rises 24 samples after each STF and falls at the end of the burst, and
``data_phase`` covers the data symbols. ``dv/unit/agc/check.py`` reads the logged ADC codes and
gain indices and checks, per burst, that the last gain step inside the STF takes effect within
four STF periods, that the detector's normalized correlation at the STF's last sample reaches 0.5
with a power rise of at least 3 dB over the early blocks, that the last six STF periods sit within
3 dB of the target (or between 3 dB below the listen level and the target for a weak burst), and
that the gain does not move while frozen. It also checks that the noise sits 20 dB below the
target at the end.
