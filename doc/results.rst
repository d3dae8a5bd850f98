Measured results
================

The customer's targets are measured on the RTL through the top-level testbench.
The scripts in ``dv/targets`` write the stimuli with the reference model, play them
through the testbench, and take each figure from the bench's log, from its capture of
the MPDU stream and from the counters read over APB at the end of the run. Every
script prints its progress, ends with the measured figure and ``PASS`` or ``FAIL``
against the requirement, and exits with a nonzero status on ``FAIL``.

The listen-power, false-detection, latency and throughput figures were measured at commit
e389405, the release commit, whose RTL has the LDPC decoder on line ports, the clock gates of its
bank lines and the 2 MHz reset cap of 11 in ``LDPC_CFG``. The sensitivity figures were measured at
the commits that their section names. Run the make targets again after any RTL change.

The RTL has changed since e389405: the gain loop's start rule and energy detect while the unit is
disabled, the start queue and the A-MPDU address filter of ``kd_mpdu``, the held back-end
configuration and pilot-table port of ``kd_ctl``, the width check of ``kd_chest`` at every width,
and the 1 MHz modes of most units. Where a section names a later commit, its target was run again
there. Every other figure here is one measured before those changes.

The table below gives each target's figure. The sections after it give the
stimuli, the detail of every run and what was not run.

.. list-table:: Targets and measured figures
   :header-rows: 1

   * - Target
     - Required
     - Measured, gain loop on
     - Make target
   * - Sensitivity at 2 MHz MCS 0, 4 and 7 and 8 MHz MCS 9, BCC and LDPC
     - PER 0.10 or less at 1 dB above the floating-point 10 % point
     - 0.020 to 0.050 with BCC and 0.005 to 0.035 with LDPC over the 14 runs of both builds,
       PASS (e389405)
     - ``make sensitivity``
   * - Listen power, release 1.0 mix and the same mix LDPC-coded
     - Post-FFT duty with filters on 25 % or less of filters off
     - LDPC mix 23.9 %, release 1.0 mix 22.4 %, on both builds, PASS (e389405)
     - ``make listen-power``
   * - False detection on 100 ms of noise
     - At most 1
     - 0 on both builds, PASS (e389405)
     - ``make false-detect``
   * - Latency, station build, BCC and LDPC
     - 768 cycles or less
     - 742 cycles at 2 MHz with LDPC, the last codeword at the cap of 11 with its checks
       holding, PASS with 26 cycles of margin. BCC 465 cycles at 4 MHz MCS 7 (e389405)
     - ``make latency``
   * - Latency, access-point build, BCC and LDPC
     - 768 cycles or less
     - 729 cycles at 8 MHz BCC MCS 9, PASS with 39 cycles of margin. LDPC 693 cycles at
       8 MHz at the cap of 5 (e389405)
     - ``make latency``
   * - Throughput, LDPC A-MPDU of 511 symbols at 8 MHz MCS 9 with short GI
     - No stall of pass 2 at the LDPC decoder, every MPDU with a good FCS
     - 0 stall cycles, 62 of 62 MPDUs good, PASS (e389405)
     - ``make throughput``

Running the measurements
------------------------

Run every command from the repository root. The generated sample files, logs and
captures go to ``build/targets`` (or the folder given with ``--build``), never into
the repository.

.. list-table::
   :header-rows: 1

   * - Make target
     - Script
     - Run time (8 shared cores)
   * - ``make sensitivity``
     - ``dv/targets/sensitivity.py``
     - About 14 minutes for the 14 floating-point searches, two at a time, then 14
       simulations of 3.3 to 12.9 million cycles, two at a time (2 to 22 minutes each on a
       loaded machine, 87 minutes in all)
   * - ``make listen-power``
     - ``dv/targets/listen_power.py``
     - Four simulations per build of 12.9 and 13.0 million cycles, two at a time (15 to 31
       minutes each on a loaded machine, 41 minutes in all for the station build and 55 for
       the access-point build)
   * - ``make false-detect``
     - ``dv/targets/false_detect.py``
     - Two simulations of 3.3 million cycles (2 and 3 minutes on a loaded machine)
   * - ``make latency``
     - ``dv/targets/latency.py``
     - Five BCC simulations of 0.23 to 0.29 million cycles (11 to 28 seconds each) and 15
       LDPC simulations of 0.05 to 1.5 million cycles (4 to 131 seconds each), 6 minutes in
       all on a loaded machine
   * - ``make throughput``
     - ``dv/targets/throughput.py``
     - One simulation of 0.6 million cycles (40 seconds)
   * - ``make targets-ci``
     - The BCC latency sweep at 2 MHz and 20,000 samples of noise, on both builds
     - About 10 minutes on a loaded machine, most of it in the two bench builds

Every script accepts these options, which you can pass through make as
``TARGET_ARGS`` (for example ``make latency TARGET_ARGS="--gain manual"``).

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--build <folder>``
     - Work folder (default ``build/targets``)
   * - ``--gain loop`` or ``--gain manual``
     - Runs with the gain loop on (``CTRL.AGC_EN`` set, the default) or at the manual
       gain index 64, which is how the cases of ``dv/tests/cases`` run
   * - ``--reuse-bench``
     - Runs the bench already built, even if an RTL file is newer
   * - ``--echo``
     - Lets the testbench's behavioural receiver answer in place of the RTL, which
       checks the script and its parsing rather than the design
   * - ``--timeout <s>``
     - Wall-clock limit of each simulation

``make latency`` also takes ``--coding bcc``, ``--coding ldpc`` or both (the default), and
``--only <pattern>``, which runs only the sample files whose name matches the pattern (for
example ``--only hold`` for the PPDUs whose last codeword converges at the cap).
``make listen-power`` takes ``--coding`` in the same way.

