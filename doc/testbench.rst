Top-level testbench
===================

The top-level testbench is a module-based SystemVerilog bench in ``dv/tb``. Its top
module, ``tb_top``, instantiates the access-point receiver ``kd_rx_ap`` or, when the
define ``KD_BUILD_STA`` is set, the station receiver ``kd_rx_sta``. It plays a case
written by the reference model (see the reference model document) into the ADC
ports, boots the tables and the case's configuration over APB, takes the MPDU
stream with a sink that stalls at random or in a fixed pattern, and compares everything the receiver
reports with the case's expected-result file. Every test ends with one line of the
form ``<test>: N passed, M failed``, and a failing test ends with ``$fatal``, so
the simulator exits with a nonzero status.

.. list-table:: Testbench files
   :header-rows: 1

   * - File
     - Contents
   * - ``kd_tb_pkg.sv``
     - Case readers, expected and delivered PPDU and MPDU records, the check counter
       and the seeded generator
   * - ``tb_top.sv``
     - Clock, reset, device, sample player, scenarios, register checks, the probe of
       ``STATUS`` at each computed end, and the cycle watchdog
   * - ``tb_adc.sv``
     - ADC and RF gain model, one instance per chain
   * - ``tb_gain.sv``
     - Gain settling check on the ADC codes and gain indices of every chain
   * - ``tb_apb.sv``
     - APB4 master
   * - ``tb_axis_sink.sv``
     - AXI4-Stream sink with stalls, protocol checks and the capture writer
   * - ``tb_scoreboard.sv``
     - Receive events, receive vector, MPDUs, latency and release checks
   * - ``tb_echo.sv``
     - Behavioural receiver used only to check the testbench itself
   * - ``tb_cover.sv``
     - Covergroups of the test plan's cover points
   * - ``tb.f``
     - File list
   * - ``pcap_check.py``
     - Dissects the capture with tshark and compares it with the case
   * - ``selftest.txt``
     - Self-check runs against the behavioural receiver

Running a test
--------------

``make test`` builds both receivers with the testbench and runs every line of
``dv/tests/tests.txt``, followed by the capture check. A line of that list reads
``<name> <build> <case stem> <plusargs>``, where the build is ``ap`` or ``sta``.
A line that carries ``+make_test_only`` runs in ``make test`` but not in ``make coverage``,
which is the run CI makes. The runner takes the tag off before it starts the test.
To run one test by hand, build once from the repository root and start the
binary with the test's plusargs::

   verilator --binary --assert --timing -j 0 -Wno-fatal --top-module tb_top \
       -Mdir build/obj_ap -f rtl/kd_rx_ap.f -f rtl/kd_check.f -f dv/tb/tb.f
   build/obj_ap/Vtb_top +test=mcs0_clean +case=dv/tests/cases/mcs0_clean \
       +tables=dv/tables/kd_tables.txt +out=build
   python3 dv/tb/pcap_check.py build/mcs0_clean.pcap dv/tests/cases/mcs0_clean.exp

For the station build, add ``-DKD_BUILD_STA``, use ``rtl/kd_rx_sta.f`` and a separate
``-Mdir``. For a random initial state, add ``+verilator+rand+reset+2`` and
``+verilator+seed+N`` to the run. The same file lists also run in the project's
four-state simulator, whose command is given in ``tools/README.rst``.

Every run prints its progress with the cycle count in brackets: the boot, each play
of the sample file, every ``rx_start``, the SIG fields, the quality fields, every
``rx_end`` with its reason and latency, every MPDU with its first bytes, and the
time at which ``cca_busy`` fell. At the end it prints how many last beats kept 1, 2, 3
and 4 bytes. A failed check prints ``ERROR check <name>`` and a
specific message. The first ten failures of each check are printed, and all are
counted. At the end the failures are listed per check.

An assertion inside the receiver stops the simulation at once, before the summary
line. The test then fails on its exit status.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+test=<name>``
     - ``unnamed``
     - Name printed in the summary and used for the capture file
   * - ``+case=<stem>``
     - ``dv/tests/cases/mcs0_clean``
     - Case files ``<stem>.smp``, ``<stem>.cfg`` and ``<stem>.exp``
   * - ``+tables=<file>``
     - ``dv/tables/kd_tables.txt``
     - Table boot file
   * - ``+out=<folder>``
     - ``.``
     - Folder of ``<test>.pcap`` and ``<test>.pcap.plan``. It must exist.
   * - ``+scenario=<name>``
     - ``play``
     - ``play``, ``overflow``, ``reset``, ``registers``, ``meet``, ``agc_start``, ``collide``,
       ``config``, ``pilot_read``, ``events_clear``, ``duty`` or ``bring_up``
   * - ``+repeat=<n>``
     - 1
     - Plays of the sample file in the ``play`` and ``overflow`` scenarios
   * - ``+gain_loop``
     - off
     - Sets ``CTRL.AGC_EN`` in the case's configuration writes, so the gain loop
       runs in place of the manual gain
   * - ``+play_levels=<dB,...>``
     - none
     - Level of each play against the case's samples, the last one for every later play
   * - ``+agc_start=<kind>``
     - ``enable``
     - How the ``agc_start`` scenario starts the gain loop in front of each play: after a reset
       (``reset``) or by setting ``CTRL.AGC_EN`` (``enable``)
   * - ``+gain_settle``
     - off
     - Checks gain settling on every STF of the case at the ADC ports (``gain_settle``)
   * - ``+max_cycles=<n>``
     - 3,000,000
     - Cycle budget. The watchdog fails the test when it is used up.
   * - ``+stall_pct=<n>``
     - 0
     - Percentage of cycles with ``m_axis_tready`` low
   * - ``+stall_seed=<n>``
     - 1
     - Seed of the stall pattern
   * - ``+stall_low=<n>``
     - 0
     - With n above 0, ``m_axis_tready`` follows a fixed pattern in place of the random
       stalls: n cycles low, then ``+stall_high`` cycles high, in turn
   * - ``+stall_high=<n>``
     - 1
     - Cycles high in each period of the fixed pattern
   * - ``+stall_runs=<n>``
     - 0
     - Low runs of the fixed pattern, after which ``m_axis_tready`` stays high. With 0 the
       pattern repeats to the end of the run.
   * - ``+pre_lines=<n>``, ``+post_lines=<n>``
     - 0, 100
     - Sample periods of padding before the first play and after the last
   * - ``+pad_noise=<rms>``
     - 0
     - Gaussian noise in the padding, in file units (1/16 LSB at gain index 64).
       With 0 the padding is zero.
   * - ``+drain_cycles=<n>``
     - 40,000
     - Longest wait for the last ``rx_end`` and MPDU after the last sample
   * - ``+reset_line=<n>``
     - middle of the first PPDU
     - Sample line at which the ``reset`` scenario asserts ``rst_n``
   * - ``+chan_between=<n>``
     - off
     - The ``play`` scenario writes ``n`` to ``CHAN`` after each play but the last, waits 64
       sample lines and writes the case's own ``CHAN`` value back
   * - ``+next_case=<stem>``
     - none
     - After the last play, the ``play`` scenario writes the ``CHAN`` value of the case
       ``<stem>``, found in the folder of ``+case``, moves the sample player to that width's
       rate from the cycle after the write, and plays that case once with its own expectations
   * - ``+pilot_tables=<file>``
     - none
     - Table file booted with the ``+tables`` file. Each of its writes replaces the write to
       the same address, or is added.
   * - ``+reset_on_stream``
     - off
     - The ``reset`` scenario asserts ``rst_n`` once the sink holds 8 bytes of an
       unfinished MPDU
   * - ``+reset_state=<field>:<n>``
     - none
     - The ``reset`` scenario reads ``STATUS`` from the start of the play until the front
       (``front``) or back (``back``) state field equals n, then asserts ``rst_n``
   * - ``+enable_line=<n>``
     - none
     - Boots with ``CTRL.RX_EN`` clear and sets it at sample line n of the first play. When
       the first PPDU starts less than 4 L samples after line n, it may go undetected, as
       the detector's guide allows, and if it does it is dropped from the expectations.
       Otherwise it must be received.
   * - ``+disable_line=<n>``
     - none
     - With ``+enable_line``, boots with ``CTRL.RX_EN`` set and clears it at sample line n.
   * - ``+overflow_rule``
     - off
     - Checks the outcome of every PPDU that ended in overflow or started on a full buffer
       (``overflow_flag``, ``overflow_full_start``)
   * - ``+meet=<kind>``
     - none
     - Meeting that the ``meet`` scenario provokes: ``ldpc_en``, ``rx_en``, ``rx_en_stop``,
       ``cap``, ``count_clear`` or ``reset``
   * - ``+meet_codewords=<n>``
     - none
     - LDPC codewords of the case's PPDU, which the counter checks of ``meet`` expect
   * - ``+meet_beat=<n>``, ``+meet_offsets=<d,...>``
     - 1, 0
     - In ``meet=reset``, one reset per offset, each in its own play. An offset of 0 or more
       counts cycles from beat n of the play. A negative one counts back from beat n of a
       reference play played first.
   * - ``+read_back_all``
     - off
     - The ``registers`` scenario also writes ones and zeros to every writable register and
       reads them back
   * - ``+cca_end``
     - off
     - Times the first fall of ``cca_busy`` after each ``rx_start`` against the PPDU's true
       end and checks it for every PPDU that ends good (``cca_end``). Run it only with energy
       detect idle, that is with its threshold above the signal.
   * - ``+irq``
     - off
     - Enables every interrupt after the boot and checks ``irq`` and ``IRQ_STATUS``
       after each ``rx_end``
   * - ``+ctrl_set=<hex>``, ``+ctrl_clear=<hex>``
     - 0, 0
     - Bits set and cleared in the case's ``CTRL`` write
   * - ``+front_after_end=<letters>``
     - none
     - One letter per PPDU of the case for the ``front_after_end`` check: ``S`` asleep to the
       computed end, ``L`` back in listen, ``-`` not checked
   * - ``+start_line=<n>``
     - none
     - In ``bring_up``, the sample line at which ``CTRL`` is written, with ``CTRL.RX_EN`` and, with
       ``+gain_loop``, ``CTRL.AGC_EN`` together
   * - ``+late_write=<line>,<address>,<data>``
     - none
     - In ``bring_up``, one register write (address and data in hex) at a sample line of the play
   * - ``+outcome=<letters>``
     - none
     - One letter per PPDU of the case: ``F`` good with the FCS of its MPDUs good or bad (a bad
       one is compared by length only), ``O`` open, ``E`` a SIG that gives no data symbol, ``-``
       as the case says. An ``E`` PPDU has ``nsym 0`` without being of another width, so it must
       give ``rxv_sig_valid``, and its computed end can lie before its SIG is decoded, so the listen
       probe and ``cca_bound`` count from the later of its computed end and its ``rx_end``. An open PPDU may go undetected or end with any reason. Its MPDUs are compared by
       length only when their FCS is bad and are not expected when its reason delivers nothing,
       and the listen probe and the ``cca_release`` and ``cca_bound`` checks skip it. An MPDU
       with a bad FCS under ``F`` or ``O`` is listed in the capture plan as unpaired.
   * - ``+false_detections``
     - off
     - Allows ``rx_start`` with no PPDU of the case in the air. Each such detection must still
       end with its ``rx_end``, and ``event_count`` counts it with its reason.
   * - ``+echo``
     - off
     - The behavioural receiver answers in place of the device
   * - ``+break_check=<check>``
     - none
     - Corrupts one expectation of the named check

