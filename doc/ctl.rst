Controller (kd_ctl)
===================

``kd_ctl`` stamps the ADC samples, runs the front and back receive state machines, drives the
enable, flush and tag of every unit, issues ``rx_start``, ``rx_end`` and the receive vector, and
holds the APB registers, the tables, the counters and the interrupt. The register map is in the
Registers section of the interface specification.

The controller is split into ``kd_ctl_timebase`` (samples and end comparator), ``kd_ctl_front``
and ``kd_ctl_back`` (state machines, enables and flushes), ``kd_ctl_ppdu`` (PPDU bookkeeping and
receive events), ``kd_ctl_regs``, ``kd_ctl_tables`` and ``kd_ctl_counters``.

Timebase
--------

The timebase runs whenever ``rst_n`` is high, whatever the receiver state. A chain-0 strobe is
the sample instant: one cycle later ``samples.valid`` is high for one cycle with both chains'
data and the 24-bit ``samples.index``. The first sample after reset gets index 0. A chain-1
strobe without a chain-0 strobe is dropped and sets ERR_STATUS bit 0 and IRQ_STATUS bit 5. A
chain-0 strobe without a chain-1 strobe is taken as a sample and is not flagged.

The end comparator holds the computed end (``sig_result.end_index``) from the SIG report until
the next detection. It reports the end as reached once ``samples.index`` has reached or passed
it, modulo 2^24.

Receive state machines
----------------------

Each detection gets a 4-bit tag, the PPDU sequence number, which counts up from 0 after reset.
The front state machine follows the air, and the back state machine follows the decoding.

.. list-table:: Front states
   :header-rows: 1

   * - State
     - Enabled units
     - Leaves on
   * - LISTEN
     - agc, ring, det (while ``CTRL.RX_EN`` is set)
     - ``detection.detect``
   * - PREAMBLE
     - agc (frozen), ring, sync, fft, chest; eq, demap, dint, vit and sig from
       ``sync_status.sig_start`` until the front leaves PREAMBLE
     - ``sig_result.done``, or 4,096 samples without it
   * - DATA
     - agc (frozen, ``data_phase``), ring, sync, fft, chest; the back end
     - computed end, terminal event, carrier loss
   * - SLEEP
     - agc (frozen), ring
     - computed end

.. list-table:: Back states
   :header-rows: 1

   * - State
     - Enabled units
     - Leaves on
   * - IDLE
     - none
     - front enters DATA
   * - RUN
     - sync, fft, chest, eq, demap, mpdu, and dint and vit for a BCC PPDU or ldpc for an LDPC
       PPDU
     - front leaves DATA
   * - DRAIN
     - the same
     - all of them and ldpc idle for 4 cycles in a row (to IDLE), or the front enters DATA again
       (to RUN)

The SIG window closes in the cycle in which the front leaves PREAMBLE, whatever the reason, so
the decode units are never enabled in LISTEN by the window. They stay enabled there only for a
flush.

A drain normally ends within the 768 cycles of the interface specification. A drain that does
not end is cut as described under Drain limit.

The back end takes the coding of its PPDU from ``sig_result.ctx.ldpc`` when the front enters
DATA. For an LDPC PPDU it enables ``kd_ldpc`` for the data in place of ``kd_dint`` and
``kd_vit``, which have decoded the SIG during the preamble as for every PPDU. When the front
enters DATA for a PPDU of the other coding while the back end still drains, the path of the
earlier PPDU stays enabled until its units report idle (``ldpc_hold``, ``bcc_hold``). The
controller does not test ``cfg.ldpc_enable`` itself, because ``kd_sig`` reports an LDPC PPDU as
supported only when it is set. The checker asserts this.

The sync, fft and chest units stay enabled while the back state is RUN or DRAIN, because the
last data symbol is still in the FFT and the equalizer still reads the channel weights after the
computed end. The units in the detection cycle itself are the PREAMBLE set, so that ``kd_sync``
sees the ``detect`` pulse. The sig unit stays enabled after a good SIG until it reports idle.
It is also enabled in any PREAMBLE cycle in which ``timing_offset`` carries an offset with the
front tag, so that it latches the offset under its own enable. The estimator sends the offset
before the synchronizer opens the SIG window, and this costs one enabled cycle per PPDU.
``agc.freeze`` is high from the detection cycle until the front is back in LISTEN.