The scripts build their own bench, ``kd_target_top`` in ``dv/targets``, which
instantiates ``tb_top`` and reads the duty and event counters over the bench's APB
master once the sample file has played and 20,000 more cycles have passed. It also
counts ``rx_start`` pulses, the LLR beats that ``kd_ldpc`` takes and the cycles in which it
holds one back, and the cycles in which the demapper holds back an equalized tone, and it
prints the ``parity_ok`` and iteration count of every LDPC codeword from the decoder's status
interface. At most two simulations run at once.

A simulation counts as measured only when the bench prints its summary line and its
drain, with no watchdog, time-out or assertion stop. A run that is not measured fails
its target, and the script prints why. Check failures of the scoreboard do not stop a
measurement. They are expected in the sensitivity runs, where PPDUs are lost by
design, and the scripts list them per check. The bench ends a run that has failed
checks with a fatal error after its summary line, and the scripts do not count that
error as an assertion stop.

The bench of each build took 4 minutes (station) and 5 minutes (access point) to compile on
the loaded machine. On commit e389405 the listen-power runs compiled both benches, and the
latency, false-detection and throughput runs were given copies of those two binaries in their
own work folders, so that these four targets ran the same benches. The sensitivity section says
how its benches were built.

Sensitivity
-----------

A sensitivity point is a width and an MCS, coded with BCC or with LDPC and run on each build
that has them: 2 MHz MCS 0, 4 and 7 on both builds and 8 MHz MCS 9 on the access-point build.
The station build receives with one chain and the access-point build with two, so the two
builds have their own floating-point 10 % point at 2 MHz.

Every PPDU goes through the channel of the PER tool (``kdmodel.per.impaired``): a 100-byte
PSDU, a CFO of +50 kHz or -50 kHz drawn per PPDU, 25 ppm SFO, a second tap at -10 dB one
sample late and AWGN. With two chains, each chain has its own draw of the second tap's phase
and its own noise, while the CFO and the SFO come from the transmitter and are common to both.
The SNR is given per chain.

Floating-point search
~~~~~~~~~~~~~~~~~~~~~

The floating-point 10 % point is searched for each point, coding and chain count on its own
with ``kdmodel.per.packet_error_rate``, on the channel above with one or two chains. The
receiver is ``kdmodel.rx`` with its defaults (phase and slope gains of 1). It combines two
chains by maximal-ratio combining, each chain weighted by its measured noise
(``doc/model.rst``). For LDPC it takes max-log LLRs weighted by
the combined channel power over the pilot noise, and decodes every codeword by sum-product
belief propagation (``kdmodel.ldpc.Code.decode``): flooding schedule, check messages by the
exact tanh rule in the log domain, up to 50 iterations (``RxConfig.ldpc_iterations``), and a
stop when every parity check holds.

The search steps 1 dB at a time with 100 PPDUs until the PER crosses 10 %, then measures
400 PPDUs at 0.5 dB steps across that interval and interpolates log PER between the two
points on either side of 10 %. A coarse search starts 1 dB lower for LDPC than for BCC and
3 dB lower for two chains, which only saves steps. The uncertainty given is the 95 %
binomial interval of a 400-PPDU estimate at 10 % (7.1 % to 12.9 %) mapped through that
interpolation. The search does not depend on the RTL. Its results are kept in
``build/targets/sensitivity`` and read again by later runs, unless ``--search-again`` is
given. All 14 searches below were run afresh by ``make sensitivity`` on commit
``e389405``, two at a time in worker processes, in about 14 minutes on the shared machine.
Every PER of the fine grids, and so every 10 % point, came out the same as in the searches
behind the earlier figures.

.. list-table:: Floating-point 10 % points, ``make sensitivity``, commit e389405
   :header-rows: 1

   * - Point
     - Coding
     - Chains
     - 10 % point
     - PER on the fine grid
   * - 2 MHz MCS 0
     - BCC
     - 1
     - 5.85 dB +/- 0.24 dB
     - 0.260, 0.155, 0.083 at 5.0, 5.5, 6.0 dB
   * - 2 MHz MCS 0
     - BCC
     - 2
     - 3.02 dB +/- 0.28 dB
     - 0.258, 0.163, 0.103, 0.060 at 2.0 to 3.5 dB
   * - 2 MHz MCS 4
     - BCC
     - 1
     - 15.18 dB +/- 0.22 dB
     - 0.128, 0.065, 0.028 at 15.0, 15.5, 16.0 dB
   * - 2 MHz MCS 4
     - BCC
     - 2
     - 12.00 dB +/- 0.23 dB
     - 0.193, 0.100, 0.058, 0.030 at 11.5 to 13.0 dB
   * - 2 MHz MCS 7
     - BCC
     - 1
     - 21.82 dB +/- 0.25 dB
     - 0.225, 0.148, 0.080 at 21.0, 21.5, 22.0 dB
   * - 2 MHz MCS 7
     - BCC
     - 2
     - 18.45 dB +/- 0.27 dB
     - 0.165, 0.095, 0.053 at 18.0, 18.5, 19.0 dB
   * - 8 MHz MCS 9
     - BCC
     - 2
     - 23.21 dB +/- 0.22 dB
     - 0.133, 0.068, 0.035 at 23.0, 23.5, 24.0 dB
   * - 2 MHz MCS 0
     - LDPC
     - 1
     - 3.83 dB +/- 0.38 dB
     - 0.190, 0.130, 0.088 at 3.0, 3.5, 4.0 dB
   * - 2 MHz MCS 0
     - LDPC
     - 2
     - 1.47 dB +/- 0.20 dB
     - 0.205, 0.095, 0.028 at 1.0, 1.5, 2.0 dB
   * - 2 MHz MCS 4
     - LDPC
     - 1
     - 13.84 dB +/- 0.13 dB
     - 0.480, 0.218, 0.070 at 13.0, 13.5, 14.0 dB
   * - 2 MHz MCS 4
     - LDPC
     - 2
     - 10.63 dB +/- 0.13 dB
     - 0.375, 0.135, 0.043 at 10.0, 10.5, 11.0 dB
   * - 2 MHz MCS 7
     - LDPC
     - 1
     - 20.81 dB +/- 0.16 dB
     - 0.415, 0.180, 0.070 at 20.0, 20.5, 21.0 dB
   * - 2 MHz MCS 7
     - LDPC
     - 2
     - 17.54 dB +/- 0.11 dB
     - 0.258, 0.113, 0.028 at 17.0, 17.5, 18.0 dB
   * - 8 MHz MCS 9
     - LDPC
     - 2
     - 22.57 dB +/- 0.15 dB
     - 0.245, 0.115, 0.043 at 22.0, 22.5, 23.0 dB

