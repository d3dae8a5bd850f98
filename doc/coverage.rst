Coverage
========

Line and branch coverage is measured on the synthesizable RTL with Verilator. Every unit bench
and both top-level builds (access point and station) are compiled with line and user coverage,
every bench and every line of ``dv/tests/tests.txt`` runs once and writes its own coverage
database, and ``verilator_coverage`` merges them. The target is the requirement's: 90 % of the
lines and 90 % of the branches of the RTL, every exclusion with a reason, and the test plan's
cover points.

Running it
----------

Run the flow from the repository root::

   make coverage

The target runs ``dv/coverage/run_coverage.py --build build/coverage --jobs $(JOBS)``, which
calls ``dv/run_tests.py --coverage``. With ``--coverage`` the runner adds
``--coverage-line --coverage-user --output-split-cfuncs 2000`` to every Verilator build and
passes ``+verilator+coverage+file+<test folder>/coverage.dat`` to every run. The unit benches
are compiled at ``-O0``, except ``unit/agc``, ``unit/det``, ``unit/eq``, ``unit/ldpc``,
``unit/ldpc_core`` and ``unit/sync``, which simulate long enough to pay for ``-O1``. The Python checks
(``unit/regs``, ``model/self``) run as well but write no database. Toggle, expression and FSM
coverage are not collected. To report again from the databases of an earlier run, without
building or running, add ``--report-only``.

CI runs the tests only here. The runner judges each test as ``make test`` does: an unexpected
failure fails the run, a test listed under "Failing tests" in ``doc/known_issues.rst`` may
fail, and a listed test that passes is reported. It ends with the line ``N passed, N failed``,
which ``.ci/run`` repeats at its end. Every build has assertions on (``--assert``).

The script prints the runner's progress, then one line per unit and a total, then the bins hit
in each covergroup of the top-level testbench and the name of every bin never hit. It fails
when the total line or branch figure is under 90 %, when a bench or test wrote no database,
when the runner reports a failure, when a covergroup of ``dv/tb/tb_cover.sv`` or
``rtl/ldpc/kd_ldpc_cover.sv`` is missing from the databases or any of its bins was never hit, or when any step cannot run (a missing tool,
an unparsed database line, a stale exclusion). A bench that the known-issues
list names may fail without a database, and the script says so. It also prints the summary of
``verilator_coverage``, which counts line points (blocks of statements) rather than source
lines, and fails when that figure is under 90 % too.

.. list-table:: Outputs in ``build/coverage``
   :header-rows: 1

   * - File
     - Contents
   * - ``run/``
     - Build and test folders of the runner, one ``coverage.dat`` per bench and test
   * - ``merged.dat``
     - All databases merged by ``verilator_coverage``
   * - ``rtl.dat``
     - The measured RTL only, summed over benches, builds and instances, exclusions removed
   * - ``annotated/``
     - Sources annotated by ``verilator_coverage --annotate`` from ``rtl.dat``. A line whose count
       starts with ``%`` has a point that was never reached.
   * - ``holes.txt``
     - Every line and branch never reached, per file, with its source text
   * - ``cover.txt``
     - Every covergroup bin with its hit count and the tests that hit it, read from each
       test's own database

What is counted
---------------

The measured files are the ``.sv`` files under ``rtl/`` except the checkers (``*_check.sv``),
the cover modules (``*_cover.sv``) and the binds (``*_bind.sv``). Testbenches and the memory models in ``dv/models`` are not
measured. A point is reached when its count, summed over every bench, both builds and every
instance, is above zero, so a line that only a unit bench reaches counts as reached.

.. list-table::
   :header-rows: 1

   * - Figure
     - What Verilator counts
   * - Lines
     - Every source line inside a procedural block (``always_ff``, ``always_comb``, functions
       and tasks) that carries a line point, including each ``case`` item and each
       ``else if`` arm. A line is reached when any point spanning it was reached. Continuous
       assignments carry no line point and are not counted.
   * - Branches
     - Both arms of every ``if`` (an ``if`` without ``else`` still has its implied ``else``
       arm) and both arms of every ``?:``, in continuous assignments too. ``case`` items are
       counted as lines, not branches.
   * - Cover points
     - Covergroup bins of ``tb_cover`` and of ``kd_ldpc_cover`` (``--coverage-user``), summed
       over the unit benches and the tests. A bin is named by its covergroup, coverpoint or
       cross and bin, and Verilator keeps no instance in the name, so the width and MCS
       covergroup has one type per build (``cg_ap_modes``, ``cg_sta_modes``), and the LDPC
       code covergroup crosses the decoder width (4 slots in the access-point build, 2 in the
       station build) with the code.

