Viterbi decoder
===============

``kd_vit`` decodes the K = 7 convolutional code (generators 133 and 171
octal) with 64 states. Each clock it runs ``LAYERS`` cascaded radix-4
add-compare-select layers, so the station build (``LAYERS = 1``) advances two
trellis steps per cycle and the access-point build (``LAYERS = 2``) four. Path
metrics are 12-bit modulo values and are never normalized. Survivor decisions
go to a banked memory and a sliding traceback delivers the decoded bits in air
order on ``kd_bit_if``.

Streams
-------

The decoder works on one stream at a time. A stream starts with the first
beat that arrives while the decoder is idle, or after a finished data stream
with a different ``sig_mode`` or PPDU tag. Its length in trellis steps is
fixed at that beat:

.. list-table::
   :header-rows: 1

   * - Stream
     - Trellis steps decoded
     - Bits delivered
   * - SIG (``sig_mode`` high)
     - 48
     - 48, tail included, each beat with ``sig_mode``
   * - SIG of a 1 MHz PPDU
     - 36
     - 36, tail included, each beat with ``sig_mode``
   * - Data
     - ``ctx.n_data_bits + 6``
     - ``ctx.n_data_bits``, tail excluded

The 36-bit SIG of S1G_1M arrives as six symbols of six steps each, the 12
combined LLRs that ``kd_demap`` makes of every 24-tone SIG symbol. Its first two
symbols carry the tags ``SYM_SIG1`` and ``SYM_SIG2``, as at the other widths, so
a SIG stream starts as a 48-step one. The first beat tagged ``SYM_SIG3`` to
``SYM_SIG6`` shortens it to 36 steps. By then 12 steps have been taken, which
completes no decision word, so no bit has left yet. The 36 steps end at state 0
with the six tail bits, and the last beat of the 36 bits carries ``last``.

A 1 MHz SIG is decoded in six bursts, and ``kd_ctl`` disables the SIG units
between them. While a SIG stream waits for its next symbol, with the last beat
taken carrying ``symbol_last`` and nothing in the add-compare-select, the
traceback or the output register, ``unit.idle`` is high although the stream is
still open. Every register holds its value while ``enable`` is low. The same
holds between the two symbols of a 48-bit SIG, where nothing uses it.

``sig_result.ctx.n_data_bits`` must be valid when the first data beat is
accepted. Steps that arrive after the end of a data stream (the pad of the
last symbol) are accepted and dropped until a beat of another stream arrives.
A beat of a new stream is held off with ``ready`` low until the previous
stream has delivered its ``last`` beat. A stream must end, or the unit must be
flushed, before the next one starts: the decoder does not check tags while a
stream runs.

Input beats may carry 1 to ``STEPS`` steps. The decoder packs them into groups
of ``STEPS`` steps for the add-compare-select, so a beat with fewer steps
costs no extra cycle. ``ready`` stays high at full rate, and the decoder
sustains ``STEPS`` steps per cycle.

Arithmetic
----------

The branch metric of a step is ``a * L_a + b * L_b`` for the hypothesized
encoder outputs ``a`` and ``b``, with positive LLRs for bit 1. This is the
correlation metric up to a constant per step, so decisions equal those of the
reference model's maximum-likelihood decoder. When two candidates have equal
metrics, the predecessor whose newest dropped bit is 0 wins, first within each
pair of steps and then across the pair, which matches the model's radix-2 tie
rule step by step. At the start of a stream state 0 begins at 0 and every
other state at -512, which is more than six steps of branch spread, so all
survivors descend from state 0 after six steps. The metric spread then stays
below 1,024, within the 2,048 that the 12-bit modulo comparison resolves.

A stream with an odd number of steps ends in a half-used pair. The decoder
fills the second step with zero LLRs and keeps only the candidates that enter
the last real step's state through input 0, so the traceback from state 0
after the pair is the traceback from state 0 after the last real step.

Traceback
---------