RTL runs
~~~~~~~~

The RTL is then given 200 PPDUs at the floating-point 10 % point plus 1 dB, each through
the same channel with its own draw, in one sample file per point, coding and build,
separated by four symbols of noise. The access-point build's files hold two chains at every
width. Each PPDU carries its own frame (a different sequence number and payload), so every
MPDU in the capture names its PPDU. A PPDU counts as received when its MPDU appears in the
capture whole, with the FCS flag good and a CRC-32 that ``zlib`` confirms.

The LDPC runs set ``CTRL.LDPC_EN`` and leave ``LDPC_CFG`` at its reset value, so the decoder
stops a codeword after at most 11 iterations at 2 MHz and 5 at 8 MHz
(``doc/registers.rst``). The BCC runs leave ``CTRL.LDPC_EN`` clear.

The runs below were made by one ``make sensitivity`` on commit ``e389405``, with the
arguments of the Makefile and no ``TARGET_ARGS``. It compiled each build's bench once (6 and
7 minutes) and ran the 14 simulations two at a time, in 2 to 22 minutes each on the shared
machine, 87 minutes for the whole target. These figures replace those of the earlier runs,
which were measured before the LDPC bank lines were clock-gated and the 2 MHz reset cap was
lowered to 11, except for three station runs made again at the lower cap.

.. list-table:: Sensitivity, ``make sensitivity``, commit e389405, gain loop on
   :header-rows: 1

   * - Point
     - Coding
     - Build, chains
     - Floating-point 10 % point
     - RTL run at
     - RTL PER
     - Required
   * - 2 MHz MCS 0
     - BCC
     - station, 1
     - 5.85 dB
     - 6.85 dB
     - 0.050, PASS
     - 0.10 or less
   * - 2 MHz MCS 0
     - BCC
     - access point, 2
     - 3.02 dB
     - 4.02 dB
     - 0.030, PASS
     - 0.10 or less
   * - 2 MHz MCS 4
     - BCC
     - station, 1
     - 15.18 dB
     - 16.18 dB
     - 0.040, PASS
     - 0.10 or less
   * - 2 MHz MCS 4
     - BCC
     - access point, 2
     - 12.00 dB
     - 13.00 dB
     - 0.035, PASS
     - 0.10 or less
   * - 2 MHz MCS 7
     - BCC
     - station, 1
     - 21.82 dB
     - 22.82 dB
     - 0.020, PASS
     - 0.10 or less
   * - 2 MHz MCS 7
     - BCC
     - access point, 2
     - 18.45 dB
     - 19.45 dB
     - 0.045, PASS
     - 0.10 or less
   * - 8 MHz MCS 9
     - BCC
     - access point, 2
     - 23.21 dB
     - 24.21 dB
     - 0.030, PASS
     - 0.10 or less
   * - 2 MHz MCS 0
     - LDPC
     - station, 1
     - 3.83 dB
     - 4.83 dB
     - 0.035, PASS
     - 0.10 or less
   * - 2 MHz MCS 0
     - LDPC
     - access point, 2
     - 1.47 dB
     - 2.47 dB
     - 0.010, PASS
     - 0.10 or less
   * - 2 MHz MCS 4
     - LDPC
     - station, 1
     - 13.84 dB
     - 14.84 dB
     - 0.030, PASS
     - 0.10 or less
   * - 2 MHz MCS 4
     - LDPC
     - access point, 2
     - 10.63 dB
     - 11.63 dB
     - 0.025, PASS
     - 0.10 or less
   * - 2 MHz MCS 7
     - LDPC
     - station, 1
     - 20.81 dB
     - 21.81 dB
     - 0.005, PASS
     - 0.10 or less
   * - 2 MHz MCS 7
     - LDPC
     - access point, 2
     - 17.54 dB
     - 18.54 dB
     - 0.010, PASS
     - 0.10 or less
   * - 8 MHz MCS 9
     - LDPC
     - access point, 2
     - 22.57 dB
     - 23.57 dB
     - 0.020, PASS
     - 0.10 or less