Stimulus
--------

The sample player strobes ``adc<c>_valid`` every 32, 16, 8 or 4 cycles, as the width in
the case's ``CHAN`` write gives (1, 2, 4 or 8 MHz), with both chains in the same cycle. A case with one
chain plays the same samples into chain 1 of the access-point build. Between and
after plays the antenna signal is zero unless ``+pad_noise`` is given.

Each ADC model turns the antenna value x of the sample file into a code with
``code = clip12(round(x/16 * 10^((g-64)/20)))``, where g is the receiver's own
``gain<c>_index`` and rounding is half to even, as the reference model does it. A
gain change takes effect 32 cycles after the index changes. An unknown gain index
counts as 64 and is reported at the end.

The APB master drives a setup and an access phase, waits up to 256 cycles for
``pready`` and returns ``prdata`` and ``pslverr``. It boots every line of the table
file, then every line of the case's configuration file. Only transfers to the
traveling-pilot table may have wait states.

The sink drives ``m_axis_tready`` from a seeded xorshift generator, so the stall
pattern is the same in every simulator. With ``+stall_low`` it follows a fixed pattern
instead, which holds ``tready`` low until the first cycle with ``tvalid`` high and then
starts with its first low run. A period of one cycle low and one high toggles ``tready``
every cycle, a long low run with one cycle high gives single-cycle pulses, and one low
run (``+stall_runs=1``) holds the stream once for a given time. After every low run of
256 cycles or more the sink prints how many beats left back to back once ``tready``
rose. The ``overflow`` scenario holds
``tready`` low for whole plays.

Checks
------

Each check has a name, which is the name printed on failure and the name that
``+break_check`` takes. The expected values come from the case's files and from
the specification, never from the receiver.

