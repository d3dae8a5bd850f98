Measured results
================

The customer's four targets are measured on the RTL through the top-level testbench.
The scripts in ``dv/targets`` write the stimuli with the reference model, play them
through the testbench, and take each figure from the bench's log, from its capture of
the MPDU stream and from the counters read over APB at the end of the run. Every
script prints its progress, ends with the measured figure and ``PASS`` or ``FAIL``
against the requirement, and exits with a nonzero status on ``FAIL``.

The figures below were measured on the RTL as it stood when this page was last
written. Several units were still unfinished, so most figures are failures. Run the
make targets again to measure the current RTL.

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
     - About 15 minutes for the floating-point search, then four simulations of 3.3
       to 12.7 million cycles
   * - ``make listen-power``
     - ``dv/targets/listen_power.py``
     - Two simulations of 12.9 million cycles
   * - ``make false-detect``
     - ``dv/targets/false_detect.py``
     - Two simulations of 3.3 million cycles
   * - ``make latency``
     - ``dv/targets/latency.py``
     - Five simulations of about 0.3 million cycles
   * - ``make targets-ci``
     - The latency sweep of the station build at 2 MHz and 20,000 samples of noise
     - About 2 minutes 20 seconds, of which the bench build takes 2 minutes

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

The scripts build their own bench, ``kd_target_top`` in ``dv/targets``, which
instantiates ``tb_top`` and reads the duty and event counters over the bench's APB
master once the sample file has played and 20,000 more cycles have passed. It also
counts ``rx_start`` pulses. At most two simulations run at once.

A simulation counts as measured only when the bench prints its summary line and its
drain, with no watchdog, time-out or assertion stop. A run that is not measured fails
its target, and the script prints why. Check failures of the scoreboard do not stop a
measurement. They are expected in the sensitivity runs, where PPDUs are lost by
design, and the scripts list them per check.

Sensitivity
-----------

The floating-point 10 % point is found with ``kdmodel.per`` on the channel of the
PER tool (100-byte PSDU, CFO of +50 kHz or -50 kHz drawn per PPDU, 25 ppm SFO, a
second tap at -10 dB one sample late with a random phase per chain, AWGN). The search
steps 1 dB at a time with 100 PPDUs until the PER crosses 10 %, then measures
400 PPDUs at 0.5 dB steps across that interval and interpolates log PER between the
two points on either side of 10 %. The uncertainty given is the 95 % binomial
interval of a 400-PPDU estimate at 10 % (7.1 % to 12.9 %) mapped through that
interpolation. The receiver's settings are the model's defaults, including phase and
slope gains of 1.

The RTL is then given 200 PPDUs at that SNR plus 1 dB, each through the same channel
with its own draw, in one sample file per point, separated by four symbols of noise.
Each PPDU carries its own frame (a different sequence number and payload), so every
MPDU in the capture names its PPDU. A PPDU counts as received when its MPDU appears in
the capture whole, with the FCS flag good and a CRC-32 that ``zlib`` confirms.

.. list-table:: Sensitivity, ``make sensitivity``
   :header-rows: 1

   * - Point
     - Build, chains
     - Floating-point 10 % point
     - RTL run at
     - RTL PER, gain loop on
     - RTL PER, manual gain
     - Required
   * - 2 MHz MCS 0
     - station, 1
     - 5.85 dB +/- 0.24 dB
     - 6.85 dB
     - 1.000, FAIL
     - 1.000, FAIL
     - 0.10 or less
   * - 2 MHz MCS 4
     - station, 1
     - 15.18 dB +/- 0.22 dB
     - 16.18 dB
     - 1.000, FAIL
     - 0.045, PASS
     - 0.10 or less
   * - 2 MHz MCS 7
     - station, 1
     - 21.82 dB +/- 0.25 dB
     - 22.82 dB
     - 0.950, FAIL
     - 0.035, PASS
     - 0.10 or less
   * - 8 MHz MCS 9
     - access point, 2
     - 23.22 dB +/- 0.22 dB
     - 24.22 dB
     - 1.000, FAIL
     - Not measured, FAIL
     - 0.10 or less

The requirement does not say how the gain is set, so both modes were run, and only a
point that passes with the gain loop on meets the requirement as the receiver is
meant to be used. The manual-gain column was measured with
``make sensitivity TARGET_ARGS="--gain manual"``, and the same holds for the
manual-gain columns of the other targets. With the gain loop on, the receiver
detected none of the PPDUs at MCS 0 and 4, 11 of 200 at MCS 7, and 13 of 200 at
8 MHz, and those 13 ended with reason SIG CRC.

With the manual gain, every PPDU at 2 MHz was detected. At MCS 0, 180 PPDUs ended
with reason carrier lost early in their data and 20 with SIG CRC. The carrier-loss
margin was left at its reset value of 6 dB (``CARRIER_CFG``), while the
floating-point receiver uses 1.5 dB, and at 6.85 dB SNR a data symbol is only about
7.6 dB above the noise floor. The 8 MHz run stopped on the assertion
``a_return_on_time`` of the detector checker at cycle 1,273,039, so it was not
measured.

The 2 MHz points were not run on the access-point build, and no point was run with
the stream stalled.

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