.. list-table:: Outcome of every PPDU of the RTL runs, ``make sensitivity``, commit e389405
   :header-rows: 1

   * - Point
     - Coding
     - Build
     - Received
     - Detected, then ``rx_end`` reasons
     - Not detected or SIG lost
   * - 2 MHz MCS 0
     - BCC
     - station
     - 190
     - 200, 200 good
     - 0
   * - 2 MHz MCS 0
     - BCC
     - access point
     - 194
     - 199, 199 good
     - 1
   * - 2 MHz MCS 4
     - BCC
     - station
     - 192
     - 200, 200 good
     - 0
   * - 2 MHz MCS 4
     - BCC
     - access point
     - 193
     - 200, 200 good
     - 0
   * - 2 MHz MCS 7
     - BCC
     - station
     - 196
     - 200, 200 good
     - 0
   * - 2 MHz MCS 7
     - BCC
     - access point
     - 191
     - 200, 200 good
     - 0
   * - 8 MHz MCS 9
     - BCC
     - access point
     - 194
     - 200, 200 good
     - 0
   * - 2 MHz MCS 0
     - LDPC
     - station
     - 193
     - 200, 199 good, 1 unsupported
     - 1
   * - 2 MHz MCS 0
     - LDPC
     - access point
     - 198
     - 199, 199 good
     - 1
   * - 2 MHz MCS 4
     - LDPC
     - station
     - 194
     - 200, 200 good
     - 0
   * - 2 MHz MCS 4
     - LDPC
     - access point
     - 195
     - 200, 200 good
     - 0
   * - 2 MHz MCS 7
     - LDPC
     - station
     - 199
     - 200, 200 good
     - 0
   * - 2 MHz MCS 7
     - LDPC
     - access point
     - 198
     - 200, 200 good
     - 0
   * - 8 MHz MCS 9
     - LDPC
     - access point
     - 196
     - 200, 200 good
     - 0

No MPDU was flagged good with a CRC-32 that ``zlib`` rejected. Every lost PPDU of a run
delivered its MPDU with the FCS flag bad, except these three:

* 2 MHz MCS 0 LDPC, station: PPDU 83 ended unsupported, because its SIG was read as the
  S1G_LONG format. The front then sleeps to the end computed from that SIG, which lies after
  the true end, so the scoreboard also fails this PPDU's ``listen_status`` and ``cca_bound``
  checks, and the event counters read one good PPDU less and one unsupported PPDU more than it
  expects.
* 2 MHz MCS 0 BCC and LDPC, access point: PPDU 0, the first of the file, was never detected
  again, as in the runs before (``doc/known_issues.rst``). Both losses count in the figures.

This run did not play the PPDUs through the floating-point receiver (``--float-sig``), so
the SIGs that it loses on the same samples are not compared with those of the RTL here.

Each LDPC PPDU holds one codeword. Every LDPC PPDU lost with a bad FCS had its codeword stop
at the iteration cap with its checks failing, as the status interface of ``kd_ldpc`` reports
it.

.. list-table:: LDPC codewords of the RTL runs, ``make sensitivity``, commit e389405
   :header-rows: 1

   * - Point
     - Build
     - Codewords
     - At the cap (iterations)
     - Checks failing
     - Lost with a bad FCS
   * - 2 MHz MCS 0
     - station
     - 199
     - 6 (11)
     - 6
     - 6
   * - 2 MHz MCS 0
     - access point
     - 199
     - 2 (11)
     - 1
     - 1
   * - 2 MHz MCS 4
     - station
     - 200
     - 6 (11)
     - 6
     - 6
   * - 2 MHz MCS 4
     - access point
     - 200
     - 6 (11)
     - 5
     - 5
   * - 2 MHz MCS 7
     - station
     - 200
     - 1 (11)
     - 1
     - 1
   * - 2 MHz MCS 7
     - access point
     - 200
     - 3 (11)
     - 2
     - 2
   * - 8 MHz MCS 9
     - access point
     - 200
     - 30 (5)
     - 9
     - 4

At 8 MHz MCS 9 five codewords ended at the cap of 5 with failing checks and still gave a good
FCS, so their wrong bits lay outside the MPDU. The 2 MHz MCS 4 LDPC run of the access-point
build received one PPDU fewer than the earlier run, which had the 2 MHz reset cap of 12 (195
against 196). The lower cap can explain that, but the PPDU was not examined. The other 13 runs
received as many PPDUs as the earlier runs, with the same ``rx_end`` reasons and the same
range of ``cca_busy`` falls. In none of the seven LDPC runs did ``kd_ldpc`` hold back an LLR
beat.

Energy detect was held idle (threshold 127 dB), so that the fall of ``cca_busy`` shows the
computed end, and every decoded PPDU was checked against its true end. The check allows two
samples either side plus the 1 to 4 cycles to the fall, -31 to 36 cycles at 2 MHz and -7 to 12
at 8 MHz.

.. list-table:: Fall of ``cca_busy`` against the true end, ``make sensitivity``, commit e389405
   :header-rows: 1

   * - Point
     - Coding
     - Build
     - Decoded PPDUs
     - Fall, earliest to latest (cycles)
   * - 2 MHz MCS 0
     - BCC
     - station
     - 190
     - -29 to 19, PASS
   * - 2 MHz MCS 0
     - BCC
     - access point
     - 194
     - -29 to 19, PASS
   * - 2 MHz MCS 4
     - BCC
     - station
     - 192
     - 3 to 19, PASS
   * - 2 MHz MCS 4
     - BCC
     - access point
     - 193
     - -13 to 19, PASS
   * - 2 MHz MCS 7
     - BCC
     - station
     - 196
     - 3 to 3, PASS
   * - 2 MHz MCS 7
     - BCC
     - access point
     - 191
     - 3 to 3, PASS
   * - 8 MHz MCS 9
     - BCC
     - access point
     - 194
     - 3 to 3, PASS
   * - 2 MHz MCS 0
     - LDPC
     - station
     - 193
     - -29 to 35, PASS
   * - 2 MHz MCS 0
     - LDPC
     - access point
     - 198
     - -29 to 35, PASS
   * - 2 MHz MCS 4
     - LDPC
     - station
     - 194
     - -13 to 19, PASS
   * - 2 MHz MCS 4
     - LDPC
     - access point
     - 195
     - -13 to 19, PASS
   * - 2 MHz MCS 7
     - LDPC
     - station
     - 199
     - 3 to 3, PASS
   * - 2 MHz MCS 7
     - LDPC
     - access point
     - 198
     - 3 to 3, PASS
   * - 8 MHz MCS 9
     - LDPC
     - access point
     - 196
     - 3 to 3, PASS