The SIG report moves the front as follows. A CRC failure, or a SIG with ``end_valid`` low,
returns to LISTEN at once. An unsupported PPDU, or one refused by the ID filter
(``cfg.id_filter_enable`` and not ``id_match``), sleeps to the computed end. Any other PPDU
enters DATA, and the back state goes to RUN. ``kd_sig`` reports a SIG whose data field leaves no
bit for ``kd_mpdu`` (BCC with aggregation 1 and LENGTH 0, say) as unsupported, so such a PPDU
sleeps to its end and gets ``rx_end`` unsupported.

1 MHz preamble
--------------

With ``cfg.bw`` at 1 MHz the front state machine keeps its shape, and PREAMBLE covers LTF1A to
LTF1D and the six SIG symbols. A symbol lasts 1,280 cycles there and the work on it about 150, so
the controller enables some units for each window burst only, as ``kd_sync`` reports it with
``window_issue`` and the window's tag:

* ``kd_chest`` from the cycle after an LTF1 burst of the front PPDU starts,
* eq, demap, dint, vit and sig from the cycle after a SIG burst starts, inside the SIG window, and
  ``kd_chest`` with them, because the equalizer reads the channel weights through the estimator's
  enabled read port,
* ``kd_chest`` also in the cycle of a good SIG report, which starts its smoothing pass.

Each burst enable holds for at least 32 cycles after its burst starts, which covers the burst's way
through the FFT, and then until the FFT and the units it enables report idle. sync and fft stay
enabled through the whole preamble as at the other widths. In the detection cycle, in DATA and while
the back end runs, every unit is enabled as at the other widths. A unit whose enable drops between
bursts holds its state, as every unit does with its enable low.

``kd_chest`` checks LTF1 against the configured width's sequence at every width and reports a PPDU
that fails with ``EV_UNSUPPORTED`` and its tag on ``chest_event``. In PREAMBLE such an event of the
front PPDU ends it with ``rx_end`` unsupported, and the front returns to LISTEN in the next cycle,
because no computed end exists yet. The preamble units are flushed as after a SIG failure, and
``cca_busy`` drops with the PPDU term. An event with another tag, or outside PREAMBLE, is ignored.

The SIG report of a 1 MHz PPDU carries the format S1G_1M, which ``RXV3`` and ``rxv_format`` show.
Counters and the interrupt work as at the other widths.

Terminal events
---------------

The first terminal event of a tag decides its ``rx_end_reason``. Later events of that tag, and
events whose tag belongs to no outstanding PPDU, are ignored. Events are accepted in every state,
also after the computed end. When several arrive in one cycle for one PPDU, the controller's own
decision (SIG report, carrier loss) wins over ``sig_event``, which wins over ``mpdu_event``.

.. list-table::
   :header-rows: 1

   * - Cause
     - ``rx_end_reason``
     - Front
     - Back end
   * - ``sig_result.done`` with CRC failure, or ``EV_SIG_CRC``
     - SIG CRC
     - LISTEN at once
     - sync, fft, chest and sig flushed
   * - No ``done`` within 4,096 samples of the detection
     - SIG CRC, ERR_STATUS bit 2
     - LISTEN at once
     - as above
   * - ``done`` with ``end_valid`` low
     - unsupported
     - LISTEN at once
     - as above
   * - ``done`` unsupported, or ``EV_UNSUPPORTED``
     - unsupported
     - SLEEP to the end
     - as above
   * - ``done`` refused by the ID filter, or ``EV_ID_FILTER``
     - filtered
     - SLEEP to the end
     - as above
   * - ``EV_RA_FILTER``
     - filtered
     - SLEEP to the end, or LISTEN if it has passed
     - flushed
   * - Carrier loss
     - carrier lost
     - LISTEN at once, ``cca_busy`` held to the end
     - flushed
   * - ``EV_OVERFLOW``
     - overflow
     - SLEEP to the end, or LISTEN if it has passed
     - flushed while in DATA
   * - ``EV_DONE``
     - good
     - SLEEP to the end, or LISTEN if it has passed
     - flushed while in DATA
   * - Back end idle with no terminal event
     - carrier lost, ERR_STATUS bit 1
     - unchanged
     - back to IDLE
   * - No terminal event ``DRAIN_LIMIT`` cycles after the PPDU's data ended
     - carrier lost, ERR_STATUS bit 1
     - unchanged
     - flushed, unless the next PPDU has entered DATA

