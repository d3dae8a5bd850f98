FFT
===

``kd_fft`` transforms each window from ``kd_sync`` into tones for ``kd_chest``
and ``kd_eq``. It is a radix-2^2 single-path delay feedback (SDF) pipeline that
handles 32, 64, 128 and 256 points. The access-point build has one datapath per
chain, and the chains share the control, the twiddle table and the scaling.
Every window carries its own size, block exponent and symbol tag, and the
tones leave with the same size, exponent and tag.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Station build
     - Access-point build
     - Meaning
   * - ``CHAINS``
     - 1
     - 2
     - Datapaths, one per receive chain
   * - ``FFT_LOG2_MAX``
     - 7
     - 8
     - Largest size, 7 or 8

A window smaller than ``2^FFT_LOG2_MAX`` runs through the same pipeline, with the leading
stages passed through. A 32-point window (1 MHz, ``size_log2`` 5) starts at the stage with the
delay of 16, which works as a lone radix-2 stage as the stage with the delay of 64 does for 128
points. The multipliers of the stages passed through keep their register and multiply by 1,
so the latency is the same at every size.

Operation
---------

A window is a burst of ``2^size_log2`` consecutive ``valid`` cycles, ``first``
on the first sample and ``last`` on the last. The unit has no backpressure, so
it accepts one sample per cycle. The next window may start in the cycle after
the previous window's ``last``, or at any later cycle.

After the last sample of a window the unit keeps the pipeline running, one
slot per cycle, with dummy samples until the tones of that window have left.
If the next window starts during this flush, its samples take the place of
the dummy samples. With ``enable`` high throughout, the tones of a window
leave in ``2^size_log2`` consecutive cycles.

.. list-table:: Latency, in cycles with ``enable`` high
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Window ``last``
     - Tone ``first`` of that window
     - 5
   * - Window ``last``
     - Tone ``last`` of that window
     - ``2^size_log2 + 4``

The FFT testbench checks the second figure on every window that runs with
``enable`` high (``make test``, unit ``fft``).

Tones leave in bit-reversed order. Output number ``m`` (counted from 0) of a
window carries ``bin`` = bit-reverse of ``m`` over ``size_log2`` bits, and
``bin`` is the natural DFT index.

Arithmetic
----------

Each tone is

    tone = DFT(x >> exponent) / 2^ceil(size_log2 / 2)

rounded to the nearest integer (half up) and saturated to 16 bits. Here ``x``
is the 14-bit window sample and ``>>`` is an arithmetic right shift, which
rounds towards minus infinity. The divisor is 8 for 32 and 64 points and 16 for
128 and 256 points.

Inside, the datapath keeps 6 fraction bits below the input LSB and enough
integer bits that no stage overflows for any 14-bit input (25 bits in the
access-point build, 24 in the station build). The fixed scaling is spread
over the second butterfly of each radix-2^2 pair (and the lone radix-2 stage
of a 32-point or 128-point window), each of which halves with rounding. The twiddle
factors are 18-bit with 1.0 = 2^16, and each product is rounded back to the
datapath format. Only the final 16-bit tone can saturate.

The block exponent is a right shift chosen by ``kd_sync``. With a large
narrowband input and too small an exponent, some tones saturate, and the
saturated tones take the limits +32767 and -32768. A 32-point window saturates
only when the parts of a tone sit near full scale together, because a tone of
amplitude 8,191 gives at most 32 x 8,191 / 8 = 32,764.

Control
-------

``enable`` low freezes every register. A tone held in the output register is
presented again (``valid`` high) in the next cycle with ``enable`` high, so
each tone is seen exactly once in an enabled cycle. A window sample offered
while ``enable`` is low is lost, and the checker flags it.

``flush`` drops every window in flight and the window being received. The
unit reports ``idle`` in the next cycle. Samples of a broken window that
follow the flush are ignored until the next ``first``. A reset does the same,
and ``valid`` on the tone port is low during reset.

``idle`` is high when no window is being received and no tone of an accepted
window is still to leave.

The size of a window must equal that of the windows still in flight. The
size changes only between PPDUs, so this always holds in the receiver, and the
checker asserts it.

Implementation notes
--------------------

The delay lines hold 128, 64, 32, 16, 8, 4, 2 and 1 words in the
access-point build. Each word holds all chains, so the chains share one
delay line per stage. Lines over 4,096 bits (the two largest in the
access-point build) use ``kd_ram_1r1w``, and the others are flip-flops. Each
delay-line word also carries two marks, valid and first, that travel with the
data. Control counters at every stage restart on the first mark, which is
what lets a window start at any cycle after the previous one.

A stage that the size of the window passes through writes empty marks into
its line. A 32-point window drains in fewer slots than the line of the stage
with the delay of 64 holds, so a 128-point window that turns that stage on
later would otherwise read the marks of the small windows as items of its own.