With ``--ed-floor`` the threshold is set 8 dB over the antenna-referred noise of each point,
as ``doc/interface.rst`` tells a user to set it, and the end check is not run. The manual gain
was not run.

On ``7e64b07``, whose detector took the gain steps out of its rise check with runs of steps,
``make sensitivity TARGET_ARGS="--points 2mhz_mcs0 --coding bcc"`` ran the 2 MHz MCS 0 point
with BCC on both builds. The floating-point 10 % points were 5.85 dB (one chain) and 3.02 dB
(two chains). At 1 dB above them the station received 191 of 200 PPDUs (PER 0.045) and the
access point 194 of 200 (PER 0.030), every PPDU was detected and ended good, and ``cca_busy``
fell -29 to 19 cycles from the true end. ``TARGET_ARGS="--points 2mhz_mcs4 2mhz_mcs7 8mhz_mcs9
--coding bcc"`` then ran the other BCC points: the station reached PER 0.035 (2 MHz MCS 4,
16.18 dB) and 0.025 (MCS 7, 22.82 dB), and the access point 0.040 (13.00 dB), 0.045 (19.45 dB)
and 0.030 (8 MHz MCS 9, 24.21 dB), each 1 dB above the floating-point 10 % point, with every
PPDU detected and the end check passed. LDPC was not run on this RTL.

On ``7859a29``, whose detector takes the gain change of each block's own samples (``doc/det.rst``,
Gain steps), ``make sensitivity TARGET_ARGS="--coding bcc --reuse-bench"`` searched the seven
floating-point points again, with the same results (5.85, 3.02, 15.18, 12.00, 21.82, 18.45 and
23.21 dB), and ran every BCC point on its builds in one call. Each gave the same PER as on
``7e64b07`` (station 0.045, 0.035 and 0.025, access point 0.030, 0.040, 0.045 and 0.030), every
one of the 1,400 PPDUs was detected and ended good, and every end check passed. The seven
simulations took 267 to 869 s, two at a time beside other runs. LDPC was not run on this RTL.

Running a selection
~~~~~~~~~~~~~~~~~~~

``make sensitivity`` runs every point with both codings on both builds. You can run a part
of it through ``TARGET_ARGS`` and ``SENSITIVITY_BUILDS``, for example
``make sensitivity SENSITIVITY_BUILDS=ap TARGET_ARGS="--points 8mhz_mcs9 --coding ldpc"``.
A run of a selection ends with ``PASS on a reduced set of runs``.

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--points``
     - Points to run, out of ``2mhz_mcs0``, ``2mhz_mcs4``, ``2mhz_mcs7`` and ``8mhz_mcs9``
   * - ``--coding bcc``, ``--coding ldpc``
     - Codings to run (default both)
   * - ``--builds sta``, ``--builds ap``
     - Builds to run each point on (``SENSITIVITY_BUILDS`` through make). A point runs only
       on a build that has its width and MCS.
   * - ``--count <n>``
     - PPDUs per RTL run (200 for the target)
   * - ``--search-only``
     - Stops after the floating-point search
   * - ``--search-again``
     - Searches every floating-point point again rather than reading the kept result
   * - ``--workers <n>``
     - Floating-point searches run at once (default 2)
   * - ``--float-sig``
     - Also runs the floating-point receiver on every PPDU of the stimulus and lists the
       PPDUs whose SIG only one of the two receivers lost
   * - ``--extract <index> ...``
     - Writes these PPDUs of each run, each alone in a sample file, and stops
   * - ``--ed-floor``
     - Sets energy detect from the noise floor, which hides the computed end

The floating-point PER tool also runs LDPC-coded PPDUs on its own, for example
``cd dv/model && python3 -m kdmodel.per --mcs 0 --ldpc --chains 2 --snr 1 1.5 2``.

Listen power
------------

The mix is drawn with seed 900: 100 PPDUs at 2 MHz with MCS 0 to 7, PSDUs of 100 to
1,500 bytes, S1G_SHORT or S1G_LONG, all drawn uniformly. A PSDU above 511 bytes is
sent as an A-MPDU of MPDUs of at most 400 bytes with EOF padding. The PPDUs are
sorted by airtime, and the middle one of every five is addressed to the receiver (the
own ID in the SIG and the own receiver address), which keeps the addressed airtime
near 20 % for any seed. Of the others, the A-MPDUs carry a foreign ID, and the
unaggregated ones alternate between a foreign ID and a foreign receiver address with
the own ID, in airtime order. The PPDUs follow each other with 200 to 1,000 samples
of noise, at an SNR of 30 dB and no other impairment.

The LDPC mix holds the same PPDUs with the same addressing, noise and gaps, each sent with
LDPC and the extra symbol as the transmitter's rule sets it. An A-MPDU fills its initial
symbols (``N_SYM_init``) instead of the BCC symbols. Its runs set ``CTRL.LDPC_EN``, and the
runs of the release 1.0 mix leave it clear.

