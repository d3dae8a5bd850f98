Sample ring (kd_ring)
=====================

``kd_ring`` keeps the most recent samples of every chain for the detector, the fine CFO and the
FFT window bursts. Each chain has one single-port RAM of 2^(RING_LOG2-2) words of 96 bits, four
samples per word. All chains share the address, so one access serves every chain.

.. list-table::
   :header-rows: 1

   * - Build
     - ``RING_LOG2``
     - Samples per chain
     - Words per chain
   * - Station
     - 9
     - 512
     - 128
   * - Access point
     - 10
     - 1,024
     - 256

At 1 MHz the ring holds 512 or 1,024 us of samples, twice the time it holds at 2 MHz, and
the readers need fewer samples than at 2 MHz. The detector's lags and rebuild depth are counted
in repetitions of 8 samples. The fine CFO reads back to 100 samples before the STF end, within
the 160-sample 1 MHz STF. A window is read a few samples after its last sample arrives, unless
it waits for the timing offset or the SIG result, and the ring then keeps its samples for
several hundred microseconds more. A word is completed every 128 cycles at 1 MHz, so the port
is free for reads in all but one cycle of 128. The ring therefore serves 1 MHz unchanged.

Writes
------

The ring takes every ``samples`` strobe while its enable is high, whatever the receiver state.
Sample k of a word (``index[1:0]`` = k) goes to bits [24k +: 24] of the chain's assembly register
as {im, re}. The strobe with ``index[1:0]`` = 3 completes the word, which is written to address
``index[RING_LOG2-1:2]`` in the next cycle. That write has the port to itself, so strobes must be
at least four cycles apart, which holds at every width.

Read ports
----------

The three read ports (``burst_port``, ``cfo_port``, ``det_port``) follow the ring read interface.
A reader raises ``request`` with ``word_address`` and holds both until ``grant``. The grant is
combinational, in the same cycle, by fixed priority:

1. the write of a completed word (no read is granted in that cycle),
2. ``burst_port``,
3. ``cfo_port``,
4. ``det_port``.

``read_valid`` and ``read_data`` come exactly two cycles after the grant, on the port that was
granted. ``read_data`` of all three ports carry the same register, so only ``read_valid`` tells
which port a word belongs to. A port can be granted in every cycle without a write.

A read of the word still being assembled is served from the assembly register. The samples of
that word that arrived in or before the grant cycle are valid, and the others are undefined. A
word completed in the grant cycle is served whole.

Enable, flush and reset
-----------------------

With the enable low, no request is granted, no sample is taken and every register holds. A read
in flight when the enable drops is delivered once, in the first cycle after the enable returns.
``kd_ctl`` keeps the ring enabled in every state while the receiver is enabled, so this only
happens when the receiver is switched off.

The ring holds no per-PPDU state, so ``flush`` has no effect. ``idle`` is high when no write or
read is in flight.

Reset clears the reads in flight, the pending write and the assembly state, and no request is
granted while ``rst_n`` is low. The RAM keeps its contents. Until the first sample after reset,
a read of the word that was being assembled returns the RAM's older copy of that word. From the
first cycle after reset a request is granted as usual.

Checks
------

``kd_ring_check`` (bound with ``kd_ring_bind``) asserts the fixed priority, one grant per cycle,
no grant in reset, while disabled or in a write cycle, the two-cycle read latency, that every
``read_valid`` had its grant, that ``cfo_port`` and ``burst_port`` hold their requests until
granted, and the four-cycle sample spacing. The detector's own checker covers ``det_port``,
whose request is withdrawn when the detector's enable drops.

``tb_ring`` (``make test``) runs 200,000 cycles of random requests on all three ports against a
word-level reference of the RAM and the assembly register, with a 40-cycle enable drop, a reset
in mid-traffic and a request in the first cycle after that reset.