.. list-table:: Checks
   :header-rows: 1

   * - Check
     - What it compares
   * - ``mpdu_bytes``
     - Bytes of every MPDU with the expected MPDU. An expected MPDU marked truncated,
       and under overflow an MPDU delivered as truncated, may be a prefix. In a PPDU
       whose ``ldpc`` line allows failed codewords, an MPDU with ``fcs_ok`` low is paired
       with the next expected MPDU of its PPDU, and only its length is compared.
   * - ``mpdu_subframe``, ``mpdu_aggregated``, ``mpdu_resync``
     - ``tuser`` subframe index, aggregated and resynchronized flags
   * - ``mpdu_fcs``, ``mpdu_truncated``
     - ``fcs_ok`` and ``truncated`` of the last beat. In a PPDU that may fail codewords,
       ``fcs_ok`` must be high exactly when the bytes equal the expected ones.
   * - ``mpdu_seq``
     - ``tuser`` sequence number against ``rxv_seq`` of the PPDU. A delivered MPDU is paired
       only with an expected MPDU of a PPDU whose ``rxv_seq`` equals its sequence number, the
       earliest pending one first, so it is never paired with a PPDU that ended without
       delivering, such as a SIG CRC failure.
   * - ``mpdu_order``, ``mpdu_once``
     - MPDUs in air order, none skipped, none delivered twice, none before the
       ``rx_start`` of its PPDU
   * - ``mpdu_missing``, ``mpdu_unexpected``
     - Every expected MPDU delivered by the end, and no MPDU beyond them
   * - ``axis_protocol``, ``axis_keep``, ``axis_user``
     - Beat stable while stalled, ``tkeep`` all ones except a low-aligned last beat,
       and ``tuser`` fields other than the last-beat status equal on every beat
   * - ``axis_status``
     - ``fcs_ok`` and ``truncated`` low on every beat of an MPDU but its last
   * - ``rx_end_reason``
     - Reason of every ``rx_end``
   * - ``rx_pair``
     - ``rx_start`` and ``rx_end`` alternate, and every ``rx_start`` has its
       ``rx_end``
   * - ``unexpected_detection``, ``missed_detection``
     - An ``rx_start`` only while a PPDU of the case is in the air, and one for every
       PPDU
   * - ``seq``
     - ``rxv_seq`` one more than the previous PPDU's, and unchanged at
       ``rxv_sig_valid``
   * - ``sig_valid``, ``sig_format``, ``sig_bw``, ``sig_mcs``, ``sig_length``,
       ``sig_aggregated``, ``sig_short_gi``, ``sig_id``, ``sig_uplink``
     - One ``rxv_sig_valid`` for every PPDU whose SIG passes, none for a SIG CRC
       failure or a PPDU of another width (``unsupported`` with ``nsym 0`` in the ``.exp``
       file), and each field at the pulse. ``rxv_format`` is 2 and ``rxv_bw`` 0 for S1G_1M.
   * - ``sig_known``
     - Sequence number, RSSI and CFO known at ``rxv_sig_valid``
   * - ``sig_hold``, ``quality``
     - ``rxv_quality_valid`` with ``rx_end`` of every good or carrier-lost PPDU, never
       for a SIG CRC failure or an unsupported PPDU, SNR and SFO known, and the SIG
       fields unchanged since ``rxv_sig_valid``
   * - ``quality_snr``, ``quality_sfo``
     - ``rxv_snr`` and ``rxv_sfo`` at ``rxv_quality_valid`` within the tolerance of the case's
       ``quality`` line, for the PPDUs that carry one
   * - ``vector_rssi``, ``vector_cfo``
     - ``rxv_rssi`` and ``rxv_cfo`` at ``rxv_sig_valid`` within the tolerance of the case's
       ``vector`` line, for the PPDUs that carry one. The CFO is compared in Hz at the width of
       the PPDU.
   * - ``listen_status``
     - ``STATUS`` front state LISTEN, read so that it is sampled 64 cycles after the
       computed end
   * - ``cca_hold``
     - ``cca_busy`` high from the cycle after ``rx_start`` until 64 cycles before the
       computed end, for every PPDU except a SIG CRC failure. The receiver's computed
       end comes from its own timing estimate, so it may lead the model's by up to the
       64 cycles allowed for the release.
   * - ``cca_release``
     - ``cca_busy`` falls after each computed end before the next PPDU's first sample
       or the end of the run. The time is printed. For a PPDU with no data symbol (``E``)
       the check is skipped, with a note, when the next PPDU starts before its ``rx_end`` or
       within 192 cycles after it, because its term falls with its ``rx_end`` and energy
       detect may then need the 192 cycles of ``cca_bound``.
   * - ``cca_bound``
     - ``cca_busy`` low at some cycle within 192 cycles after the computed end (the air end of
       a SIG CRC PPDU) of every detected PPDU that no other PPDU follows within that time.
       The bound is the specification's for the energy-detect window.
   * - ``cca_end``
     - With ``+cca_end``, ``cca_busy`` falls for every PPDU that ends good between 2 samples
       before and 2 samples after its true end, taken as the strobe of the first sample after
       it, plus 1 to 4 cycles. That is -31 to +36 cycles at 2 MHz, -15 to +20 at 4 MHz and
       -7 to +12 at 8 MHz. A strobe is counted in the cycle that the receiver samples it, and
       a fall in the first cycle that shows ``cca_busy`` low. Each fall is printed with its
       offset.
   * - ``latency_end``
     - ``rx_end`` at most 768 cycles after the PPDU's last sample. The limit holds for the
       reset caps of ``LDPC_CFG``, so it is printed only for a PPDU that may fail codewords
       at a cap above the reset cap of its width.
   * - ``latency_byte``
     - Last byte of the PPDU's last MPDU at most 768 cycles after its last sample.
       With stalls, or under the same exception as ``latency_end``, it is printed only.
   * - ``reset_outputs``, ``axis_reset``
     - From the second reset cycle on, every output that the specification names is
       low, and the gain index is 64
   * - ``apb_first_access``
     - A read of ``BUILD`` that starts in the first cycle after reset returns the
       build's value without error
   * - ``reg_reset``, ``reg_error``, ``reg_write``, ``reg_table``
     - Reset values, refused transfers, read-back of a written register, and a
       refused table write while the receiver is enabled
   * - ``apb_wait``
     - No wait state below the traveling-pilot table
   * - ``apb_read``
     - A read made without a check name of its own (the reads of the reset values)
       completes within 256 cycles without ``pslverr``
   * - ``event_count``
     - At the end of every scenario but ``overflow``, each event counter equals the
       number of PPDUs since the last reset with that outcome (detections in counter
       0), and ``ERR_STATUS`` is 0. A ``COUNT_CLEAR`` write of the ``meet`` scenario drops
       the detections and ends before it.
   * - ``ldpc_counters``
     - At the end of every scenario, for a case whose PPDUs carry ``ldpc`` lines,
       ``LDPC_CODEWORDS`` and ``LDPC_FAILED`` within the sums of the bounds of the PPDUs
       since the last reset, and ``LDPC_ITERATIONS`` within the bounds given below. A PPDU
       that the ``meet`` scenario makes unsupported adds nothing, one that ended before a
       ``COUNT_CLEAR`` of that scenario adds nothing, and one that a clear cut adds only its
       maximum.
   * - ``irq``
     - With ``+irq``, two cycles after each ``rx_end`` the ``irq`` line is high and
       ``IRQ_STATUS`` holds exactly the bits of that PPDU's outcome. Writing them back
       clears ``IRQ_STATUS`` and ``irq``.
   * - ``table_write``, ``config_write``
     - Every boot write completes without ``pslverr``
   * - ``gain_known``
     - Gain index known out of reset
   * - ``overflow``
     - At least one PPDU ends with reason overflow in the ``overflow`` scenario
   * - ``overflow_flag``
     - With ``+overflow_rule``, a PPDU that ended in overflow delivered its MPDUs in order up
       to one MPDU whose last beat is flagged truncated, and nothing after it. Every MPDU
       before the flagged one arrived, so no MPDU was lost without a flagged beat.
   * - ``overflow_full_start``
     - With ``+overflow_rule``, a PPDU with MPDUs that started while the buffer was still full
       from an earlier overflow (no beat taken since) ends in overflow and delivers nothing or
       one MPDU flagged truncated
   * - ``reset_state``
     - The state named by ``+reset_state`` was read from ``STATUS`` before the budget ran out
   * - ``reg_read_back``
     - With ``+read_back_all``, every writable register reads back the implemented bits of
       all ones and then 0 (0 for ``IRQ_STATUS``, ``ERR_STATUS`` and ``COUNT_CLEAR``), and
       ``SAMPLE_COUNT`` advances by 64 +/- 1 over 64 sample periods. The duty counters are read
       but their values are not checked.
   * - ``meet_write``
     - A write of the ``meet`` scenario completes without ``pslverr`` and reads back at once
   * - ``meet_timing``
     - The write met the PPDU it was aimed at (after its ``rx_start``, before its ``rx_end``),
       ``STATUS`` showed the decode tail before the ``rx_end``, a reset found a PPDU open, and a
       timed transfer started at its edge. The codeword reports come at the same edges in
       every play (see ``meet``).
   * - ``meet_status``, ``meet_counts``
     - Reads of ``STATUS`` and of the LDPC counters made by ``meet`` complete without
       ``pslverr``
   * - ``meet_ldpc_en``
     - ``LDPC_CODEWORDS`` grows by ``+meet_codewords`` with no failed codeword over a PPDU that
       met a write of ``CTRL.LDPC_EN``, and by nothing over one that ends unsupported
   * - ``meet_cap``
     - Over a PPDU that found a cap of 1 at detection, ``LDPC_ITERATIONS`` grows by exactly
       its codewords. Over one that found 16, it grows by more, with no failed codeword.
   * - ``meet_count_clear``
     - After each clear the LDPC counters hold at most the one report after it, with
       iterations from 1 to 16 and failures at most the codewords. A clear two or more edges
       before the first read that shows a report leaves that report counted, and a clear one
       edge before that read or later, which meets the report or follows it, leaves it lost.
   * - ``meet_rx_en``
     - ``STATUS`` reads idle 64 cycles after the ``rx_end`` of a PPDU that met a cleared
       ``CTRL.RX_EN``
   * - ``stopped_cca``
     - In ``meet=rx_en_stop``, ``cca_busy`` low in every cycle from the later of 64 cycles after
       the computed end and 64 cycles after the write that cleared ``CTRL.RX_EN``, until the
       enable is set again or the run ends. The 64 cycles allow the return to listen and one
       energy-detect update. Two such intervals must be watched.
   * - ``stopped_status``
     - In ``meet=rx_en_stop``, ``STATUS`` reads 0x10 (idle, no PPDU open, ``cca_busy`` low) 64
       cycles after the ``rx_end`` of a PPDU that met the cleared enable, and in the middle of a
       PPDU played while the receiver is stopped
   * - ``gain_settle``
     - With ``+gain_settle``, on each chain, every STF that the gain loop attacks has its last
       gain change in effect (32 cycles after the index changed) by the strobe of the first
       sample of its fifth period, 1,024 cycles after its first, and the mean ADC power of its
       periods 5 to 10 within 3 dB of the ``AGC_CFG`` target, as ``doc/agc.rst`` (Settling)
       requires. The loop's windows do not show at the ports, so an STF counts as attacked
       when every L/2-sample window that starts in its first period lies more than 2.8 dB over
       the target (2.5 dB and the 0.3 dB of the measurement) at the ADC, when one of its first
       1.5 periods clips, or when some such window lies more than 2.2 dB over the target and the
       loop has lowered the index by the end of the STF. Other STFs are printed with their
       window powers and not checked. A run that sees no attacked STF fails.
   * - ``sig_smoothing``
     - ``rxv_smoothing`` at ``rxv_sig_valid`` equals the SIG smoothing bit of the case (``smooth``
       in the ``.exp`` file)
   * - ``front_after_end``
     - With ``+front_after_end``, ``STATUS`` read 64 cycles after the ``rx_end`` of a PPDU marked
       ``S`` shows the front state SLEEP with ``cca_busy`` set and no PPDU outstanding, and the read
       ends at least 64 cycles before the computed end. For ``L`` it shows LISTEN with no PPDU
       outstanding.
   * - ``lone_strobe``
     - In ``collide``, ``ERR_STATUS`` bit 0 and ``IRQ_STATUS`` bit 5, which a chain-1 strobe without
       chain 0 sets in the cycle after it, do not show in a read whose access cycle is that update
       cycle and show in one a cycle later, ``irq`` follows them with only bit 5 enabled, and 32
       such strobes in the data field of a PPDU leave it received and ``ERR_STATUS`` at 1
   * - ``collide_status``
     - In ``collide``, a write of 1 to that bit whose access cycle lies 2, 1 or 0 cycles before
       the update cycle leaves the bit set, and one 1 or 2 cycles after it leaves the bit clear. A
       write of 0x3F to ``IRQ_STATUS`` in the update cycle, after a good PPDU, leaves only bit 5.
   * - ``collide_timing``
     - Each timed transfer of ``collide`` took its planned number of edges without ``PSLVERR``
   * - ``events_clear``
     - In ``events_clear``, ``EVENT[0]`` reads 1 after a ``COUNT_CLEAR`` whose access cycle is the
       cycle before the detection cycle (two cycles before ``rx_start``) and 0 after one in that
       cycle or the next. ``EVENT[1]`` reads 1 after a clear in the cycle before the ``rx_end`` of a
       good PPDU and 0 after one in the ``rx_end`` cycle or the next. A read of ``EVENT[1]`` in the
       ``rx_end`` cycle returns 0 and one in the next cycle 1.
   * - ``duty``
     - In ``duty``, each duty counter against the enabled cycles that ``doc/ctl.rst`` (Duty
       counters) gives for one PPDU, with a read at access cycle r after a clear at access cycle c
       counting cycles c + 1 to r - 1. In listen alone agc, ring and det count every cycle and the
       others none. For each PPDU, with D two cycles before ``rx_start``, S two cycles before
       ``rxv_sig_valid`` and Q two cycles after
       ``rx_end``: agc and ring count every cycle, and det every cycle but D + 1 to E, where E must
       lie within 2 samples of the true end. sync, fft and chest count D to Q (D to S + 2 when
       refused), mpdu S + 1 to Q, and ldpc S + 1 to Q for LDPC and nothing for BCC. eq and demap
       read alike, and so do dint and vit. Because the SIG window's first cycle shows at no port,
       dint equals eq for BCC and is Q - S below it for LDPC, and sig is Q - S - 2 below eq, or one
       above it when refused. A refused PPDU counts no mpdu or ldpc cycle.
   * - ``drain_rate``
     - After ``tready`` rises from a low run of 256 cycles or more, beats leave in consecutive
       cycles at least until every word of the PPDUs whose ``rx_end`` came 3 cycles or more
       before the rise has left. Skipped, with a note, after a reset or when a PPDU ended for
       carrier loss or overflow, whose MPDU lengths are open.
   * - ``meet_config``
     - In ``config``, the gain index of every chain holds its value at ``rx_start`` until 64 cycles
       before the computed end of the PPDU that met the writes, and is 58 at the ``rx_start`` of
       the last PPDU
   * - ``pilot_read``
     - In ``pilot_read``, every traveling-pilot word of the case's width reads its booted value,
       with no wait state in listen and at most one during the PPDU
   * - ``watchdog``
     - The test ends within its cycle budget
   * - ``file``
     - Case files parsed completely, with at least one sample line and one PPDU
   * - ``pcap``
     - Capture and plan written, and the size of the capture at the end equals the
       bytes written to it
   * - ``scenario``
     - Scenario name known

