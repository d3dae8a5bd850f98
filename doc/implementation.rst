Implementation
==============

The receiver is implemented on ASAP7 with one clock, ``clk``, at 32 MHz (31.25 ns). Both
builds are synthesized whole against the slow corner. Layout runs the stock
OpenROAD-flow-scripts at the slow and fast corners. The full builds are far past 40,000 cells,
so layout takes one unit at a time. The tools that run each step, and their versions, are listed
in ``tools/README.rst``.

Memories
--------

Every RAM sits behind one of two wrappers in ``rtl/common``: ``kd_ram_sp`` (one port) and
``kd_ram_1r1w`` (one read port and one write port). Simulation uses their behavioural arrays.
The synthesis flow defines ``KD_RAM_MACROS``, and then a wrapper of more than 4,096 bits is
built from ASAP7 memory macros, while a wrapper of 4,096 bits or less stays as flip-flops.

The wrapper tiles the macro in depth and width. It picks the candidate whose tiling has the
least footprint, counting the 2 um placement halo on every side, because the halo rather than
the bit count sets the cost of a tile of small macros.

.. list-table:: Candidate macros
   :header-rows: 1

   * - Wrapper
     - Macro
     - Words x bits
     - Footprint with halo (um2)
   * - ``kd_ram_sp``
     - ``fakeram_32x46``
     - 32 x 46
     - 153
   * - ``kd_ram_sp``
     - ``fakeram7_128x64``
     - 128 x 64
     - 530
   * - ``kd_ram_sp``
     - ``fakeram7_256x32``
     - 256 x 32
     - 569
   * - ``kd_ram_sp``
     - ``fakeram_256x64``
     - 256 x 64
     - 953
   * - ``kd_ram_1r1w``
     - ``fakeregfile_32x46``
     - 32 x 46
     - 210
   * - ``kd_ram_1r1w``
     - ``fakeregfile_64x64``
     - 64 x 64
     - 396
   * - ``kd_ram_1r1w``
     - ``fakeregfile_128x64``
     - 128 x 64
     - 465

The same list is in ``syn/macros.mk``, from which synthesis and layout take the macros' Liberty
and LEF files. A macro added to a wrapper must be added there too, with a model in
``dv/models``.

Behaviour at the ports
~~~~~~~~~~~~~~~~~~~~~~

Both forms of a wrapper behave alike:

* Read data appears one cycle after the read and holds until the next read, also across writes
  and idle cycles.
* ``kd_ram_1r1w`` returns the old word when it reads the address that is written in the same
  cycle.
* An address must be below ``WORDS``. A read past the end gives an undefined word.
* The contents after power-up are undefined. The wrappers have no reset.

In the tiled form the row of the last read is registered and selects the read data, so the
output holds while other rows are accessed. Only the addressed row is enabled. The bits of the
last column that ``WIDTH`` does not use are written as zero and never read, and the write mask
of ``fakeregfile`` is held at all ones.

The PDK ships no usable simulation views of these macros, so ``dv/models`` holds models written
for this project. They implement the behaviour above, which is an assumption about the macros.
Each model asserts that its address and write enable are known during an access and that its
address is in range. An enable is checked to be known on every clock edge from the first edge at
which it was known. A model cannot see the design's reset, and an enable that comes from a
register is unknown until that register is reset, so the first known value stands for the
reset. An enable that is never known fails the run at its end. On an edge with an unknown enable
the model makes the read data unknown, and the words that a write may have reached as well. A macro of a real memory compiler must be
checked against the same behaviour, in particular output hold during a write.

Memories of the two builds
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Wrapper shapes and their implementation (``make synth``)
   :header-rows: 1

   * - Memory
     - Access point build
     - Station build
   * - Sample ring (``kd_ring``), per chain
     - 256 x 96, 3 ``fakeram7_256x32``
     - 128 x 96, 2 ``fakeram7_128x64``
   * - Pilot table (``kd_ctl``)
     - 96 x 72, 6 ``fakeram_32x46``
     - 96 x 72, 6 ``fakeram_32x46``
   * - FFT delay lines (``kd_fft``), the two longest
     - 128 x 102 and 64 x 102, 2 ``fakeregfile_128x64`` and 2 ``fakeregfile_64x64``
     - 64 x 50 and shorter, flip-flops
   * - Channel estimate hold (``kd_chest``), two
     - 128 x 64, 1 ``fakeregfile_128x64`` each
     - 64 x 32, flip-flops
   * - Channel weights (``kd_chest``)
     - 256 x 84, 3 ``fakeram7_256x32``
     - 128 x 52, 1 ``fakeram7_128x64``
   * - Equalizer tone buffer (``kd_eq``), per bank of two
     - 256 x 48, 2 ``fakeregfile_128x64``
     - 128 x 48, 1 ``fakeregfile_128x64``
   * - Viterbi survivors (``kd_vit``), per bank of four
     - 24 x 256, 6 ``fakeregfile_32x46``
     - 24 x 256, 6 ``fakeregfile_32x46``
   * - LDPC check messages (``kd_ldpc_messages``)
     - 12 x 3,159, 69 ``fakeregfile_32x46``
     - 12 x 3,159, 69 ``fakeregfile_32x46``
   * - Output buffer (``kd_mpdu``), one read and one write port
     - 1024 x 51, 8 ``fakeregfile_128x64``
     - 1024 x 51, 8 ``fakeregfile_128x64``

The station build pairs two groups of survivors in a holding register, so that its banks have
the access point's shape and go to macros as well.

Testbench
~~~~~~~~~

``dv/unit/ram/tb_ram.sv`` runs 13 one-port and 13 one-read one-write shapes side by side: the
shapes in use by the units, shapes that leave part of a row or column unused, and shapes on
both sides of the 4,096-bit limit. Each case writes every word, then runs 4,000 cycles of
random reads, writes and idle cycles at random addresses, a quarter of the one-read one-write
reads on the word being written in the same cycle. A reference array in the testbench predicts
the read port, which is compared on every cycle after the first read, so the hold behaviour is
checked too. The bench ends with ``tb_ram: N passed, M failed``.

The bench must be built with the file list ``dv/unit/ram/tb_ram.f``, which defines
``KD_RAM_MACROS`` and adds the macro models. Without it the bench fails, because the tiling
would not be under test. To run it by hand::

   verilator --binary --assert --timing -j 0 -Wno-fatal --top-module tb_ram -Mdir build/ram/obj \
     -f rtl/kd_rx_ap.f -f rtl/kd_check.f dv/unit/ram/tb_ram.sv -f dv/unit/ram/tb_ram.f
   build/ram/obj/Vtb_ram

Clock gates
-----------

Every clock gate sits behind ``kd_clock_gate`` in ``rtl/common``. Simulation uses its
behavioural model, a latch that takes the enable while the clock is low and an AND of the clock
and the latched enable. The synthesis flow defines ``KD_GATE_CELLS``, and the wrapper then places
the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R`` with its test enable tied low. The
structural check of ``make elab`` reads the wrapper as a black box, because it refuses every
latch, and the wrapper's latch is the only one intended.

The gates are used only in the posterior banks of ``kd_ldpc``, one for each of the 48 lines
(``kd_ldpc_lines``). A gate opens in the cycles that write its line, and the line is then loaded
whole (``doc/ldpc.rst``, Storage). The checker ``kd_clock_gate_check`` asserts that the enable
is known at every rising clock edge once it has been known, which only a four-state simulator
can fail. The layout flow builds the clock tree through the gates and times their enables as
clock gating checks.

Synthesis
---------

To synthesize both builds, run::

   make synth

Each build is read from its file list (``rtl/kd_rx_ap.f``, ``rtl/kd_rx_sta.f``) with
``KD_RAM_MACROS`` and ``KD_GATE_CELLS`` defined, constrained by ``syn/kd_rx.sdc`` and mapped to
the slow corner of the ASAP7 RVT cells and the macros. The netlist, the reports and the inner
stages that guide an equivalence check are written to ``build/synth/ap`` and
``build/synth/sta`` and are never committed.

The target prints, for each build, the cell count, register count, macros and area, then the
worst setup slack three times: over all paths, over the paths that start or end at a port, and
over the internal paths, which run from a register or memory to a register or memory. The ports
are timed apart because the paths of the APB port, from ``paddr`` to ``prdata`` within one
cycle, are the worst of the design and hide the slack of the rest. Last come the cells and the
register bits kept in each unit, so that an array left in flip-flops shows up, and the same for
the instances of each unit named in ``SYNTH_DETAIL`` (``u_ldpc`` by default), and one level further
into those of its instances that hold instances. The target fails if a report that it reads is
missing, empty or not understood, if the cell or register counts by instance do not add up to
the totals, or if any of the three slacks is negative.

To count cells by instance, synthesis keeps every module as a group of cells but still
optimizes across the module borders, so the totals, the netlist's logic and the slacks are those
of a flat run. Logic that optimization moves across a border is counted in the module that
receives it, so the figure of an instance is an attribution, and a module written as instances
only can show cells of its own (the rows ``own logic``). At commit ``4b8bc38`` the
instance-only ``kd_ldpc_core`` was given 189,226 of the 1,028,823 cells of ``u_ldpc`` in the
access point build. A layout block's own figure comes from synthesizing it alone (Layout below).

Constraints
~~~~~~~~~~~

``syn/kd_rx.sdc`` serves synthesis and layout alike. All times are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Clock period
     - 31,250
     - 32 MHz
   * - Setup uncertainty
     - 300
     - margin for the clock tree and the macros' single Liberty corner
   * - Hold uncertainty
     - 20
     - the setup margin applied to hold asks for hold buffers on every register
   * - Input and output delay, maximum
     - 12,500
     - 40% of the period for the logic outside the block
   * - Input and output delay, minimum
     - 20
     - a flip-flop directly at the far side
   * - ``rst_n``
     - false path until placement
     - the reset is unbuffered before placement

The reset is synchronous, so it reaches data pins only. Synthesis and placement leave it
untimed, and placement buffers it like any net of high fan-out. Before clock tree synthesis the
layout flow removes the false path (``syn/time_reset.tcl``), and from then on the reset is timed
with the input delays above, by setup and hold checks at the data pins that it reaches. The
registers have no asynchronous set or clear pins, so there are no recovery and removal checks to
time.

Layout
------

The full builds are far past the 40,000 cells that one layout run is given, so each unit is laid
out on its own, from the one ``syn/config.mk`` and ``syn/kd_rx.sdc``. A layout block is a thin
module in ``syn/blocks`` that puts one unit behind flat ports, because the units connect through
SystemVerilog interfaces and a layout top needs plain ports. A unit whose parameters differ
between the builds has one block for each build (``kd_<unit>_ap_pnr`` and ``kd_<unit>_sta_pnr``),
and the demapper and the MPDU output have one (``kd_<unit>_pnr``).

A unit that is too large for one run is laid out as its sub-blocks instead. The table
``SUB_BLOCKS`` of ``syn/gen_blocks.py`` lists, for each such unit, the modules that become
blocks. Every instance of these modules that the unit holds itself, outside a generate loop,
becomes a block named after the instance (``u_first_stages`` of ``kd_fft`` gives
``kd_fft_first_stages_ap_pnr``). The block sets the module's parameters as the unit's instance in
that build has them. An instance of a module that is not listed is entered if that module holds
only instances too, as ``kd_ldpc_core`` does. A listed module that is reached that way, or that
sits in a generate loop, gives one block for each set of parameters that its instances have in
the elaborated build, named after the module, with the parameters that differ between the sets
in the name (``kd_ldpc_lines`` with ``BANK`` and ``GROUP`` would give
``kd_ldpc_lines_bank0_group1_ap_pnr``). Such a block sets the parameters as numbers, read from
slang's elaboration of the build. A unit with sub-blocks and every module entered below it must
hold no logic of their own, only instances and their connections, and every instance must be of
a listed module or of an entered one, so the sub-blocks cover the unit. The script stops
otherwise. Its whole-unit block is not written, and the figures of earlier whole-unit runs stay
in the tables below only as the record of their size.

.. list-table:: Units laid out as sub-blocks
   :header-rows: 1

   * - Unit
     - Modules
     - Blocks of each build
   * - ``kd_fft``
     - ``kd_fft_frame``, ``kd_fft_stages``
     - ``frame``, ``first_stages``, ``middle_stages``, ``last_stages``
   * - ``kd_chest``
     - ``kd_chest_front``, ``kd_chest_weights``
     - ``front``, ``weights``
   * - ``kd_eq``
     - ``kd_eq_combine``, ``kd_eq_buffer``, ``kd_eq_rotation``, ``kd_eq_schedule``,
       ``kd_eq_pilot``, ``kd_eq_reorder``, ``kd_eq_quality``
     - ``combine``, ``buffer``, ``rotation``, ``schedule``, ``pilot``, ``reorder``, ``quality``
   * - ``kd_ldpc``
     - ``kd_ldpc_handoff``, ``kd_ldpc_assemble``, ``kd_ldpc_output``, and through
       ``kd_ldpc_core`` and ``kd_ldpc_banks``: ``kd_ldpc_decode``, ``kd_ldpc_lines``,
       ``kd_ldpc_line_select``, ``kd_ldpc_slot``, ``kd_ldpc_read``, ``kd_ldpc_messages``,
       ``kd_ldpc_write``
     - ``handoff``, ``assemble``, ``output``, ``decode``, ``line_select``, ``slot``,
       ``read``, ``messages``, ``write``, and ``lines_bank<b>_group<g>`` for each bank and
       column group (8 in the access point build, 4 in the station build)

The modules of a unit can share one interface port of the unit, each driving a part of it (the
weight port of ``kd_chest`` is driven by both of its modules). The block of such a module
therefore has pins only for the members of its interface ports that the module names, and
the other members stay unconnected inside the block.

The blocks, their file lists and ``syn/blocks/blocks.mk`` are written by ``syn/gen_blocks.py``
from the unit instances of ``rtl/top/kd_rx_core.sv``, the two top modules and the modules of
the units in ``SUB_BLOCKS``. Run it again after a change of a unit's ports or parameters, or of
the instances of a unit with sub-blocks::

   python3 syn/gen_blocks.py

To synthesize blocks alone, as ``make pnr`` synthesizes them, and stop there, run::

   make synth-kd_ldpc_output_ap_pnr
   make synth-blocks PNR_BLOCK=kd_ldpc_%

Each block is written to ``build/synth-blocks/<block>`` with the summary of ``make synth``. The
second form ends with a table of the cells and the worst setup slack of every block that the
pattern matches, and fails if a block did not finish, is past 40,000 cells or has negative slack.

To lay out every block, or one, run::

   make pnr
   make -j2 pnr
   make pnr PNR_BLOCK=kd_ring_sta_pnr

For each block the target synthesizes the block as above and stops if the netlist has more
than 40,000 cells. It then runs OpenROAD-flow-scripts on the netlist with ``syn/config.mk`` in
``build/pnr/<block>`` on ``PNR_CORES`` cores (4 by default), checks the result with
``syn/pnr_summary.py`` and proves the routed netlist equivalent to the block's RTL. At the end it prints one row per block and fails if any block misses a check:
more than 40,000 cells after synthesis, an unrouted net, a router DRC error, negative setup or
hold slack at ``WC`` or ``BC`` (the reset paths included), an equivalence check that did not
end in a proof, or a layout made on other sources than the current ones (Sources of a layout
below). Every block has an ``rst_n`` pin, and a reset path that is not timed is a miss,
unless ``rst_n`` drives no pin of the routed netlist. That is so for ``kd_eq_buffer``, which has
no reset, and the summary then gives ``none`` for its reset paths.

A block past 40,000 cells can still be laid out whole, for its figures, with
``PNR_OVERSIZE=1``. It then runs through every step, but the target and the summary still count
it as a miss on size. A second attempt at a block that missed on routing can take other
placement settings through ``PNR_FLOW_ARGS``, for example::

   make pnr-kd_chest_ap_pnr PNR_OVERSIZE=1 PNR_FLOW_ARGS="CORE_UTILIZATION=22 PLACE_DENSITY=0.45"

The settings are written to ``flow_args.txt`` in the block's folder. The clock and the
constraints are never among them.

Sources of a layout
~~~~~~~~~~~~~~~~~~~

When a block's run starts, the target writes ``sources.txt`` to the block's folder. It holds the
commit that the work tree is on, marked with ``+`` where a source of the block differs from that
commit, and a hash of the block's sources. These are the files that define the modules,
interfaces and packages that the block elaborates, found by following their names from the
block's module through the file list, and the layout settings: ``syn/config.mk``,
``syn/kd_rx.sdc`` and every file of ``syn/`` that the config names. A change to an interface or
package that a block does not use leaves its hash alone. The summary of ``make pnr`` gives the
commit and the hash of every row, and a row whose hash is not that of the current sources
counts as a miss.

To see which layouts in ``build/pnr`` were made on the current sources, run::

   make pnr-status

It prints one line per block, with the commit and hash of its last run and ``current``,
``stale`` or ``not laid out``, and fails unless every block is current.

``make pnr-summary`` prints the summary of ``make pnr`` over the last runs in ``build/pnr``,
without running anything.

``syn/config.mk`` takes the two corners ``WC`` (slow) and ``BC`` (fast). The macros have one
Liberty view, which is used at both. Macros get a 2 um halo. The core is placed at 30%
utilization and 55% placement density.