Packages (``kd_pkg``, ``kd_sig_rate_pkg``, ``kd_mpdu_pkg``), interfaces, the purely structural
modules (``kd_rx_ap``, ``kd_rx_sta``, ``kd_rx_core``, ``kd_mpdu``, ``kd_chest``, ``kd_eq``) and the
generated twiddle ROM
carry no point, so they are not in the figures. The functions of the packages are therefore not
measured at all. The script lists every RTL file without a point in each run.

Note that Verilator 5.052 never counts an ``if`` arm or a ``case`` item whose statement is a
``return``, because the counter is placed after the jump. Such arms are reported as holes even
when they run, and the script prints how many of the holes open on a ``return``. A function
written with a result variable and one final ``return`` is counted correctly.

Results
-------

The figures below were measured by the coverage step of ``.ci/run`` at commit ``f301891``, whose
RTL is the final one, on 8 jobs from a fresh clone. The step took 973 s of wall time and 6,123 s
of CPU time, and every bench and test of the run passed (``285 passed, 0 failed``). The detector
bench's listed failing case counts as a known issue there (``doc/known_issues.rst``).

.. list-table:: Line and branch coverage, ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - agc
     - 252/252 (100 %)
     - 128/128 (100 %)
   * - chest
     - 370/375 (98.7 %)
     - 210/216 (97.2 %)
   * - common
     - 100/102 (98.0 %)
     - 74/76 (97.4 %)
   * - ctl
     - 388/395 (98.2 %)
     - 204/208 (98.1 %)
   * - demap
     - 107/107 (100 %)
     - 50/50 (100 %)
   * - det
     - 310/343 (90.4 %)
     - 193/200 (96.5 %)
   * - dint
     - 121/133 (91.0 %)
     - 95/96 (99.0 %)
   * - eq
     - 517/542 (95.4 %)
     - 358/376 (95.2 %)
   * - fft
     - 67/67 (100 %)
     - 59/64 (92.2 %)
   * - ldpc
     - 598/609 (98.2 %)
     - 199/202 (98.5 %)
   * - mpdu
     - 188/190 (98.9 %)
     - 99/102 (97.1 %)
   * - ring
     - 24/24 (100 %)
     - 20/20 (100 %)
   * - sig
     - 174/174 (100 %)
     - 133/134 (99.3 %)
   * - sync
     - 253/253 (100 %)
     - 156/158 (98.7 %)
   * - vit
     - 218/218 (100 %)
     - 116/116 (100 %)
   * - Total
     - 3687/3784 (97.4 %)
     - 2094/2146 (97.6 %)

``verilator_coverage`` counted 1,457 of 1,548 line points (94.1 %) and the same 2,094 of 2,146
branch points. Both totals meet the 90 % target. Of the missed lines and branches, 85 lines and
20 branches open on a ``return``, which this Verilator never counts as reached. Of the 33 lines
that the detector misses, 32 are such arms: the block number of ``kd_det_gain``, its table of
the share of a block in quarter decibels, and the log-add table of ``kd_det_rise``, each of which
returns from every arm.

.. list-table:: Cover points, ``make coverage``
   :header-rows: 1

   * - Covergroup
     - Bins hit
   * - ``cg_ap_modes``
     - 149/149
   * - ``cg_sta_modes``
     - 84/84
   * - ``cg_ends``
     - 6/6
   * - ``cg_subframes``
     - 5/5
   * - ``cg_stalls``
     - 19/19
   * - ``cg_writes``, ``cg_read_back``, ``cg_reads``
     - 13/13, 13/13, 25/25
   * - ``cg_resets``
     - 7/7
   * - ``cg_overflows``
     - 5/5
   * - ``cg_pilots``
     - 2/2
   * - ``cg_ldpc_codes``
     - 33/33 (24 in the cross of decoder, length and rate)
   * - ``cg_ldpc_layouts``
     - 12/12
   * - ``cg_ldpc_outcomes``
     - 5/5
   * - ``cg_ldpc_banks``
     - 2/2
   * - ``cg_ldpc_writes``, ``cg_ldpc_write_backs``
     - 5/5, 2/2
   * - Total
     - 387/387

The run passed: every bench and test passed and wrote its database, every bin was hit, and
both totals are over 90 %.

The step's CPU time is given with the other steps of ``.ci/run`` in ``doc/test_plan.rst``.
The LDPC cover points add no test. Their sampling did not change the simulation time by more
than the scatter between runs. The coverage simulation of ``unit/ldpc``, the bench with the
most LDPC activity, took 169.9 s and 165.4 s of CPU time with the cover module and 172.1 s and
167.4 s without it, run in turn on the same stimulus.

Gain loop
~~~~~~~~~

In the run above the gain loop (``kd_agc``) reached every line and branch. Its unit bench
flushes the unit during acquisition, clips one sample of a window below the
target in the start and in listen, steps the noise across the whole gain range, and drives the
RSSI, the noise floor and the symbol power to their limits. The decibel table of
``kd_power_db`` and the clamps of the reports return through a result variable, so their arms
are counted. The clamp of the unsigned reports at 255 dB is excluded, because no input reaches
it (``dv/coverage/exclusions.txt``).