LDPC counters
~~~~~~~~~~~~~

The ``ldpc`` line of each PPDU in the ``.exp`` file (see the reference model document) gives
the codewords that the receiver decodes of it, how many of them may fail, and the iteration
cap of its width. At the end of the run the testbench reads the three counters and sums the
bounds of every PPDU since the last reset over every play, so the counters restart at a reset
and add up over ``+repeat``. A PPDU that ended in overflow, or was never detected, may have
decoded any number of its codewords up to its maximum, and may have failed none. With
``codewords`` and ``failed`` as read, and the smallest and largest cap among the PPDUs that
decode codewords:

* ``codewords`` lies within the summed codeword bounds,
* ``failed`` lies within the summed failure bounds and is at most ``codewords``,
* ``LDPC_ITERATIONS`` is at least ``codewords + failed (cap_min - 1)``, because every codeword
  runs one iteration and a failed one runs to its cap,
* and at most ``codewords cap_max`` and the sum over the PPDUs of their cap times their largest
  codeword count.

With a cap of 1 the iterations must therefore equal the codewords. A case without ``ldpc``
lines skips the check and says so in the log, and a case that gives them for only some PPDUs
fails it. The check does not tell which PPDU a codeword came from.

The bytes of an MPDU that holds the wrong bits of a failed codeword cannot be predicted. Such
an MPDU leaves with ``fcs_ok`` low, and the scoreboard then compares its length and ``tuser``
fields but not its bytes, and prints that it did not. The rule is written for unaggregated
PPDUs, whose MPDU length comes from the SIG. A failed codeword in an A-MPDU can also corrupt a
delimiter, which no case does. The capture check applies the same rule and then only requires
the radiotap bad-FCS flag to agree with the dissector's own FCS result.

The ``STATUS`` probe is skipped for a PPDU when the next PPDU of the case is already
in the air 64 cycles after its computed end. A PPDU counts as in the air from its
first sample line.

Scenarios
---------

``play``
   Boots, plays the sample file ``+repeat`` times and waits until every PPDU has
   ended and every MPDU has arrived. Random stalls come from ``+stall_pct``. With
   ``+next_case`` the last play is followed by a case of another width, whose ``CHAN`` write
   falls while the receiver listens, because the first case ends with noise after the
   ``rx_end`` of its last PPDU.

``overflow``
   Holds ``tready`` low for ``+repeat`` plays, releases it, waits until the stream has
   been idle for 256 cycles, and plays the file once more. Until then a PPDU that
   expects reason good may end with overflow instead, and an MPDU delivered as
   truncated may be a prefix of the expected one. The final play must be received
   completely. In every scenario the MPDUs of a PPDU that ended with overflow must
   arrive in order up to the overflow, and the rest may be missing.

