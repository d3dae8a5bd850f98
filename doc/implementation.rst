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
Each model asserts that its enables are known, that its address and write enable are known
during an access, and that its address is in range. A macro of a real memory compiler must be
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
   * - Viterbi survivors (``kd_vit``), per bank of four (access point) or eight (station)
     - 24 x 256, 6 ``fakeregfile_32x46``
     - 24 x 128, flip-flops
   * - Output buffer (``kd_mpdu``)
     - 1024 x 51, 4 ``fakeram_256x64``
     - 1024 x 51, 4 ``fakeram_256x64``

Note that the Viterbi survivor banks of the station build are 3,072 bits each, so all eight stay
as flip-flops. They hold about 25,000 of the build's registers, which is why the station build
has more registers than the access point build.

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

Synthesis
---------

To synthesize both builds, run::

   make synth

Each build is read from its file list (``rtl/kd_rx_ap.f``, ``rtl/kd_rx_sta.f``) with
``KD_RAM_MACROS`` defined, constrained by ``syn/kd_rx.sdc`` and mapped to the slow corner of
the ASAP7 RVT cells and the macros. The netlist, the reports and the inner stages that guide an
equivalence check are written to ``build/synth/ap`` and ``build/synth/sta`` and are never
committed. The target prints the cell count, register count, macros, area and worst setup
slack of each build. It fails if a report that it reads is missing, empty or not understood, or
if the worst setup slack is negative.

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
     - false path
     - the reset is unbuffered before placement

Note that the false path on ``rst_n`` holds at every stage, so the reset network is never timed.

Layout
------

To place and route one block, run::

   make pnr PNR_BLOCK=kd_ring_pnr

``kd_ring_pnr`` (the default) is the only block so far. The target synthesizes the block as
above, runs OpenROAD-flow-scripts on the netlist with ``syn/config.mk`` in
``build/pnr/<block>``, checks the result with ``syn/pnr_summary.py``, and proves the routed
netlist equivalent to the RTL. It fails on an unrouted net, a router DRC error, negative setup
or hold slack at either corner, or an equivalence check that does not end in a proof.

A layout block is a small module in ``syn/`` that puts one unit behind flat ports, because the
units connect through SystemVerilog interfaces and a layout top needs plain ports.
``syn/kd_ring_pnr.sv`` holds the station build's sample ring (one chain, 128 words). A further
block needs its own module and file list beside it.

``syn/config.mk`` takes the two corners ``WC`` (slow) and ``BC`` (fast). The macros have one
Liberty view, which is used at both. Macros get a 2 um halo. The core is placed at 30%
utilization and 55% placement density.

Results
-------

The synthesis figures were measured on the finished design. The layout figures come from
the sample ring alone.

.. list-table:: Synthesis of the full builds (``make synth``)
   :header-rows: 1

   * - Figure
     - Access point
     - Station
   * - Cells
     - 265,091
     - 298,634
   * - Registers
     - 37,078
     - 60,401
   * - Macros
     - 53
     - 15
   * - Area (um2), macros included
     - 47,851 (10,857 in macros)
     - 47,525 (4,705 in macros)
   * - Worst setup slack (ps), ideal clock
     - 4,594
     - 4,836

.. list-table:: Layout of ``kd_ring_pnr`` (``make pnr``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 918
   * - Standard cells after layout, taps and buffers included, fill excluded
     - 1,955
   * - Macros
     - 2 ``fakeram7_128x64``
   * - Die area (um2)
     - 3,262
   * - Unrouted nets
     - 0 of 1,610
   * - Router DRC errors
     - 0
   * - Worst setup slack (ps), both corners
     - 5,624
   * - Worst hold slack (ps), both corners
     - 14
   * - Routed netlist against RTL
     - equivalent, with the macros compared at their pins
   * - Run time on four cores
     - under 3 minutes

In both builds the 20 worst endpoints are outputs of the APB port, reached from ``paddr``
within the same cycle, so the slack of internal paths is not among the reported figures.

The equivalence proof leaves registers free and takes the RTL to power up in whatever state
serves, so it says nothing about reset values.

The RAM testbench passed all 26 cases in Verilator and in the four-state simulator. Neither
full build was laid out, no netlist was simulated, and the full builds were not checked for
equivalence.
