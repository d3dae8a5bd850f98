Demapper
========

``kd_demap`` computes one tone's LLRs per cycle from the equalized symbol, its
CSI and the symbol's noise scale. It has two register stages and passes
backpressure through.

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

The tone weight is ``W = min((d x csi x scale) >> 15, 2^19 - 1)`` with ``csi``
in Q10.6 and ``scale`` in Q8.8. Each LLR is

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

``in.ready`` is low in reset, during ``flush``, while ``enable`` is low and
while both stages hold a tone the deinterleaver has not taken. ``out.valid``
is gated with ``unit.enable``. A ``flush`` clears both stages, so a beat that
is stalled when the flush comes is dropped.

The demapper is checked by the chain bench described in the deinterleaver's
document: every LLR is compared with an independent integer model of the
arithmetic above in ``dv/unit/dint/gen.py``, which also reports the difference
to the exact max-log LLR.