``reset``
   Asserts ``rst_n`` for 16 cycles in the middle of the first PPDU, with
   ``+reset_on_stream`` in the middle of an MPDU on the stream, or with ``+reset_state``
   once ``STATUS`` shows the named state. ``rst_n`` falls two cycles after that read
   completes, so the state may have moved on by then. The PPDU that was
   cut off and every MPDU not yet delivered are dropped from the expectations.
   ``rst_n`` rises in the same edge as the setup phase of a read of ``BUILD``. The
   tables and the configuration are then loaded again and the file is played once
   more, and that play must be received completely.

``meet``
   Plays a case of one LDPC PPDU several times and writes a register or asserts reset where
   it meets the PPDU. Every play is checked as ``play`` checks it. The point of each write is
   taken from the ports: 200 cycles after ``rxv_sig_valid`` (the data field), right after
   ``rx_start``, or in the decode tail, which is found by reading ``STATUS`` from the PPDU's
   last sample on until the front state is LISTEN while bit 6 still shows the PPDU open.

   * ``ldpc_en``: clears ``CTRL.LDPC_EN`` in the data field of play 0, sets it right after
     the ``rx_start`` of play 1, whose PPDU is then expected unsupported, and clears it in the
     decode tail of play 2.
   * ``rx_en``: clears ``CTRL.RX_EN`` in the data field of play 0, expects play 1 to go
     undetected, sets it again, and clears it in the decode tail of play 2.
   * ``cap``: boots with an ``LDPC_CFG`` cap of 1 at every width and writes caps of 16 right
     after the ``rx_start`` of play 0, 1 after that of play 1, and 16 in the decode tail of
     play 2.
   * ``rx_en_stop``: clears ``CTRL.RX_EN`` in the data field of play 0, plays the case once
     more with the receiver stopped, which must go undetected, sets the enable again, and
     clears it in the decode tail of play 2. Every PPDU that met the write must end with its
     ``rx_end``, and ``stopped_cca`` and ``stopped_status`` watch the stopped receiver. It
     suits any case of one PPDU, BCC or LDPC.
   * ``count_clear``: reads ``LDPC_CODEWORDS`` on every third edge in plays 0 to 2, one phase
     per play, which gives the edge of the first read that shows each codeword report. Plays
     3 and 4 write ``COUNT_CLEAR`` at offsets of -3 to 3 edges from it and read the counters
     16 to 22 edges later. This rests on the reports coming at the same edge of every play,
     which ``meet_timing`` checks over the three phases.
   * ``reset``: asserts reset at each offset of ``+meet_offsets`` in a play of its own, reads
     ``BUILD`` in the first cycle after it, boots, and ends with a play that must be received
     completely.

   The listen probe reads ``STATUS`` at its usual time, because the timed reads hold off
   around it.

``agc_start``
   Starts the gain loop in front of the case's first STF in each of ``+repeat`` plays, 100 us
   before it (200, 400 and 800 sample lines at 2, 4 and 8 MHz), the earliest start from which
   ``doc/agc.rst`` (Start) has the STF detected as in listen. The ``CTRL`` write that starts the
   loop completes before the strobe of the line that lies the bound before the STF, so the STF
   starts exactly the bound after the first sample that follows the start. With
   ``+agc_start=reset``, ``rst_n`` is released as the play begins, the tables and the
   configuration but ``CTRL`` are booted while the case's noise plays, and the start sets
   ``CTRL.RX_EN`` with ``CTRL.AGC_EN``. With ``+agc_start=enable``, the gain loop is turned off
   64 sample periods before the play, which holds the manual index, and the start sets
   ``CTRL.AGC_EN``. ``+play_levels`` plays the same case at other levels of the noise.
``bring_up``
   Asserts ``rst_n`` and starts the play 16 sample lines before it releases the reset, so that
   the noise and any tone of the case are on the air before and through the reset. It then
   boots the tables and every register of the case but ``CTRL`` while the case plays. ``CTRL``
   follows at once, at ``+start_line``, or, with ``+enable_line``, first without
   ``CTRL.RX_EN`` and then with it at that line. With ``+disable_line`` as well, ``CTRL`` is
   written with ``CTRL.RX_EN`` at once, without it at the disable line and with it again at the
   enable line. The check ``scenario`` fails when the boot ends
   after the line asked for, or when a PPDU of the case starts before ``CTRL`` is written. A
   PPDU that the air holds before the receiver starts is left out of the case's expected
   results by its generator.
``collide``
   Provokes the status collisions of the register specification with chain-1 strobes that come
   without a chain-0 strobe, which only the testbench can place to the cycle (access-point
   build only). Each strobe comes 3 to 6 cycles after a chain-0 strobe, and its update cycle,
   the cycle after the strobe, is the reference for the timed transfer. ``IRQ_ENABLE`` holds
   bit 5 only. The scenario reads ``ERR_STATUS`` and ``IRQ_STATUS`` with access cycles of 0 and
   1 from the update cycle, writes 1 to the bit with access cycles of -2 to 2 from it after
   another strobe has set it, plays the case with 32 lone strobes in its data field, writes
   0x3F to ``IRQ_STATUS`` in the update cycle of a strobe after that PPDU, and clears both
   registers before the event counters are read.

``config``
   Plays a case of four PPDUs (``config_meet``) with both filters off and the manual gain index
   64. Right after the ``rx_start`` of PPDU 0 it sets ``CTRL.ID_FILTER`` and ``CTRL.RA_FILTER`` and
   writes a manual gain of 58, each read back at once. PPDU 0, whose ID and receiver address are
   foreign, must still be received. PPDU 1 (foreign ID) and PPDU 2 (foreign address) are then
   expected filtered, and PPDU 3 is received at the new gain.

``pilot_read``
   Reads every booted traveling-pilot word of the case's width in listen, then reads them in turn
   from the ``rx_start`` to the ``rx_end`` of a traveling-pilot PPDU and counts the reads that had
   wait states. A read of ``BUILD`` gives the length of a transfer without wait states.

``events_clear``
   Plays a case of one PPDU six times. The first play gives the cycles of ``rx_start`` and
   ``rx_end`` from the start of the play, and each later play must repeat them (``collide_timing``).
   The later plays write ``COUNT_CLEAR`` with access cycles of -1, 0 and 1 from the detection cycle
   and from the ``rx_end`` cycle, and read ``EVENT[1]`` in the ``rx_end`` cycle and the one after.
   A last clear in listen starts the final event check afresh.

``duty``
   Clears the counters in listen and reads all thirteen duty counters 1,000 cycles later, then
   plays the case once and, for each PPDU, clears them in listen before its detection and reads
   them once ``STATUS`` shows the receiver idle after its ``rx_end``. Each read and clear is
   timed by the edge that ends its access cycle. The case's PPDUs must end good or unsupported.

``registers``
   Reads every register that has a reset value, checks refused transfers (an
   unmapped address, an unaligned address, a write to ``BUILD``, a ``CHAN`` width
   the build lacks, a table write while ``CTRL.RX_EN`` is set) and read-back, then
   boots and plays the case as ``play`` does.

Buffer-fill cases
~~~~~~~~~~~~~~~~~

The ``fill_`` cases of the reference model place the overflow at a chosen point of one MPDU.
Each holds a 4 MHz MCS 7 A-MPDU whose first MPDUs are whole words (multiples of 4 bytes) and
fill a given number of the buffer's words, followed by the target MPDU and a 60-byte MPDU, and
then a PPDU of one 80-byte MPDU. The ``overflow`` scenario with ``+repeat=1`` holds the stream
for the whole play, so the second PPDU starts on the full buffer. The buffer holds 1,023 words
of data and the word kept for the close (4 KiB), so the words before the target are as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Words before the target
     - Target MPDU
   * - ``fill_first_word``
     - 1,023
     - 100 bytes, so its first word finds no room
   * - ``fill_mid_mpdu``
     - 1,010
     - 200 bytes
   * - ``fill_at_close``
     - 999
     - 100 bytes (25 words), so its last word finds no room
   * - ``fill_four_bytes``
     - 1,023
     - 4 bytes

