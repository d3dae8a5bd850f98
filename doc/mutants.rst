Mutants
=======

The mutants are deliberate one-line faults that check whether the tests
notice a broken design. ``dv/mutants/draw_mutants.py`` drew their lines
once with ``shuf`` from a fixed seed, fifteen in control logic and fifteen in
datapath, across the units, and took each fault from a fixed list of operator
changes. The table ``dv/mutants/mutants.tsv`` holds, per mutant, the line, the
old and new text and the test that should catch it. It was committed before
any mutant ran. A row leaves it only if it does not build or its line is gone,
and a later draw only adds rows. Thirty rows were drawn. M02, on the read rule of
the one-port output buffer, left the table when the two-port buffer removed its
line, so 29 remain. A second draw added eight rows on the LDPC decoder and the
MPDU word path (M31 to M38, see "The LDPC draw" below), so the table has 37.

``dv/mutants/run_mutants.py`` applies each mutant alone to a copy of the tree
and runs its test there, the one named in the table's test column. A mutant
is killed when that test fails. A build error, a wall-clock time-out (1,800 s for each
run of a test) or a run that ends without a verdict is not a kill. The faults never enter
the design.

Running them
------------

``make mutants`` runs every row, and CI runs that target. Each test of the
table is first compiled and run on an unmutated copy. A test that fails there leaves its
mutants unjudged, and the run fails. The mutants then run ``JOBS`` at a time
(``nproc`` by default), each with one compile job, and a mutant starts as soon as the
unmutated run of its own test has ended. Once a mutant is judged, its copy of
the sources and its compiled bench are removed and only its logs are kept. The run then needs
disk for the unmutated copy and for the mutants that run at the same time, up to about 0.2 GB
each (a unit bench of ``unit/fft`` and ``unit/vit`` came to 174 MB together).

Each mutant's bench is compiled once, and the runner then plays the bench itself: the
bench's ``gen.py``, the simulation and its ``check.py``, as ``dv/run_tests.py`` does. The
file ``dv/mutants/killers.tsv`` records, for every killed row, the run that killed it: the
test, the case set and the first failure that the run printed. That run is played first,
and the simulation is stopped at its first failure line (a line holding ``FAIL``,
``%Error`` or ``%Fatal``), because the test has then failed whatever follows. If the run
passes, the same build plays the test's full list. A row without a killing run plays the
full list, and so does every row whose killing run names another test than the table. A
row with an equivalence proof and no killing run plays the mutant case set and then goes
to its proof, which covers every input that a longer run could add.

``unit/eq`` has a shorter case set for mutant runs, because its 684-symbol 1 MHz case
(``w1_long``) sets the length of the whole bench. ``gen.py --mutant`` writes that case with
40 data symbols and every other case as it is. The full list, with the 684-symbol case, is
what ``make test`` and ``make coverage`` play, and ``top/w1_long_mcs10`` plays the same PPDU
length at the top level. The other benches have one case set.

The unmutated run plays each bench's mutant case set to the end, and it must pass with no
failure line, so that a failure line can be trusted to end a mutant's run. A case of a unit
bench that ``doc/known_issues.rst`` lists as failing (``unit/det:backoff_edge_2mhz``) is
therefore left out of that bench's mutant runs, unmutated and mutated alike: the runner passes
``--skip <case>`` to the bench's ``gen.py``, which fails if it has no such case. A kill on the full
list of ``unit/eq`` counts only once the unmutated bench has passed its full list too, which
the runner then plays once.

``--write-killers`` plays every row to the end, on the mutant case set and then on the
full list, checks that every failure line comes with a failing result, and rewrites
``killers.tsv`` from what killed each row. Run it after a change to the table, or to a bench
or the RTL that moves a kill. A killing run that no longer kills costs the full list, and the
runner names such rows at the end of its run.