A flushed back end is eq, demap, dint, vit, ldpc and mpdu, whatever the coding of the PPDU.

On a SIG failure the decode units (eq, demap, dint, vit) are flushed too when the back state is
IDLE. When the back end is still draining an earlier BCC PPDU they are left to finish it. When
it drains an LDPC PPDU, dint and vit hold only the failed SIG and are flushed, while eq and demap
are left to finish.

The back end counts as idle with no terminal event after all of its units and ldpc have been
idle for 4 cycles in DRAIN. Its PPDU is then ended also when the next PPDU enters DATA in that
cycle.

Carrier loss is two consecutive ``agc.symbol_power_valid`` reports in DATA whose
``symbol_power_db`` is below ``noise_floor_db + cfg.carrier_margin_db``.

At the computed end the front returns to LISTEN one cycle after ``samples.index`` reaches the
end, well inside the bound of 64 cycles, and a RUN back end moves to DRAIN.

Drain limit
-----------

Every PPDU that enters DATA has a drain count of its own. It starts in the cycle in which the back
end moves to DRAIN for the PPDU, the cycle after ``samples.index`` reaches the computed end. If
the PPDU still has no terminal event when the count reaches ``DRAIN_LIMIT`` (4,096 cycles), the
controller ends it with ``rx_end`` carrier lost and sets ERR_STATUS bit 1. This covers a PPDU whose MPDU unit never
gets its last bit, an LDPC decoder whose codeword reports never stop, and a PPDU whose drain is
overtaken by the next PPDU. The count is kept with the PPDU in ``kd_ctl_ppdu``, so it runs on
when the next PPDU enters DATA, and a codeword report does not restart it.

The back end keeps a count of its own, which starts when it enters DRAIN and restarts when the
next PPDU enters DATA. When it reaches ``DRAIN_LIMIT``, the back end is flushed, and sync, fft
and chest too if the front is in LISTEN. This also happens when the PPDU already has its terminal
event, so the back state returns to IDLE once the flushed units report idle. Unless a later PPDU
has entered DATA, both counts reach the limit in the same cycle. A PPDU that is cut while the
next one is in DATA or DRAIN is ended without a flush, because the units then carry the next
PPDU. If the back end still hangs, the next PPDU's own counts end it and flush the units.

The limit lies well above the longest drain of a PPDU that is still decoding, and below the time
that the next PPDU needs to enter DATA:

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles after the last sample
     - Source
   * - LDPC at the reset caps, station build
     - 742 at 2 MHz (cap 11), 728 at 4 MHz (cap 8)
     - ``make latency`` at commit e389405 (``doc/results.rst``)
   * - LDPC at the reset caps, access-point build
     - 693 at 8 MHz (cap 5)
     - ``make latency`` at commit e389405
   * - BCC, either build
     - 729 at 8 MHz MCS 9, 99 at 1 MHz MCS 10
     - ``make latency`` at commit e389405, and ``top/sta_w1_long_mcs10`` (``make test``) for
       1 MHz. No cap applies
   * - LDPC at the cap of 31, station build
     - 1,832 at 4 MHz, 1,702 at 2 MHz
     - 728 + 23 x 48 and 742 + 20 x 48, see below. ``top/sta_ldpc_low_snr_w2`` (``make
       test``) took 1,660 to 1,677 at 2 MHz
   * - LDPC at the cap of 31, access-point build
     - 1,317 at 8 MHz
     - 693 + 26 x 24. ``top/ldpc_low_snr_w2`` took 910 to 927 at 2 MHz
   * - LDPC at the cap of 31, 1 MHz
     - 1,702
     - 166 + 32 x 48, see below. Not measured
   * - The next PPDU enters DATA
     - 5,120 or more
     - LTF1 and SIG of the next PPDU, 160 us at 2, 4 and 8 MHz and 400 us at 1 MHz