With ``+overflow_rule`` the scoreboard then sorts each overflow by the flagged MPDU: four bytes
or less expected (four-byte MPDU), at most 4 bytes delivered (first word), at most 4 bytes
short of the expected length (at the close), otherwise mid-MPDU, and a PPDU that started on a
full buffer. It prints the kind and samples it for the cover points. The rule it checks is
that the MPDU at which the buffer overflows always leaves at least one beat flagged truncated,
whatever its length, and that the rest of its PPDU is dropped with ``rx_end`` overflow. For a
PPDU that starts while the buffer is still full from an earlier PPDU, the check accepts
nothing or one flagged MPDU, with ``rx_end`` overflow.

Random cases
~~~~~~~~~~~~

``dv/model/gen_random.py`` writes cases of random PPDUs with the reference model: for each
build and each of its widths, PPDUs of random format, MCS (about one in ten outside the build
or a pair that does not exist), guard interval, aggregation (one to four MPDUs of 30 to
200 bytes) or a single MPDU of 30 to 400 bytes, the own, group or a foreign ID and receiver
address, and random gaps of 100 to 800 samples, at 30 dB SNR and a random CFO within 20 kHz.
Both filters are on and the group ID is programmed in ``ID_MATCH1``. The expected outcome
follows the Receive operation section of the specification. The test lines add 30 % random
stalls.

The CI share (``random_<build>_w<width>_s1``) holds 6 PPDUs per case on seed 1 and is
committed with the generator. ``make random-long`` writes the longer set (seeds 2 to 11,
20 PPDUs each) into ``$(BUILD)/random`` and runs it there, outside CI::

   make random-long BUILD=build JOBS=2

On commit ``25a2920`` (the RTL of ``e389405``, the testbench before the LDPC counter and
stall checks), ``make random-long`` ran 100 cases, 50 BCC and 50 with BCC and LDPC mixed, and
all 100 passed in 16 minutes with 3 jobs.

Cover points
------------

``tb_cover`` holds the test plan's cover points as covergroups. Verilator writes their bins
into each test's coverage database when the tests run with ``--coverage-user``, and
``make coverage`` merges and checks them (see the coverage document). The covergroups sample
only what the ports and the testbench show. The cover points of the LDPC decoder need its
internal signals, so they are kept in ``rtl/ldpc/kd_ldpc_cover.sv``, which is bound into
``kd_ldpc`` with the checkers. The test plan lists their bins.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_ap_modes``, ``cg_sta_modes``
     - Width and MCS of the build (2 MHz MCS 9 excluded), crossed with format and guard
       interval
     - ``rx_end`` with reason good, from the SIG fields of the receive vector
   * - ``cg_ends``
     - Each ``rx_end_reason``
     - Every ``rx_end``
   * - ``cg_subframes``
     - Unaggregated, A-MPDU subframe 0, 1, 2, and 3 or later
     - First beat of every MPDU
   * - ``cg_stalls``
     - Stall length (1, 2 to 15, 16 to 255, 256 cycles or more) and stalled beat (first,
       middle, last), crossed for lengths 1, 2 to 15 and 16 or more
     - Every beat taken after a stall
   * - ``cg_writes``, ``cg_read_back``
     - Every writable register written, and read after a write since the last reset
     - Every APB transfer below the tables that completes without ``PSLVERR``
   * - ``cg_reads``
     - Every read-only register, duty and event counter read
     - As above
   * - ``cg_resets``
     - Front state and back state at a reset
     - The ``STATUS`` read that started the reset (``+reset_state``)
   * - ``cg_overflows``
     - First word, mid-MPDU, at the close, four-byte MPDU, PPDU started on a full buffer
     - End of a run with ``+overflow_rule``
   * - ``cg_pilots``
     - Traveling-pilot pattern wrap and pilot polarity wrap
     - ``rx_end`` good with more data symbols than the width's pattern count (traveling
       pilots on) or more than 127

The front and back states of a reset are taken from ``STATUS`` (bits 1:0 and 3:2), read in a
loop until the wanted state shows. No hierarchical reference into the receiver is used.
The pattern count comes from the boot table file, and the symbol count from the case.

Capture check
-------------

The sink writes every delivered MPDU to ``<out>/<test>.pcap`` with link type 127 and
a 9-byte radiotap header whose flags carry FCS-at-end and, when ``fcs_ok`` is low,
bad FCS. At the end the testbench writes ``<test>.pcap.plan``. For a single play of
the file it holds ``full``, and ``pcap_check.py`` then expects every MPDU of the
expected-result file once, in order. For the other scenarios it lists the index in
the case and the delivered length of each captured MPDU.

``pcap_check.py <pcap> <exp>`` runs ``tshark -r <pcap> -o wlan.check_checksum:TRUE
-T fields`` with ``frame.len``, ``radiotap.length``, ``radiotap.flags.badfcs``,
``wlan.fc.type_subtype`` and ``wlan.fcs.status``. It compares the frame count, each
length, the type and subtype of protocol version 0 frames, and the FCS status that
tshark computes with the expected one. It exits with 1 on a mismatch and with 2
when tshark is missing or a file cannot be read.

Checking the testbench
----------------------

``tb_echo`` is a behavioural receiver that answers from the expected-result file in
place of the device. It pulses ``rx_start`` 100 sample periods into each PPDU and
``rxv_sig_valid`` 300 sample periods in, holds ``cca_busy`` to the computed end,
ends the PPDU 200 cycles after its computed end (at once after the SIG for a PPDU
that ends early), streams the expected MPDUs, and answers APB transfers from a
register model of the reset values and access rules. Its LDPC counters add up the fewest
codewords, failures and iterations that the ``ldpc`` line of each ended PPDU allows. With
``+echo`` the device is held in reset and its APB select is low. The behavioural receiver has no output
buffer, so it never overflows.

With ``+break_check=<check>`` the scoreboard corrupts one expectation of that check,
for example a byte of the expected MPDU, the expected reason, or the expected
computed end. APB transfers made under the same check name also expect the inverted
``pslverr``. Each such run is a deliberate test bug, applied to the behavioural receiver and
never to the product. ``dv/tb/selftest.txt`` lists one clean run per case type and one
corrupted run per check, in the format of the test list, and ``make selftest`` runs it.
A corrupted run passes only if the named check fails and the capture check then passes.
The capture plan lists each captured MPDU by the case's own index of the expected MPDU it was
paired with, or as unpaired (index -1, length and bad-FCS flag compared only), so the capture
check follows the stream and not the corrupted expectations. A clean run passes only with no
failed check.

CI runs the entries named in ``dv/tb/selftest_ci.txt`` with ``make selftest-ci``, on the
top-level benches that ``make coverage`` compiled, so run it after that target. The subset holds
a clean run on each build and at least one corrupted run for every checker of the testbench:
the case reader, the ADC model, the APB master, the sink with its capture writer, each group
of scoreboard checks (MPDUs, receive events, SIG fields, quality and vector values, CCA and
latency, overflow) and the top-level checks of the boot, the registers, the counters, the
reset and the run. The other 52 entries run in ``make selftest`` only, to keep the CPU time of
CI within its limit. They are the clean runs of further cases, stall patterns and scenarios,
and the corrupted runs of the other checks of each group: ``echo_ampdu``, ``echo_back_to_back``,
``echo_stall_hold``, ``echo_stall_pulse``, ``echo_stall_toggle``, ``echo_irq``,
``echo_registers``, ``echo_quality``, ``echo_sigcrc_then_fcs_bad``, ``echo_enable_before_stf``,
``echo_cca_end``, ``echo_ldpc_counters``, ``echo_vector``, ``echo_w1_sweep``,
``echo_w1_rx_w2_ppdu``, ``echo_sta_w1_ampdu_ra``, and ``break_`` with ``mpdu_subframe``,
``mpdu_aggregated``, ``mpdu_resync``, ``mpdu_fcs``, ``mpdu_truncated``, ``mpdu_seq``,
``mpdu_once``, ``mpdu_unexpected``, ``axis_user``, ``axis_reset``, ``rx_pair``,
``unexpected``, ``sig_valid``, ``sig_format``, ``sig_bw``, ``sig_length``,
``sig_aggregated``, ``sig_short_gi``, ``sig_id``, ``sig_uplink``, ``sig_hold``,
``quality``, ``quality_sfo``, ``vector_rssi``, ``cca_bound``, ``latency_byte``,
``config_write``, ``reg_reset``, ``reg_error``, ``reg_table``, ``apb_wait``,
``reset_state``, ``scenario``, ``sig_smoothing``, ``sig_format_w1`` and ``sig_valid_w1``.