After a reset or a flush the marks read from a delay line count only once
the line has been written through, because the RAMs are not reset.

The butterfly stages have no output register. Registers follow the input
shift, each twiddle multiplier and the output rounding, so the two stages of
a radix-2^2 pair and their multiplier take one cycle. This keeps the drain
after a window's last sample to ``2^size_log2 + 4`` cycles, which the
receiver's latency budget needs at 8 MHz.

``kd_fft`` itself holds no logic. It connects four modules, each of which is laid out as a
block of its own (``doc/implementation.rst``):

.. list-table:: Modules of the FFT
   :header-rows: 1

   * - Instance
     - Module
     - Contents
     - Delay lines, access point (station)
   * - ``u_frame``
     - ``kd_fft_frame``
     - Window intake and input shift, descriptor FIFO, slot count, output order, rounding and
       output register
     - none
   * - ``u_first_stages``
     - ``kd_fft_stages``
     - Stages down to the delay of 64 and the multiplier after them
     - 128, 64 (64)
   * - ``u_middle_stages``
     - ``kd_fft_stages``
     - Stages with the delays of 32 and 16 and the multiplier after them
     - 32, 16
   * - ``u_last_stages``
     - ``kd_fft_stages``
     - Stages with the delays of 8 to 1 and their multiplier
     - 8, 4, 2, 1

The data path is cut at the registers of the multipliers that follow the delays of 64 and of
16. Two kinds of path still cross a cut within a cycle, as they did inside the one module: the
butterflies of the last pair of stages feed the rounding in ``u_frame``, and ``advance`` and
``clear``, which ``u_frame`` decodes from ``enable`` and ``flush``, reach the registers of every
range. ``kd_fft_stages``
takes its range as ``FIRST_STAGE`` and ``LAST_STAGE``, counted from the stage with the longest
delay. The cut changes no cycle and no bit of the result.

The twiddle table ``rtl/fft/kd_fft_twiddle_rom.sv`` is generated by
``python3 rtl/fft/gen_twiddle_rom.py`` and committed with its generator. It holds the 256th
roots of unity, and the smaller sizes index it with their exponent shifted up, so the 32-point
mode needed no new table.

Testbench
---------

``dv/unit/fft`` holds the testbench. ``gen.py`` writes 120 windows with fixed
seeds, and the testbench drives them into two FFTs at once: the access-point
configuration (two chains, up to 256 points) and the station configuration
(one chain, up to 128 points), which is offered only the windows of its sizes.
Both have the checker bound. ``check.py`` compares the tones of each with
NumPy. The reference is the formula above in floating point before rounding, so
the rounding to 16 bits counts as noise. The SQNR target is 60 dB for every
size and case.

The windows cover Gaussian inputs at -12, -18 and -24 dB below the 14-bit full
scale, full-scale single tones (on and off a bin), full-scale uniform random
inputs, a tone with no shift that saturates, back-to-back windows, a window
that starts while the previous one still drains, ``enable`` low while tones
leave, and a flush and a reset both in mid-window and while tones leave, each
followed by a window in the first cycle after it. The 32-point windows come
after the others, so the windows of the other sizes are the same as before
they were added, and the first of them waits until the 256-point windows have
drained. The growth cases come last: a flush and a run of 32-point windows
followed by 128-point windows, the same followed by 256-point windows, and a
run of 64-point windows followed by 256-point windows (case ``grow``, at
-12 dB). The testbench itself checks the order of the bins, ``first`` and
``last``, the echoed size, exponent and tag, the tone count of every window
and the drain latency above. Each case uses the smallest block exponent that
keeps its tones out of saturation.

.. list-table:: SQNR in dB of the access-point configuration, ``make test`` (unit ``fft``)
   :header-rows: 1

   * - Case
     - 32 points
     - 64 points
     - 128 points
     - 256 points
   * - Gaussian, -12 dB
     - 73.7
     - 77.0
     - 74.1
     - 77.1
   * - Gaussian, -18 dB
     - 68.5
     - 71.2
     - 68.1
     - 71.1
   * - Gaussian, -24 dB
     - 62.3
     - 65.4
     - 62.0
     - 65.0
   * - Full-scale tone
     - 85.5
     - 83.1
     - 77.8
     - 74.2
   * - Full-scale random
     - 80.9
     - 83.9
     - 81.3
     - 84.1

The station configuration's figures are within 1.5 dB of these, and ``check.py``
prints them. At -24 dB the 128-point result is close to the target because the
rounding of the output itself limits it. The tones of a 128-point window are a
factor sqrt(2) smaller than those of the other sizes for the same input, and
a Gaussian input 6 dB weaker would no longer reach 60 dB with any
implementation of the formula. The 32-point windows have the 64-point divisor
for half as many samples, so their tones are 3 dB smaller and their Gaussian
results about 3 dB lower than at 64 points.