A higher cap adds iterations only to the last codeword of a PPDU. The decoder is idle whenever a
codeword completes, at any cap (``doc/test_plan.rst``, Both banks busy), so every earlier
codeword is done before the last symbol. An iteration takes at most 48 cycles in the station build
and 24 in the access-point build (``doc/ldpc.rst``, Cycles), and the caps reset to 11, 8, 5 and 11
at 2, 4, 8 and 1 MHz. At 1 MHz the path besides the decode is no longer than the 166 cycles it
takes at 2 MHz (``doc/ldpc.rst``, 1 MHz channels), and a codeword at the cap of 31 with its check
pass takes 32 x 48 cycles. The count starts up to two samples before the last sample, which is 16
cycles at 4 MHz and 64 cycles at 1 MHz. The longest drain of a PPDU that is still decoding is
therefore about 1,850 cycles, less than half the limit.

The next PPDU's STF can be detected only after the computed end, because the detector is off in
DATA, and its LTF1 and SIG follow before its SIG report. A PPDU is thus normally cut before the
next PPDU enters DATA, and an overtaken drain needs a back end that hangs and a next PPDU that
comes sooner than the air allows. The per-PPDU count does not rely on this.

Receive events
--------------

``rx_start`` comes two cycles after the ``detect`` pulse. ``rxv_sig_valid`` follows for every
PPDU whose SIG passes its CRC, at least one cycle after that PPDU's ``rx_start``, with
``rxv.sig`` from ``sig_result.fields``, ``rxv.rssi`` from ``agc.rssi`` at the SIG report and
``rxv.cfo`` from the last ``sync_status.cfo_valid``. ``rx_end`` comes at least one cycle after
``rxv_sig_valid``. ``rxv_quality_valid`` comes with the ``rx_end`` of every PPDU that reached its
data, that is every PPDU whose SIG was known and whose end was not SIG CRC, unsupported or the ID
filter. If a terminal event arrives before the SIG report of its PPDU, ``rx_end`` is not delayed
and no ``rxv_sig_valid`` is given. Every field holds until it is next written.

The SNR and SFO belong to the PPDU that ends. An ``eq_status.quality_valid`` pulse is credited
to the PPDU whose tag the equalizer holds at that moment. A PPDU that ends before its equalizer
report (overflow, carrier lost, or an RA filter decision taken during the data) has
``rxv_snr`` and ``rxv_sfo`` of zero with its ``rxv_quality_valid``, because the equalizer
measures both only at the end of the data.

A detection while the previous PPDU has its ``rx_end`` outstanding is held: its ``rx_start``
comes in the cycle after that ``rx_end``. At most two PPDUs are outstanding. While a second one
waits for its ``rx_start``, the detector stays disabled, so its enable rises again when the
second PPDU starts.

``cca_busy`` is registered: it is ``agc.energy_busy`` or a PPDU in progress, one cycle late. A
PPDU is in progress from its detection to its computed end, or until its SIG fails.

Unit control
------------

A flush is a one-cycle ``flush`` pulse with the enable high, and the enable then stays high until
the unit reports ``idle`` in a later cycle. The controller relies on these unit properties:

* ``idle`` is low while a unit holds work for the next unit, including its output registers,
* ``kd_det`` holds its outputs while disabled, so ``stf_end`` is valid from detection until the
  front is back in LISTEN,
* a flush of ``kd_mpdu`` closes an open MPDU as truncated and keeps bytes already in its output
  buffer, and ``kd_mpdu`` reports idle without waiting for that buffer to empty,
* ``kd_mpdu`` raises its terminal event before it reports idle,
* the decode units are idle when the next PPDU's SIG starts, which holds because the back end
  finishes within 768 cycles of a PPDU end at the reset caps (about 1,850 at the cap of 31, see
  Drain limit) and the next SIG starts at least an STF and an LTF1 later,
* ``kd_ldpc`` is idle whenever nothing of a PPDU is in flight in it, including codewords still
  being decoded or drained.

The LDPC counters count every ``ldpc_status.codeword_done`` pulse, whatever its tag and the
receiver state.

``tables.tp_read`` is honoured only while the eq enable is high. The equalizer asserts it in every
cycle in which it waits for tones, so the table keeps the word of the last read it served with
its address. An APB transfer that needs the RAM takes it in a cycle whose equalizer read repeats
that address, and ``tables.tp_pilot`` then shows the held word.