Every corrupted run of ``dv/tb/selftest.txt`` was run in Verilator against the
behavioural receiver and its check was seen to fail. The clean runs passed with no
failure. After the capture plan was changed to follow the stream, the whole list was run
again on the testbench of commit ``fd9c638`` with ``dv/run_tests.py --tests``, and all 80
entries passed with their capture checks, ``break_mpdu_order``, ``break_mpdu_unexpected`` and
``break_unexpected`` included. The table
gives the failures that each corrupted run produced.

.. list-table:: Corrupted runs
   :header-rows: 1

   * - Check
     - Case
     - Corruption
     - Failures seen
   * - ``mpdu_bytes``
     - ``mcs0_clean``
     - First expected byte flipped
     - ``mpdu_bytes`` once
   * - ``mpdu_subframe``, ``mpdu_aggregated``
     - ``ampdu``
     - Expected value changed
     - The named check for each of the 3 MPDUs
   * - ``mpdu_resync``
     - ``ampdu_resync``
     - Expected flag inverted
     - ``mpdu_resync`` for each of the 2 MPDUs
   * - ``mpdu_fcs``, ``mpdu_truncated``, ``mpdu_seq``, ``axis_user``
     - ``mcs0_clean``
     - Expected value changed
     - The named check once
   * - ``mpdu_order``
     - ``ampdu``
     - First two expected MPDUs swapped
     - ``mpdu_order`` twice
   * - ``mpdu_once``
     - ``mcs0_clean``
     - Expected MPDU marked as delivered already
     - ``mpdu_once`` once
   * - ``mpdu_missing``
     - ``mcs0_clean``
     - One more MPDU expected
     - ``mpdu_missing`` once
   * - ``mpdu_unexpected``
     - ``mcs0_clean``
     - Last expected MPDU removed
     - ``mpdu_unexpected`` once
   * - ``axis_keep``
     - ``mcs0_clean``
     - Keep rule inverted
     - ``axis_keep`` on all 25 beats
   * - ``axis_protocol``
     - ``mcs0_clean``, 50 % stalls
     - Held data expected to change
     - ``axis_protocol`` on every stalled beat
   * - ``axis_status``
     - ``mcs0_clean``
     - Status bits required on every beat before the last
     - ``axis_status`` on each of the 24 beats before the last
   * - ``rx_end_reason``, ``rx_pair``, ``sig_valid``, ``sig_hold``, ``quality``
     - ``mcs0_clean``
     - Expected value changed
     - The named check once
   * - ``sig_format`` to ``sig_uplink``
     - ``mcs0_clean``
     - Expected field changed
     - The named check once each
   * - ``sig_known``
     - ``mcs0_clean``
     - Known values required to be unknown
     - ``sig_known`` once
   * - ``seq``
     - ``back_to_back``
     - Expected increment changed
     - ``seq`` twice
   * - ``unexpected_detection``
     - ``mcs0_clean``
     - Start of the PPDU moved to its end
     - ``unexpected_detection``, and the PPDU then counts as missed, so
       ``missed_detection``, ``mpdu_order`` and ``mpdu_seq`` fail too
   * - ``missed_detection``
     - ``mcs0_clean``
     - One more PPDU expected after the last
     - ``missed_detection`` once, and ``event_count`` twice because the extra PPDU
       is counted
   * - ``listen_status``
     - ``mcs0_clean``
     - Computed end moved 1,000 cycles earlier, and ``pslverr`` expected on the read
     - ``listen_status`` twice
   * - ``cca_release``
     - ``mcs0_clean``
     - ``cca_busy`` required low at the computed end
     - ``cca_release`` once
   * - ``cca_hold``
     - ``mcs0_clean``
     - ``cca_busy`` required low during the PPDU
     - ``cca_hold`` once
   * - ``latency_end``, ``latency_byte``
     - ``mcs0_clean``
     - Limit set to 0 cycles
     - The named check once
   * - ``reset_outputs``
     - ``mcs0_clean``
     - ``rx_start`` expected high in reset
     - ``reset_outputs`` on every reset cycle
   * - ``axis_reset``
     - ``mcs0_clean``
     - ``tvalid`` expected high in reset
     - ``axis_reset`` on every reset cycle but the first (15)
   * - ``gain_known``
     - ``mcs0_clean``
     - One unknown cycle expected
     - ``gain_known`` once per chain
   * - ``table_write``, ``config_write``
     - ``mcs0_clean``
     - ``pslverr`` expected high
     - The named check on every boot write
   * - ``apb_first_access``
     - ``mcs0_clean``, ``reset``
     - Expected ``BUILD`` value changed
     - ``apb_first_access`` once
   * - ``reg_reset``
     - ``mcs0_clean``, ``registers``
     - Expected reset values inverted
     - ``reg_reset`` for every register read
   * - ``reg_error``
     - ``mcs0_clean``, ``registers``
     - Expected ``pslverr`` inverted
     - ``reg_error`` on each of its 5 transfers
   * - ``reg_write``
     - ``mcs0_clean``, ``registers``
     - Expected read-back values changed, and ``pslverr`` expected on its transfers
     - ``reg_write`` 7 times (5 transfers and 2 values)
   * - ``reg_table``
     - ``mcs0_clean``, ``registers``
     - Expected table word and idle bit changed, and ``pslverr`` inverted on its
       transfers
     - ``reg_table`` 8 times (6 transfers and 2 values)
   * - ``apb_read``
     - ``mcs0_clean``, ``registers``
     - ``pslverr`` expected on the reads of the reset values
     - ``apb_read`` on each of the 25 reads
   * - ``apb_wait``
     - ``mcs0_clean``
     - One wait state expected
     - ``apb_wait`` on every transfer below the pilot table (54)
   * - ``event_count``
     - ``mcs0_clean``
     - Every expected count one higher, and ``pslverr`` expected on its reads
     - ``event_count`` 15 times (7 counters and 8 reads)
   * - ``irq``
     - ``back_to_back``, ``+irq``
     - Expected ``IRQ_STATUS`` bits inverted, and ``pslverr`` expected on its reads
     - ``irq`` 13 times over the 3 PPDUs
   * - ``overflow``
     - ``back_to_back``, ``overflow``
     - One more overflow required
     - ``overflow`` once
   * - ``cca_bound``
     - ``mcs0_clean``
     - ``cca_busy`` required low before the computed end
     - ``cca_bound`` once
   * - ``cca_end``
     - ``mcs0_clean``, ``+cca_end``
     - Every fall moved 1,000 cycles later
     - ``cca_end`` once
   * - ``reg_read_back``
     - ``mcs0_clean``, ``registers``, ``+read_back_all``
     - Expected values of all ones changed, and ``pslverr`` inverted on its transfers
     - ``reg_read_back`` 88 times, because the behavioural receiver has no register masks
   * - ``reset_state``
     - ``mcs0_clean``, ``reset``, ``+reset_state=front:0``
     - The state required not to show, and ``pslverr`` expected on the ``STATUS`` reads
     - ``reset_state`` twice
   * - ``watchdog``
     - ``mcs0_clean``
     - Budget cut to 5,000 cycles
     - ``watchdog``, then ``missed_detection`` and ``mpdu_missing`` because the run
       stops early
   * - ``file``
     - ``mcs0_clean``
     - One more PPDU required than the case holds
     - ``file`` once
   * - ``pcap``
     - ``mcs0_clean``
     - One more byte expected in the capture
     - ``pcap`` once
   * - ``scenario``
     - ``mcs0_clean``
     - Scenario ``play`` expected to be unknown
     - ``scenario`` once
   * - ``ldpc_counters``
     - ``ldpc_cap4_w8``
     - Fewest codewords set one above the most, and ``pslverr`` expected on its reads
     - ``ldpc_counters`` 4 times (1 value and 3 reads)
   * - ``vector_rssi``, ``vector_cfo``
     - ``vector_w2``
     - Expected value moved by its tolerance plus 1 dB or 100 Hz
     - The named check for each of the 4 PPDUs

   * - ``sig_smoothing``
     - ``mcs0_clean``
     - SIG smoothing bit expected set
     - ``sig_smoothing`` once
   * - ``drain_rate``
     - ``ampdu``, a hold of 5,000 cycles
     - One more waiting word expected
     - ``drain_rate`` once