The same sample file runs twice on each build, once with ``CTRL.ID_FILTER``
and ``CTRL.RA_FILTER`` set and once with both clear. ``ID_MATCH0`` holds the own ID
and ``ID_MATCH1`` a group ID that no PPDU of the mix carries. The figure is the sum of
duty counters 5 to 12 (chest, eq, demap, dint, vit, sig, mpdu, ldpc) with the filters on
divided by the same sum with the filters off. It counts only if every PPDU ended with
its expected reason in both runs (good or filtered with the filters on, good with them
off), because a receiver that loses PPDUs also saves power. A PPDU with a foreign receiver
address is filtered only once its address is decoded, which for an LDPC PPDU is after its
first codeword.

.. list-table:: Listen power, ``make listen-power``, gain loop on
   :header-rows: 1

   * - Build
     - Mix
     - Addressed airtime
     - Duty, filters on against off
     - Measured on
     - Required
   * - Station
     - Release 1.0 (BCC)
     - 20.2 %
     - 22.4 %, PASS
     - Commit e389405
     - 25 % or less
   * - Station
     - LDPC
     - 20.2 %
     - 23.9 %, PASS
     - Commit e389405
     - 25 % or less
   * - Access point
     - Release 1.0 (BCC)
     - 20.2 %
     - 22.4 %, PASS
     - Commit e389405
     - 25 % or less
   * - Access point
     - LDPC
     - 20.2 %
     - 23.9 %, PASS
     - Commit e389405
     - 25 % or less

These figures replace those measured at commit 16b647e, before the clock gates of the LDPC bank
lines and the 2 MHz reset cap of 11, and every duty sum came out the same to the cycle. The runs
were made with the script of ``make listen-power`` once per build, so that both builds ran at
once, with the arguments that ``make listen-power LISTEN_BUILDS=sta`` and ``LISTEN_BUILDS=ap``
pass and a work folder of their own (``python3 dv/targets/listen_power.py --build
build/targets_sta --builds sta`` and the same for ``ap``). Each simulation took 15 to 22 minutes
in the station build and 19 to 31 minutes in the access-point build, two at a time per build.

Both mixes hold 20 addressed PPDUs, 68 with a foreign ID and 12 with a foreign receiver
address. In all eight runs every PPDU ended with its expected reason and no check of the
scoreboard failed.

.. list-table:: Post-FFT duty sums of the full mixes, in cycles
   :header-rows: 1

   * - Filters
     - Station, BCC
     - Access point, BCC
     - Station, LDPC
     - Access point, LDPC
   * - On
     - 15,375,480
     - 15,371,940
     - 13,779,017
     - 13,771,477
   * - Off
     - 68,614,898
     - 68,600,924
     - 57,655,976
     - 57,633,916

The LDPC mix spends more of its duty with the filters on than the BCC mix, 23.9 % against
22.4 % in the station build, because a PPDU to a foreign receiver address is decoded up to
the end of its first codeword before the filter can act. The LDPC decoder's own counter reads
the same as the MPDU unit's, 2,501,817 cycles with the filters on and 11,277,368 with them off
in the station build, and 2,500,549 and 11,273,196 in the access-point build. In the BCC runs
it counts only the flushes of the back end (24 cycles with the filters on), which
``doc/ctl.rst`` gives for every coding.

False detection
---------------

The stimulus is 200,000 samples (100 ms at 2 Msps) of complex Gaussian noise at
-35 dBFS rms on each of I and Q, independent on each chain. One MCS 0 PPDU 20 dB
above the noise follows it, to show that the receiver was listening, and 2,000 more
samples of noise end the file. The figure is the number of ``rx_start`` pulses and
the detection counter (event counter 0), each less the one detection of that PPDU. A
run in which that PPDU is not detected is not measured.

.. list-table:: False detection, ``make false-detect``, commit e389405
   :header-rows: 1

   * - Build
     - Gain loop on
     - Required
   * - Station
     - 0 ``rx_start``, 0 detections, PASS
     - At most 1
   * - Access point
     - 0 ``rx_start``, 0 detections, PASS
     - At most 1

These figures replace those measured at commit 16b647e, before the clock gates of the LDPC bank
lines and the 2 MHz reset cap of 11. The marker PPDU was detected and received in both runs, and
no check of the scoreboard failed. The runs took 118 s (station) and 193 s (access point) on the
loaded machine. The configuration is that of release 1.0, with ``CTRL.LDPC_EN`` clear, because
detection comes before the SIG and does not depend on it. Only the one noise level and the 2 MHz width were
run, and the manual gain was not run.

On ``7e64b07`` ``make false-detect`` gave 0 ``rx_start`` and 0 detections on both builds again,
with the marker PPDU received, and so it did on ``e605b9e``, whose detector takes the gain change
of each block's own samples (``doc/det.rst``, Gain steps), with every check passed (1,045 and
1,061). The simulations took 150 s and 248 s. On ``cd395c2``, whose detector counts the ADC's
rounding across a gain step and needs a least window power in its correlation test, it gave 0
``rx_start`` and 0 detections on both builds again, with the marker PPDU received and every
check passed (1,045 and 1,061), in 441 s and 561 s on the loaded machine.

Latency
-------

The latency of a PPDU is the later of its last MPDU byte on the stream and its ``rx_end``, in
cycles after its last sample, as the scoreboard prints them. The stream is never stalled, and
the iteration caps of ``LDPC_CFG`` keep their reset values (11, 8 and 5 at 2, 4 and 8 MHz). A
PPDU that is not detected, or that ends with a reason other than good, is not measured, and its
build fails. Every PPDU has short GI and S1G_SHORT, with twelve symbols of noise between PPDUs,
at an SNR of 40 dB.

``make latency`` plays three kinds of sample file for each build and width:

.. list-table::
   :header-rows: 1

   * - File
     - PPDUs
   * - BCC sweep
     - One PPDU per MCS (2 MHz MCS 9 does not exist). Each PSDU is the shortest from 40 to 511
       bytes with at least two data symbols that leaves the fewest pad bits after the tail (0 to
       2 bits in every case), so that the last byte is decoded from the end of a short-GI
       symbol.
   * - LDPC sweep
     - For each MCS and each codeword length that a PSDU of 1 to 511 bytes gives, the longest
       PSDU with the fewest pad bits (0 to 7), with the extra symbol as the transmitter's rule
       sets it. Its last byte is thus in the last codeword, which ends with the last symbol. At
       2 MHz the file also holds PSDUs of 1 and 2 bytes at MCS 6, 7 and 8 (the most shortened
       bits), and in the file of its width the PPDU with the most repeated bits of the build,
       once by the transmitter's rule and once with the extra-symbol bit set in the SIG. A
       PSDU of 4 to 29 bytes is a byte pattern with a good CRC-32 rather than a data frame,
       and the 1- and 2-byte PSDUs are expected with a bad FCS.
   * - LDPC cap
     - PPDUs whose last codeword runs to the cap. In the first, the last 40 % of the last
       codeword's bits (rounded up to whole symbols) come from a PPDU whose PSDU differs in that
       codeword, so the codeword fails its checks and the check pass stops at a failing layer.
       In the second, three BPSK PPDUs each carry 100 to 132 inverted bits in the last codeword,
       chosen with the bit-exact decoder model ``kdmodel.ldpc_fixed`` so that the codeword
       converges in the iteration at the cap. The stop rule then fails and the check pass reads
       every layer. This file counts only if at least one of its PPDUs ends at the cap with
       ``parity_ok`` 1.

The bench reports the ``parity_ok`` and iteration count of every LDPC codeword from the status
interface of ``kd_ldpc``, and the script prints them for the last codeword of each PPDU. The
PPDUs with the most repeated bits are 4 MHz MCS 4 with 39 bytes (378 of 486 bits) and 4 MHz
MCS 5 with 53 bytes and the bit set (648 of 648) in the station build, and 8 MHz MCS 7 with 145
bytes (1,314 of 1,494) and 8 MHz MCS 9 with 194 bytes and the bit set (1,860 of 1,884) in the
access-point build. A PSDU of 0 bytes is not run, because an unaggregated LDPC SIG with LENGTH 0
is unsupported and has no data field to decode.

.. list-table:: Latency, ``make latency``, commit e389405, clean, gain loop on
   :header-rows: 1

   * - Build
     - Worst latency
     - Required
   * - Station (2 and 4 MHz, MCS 0 to 7)
     - 742 cycles at 2 MHz, LDPC MCS 0 at the cap of 11 with its checks holding, PASS with 26
       cycles of margin. BCC 465 cycles at 4 MHz MCS 7. 77 of 77 PPDUs measured
     - 768 cycles or less
   * - Access point (2, 4 and 8 MHz, MCS 0 to 9)
     - 729 cycles at 8 MHz BCC MCS 9, PASS with 39 cycles of margin. LDPC 693 cycles at 8 MHz
       at the cap of 5. 121 of 121 PPDUs measured
     - 768 cycles or less

.. list-table:: Worst latency per width and case, commit e389405, clean, gain loop on, in cycles
   :header-rows: 1

   * - Build and width
     - BCC sweep
     - LDPC sweep
     - LDPC, checks fail at the cap
     - LDPC, checks hold at the cap
   * - Station, 2 MHz
     - 255 (MCS 7)
     - 274 (MCS 2 and 4, 3 x 1,944)
     - 698 (11 iterations)
     - 742 (11 iterations)
   * - Station, 4 MHz
     - 465 (MCS 7)
     - 361 (MCS 7, 2 x 1,944)
     - 684 (8 iterations)
     - 728 (8 iterations)
   * - Access point, 2 MHz
     - 205 (MCS 8)
     - 231 (MCS 2, 4 and 8, 3 x 1,944)
     - 430 (11 iterations)
     - 452 (11 iterations)
   * - Access point, 4 MHz
     - 380 (MCS 9)
     - 336 (MCS 7, 2 x 1,944)
     - 488 (8 iterations)
     - 510 (8 iterations)
   * - Access point, 8 MHz
     - 729 (MCS 9)
     - 614 (MCS 2, 4 and 8, 2 x 1,944)
     - 671 (5 iterations)
     - 693 (5 iterations)

These figures replace those measured at commit 16b647e, before the clock gates of the LDPC bank
lines and the 2 MHz reset cap of 11, and at commit 70a7992, whose RTL is that of e389405, and
every cell came out the same. The run was ``make latency`` with no ``TARGET_ARGS``,
so every width, MCS and coding of both builds, clean with the gain loop on. Its 20 simulations
took 4 to 131 s each and 6 minutes in all, and every one completed.

At 40 dB the last codeword of every sweep PPDU stopped after one or two iterations with its
checks holding. The shortest PSDUs gave at most 200 cycles (``rx_end``, 7 to 9 cycles after
their last byte) and the PPDUs with the most repeated bits at most 331 cycles in the station
build and 592 in the access-point build. All three PPDUs of every ``checks hold`` file ended at
the cap with ``parity_ok`` 1 and their MPDU whole with a good FCS. The spliced PPDUs ended at the
cap with ``parity_ok`` 0, and their MPDU arrived with a bad FCS and wrong bytes as intended, so
the scoreboard reports two ``mpdu_bytes`` failures in each of these runs and no other. Every
other PPDU ended good with its MPDU whole. Apart from the shortest PSDUs, the last byte and
``rx_end`` came in the same cycle.