Configuration ``cfg`` follows the registers in LISTEN and holds the values sampled in the
detection cycle until the front is back in LISTEN. ``CTRL.RX_EN`` cleared during a PPDU
therefore takes effect when it has ended. The fields that the back end latches with a PPDU's
first data beat (``ra_filter_enable``, ``mac_address`` and ``ldpc_iteration_cap``) are copied
from the sampled values when the front enters DATA and shown while the back state is not IDLE,
because that beat can come after the computed end.

While ``CTRL.RX_EN`` is low in LISTEN, the gain loop, the ring and the detector are disabled, and
the ring takes no samples. When it is set again, the detector rebuilds without history (see
``doc/det.rst``), so a PPDU is detected when its STF starts four STF periods (T_u) or more after
the write.

Duty counters
-------------

Duty counter u adds one for every cycle in which the enable of unit u is high
(``doc/registers.rst``, Counters). For one PPDU at 2, 4 or 8 MHz, received
while ``CTRL.RX_EN`` stays set and no other PPDU is in flight, the enables
follow from five cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Meaning
     - At the ports
   * - D
     - detection
     - ``rx_start`` in cycle D + 2
   * - W
     - first cycle of the SIG window, the cycle after the SIG1 burst starts
     - none; the burst start follows from the SIG1 window position and the burst rule of
       ``doc/sync.rst``
   * - S
     - SIG report
     - ``rxv_sig_valid`` in S + 2 for every SIG that passes its CRC, followed by ``rx_end`` in
       S + 3 when the PPDU is refused at its SIG; ``rx_end`` in S + 2 for a SIG CRC failure
   * - E
     - the first cycle in which ``samples.index`` has reached the computed end
     - the cycle after the strobe of the sample at the computed end, which lies within two
       samples of the PPDU's true end
   * - Q
     - last cycle of DRAIN, four cycles after every back-end unit last turned idle
     - for an A-MPDU that ends good after its computed end, Q is ``rx_end`` + 2. An
       unaggregated PPDU ends when its last PSDU bit has been taken, and the decoders then
       still consume the pad and tail bits of its last data symbol, so Q lies after
       ``rx_end`` + 2 by up to the decoding of one data symbol, which no port shows

The enabled cycles of each unit are then as follows, both ends included.

.. list-table::
   :header-rows: 1

   * - Units
     - PPDU that enters DATA
     - PPDU that fails or is refused at its SIG
   * - agc, ring
     - every cycle (``CTRL.RX_EN`` set)
     - every cycle
   * - det
     - every cycle except D + 1 to E
     - every cycle except D + 1 to S for a failure, D + 1 to E for a PPDU that sleeps
   * - sync, fft, chest
     - D to Q
     - D to S + 2
   * - eq, demap
     - W to Q
     - W to S + 2
   * - dint, vit
     - W to Q for BCC, W to S for LDPC
     - W to S + 2
   * - sig
     - W to S + 1, and the cycle of the timing offset
     - W to S + 2, and the cycle of the timing offset
   * - mpdu
     - S + 1 to Q
     - none
   * - ldpc
     - S + 1 to Q for LDPC, none for BCC
     - none

A flushed unit stays enabled in the flush cycle and until it reports idle, so
the S + 2 of the right-hand column is the earliest end, and the exact end for
a unit that is idle when it is flushed. sync and fft can still carry the first
data window's burst at the SIG report, and they then stay enabled until that
work has left, which these cycles do not fix. A terminal event during DATA (address filter, overflow,
carrier loss) flushes the back end in the second cycle after the event and
moves Q accordingly. At 1 MHz the SIG units and ``kd_chest`` run per burst
(see 1 MHz preamble), so their counts there follow from the bursts and the
units' idle reports and are not fixed by these cycles.

The duty counters therefore leave W open to a verifier that sees only the
ports, because it rests on the measured timing of the PPDU, and the flush tail
of a refused PPDU. The counters of agc, ring, sync, fft, chest, mpdu and ldpc
follow exactly from the port events for an A-MPDU that enters DATA and ends
good, and det carries the three samples by which the computed end can differ
from the true end. For an unaggregated PPDU the end Q of these counters is
known only to within the decoding of its last data symbol.

Verification
------------

