Demapper
========

``kd_demap`` computes one tone's LLRs per cycle from the equalized symbol and
its CSI, which already carries the symbol's noise scale from the equalizer. It
has two register stages and passes backpressure through. The LLRs of a BCC
PPDU leave on ``out`` for the deinterleaver, and the data LLRs of an LDPC PPDU
leave on ``ldpc_out`` for the LDPC decoder. The demapper works tone by tone
and does not depend on the channel width, so the 24 data tones of a 1 MHz
symbol are demapped and weighted by their CSI as at the other widths. Only the
repetition of 1 MHz PPDUs, described below, is particular to that width.

Metrics
-------

The demapper uses the per-axis piecewise-linear max-log metrics of Gray-coded
square QAM. Bits ``b0`` to ``b(N/2-1)`` come from the real part and the rest
from the imaginary part, as IEEE 802.11 maps them. With ``y`` the axis value
and ``d`` half the distance between neighbouring levels (Q3.12, unit average
energy):

.. list-table::
   :header-rows: 1

   * - Constellation
     - ``d``
     - Metrics per axis
   * - BPSK
     - 4096
     - ``y`` (real part only)
   * - QPSK
     - 2896
     - ``y``
   * - 16-QAM
     - 1295
     - ``y``, ``2591 - |y|``
   * - 64-QAM
     - 632
     - ``y``, ``2528 - |y|``, ``1264 - ||y| - 2528|``
   * - 256-QAM
     - 314
     - ``y``, ``2513 - |y|``, ``1257 - ||y| - 2513|``,
       ``628 - |||y| - 2513| - 1257|``

Each metric equals the exact max-log LLR within one level of the bit's
decision boundary and is smaller in magnitude further out, where the LLR is
large anyway. SIG tones (``sig_mode``) are demapped as BPSK whatever the
``modulation`` field says.

Scaling
-------

The tone weight is ``W = min((d x csi) >> 7, 2^19 - 1)`` with ``csi`` in Q10.6.
Each LLR is

    LLR = sat31((metric x W + 2^19) >> 20)

which is twice the max-log LLR in natural units (for BPSK on a unit point with
``csi = 1`` the LLR is 8). Positive values favour bit 1. Results saturate to
-31..31, and ``llr[k]`` is 0 for ``k >= count``.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``count``
     - 1, 2, 4, 6, 8 for BPSK to 256-QAM
   * - Register stages
     - 2 (metrics and weight, then LLRs)

Repetition
----------

MCS 10 data and every SIG symbol of a 1 MHz PPDU carry each 12-bit block of
coded bits twice, the copy XORed with the mask s = 1 0 0 0 0 1 0 1 0 1 1 1
(s\ :sub:`0` first). For BPSK at 1 MHz the equalizer delivers the 24 tones of a
symbol in code order, because the first permutation of the 8-column
interleaver is the column order and the second is the identity. LDPC tones
arrive in codeword order after the LDPC tone mapping. Tone i of a repeated
symbol therefore carries coded bit i in both cases, and the demapper combines
the copies before the tones split between the two decoders:

    LLR'(i) = h(LLR(i) + (1 - 2 s\ :sub:`i`) LLR(12 + i)),  i = 0..11

where h(x) = (x + 1) >> 1 for x > 0 and x >> 1 otherwise, with an arithmetic
shift. The first 12 LLRs of the symbol are kept in a 12-entry register and
send no beat. Each of the last 12 tones sends one beat with ``count`` 1 and the
combined LLR, on ``out`` or ``ldpc_out`` by the PPDU's coding, and the 24th
carries the symbol's ``symbol_last``. The widths, and why the sum never
saturates, are given in the deinterleaver's document.

The combiner holds 12 6-bit LLRs, a 5-bit tone counter and one bit per PPDU tag.
``make synth-blocks PNR_BLOCK=kd_demap_pnr`` gives the demapper 6,520 cells and
367 registers, with positive setup slack at 32 MHz.