Decisions are written in words of 16 steps (8 pairs of 64 2-bit decisions),
split over four memory banks of two pairs each. The access-point build fills
one bank per group. A station group holds one pair, so a group bound for the
lower half of a bank waits in a 128-bit holding register and is written
together with the next group, which fills the upper half. Each bank word is
therefore written once in both builds. A final group that falls in a lower half
is written at once, with a copy of itself in the upper half that the traceback
never reads, so the holding register adds no cycle to the final flush. The ring
holds 24 words. The traceback reads one whole word (all banks at one address)
per cycle and walks 16 steps, four times the write rate of the access-point
build.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Survivor memory
     - 4 banks of 24 x 256 bits, ``kd_ram_1r1w``, in both builds
   * - Synthesis of the survivor memory (``make synth``)
     - 6 ``fakeregfile_32x46`` per bank, 24 in each build
   * - Holding register
     - 128 bits, station build only
   * - Decode block
     - 3 words (48 steps)
   * - Merge depth
     - 6 words (96 steps), so every bit sees 96 to 144 later steps
   * - Traceback start
     - best path metric at the top of the merge words
   * - Decoded bit buffer
     - 256 bits (16 words)

A regular job starts when the merge words above the next block are complete.
It reads 9 words from the top down, starting from the state with the best
path metric at the top word, and writes the 48 bits of the lowest three words
to the bit buffer. At the end of a stream a final job starts from state 0 at
the last pair and decodes every word not yet decoded. Bits leave the buffer 8
per beat, every beat full except the last, which carries ``last``.

The input stalls when it runs 15 words ahead of the output. At full rate the
output keeps up and this never happens.

Interface timing
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Station build
     - Access-point build
   * - Steps per cycle, full rate, no stall
     - 2
     - 4
   * - Last input beat to ``last`` output beat, worst case measured
     - 38 cycles
     - 34 cycles
   * - Limit on the final flush
     - 50 cycles
     - 50 cycles

The figures were measured by ``make test`` (unit bench ``unit/vit``), which
sweeps the end of a full-rate stream over 14 alignments against the 48-step
blocks.

``out.valid`` is a register output gated with ``unit.enable``, so a beat is
never seen twice while the unit is held. ``in.ready`` is low in reset, during
``flush`` and while ``enable`` is low. A flush drops the stream, its held
steps and the undelivered bits, and the unit is idle within two cycles.

Verification
------------

The unit bench (``dv/unit/vit``) drives the station and the access-point
decoder side by side from the same streams. ``gen.py`` encodes random bits
with the reference model, adds Gaussian noise to BPSK code bits, quantizes
the LLRs to -31..31 and takes the expected bits from the model's
``viterbi_decisions`` over the terminated part of each stream. The streams
cover SIG mode at 48 and at 36 bits, data at rates 1/2, 2/3, 3/4 and 5/6, odd
stream lengths, pad
after the tail, random beat sizes, gaps and enable drops, a flush and a reset
in mid-stream, and a beat in the first cycle after reset. The four 36-bit SIG
streams (at Eb/N0 of 8, 3 and 1 dB, one at full rate) are sent in six symbols
with the 1 MHz tags and ``symbol_last`` on each symbol's last beat. The bench
checks ``unit.idle`` 40 cycles after each of the first five symbols and then
holds ``enable`` low for 200 cycles, as the controller does between bursts. A
48-bit SIG and a data stream follow them, so that a short SIG leaves nothing
behind.

The bound checker (``kd_vit_check``) asserts that only the station build holds
a group, that a group is never held while another waits, that the upper half
of a station bank is written only with a held group of the same address, and
that the traceback never reads an address whose lower half is still held.

Streams at Eb/N0 of 3 dB and more must match the model bit for bit. Three
streams at lower margin (rate 1/2 at 1 dB, 3/4 at 2.5 dB, 5/6 at 3.5 dB)
are compared by bit error rate in ``check.py``: the decoder traces back a
finite depth where the model keeps whole-stream survivors, so its error rate
may exceed the model's by 25 % plus 0.002.

.. list-table:: Low-margin streams, ``make test`` (``unit/vit``), both builds
   :header-rows: 1

   * - Bits
     - Bit error rate, decoder
     - Bit error rate, model
     - Bits that differ from the model
   * - 6,024
     - 0.0214
     - 0.0209
     - 15