The unit testbench ``dv/unit/ctl/tb_ctl.sv`` drives ``kd_ctl`` alone through its interfaces and
models every unit's idle and flush response. It covers the reset value of every register and
counter, read and write of every writable register, byte strobes, each ``PSLVERR`` case, table
writes and read-back including the equalizer port, a pilot-table read that takes the RAM from
repeated equalizer reads while the equalizer keeps its data, table writes refused while enabled and during a PPDU, each terminal event, a terminal
event after the computed end, a detection while the previous PPDU drains, a SIG that never
comes, the return to LISTEN within 64 cycles after every kind of end, a width check with the
SIG window open (the window and the decode enables drop in the first LISTEN cycle), a drain
whose MPDU unit never finishes (cut at ``DRAIN_LIMIT`` while the next PPDU waits for its
``rx_start``), an LDPC drain with codeword reports that ends good just inside the limit, the
drain limit in three more cases (a stuck drain overtaken by a next PPDU that hangs too, and by one
that is still in its data and ends good, a back end that goes quiet in the cycle the next PPDU
enters DATA, and codeword reports that never stop), each after a reset, the sig unit enabled in
the cycle of its PPDU's timing offset and not for an offset with another tag, ``RX_EN`` cleared in
mid-PPDU, the ID filter with two pairs, a reset in mid-PPDU followed by a transfer that
starts in the first cycle after reset, and the meetings of Concurrent requests in the register
guide: a chain-1 strobe one cycle before, in and after the access cycle of a write to
``IRQ_STATUS`` and ``ERR_STATUS``, an ``rx_end`` in the access cycle of the clear of its bits, a
detection and an LDPC codeword report one cycle before, in and after a ``COUNT_CLEAR``, a codeword
report in and before the access cycle of a read of each LDPC counter, and the duty counter of an
always-enabled unit read 0 to 2 cycles after a clear. It also writes the address filter, the MAC
address and ``LDPC_CFG`` during a PPDU and checks that the back end keeps the sampled values
while it drains after the computed end. For LDPC it covers the LDPC registers and ``cfg``
fields, the enables of an LDPC PPDU, the DRAIN handshake with ``kd_ldpc``, duty counter 12
against the enable cycles counted by the testbench, the three LDPC counters from status pulses
and their clear, a BCC PPDU that leaves ``kd_ldpc`` off, the flush of ``kd_ldpc`` on a good end,
RA filter, overflow and carrier loss in DATA and a late RA filter in DRAIN, a failed SIG behind a
draining LDPC PPDU, both hold cases, and a reset in mid-decode followed by a counter read that
starts in the first cycle after reset. Counter saturation is not exercised. The bound checker
``kd_ctl_check`` runs in it.

The SymbiYosys proof ``dv/formal/ctl/ctl.sby`` takes the front, back and PPDU modules with every
input free and the end comparator replaced by a free input that stays high once it rises until
the next detection or end load. Run it from the repository root with an output folder outside
it, for example ``sby -f -d <build>/ctl_formal dv/formal/ctl/ctl.sby``. It proves eight
properties with the ``abc pdr`` engine, which is an unbounded proof, not a bounded one:

* the front state is LISTEN at most 64 cycles after the computed end is reached in DATA or SLEEP,
* ``rx_end`` is given only while exactly one ``rx_start`` is unmatched, so the count of
  ``rx_end`` never exceeds the count of ``rx_start``,
* a detection never takes a tag that an outstanding PPDU holds,
* ``kd_ldpc`` is enabled for data (not by a hold or a flush) only while the back end holds a PPDU
  whose coding was LDPC when it entered DATA,
* ``kd_dint`` and ``kd_vit`` are enabled outside the SIG window, a hold and a flush only while
  the back end holds a BCC PPDU,
* the two data enables are never high together,
* a hold is set only while the back state is RUN or DRAIN,
* the ``rx_end`` of a PPDU comes at most ``DRAIN_LIMIT`` + 8 cycles after the back end moved to
  DRAIN for it, whatever the inputs, shown for one tag chosen freely after reset.

The harness sets ``DRAIN_LIMIT`` to 16 so that the proof stays short, so the last property is
proven at that limit and not at 4,096. The same eight properties are concurrent assertions in
``kd_ctl_check``, at the design's limit of 4,096, where the coding of each tag is recorded
independently of the back state machine.