The mutant builds are compiled at ``-O0``, because most benches run for
seconds and compile for minutes. ``unit/agc``, ``unit/det``, ``unit/ldpc``, ``unit/ldpc_core``
and ``unit/sync`` are compiled at ``-O1``, because at ``-O0`` they simulate for minutes.
``unit/eq`` stays at ``-O0``, because its mutant case set is short and the bench compiles
several times slower at ``-O1`` (153 s and 588 s of wall time in two coverage builds on a shared
machine). Run alone
and unmutated from an empty compiler cache, the two LDPC benches took 410 s of CPU time at
``-O0``, 230 s of it in simulation, and 290 s at ``-O1``, 17 s of it in
simulation. When ``ccache`` is found, or ``OBJCACHE`` names a
compiler cache, the builds go through it with ``CCACHE_BASEDIR`` set to the
mutants' folder. The C++ files that a mutant leaves unchanged are then taken
from the cache that the unmutated run filled. Note that Verilator flattens the
design, so a mutant still recompiles the few large files that hold its unit.

A surviving mutant fails the run unless it is proven equivalent or waived. A
row listed in ``dv/mutants/equivalent.txt`` names a harness in
``dv/mutants/equivalence``, which holds the design's expression and the mutated
one at the design's widths, and ``prove.py`` runs the equivalence checker on
the pair. The survivor passes only when that proof ends in a proof. A harness that also
holds a ``<name>_miter`` module is proven instead by SymbiYosys (``abc pdr``),
which shows that the miter's assertions hold in every reachable state. This is
for a mutant that changes a register only in cycles where the outputs that
read it are not defined, as M31 does. A row listed in
``dv/mutants/waivers.txt`` is waived with its reason, and at most two may be.

The runner prints the CPU time (user and system, the runner's children
included) of the unmutated run and of each mutant, and their sum at the end.

``--only M05 M06`` runs named rows, and ``--relocate`` follows a row to the
nearest line of the same text after an edit has moved it. Read the line after
a relocation, because a statement that occurs more than once in a file can be
matched to the wrong copy.

After the draw, a timing fix of the assembly gave the ``cut`` call of M32 two
more arguments, so its text no longer matched. The row was aimed at the same
call with the same operator on the same subtraction (line 318), and it was run
again against ``unit/ldpc``.

The LDPC draw
-------------

The second draw covers the LDPC decoder and the MPDU logic that was written
for it. You repeat it with ``python3 dv/mutants/draw_mutants.py --draw ldpc``
on the tree of commit ``ee9a783``, and ``--list`` prints its candidate lines
without touching the table. It takes its lines from every ``.sv`` file of
``rtl/ldpc`` except the generated ROM package (``kd_ldpc_rom_pkg.sv``) and the
checker and binding files. From ``rtl/mpdu`` it takes only the lines that
differ from the release 1.0 commit (``a4d6021``), white space ignored, because
most of ``kd_mpdu_deagg`` is release 1.0 logic. ``git log`` on ``rtl/mpdu``
shows that the logic changed since then in two commits: ``3a79562``, which
added the realigner ``kd_mpdu_align``, the input select and continuous
descrambler of ``kd_mpdu_bits``, the word-wide framing of ``kd_mpdu_deagg`` and
the two-port buffer, and ``9292237``, which added the LDPC definitions. The
other commits changed the checker, the bindings and the formatting only.

The same filters and operators as in the first draw gave 358 candidate lines
in ``kd_ldpc`` (147 control, 211 datapath) and 75 in the MPDU logic (46
control, 29 datapath). The draw takes two control and two datapath lines from
each, so the MPDU lines are drawn about five times as densely as the decoder's.
Four rows each were chosen over rows in proportion to the lines, which would
have left the new word path with one or two rows. The seed, 20261221, is
kept in the script and in a comment line of the table, and each of the four
lists is shuffled from it with its own offset. A row in the decoder core (a
file of ``rtl/ldpc/kd_ldpc_core.f``) names ``unit/ldpc_core``, which is
shorter than the whole decoder's bench, another decoder row names
``unit/ldpc`` and an MPDU row names ``unit/mpdu``. The rows were committed
alone, in ``29aed23``, before any of them ran.