The tightest LDPC case is the station build at 2 MHz. Its decoder takes 48 cycles per iteration
of a 1,944-bit codeword at rate 1/2 (``LDPC_ITERATION_CYCLES_2``), so a cap of 12 written to
``LDPC_CFG`` would add 48 cycles and exceed the limit (reasoned, not run at this commit). After a cap that ends with holding checks the
check pass reads the 12 layers once more, which costs 44 cycles more than a pass that stops at a
failing layer (742 against 698 cycles). The 4 MHz PPDU at its cap of 8 takes 728 cycles. The
access-point build also runs 11 iterations at 2 MHz and takes 452 cycles there. At 8 MHz the BCC
latency grows with the MCS, from 548 cycles at MCS 0 to 729 cycles at MCS 9. The worst PPDU
carries a 388-byte PSDU in two data symbols with 2 pad bits. S1G_LONG and aggregated PPDUs are
not part of the sweep.

Two more runs were made at e389405 on the same benches, with +50 kHz CFO, 25 ppm SFO and the
two-tap channel (``make latency TARGET_ARGS="--cfo 50e3 --ppm 25 --two-tap"``) and at the
manual gain (``make latency TARGET_ARGS="--gain manual"``). Both passed with the same worst
cases as the clean run, 742 and 465 cycles in the station build and 729 and 693 in the
access-point build. ``top/latency_w8_mcs9_sgi`` runs the worst BCC case in CI, at +50 kHz and
-50 kHz with 25 ppm SFO and two taps, and its scoreboard fails above 768 cycles.

On ``7e64b07`` the clean sweep, the impaired sweep and the manual gain all passed with the same
worst cases: 740 and 466 cycles in the station build (LDPC and BCC) and 696 and 732 in the
access-point build. On ``e605b9e``, whose detector takes the gain change of each block's own
samples, the three sweeps (``make latency``, then ``dv/targets/latency.py`` with ``--cfo 50000
--ppm 25 --two-tap`` and with ``--gain manual``) gave the same worst cases. The 4 cycles over the release at 8 MHz MCS 9 come from
the pilot fit, which waits for every pilot's CSI of the symbol (``doc/eq.rst``).

``make targets-ci`` runs the BCC sweep at 2 MHz only (``--coding bcc``). The 2 MHz LDPC sweep
files took 54 s (station) and 131 s (access point) of simulation in this run, and the 2 MHz
``checks hold`` files 34 and 58 s. They are not run in CI.

Throughput
----------

``make throughput`` plays one LDPC A-MPDU at 8 MHz MCS 9 with short GI on the access-point
build, clean at 40 dB with the gain loop on, and the MAC never stalls the stream. Its LENGTH is
511 symbols (511 initial symbols and no extra symbol), which gives 493 codewords of 1,944 bits
at rate 5/6. The A-MPDU holds 62 MPDUs of 1,200, 1,600 and 2,000 bytes in turn, and a last one
of 2,196 bytes that fills it to its last word. The bench counts every cycle in which the
demapper offers an LLR beat to ``kd_ldpc`` and ``in.ready`` is low, because that holds pass 2
of the equalizer, and also the cycles in which the equalizer offers a tone that the demapper
does not take. An MPDU counts as good when it arrives whole with the FCS flag good and a CRC-32
that ``zlib`` confirms.

.. list-table:: Throughput, ``make throughput``, commit e389405
   :header-rows: 1

   * - Figure
     - Measured
     - Required
   * - Cycles with an LLR beat held back at ``kd_ldpc``
     - 0 (119,574 beats taken)
     - 0
   * - Cycles with an equalized tone held back by the demapper
     - 0
     - Not a target
   * - MPDUs with a good FCS
     - 62 of 62, PASS
     - Every MPDU
   * - Codewords
     - 493 decoded, none failed its checks, 1 to 2 iterations (mean 1.31)
     - Not a target
   * - Last byte and ``rx_end`` after the last sample
     - 593 cycles
     - 768 cycles or less

These figures replace those measured at commit 16b647e, before the clock gates of the LDPC bank
lines and the 2 MHz reset cap of 11, and every one came out the same. The run took 40 s and no
check of the scoreboard failed. At 40 dB the decoder stops after one or two iterations, so the
run does not show the decoder at its cap of 5. At the cap a 1,944-bit
codeword at rate 5/6 takes about 100 cycles to decode against the 1,152 cycles of one short-GI
symbol, which carries about one codeword at this MCS (reasoned from ``doc/ldpc.rst``, not
run).

Checking the scripts
--------------------

With ``--echo`` the testbench's behavioural receiver answers in place of the RTL. It
delivers every PPDU, so a script that parses the bench correctly reports a PER of 0,
a latency of the behavioural receiver's fixed delays and no false detection. These
runs were made with ``TARGET_ARGS="--echo"`` on the benches of an earlier RTL and were not
repeated on the final RTL, and every one passed. The sensitivity points 2 MHz MCS 7 and 8 MHz MCS 9 gave PER 0.000
on 200 PPDUs each (``--points 2mhz_mcs7 8mhz_mcs9``), the whole latency sweep measured
all 45 PPDUs with a worst case of 315 cycles, and 20,000 samples of noise on the
station build (``--builds sta --samples 20000``) gave no false detection. No check
failed in these runs, so they do not exercise the bench's closing fatal error on
failed checks. The real runs of the latency sweep and of the sensitivity points do.
The listen-power figure was not checked this way, and neither were the LDPC files of
``make latency``, ``make throughput`` and the LDPC mix of ``make listen-power``.