Every memory macro of the PDK has all its signal pins on one long edge, on M4, at a pitch of
three M4 tracks. ``syn/macro_place.tcl`` (``MACRO_PLACEMENT_TCL``) places the macros before the
macro placer runs: it stacks them, tallest first, in two columns on the left and right edges
of the core, 4 um apart, with the pin edge turned toward the core (the left column mirrored).
The pins then escape on M4 straight over the standard cells, and no macro faces the pins of
another. A block whose macros do not fit in the two columns (the Viterbi decoder's 24 and the
access point ring's 6 tall macros) is left to the macro placer, as before.

After clock tree synthesis the flow repairs hold only up to a limit of buffers, set as a share
of the block's cells. A small block whose ports drive many macro pins directly can need more,
so ``syn/hold_repair.tcl`` (``POST_CTS_TCL``) repairs the rest of the hold violations without
that limit and legalizes the added buffers. Without it ``kd_eq_buffer_sta_pnr`` missed hold by
97.6 ps at ``WC`` (``make pnr-kd_eq_buffer_sta_pnr``), on the paths from its write ports to the
tone buffer macros. After the final report ``syn/corner_report.tcl`` writes
the worst setup and hold slack of each corner, and those of the paths from ``rst_n``, to
``reports/asap7/<block>/base/6_corners.txt``.

Equivalence
~~~~~~~~~~~

The routed netlist of each block is proved against a reference of the block's RTL, with the
macros compared at their pins. The check refuses a reference with findings that ask for a
decision on don't-cares, and the sources of such findings are removed from the RTL instead.
The findings that it takes are listed below; every other kind, including one that a later
version of the reference writer adds, stops the check before it starts.

.. list-table:: Findings of the reference (``make pnr``)
   :header-rows: 1

   * - Finding
     - Taken
     - Reason
   * - Names in use (wires, memories, modules, files, boxes)
     - yes
     - they say nothing about the logic
   * - ``x Const``, an x default of a branch multiplexer that a hold masks
     - yes
     - the check runs with every x of the reference free, so the netlist must agree with every
       value of it: such an x can make the proof fail, never pass
   * - ``x Index``, ``x MemRead``, a read past the end of an array or memory
     - no
     - the RTL would leave the value open; the read is changed in the RTL
   * - Unknown or undriven nets, ``full_case``, ``parallel_case``
     - no
     - each needs a decision on don't-cares
   * - Start values, latches, asynchronous logic, case equality, timing controls, checks,
       library and other warnings, a stop
     - no
     - the reference may not stand for the RTL

A ``case`` with two items that assign a register and an empty ``default`` is enough to draw
``x Const``. Small modules that read past the end of a vector and of an array drew ``x Index``
and ``x MemRead``, and the check stopped on both (``tools/README.rst``).

Gate-level runs
---------------

To run the top-level tests of each build's synthesized netlist, run ``make synth`` first, then::

   make gate-sim

Each build runs two tests of ``dv/tests/tests.txt``, one with BCC and one with LDPC and
repetition: ``mcs0_clean`` and ``ldpc_w4_repeat`` on the access point build,
``sta_mcs0_clean`` and ``sta_ldpc_w4_repeat`` on the station build (``GATE_TEST_ap`` and
``GATE_TEST_sta`` in the Makefile). They run in four states with the PDK's cell models and
without timing, and each writes its log to ``build/gate/<build>/<test>``. Every register and
macro word starts at x.
The testbench checks from the second reset cycle on that ``rx_start``, ``rx_end``, ``cca_busy``,
``irq``, ``pready`` and ``pslverr`` are 0 and the gain index 64, and the stream sink fails on an
unknown ``tvalid``. The macro models assert that their enables are known on every clock edge
from the first edge at which they were known (Memories above).

Results
-------

Synthesis
~~~~~~~~~

The first table was measured on the release 1.0 RTL. The second was measured with
``kd_ldpc`` added, before its banks were rewritten to be written and read by index
and its decoder lanes were gated by the group issue, so it is a figure of that earlier
RTL. With it no path misses the clock, and ``kd_ldpc`` holds 73,953 of the register
bits in both builds.

.. list-table:: Synthesis of the full builds (``make synth``), release 1.0
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 268,411
     - 215,155
   * - Registers
     - 34,439
     - 32,734
   * - Macros
     - 53
     - 39
   * - Area (um2), macros included
     - 48,180 (10,857 in macros)
     - 36,853 (6,683 in macros)
   * - Worst setup slack (ps), ideal clock
     - 4,605
     - 4,544
   * - Worst setup slack of port paths (ps)
     - 4,605 (``prdata[12]``)
     - 4,544 (``prdata[12]``)
   * - Worst setup slack of internal paths (ps)
     - 19,224 (``u_eq.u_pilot.u_vector.x_q``)
     - 19,633 (``u_eq.u_pilot.u_vector.x_q``)

.. list-table:: Synthesis of the full builds with ``kd_ldpc`` (``make synth``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 1,069,241
     - 858,257
   * - Registers
     - 110,287
     - 108,160
   * - Macros
     - 57
     - 43
   * - Area (um2), macros included
     - 153,043 (10,306 in macros)
     - 123,155 (6,133 in macros)
   * - Worst setup slack of port paths (ps)
     - 4,285 (``pslverr``)
     - 4,199 (``pslverr``)
   * - Worst setup slack of internal paths (ps)
     - 19,298 (``u_eq.u_reorder.u_rotate.stage_x``)
     - 19,354 (``u_eq.u_pilot.u_vector.y_q``)

.. list-table:: Register bits kept in each unit (``make synth``), release 1.0
   :header-rows: 1

   * - Unit
     - Access point
     - Station
   * - ``kd_fft``
     - 7,042
     - 6,726
   * - ``kd_eq``
     - 6,201
     - 5,921
   * - ``kd_chest``
     - 5,556
     - 7,554
   * - ``kd_sync``
     - 4,338
     - 3,005
   * - ``kd_dint``
     - 2,783
     - 1,917
   * - ``kd_det``
     - 2,766
     - 2,325
   * - ``kd_ctl``
     - 1,847
     - 1,818
   * - ``kd_vit``
     - 1,574
     - 1,653
   * - ``kd_agc``
     - 737
     - 413
   * - ``kd_mpdu``
     - 539
     - 541
   * - ``kd_ring``
     - 416
     - 221
   * - ``kd_sig``
     - 416
     - 416
   * - ``kd_demap``
     - 224
     - 224
   * - Total
     - 34,439
     - 32,734

With its survivors in four banks of macros, the station build's Viterbi decoder keeps 1,653
registers, and the station build is the smaller of the two in cells, registers and area. Its channel estimation keeps more registers
than the access point's, because its hold memories of 2,048 bits stay in flip-flops.

Rebuilt LDPC decoder
^^^^^^^^^^^^^^^^^^^^

The assembly now counts the lines that a full beat would seal a cycle early (``doc/ldpc.rst``,
Assembly), and the place table and the decoder's pending lines are read through rows padded to a
power of two. None of these changes moves a cycle: ``top/ldpc_two_codewords``,
``top/ldpc_w4_repeat`` and ``top/ldpc_w8_mcs9`` gave the same detection, last-byte and ``rx_end``
cycles for every PPDU before and after them. The early count was compared with the count
at the current cursor in a copy of the RTL: in ``unit/ldpc`` they agreed in all 3,927 cycles in
which a sealed line waited, and in ``top/ldpc_backpressure``, ``top/ldpc_overflow``,
``top/random_ldpc_ap_w8_s1`` and ``top/random_ldpc_sta_w4_s1`` no line ever waited, so the count
was not used there. ``make synth`` at commit ``f6e2f9f``, which holds these changes, gave the figures
below. The worst internal path of both builds now ends at that early count
(``u_ldpc/u_assemble/seal_ahead``), with 14 ns of slack to spare. The assembly is about 1,900
cells larger than at ``de9e705``. The decrease of ``kd_ldpc`` as a whole comes from the bank
lines, whose RTL did not change between the two commits, so it is a difference between two
synthesis runs rather than a result of these changes. This run used two threads
(``SYNTH_THREADS=2``). Whether the thread count changes the result was not tried.

.. list-table:: Synthesis with the assembly's timing fix (``make synth``, ``f6e2f9f``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 605,181
     - 481,059
   * - Of them in ``kd_ldpc``
     - 314,869
     - 251,328
   * - Bank lines (``u_core/u_banks``)
     - 102,857
     - 98,351
   * - Each decoder slot
     - 26,008
     - 26,074
   * - ``kd_ldpc_core`` (``u_core``), own logic
     - 66,357
     - 60,241
   * - Assembly, output and handoff
     - 11,824, 1,454 and 328
     - 11,621, 1,110 and 332
   * - Registers
     - 80,164
     - 77,983
   * - Macros
     - 126
     - 112
   * - Area (um2), macros included
     - 100,448 (15,993 in macros)
     - 79,672 (11,819 in macros)
   * - Worst setup slack of port paths (ps)
     - 4,344 (``pslverr``)
     - 4,397 (``pslverr``)
   * - Worst setup slack of internal paths (ps)
     - 14,191 (``u_ldpc/u_assemble/seal_ahead[1]``)
     - 14,494 (``u_ldpc/u_assemble/seal_ahead[1]``)

Both builds still miss the cell budget of ``kd_ldpc`` (300,000 and 220,000), by 14,869 and
31,328 cells.

The tables below were measured by ``make synth`` at commit ``96b9a70``, with the LDPC decoder
rebuilt on column groups of line-wide ports. No path misses the 32 MHz clock in either build.
Three later changes made the idle decoder faster to simulate (a bank line read by its index,
the row signs merged by edge index, and each slot's stages held at zero while it issues
nothing). ``make synth`` at commit ``de9e705``, which holds them and the final RTL, gave the
figures of the next table; the tables after it are those of ``96b9a70``.

.. list-table:: Synthesis of the final RTL (``make synth``, ``de9e705``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 618,382
     - 494,086
   * - Of them in ``kd_ldpc``
     - 324,525
     - 262,220
   * - ``kd_ldpc_core`` (``u_core``), of them
     - 308,500
     - 245,635
   * - Bank lines (``u_banks``)
     - 114,839
     - 112,016
   * - Each decoder slot
     - 26,084
     - 25,971
   * - Assembly, output and handoff
     - 9,943, 1,278 and 343
     - 9,727, 1,174 and 332
   * - Registers
     - 79,821
     - 77,660
   * - Area (um2), macros included
     - 100,307 (15,993 in macros)
     - 79,608 (11,819 in macros)
   * - Worst setup slack of port and internal paths (ps)
     - 4,625 and 16,309
     - 4,414 and 16,909

.. list-table:: Synthesis of the full builds with the rebuilt ``kd_ldpc`` (``make synth``, ``96b9a70``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 619,332
     - 494,146
   * - Registers
     - 80,172
     - 77,987
   * - Macros
     - 126
     - 112
   * - Area (um2), macros included
     - 100,285 (15,993 in macros)
     - 79,598 (11,819 in macros)
   * - Worst setup slack of port paths (ps)
     - 4,388 (``pslverr``)
     - 4,272 (``pslverr``)
   * - Worst setup slack of internal paths (ps)
     - 15,479 (``u_ldpc.u_core.u_write.held_new_row``)
     - 16,783 (``u_ldpc.u_core.u_write.held_new_row``)

.. list-table:: Cells and register bits of each unit (``make synth``, ``96b9a70``)
   :header-rows: 1

   * - Unit
     - Cells, access point
     - Registers, access point
     - Cells, station
     - Registers, station
   * - ``kd_ldpc``
     - 325,390
     - 43,814
     - 262,183
     - 43,815
   * - ``kd_eq``
     - 59,809
     - 6,308
     - 56,143
     - 6,034
   * - ``kd_fft``
     - 53,918
     - 7,082
     - 35,436
     - 6,748
   * - ``kd_chest``
     - 46,769
     - 5,856
     - 39,986
     - 7,660
   * - ``kd_vit``
     - 32,681
     - 1,577
     - 21,072
     - 1,656
   * - ``kd_sync``
     - 26,818
     - 4,749
     - 17,684
     - 3,138
   * - ``kd_det``
     - 20,737
     - 2,887
     - 15,930
     - 2,447
   * - ``kd_dint``
     - 11,824
     - 2,785
     - 7,666
     - 1,919
   * - ``kd_sig``
     - 10,471
     - 1,132
     - 10,366
     - 1,136
   * - ``kd_demap``
     - 8,340
     - 242
     - 8,339
     - 242
   * - ``kd_ctl``
     - 7,427
     - 2,026
     - 7,481
     - 1,997
   * - ``kd_agc``
     - 5,692
     - 737
     - 3,087
     - 413
   * - ``kd_mpdu``
     - 3,726
     - 561
     - 3,775
     - 561
   * - ``kd_ring``
     - 1,131
     - 416
     - 626
     - 221
   * - ``kd_rx_core`` and the top, own cells
     - 4,599
     - 0
     - 4,372
     - 0
   * - Total
     - 619,332
     - 80,172
     - 494,146
     - 77,987

The budget of ``kd_ldpc`` is 300,000 cells in the access point build and 220,000 in the station
build. At that commit both builds missed it, by 25,390 cells (8%) and 42,183 cells (19%),
until the bank lines were clock-gated (Clock-gated bank lines below). The largest
contributors, as ``make synth`` groups the cells, are listed below. The bank lines hold the
31,104 posterior bits in flip-flops in both builds, because no line of a column group is
behind a RAM wrapper yet. The ``own logic`` of ``kd_ldpc_core``, which is written as instances
only, is logic that synthesis moved across the borders of its instances. Which instances it
came from was not traced.

.. list-table:: Cells and register bits inside ``kd_ldpc`` (``make synth``, ``96b9a70``)
   :header-rows: 1

   * - Instance
     - Cells, access point
     - Registers, access point
     - Cells, station
     - Registers, station
   * - ``u_core.u_banks`` (``kd_ldpc_banks``)
     - 111,155
     - 31,104
     - 112,054
     - 31,104
   * - ``u_core.g_slot[*].u_slot`` (``kd_ldpc_slot``), all slots
     - 102,976 (4 x 25,744)
     - 0
     - 50,504 (2 x 25,252)
     - 0
   * - ``u_core``, own logic
     - 70,741
     - 0
     - 60,097
     - 0
   * - ``u_core.u_write`` (``kd_ldpc_write``)
     - 12,695
     - 6,318
     - 12,695
     - 6,318
   * - ``u_assemble`` (``kd_ldpc_assemble``)
     - 10,674
     - 2,719
     - 10,858
     - 2,719
   * - ``u_core.u_read`` (``kd_ldpc_read``)
     - 9,599
     - 3,321
     - 8,501
     - 3,321
   * - ``u_ldpc``, own logic
     - 5,375
     - 0
     - 5,432
     - 0
   * - ``u_output``, ``u_handoff``, ``u_core.u_decode``, ``u_core.u_messages``
     - 2,175
     - 352
     - 2,042
     - 353
   * - Total
     - 325,390
     - 43,814
     - 262,183
     - 43,815

Each layout block of ``kd_ldpc`` was synthesized alone once by
``make synth-blocks PNR_BLOCK=kd_ldpc_%`` at commit ``4e019d5``, whose RTL is that of ``96b9a70``.
Every block is under the 40,000 cells of one layout run. The blocks add up to 318,700 cells in
the access point build and 258,900 in the station build, close to the figures above. Two
blocks miss the block constraints, which give 40% of the period to the logic outside each port:
``kd_ldpc_assemble`` by 165 ps (access point) and 191 ps (station) on paths that end at its
``fill_data`` outputs. These paths ran from the context ports through the count of lines that a
full beat would seal, ``in.ready`` and the first run's write to ``fill_data``. With the first run
taken without ``in.ready`` alone, ``make synth-kd_ldpc_assemble_ap_pnr`` and ``_sta_pnr`` still
missed, by 141 ps and 202 ps at ``in.ready``. With the count also made a cycle early, they gave
17,318 and 17,707 cells and 1,150 ps and 1,287 ps of slack at commit ``7642fdb``. ``kd_ldpc_slot`` and ``kd_ldpc_line_select`` hold no register, so every
path through them runs from port to port, with 673 ps and 5,364 ps of slack at worst over both
builds. After the slot was made to hold its stages at zero while idle, ``make
synth-kd_ldpc_slot_ap_pnr`` at commit ``de9e705`` gave 25,294 cells for the slot block (24,913
before) and 741 ps of port slack. The other blocks were not synthesized alone again.

.. list-table:: Layout blocks of ``kd_ldpc`` synthesized alone (``make synth-blocks``, ``4e019d5``)
   :header-rows: 1

   * - Block
     - Cells, access point
     - Cells, station
     - Worst setup slack (ps), access point
   * - ``handoff``
     - 472
     - 472
     - 5,789
   * - ``assemble``
     - 17,941
     - 17,711
     - -165
   * - ``output``
     - 1,339
     - 1,290
     - 4,123
   * - ``decode``
     - 4,151
     - 8,263
     - 5,777
   * - ``line_select``
     - 2,951
     - 1,476
     - 5,505
   * - ``lines_bank<b>_group<g>``, each
     - 17,342 to 17,361 (8 blocks)
     - 33,986 to 34,011 (4 blocks)
     - 4,979
   * - ``slot``
     - 24,913
     - 24,913
     - 673
   * - ``read``
     - 34,298
     - 24,838
     - 3,434
   * - ``messages``
     - 71
     - 71
     - 18,232
   * - ``write``
     - 19,007
     - 19,007
     - 17,744

Clock-gated bank lines
^^^^^^^^^^^^^^^^^^^^^^

Each of the 48 bank lines of ``kd_ldpc`` is now clocked through a clock gate of its own (Clock
gates above), and the lanes that a write leaves out are loaded with their own value from the
writer's read port (``doc/ldpc.rst``, Storage). Before, each of the 31,104 posterior bits had a
hold multiplexer as well as its flip-flop. The decoder's cycle behaviour is unchanged. Only the
bank lines changed, so ``kd_ldpc_write`` and the slots still hold their enables as multiplexers.

``make synth SYNTH_THREADS=2`` at commit ``594666d`` gave the figures below. Both builds are
within the budget of ``kd_ldpc`` (300,000 cells in the access point build, 220,000 in the
station build), and no path misses the clock.

.. list-table:: Synthesis with clock-gated bank lines (``make synth``, ``594666d``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 556,548
     - 426,456
   * - Registers
     - 80,100
     - 77,660
   * - Area (um2), macros included
     - 95,773 (15,993 in macros)
     - 74,435 (11,819 in macros)
   * - Worst setup slack of port paths (ps)
     - 4,420 (``pslverr``)
     - 4,722 (``pslverr``)
   * - Worst setup slack of internal paths (ps)
     - 16,224 (``u_ldpc.u_core.u_write.held_new_row``)
     - 16,908 (``u_ldpc.u_core.u_write.held_new_row``)
   * - ``kd_ldpc`` cells
     - 262,562
     - 194,218
   * - ``kd_ldpc`` cells at ``de9e705``, before the gates
     - 324,525
     - 262,220
   * - ``u_core.u_banks`` cells
     - 50,475
     - 43,072
   * - ``u_core.u_banks`` cells at ``96b9a70``, before the gates
     - 111,155
     - 112,054

.. list-table:: Synthesis with the gated bank lines and the assembly's early seal count (``make synth``, ``2647c1d``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 556,870
     - 425,962
   * - Registers
     - 80,105
     - 77,663
   * - Area (um2), macros included
     - 95,873 (15,993 in macros)
     - 74,445 (11,819 in macros)
   * - Worst setup slack of port paths (ps)
     - 4,587 (``prdata[24]``)
     - 4,650 (``pslverr``)
   * - Worst setup slack of internal paths (ps)
     - 14,176 (``u_ldpc.u_assemble.seal_ahead``)
     - 14,939 (``u_ldpc.u_assemble.seal_ahead``)
   * - ``kd_ldpc`` cells
     - 264,588
     - 196,094
   * - ``u_ldpc.u_assemble`` cells
     - 11,510
     - 10,683
   * - ``u_core.u_banks`` cells
     - 50,684
     - 43,738

The run above was made with ``SYNTH_THREADS=4`` on the RTL of both changes together, the same
RTL as at the merge of the later branches up to ``8d469b2``. Both builds are within the budget
of ``kd_ldpc`` and no path misses the clock. The reset cap of 2 MHz changed after it (Receive
latency in ``doc/results.rst``), and the run of release 1.1 below holds it.

An earlier run of the same target on the same bank lines, before the spare line numbers were
read as zero (below), gave 260,942 and 193,997 cells for ``kd_ldpc``. Units that neither run
changed differed by up to 464 cells between the two runs, so a change of the text moves the
cells of units that it does not touch by up to about one percent (release 1.1 below).

``make synth SYNTH_THREADS=4`` at the release commit ``e389405`` gave the figures below. Both
builds meet the 32 MHz clock, and ``kd_ldpc`` is within its budget with 35,345 cells (12%) to
spare in the access point build and 24,325 cells (11%) in the station build. The access point
build took 4.0 minutes (301 s of CPU) and the station build 3.9 minutes (244 s of CPU) on a
shared machine.

.. list-table:: Synthesis of release 1.1 (``make synth``, ``e389405``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 555,859
     - 425,461
   * - Registers
     - 80,105
     - 77,663
   * - Macros
     - 126
     - 112
   * - Area (um2), macros included
     - 95,796 (15,993 in macros)
     - 74,371 (11,819 in macros)
   * - Worst setup slack of port paths (ps)
     - 4,702 (``pslverr``)
     - 4,679 (``pslverr``)
   * - Worst setup slack of internal paths (ps)
     - 14,312 (``u_ldpc.u_assemble.seal_ahead``)
     - 14,923 (``u_ldpc.u_assemble.seal_ahead``)
   * - ``kd_ldpc`` cells, budget
     - 264,655, 300,000
     - 195,675, 220,000
   * - ``u_ldpc.u_assemble`` cells
     - 11,532
     - 10,639
   * - ``u_core.u_banks`` cells
     - 50,597
     - 43,788

The only RTL change since ``2647c1d`` is the reset value of the 2 MHz cap of ``LDPC_CFG`` in
``kd_ctl`` (12 to 11). Every unit kept the same register bits as in the run of ``2647c1d``, and
the register records of the two runs differ only in the reset values of
``u_ctl.u_regs.ldpc_cap_2mhz[2:0]``. The logic cells moved in every unit, as the table below
shows, so the netlists of the builds do not differ in ``kd_ctl`` alone, and the worst slacks
moved by -16 to +136 ps. Synthesis gives the same netlist for the same text (``make
synth-kd_ctl_ap_pnr`` gave the same netlist byte for byte at one and two threads), so the moves
come from the change of text, which redraws the order in which the gates of the whole build are
taken. Synthesized alone at both commits, the ``kd_mpdu_pnr`` block gave the same netlist and
``kd_ctl_ap_pnr`` went from 9,820 to 9,818 cells. The change columns are against the run of
``2647c1d``.

.. list-table:: Cells and register bits of each unit (``make synth``, ``e389405``)
   :header-rows: 1

   * - Unit
     - Cells, access point
     - Change
     - Registers, access point
     - Cells, station
     - Change
     - Registers, station
   * - ``kd_ldpc``
     - 264,655
     - +67
     - 43,775
     - 195,675
     - -419
     - 43,493
   * - ``kd_eq``
     - 60,010
     - -147
     - 6,308
     - 56,157
     - +32
     - 6,037
   * - ``kd_fft``
     - 51,765
     - -229
     - 7,064
     - 35,123
     - +65
     - 6,748
   * - ``kd_chest``
     - 46,691
     - +67
     - 5,842
     - 39,913
     - -43
     - 7,660
   * - ``kd_vit``
     - 32,741
     - -146
     - 1,577
     - 21,095
     - +34
     - 1,653
   * - ``kd_sync``
     - 27,122
     - -58
     - 4,749
     - 17,592
     - +5
     - 3,138
   * - ``kd_det``
     - 20,905
     - -118
     - 2,887
     - 15,581
     - -66
     - 2,447
   * - ``kd_dint``
     - 11,961
     - +1
     - 2,785
     - 7,730
     - +13
     - 1,919
   * - ``kd_sig``
     - 10,174
     - -235
     - 1,136
     - 10,348
     - +76
     - 1,136
   * - ``kd_demap``
     - 8,384
     - -34
     - 242
     - 8,264
     - -46
     - 240
   * - ``kd_ctl``
     - 7,318
     - -53
     - 2,026
     - 7,429
     - -6
     - 1,997
   * - ``kd_agc``
     - 5,775
     - -3
     - 737
     - 3,087
     - -30
     - 413
   * - ``kd_mpdu``
     - 3,740
     - -75
     - 561
     - 3,738
     - -81
     - 561
   * - ``kd_ring``
     - 1,118
     - +3
     - 416
     - 609
     - -8
     - 221
   * - ``kd_rx_core`` and the top, own cells
     - 3,500
     - -51
     - 0
     - 3,120
     - -27
     - 0
   * - Total
     - 555,859
     - -1,011
     - 80,105
     - 425,461
     - -501
     - 77,663

Each line's registers are now a flip-flop per bit and one ``ICGx1_ASAP7_75t_R`` per line. The
merge adds one two-way select per lane and column group, shared by the lines of the group.
Synthesized alone (the synthesis step of ``make pnr-<block>`` and ``make synth-<block>``), a
column group of bank lines took 9,403 cells in the access point build and 17,277 in the station
build, against 17,342 and 33,986 before. The other blocks of ``kd_ldpc`` were not synthesized
alone again.

The first lines block of each build was laid out by ``make pnr-<block>`` (``PNR_CORES=4`` for
the access point block, ``PNR_CORES=2`` for the station block), on sources that ``make
pnr-status`` shows as those of commit ``f278f97``. Both passed every check of ``make pnr``.
Clock tree synthesis built the tree of ``clk`` through the gates, with each gate at a leaf of
the tree driving a buffer that feeds its line, and the enables were timed as clock gating
checks. The tree's latency was 237 to 262 ps in the access point block and 258 to 286 ps in the
station block at the end of the flow. The hold repair of ``syn/hold_repair.tcl`` was needed, as
in other blocks, for the paths from the input ports, whose minimum delay of 20 ps is far below
that latency. No setting of ``syn/config.mk`` was changed for the gates. The platform's
``DONT_USE_CELLS`` still bars ``ICG*``, which only keeps the repairs from choosing or resizing
a gate.

.. list-table:: Layout of a bank lines block (``make pnr-<block>``)
   :header-rows: 1

   * - Figure
     - ``kd_ldpc_lines_bank0_group0_ap_pnr``
     - ``kd_ldpc_lines_bank0_group0_sta_pnr``
   * - Cells after synthesis
     - 9,403
     - 17,277
   * - Cells after layout
     - 21,208
     - 30,898
   * - Clock gates
     - 6
     - 12
   * - Die area (um2)
     - 6,870
     - 12,549
   * - WC setup, hold (ps)
     - 5,039, 40
     - 4,883, 91
   * - BC setup, hold (ps)
     - 5,502, 16
     - 5,436, 37
   * - DRC errors, unrouted nets
     - 0, 0
     - 0, 0
   * - Equivalence
     - proven
     - proven
   * - Sources
     - ``e078d98742d2``
     - ``9a040419de8e``

The gated clocks cost simulation time in Verilator. Each binary was run alone on a loaded
machine, and user CPU time was taken from ``/usr/bin/time``. ``ldpc_codes_w4`` took 11.3 to
13.7 s in five runs, against 8.1 to 11.2 s in five runs of the build before the gates, about 27%
more on average. ``sta_mcs0_clean`` took 2.9 and 3.3 s (3.0 and 3.2 s before), and
``ldpc_w8_ampdu`` and ``sta_ldpc_w4_ampdu`` showed no change beyond the spread of the runs. A
simulation model that took the enable at the falling edge in place of the latch was no faster
(11.4 to 12.6 s), so the latch is not the cause. A profile of the gated build showed the decoder
slots' logic among the functions that the simulator runs to find its clock edges.

Before the gates, the reference of a lines block held an ``x Index`` finding, because a line
number past the group was read from the array of lines under a range test. The equivalence
check refuses that finding, so no lines block could have been proven. The lines now read spare
line numbers from zero entries, and the finding is gone.

Layout
~~~~~~

The figures of the release commit ``e389405`` are in Layout of release 1.1 below, and the older
tables of the layout sections are kept as the record of earlier commits.

Each block was run by ``make pnr-<block> PNR_CORES=2``, two blocks at a time. The table is the
summary that ``make pnr`` prints at its end, with the commit and source hash of each run (Sources
of a layout above). The slack columns are the worst over all paths at that corner, and the reset
column is the least of the setup and hold slacks of the paths from ``rst_n`` at both corners.
Runs on several commits share a hash where only documents, scripts or other units changed
between them.

Every block elaborates ``rtl/pkg/kd_pkg.sv``, so the LDPC definitions added there left every
layout of release 1.0 on stale sources. 33 of the 36 blocks outside ``kd_ctl``, ``kd_demap``,
``kd_mpdu``, ``kd_vit`` and ``kd_eq_pilot`` were laid out again on commits ``4b86ecb96`` and
``0c28aa7d0``, met every check, and their rows are those runs. 22 of them repeated the figures of
release 1.0 exactly. ``kd_sig`` now computes the LDPC codeword layout and more than doubled in
cells, and ``kd_agc_ap_pnr``, ``kd_agc_sta_pnr``, ``kd_det_ap_pnr``, ``kd_det_sta_pnr``,
``kd_sync_ap_pnr``, ``kd_sync_sta_pnr``, ``kd_chest_front_ap_pnr``, ``kd_dint_ap_pnr`` and
``kd_dint_sta_pnr`` moved by up to 2% of their cells. The rows of ``kd_fft_middle_stages_ap_pnr``,
``kd_chest_front_sta_pnr`` and ``kd_chest_weights_ap_pnr`` are runs of commit ``2846b22f2``, which
met every check. The two access point blocks repeated the figures of release 1.0, and
``kd_chest_front_sta_pnr`` came out 40 cells larger after synthesis. Every layout of this section and of the
sections below was made before the 2 MHz reset cap in ``rtl/pkg/kd_pkg.sv`` was lowered to 11, so
``make pnr-status`` now shows each of them as laid out on other sources.

.. list-table:: Layout blocks (``make pnr``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Reset paths, worst (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - Commit
     - Sources
   * - ``kd_ctl_ap_pnr``
     - 8,788
     - 14,944
     - 6
     - 5,946
     - 4,702
     - 62
     - 5,352
     - 12
     - 34
     - 0
     - 0
     - proven
     - ``c4952bdf1``
     - ``85ebd59d6a76``
   * - ``kd_ctl_sta_pnr``
     - 8,716
     - 13,909
     - 6
     - 5,909
     - 4,925
     - 62
     - 5,450
     - 17
     - 49
     - 0
     - 0
     - proven
     - ``c4952bdf1``
     - ``fcd4b77cab31``
   * - ``kd_agc_ap_pnr``
     - 5,905
     - 6,840
     - 0
     - 2,893
     - 5,874
     - 51
     - 5,915
     - 12
     - 29
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``c87c69f7967a``
   * - ``kd_agc_sta_pnr``
     - 3,171
     - 3,778
     - 0
     - 1,646
     - 5,755
     - 51
     - 5,861
     - 13
     - 41
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``f156acdb0743``
   * - ``kd_ring_ap_pnr``
     - 1,703
     - 4,991
     - 6
     - 8,514
     - 5,488
     - 60
     - 5,735
     - 21
     - 58
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``2710482791f7``
   * - ``kd_ring_sta_pnr``
     - 918
     - 1,982
     - 2
     - 3,262
     - 5,609
     - 69
     - 5,784
     - 16
     - 37
     - 0
     - 0
     - proven
     - ``4b86ecb96``
     - ``a7a8c0e41d27``
   * - ``kd_det_ap_pnr``
     - 18,826
     - 23,370
     - 0
     - 9,663
     - 5,391
     - 50
     - 5,692
     - 11
     - 36
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``8967798a9bf2``
   * - ``kd_det_sta_pnr``
     - 14,515
     - 17,539
     - 0
     - 7,558
     - 5,541
     - 52
     - 5,761
     - 12
     - 26
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``db5212ee94c3``
   * - ``kd_sync_ap_pnr``
     - 24,098
     - 30,989
     - 0
     - 12,357
     - 5,348
     - 57
     - 5,667
     - 15
     - 34
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``40efe8df00d2``
   * - ``kd_sync_sta_pnr``
     - 16,657
     - 21,074
     - 0
     - 8,620
     - 5,319
     - 54
     - 5,646
     - 15
     - 45
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``0122de0d8017``
   * - ``kd_fft_frame_ap_pnr``
     - 1,429
     - 2,367
     - 0
     - 823
     - 5,743
     - 28
     - 5,848
     - 14
     - 16
     - 0
     - 0
     - proven
     - ``4b86ecb96``
     - ``e8635a67de02``
   * - ``kd_fft_frame_sta_pnr``
     - 1,008
     - 1,650
     - 0
     - 622
     - 5,644
     - 42
     - 5,803
     - 14
     - 24
     - 0
     - 0
     - proven
     - ``4b86ecb96``
     - ``7e6e7f3e085b``
   * - ``kd_fft_first_stages_ap_pnr``
     - 7,792
     - 10,867
     - 4
     - 7,624
     - 14,496
     - 74
     - 16,571
     - 23
     - 47
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``a5daa3e9c46b``
   * - ``kd_fft_first_stages_sta_pnr``
     - 15,141
     - 17,726
     - 0
     - 7,994
     - 14,653
     - 41
     - 16,639
     - 12
     - 33
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``66f0cf452b8a``
   * - ``kd_fft_middle_stages_ap_pnr``
     - 24,509
     - 32,083
     - 0
     - 12,790
     - 14,486
     - 54
     - 16,570
     - 14
     - 39
     - 0
     - 0
     - proven
     - ``2846b22f2``
     - ``7fa5884acd7b``
   * - ``kd_fft_middle_stages_sta_pnr``
     - 12,329
     - 14,993
     - 0
     - 6,544
     - 14,546
     - 63
     - 16,573
     - 18
     - 35
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``57d0fda72093``
   * - ``kd_fft_last_stages_ap_pnr``
     - 13,610
     - 17,582
     - 0
     - 6,906
     - 3,909
     - 55
     - 4,954
     - 14
     - 34
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``ec9ed6516667``
   * - ``kd_fft_last_stages_sta_pnr``
     - 6,761
     - 8,196
     - 0
     - 3,510
     - 4,003
     - 54
     - 5,008
     - 14
     - 34
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``b640819854cb``
   * - ``kd_chest_front_ap_pnr``
     - 12,735
     - 17,072
     - 2
     - 8,486
     - 5,843
     - 57
     - 5,898
     - 15
     - 42
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``c76aa6f1a73c``
   * - ``kd_chest_front_sta_pnr``
     - 24,616
     - 28,489
     - 0
     - 12,666
     - 5,846
     - 56
     - 5,900
     - 15
     - 62
     - 0
     - 0
     - proven
     - ``2846b22f2``
     - ``b22e71c6d36c``
   * - ``kd_chest_weights_ap_pnr``
     - 33,067
     - 39,088
     - 3
     - 20,364
     - 5,713
     - 55
     - 5,832
     - 14
     - 60
     - 0
     - 0
     - proven
     - ``2846b22f2``
     - ``9b0a262bae30``
   * - ``kd_chest_weights_sta_pnr``
     - 15,288
     - 19,147
     - 1
     - 9,136
     - 5,679
     - 57
     - 5,820
     - 15
     - 61
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``46d5d0a578ea``
   * - ``kd_eq_combine_ap_pnr``
     - 5,277
     - 6,906
     - 0
     - 2,825
     - 5,666
     - 53
     - 5,817
     - 13
     - 23
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``0178ca44f756``
   * - ``kd_eq_combine_sta_pnr``
     - 3,429
     - 4,532
     - 0
     - 1,861
     - 5,803
     - 41
     - 5,879
     - 16
     - 16
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``96a8fe88f02c``
   * - ``kd_eq_buffer_ap_pnr``
     - 308
     - 2,236
     - 4
     - 4,374
     - 17,393
     - 105
     - 17,843
     - 40
     - none
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``7890bc123906``
   * - ``kd_eq_buffer_sta_pnr``
     - 197
     - 1,438
     - 2
     - 2,314
     - 17,402
     - 86
     - 17,869
     - 33
     - none
     - 0
     - 0
     - proven
     - ``4b86ecb96``
     - ``2be333299bac``
   * - ``kd_eq_rotation_ap_pnr``
     - 3,877
     - 4,547
     - 0
     - 2,158
     - 13,992
     - 60
     - 16,311
     - 14
     - 36
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``e0598738ef0e``
   * - ``kd_eq_rotation_sta_pnr``
     - 3,877
     - 4,547
     - 0
     - 2,158
     - 13,992
     - 60
     - 16,311
     - 14
     - 36
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``d7fd1a270235``
   * - ``kd_eq_schedule_ap_pnr``
     - 1,384
     - 2,778
     - 0
     - 833
     - 5,434
     - 28
     - 5,704
     - 11
     - 32
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``6c919bb755b1``
   * - ``kd_eq_schedule_sta_pnr``
     - 1,208
     - 2,317
     - 0
     - 731
     - 5,462
     - 36
     - 5,718
     - 12
     - 26
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``c1fa44cd3881``
   * - ``kd_eq_pilot_ap_pnr``
     - 26,381
     - 31,644
     - 0
     - 13,405
     - 5,673
     - 55
     - 5,821
     - 14
     - 59
     - 0
     - 0
     - proven
     - ``c4952bdf1``
     - ``0b617555a953``
   * - ``kd_eq_pilot_sta_pnr``
     - 25,711
     - 30,562
     - 0
     - 13,103
     - 5,682
     - 55
     - 5,825
     - 13
     - 51
     - 0
     - 0
     - proven
     - ``c4952bdf1``
     - ``4b28658ec128``
   * - ``kd_eq_reorder_ap_pnr``
     - 20,733
     - 26,066
     - 0
     - 10,863
     - 5,821
     - 53
     - 5,885
     - 13
     - 38
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``7c0c6fe50552``
   * - ``kd_eq_reorder_sta_pnr``
     - 21,034
     - 26,242
     - 0
     - 10,963
     - 5,701
     - 54
     - 5,830
     - 13
     - 35
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``8631fc79ffc0``
   * - ``kd_eq_quality_ap_pnr``
     - 1,375
     - 1,821
     - 0
     - 780
     - 14,756
     - 40
     - 16,690
     - 15
     - 15
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``e5a6a04335e3``
   * - ``kd_eq_quality_sta_pnr``
     - 1,375
     - 1,821
     - 0
     - 780
     - 14,756
     - 40
     - 16,690
     - 15
     - 15
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``bda79a0a6942``
   * - ``kd_demap_pnr``
     - 6,614
     - 7,955
     - 0
     - 3,430
     - 5,772
     - 59
     - 5,869
     - 16
     - 31
     - 0
     - 0
     - proven
     - ``19f783958``
     - ``a1b3927b6e08``
   * - ``kd_dint_ap_pnr``
     - 11,960
     - 14,949
     - 0
     - 6,322
     - 5,526
     - 72
     - 5,748
     - 22
     - 39
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``804093ac4853``
   * - ``kd_dint_sta_pnr``
     - 7,784
     - 9,851
     - 0
     - 4,258
     - 5,556
     - 60
     - 5,761
     - 21
     - 31
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``f0954c219ee3``
   * - ``kd_vit_ap_pnr``
     - 32,436
     - 40,849
     - 24
     - 22,485
     - 5,372
     - 58
     - 5,677
     - 15
     - 51
     - 0
     - 0
     - proven
     - ``e5a60863e``
     - ``e0e933c9ca04``
   * - ``kd_vit_sta_pnr``
     - 20,579
     - 27,827
     - 24
     - 17,821
     - 5,017
     - 69
     - 5,523
     - 21
     - 90
     - 0
     - 0
     - proven
     - ``c4952bdf1``
     - ``f642d55cdb36``
   * - ``kd_sig_ap_pnr``
     - 13,161
     - 16,546
     - 0
     - 6,172
     - 10,978
     - 59
     - 14,867
     - 16
     - 37
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``3bf52de4901e``
   * - ``kd_sig_sta_pnr``
     - 13,131
     - 16,008
     - 0
     - 6,179
     - 11,197
     - 60
     - 14,972
     - 16
     - 27
     - 0
     - 0
     - proven
     - ``0c28aa7d0``
     - ``f45840156b71``
   * - ``kd_mpdu_pnr``
     - 2,777
     - 5,159
     - 4
     - 11,439
     - 16,818
     - 57
     - 17,674
     - 15
     - 55
     - 0
     - 0
     - proven
     - ``19f783958``
     - ``b9acd84db0fb``

On the release 1.0 RTL all 44 blocks met every check, and ``make pnr-status`` reported each
of them as laid out on the current sources. The rows of ``kd_ctl``, ``kd_demap``, ``kd_mpdu``,
``kd_vit`` and ``kd_eq_pilot`` above are that record, and their later runs are listed under
Blocks after release 1.0 below. Every unit of both builds is covered exactly once, the FFT,
the channel estimation and the equalizer by their sub-blocks. Before the split, the equalizer of both
builds and the access-point channel estimation were past 40,000 cells. They were laid out whole
with ``PNR_OVERSIZE=1`` for their figures, which are kept only as a record. The two
access-point runs had the macro placement but not yet the hold repair hook:

.. list-table:: Whole units past 40,000 cells (``make pnr-<block> PNR_OVERSIZE=1``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Reset paths, worst (ps)
     - DRC errors
     - Equivalence
     - Sources
   * - ``kd_chest_ap_pnr``
     - 45,288
     - 62,243
     - 5
     - 28,324
     - 17,205
     - 56
     - 17,865
     - 11
     - 104
     - 0
     - proven
     - ``0b0eabf29d9c``
   * - ``kd_eq_ap_pnr``
     - 59,893
     - 73,398
     - 4
     - 33,586
     - 5,393
     - 51
     - 5,692
     - 9
     - 85
     - 0
     - proven
     - ``0072f8453981``
   * - ``kd_eq_sta_pnr``
     - 51,782
     - 61,748
     - 2
     - 27,887
     - 5,761
     - 48
     - 5,852
     - 11
     - 53
     - 0
     - proven
     - earlier RTL, no macro placement

The FFT was laid out whole before it was cut into its frame and three ranges of stages. These
figures are kept only as a record of the whole unit's size. Its blocks are no longer written:

.. list-table:: Whole FFT before the cut (``make pnr-<block>``, earlier RTL)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - BC hold (ps)
     - DRC errors
   * - ``kd_fft_ap_pnr``
     - 48,609
     - 56,988
     - 4
     - 27,870
     - 5,865
     - 8
     - 0
   * - ``kd_fft_sta_pnr``
     - 34,838
     - 40,341
     - 0
     - 18,034
     - 5,363
     - 13
     - 0

Two reduced forms of the channel estimation were synthesized as layout blocks earlier and came
out larger than the whole unit: one receive chain of two gave 54,072 cells, and FFTs of up to
128 points gave 74,711. Both halve the hold and weight memories, which then fall under the
4,096 bits of a macro and go to flip-flops. A unit is therefore split into modules, not reduced.

Layout of release 1.1
~~~~~~~~~~~~~~~~~~~~~

Every block of ``make pnr`` was laid out on the release commit ``e389405`` by
``make pnr-<block> PNR_CORES=2``, two blocks at a time on a machine shared with other runs, with
the flow settings of their earlier attempts given in ``PNR_FLOW_ARGS`` to the blocks below.

.. list-table:: Flow settings of the release runs (``PNR_FLOW_ARGS``)
   :header-rows: 1

   * - Blocks
     - Settings
   * - ``kd_ldpc_write_ap_pnr``, ``kd_ldpc_write_sta_pnr``
     - ``CORE_UTILIZATION=8 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'
       POST_CTS_TCL=$(pwd)/syn/hold_repair_rounds.tcl``
   * - ``kd_ldpc_slot_ap_pnr``, ``kd_ldpc_slot_sta_pnr``
     - ``CORE_UTILIZATION=8 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'``
   * - ``kd_ldpc_read_ap_pnr``, ``kd_ldpc_read_sta_pnr``
     - ``PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'``
   * - ``kd_ldpc_line_select_ap_pnr``, ``kd_ldpc_line_select_sta_pnr``
     - ``CORE_UTILIZATION=1 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'``
   * - ``kd_ldpc_messages_ap_pnr``, ``kd_ldpc_messages_sta_pnr``
     - ``CORE_UTILIZATION=8 CORE_ASPECT_RATIO=7
       PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'
       POST_CTS_TCL=$(pwd)/syn/hold_repair_rounds.tcl``
   * - ``kd_mpdu_pnr``
     - ``CORE_UTILIZATION=22 CORE_ASPECT_RATIO=2``

These settings are now kept in ``syn/block_settings.mk``, which ``make pnr`` applies to the same
blocks with the same values, as ``make -n`` shows. The eleven blocks of the table were laid out
again with the file, by ``make -k pnr-<block>`` on commit ``d28e544`` (RTL of ``e389405``): each
met every check and was proven equivalent, with the same cells, setup and hold figures as in the
table below.

The table is the summary of ``make pnr-summary`` over these runs. The run time of each block is
the wall-clock time of its target, from the start of synthesis to the end of the equivalence
check, in whole minutes. The two ``kd_ldpc_messages`` blocks were run one after the other beside
the two-at-a-time runs, so three layouts ran at once for about 8 minutes.

.. list-table:: Layout of release 1.1 (``make pnr-summary``, ``e389405``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Reset paths, worst (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - Result
     - Run time (min)
     - Commit
     - Sources
   * - ``kd_ctl_ap_pnr``
     - 9,818
     - 16,147
     - 6
     - 6,393
     - 4,792
     - 68
     - 5,403
     - 17
     - 66
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``c76a5ffb0c5b``
   * - ``kd_ctl_sta_pnr``
     - 9,714
     - 16,330
     - 6
     - 6,345
     - 4,806
     - 66
     - 5,419
     - 5
     - 32
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``c1ee3b93ef7d``
   * - ``kd_agc_ap_pnr``
     - 5,905
     - 6,840
     - 0
     - 2,893
     - 5,874
     - 51
     - 5,915
     - 12
     - 29
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``8f4a2d916ca9``
   * - ``kd_agc_sta_pnr``
     - 3,171
     - 3,778
     - 0
     - 1,646
     - 5,755
     - 51
     - 5,861
     - 13
     - 41
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``55a93aa360b6``
   * - ``kd_ring_ap_pnr``
     - 1,703
     - 4,991
     - 6
     - 8,514
     - 5,488
     - 60
     - 5,735
     - 21
     - 58
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``b52f66af9dce``
   * - ``kd_ring_sta_pnr``
     - 918
     - 1,982
     - 2
     - 3,262
     - 5,609
     - 69
     - 5,784
     - 16
     - 37
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``098fc92cd09b``
   * - ``kd_det_ap_pnr``
     - 18,826
     - 23,370
     - 0
     - 9,663
     - 5,391
     - 50
     - 5,692
     - 11
     - 36
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``cc838ce8d3c4``
   * - ``kd_det_sta_pnr``
     - 14,515
     - 17,539
     - 0
     - 7,558
     - 5,541
     - 52
     - 5,761
     - 12
     - 26
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``b6297d3b2562``
   * - ``kd_sync_ap_pnr``
     - 24,098
     - 30,989
     - 0
     - 12,357
     - 5,348
     - 57
     - 5,667
     - 15
     - 34
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``1d57b1ce8543``
   * - ``kd_sync_sta_pnr``
     - 16,657
     - 21,074
     - 0
     - 8,620
     - 5,319
     - 54
     - 5,646
     - 15
     - 45
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``cc997af08b31``
   * - ``kd_fft_frame_ap_pnr``
     - 1,429
     - 2,367
     - 0
     - 823
     - 5,743
     - 28
     - 5,848
     - 14
     - 16
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``1eaee5ac778b``
   * - ``kd_fft_frame_sta_pnr``
     - 1,008
     - 1,650
     - 0
     - 622
     - 5,644
     - 42
     - 5,803
     - 14
     - 24
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``ebc0dc948e6d``
   * - ``kd_fft_first_stages_ap_pnr``
     - 7,792
     - 10,867
     - 4
     - 7,624
     - 14,496
     - 74
     - 16,571
     - 23
     - 47
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``f4df89abef29``
   * - ``kd_fft_first_stages_sta_pnr``
     - 15,141
     - 17,726
     - 0
     - 7,994
     - 14,653
     - 41
     - 16,639
     - 12
     - 33
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``e7fdcbd4eb43``
   * - ``kd_fft_middle_stages_ap_pnr``
     - 24,509
     - 32,083
     - 0
     - 12,790
     - 14,486
     - 54
     - 16,570
     - 14
     - 39
     - 0
     - 0
     - proven
     - met
     - 3
     - ``e38940543``
     - ``cfd0f35d3112``
   * - ``kd_fft_middle_stages_sta_pnr``
     - 12,329
     - 14,993
     - 0
     - 6,544
     - 14,546
     - 63
     - 16,573
     - 18
     - 35
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``a10ab713a5e5``
   * - ``kd_fft_last_stages_ap_pnr``
     - 13,610
     - 17,582
     - 0
     - 6,906
     - 3,909
     - 55
     - 4,954
     - 14
     - 34
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``0c13f60f72f8``
   * - ``kd_fft_last_stages_sta_pnr``
     - 6,761
     - 8,196
     - 0
     - 3,510
     - 4,003
     - 54
     - 5,008
     - 14
     - 34
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``3f9a5e32d670``
   * - ``kd_chest_front_ap_pnr``
     - 12,735
     - 17,072
     - 2
     - 8,486
     - 5,843
     - 57
     - 5,898
     - 15
     - 42
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``13a0a2dd9370``
   * - ``kd_chest_front_sta_pnr``
     - 24,616
     - 28,489
     - 0
     - 12,666
     - 5,846
     - 56
     - 5,900
     - 15
     - 62
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``9f484bcdac8e``
   * - ``kd_chest_weights_ap_pnr``
     - 33,067
     - 39,088
     - 3
     - 20,364
     - 5,713
     - 55
     - 5,832
     - 14
     - 60
     - 0
     - 0
     - proven
     - met
     - 5
     - ``e38940543``
     - ``dc316a11971b``
   * - ``kd_chest_weights_sta_pnr``
     - 15,288
     - 19,147
     - 1
     - 9,136
     - 5,679
     - 57
     - 5,820
     - 15
     - 61
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``b7e9d5d9f7ed``
   * - ``kd_eq_combine_ap_pnr``
     - 5,277
     - 6,906
     - 0
     - 2,825
     - 5,666
     - 53
     - 5,817
     - 13
     - 23
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``3c429bcdfdcd``
   * - ``kd_eq_combine_sta_pnr``
     - 3,429
     - 4,532
     - 0
     - 1,861
     - 5,803
     - 41
     - 5,879
     - 16
     - 16
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``750a174884d2``
   * - ``kd_eq_buffer_ap_pnr``
     - 308
     - 2,236
     - 4
     - 4,374
     - 17,393
     - 105
     - 17,843
     - 40
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``375d4258b56e``
   * - ``kd_eq_buffer_sta_pnr``
     - 197
     - 1,438
     - 2
     - 2,314
     - 17,402
     - 86
     - 17,869
     - 33
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``a63192b6ac88``
   * - ``kd_eq_rotation_ap_pnr``
     - 3,877
     - 4,547
     - 0
     - 2,158
     - 13,992
     - 60
     - 16,311
     - 14
     - 36
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``02343592b4b2``
   * - ``kd_eq_rotation_sta_pnr``
     - 3,877
     - 4,547
     - 0
     - 2,158
     - 13,992
     - 60
     - 16,311
     - 14
     - 36
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``f335616d71ae``
   * - ``kd_eq_schedule_ap_pnr``
     - 1,384
     - 2,778
     - 0
     - 833
     - 5,434
     - 28
     - 5,704
     - 11
     - 32
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``96b6d5d91714``
   * - ``kd_eq_schedule_sta_pnr``
     - 1,208
     - 2,317
     - 0
     - 731
     - 5,462
     - 36
     - 5,718
     - 12
     - 26
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``1438af2fdb01``
   * - ``kd_eq_pilot_ap_pnr``
     - 28,032
     - 33,410
     - 0
     - 14,192
     - 5,683
     - 56
     - 5,825
     - 15
     - 54
     - 0
     - 0
     - proven
     - met
     - 5
     - ``e38940543``
     - ``641c3ea78b6d``
   * - ``kd_eq_pilot_sta_pnr``
     - 27,491
     - 32,642
     - 0
     - 13,902
     - 5,689
     - 56
     - 5,828
     - 14
     - 60
     - 0
     - 0
     - proven
     - met
     - 5
     - ``e38940543``
     - ``44f431894225``
   * - ``kd_eq_reorder_ap_pnr``
     - 20,733
     - 26,066
     - 0
     - 10,863
     - 5,821
     - 53
     - 5,885
     - 13
     - 38
     - 0
     - 0
     - proven
     - met
     - 4
     - ``e38940543``
     - ``21c000af95e7``
   * - ``kd_eq_reorder_sta_pnr``
     - 21,034
     - 26,242
     - 0
     - 10,963
     - 5,701
     - 54
     - 5,830
     - 13
     - 35
     - 0
     - 0
     - proven
     - met
     - 4
     - ``e38940543``
     - ``0a3cdc80f869``
   * - ``kd_eq_quality_ap_pnr``
     - 1,375
     - 1,821
     - 0
     - 780
     - 14,756
     - 40
     - 16,690
     - 15
     - 15
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``c6eb5171a1cb``
   * - ``kd_eq_quality_sta_pnr``
     - 1,375
     - 1,821
     - 0
     - 780
     - 14,756
     - 40
     - 16,690
     - 15
     - 15
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``68e4ae65ccbc``
   * - ``kd_demap_pnr``
     - 6,776
     - 8,141
     - 0
     - 3,499
     - 5,626
     - 49
     - 5,794
     - 15
     - 27
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``a16358c11220``
   * - ``kd_dint_ap_pnr``
     - 11,960
     - 14,949
     - 0
     - 6,322
     - 5,526
     - 72
     - 5,748
     - 22
     - 39
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``31d907bf071c``
   * - ``kd_dint_sta_pnr``
     - 7,784
     - 9,851
     - 0
     - 4,258
     - 5,556
     - 60
     - 5,761
     - 21
     - 31
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``efec946c079a``
   * - ``kd_vit_ap_pnr``
     - 32,384
     - 41,380
     - 24
     - 22,487
     - 5,128
     - 55
     - 5,557
     - 14
     - 45
     - 0
     - 0
     - proven
     - met
     - 6
     - ``e38940543``
     - ``e72951329ae4``
   * - ``kd_vit_sta_pnr``
     - 20,694
     - 28,705
     - 24
     - 17,855
     - 4,985
     - 65
     - 5,494
     - 19
     - 86
     - 0
     - 0
     - proven
     - met
     - 3
     - ``e38940543``
     - ``c8e08c070f10``
   * - ``kd_sig_ap_pnr``
     - 13,161
     - 16,546
     - 0
     - 6,172
     - 10,978
     - 59
     - 14,867
     - 16
     - 37
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``86b2b47ff6ea``
   * - ``kd_sig_sta_pnr``
     - 13,131
     - 16,008
     - 0
     - 6,179
     - 11,197
     - 60
     - 14,972
     - 16
     - 27
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``bad4a1e272bd``
   * - ``kd_mpdu_pnr``
     - 3,731
     - 7,490
     - 8
     - 13,445
     - 15,017
     - 65
     - 16,789
     - 12
     - 61
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``1020236fd915``
   * - ``kd_ldpc_handoff_ap_pnr``
     - 472
     - 1,292
     - 0
     - 361
     - 5,700
     - 31
     - 5,829
     - 10
     - 12
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``d46ab6a335b7``
   * - ``kd_ldpc_handoff_sta_pnr``
     - 472
     - 1,292
     - 0
     - 361
     - 5,700
     - 31
     - 5,829
     - 10
     - 12
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``a6c5cac90903``
   * - ``kd_ldpc_assemble_ap_pnr``
     - 17,385
     - 20,978
     - 0
     - 8,098
     - 2,307
     - 56
     - 4,193
     - 15
     - 42
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``b4559e14085f``
   * - ``kd_ldpc_assemble_sta_pnr``
     - 17,607
     - 21,543
     - 0
     - 8,097
     - 2,375
     - 58
     - 4,218
     - 16
     - 63
     - 0
     - 0
     - proven
     - met
     - 3
     - ``e38940543``
     - ``c2420c4f0029``
   * - ``kd_ldpc_output_ap_pnr``
     - 1,331
     - 1,981
     - 0
     - 751
     - 4,565
     - 38
     - 5,275
     - 13
     - 15
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``438cc214eb04``
   * - ``kd_ldpc_output_sta_pnr``
     - 1,318
     - 1,960
     - 0
     - 741
     - 4,155
     - 34
     - 5,080
     - 13
     - 18
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``2b196f1d22d9``
   * - ``kd_ldpc_decode_ap_pnr``
     - 4,218
     - 4,836
     - 0
     - 1,645
     - 5,702
     - 53
     - 5,829
     - 23
     - 27
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``a773dc8e6a92``
   * - ``kd_ldpc_decode_sta_pnr``
     - 8,172
     - 8,682
     - 0
     - 3,005
     - 5,731
     - 68
     - 5,843
     - 27
     - 28
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``9ffc503520fc``
   * - ``kd_ldpc_line_select_ap_pnr``
     - 2,951
     - 13,771
     - 0
     - 40,361
     - 5,116
     - 107
     - 5,529
     - 63
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``70167da3f3b9``
   * - ``kd_ldpc_line_select_sta_pnr``
     - 1,476
     - 7,539
     - 0
     - 20,451
     - 5,277
     - 92
     - 5,621
     - 56
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``ca308cee35c5``
   * - ``kd_ldpc_lines_bank0_group0_ap_pnr``
     - 9,403
     - 21,208
     - 0
     - 6,870
     - 5,039
     - 40
     - 5,502
     - 16
     - none
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``0a34578c164e``
   * - ``kd_ldpc_lines_bank0_group1_ap_pnr``
     - 9,402
     - 19,013
     - 0
     - 6,870
     - 5,125
     - 79
     - 5,541
     - 35
     - none
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``9e3a374f9c3f``
   * - ``kd_ldpc_lines_bank0_group2_ap_pnr``
     - 9,402
     - 19,012
     - 0
     - 6,870
     - 5,148
     - 82
     - 5,549
     - 37
     - none
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``3c78762d4707``
   * - ``kd_ldpc_lines_bank0_group3_ap_pnr``
     - 9,402
     - 21,587
     - 0
     - 6,869
     - 4,601
     - 45
     - 5,294
     - 16
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``3d5e5f79832e``
   * - ``kd_ldpc_lines_bank1_group0_ap_pnr``
     - 9,401
     - 19,274
     - 0
     - 6,870
     - 5,047
     - 75
     - 5,510
     - 28
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``f860bfdf6215``
   * - ``kd_ldpc_lines_bank1_group1_ap_pnr``
     - 9,401
     - 19,097
     - 0
     - 6,869
     - 5,079
     - 87
     - 5,508
     - 39
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``b1b6e1f0ab17``
   * - ``kd_ldpc_lines_bank1_group2_ap_pnr``
     - 9,401
     - 20,753
     - 0
     - 6,869
     - 4,903
     - 49
     - 5,440
     - 21
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``0296873a4ac6``
   * - ``kd_ldpc_lines_bank1_group3_ap_pnr``
     - 9,400
     - 19,139
     - 0
     - 6,869
     - 5,148
     - 75
     - 5,552
     - 34
     - none
     - 0
     - 0
     - proven
     - met
     - 1
     - ``e38940543``
     - ``7f805467a132``
   * - ``kd_ldpc_lines_bank0_group0_sta_pnr``
     - 17,277
     - 30,898
     - 0
     - 12,548
     - 4,883
     - 91
     - 5,436
     - 37
     - none
     - 0
     - 0
     - proven
     - met
     - 3
     - ``e38940543``
     - ``7d81b392c933``
   * - ``kd_ldpc_lines_bank0_group1_sta_pnr``
     - 17,277
     - 30,074
     - 0
     - 12,549
     - 4,902
     - 97
     - 5,422
     - 36
     - none
     - 0
     - 0
     - proven
     - met
     - 4
     - ``e38940543``
     - ``9adb3c8e255a``
   * - ``kd_ldpc_lines_bank1_group0_sta_pnr``
     - 17,271
     - 32,024
     - 0
     - 12,553
     - 4,802
     - 64
     - 5,400
     - 27
     - none
     - 0
     - 0
     - proven
     - met
     - 3
     - ``e38940543``
     - ``b17b599236b3``
   * - ``kd_ldpc_lines_bank1_group1_sta_pnr``
     - 17,277
     - 31,491
     - 0
     - 12,548
     - 4,764
     - 56
     - 5,371
     - 21
     - none
     - 0
     - 0
     - proven
     - met
     - 2
     - ``e38940543``
     - ``92f72b9fbff4``
   * - ``kd_ldpc_messages_ap_pnr``
     - 71
     - 77,229
     - 69
     - 91,706
     - 17,355
     - 171
     - 17,916
     - 50
     - none
     - 0
     - 0
     - proven
     - met
     - 4
     - ``e38940543``
     - ``209ae79acb69``
   * - ``kd_ldpc_messages_sta_pnr``
     - 71
     - 77,229
     - 69
     - 91,706
     - 17,355
     - 171
     - 17,916
     - 50
     - none
     - 0
     - 0
     - proven
     - met
     - 4
     - ``e38940543``
     - ``d6b49abd762a``
   * - ``kd_ldpc_read_ap_pnr``
     - 34,285
     - 57,184
     - 0
     - 15,335
     - 3,350
     - 65
     - 4,683
     - 21
     - none
     - 0
     - 0
     - proven
     - met
     - 6
     - ``e38940543``
     - ``e0c77b0a4650``
   * - ``kd_ldpc_read_sta_pnr``
     - 24,824
     - 45,111
     - 0
     - 11,578
     - 3,833
     - 22
     - 4,921
     - 4
     - none
     - 0
     - 0
     - proven
     - met
     - 4
     - ``e38940543``
     - ``1b524c0e3693``
   * - ``kd_ldpc_slot_ap_pnr``
     - 25,294
     - 46,566
     - 0
     - 43,494
     - 1,616
     - 160
     - 3,844
     - 89
     - none
     - 0
     - 0
     - proven
     - met
     - 6
     - ``e38940543``
     - ``7a9aed4a0526``
   * - ``kd_ldpc_slot_sta_pnr``
     - 25,294
     - 46,566
     - 0
     - 43,494
     - 1,616
     - 160
     - 3,844
     - 89
     - none
     - 0
     - 0
     - proven
     - met
     - 16
     - ``e38940543``
     - ``73b07f9fcbb5``
   * - ``kd_ldpc_write_ap_pnr``
     - 19,007
     - 118,255
     - 0
     - 37,300
     - 17,391
     - 70
     - 17,948
     - 10
     - none
     - 0
     - 0
     - proven
     - met
     - 5
     - ``e38940543``
     - ``9816e757c04d``
   * - ``kd_ldpc_write_sta_pnr``
     - 19,007
     - 118,255
     - 0
     - 37,300
     - 17,391
     - 70
     - 17,948
     - 10
     - none
     - 0
     - 0
     - proven
     - met
     - 6
     - ``e38940543``
     - ``738baa0ba6e1``

Every block met every check in these runs, so none was run a second time, and every equivalence
check gave its answer. The message store blocks took the settings of their passing attempt
(Hold at the message store below). ``make pnr-summary`` ended with ``pnr: 74 of 74 blocks met
every check``, and ``make pnr-status`` with ``pnr: 74 of 74 blocks laid out on the current
sources``, every line reading ``current`` at commit ``e38940543``.

Of the 74 blocks, 72 repeated the figures of their last earlier rows exactly. The two ``kd_ctl``
blocks came out 2 and 27 cells smaller after synthesis and 461 and 965 cells larger after
layout, and the station block's hold slack at ``BC`` fell from 15 to 5 ps. Their earlier rows
were laid out on commit ``c73d44cf8``, and the only change to their sources since then is the
reset value of the 2 MHz iteration cap in ``rtl/pkg/kd_pkg.sv``, lowered from 12 to 11.

Synthesis after release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran on commit ``5aa2f40``, whose RTL is that of the fixes after release 1.1 and of
the 1 MHz channel. Both builds meet timing at 32 MHz: the worst setup slack is 4,143 ps at a port
and 14,993 ps inside the access-point build, and 4,431 and 14,560 ps in the station build. The
access-point build has 562,214 cells, 81,394 register bits and 122 macros (97,221 um2, 16,310 of
it in macros), and the station build 433,063 cells, 78,912 register bits and 108 macros (75,841
um2, 12,136 in macros). The table compares each unit with the run of ``e389405`` above. The plan
gives the 1 MHz channel a budget of 15,000 cells in either build. The builds grew by 6,355 and
7,602 cells, and that growth also holds the fixes (about 1,100 cells of the MPDU start queue and
address filter, and the held configuration and pilot word of ``kd_ctl``). A move of a few hundred
cells in a unit whose logic did not change (``kd_fft``, whose checker alone changed) is the
redraw of gate order that a change of text elsewhere causes, as described above.

.. list-table:: Cells of each unit before and after (``make synth``, ``e389405`` and ``5aa2f40``)
   :header-rows: 1

   * - Unit
     - Access point, before
     - After
     - Change
     - Station, before
     - After
     - Change
   * - ``kd_ldpc``
     - 264,655
     - 263,579
     - -1,076
     - 195,675
     - 195,031
     - -644
   * - ``kd_eq``
     - 60,010
     - 60,497
     - +487
     - 56,157
     - 56,860
     - +703
   * - ``kd_fft``
     - 51,765
     - 51,151
     - -614
     - 35,123
     - 36,381
     - +1,258
   * - ``kd_chest``
     - 46,691
     - 50,415
     - +3,724
     - 39,913
     - 42,125
     - +2,212
   * - ``kd_vit``
     - 32,741
     - 32,738
     - -3
     - 21,095
     - 20,998
     - -97
   * - ``kd_sync``
     - 27,122
     - 27,026
     - -96
     - 17,592
     - 17,615
     - +23
   * - ``kd_det``
     - 20,905
     - 20,676
     - -229
     - 15,581
     - 15,807
     - +226
   * - ``kd_dint``
     - 11,961
     - 12,025
     - +64
     - 7,730
     - 7,741
     - +11
   * - ``kd_sig``
     - 10,174
     - 10,849
     - +675
     - 10,348
     - 10,857
     - +509
   * - ``kd_demap``
     - 8,384
     - 8,496
     - +112
     - 8,264
     - 8,427
     - +163
   * - ``kd_ctl``
     - 7,318
     - 8,894
     - +1,576
     - 7,429
     - 8,735
     - +1,306
   * - ``kd_agc``
     - 5,775
     - 6,140
     - +365
     - 3,087
     - 3,232
     - +145
   * - ``kd_mpdu``
     - 3,740
     - 4,830
     - +1,090
     - 3,738
     - 5,051
     - +1,313
   * - ``kd_ring``
     - 1,118
     - 1,139
     - +21
     - 609
     - 632
     - +23
   * - ``kd_rx_core`` and the top, own cells
     - 3,500
     - 3,759
     - +259
     - 3,120
     - 3,571
     - +451
   * - Whole build
     - 555,859
     - 562,214
     - +6,355
     - 425,461
     - 433,063
     - +7,602

Blocks after release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~

The fixes after release 1.1 changed the RTL of ``kd_agc`` (start rule, energy detect while
disabled), ``kd_ctl`` (held back-end configuration, pilot-table port) and ``kd_mpdu`` (start queue,
A-MPDU address filter). Their five blocks were laid out again by ``make pnr-<block>
PNR_CORES=4``, one at a time: the ``kd_agc`` and ``kd_mpdu`` blocks on commit ``aadf2ef`` and the
``kd_ctl`` blocks on ``86c248b``. The 1 MHz modes of the same units are part of these sources.
Each block was routed with no DRC error and no unrouted net, met setup and hold at ``WC`` and
``BC``, and was proven equivalent to its RTL.

The first ``kd_ctl`` run routed clean but made no equivalence check, because the reference
writer found a read past the end of the SIG layout table (the format index has two bits and the
table three formats). The table is now read and written through a loop over its formats, and the
second run passed.

.. list-table:: Blocks laid out after release 1.1 (``make pnr-<block>``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Standard cells after layout
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - Equivalence
   * - ``kd_agc_ap_pnr``
     - 5,738
     - 6,716
     - 5,874.2, 52.9
     - 5,915.1, 13.2
     - proven
   * - ``kd_agc_sta_pnr``
     - 3,114
     - 3,740
     - 5,871.4, 51.3
     - 5,913.7, 13.6
     - proven
   * - ``kd_ctl_ap_pnr``
     - 11,151
     - 18,559
     - 4,841.0, 63.9
     - 5,413.5, 18.8
     - proven
   * - ``kd_ctl_sta_pnr``
     - 11,175
     - 18,444
     - 4,794.2, 56.5
     - 5,401.7, 14.0
     - proven
   * - ``kd_mpdu_pnr``
     - 5,133
     - 9,334
     - 14,710.7, 68.6
     - 16,647.6, 6.1
     - proven

No other block was laid out again. Every block reads ``kd_pkg``, whose width, format and symbol
types grew for 1 MHz, and the blocks of ``kd_det``, ``kd_sync``, ``kd_chest``, ``kd_eq``,
``kd_demap``, ``kd_dint``, ``kd_vit``, ``kd_sig`` and ``kd_ldpc_handoff`` changed themselves for
1 MHz and the width check, so ``make pnr-status`` lists every other block as stale.

Synthesis and blocks after the receiver fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fixes of the empty data field, the traveling-pilot order, the smoothing at the 8 MHz rotation,
the gain loop's return to listen and noise floor, the FFT's stale marks, the SIG window and the
drain limit, and the live-chain reference of the combining weights changed the RTL of ``kd_sig``,
``kd_ctl``, ``kd_eq_reorder``, ``kd_chest_front``, ``kd_chest_ltf``, ``kd_chest_weights``,
``kd_agc``, ``kd_det`` and ``kd_fft_stage``. ``make synth`` ran on commit ``316a5d7``, which holds
them. Both builds meet timing at 32 MHz: the worst setup slack is 4,251 ps at a port and 14,729 ps
inside the access-point build, and 4,339 and 14,592 ps in the station build. The access-point
build has 564,809 cells, 81,686 register bits and 122 macros (97,679 um2, 16,310 of it in macros),
and the station build 433,687 cells, 78,995 register bits and 108 macros (75,944 um2, 12,136 in
macros). The table compares each unit with the run of ``5aa2f40`` above. The largest growth is
the live-chain rank of ``kd_chest_front`` in the access-point build, which measures the energy and
the difference energy of each chain's estimate. ``kd_chest`` of the station build, which has one
chain, did not grow.

.. list-table:: Cells of each unit before and after the fixes (``make synth``, ``5aa2f40`` and ``316a5d7``)
   :header-rows: 1

   * - Unit
     - Access point, before
     - After
     - Change
     - Station, before
     - After
     - Change
   * - ``kd_ldpc``
     - 263,579
     - 263,500
     - -79
     - 195,031
     - 195,157
     - +126
   * - ``kd_eq``
     - 60,497
     - 60,885
     - +388
     - 56,860
     - 57,360
     - +500
   * - ``kd_fft``
     - 51,151
     - 51,089
     - -62
     - 36,381
     - 36,496
     - +115
   * - ``kd_chest``
     - 50,415
     - 52,493
     - +2,078
     - 42,125
     - 41,965
     - -160
   * - ``kd_vit``
     - 32,738
     - 32,635
     - -103
     - 20,998
     - 20,935
     - -63
   * - ``kd_sync``
     - 27,026
     - 26,930
     - -96
     - 17,615
     - 17,649
     - +34
   * - ``kd_det``
     - 20,676
     - 20,701
     - +25
     - 15,807
     - 15,762
     - -45
   * - ``kd_dint``
     - 12,025
     - 11,872
     - -153
     - 7,741
     - 7,806
     - +65
   * - ``kd_sig``
     - 10,849
     - 10,985
     - +136
     - 10,857
     - 10,988
     - +131
   * - ``kd_demap``
     - 8,496
     - 8,484
     - -12
     - 8,427
     - 8,391
     - -36
   * - ``kd_ctl``
     - 8,894
     - 8,802
     - -92
     - 8,735
     - 8,651
     - -84
   * - ``kd_agc``
     - 6,140
     - 6,401
     - +261
     - 3,232
     - 3,403
     - +171
   * - ``kd_mpdu``
     - 4,830
     - 4,858
     - +28
     - 5,051
     - 4,843
     - -208
   * - ``kd_ring``
     - 1,139
     - 1,147
     - +8
     - 632
     - 635
     - +3
   * - Whole build
     - 562,214
     - 564,809
     - +2,595
     - 433,063
     - 433,687
     - +624

The 20 blocks whose sources the fixes changed were laid out again by ``make pnr-<block>
PNR_CORES=2``, on the commits named in the table, whose block sources are those of the final RTL
(``make pnr-status`` gives all 20 as current). Each block was routed with no DRC error and no
unrouted net, met setup and hold at ``WC`` and ``BC``, and was proven equivalent to its RTL.
``kd_sig`` first stopped before its equivalence check, because the reference writer found two
table reads that could pass the end of their table (the SIG layout indexed by the format code, and
the rate tables by the three-bit width). They are now read with constant indices or the two-bit
field, and the second run passed. The other 54 blocks were not laid out again and stay stale, as
the section above says.

``make gate-sim`` on the netlists of this synthesis passed all four tests from unknown state:
``ldpc_w4_repeat`` with 1,064 checks, ``mcs0_clean`` 1,001, ``sta_ldpc_w4_repeat`` 1,048 and
``sta_mcs0_clean`` 985, none failed.

.. list-table:: Blocks laid out after the receiver fixes (``make pnr-<block>``, ``make pnr-summary``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Standard cells after layout
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - Equivalence
     - Commit
   * - ``kd_agc_ap_pnr``
     - 6,236
     - 7,349
     - 5,879, 53
     - 5,917, 12
     - proven
     - ``d79698f``
   * - ``kd_agc_sta_pnr``
     - 3,357
     - 3,986
     - 5,751, 54
     - 5,859, 13
     - proven
     - ``e773dbc``
   * - ``kd_chest_front_ap_pnr``
     - 15,665
     - 20,568
     - 5,845, 58
     - 5,900, 15
     - proven
     - ``187392b``
   * - ``kd_chest_front_sta_pnr``
     - 24,651
     - 29,536
     - 5,846, 58
     - 5,900, 15
     - proven
     - ``187392b``
   * - ``kd_chest_weights_ap_pnr``
     - 35,702
     - 42,307
     - 5,713, 58
     - 5,833, 16
     - proven
     - ``187392b``
   * - ``kd_chest_weights_sta_pnr``
     - 16,985
     - 20,910
     - 5,869, 56
     - 5,909, 14
     - proven
     - ``187392b``
   * - ``kd_ctl_ap_pnr``
     - 11,220
     - 18,636
     - 4,736, 66
     - 5,367, 19
     - proven
     - ``474019a``
   * - ``kd_ctl_sta_pnr``
     - 11,248
     - 18,466
     - 4,752, 57
     - 5,376, 15
     - proven
     - ``474019a``
   * - ``kd_det_ap_pnr``
     - 18,737
     - 23,465
     - 5,384, 52
     - 5,686, 13
     - proven
     - ``245f0f0``
   * - ``kd_det_sta_pnr``
     - 14,374
     - 17,634
     - 5,496, 50
     - 5,739, 11
     - proven
     - ``245f0f0``
   * - ``kd_eq_reorder_ap_pnr``
     - 21,706
     - 26,901
     - 5,522, 53
     - 5,743, 13
     - proven
     - ``7cabbaf``
   * - ``kd_eq_reorder_sta_pnr``
     - 21,429
     - 26,491
     - 5,667, 53
     - 5,810, 13
     - proven
     - ``7cabbaf``
   * - ``kd_fft_first_stages_ap_pnr``
     - 7,791
     - 10,841
     - 14,223, 74
     - 16,448, 19
     - proven
     - ``d0f26fd``
   * - ``kd_fft_first_stages_sta_pnr``
     - 15,170
     - 17,653
     - 14,778, 40
     - 16,694, 10
     - proven
     - ``d0f26fd``
   * - ``kd_fft_last_stages_ap_pnr``
     - 13,528
     - 16,422
     - 3,959, 55
     - 4,980, 14
     - proven
     - ``0bae69b``
   * - ``kd_fft_last_stages_sta_pnr``
     - 6,714
     - 8,301
     - 3,900, 59
     - 4,960, 16
     - proven
     - ``0bae69b``
   * - ``kd_fft_middle_stages_ap_pnr``
     - 24,567
     - 32,539
     - 14,178, 59
     - 16,414, 16
     - proven
     - ``0bae69b``
   * - ``kd_fft_middle_stages_sta_pnr``
     - 12,330
     - 14,467
     - 14,529, 41
     - 16,579, 9
     - proven
     - ``0bae69b``
   * - ``kd_sig_ap_pnr``
     - 13,780
     - 16,888
     - 9,312, 60
     - 14,043, 16
     - proven
     - ``1e8e950``
   * - ``kd_sig_sta_pnr``
     - 13,800
     - 17,005
     - 9,605, 60
     - 14,183, 16
     - proven
     - ``8a93e03``


Synthesis and blocks after the tone fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next fixes gave the detector's rise check the gain of every sample (``kd_agc``, ``kd_det``),
dropped a detector search whose first rise belongs to a later signal (``kd_det``), gave every
PPDU its own drain count (``kd_ctl``), weighed the pilot fit against the strongest pilot of the
symbol and widened the equalizer's noise scale (``kd_eq``), and took the constant scale field out
of the equalizer's output (``kd_eq``, ``kd_demap``). ``make synth`` ran on commit ``7e64b07``,
which holds them. Both builds meet timing at 32 MHz: the worst setup slack is 3,885 ps at a port
(``pslverr``) and 14,252 ps inside the access-point build, and 4,699 and 14,966 ps in the station
build. The access-point build has 565,593 cells, 81,497 register bits and 122 macros (97,565 um2,
16,310 of it in macros), and the station build 432,865 cells, 78,748 register bits and 108 macros
(75,758 um2, 12,136 in macros). The table compares each unit with the run of ``316a5d7`` above.
``kd_det`` grew most, by its gain history (three runs of steps per chain with their index
ranges). ``kd_eq`` and ``kd_demap`` shrank, because the demapper lost its multiplier by the
scale and the equalizer's output queue its scale field.

.. list-table:: Cells of each unit before and after (``make synth``, ``316a5d7`` and ``7e64b07``)
   :header-rows: 1

   * - Unit
     - Access point, before
     - After
     - Change
     - Station, before
     - After
     - Change
   * - ``kd_ldpc``
     - 263,500
     - 264,250
     - +750
     - 195,157
     - 195,035
     - -122
   * - ``kd_eq``
     - 60,885
     - 59,287
     - -1,598
     - 57,360
     - 56,726
     - -634
   * - ``kd_fft``
     - 51,089
     - 51,431
     - +342
     - 36,496
     - 36,593
     - +97
   * - ``kd_chest``
     - 52,493
     - 52,351
     - -142
     - 41,965
     - 41,803
     - -162
   * - ``kd_vit``
     - 32,635
     - 32,741
     - +106
     - 20,935
     - 20,890
     - -45
   * - ``kd_sync``
     - 26,930
     - 26,992
     - +62
     - 17,649
     - 17,532
     - -117
   * - ``kd_det``
     - 20,701
     - 22,410
     - +1,709
     - 15,762
     - 16,672
     - +910
   * - ``kd_dint``
     - 11,872
     - 12,019
     - +147
     - 7,806
     - 7,750
     - -56
   * - ``kd_sig``
     - 10,985
     - 11,045
     - +60
     - 10,988
     - 10,784
     - -204
   * - ``kd_demap``
     - 8,484
     - 7,417
     - -1,067
     - 8,391
     - 7,481
     - -910
   * - ``kd_ctl``
     - 8,802
     - 9,111
     - +309
     - 8,651
     - 9,005
     - +354
   * - ``kd_agc``
     - 6,401
     - 6,693
     - +292
     - 3,403
     - 3,532
     - +129
   * - ``kd_mpdu``
     - 4,858
     - 4,859
     - +1
     - 4,843
     - 4,893
     - +50
   * - ``kd_ring``
     - 1,147
     - 1,147
     - +0
     - 635
     - 643
     - +8

Every one of the 74 layout blocks was then laid out on its final sources by ``make
pnr-<block> PNR_CORES=2 SYNTH_THREADS=2``, one or two blocks at a time beside other runs:
45 blocks whose RTL these fixes left unchanged (``kd_mpdu`` among them) on ``1d8abc8``, the
``kd_demap``, ``kd_agc`` and ``kd_ctl`` blocks and ten equalizer blocks on the commits of the
table, and the ``kd_det`` blocks on ``7e64b07``, again on the per-block gain rule (Detector
gain rule below) and again on the rule at the ADC floor (Detector at the ADC floor below, whose
rows the table shows). The 12 blocks of ``kd_sig``, ``kd_chest`` and
the FFT stages had been laid out on their present sources with the earlier fixes and were not
run again. ``make pnr-status`` on ``7e64b07`` reported all 74 blocks as laid out on
the current sources, and ``make pnr-summary`` reports every one as routed with no DRC error and
no unrouted net, with no negative setup or hold slack at ``WC`` and ``BC``, and proven equivalent
to its RTL. The first run of ``kd_eq_buffer_ap_pnr`` failed in the final report with 67 shorts,
because its core at the default size, sized by 248 cells against four register files, left the
macros to the macro placer. The second run, with the core of ``kd_mpdu_pnr``
(``CORE_UTILIZATION=22 CORE_ASPECT_RATIO=2``, now in ``syn/block_settings.mk``), placed them in the
edge columns and met every check. The run time is the wall time of the block's target, and it is
left out for the blocks of earlier runs. The worst WC setup slack is 1,616 ps (the port-to-port
paths of ``kd_ldpc_slot``) and the thinnest hold slack 4 ps at ``BC`` (``kd_ldpc_read_sta_pnr``).

.. list-table:: Layout of every block on its present sources (``make pnr-<block>``, ``make pnr-summary``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Run time (min)
     - Commit
   * - ``kd_ctl_ap_pnr``
     - 11,415
     - 18,749
     - 2
     - 8,303
     - 4,849
     - 56
     - 5,419
     - 13
     - 2
     - ``3d48a2b``
   * - ``kd_ctl_sta_pnr``
     - 11,447
     - 18,404
     - 2
     - 8,274
     - 4,819
     - 60
     - 5,409
     - 19
     - 2
     - ``3d48a2b``
   * - ``kd_agc_ap_pnr``
     - 6,462
     - 7,630
     - 0
     - 3,170
     - 5,874
     - 56
     - 5,915
     - 15
     - 1
     - ``a6fcfa4``
   * - ``kd_agc_sta_pnr``
     - 3,505
     - 4,184
     - 0
     - 1,813
     - 5,873
     - 47
     - 5,914
     - 9
     - 1
     - ``a6fcfa4``
   * - ``kd_ring_ap_pnr``
     - 1,703
     - 4,991
     - 6
     - 8,514
     - 5,488
     - 60
     - 5,735
     - 21
     - 1
     - ``1d8abc8``
   * - ``kd_ring_sta_pnr``
     - 918
     - 1,982
     - 2
     - 3,262
     - 5,609
     - 69
     - 5,784
     - 16
     - 1
     - ``1d8abc8``
   * - ``kd_det_ap_pnr``
     - 24,825
     - 31,007
     - 0
     - 12,729
     - 5,345
     - 49
     - 5,665
     - 10
     - 3
     - ``6ae65f8``
   * - ``kd_det_sta_pnr``
     - 16,972
     - 20,365
     - 0
     - 8,708
     - 5,451
     - 49
     - 5,715
     - 10
     - 2
     - ``6ae65f8``
   * - ``kd_sync_ap_pnr``
     - 24,555
     - 31,463
     - 0
     - 12,558
     - 5,432
     - 50
     - 5,707
     - 12
     - 3
     - ``1d8abc8``
   * - ``kd_sync_sta_pnr``
     - 16,896
     - 21,419
     - 0
     - 8,737
     - 5,546
     - 56
     - 5,754
     - 15
     - 2
     - ``1d8abc8``
   * - ``kd_fft_frame_ap_pnr``
     - 1,410
     - 2,311
     - 0
     - 823
     - 5,669
     - 33
     - 5,817
     - 10
     - 1
     - ``1d8abc8``
   * - ``kd_fft_frame_sta_pnr``
     - 1,026
     - 1,648
     - 0
     - 632
     - 5,659
     - 36
     - 5,813
     - 14
     - 1
     - ``1d8abc8``
   * - ``kd_fft_first_stages_ap_pnr``
     - 7,791
     - 10,841
     - 4
     - 7,625
     - 14,223
     - 74
     - 16,448
     - 19
     - -
     - ``d0f26fd``
   * - ``kd_fft_first_stages_sta_pnr``
     - 15,170
     - 17,653
     - 0
     - 7,997
     - 14,778
     - 40
     - 16,694
     - 10
     - -
     - ``d0f26fd``
   * - ``kd_fft_middle_stages_ap_pnr``
     - 24,567
     - 32,539
     - 0
     - 12,802
     - 14,178
     - 59
     - 16,414
     - 16
     - -
     - ``0bae69b``
   * - ``kd_fft_middle_stages_sta_pnr``
     - 12,330
     - 14,467
     - 0
     - 6,530
     - 14,529
     - 41
     - 16,579
     - 9
     - -
     - ``0bae69b``
   * - ``kd_fft_last_stages_ap_pnr``
     - 13,528
     - 16,422
     - 0
     - 6,870
     - 3,959
     - 55
     - 4,980
     - 14
     - -
     - ``0bae69b``
   * - ``kd_fft_last_stages_sta_pnr``
     - 6,714
     - 8,301
     - 0
     - 3,493
     - 3,900
     - 59
     - 4,960
     - 16
     - -
     - ``0bae69b``
   * - ``kd_chest_front_ap_pnr``
     - 15,665
     - 20,568
     - 2
     - 9,887
     - 5,845
     - 58
     - 5,900
     - 15
     - -
     - ``187392b``
   * - ``kd_chest_front_sta_pnr``
     - 24,651
     - 29,536
     - 0
     - 12,724
     - 5,846
     - 58
     - 5,900
     - 15
     - -
     - ``187392b``
   * - ``kd_chest_weights_ap_pnr``
     - 35,702
     - 42,307
     - 3
     - 21,616
     - 5,713
     - 58
     - 5,833
     - 16
     - -
     - ``187392b``
   * - ``kd_chest_weights_sta_pnr``
     - 16,985
     - 20,910
     - 1
     - 9,930
     - 5,869
     - 56
     - 5,909
     - 14
     - -
     - ``187392b``
   * - ``kd_eq_combine_ap_pnr``
     - 5,351
     - 6,981
     - 0
     - 2,839
     - 5,786
     - 52
     - 5,871
     - 17
     - 1
     - ``1d8abc8``
   * - ``kd_eq_combine_sta_pnr``
     - 3,436
     - 4,481
     - 0
     - 1,869
     - 5,788
     - 40
     - 5,872
     - 14
     - 1
     - ``1d8abc8``
   * - ``kd_eq_buffer_ap_pnr``
     - 248
     - 2,411
     - 4
     - 5,865
     - 17,939
     - 84
     - 18,094
     - 31
     - 1
     - ``173d307``
   * - ``kd_eq_buffer_sta_pnr``
     - 132
     - 1,377
     - 2
     - 2,288
     - 17,942
     - 106
     - 18,140
     - 31
     - 1
     - ``173d307``
   * - ``kd_eq_rotation_ap_pnr``
     - 3,875
     - 4,548
     - 0
     - 2,162
     - 13,928
     - 58
     - 16,293
     - 14
     - 1
     - ``1d8abc8``
   * - ``kd_eq_rotation_sta_pnr``
     - 3,875
     - 4,548
     - 0
     - 2,162
     - 13,928
     - 58
     - 16,293
     - 14
     - 2
     - ``1d8abc8``
   * - ``kd_eq_schedule_ap_pnr``
     - 1,955
     - 3,717
     - 0
     - 1,034
     - 5,433
     - 44
     - 5,704
     - 13
     - 1
     - ``173d307``
   * - ``kd_eq_schedule_sta_pnr``
     - 1,626
     - 2,999
     - 0
     - 903
     - 5,456
     - 43
     - 5,717
     - 12
     - 1
     - ``173d307``
   * - ``kd_eq_pilot_ap_pnr``
     - 29,070
     - 34,674
     - 0
     - 14,570
     - 5,674
     - 55
     - 5,819
     - 14
     - 6
     - ``173d307``
   * - ``kd_eq_pilot_sta_pnr``
     - 28,371
     - 33,705
     - 0
     - 14,262
     - 5,691
     - 55
     - 5,829
     - 14
     - 6
     - ``173d307``
   * - ``kd_eq_reorder_ap_pnr``
     - 20,244
     - 24,768
     - 0
     - 10,544
     - 5,634
     - 54
     - 5,798
     - 14
     - 3
     - ``173d307``
   * - ``kd_eq_reorder_sta_pnr``
     - 19,942
     - 24,623
     - 0
     - 10,420
     - 5,611
     - 54
     - 5,791
     - 13
     - 3
     - ``173d307``
   * - ``kd_eq_quality_ap_pnr``
     - 1,428
     - 1,892
     - 0
     - 802
     - 14,674
     - 38
     - 16,642
     - 16
     - 1
     - ``173d307``
   * - ``kd_eq_quality_sta_pnr``
     - 1,428
     - 1,892
     - 0
     - 802
     - 14,674
     - 38
     - 16,642
     - 16
     - 1
     - ``173d307``
   * - ``kd_demap_pnr``
     - 6,520
     - 7,983
     - 0
     - 3,350
     - 5,648
     - 58
     - 5,809
     - 22
     - 1
     - ``173d307``
   * - ``kd_dint_ap_pnr``
     - 11,974
     - 15,046
     - 0
     - 6,334
     - 5,533
     - 62
     - 5,751
     - 18
     - 1
     - ``1d8abc8``
   * - ``kd_dint_sta_pnr``
     - 7,799
     - 9,954
     - 0
     - 4,263
     - 5,595
     - 58
     - 5,780
     - 15
     - 1
     - ``1d8abc8``
   * - ``kd_vit_ap_pnr``
     - 32,369
     - 42,266
     - 24
     - 22,482
     - 5,030
     - 85
     - 5,513
     - 29
     - 2
     - ``1d8abc8``
   * - ``kd_vit_sta_pnr``
     - 20,600
     - 27,803
     - 24
     - 17,833
     - 5,166
     - 71
     - 5,582
     - 19
     - 1
     - ``1d8abc8``
   * - ``kd_sig_ap_pnr``
     - 13,780
     - 16,888
     - 0
     - 6,400
     - 9,312
     - 60
     - 14,043
     - 16
     - -
     - ``1e8e950``
   * - ``kd_sig_sta_pnr``
     - 13,800
     - 17,005
     - 0
     - 6,401
     - 9,605
     - 60
     - 14,183
     - 16
     - -
     - ``8a93e03``
   * - ``kd_mpdu_pnr``
     - 5,133
     - 9,334
     - 8
     - 14,361
     - 14,711
     - 69
     - 16,648
     - 6
     - -
     - ``1d8abc8``
   * - ``kd_ldpc_handoff_ap_pnr``
     - 475
     - 1,223
     - 0
     - 363
     - 5,739
     - 28
     - 5,847
     - 11
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_handoff_sta_pnr``
     - 475
     - 1,223
     - 0
     - 363
     - 5,739
     - 28
     - 5,847
     - 11
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_assemble_ap_pnr``
     - 17,385
     - 20,978
     - 0
     - 8,098
     - 2,307
     - 56
     - 4,193
     - 15
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_assemble_sta_pnr``
     - 17,607
     - 21,543
     - 0
     - 8,097
     - 2,375
     - 58
     - 4,218
     - 16
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_output_ap_pnr``
     - 1,331
     - 1,981
     - 0
     - 751
     - 4,565
     - 38
     - 5,275
     - 13
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_output_sta_pnr``
     - 1,318
     - 1,960
     - 0
     - 741
     - 4,155
     - 34
     - 5,080
     - 13
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_decode_ap_pnr``
     - 4,218
     - 4,836
     - 0
     - 1,645
     - 5,702
     - 53
     - 5,829
     - 23
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_decode_sta_pnr``
     - 8,172
     - 8,682
     - 0
     - 3,005
     - 5,731
     - 68
     - 5,843
     - 27
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_line_select_ap_pnr``
     - 2,951
     - 13,771
     - 0
     - 40,361
     - 5,116
     - 107
     - 5,529
     - 63
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_line_select_sta_pnr``
     - 1,476
     - 7,539
     - 0
     - 20,451
     - 5,277
     - 92
     - 5,621
     - 56
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank0_group0_ap_pnr``
     - 9,403
     - 21,208
     - 0
     - 6,870
     - 5,039
     - 40
     - 5,502
     - 16
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank0_group1_ap_pnr``
     - 9,402
     - 19,013
     - 0
     - 6,870
     - 5,125
     - 79
     - 5,541
     - 35
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank0_group2_ap_pnr``
     - 9,402
     - 19,012
     - 0
     - 6,870
     - 5,148
     - 82
     - 5,549
     - 37
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank0_group3_ap_pnr``
     - 9,402
     - 21,587
     - 0
     - 6,869
     - 4,601
     - 45
     - 5,294
     - 16
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank1_group0_ap_pnr``
     - 9,401
     - 19,274
     - 0
     - 6,870
     - 5,047
     - 75
     - 5,510
     - 28
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank1_group1_ap_pnr``
     - 9,401
     - 19,097
     - 0
     - 6,869
     - 5,079
     - 87
     - 5,508
     - 39
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank1_group2_ap_pnr``
     - 9,401
     - 20,753
     - 0
     - 6,869
     - 4,903
     - 49
     - 5,440
     - 21
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank1_group3_ap_pnr``
     - 9,400
     - 19,139
     - 0
     - 6,869
     - 5,148
     - 75
     - 5,552
     - 34
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank0_group0_sta_pnr``
     - 17,277
     - 30,898
     - 0
     - 12,548
     - 4,883
     - 91
     - 5,436
     - 37
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank0_group1_sta_pnr``
     - 17,277
     - 30,074
     - 0
     - 12,549
     - 4,902
     - 97
     - 5,422
     - 36
     - 1
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank1_group0_sta_pnr``
     - 17,271
     - 32,024
     - 0
     - 12,553
     - 4,802
     - 64
     - 5,400
     - 27
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_lines_bank1_group1_sta_pnr``
     - 17,277
     - 31,491
     - 0
     - 12,548
     - 4,764
     - 56
     - 5,371
     - 21
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_messages_ap_pnr``
     - 71
     - 77,229
     - 69
     - 91,706
     - 17,355
     - 171
     - 17,916
     - 50
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_messages_sta_pnr``
     - 71
     - 77,229
     - 69
     - 91,706
     - 17,355
     - 171
     - 17,916
     - 50
     - 2
     - ``1d8abc8``
   * - ``kd_ldpc_read_ap_pnr``
     - 34,285
     - 57,184
     - 0
     - 15,335
     - 3,350
     - 65
     - 4,683
     - 21
     - 3
     - ``1d8abc8``
   * - ``kd_ldpc_read_sta_pnr``
     - 24,824
     - 45,111
     - 0
     - 11,578
     - 3,833
     - 22
     - 4,921
     - 4
     - 3
     - ``1d8abc8``
   * - ``kd_ldpc_slot_ap_pnr``
     - 25,294
     - 46,566
     - 0
     - 43,494
     - 1,616
     - 160
     - 3,844
     - 89
     - 5
     - ``1d8abc8``
   * - ``kd_ldpc_slot_sta_pnr``
     - 25,294
     - 46,566
     - 0
     - 43,494
     - 1,616
     - 160
     - 3,844
     - 89
     - 5
     - ``1d8abc8``
   * - ``kd_ldpc_write_ap_pnr``
     - 19,007
     - 118,255
     - 0
     - 37,300
     - 17,391
     - 70
     - 17,948
     - 10
     - 3
     - ``1d8abc8``
   * - ``kd_ldpc_write_sta_pnr``
     - 19,007
     - 118,255
     - 0
     - 37,300
     - 17,391
     - 70
     - 17,948
     - 10
     - 3
     - ``1d8abc8``


Detector gain rule
~~~~~~~~~~~~~~~~~~

The detector's rise check then took the gain change of each block's own samples and the early
power of each chain (``doc/det.rst``, Gain steps), which changed only ``kd_det``. ``make synth``
ran on commit ``8f68595``. Both builds meet timing at 32 MHz: the worst setup slack is 4,009 ps at
a port (``pslverr``) and 14,781 ps inside the access-point build, and 4,608 and 14,775 ps in the
station build. The access-point build has 570,192 cells, 82,628 register bits and 122 macros
(98,251 um2, 16,310 of it in macros), and the station build 434,027 cells, 79,063 register bits
and 108 macros (75,943 um2, 12,136 in macros). ``kd_det`` grew by its records per block and
chain, by a second chain's block powers and by the log-domain sum of the chains. The other units
moved by less than 1,400 cells with unchanged RTL, which is the spread of synthesis runs.

.. list-table:: Cells of each unit before and after (``make synth``, ``7e64b07`` and ``8f68595``)
   :header-rows: 1

   * - Unit
     - Access point, before
     - After
     - Change
     - Station, before
     - After
     - Change
   * - ``kd_ldpc``
     - 264,250
     - 262,949
     - -1,301
     - 195,035
     - 195,294
     - +259
   * - ``kd_eq``
     - 59,287
     - 59,595
     - +308
     - 56,726
     - 56,233
     - -493
   * - ``kd_fft``
     - 51,431
     - 52,378
     - +947
     - 36,593
     - 36,627
     - +34
   * - ``kd_chest``
     - 52,351
     - 52,727
     - +376
     - 41,803
     - 41,847
     - +44
   * - ``kd_vit``
     - 32,741
     - 32,713
     - -28
     - 20,890
     - 20,896
     - +6
   * - ``kd_sync``
     - 26,992
     - 27,018
     - +26
     - 17,532
     - 17,617
     - +85
   * - ``kd_det``
     - 22,410
     - 26,796
     - +4,386
     - 16,672
     - 17,860
     - +1,188
   * - ``kd_dint``
     - 12,019
     - 12,002
     - -17
     - 7,750
     - 7,721
     - -29
   * - ``kd_sig``
     - 11,045
     - 11,004
     - -41
     - 10,784
     - 10,911
     - +127
   * - ``kd_demap``
     - 7,417
     - 7,424
     - +7
     - 7,481
     - 7,395
     - -86
   * - ``kd_ctl``
     - 9,111
     - 9,087
     - -24
     - 9,005
     - 9,005
     - +0
   * - ``kd_agc``
     - 6,693
     - 6,661
     - -32
     - 3,532
     - 3,506
     - -26
   * - ``kd_mpdu``
     - 4,859
     - 4,835
     - -24
     - 4,893
     - 4,926
     - +33
   * - ``kd_ring``
     - 1,147
     - 1,140
     - -7
     - 643
     - 641
     - -2

``make pnr-kd_det_ap_pnr`` and ``make pnr-kd_det_sta_pnr`` laid the two detector blocks out again,
on ``ca6a3b4`` and ``6e06a68``, whose ``rtl/det`` is the final one. Both met every check (routed,
no DRC error, no unrouted net, no negative setup or hold slack at ``WC`` and ``BC``, proven
equivalent), with the figures of the table above. No ECO or metal change was used, and no other
block's sources changed, so the other 72 rows stand. ``make gate-sim`` ran its four tests on the
netlists of ``8f68595``, and each passed with the same counts as before (1,064, 1,001, 1,048 and
985 passed).


Detector at the ADC floor
~~~~~~~~~~~~~~~~~~~~~~~~~

The detector's rise check then took the ADC's rounding into account across a gain step, and its
correlation test a least window power (``doc/det.rst``, Peak qualification and Gain steps), which
changed only ``kd_det``. ``make synth`` ran on commit ``d963c83``. Both builds meet timing at
32 MHz: the worst setup slack is 3,946 ps at a port (``pslverr``) and 14,803 ps inside the
access-point build, and 4,409 and 15,025 ps in the station build. The access-point build has
572,809 cells and 82,625 register bits, and the station build 433,615 cells and 79,061 register
bits, with the macros as before. ``kd_det`` has 27,071 cells in the access point (26,796 before,
+275) and 17,989 in the station (17,860, +129). The other units moved by less than 2,000 cells
with unchanged RTL, which is the spread of synthesis runs.

``make pnr-kd_det_ap_pnr`` and ``make pnr-kd_det_sta_pnr`` laid the two detector blocks out on
``6ae65f8``, whose ``rtl/det`` is the final one. Both met every check (routed, no DRC error, no
unrouted net, no negative setup or hold slack at ``WC`` and ``BC``, proven equivalent), with the
figures of the layout table above: 24,825 cells after synthesis in the access point (24,546
before) and 16,972 in the station (16,614). No ECO or metal change was used, and no other
block's sources changed, so the other 72 rows stand. ``make gate-sim`` ran its four tests on the
netlists of ``d963c83``, and each passed with the same counts as before.

Blocks after release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~

The blocks of ``kd_ldpc`` and those of the units that changed after release 1.0 were laid out by
``make pnr-<block> PNR_CORES=2``, two blocks at a time. The ``kd_ldpc_lines`` blocks and the
``kd_ldpc_slot`` and ``kd_ldpc_write`` blocks were left out, because their RTL was being
changed to cut the unit's cells, and were laid out later (Blocks of the decoder core below). The table is the summary of ``make pnr-summary`` over these
runs. Each block's commit is the one its run started on, and ``make pnr-status`` reported every
one of them as laid out on the current sources at commit ``df8b34b``. Every block but the two of
``kd_ldpc_messages`` met every check. Those two stopped after clock tree synthesis, so they have
no figures here, and met every check at a later attempt on commit ``e389405`` (Hold at the
message store below).

.. list-table:: Layout blocks after release 1.0 (``make pnr-<block>``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Reset paths, worst (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - Commit
     - Sources
   * - ``kd_ldpc_assemble_ap_pnr``
     - 17,385
     - 20,978
     - 0
     - 8,098
     - 2,307
     - 56
     - 4,193
     - 15
     - 42
     - 0
     - 0
     - proven
     - ``8b7885ea7``
     - ``86bc7328a2c0``
   * - ``kd_ldpc_assemble_sta_pnr``
     - 17,607
     - 21,543
     - 0
     - 8,097
     - 2,375
     - 58
     - 4,218
     - 16
     - 63
     - 0
     - 0
     - proven
     - ``8b7885ea7``
     - ``dfc2506bf482``
   * - ``kd_ldpc_handoff_ap_pnr``
     - 472
     - 1,292
     - 0
     - 361
     - 5,700
     - 31
     - 5,829
     - 10
     - 12
     - 0
     - 0
     - proven
     - ``c6bb2a6ef``
     - ``e084c28e7e9b``
   * - ``kd_ldpc_handoff_sta_pnr``
     - 472
     - 1,292
     - 0
     - 361
     - 5,700
     - 31
     - 5,829
     - 10
     - 12
     - 0
     - 0
     - proven
     - ``c6bb2a6ef``
     - ``3003c6cacaa0``
   * - ``kd_ldpc_output_ap_pnr``
     - 1,331
     - 1,981
     - 0
     - 751
     - 4,565
     - 38
     - 5,275
     - 13
     - 15
     - 0
     - 0
     - proven
     - ``f6e2f9ffa``
     - ``50d6d50a1a40``
   * - ``kd_ldpc_output_sta_pnr``
     - 1,318
     - 1,960
     - 0
     - 741
     - 4,155
     - 34
     - 5,080
     - 13
     - 18
     - 0
     - 0
     - proven
     - ``f6e2f9ffa``
     - ``1b93626e6a5d``
   * - ``kd_ldpc_decode_ap_pnr``
     - 4,218
     - 4,836
     - 0
     - 1,645
     - 5,702
     - 53
     - 5,829
     - 23
     - 27
     - 0
     - 0
     - proven
     - ``f6e2f9ffa``
     - ``34955a78a36b``
   * - ``kd_ldpc_decode_sta_pnr``
     - 8,172
     - 8,682
     - 0
     - 3,005
     - 5,731
     - 68
     - 5,843
     - 27
     - 28
     - 0
     - 0
     - proven
     - ``f6e2f9ffa``
     - ``247c1ec6ce1e``
   * - ``kd_ldpc_line_select_ap_pnr``
     - 2,951
     - 13,771
     - 0
     - 40,361
     - 5,116
     - 107
     - 5,529
     - 63
     - none
     - 0
     - 0
     - proven
     - ``f021aacc9``
     - ``fcbe3bfba073``
   * - ``kd_ldpc_line_select_sta_pnr``
     - 1,476
     - 7,539
     - 0
     - 20,451
     - 5,277
     - 92
     - 5,621
     - 56
     - none
     - 0
     - 0
     - proven
     - ``f021aacc9``
     - ``0eb49c041a43``
   * - ``kd_ldpc_read_ap_pnr``
     - 34,285
     - 57,184
     - 0
     - 15,335
     - 3,350
     - 65
     - 4,683
     - 21
     - none
     - 0
     - 0
     - proven
     - ``c73d44cf8``
     - ``99ffd0cc796d``
   * - ``kd_ldpc_read_sta_pnr``
     - 24,824
     - 45,111
     - 0
     - 11,578
     - 3,833
     - 22
     - 4,921
     - 4
     - none
     - 0
     - 0
     - proven
     - ``c73d44cf8``
     - ``a32bb427e2cf``
   * - ``kd_ldpc_messages_ap_pnr``
     - 71
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - ``f021aacc9``
     - ``d98f1373df19``
   * - ``kd_ldpc_messages_sta_pnr``
     - 71
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - ``f021aacc9``
     - ``bc1d97a7f50f``
   * - ``kd_ctl_ap_pnr``
     - 9,820
     - 15,686
     - 6
     - 6,395
     - 4,799
     - 59
     - 5,411
     - 16
     - 36
     - 0
     - 0
     - proven
     - ``c73d44cf8``
     - ``2b60765b5788``
   * - ``kd_ctl_sta_pnr``
     - 9,741
     - 15,365
     - 6
     - 6,349
     - 4,743
     - 67
     - 5,375
     - 15
     - 57
     - 0
     - 0
     - proven
     - ``c73d44cf8``
     - ``aa171c5f41fd``
   * - ``kd_demap_pnr``
     - 6,776
     - 8,141
     - 0
     - 3,499
     - 5,626
     - 49
     - 5,794
     - 15
     - 27
     - 0
     - 0
     - proven
     - ``c73d44cf8``
     - ``b3de3c8126e2``
   * - ``kd_mpdu_pnr``
     - 3,731
     - 7,490
     - 8
     - 13,445
     - 15,017
     - 65
     - 16,789
     - 12
     - 61
     - 0
     - 0
     - proven
     - ``df8b34bc2``
     - ``b9adf75c200a``
   * - ``kd_vit_ap_pnr``
     - 32,384
     - 41,380
     - 24
     - 22,487
     - 5,128
     - 55
     - 5,557
     - 14
     - 45
     - 0
     - 0
     - proven
     - ``df8b34bc2``
     - ``31c4a94b651a``
   * - ``kd_vit_sta_pnr``
     - 20,694
     - 28,705
     - 24
     - 17,855
     - 4,985
     - 65
     - 5,494
     - 19
     - 86
     - 0
     - 0
     - proven
     - ``df8b34bc2``
     - ``3c7c1e28a86c``
   * - ``kd_eq_pilot_ap_pnr``
     - 28,032
     - 33,410
     - 0
     - 14,192
     - 5,683
     - 56
     - 5,825
     - 15
     - 54
     - 0
     - 0
     - proven
     - ``df8b34bc2``
     - ``dc42813ad2b9``
   * - ``kd_eq_pilot_sta_pnr``
     - 27,491
     - 32,642
     - 0
     - 13,902
     - 5,689
     - 56
     - 5,828
     - 14
     - 60
     - 0
     - 0
     - proven
     - ``df8b34bc2``
     - ``83a5ee80bfed``

The blocks of ``kd_ldpc_read`` and ``kd_ldpc_line_select`` hold no register with a reset, so
their reset column is ``none``. Three kinds of findings had to be removed from the RTL before
the equivalence check would start on the LDPC blocks. The place table of the assembly and the
output was read at a 5-bit column past its 24 entries, and the decoder's pending lines at a
3-bit or 4-bit line past their 6 or 12 bits, which gave ``x Index``. Both are now read through
rows padded with zeros to a power of two. The range counts of the assembly, a function of the
context ports, were first called from a continuous assignment, which gave ``timing``, and are now
counted in a process.

Two kinds of block had more pins than the die's edge holds at 30% utilization, and stopped at pin
placement. Their second attempts took other pin and floorplan settings:

.. list-table:: Second attempts at pin placement (``make pnr-<block>``)
   :header-rows: 1

   * - Block
     - Pins
     - Positions at the first attempt
     - Settings of the second attempt
   * - ``kd_ldpc_line_select_ap_pnr``
     - 11,105
     - 1,600
     - ``PNR_FLOW_ARGS="CORE_UTILIZATION=1 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'"``
   * - ``kd_ldpc_line_select_sta_pnr``
     - 5,921
     - 1,160
     - as the access point block
   * - ``kd_ldpc_read_ap_pnr``
     - 5,827
     - 5,096
     - ``PNR_FLOW_ARGS="PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'"``
   * - ``kd_ldpc_read_sta_pnr``
     - 4,497
     - 4,420
     - as the access point block

The second settings put a pin on every track instead of every second one, and the line select,
which has 2,951 or 1,476 cells and no register, is placed at 1% utilization so that its edge is
long enough. Its die is therefore mostly empty, and its figures say more about the pins than
about the logic.

The output buffer of ``kd_mpdu`` is now built from eight ``fakeregfile_128x64``, which did not fit
in the two edge columns of a square core at 30% utilization (four macros of 33.6 um and three
gaps need 146 um, and the core was 95 um high). The macro placer placed them, and the router left
1,349 faults, most of them spacing faults and shorts to the supply on M4 at the macros' pins, so
that parasitic extraction stopped. The second attempt,
``make pnr-kd_mpdu_pnr PNR_FLOW_ARGS="CORE_UTILIZATION=22 CORE_ASPECT_RATIO=2"``, gave a core
tall enough for the edge columns and routed clean. It is the row of the table.

Second runs of the changed units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The eight blocks of ``kd_ctl``, ``kd_demap``, ``kd_mpdu``, ``kd_vit`` and ``kd_eq_pilot`` were laid
out a second time by ``make pnr-<block> PNR_CORES=2``, two at a time, on commit ``0378c152d``.
Their sources have the same hashes as the rows above, and ``make pnr-summary`` over the second
runs gave the same figure in every column, so the layout of these blocks repeats. The first
attempt at ``kd_mpdu_pnr`` again left 1,349 router faults at the register-file pins, and the
second attempt with the taller core above routed clean.

The run times are wall-clock times on a machine shared with other jobs. Synthesis and layout run
from the start of the target to the end of the flow, and the equivalence check follows. The
time of ``kd_mpdu_pnr`` is that of its second attempt; its first attempt stopped after 4:35.

.. list-table:: Run times of the second runs (``make pnr-<block> PNR_CORES=2``)
   :header-rows: 1

   * - Block
     - Synthesis and layout (min:s)
     - Equivalence (min:s)
     - Total (min:s)
   * - ``kd_eq_pilot_ap_pnr``
     - 5:01
     - 6:51
     - 11:52
   * - ``kd_eq_pilot_sta_pnr``
     - 5:13
     - 8:42
     - 13:55
   * - ``kd_vit_ap_pnr``
     - 5:30
     - 0:57
     - 6:27
   * - ``kd_vit_sta_pnr``
     - 4:44
     - 0:32
     - 5:16
   * - ``kd_mpdu_pnr``
     - 1:32
     - 0:08
     - 1:40
   * - ``kd_demap_pnr``
     - 2:39
     - 0:46
     - 3:25
   * - ``kd_ctl_ap_pnr``
     - 2:09
     - 0:11
     - 2:20
   * - ``kd_ctl_sta_pnr``
     - 2:11
     - 0:12
     - 2:23

Hold at the message store
^^^^^^^^^^^^^^^^^^^^^^^^^

``kd_ldpc_messages`` holds 71 cells and the 69 ``fakeregfile_32x46`` of the check message store,
whose pins are driven straight from the block's ports. At the first attempt, with the settings of
``syn/config.mk``, the clock reached the macros' clock pins 274 ps after the port, through four
levels of buffers, and with the 50 ps hold time of the macro and the 20 ps hold uncertainty a
write data pin needed its data 344 ps after the edge. The ports deliver it at 20 ps plus a
buffer, so 3,436 pins missed hold by up to 282 ps at ``WC``. The flow's repair stopped at its
limit of 2,890 buffers, and the repair of ``syn/hold_repair.tcl`` stopped with an error at its own
limit after 17,332 more, with the worst pin still 266 ps short, which ends the flow.

The violation comes from timing the block alone, with its inputs from an ideal clock at the port.
In the core these pins are driven from registers of the decoder, whose clock is delayed by a
tree of its own, and no run times that path across the blocks. A register on each of the RAM's
3,169 input bits would remove the violation, but it would write each row a cycle later and add
as many flip-flops. The block was instead made to meet hold alone with hold buffers, through the
hook ``syn/hold_repair_rounds.tcl`` (Blocks of the decoder core below), and the later attempts
changed only the layout settings.

.. list-table:: Attempts at the message store blocks (``make pnr-<block> PNR_CORES=2``)
   :header-rows: 1

   * - Attempt
     - Commit
     - Settings besides ``syn/config.mk``
     - Result
   * - First, both blocks
     - ``f021aacc9``
     - none
     - stopped after clock tree synthesis with hold missed by 266 ps
   * - Second, station block
     - not recorded
     - the hook
     - hold met after clock tree synthesis, global routing stopped on congestion at the left die
       edge
   * - Second for the access point block, third for the station block
     - ``e389405``
     - 8% utilization, pins on every track, the hook
     - hold met after clock tree synthesis, global routing stopped on congestion at the left die
       edge
   * - Third for the access point block, fourth for the station block
     - ``e389405``
     - as the attempt before, and an aspect ratio of 7
     - met every check

In the second attempt the flow's repair added 2,884 buffers and the hook 17,332 and 22,808 in
two calls, which left 13 ps of hold slack. The core of 23,453 um2 was then 51% full, and the 69
register files had been left to the macro placer, because they do not fit in the two edge
columns of ``syn/macro_place.tcl``. Up to 149% of the tracks that detailed routing can fill were
asked for at the left edge of the die, where 1,333 nets had to cross an edge with 1,019 tracks.

The next attempt took the core of the slot and write blocks, 8% utilization and pins on every
track, which gave a square die 300.8 um on a side (90,490 um2). A column of 35 register files
is about 724 um tall, so they still went to the macro placer, which set 13 of them in two
columns against the left die edge. The clock reached the macros 452 to 480 ps after the port and
hold was missed by up to 486 ps. The flow's repair added 3,616 buffers and the hook 21,706 and
40,628 in two calls, which left 4 ps of hold slack. Global routing then stopped on congestion
next to those 13 register files, with up to 207% of the fillable tracks asked for and 3,066 nets
to cross an edge with 2,000 tracks. Both blocks stopped there after less than 3 minutes.

The last attempt kept those settings and set the core's height to 7 times its width::

   make pnr-kd_ldpc_messages_sta_pnr PNR_CORES=2 \
      PNR_FLOW_ARGS="CORE_UTILIZATION=8 CORE_ASPECT_RATIO=7 \
      PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks' \
      POST_CTS_TCL=$(pwd)/syn/hold_repair_rounds.tcl"

The die is 116.2 um wide and 789.3 um tall, so ``syn/macro_place.tcl`` stacks the register files
in its two edge columns, 35 on the left and 34 on the right, with their pins toward the core.
The data nets of each register file then cross its column over its own 21 um of height. The
clock reached the macros 343 to 356 ps after the port, and hold was missed by up to 369 ps. The
flow's repair added 4,080 buffers, the hook 24,495 and 27,342 in two calls, which left 20 ps of
hold slack, and the repair after global routing 963 more. Of the 77,229 cells after layout,
56,880 are therefore hold buffers. Global routing filled at most 89% of the tracks, and detailed routing
ended without a violation. The access point block was run with the same settings, and the two
blocks gave the same netlists and figures. The table is the summary of ``make pnr-summary`` over
these runs, with the run time of each from the start of synthesis to the end of the equivalence
check. ``make pnr-status`` reported both blocks as laid out on the current sources at commit
``e389405``.

.. list-table:: Layout of the message store blocks (``make pnr-<block>``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Reset paths, worst (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - Run time (min)
     - Commit
     - Sources
   * - ``kd_ldpc_messages_ap_pnr``
     - 71
     - 77,229
     - 69
     - 91,706
     - 17,355
     - 171
     - 17,916
     - 50
     - none
     - 0
     - 0
     - proven
     - 2
     - ``e38940543``
     - ``209ae79acb69``
   * - ``kd_ldpc_messages_sta_pnr``
     - 71
     - 77,229
     - 69
     - 91,706
     - 17,355
     - 171
     - 17,916
     - 50
     - none
     - 0
     - 0
     - proven
     - 2
     - ``e38940543``
     - ``d6b49abd762a``

The runs gave these settings in ``PNR_FLOW_ARGS``. They are now kept, with those of every other
block that needs its own, in ``syn/block_settings.mk``, which ``make pnr`` applies. That file is
not part of a block's source hash, so the hash does not cover them. The hold buffers stand in
for the clock delay of the decoder registers that drive the store in the core, so a layout of the whole core would not need most of them.

Blocks of the decoder core
^^^^^^^^^^^^^^^^^^^^^^^^^^

The write stage, the decoder slots and the bank lines of ``kd_ldpc`` were laid out on the
clock-gated bank lines (Clock-gated bank lines above) by ``make pnr-<block> PNR_CORES=2``, up to
three blocks at a time on a shared machine. The table is the summary of ``make pnr-summary``
over these runs, with the run time of each from the start of synthesis to the end of the
equivalence check. The two ``lines_bank0_group0`` blocks are the runs of Clock-gated bank lines
above, which have no run time here. ``make pnr-status`` reported every
block of the table as laid out on the current sources at commit ``d98f4ec``.

.. list-table:: Layout of the decoder core blocks (``make pnr-<block>``)
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells after layout
     - Macros
     - Die area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Reset paths, worst (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - Run time (min)
     - Commit
     - Sources
   * - ``kd_ldpc_write_ap_pnr``
     - 19,007
     - 118,255
     - 0
     - 37,300
     - 17,391
     - 70
     - 17,948
     - 10
     - none
     - 0
     - 0
     - proven
     - 12
     - ``d98f4ecea``
     - ``bc8f928a9dc5``
   * - ``kd_ldpc_write_sta_pnr``
     - 19,007
     - 118,255
     - 0
     - 37,300
     - 17,391
     - 70
     - 17,948
     - 10
     - none
     - 0
     - 0
     - proven
     - 12
     - ``d98f4ecea``
     - ``b4bc16276f9d``
   * - ``kd_ldpc_slot_ap_pnr``
     - 25,294
     - 46,566
     - 0
     - 43,494
     - 1,616
     - 160
     - 3,844
     - 89
     - none
     - 0
     - 0
     - proven
     - 17
     - ``8d469b261``
     - ``034a3c908590``
   * - ``kd_ldpc_slot_sta_pnr``
     - 25,294
     - 46,566
     - 0
     - 43,494
     - 1,616
     - 160
     - 3,844
     - 89
     - none
     - 0
     - 0
     - proven
     - 24
     - ``8d469b261``
     - ``3dcd2f360042``
   * - ``kd_ldpc_lines_bank0_group0_ap_pnr``
     - 9,403
     - 21,208
     - 0
     - 6,870
     - 5,039
     - 40
     - 5,502
     - 16
     - none
     - 0
     - 0
     - proven
     - -
     - ``c6bb2a6ef+``
     - ``e078d98742d2``
   * - ``kd_ldpc_lines_bank0_group1_ap_pnr``
     - 9,402
     - 19,013
     - 0
     - 6,870
     - 5,125
     - 79
     - 5,541
     - 35
     - none
     - 0
     - 0
     - proven
     - 8
     - ``8d469b261``
     - ``c59a75cf9279``
   * - ``kd_ldpc_lines_bank0_group2_ap_pnr``
     - 9,402
     - 19,012
     - 0
     - 6,870
     - 5,148
     - 82
     - 5,549
     - 37
     - none
     - 0
     - 0
     - proven
     - 4
     - ``d98f4ecea``
     - ``981c7b90b5f7``
   * - ``kd_ldpc_lines_bank0_group3_ap_pnr``
     - 9,402
     - 21,587
     - 0
     - 6,869
     - 4,601
     - 45
     - 5,294
     - 16
     - none
     - 0
     - 0
     - proven
     - 5
     - ``d98f4ecea``
     - ``ab166f2d910e``
   * - ``kd_ldpc_lines_bank1_group0_ap_pnr``
     - 9,401
     - 19,274
     - 0
     - 6,870
     - 5,047
     - 75
     - 5,510
     - 28
     - none
     - 0
     - 0
     - proven
     - 6
     - ``d98f4ecea``
     - ``2562f6f25167``
   * - ``kd_ldpc_lines_bank1_group1_ap_pnr``
     - 9,401
     - 19,097
     - 0
     - 6,869
     - 5,079
     - 87
     - 5,508
     - 39
     - none
     - 0
     - 0
     - proven
     - 3
     - ``d98f4ecea``
     - ``402cc43c0ff5``
   * - ``kd_ldpc_lines_bank1_group2_ap_pnr``
     - 9,401
     - 20,753
     - 0
     - 6,869
     - 4,903
     - 49
     - 5,440
     - 21
     - none
     - 0
     - 0
     - proven
     - 2
     - ``d98f4ecea``
     - ``53a2c792993a``
   * - ``kd_ldpc_lines_bank1_group3_ap_pnr``
     - 9,400
     - 19,139
     - 0
     - 6,869
     - 5,148
     - 75
     - 5,552
     - 34
     - none
     - 0
     - 0
     - proven
     - 2
     - ``d98f4ecea``
     - ``ec347234f5b4``
   * - ``kd_ldpc_lines_bank0_group0_sta_pnr``
     - 17,277
     - 30,898
     - 0
     - 12,548
     - 4,883
     - 91
     - 5,436
     - 37
     - none
     - 0
     - 0
     - proven
     - -
     - ``c6bb2a6ef+``
     - ``9a040419de8e``
   * - ``kd_ldpc_lines_bank0_group1_sta_pnr``
     - 17,277
     - 30,074
     - 0
     - 12,549
     - 4,902
     - 97
     - 5,422
     - 36
     - none
     - 0
     - 0
     - proven
     - 8
     - ``d98f4ecea``
     - ``f352d8c683ab``
   * - ``kd_ldpc_lines_bank1_group0_sta_pnr``
     - 17,271
     - 32,024
     - 0
     - 12,553
     - 4,802
     - 64
     - 5,400
     - 27
     - none
     - 0
     - 0
     - proven
     - 7
     - ``d98f4ecea``
     - ``8af1b2ee29be``
   * - ``kd_ldpc_lines_bank1_group1_sta_pnr``
     - 17,277
     - 31,491
     - 0
     - 12,548
     - 4,764
     - 56
     - 5,371
     - 21
     - none
     - 0
     - 0
     - proven
     - 3
     - ``d98f4ecea``
     - ``9e0bf3e01384``

None of these blocks holds a register with a reset, so their reset column is ``none``. The
bank lines blocks of a build differ only in their parameters. They gave 19,012 to 21,587 cells
after layout in the access point build and 30,074 to 32,024 in the station build.

The slot blocks have 13,409 pins and the write blocks 12,640, against 4,504 and 4,172 pin
positions at 30% utilization. The first attempts at ``kd_ldpc_slot_ap_pnr`` and both write
blocks therefore stopped at pin placement. The next attempts took the pin settings of the row
read and a core at 8% utilization, about 190 to 210 um on a side::

   make pnr-kd_ldpc_slot_ap_pnr PNR_CORES=2 \
      PNR_FLOW_ARGS="CORE_UTILIZATION=8 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'"

The station slot block has the same ports and was started with these settings, without a
first attempt. The slot holds no register, so its paths run from port to port, and the larger
die still left 1,616 ps of setup slack at ``WC`` in the access point block.

The write stage is 6,318 flip-flops whose data inputs come from the block's ports through
nothing but the load multiplexer. In the larger core the clock tree reached them 316 to 322 ps after the clock port, so every
register missed hold by up to 296 ps at ``WC``. The flow's repair stopped at its limit of 7,212
buffers and the repair of ``syn/hold_repair.tcl`` stopped at its own after 43,291 more, with the
worst register still 292 ps short, which ends the flow. The third attempt added the hook
``syn/hold_repair_rounds.tcl``, which runs the same repair again while hold is missed, each call
with a limit of its own::

   make pnr-kd_ldpc_write_ap_pnr PNR_CORES=2 \
      PNR_FLOW_ARGS="CORE_UTILIZATION=8 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks' \
      POST_CTS_TCL=$(pwd)/syn/hold_repair_rounds.tcl"

In both write blocks a second call added 29,781 buffers and left 14 ps of hold slack after
clock tree synthesis, and the routed block has 118,255 cells, of which about 99,000 are hold
buffers. These buffers stand in for the delay of the registers that drive the write stage in
the core, whose clock comes through the same tree, so a layout of the whole core would not need
most of them. The hook is named in ``PNR_FLOW_ARGS`` and not in ``syn/config.mk``, so the source
hash of a block does not cover it.

The first equivalence check of ``kd_ldpc_lines_bank0_group1_ap_pnr`` gave no answer after one
second, because the check found too little free disk for its certificate while other runs
filled the disk. The same check was run again by hand on the same netlist, with the script and
inputs of the target (``tools/equiv.sh``), and proved the block. Its run time includes that
second check.

The access point and station blocks of the write stage, and those of the slots, have the same
parameters and gave the same netlists, before and after layout, and the same figures.

The hook also met hold in both ``kd_ldpc_messages`` blocks, whose attempts are described in
Hold at the message store above.

Router faults at the register-file pins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the macro placer's own placement, ``kd_chest_ap_pnr`` and ``kd_eq_ap_pnr`` ended with router
DRC errors on M4 at the pin edge of a ``fakeregfile_128x64``, where the macro placer had set
that edge 2 to 3 um from the next macro. Two attempts each with placement settings failed. The
macro placement of ``syn/macro_place.tcl`` then removed the faults, and it is now part of
``syn/config.mk`` for every block.

.. list-table:: Attempts at the pin-edge faults (``make pnr-<block>``)
   :header-rows: 1

   * - Block, attempt
     - Settings
     - Die area (um2)
     - Router DRC errors
     - Final report and equivalence
   * - ``kd_chest_ap_pnr``, first
     - 30% utilization, 0.55 density, macro placer
     - 28,262
     - 365
     - written; no equivalence check
   * - ``kd_chest_ap_pnr``, second
     - 22% utilization, 0.45 density, macro placer
     - 38,365
     - 480
     - stopped: parasitic extraction refused the shorts left on 86 nets; routed netlist proven
       equivalent by hand
   * - ``kd_eq_ap_pnr``, first
     - as ``syn/config.mk`` of that time, macro placer
     - 33,607
     - 143
     - stopped: parasitic extraction refused the shorts left on 36 nets
   * - ``kd_eq_ap_pnr``, second
     - 6 um macro halo, macro placer
     - 33,607
     - 438
     - written; routed netlist proven equivalent by hand
   * - ``kd_chest_ap_pnr``, third
     - macros in two edge columns, pins toward the core, no pin edge offset
     - 28,324
     - 0
     - written; proven equivalent
   * - ``kd_fft_first_stages_ap_pnr``, first
     - as the third attempt above
     - 7,624
     - 265
     - stopped: parasitic extraction refused the shorts left on 67 nets
   * - ``kd_fft_first_stages_ap_pnr``, second
     - edge columns with the pin edge offsets of ``syn/macro_place.tcl``
     - 7,624
     - 0
     - written; proven equivalent
   * - ``kd_chest_ap_pnr``, fourth
     - as ``syn/config.mk``
     - 28,324
     - 0
     - written; proven equivalent
   * - ``kd_eq_ap_pnr``, third
     - as ``syn/config.mk``
     - 33,586
     - 0
     - written; proven equivalent

The first four attempts were made on earlier RTL. The remaining 265 faults of the first FFT
attempt were ``Corner Spacing`` on M4 between the wires at the pins and the macro's own supply
pins, all at the pin edges of the right-hand column, whose pin edge lay on an M5 track. The
script now sets the pin edge of each column at a fixed offset to the M3 and M5 tracks, at the
offsets of the columns that routed clean. The third and fourth attempts on
``kd_chest_ap_pnr`` placed the macros at the same spots and gave the same figures. The last two
rows are the whole-unit rows of the table above.

Hold at the macro ports
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Attempts at the hold of ``kd_eq_buffer_sta_pnr`` (``make pnr-kd_eq_buffer_sta_pnr``)
   :header-rows: 1

   * - Attempt
     - Settings
     - WC hold (ps)
     - BC hold (ps)
     - Result
   * - First
     - ``syn/config.mk`` without the hold repair hook
     - -97.6
     - -76.7
     - missed on hold, from ``write_re[0]`` to a ``wdata_in`` pin of a ``fakeregfile_128x64``
   * - Second
     - ``PNR_FLOW_ARGS="POST_CTS_TCL=.../syn/hold_repair.tcl"``
     - 86.1
     - 32.7
     - every check met, proven equivalent

The hook then went into ``syn/config.mk``, and every block was laid out again with it. The
table of layout blocks above holds those runs.

Equivalence of the full builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference of each full build, written as the equivalence check writes it (``KD_RAM_MACROS``
defined), has ``x Const`` findings and names in use, and no finding of a kind that the check
refuses: both references passed the list above and went on to the proof. The reads past an end that gave the
station build ``x MemRead`` and both builds ``x Index`` were removed from the RTL: the short
flip-flop form of ``kd_ram_1r1w``, the twiddle index of the last FFT pair, and three reads and
shifts in ``kd_dint``.

``x Const`` remains in both builds. The reference writer draws it for a register that
exclusive branches load and that otherwise holds, because it writes the default of the branch
multiplexer as x, which the hold keeps from the register. A ``case`` with two items that assign
a register and an empty ``default`` is enough. The detector, synchronizer,
channel estimation, equalizer, deinterleaver and Viterbi decoder have it, and the controller
had it until its register and table writes were changed. The check leaves every x of the
reference free, so the netlist must agree with every value of such an x, and the check runs with
these findings (``tools/README.rst``). Neither full build was checked for equivalence as a
whole. Each routed block was checked against its RTL instead.

Gate-level runs
~~~~~~~~~~~~~~~

The table below was measured on the netlists that ``make synth`` wrote at commit ``f6e2f9f``
(Synthesis above), which hold ``kd_ldpc``. The four runs took 6 to 17 minutes each, two at a
time, on a shared machine. The last byte and ``rx_end`` of each PPDU of the two LDPC tests came
the same number of cycles after its last sample as in the RTL run of the same test (300 and
303, then 309 and 310 cycles in ``ldpc_w4_repeat``, and 327 and 330, then 334 and 335 in
``sta_ldpc_w4_repeat``).

.. list-table:: Gate-level runs (``make gate-sim``, ``f6e2f9f``)
   :header-rows: 1

   * - Build
     - Test
     - Checks passed
     - Checks failed
     - Macro assertions
     - Result
   * - Access point
     - ``ldpc_w4_repeat``
     - 860
     - 0
     - none fired
     - pass
   * - Access point
     - ``mcs0_clean``
     - 809
     - 0
     - none fired
     - pass
   * - Station
     - ``sta_ldpc_w4_repeat``
     - 844
     - 0
     - none fired
     - pass
   * - Station
     - ``sta_mcs0_clean``
     - 793
     - 0
     - none fired
     - pass

``make gate-sim`` was run again on the netlists of the synthesis at ``2647c1d``, which hold
the gated bank lines and the assembly's early seal count together. All four tests passed with
the same counts: ``ldpc_w4_repeat`` 860 checks, ``mcs0_clean`` 809, ``sta_ldpc_w4_repeat`` 844
and ``sta_mcs0_clean`` 793, none failed and no macro assertion fired.

.. list-table:: Gate-level runs with the gated bank lines (``594666d``)
   :header-rows: 1

   * - Build
     - Test
     - Checks passed
     - Checks failed
     - Result
   * - Access point
     - ``mcs0_clean`` (``make gate-sim-ap``)
     - 809
     - 0
     - pass
   * - Access point
     - ``ldpc_w8_ampdu``
     - 1,109
     - 0
     - pass
   * - Station
     - ``sta_mcs0_clean`` (``make gate-sim-sta``)
     - 793
     - 0
     - pass
   * - Station
     - ``sta_ldpc_w4_ampdu``
     - 1,093
     - 0
     - pass

Two causes of earlier failures were removed. The macro models checked their enables on the
first clock edge, before the testbench drives ``rst_n``, when every register of the netlist is
still unknown; they now check from the first edge at which an enable is known (Memories above).
The read enable of the pilot table (``kd_ctl_tables``) takes the table width from the
equalizer, which decodes it from ``fit_size_log2``. That register had no reset and was first
loaded by the first symbol, so the enable was unknown between ``rx_start`` and the SIG field.
It is now reset.

``make gate-sim`` was run on the netlists of the release synthesis at ``e389405`` (Synthesis
above). The log, capture and capture plan of every test are the same, byte for byte, as those
of the run at ``2647c1d``, and ``dv/tb/pcap_check.py`` passed on every capture. The RTL runs of
the two LDPC tests by ``dv/run_tests.py`` passed with the same check counts and gave the last
byte and ``rx_end`` of every PPDU at the same cycles as the netlists. Their logs stamp the note
of a checked MPDU one cycle later than the gate-level logs, because the two simulators run the
stream sink and the scoreboard of one clock edge in opposite order. The four runs took 2.8 to 11.7 minutes each, one at a time, on a
shared machine.

.. list-table:: Gate-level runs of release 1.1 (``make gate-sim``, ``e389405``)
   :header-rows: 1

   * - Build
     - Test
     - Checks passed
     - Checks failed
     - Macro assertions
     - Last byte and ``rx_end`` after the last sample (cycles)
     - Result
   * - Access point
     - ``ldpc_w4_repeat``
     - 860
     - 0
     - none fired
     - 300 and 303, then 309 and 310
     - pass
   * - Access point
     - ``mcs0_clean``
     - 809
     - 0
     - none fired
     - 142 and 142
     - pass
   * - Station
     - ``sta_ldpc_w4_repeat``
     - 844
     - 0
     - none fired
     - 327 and 330, then 334 and 335
     - pass
   * - Station
     - ``sta_mcs0_clean``
     - 793
     - 0
     - none fired
     - 141 and 141
     - pass

After release 1.1, ``make gate-sim`` ran the same four tests on the netlists of ``make synth`` at
commit ``10f889b``, and each passed with no failed check (1,064, 1,001, 1,048 and 985 passed).
It ran them again on the netlists of ``make synth`` at ``7e64b07`` (Synthesis and blocks after
the tone fixes), at ``8f68595`` (Detector gain rule) and at ``d963c83`` (Detector at the ADC
floor), and each passed with the same counts. No 1 MHz test ran on a netlist.