The checks of the scenarios ``collide``, ``config``, ``events_clear`` and ``duty`` and the
``front_after_end`` check need the device, so their corrupted runs were made against the
access-point design. ``lone_strobe`` (``mcs0_clean``, ``collide``, expected visibility inverted)
failed 19 times, ``collide_status`` (expected outcome inverted) 23 times, ``events_clear``
(``w2_mcs7_sgi``, expected counts inverted) 16 times, ``collide_timing`` (each transfer's start
expected one cycle earlier) 9 times, ``duty`` (``ldpc_disabled``, every expected count one
higher) on every counter, ``front_after_end`` (``reserved_sig``, SLEEP and LISTEN swapped) 6
times and ``meet_config`` (``config_meet``, the held gain required to move) once. ``pilot_read`` was seen to fail on the RTL before the controller took pilot-table transfers in
repeated equalizer reads, where one read waited 93 cycles and another timed out. The clean
self-check runs ``echo_clean`` and ``echo_stall_hold`` pass with the ``sig_smoothing`` and
``drain_rate`` checks in place.

The capture check was run on a capture of ``mcs0_clean`` against ``ampdu.exp`` and
reported the frame count and the length as mismatches.

The corrupted run of ``ldpc_counters`` was also run against the access-point design on
``ldpc_w8_mcs9``, and on ``ldpc_w8_ampdu`` in the ``reset`` scenario with ``+reset_line=4200``,
and failed 4 times in each. ``echo_ldpc_counters`` passes.

The corrupted runs of ``mpdu_unexpected``, ``sig_known``, ``reg_write``,
``reg_table``, ``pcap``, ``axis_reset``, ``apb_read`` and ``axis_status`` were also run
against the access-point design, and each failed the same number of times as against the
behavioural receiver. A run with an unknown scenario name (``+scenario=bogus``)
failed on ``scenario`` once.

The corrupted runs of ``sig_known`` and ``gain_known`` show that a failure is
reported, but no run has shown an unknown value being detected. In Verilator the design's outputs are never unknown, so these checks and
the known-value part of ``quality`` can only catch a fault in the four-state
simulator.

The corrupted runs of ``mpdu_bytes``, ``mpdu_seq``, ``mpdu_order``, ``mpdu_once``,
``mpdu_missing``, ``mpdu_unexpected`` and ``missed_detection`` were run again after the
MPDUs were paired by sequence number, and failed as in the table. The clean runs
``echo_stall_hold``, ``echo_stall_pulse`` and ``echo_stall_toggle`` play ``ampdu`` with a
hold of 5,000 cycles, a one-cycle pulse in every 16 and ``tready`` toggling, and pass. ``echo_sigcrc_then_fcs_bad``
and ``echo_enable_before_stf`` pass. ``overflow_flag`` and ``overflow_full_start`` have no
corrupted run, because the behavioural receiver never overflows, and no clean read-back run
exists, because its register model keeps every bit written and answers ``SAMPLE_COUNT`` with
``PSLVERR``.

``gain_settle`` and ``vector_cfo`` were also run corrupted against the access-point design,
on ``levels_w2`` and ``vector_w8``, and failed 6 and 4 times. ``gain_settle`` has no run against
the behavioural receiver, whose gain index stays at 64, so that every attacked STF would fail
it. ``stopped_cca`` and ``stopped_status`` have no corrupted run. They failed on the release
RTL, which held ``cca_busy`` high while the receiver was stopped, and passed in Verilator and
in the four-state simulator with the fix of the gain unit.

The ``meet_`` checks have no corrupted run. The behavioural receiver ignores ``CTRL`` and
``LDPC_CFG`` and keeps only the fewest LDPC counts of each PPDU, so a clean run of the ``meet``
scenario against it cannot pass.

No check name of ``tb_apb`` other than ``apb_read`` is reached. Its default write
name, ``apb_write``, is unused, because every write of the testbench passes a name.

Limits
------

* A case with one chain plays the same samples into both chains of the
  access-point build. Only ``mrc_equal``, ``mrc_unequal`` and ``w8_mcs9_sgi`` have
  two chains of their own.
* The cases write ``CTRL`` without ``AGC_EN``, which turns the gain loop off and
  leaves the manual gain index 64. Only the tests with ``+gain_loop`` (the ``agc_``
  lines of ``dv/tests/tests.txt``) set ``AGC_EN`` and run the gain loop through the
  RF gain model.
* ``overflow``, ``overflow_mid_mpdu`` and ``sta_overflow`` run without ``+overflow_rule``,
  so they accept an overflowing MPDU without a flagged beat.
* A test that fails ends in ``$fatal``, and Verilator then writes no coverage database, so
  its bins are missing from ``make coverage``.
* The ``overflow`` test needs 22 held plays of ``back_to_back`` to fill the 4 KiB
  buffer, about 2.8 million cycles and more than a minute of simulation.
* RSSI and CFO are checked against their values only in the cases that give a ``vector`` line
  (the ``levels_`` and ``vector_`` cases), and SNR and SFO only where a case gives a
  ``quality`` line. Elsewhere they are checked for being known.
* The ``cca_end`` check sees the computed end only while energy detect is idle, because
  ``cca_busy`` is the OR of both terms. Its cases therefore set the threshold to 127 dB.
* The ``duty`` scenario checks eq, demap, dint, vit and sig only against one another, because
  the first cycle of the SIG window shows at no port. Its window for det rests on the computed
  end lying within 2 samples of the true end, which the interface specification states for
  PPDUs whose data decoded, and is applied to unsupported PPDUs too.
  The collisions of ``IRQ_STATUS`` and ``ERR_STATUS`` with hardware updates are provoked only
  with the chain error, whose cause the testbench places to the edge, and not with the PPDU
  events. ``COUNT_CLEAR`` meets only LDPC codeword reports, in ``meet=count_clear``.
* ``smoothing_selective`` shows that the receiver does not smooth while either smoothing bit is
  clear. A PPDU with both bits set on that channel is not played, because its bytes after
  smoothing cannot be predicted. On ``smoothing_mix`` smoothing is allowed but changes too little
  for the ``rxv_snr`` tolerance to tell whether it was applied.
* No port shows a codeword report, so ``meet=count_clear`` places its clears from reads of a
  reference play. A read in the cycle of a report does not show it, so the first read that does
  has its access cycle one after the report, and a clear at offset -1 meets the report and must
  lose it.
* The ``ldpc`` line of a PPDU cut by carrier loss gives as its fewest codewords those whose last
  data symbol ends 770 cycles or more before the earliest ``rx_end`` that the cut allows. The
  rule of ``doc/ldpc.rst`` that no codeword with bits in a symbol after the ``rx_end`` counts is
  not checked, and neither is the bound of a PPDU that overflows before its computed end, which
  stays the whole range from 0 to the codewords of the PPDU.
* ``meet=reset`` places the reset near the decoder's start on the first codeword from the
  first beat of a reference play. The start itself shows at no port.
* The APB master writes with every ``pstrb`` bit set. Partial writes are tested in
  ``unit/ctl`` only.
* With ``+next_case`` the capture plan lists the MPDUs of the second case as unpaired (index
  -1), because the capture check reads the expected file of the first case. The capture check
  then compares them by length and FCS flag only, while the scoreboard compares their bytes as
  for any case. Between the two cases the sample player keeps the rate of the first until the
  ``CHAN`` write, so the second case must begin with its own noise.