A SIG tone is repeated when ``cfg.bw`` is the 1 MHz value. A data tone is
repeated when its PPDU's context has ``bw`` 1 MHz and MCS 10, read by tag as
the coding is. A tone counter runs over the 24 tones of a repeated symbol and
restarts at ``symbol_last``, at a tone that is not repeated, and at a flush, so
a repeated symbol must arrive whole. ``unit.idle`` is low while the counter
is not at 0.

Output ports
------------

A tone is routed by the PPDU tag that it carries (``in.tag.tag``). A data
tone goes to ``ldpc_out`` when its own PPDU is LDPC coded. Every other tone,
and every SIG tone whatever the coding, goes to ``out``. The coding of a tag
is read from the context when ``sig_result.ctx.tag`` equals the tone's tag.
Otherwise it is read from a record of one bit per tag (16 bits), which is
written from ``sig_result.ctx.tag`` and ``sig_result.ctx.ldpc`` in every
enabled cycle and cleared by reset. In the receiver the context belongs to
the PPDU whose data is in the demapper, because ``kd_sig`` updates it only
when the next SIG has passed through, so the record is used only if a tone
of an earlier PPDU meets a newer context. Both ports carry the same fields
from the same output register, and only the ``valid`` of the port that the
tone is for is high.

The bound checker keeps its own record of the coding of every tag, written
from the context in every cycle, enabled or not. It asserts that a data tone
whose tag is the context's goes by the context (``a_route_own_context``),
that a data tone of an earlier PPDU goes by the coding that its context had
(``a_route_earlier_context``), and that no SIG tone goes to ``ldpc_out``.
The second assertion also fails if a context was replaced while the
demapper was disabled and a tone of that PPDU arrives later.

.. list-table::
   :header-rows: 1

   * - Port
     - Tones
     - Taken by
   * - ``out``
     - SIG tones, data tones of a BCC PPDU
     - ``kd_dint``
   * - ``ldpc_out``
     - data tones of an LDPC PPDU
     - ``kd_ldpc``

On both ports ``llr[0]`` is bit b0 of the tone, the first bit in air order,
which decides the sign of the real part, and ``llr[k]`` is bit bk. For LDPC
there is no interleaver. Pass 2 of the equalizer already delivers the tones
in the order of the LDPC tone mapper, so the LLRs on ``ldpc_out`` are
consecutive coded bits of the data field, ``llr[0]`` of a tone first, and the
beats of one PPDU carry exactly its N_avbits LLRs.

``in.ready`` is low in reset, during ``flush``, while ``enable`` is low and
while both stages hold a tone that its port has not taken. A stall on
``ldpc_out`` therefore reaches the equalizer as one on ``out`` does. Both
``valid`` outputs are gated with ``unit.enable``. A ``flush`` clears both
stages, so a beat that is stalled when the flush comes is dropped.

``cfg`` is the configuration that ``kd_ctl`` sampled at the PPDU's detection.
The demapper reads only its ``bw``.

The demapper is checked by the chain bench described in the deinterleaver's
document: every LLR is compared with an independent integer model of the
arithmetic above in ``dv/unit/dint/gen.py``, which also reports the difference
to the exact max-log LLR. That bench has BCC PPDUs only and fails on any beat
on ``ldpc_out``.

The port steering has its own bench, ``dv/unit/demap/tb_demap.sv``. Its
generator ``gen.py`` writes 14 BCC and LDPC PPDUs of random modulation, with
the context switched either at the first SIG tone or at the first data tone,
then 5 PPDUs of alternating coding, of which the first four hand the context
to the next PPDU at the start of their own last data symbol, so that the
tones of that symbol carry a tag that differs from the context's and must
go by their own. It also writes the expected beat of every tone (port, LLRs
from the same integer model, tag and ``symbol_last``). The bench plays them under random stalls of both
ports and compares every beat in order, checks the LLR count of each PPDU on
``ldpc_out``, flushes with an LDPC beat stalled in both stages, and resets in
mid-traffic with a tone taken in the first cycle after reset. The bound
checker ``kd_demap_check`` runs in it.