.. list-table:: The LDPC draw against the tests of its rows
   :header-rows: 1

   * - Row
     - Line
     - Mutation
     - Outcome
   * - M31
     - ``kd_ldpc_handoff.sv:199``, control
     - The status fields are taken in every enabled cycle, not only with
       ``decode_finish``
     - Survived ``unit/ldpc``, proven equivalent (``m31``)
   * - M32
     - ``kd_ldpc_assemble.sv:318``, control
     - The LLRs left in a beat are taken as its count plus those already
       cut, not minus
     - Killed by ``unit/ldpc`` (``a_later_runs_at_lane_zero``)
   * - M33
     - ``kd_ldpc_decode.sv:240``, datapath
     - A write clears the pending bits of the other lines of its slot and
       leaves its own line pending
     - Killed by ``unit/ldpc_core`` (iterations off the schedule's cycles)
   * - M34
     - ``kd_ldpc_decode.sv:303``, datapath
     - Slot writes also take lane Z
     - Survived ``unit/ldpc_core``, killed by its lane check added since
   * - M35
     - ``kd_mpdu_deagg.sv:301``, control
     - The word index of the MPDU header never leaves word 0
     - Killed by ``unit/mpdu``
   * - M36
     - ``kd_mpdu_align.sv:72``, control
     - A tail of exactly 8 bits is not sent
     - Survived ``unit/mpdu``, killed by its cases added since
       (``a_align_end_drop``)
   * - M37
     - ``kd_mpdu_deagg.sv:289``, datapath
     - The receiver-address filter applies to frames of a nonzero protocol
       version instead of version 0
     - Killed by ``unit/mpdu``
   * - M38
     - ``kd_mpdu_deagg.sv:108``, datapath
     - The byte clearing loop runs one byte past the word
     - Killed by ``unit/mpdu``, and proven equivalent (``m38``)

M31 latches the codeword's ``parity_ok``, ``iterations`` and ``tag`` in every
enabled cycle. The interface defines them only with ``codeword_done``, and
``kd_ctl`` reads them only then. Every ``codeword_done`` comes after an enabled
cycle with ``decode_finish``, in which both versions take the same values, and
no enabled cycle lies between the two. The miter in ``m31.sv`` copies the
status registers of the design and of the mutant, starts them from reset, and
asserts that ``codeword_done`` is the same and that the fields are the same
while it is high. The fields differ only between pulses, where no test of the
interface may look, so the row is proven rather than given a test.

M34 writes lane Z of a line as well as the lanes below it, for Z of 27 and 54.
Lanes from Z up are never read into a result, so the decoded bits do not
change. This was read in the RTL, not proven: the shifters, the output, the
parity checks and the changed hard decisions take only the lanes below Z.
``doc/ldpc.rst`` (Pipeline) says that the slot writes the lanes below Z. The
core bench now checks the lane mask of every slot write against the Z of the
job being decoded, and fails the job otherwise. The mutant fails 74 of the
bench's jobs on it.

M36 drops a final tail of exactly one byte after a last beat that completes a
word. No earlier case ended that way without pad bits, as the mutant's survival
shows. Two cases were added to ``dv/unit/mpdu/gen.py`` from
``doc/mpdu.rst`` (Bits to words): ``ldpc_tail_one_byte``, a 101-byte PSDU in
32-bit beats whose last beat of 16 bits completes a word and leaves one byte,
and ``ldpc_one_byte_psdu``, a whole data field of one beat with a 1-byte PSDU.
Neither has pad bits. Both pass on the design, and the mutant fails the first
through the checker's ``a_align_end_drop``. Their scrambler seeds are fixed, so
that the stimulus of every earlier case is unchanged.

M38 writes a fifth byte to a 32-bit word, which SystemVerilog ignores, so the
mutant is equivalent by the language (``m38.sv``, proven by eqy). The
simulator does not ignore the write and clears bytes of the word, without a
warning, so ``unit/mpdu`` fails on it. The row counts as killed by the rule
above, but the kill shows how the simulator treats an out-of-range part-select
rather than a gap closed in the test. It is listed in ``equivalent.txt`` as
well, so that the run still passes with a simulator that ignores the write.

Results
-------

The table below gives, by unit, the outcome of every row in the last run
whose rows were recorded. A row whose line moved was relocated and its line
read, as the table's history shows.

.. list-table:: ``make mutants`` at commit ``461e515``
   :header-rows: 1

   * - Unit
     - Mutants
     - Killed
     - Survived
   * - agc
     - 2
     - 2 (M08, M20)
     - none
   * - chest
     - 7
     - 5 (M01, M14, M23, M26, M27)
     - M04 and M19, proven equivalent
   * - eq
     - 4
     - 3 (M05, M06, M15)
     - M11, waived
   * - dint
     - 4
     - 3 (M03, M18, M24)
     - M29, waived
   * - ctl, det, fft, mpdu, sig, sync, vit
     - 12
     - 12
     - none
   * - ldpc
     - 4
     - 3 (M32, M33, M34)
     - M31, proven equivalent
   * - mpdu, LDPC draw
     - 4
     - 4 (M35, M36, M37, M38)
     - none
   * - All
     - 37
     - 32
     - 3 proven equivalent, 2 waived

The table comes from ``make mutants JOBS=2`` at commit ``461e515``, with an
empty compiler cache, on a machine that other runs shared. It passed with
``37 killed or waived, 0 not`` and took 21.5 minutes and 2,102 s of CPU time,
of which the unmutated run of the twelve tests took 867 s. The first draw's
rows gave the same outcome as before. An earlier run at commit ``c79ccc4``,
with every bench at ``-O0``, gave the same outcome for every row in 40
minutes and 2,388 s of CPU time.

The RTL of ``461e515`` predates the assembly's timing fix, the clock gates
of the bank lines and the 2 MHz reset cap of 11, among other changes. The
mutants step of ``.ci/run`` at commit ``dd1f728``, whose RTL is the final
one, passed (``doc/test_plan.rst``, Continuous integration), but the outcome
of each row in that run is not given here.

The start queue of ``kd_mpdu``, the receiver-address filter on A-MPDUs and
the 1 MHz cap of ``kd_ldpc`` moved rows M09, M10, M31, M35, M37 and M38, which
were relocated to lines 416, 172, 195, 337, 317 and 113 and read there. M10
and M38 needed a hand, because the nearest line of the same text was the reset
of ``overflow_pending`` and the byte loop of ``keep_mask``. The ten rows of
``kd_mpdu`` and ``kd_ldpc`` (M09, M10, M31 to M38) were then run alone with
``dv/mutants/run_mutants.py --jobs 2 --only`` on the RTL with both changes: nine
were killed by the tests of their rows and M31 survived and was proven
equivalent by ``m31``, as before, in 1,433 s of CPU time. The other rows were
not run again.

On the RTL of commit ``1d8abc8``, ``run_mutants.py --all --write-killers --jobs 2``, which
plays every row to the end, gave every row the outcome of the table above: 32 killed, M04,
M19 and M31 proven equivalent, and M11 and M29 waived. The eight killed ``unit/eq`` rows were
all killed on the mutant case set. The run took 41 minutes and 2,830 s of CPU time, with the
machine's load average at 9 to 17 from other work, and wrote ``killers.tsv``. ``make mutants
JOBS=2``, pinned to two cores with ``taskset -c 0,1``, then ran each killing run with its stop
at the first failure and gave the same outcome for every row, in 19.1 minutes and
2,242 s of CPU time from an empty compiler cache (load average 3 to 11). The unmutated
runs took 771 s of it and M11, which plays the full list of ``unit/eq``, 540 s.

.. list-table:: CPU time of the LDPC draw, two jobs, empty compiler cache
   :header-rows: 1

   * - Part
     - LDPC benches at ``-O0`` (s)
     - LDPC benches at ``-O1`` (s)
   * - Unmutated ``unit/ldpc`` and ``unit/ldpc_core``
     - 410
     - 308
   * - M31 and M34, which run their bench to the end
     - 263
     - 65
   * - M32 and M33
     - 71
     - 62
   * - M35 to M38 (``unit/mpdu``, ``-O0`` in both)
     - 57
     - 53
   * - Added to ``make mutants``
     - about 800
     - about 490

The unmutated ``unit/mpdu`` run is left out, because the first draw already
needs it. The ``-O1`` column comes from ``run_mutants.py --only`` on the
eight rows, whose unmutated run of the three tests took 332 s, less 24 s that
``unit/mpdu`` took alone. The ``-O0`` column comes from the ``make mutants``
run at ``c79ccc4`` and, for the unmutated LDPC benches, from a run of those
two tests alone. The draw therefore adds about 8 minutes of CPU time, most of
it in compiling the two LDPC benches once unmutated. In the ``.ci/run`` at
commit ``dd1f728``, which holds these rows, the mutants step took 1,969 s of
CPU time against 1,265 s at ``f39920e`` (``doc/test_plan.rst``).
