Deinterleaver and depuncturer
=============================

``kd_dint`` turns the demapper's per-tone LLRs into depunctured trellis steps
for ``kd_vit``. Tones arrive in interleaver column order, so every ``N_COL``
tones (one tone of each column) hold a contiguous range of
``N_COL x N_BPSCS`` code bits. The unit collects such a group in one half of
a ping-pong block buffer while it reads the other half in code order.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Stream
     - ``N_COL``
     - Tones per column
     - Rate
   * - SIG (``sig_mode``)
     - 16
     - 3
     - 1/2
   * - Data, 2 MHz
     - 13
     - 4
     - ``ctx.rate``
   * - Data, 4 MHz
     - 18
     - 6
     - ``ctx.rate``
   * - Data, 8 MHz
     - 26
     - 9
     - ``ctx.rate``
   * - Data, 1 MHz
     - 8
     - 3
     - ``ctx.rate``

``N_BPSCS`` is the tone's ``count``. The width and rate are taken from
``sig_result.ctx`` at the first tone of every group, so the context must be
valid before the first data tone.

At 1 MHz the interleaver has 8 columns and ``3 N_BPSCS`` rows
(``N_CBPS = 24 N_BPSCS``), and the second permutation is the same as at the
other widths, so the unit handles it with the 1 MHz ``N_COL`` and no other
change. The model's ``phy.interleave_map`` gives the same map for 8 columns.

Repetition
----------

MCS 10 data and every SIG symbol of a 1 MHz PPDU reach the deinterleaver
already combined. For BPSK at 1 MHz the equalizer's column order is the code
order, so ``kd_demap`` adds the two copies of each 12-bit block ahead of the
split between the two decoders (see the demapper's document). A repeated
symbol therefore arrives as 12 tones of one LLR each, and a SIG symbol of
12 tones instead of 48. A group closes after ``N_COL`` tones or at the tone with
``symbol_last``, and the reader takes the number of tones written, so the
12 tones pass as one SIG group, or as a data group of 8 and one of 4.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Range
   * - Demapper LLR of one copy
     - 6 bits
     - -31..31
   * - Sum of the two copies, inside ``kd_demap``
     - 7 bits
     - -62..62
   * - Combined LLR on ``out`` and ``ldpc_out``, halved
     - 6 bits
     - -31..31

The sum is halved with rounding away from zero, so it never saturates and a
sum of +1 or -1 keeps its sign. One copy saturates only where its own LLR is
31 or more, which is far above the SNR at which MCS 10 works. The halving
costs half an LSB of resolution against a 7-bit path. It scales every LLR of a
stream alike, which the Viterbi decoder does not see. Because the LLR ports
are 6 bits wide, a wider sum would need another interface.

Operation
---------

Each accepted tone is written as one column of the free half. Bit ``p`` of
the tone goes to row ``s * floor(p / s) + (p mod s + c) mod s``, where ``c``
is the tone's column within the group and ``s = max(N_BPSCS / 2, 1)``. This
undoes the second permutation. The row index is the position of the code bit
within its row of the first permutation, so reading the half row by row gives
code order. A group closes after ``N_COL`` tones.

The reader copies up to ``4 x STEPS`` LLRs of one row per cycle into a code
bit queue of ``6 x STEPS`` entries. The depuncturer takes ``STEPS`` steps per
beat from the queue and inserts zero LLRs where the pattern punctures:

.. list-table::
   :header-rows: 1

   * - Rate
     - Kept outputs per period (A, B)
   * - 1/2
     - (1, 1)
   * - 2/3
     - (1, 1), (1, 0)
   * - 3/4
     - (1, 1), (1, 0), (0, 1)
   * - 5/6
     - (1, 1), (1, 0), (0, 1), (1, 0), (0, 1)

The pattern runs on across symbols and restarts at a new stream (a change of
``sig_mode`` or PPDU tag, or the first group after reset or flush). After the
last group of a symbol the queue drains. The beat that empties it carries
``symbol_last`` and may hold fewer than ``STEPS`` steps. Every valid width,
MCS and stream count ends a symbol on a whole puncturing period.

``in.ready`` is low when both halves are full, in reset, during ``flush`` and
while ``enable`` is low. ``out.valid`` is gated with ``unit.enable``, and a
held beat is presented again unchanged until it is taken or a ``flush``
drops it. The checker exempts a beat that is stalled in the flush cycle
itself, because ``kd_vit`` is not ready during its own flush.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Block buffer
     - 2 x 8 rows x ``max(16, N_COL)`` columns of 6-bit LLRs, flops
   * - Code bit queue
     - ``6 x STEPS`` LLRs, filled with up to ``4 x STEPS`` per cycle

Verification
------------

The chain bench (``dv/unit/dint``) runs ``kd_demap``, ``kd_dint`` and
``kd_vit`` together, once with the access-point parameters and once with the
station parameters. ``gen.py`` encodes SIG and data symbols with the reference
model's encoder, puncturer and interleaver, maps them with the model's
constellations and writes the tones in column order. The bench checks every
demapper LLR, every depunctured step and the symbol ends against the
generator, and the decoded bits against the transmitted bits, with random
gaps and random enable drops on the deinterleaver and the decoder. Before the
checked run, each chain holds the decoder disabled until the demapper and the
deinterleaver both present a stalled beat, and then flushes all three units.
Both beats must be gone in the cycle after the flush, and the units must be
idle three cycles later. A reset with tones still offered follows (every port
must stay quiet), and the checked run presents its first tone in the first
cycle after that reset. Run the bench in the four-state simulator as well,
because the flush-cycle case of the stability assertions shows only there.

Each chain also carries 1 MHz PPDUs: the access-point chain MCS 0, 1, 3, 5, 7,
8 and two at MCS 10, the station chain MCS 2, 4, 6, 7 and two at MCS 10, with
2 and 4 MHz PPDUs between them. Each has the 36-bit SIG in six repeated
symbols, sent with ``cfg.bw`` at the 1 MHz value. ``gen.py`` repeats each block
with the model's ``phy.repeat_block``, interleaves with ``phy.interleave_map``
for 8 columns, and writes the halved sums as the demapper beats and the steps
that it expects.