The figures below were measured on the RTL of the gain loop's start rule (commit ``d55ccb3``,
whose gain loop the top-level runs of ``0e8fbb5`` share), with the runner and the coverage
script's report on their databases alone. They are not the project figure, which ``make
coverage`` measures over every bench and test. The unit bench and five top-level tests that run
the gain loop or stop the receiver were run with coverage, and their databases were linked into
one run folder for the report::

   python3 dv/run_tests.py --coverage --build build/cov --jobs 1 --only '^unit/agc$'
   python3 dv/run_tests.py --coverage --build build/covtop --jobs 2 \
       --only '^top/(agc_mcs0_clean|agc_back_to_back|agc_w8_mcs9_sgi|reset_sens_mcs0_ppdu0|ldpc_rx_en_meet)$'
   mkdir -p build/covrep/run/unit build/covrep/run/top
   ln -s ../../../cov/unit/agc build/covrep/run/unit/agc
   ln -s ../../../covtop/top/<test> build/covrep/run/top/<test>   # each of the five tests
   python3 dv/coverage/run_coverage.py --build build/covrep --report-only

The report then fails on the covergroups and databases of the benches that did not run, which is
expected for a partial run, and prints the unit figures.

.. list-table:: ``kd_agc`` coverage from a partial run
   :header-rows: 1

   * - Databases
     - Lines
     - Branches
   * - ``unit/agc`` and the five top-level tests
     - 210/210 (100 %)
     - 102/102 (100 %)
   * - The five top-level tests alone
     - 181/210 (86.2 %)
     - 98/102 (96.1 %)

Other holes
~~~~~~~~~~~

These holes lie in units above 90 %, in the CI run of ``f301891``. The first four mark stimulus that no CI test gives.

.. list-table::
   :header-rows: 1

   * - Lines
     - What is not reached
   * - ``kd_det_peak.sv`` 289
     - The blocked peak state (the ``default`` arm), which no run entered
   * - ``kd_mpdu_deagg.sv`` 203-204
     - An unaggregated PPDU with a zero length
   * - ``kd_ldpc_assemble_constant.sv`` 56-59
     - A codeword with punctured bits and no shortened bit, whose range starts at the
       puncture phase
   * - ``kd_ldpc_output.sv`` 120
     - A 648-bit codeword whose hard decisions are drained while a held word waits
   * - ``kd_recip.sv`` 102-103
     - The arm for an input at least as wide as the normalized width, which the instance's
       parameters select. Whether any instance can take it was not checked.

The other missed lines, in ``kd_ctl_ppdu.sv``, ``kd_dint.sv``, ``kd_chest_ltf.sv``,
``kd_det_gain.sv``, ``kd_eq_rotation.sv``, ``kd_eq_schedule.sv`` and ``kd_ldpc_assemble.sv``, are
``return`` arms of functions. The missed branches are single arms spread over most units, among them the
saturation of the equalized tones, the pilot error, the energy and the SFO estimate.
``build/coverage/holes.txt`` lists every hole of a run with its source text.

Exclusions
----------

The exclusions are listed in ``dv/coverage/exclusions.txt``, one line per range with the text
of its first line and the reason. The run stops when that text is no longer found, so an
exclusion cannot drift onto other code. Only code that no simulation can reach is excluded.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - ``kd_recip.sv`` 35-45, ``kd_vit_radix4.sv`` 22-35, ``kd_det.sv`` 43-58
     - Functions called only to set localparams.
   * - ``kd_cordic_vector.sv`` 30-58
     - The arctangent table is indexed only by the genvar stage, so every entry is a constant,
       and the entries past ``STAGES`` and the default are never selected.
   * - ``kd_ctl_front.sv`` 166, ``kd_sync_cfo.sv`` 157
     - The ``default`` of a case that lists every value of the state.
   * - ``kd_ctl_back.sv`` 185
     - The back state is reset to ``BACK_IDLE`` and only assigned its three enum values, so
       the fourth code never occurs.

Not run
-------

* A test that fails writes no database, so a bin that only a failing test reaches is missing.
* Toggle, expression and FSM coverage were not collected.
* The bins of the LDPC cover module are summed over ``unit/ldpc`` as well as the top-level
  tests, so a decoder width's code bin can be hit by the unit bench alone. In the run above the
  top-level tests hit all 24 code bins too. Both banks busy, the cap outcomes and the lines
  written from a line register are hit only by ``unit/ldpc`` (``doc/known_issues.rst``).
* Without ``--output-split-cfuncs 2000``, compiling the equalizer bench with coverage took more
  than 17 minutes, against about 4 minutes with it and about 3 minutes without coverage.