The same sample file runs twice on the station build, once with ``CTRL.ID_FILTER``
and ``CTRL.RA_FILTER`` set and once with both clear. ``ID_MATCH0`` holds the own ID
and ``ID_MATCH1`` a group ID that no PPDU of the mix carries. The figure is the sum of
duty counters 5 to 11 (chest, eq, demap, dint, vit, sig, mpdu) with the filters on
divided by the same sum with the filters off. It counts only if every PPDU ended with
its expected reason in both runs (good or filtered with the filters on, good with them
off), because a receiver that loses PPDUs also saves power.

.. list-table:: Listen power, ``make listen-power``
   :header-rows: 1

   * - Mix
     - Addressed airtime
     - Gain loop on
     - Manual gain
     - Required
   * - 100 PPDUs, 20 addressed (the requirement's mix)
     - 20.2 %
     - Not measured, FAIL
     - Not measured, FAIL
     - 25 % or less
   * - 20 PPDUs, 4 addressed (reduced, ``TARGET_ARGS="--count 20"``)
     - 18.7 %
     - 100 % but not valid, FAIL
     - 21.2 %, PASS
     - 25 % or less

The full mix could not be measured with either gain setting. With the filters on,
both runs stopped on the assertion ``a_symbol_in_data`` of the gain-loop checker at
cycle 6,430,838, in the cycle after ``rx_end`` (filtered) of PPDU 55, an S1G_LONG
MCS 0 PPDU of 403 bytes to a foreign receiver address. With the filters off, the run
completed. With the manual gain all 100 PPDUs ended good, and the post-FFT duty was
68,641,436 cycles. With the gain loop on, only 14 of 100 did.

The reduced mix is drawn by the same rule with 20 PPDUs, and it runs in about a
minute per simulation. With the manual gain every PPDU ended as expected in both
runs, and the post-FFT duty was 2,364,888 cycles with the filters on and 11,140,543
with them off. With the gain loop on, one PPDU of 20 was detected, an addressed one,
so both runs show the same duty and the ratio says nothing about the filters. The
mix was not run on the access-point build.

False detection
---------------

The stimulus is 200,000 samples (100 ms at 2 Msps) of complex Gaussian noise at
-35 dBFS rms on each of I and Q, independent on each chain. One MCS 0 PPDU 20 dB
above the noise follows it, to show that the receiver was listening, and 2,000 more
samples of noise end the file. The figure is the number of ``rx_start`` pulses and
the detection counter (event counter 0), each less the one detection of that PPDU. A
run in which that PPDU is not detected is not measured.

.. list-table:: False detection, ``make false-detect``
   :header-rows: 1

   * - Build
     - Gain loop on
     - Manual gain
     - Required
   * - Station
     - Not measured, FAIL
     - 0 ``rx_start``, 0 detections, PASS
     - At most 1
   * - Access point
     - Not measured, FAIL
     - 0 ``rx_start``, 0 detections, PASS
     - At most 1

With the gain loop on, neither build detected anything, the marker PPDU included, so
the run shows nothing about false detections. Only the one noise level and the
2 MHz width were run.

Latency
-------

One sample file per build and width holds one S1G_SHORT PPDU with short GI for each
MCS of that build and width (2 MHz MCS 9 does not exist), separated by twelve symbols
of noise, at an SNR of 40 dB. Each PSDU length is the shortest from 40 to 511 bytes
with at least two data symbols that leaves the fewest pad bits after the tail (0 to 2
bits in every case), so that the last byte is decoded from the end of a short-GI
symbol. The latency of a PPDU is the later of its last MPDU byte on the stream and its
``rx_end``, in cycles after its last sample, as the scoreboard prints them. The
stream is never stalled. A PPDU that is not detected, or that ends with a reason
other than good, is not measured, and its build fails.

.. list-table:: Latency, ``make latency``
   :header-rows: 1

   * - Build
     - Gain loop on
     - Manual gain
     - Required
   * - Station (2 and 4 MHz, MCS 0 to 7)
     - 296 cycles at 2 MHz MCS 6, 4 of 16 PPDUs measured, FAIL
     - 310 cycles at 2 MHz MCS 7, 8 of 16 PPDUs measured, FAIL
     - 768 cycles or less
   * - Access point (2, 4 and 8 MHz, MCS 0 to 9)
     - 242 cycles at 2 MHz MCS 6, 4 of 29 PPDUs measured, FAIL
     - 261 cycles at 2 MHz MCS 8, 9 of 29 PPDUs measured, FAIL
     - 768 cycles or less

Every 2 MHz PPDU was measured with the manual gain, from 223 to 310 cycles. No 4 or
8 MHz PPDU was measured in either build. With the manual gain every one of them ended
with reason SIG CRC, and with the gain loop on 21 ended with SIG CRC and 7 were not
detected. With the gain loop on, every second 2 MHz PPDU was not detected, the one
after a PPDU that was received. The worst case of the budget, 8 MHz MCS 9 with short
GI in the access-point build, has therefore not been measured. S1G_LONG and
aggregated PPDUs are not part of the sweep.

Checking the scripts
--------------------

With ``--echo`` the testbench's behavioural receiver answers in place of the RTL. It
delivers every PPDU, so a script that parses the bench correctly reports a PER of 0,
a latency of the behavioural receiver's fixed delays and no false detection. These
runs were made with ``TARGET_ARGS="--echo"`` on the sensitivity points 2 MHz MCS 7 and
8 MHz MCS 9 (PER 0.000 on 200 PPDUs each), on the whole latency sweep (all 45 PPDUs
measured) and on 5,000 samples of noise. The behavioural receiver of that bench kept
no counters, so the noise run failed because the detection counter missed the
marker PPDU, as it must, and the listen-power figure cannot be checked this way.
