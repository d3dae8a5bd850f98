SIG parser
==========

``kd_sig`` collects the 48 decoded bits of the SIG (S1G_SHORT) or SIG-A
(single-user S1G_LONG) field, or the 36 bits of the S1G_1M SIG, from ``kd_vit``, parses them with the layout
table, checks the CRC-4, decides whether the receiver can decode the PPDU and
whether it is addressed to it, and computes the symbol count and the PPDU end
as a sample index. For an LDPC PPDU it also computes the codeword layout that
the LDPC decoder needs. The result is published with one ``done`` pulse.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``unit``
     - in/out
     - enable, flush, tag, idle
   * - ``cfg``
     - in
     - ``bw``, ``ldpc_enable``, ``id_filter_enable`` and the two ID/uplink
       match pairs
   * - ``tables``
     - in
     - ``sig_layout`` and ``crc`` (the controller gives the CRC entry of the
       configured width's SIG)
   * - ``detection``
     - in
     - ``detect`` and ``stf_end``
   * - ``timing_offset``
     - in
     - timing offset ``s`` measured on LTF1 by ``kd_chest``, with its tag
   * - ``eq_status``
     - in
     - ``format_valid`` and ``format`` from the SIG2 rotation test
   * - ``bits``
     - in
     - decoded bits, taken only with ``sig_mode`` set
   * - ``result``
     - out
     - ``done`` with the flags, ``end_index``, ``data_start``, ``fields``, ``ctx``
   * - ``event_out``
     - out
     - EV_SIG_CRC, EV_UNSUPPORTED or EV_ID_FILTER with the unit tag

Operation
---------

Bits are stored in air order, bit 0 first, up to 48. The CRC register runs as
the bits arrive over the first ``crc.covered_bits`` of them. The parse starts
once all 48 bits (or a beat with ``last``) and the format have been seen, in
either order. The format selects ``sig_layout[0]`` (short) or
``sig_layout[1]`` (long). The first air bit of a field is its least
significant bit, and a field of width 0 reads as 0. The CRC field of width W
must equal result bits 7 down to 8-W, bit 7 first in air. A SIG that ended
with fewer than 48 bits fails the CRC.

With ``cfg.bw`` at 1 MHz the format is S1G_1M, which follows from the width,
so the parse starts once 36 bits (or a beat with ``last``) have arrived and
no format from the equalizer is awaited. The layout is ``sig_layout[2]``
(``SIG_LAYOUT_1M``), and a SIG that ended with fewer than 36 bits fails the
CRC. The S1G_1M SIG has no MU/SU, uplink, bandwidth or ID field, so their
layout entries have width 0 and read as 0. The reserved bit (layout field 18)
is not checked, as the reference model does not check it, and the LDPC
extra-symbol bit of a BCC PPDU, which the transmitter sets to 1, is ignored
as at the other widths.

The STF end is latched from ``detection.stf_end`` on ``detect`` if the unit is
enabled then. Otherwise it is taken from the same port when the first SIG bit
arrives, which relies on the detector holding its report until the receiver is
back in listen.

The timing offset is latched with its tag from ``timing_offset`` in an
enabled cycle in which the tag equals ``unit.tag``. An offset with another
tag, or one that comes while the unit is disabled, is ignored. In the
receiver the estimator sends the offset after LTF1B, before the SIG window
opens, and the controller enables this unit in that cycle (``doc/ctl.rst``).
The latched offset is dropped on a flush, at a ``detection.detect`` that
comes while the unit is enabled, and once the result has been published. The
result uses it only while its tag still equals ``unit.tag``. A PPDU whose
offset never arrived therefore never takes the offset of an earlier PPDU, even
one that was abandoned before its SIG. Like every other register of the unit,
the offset holds while the enable is low, which the checker asserts
(``a_offset_held``).

An offset may also arrive late, after the SIG bits. It is used if it
arrives at least two cycles before ``done``, which covers an offset that
comes while the parse is still running. An offset that arrives later leaves
the published result unchanged (``end_index`` and ``data_start`` stay counted
from the STF end alone) and is dropped at the next detection.

``done`` is asserted in the 19th enabled cycle after the cycle that carries
the last SIG bit, or after the ``format_valid`` cycle if the format comes
later. The latency is the same for BCC and LDPC PPDUs, because the codeword
layout is computed for every SIG. ``ctx`` and the other result fields hold
until the next ``done``. ``done`` and the event are one-cycle pulses even if
the enable drops right after them.

Checks and events
-----------------

.. list-table::
   :header-rows: 1

   * - Result
     - Condition
   * - ``crc_ok = 0``
     - CRC mismatch, or fewer than 48 bits
   * - ``end_valid = 0``
     - CRC fails, MCS above 9 (above 10 at 1 MHz), STBC with an odd N_STS, or
       a width, MCS and stream count whose N_DBPS is not an integer (2 MHz
       MCS 9 with one, two or four streams)
   * - ``supported = 0``
     - any of the above, MU/SU = 1, STBC, N_STS above 1, NDP indication, a SIG
       bandwidth other than ``cfg.bw`` or above ``MAX_BW`` (not at 1 MHz,
       where the SIG has no bandwidth field), an MCS above ``MAX_MCS`` other
       than MCS 10 at 1 MHz, coding = 1 (LDPC) with ``cfg.ldpc_enable``
       clear or with no data symbol to map (see LDPC codeword layout), or
       coding = 0 (BCC) with aggregation 1 and N_sym N_DBPS of 6 or less
       (LENGTH 0, or LENGTH 1 at 1 MHz MCS 10)
   * - ``id_match = 0``
     - ``cfg.id_filter_enable`` set and no enabled pair has the same ID and
       uplink indication. A 1 MHz SIG carries no ID and always matches.

A SIG whose data field leaves no bit for the MPDU unit is unsupported with
either coding. The receiver then sleeps to the computed end and gives
``rx_end`` unsupported, as for any other unsupported PPDU, rather than
waiting for a last data bit that never comes. Every supported PPDU has a
``ctx.n_data_bits`` of at least 1, which the checker asserts
(``a_data_bits_left``).

At most one event is raised per SIG, with ``done``: EV_SIG_CRC if the CRC
fails, else EV_UNSUPPORTED if unsupported, else EV_ID_FILTER if the ID does
not match. A PPDU that passes every check raises no event.

Symbol count
------------

N_DBPS comes from a constant table over the four SIG widths (2, 4, 8 and
16 MHz) and 1 MHz, MCS 0 to 9 (and MCS 10 at 1 MHz) and one to four spatial
streams (N_STS, or N_STS / 2 with STBC). The 1 MHz rows have 24 data tones,
so N_DBPS of MCS 0 to 9 is 12, 24, 36, 48, 72, 96, 108, 120, 144 and 160, and
MCS 10 gives 6 (BPSK at rate 1/2 with each block of 12 coded bits sent
twice). The 511-byte PSDU at MCS 10 takes the most symbols, 684. With aggregation 1 the LENGTH field is the symbol count. With
aggregation 0 and BCC:

    N_sym = ceil((SERVICE + 8 LENGTH + 6) / N_DBPS)

where SERVICE is ``kd_pkg::SERVICE_BITS``. The quotient is estimated with a
table of floor(2^26 / N_DBPS) of 24 bits, which is low by at most one for any
numerator below 2^13, and corrected from the remainder. LDPC leaves out the 6 tail bits
and adds one symbol when the extra-symbol bit is set. STBC rounds the count up
to an even number, and the LDPC extra symbol then counts twice. The NDP
indication gives N_sym = 0.

With BCC, ``ctx.n_data_bits`` is ``SERVICE + 8 LENGTH`` for aggregation 0
and ``N_sym * N_DBPS - 6`` for aggregation 1, or 0 where that would be
negative. With LDPC it is N_pld, the
length of the decoded stream (SERVICE, PSDU and padding), which is
N_SYM_init N_DBPS for both aggregation values. ``ctx.n_dbps`` and
``ctx.n_data_bits`` are meaningful only for a supported PPDU.

For LDPC the count agrees with the codeword process of ``doc/ldpc.rst``. With
aggregation 0 the data field has N_SYM_init = ceil((SERVICE + 8 LENGTH) /
N_DBPS) symbols plus the extra symbol. With aggregation 1 LENGTH already
counts the extra symbol, so N_sym is LENGTH and N_SYM_init is LENGTH less the
extra-symbol bit.

LDPC codeword layout
--------------------

``ctx.ldpc`` is the SIG coding bit. For an LDPC PPDU ``ctx.ldpc_params``
holds the layout of ``kd_pkg::kd_ldpc_params_t`` (codeword length and count,
and the shortened, punctured and repeated bits per codeword), computed by the
receiver process of ``doc/ldpc.rst`` (Codeword parameters) with one spatial
stream and N_service = 8. ``n_avbits`` includes the extra symbol. For a BCC
PPDU every field is 0. The layout is valid at ``done``, like every other
``ctx`` field, and travels to the decoder with the tag in the PPDU context.

The layout is computed for every SIG by the pipeline below, which starts
when the symbol count is known and adds 11 cycles before ``done``. No step
uses a divide operator.

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 1
     - N_pld and N_avbits from N_SYM_init, N_DBPS and N_CBPS (from a table
       like N_DBPS). At 1 MHz MCS 10 N_CBPS is 12, the bits of one symbol
       before the repetition, because ``kd_dint`` combines the two copies
       ahead of the LDPC decoder.
   * - 2
     - codeword length and count for N_avbits up to 2,592, and the estimate
       N_pld floor(2^24 / 1944 R) / 2^24
   * - 3
     - N_CW above 2,592 available bits: the estimate is low by at most one and
       is corrected from its remainder, then rounded up
   * - 4
     - N_CW L R, N_CW L and N_avbits with the extra symbol
   * - 5
     - N_shrt, N_punc and N_rep, each at least 0
   * - 6 to 11
     - three serial dividers of 4 quotient bits per cycle split the three
       counts over the codewords (base and remainder), then the layout is
       registered

An LDPC PPDU is supported when ``cfg.ldpc_enable`` is set and every other
rule of the table above holds. With the enable clear it is unsupported, and
the receiver sleeps to the computed end. The only SIG values that the process
cannot map to codewords are those that carry no PSDU or no data symbol:

* aggregation 0 with LENGTH 0 (no PSDU),
* aggregation 1 with LENGTH 0, or LENGTH 1 with the extra-symbol bit set
  (N_SYM_init below 1).

Such a PPDU is unsupported whatever the enable, and its end is still computed
from LENGTH as above. Every other LDPC SIG of a width and MCS with an integer
N_DBPS is mapped.

The fields have room for every SIG at 2, 4 and 8 MHz, with either value of
the extra-symbol bit. Over all of them the reference model gives at most
797,160 bits for N_pld and 956,592 for N_avbits (below 2^20), 493 codewords
(below 2^10) and 1,860 repeated bits per codeword (below 2^16). The largest
repetition comes from 8 MHz MCS 9 with a PSDU of 1 byte and the extra-symbol
bit set, a bit that the transmitter's rule would leave clear there. A 16 MHz
SIG, an STBC or a multi-stream SIG is unsupported, and its layout is not
meaningful.

The layout is published with the rest of the result, 19 enabled cycles after
the last SIG bit, as ``unit/sig`` measures (``done came 19 cycles after the
last SIG beat``). That is long before the first data symbol's LLRs, which
follow the SIG by at least one data symbol.

PPDU end
--------

Durations are counted in samples of the configured channel (``cfg.bw``), with
T_u = 32, 64, 128 or 256 samples at 1, 2, 4 or 8 MHz, T_cp = T_u / 4 and
T_s = T_u + T_cp:

.. list-table::
   :header-rows: 1

   * - Part
     - Duration
   * - LTF1
     - 2 T_cp + 2 T_u, or 4 T_s at 1 MHz
   * - SIG or SIG-A
     - 2 T_s, or 6 T_s at 1 MHz
   * - S1G_SHORT and S1G_1M extra LTFs
     - (N_LTF - 1) T_s
   * - S1G_LONG D-STF, D-LTFs and SIG-B
     - (N_LTF + 2) T_s
   * - Data
     - T_s for the first symbol, then T_s, or T_s - T_cp / 2 with short GI

N_LTF is 1, 2, 4 and 4 for N_STS of 1 to 4. Both results are counted from
the PPDU's start ``E + s``, where ``E`` is the STF end and ``s`` the timing
offset in samples of the configured width. ``data_start`` is that start plus
the preamble rows, and ``end_index`` adds the data, both modulo 2^24.

This is the timing that ``kd_sync`` places the FFT windows with. The
estimator removes the ``T_cp/2`` back-off of the LTF1 windows before it sends
``s``, so ``E + s`` is the measured first sample of LTF1, and the synchronizer
adds ``s`` unchanged to the nominal start of every symbol from SIG1 on (see
``doc/sync.rst``). The end is therefore the first sample after the last data
symbol as the windows see it. Note that ``s`` includes the delay centroid of
the channel, so a channel with a late centroid moves the end later by the
same amount.

If no offset with the PPDU's tag has arrived two cycles before the result is
published, ``s`` is taken as 0 and both results are counted from the STF end
alone. A
PPDU whose SIG fails, or that is refused before the estimator has measured
it, therefore still gets an end, which is then only as good as the
detector's STF end estimate (it can be a few samples early at low SNR). In
the receiver the synchronizer does not start the SIG1 window before the
offset has arrived, so every PPDU that reaches a SIG result has its offset.

Testbench
---------

``dv/unit/sig/gen.py`` builds SIG vectors from the boot table file
``dv/tables/kd_tables.txt`` and computes the expected parse, support, symbol
count and end on its own. The expected codeword layout, and the symbol count
and N_pld of an LDPC PPDU, come from the reference model
(``kdmodel.ldpc.codeword_params``), which ``gen.py`` asks for N_pld in whole
symbols for both aggregation values.
For the 1 MHz cases ``gen.py`` takes N_DBPS and N_CBPS from the rows above,
which are those of the reference model's documentation of the format, and
applies the model's layout rule (``kdmodel.ldpc.layout``) to them, because the
model on this branch has no 1 MHz rates yet. The 1 MHz SIG layout and CRC
entries come from the boot table file like the others.
``tb_sig`` runs each vector through an access-point (8 MHz, MCS 9) and a
station (4 MHz, MCS 7) parameter set at once, with random beat sizes, enable
gaps, late formats, missing detection pulses, and flushes and resets in the
middle of a SIG followed by a new SIG in the next cycle. Each vector sends
either no timing offset, its own, one with another tag, or its own followed
by one with another tag. An offset comes with the enable high, as the
controller drives it, and the enable is often low in the cycles before and
after. Some vectors are preceded by a PPDU that is detected, gets its own
offset and is abandoned before its SIG, and then get no offset, or their own
after the SIG bits, or their own after ``done``. The bench prints
``check: <name>: PASS`` or ``FAIL`` for every vector.

The three ``stale_offset`` cases are also run without the detection pulse of
their own PPDU (suffix ``_no_detect``), so that only the tag comparison keeps
the abandoned PPDU's offset out.

.. list-table:: Timing offset cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``end_offset_positive``, ``end_offset_negative``
     - offsets of +5 and -7 samples at 2 MHz, the second with short GI
   * - ``end_offset_wrap``
     - 4 MHz S1G_LONG, STF end 3 samples before the index wraps, offset +6
   * - ``end_offset_extremes``
     - 8 MHz, offset -128
   * - ``end_offset_other_tag``
     - only an offset with another tag, which must be ignored
   * - ``end_offset_own_then_other``
     - the own offset followed by one with another tag
   * - ``end_offset_missing_filtered``
     - no offset, PPDU refused by the ID filter
   * - ``end_offset_sig_crc``
     - offset sent, SIG CRC fails
   * - ``end_offset_while_disabled``, ``end_offset_while_disabled_long``
     - the own offset only while the unit is disabled, end counted from the
       STF end
   * - ``stale_offset_missing``
     - the abandoned PPDU's offset only, end counted from the STF end
   * - ``stale_offset_late_parse``
     - the own offset after the SIG bits and before ``done``, which is used
   * - ``stale_offset_late_done``
     - the own offset after ``done``, end counted from the STF end

.. list-table:: LDPC cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``ldpc_w<w>_m<m>_a<a>_x<x>_l<n>``
     - every width and MCS, aggregation 0 with LENGTH 0, 1, 100 and 511,
       aggregation 1 with LENGTH 0, 1, 2, 37 and 511, each with the
       extra-symbol bit clear and set, enable set
   * - ``ldpc_edge_*``
     - N_avbits on each selection limit (648, 1,296, 1,944, 2,592), N_avbits
       exactly meeting or just missing a length margin, payloads that fill
       their 1944-bit codewords exactly
   * - ``ldpc_psdu14``, ``75``, ``76``, ``400`` at 8 MHz MCS 9
     - short PSDUs in one symbol and a PSDU of two codewords, each with the
       extra-symbol bit clear and set
   * - ``ldpc_pld_*``
     - unaggregated SIGs whose layout depends on N_pld being a whole number
       of symbols: 2 MHz MCS 0 with 100 bytes (with and without the extra
       symbol), a codeword count (2 MHz MCS 0, 240 bytes) and a codeword
       length (2 MHz MCS 2, 48 bytes) that differ from the byte reading, and
       the most repetition with the extra symbol (8 MHz MCS 7 and MCS 9,
       1 byte, 1,314 and 1,860 repeated bits)
   * - ``ldpc``, ``ldpc_extra``, ``ldpc_disabled_*``
     - LDPC with ``cfg.ldpc_enable`` clear, which must be unsupported with an
       end
   * - ``ldpc_1m_m<m>_a<a>_x<x>_l<n>``
     - 1 MHz, MCS 0 to 10, aggregation 0 with LENGTH 1, 100 and 511,
       aggregation 1 with LENGTH 1, 2, 37 and 511, extra-symbol bit clear and
       set
   * - ``random_*``
     - random SIGs, LDPC among them, with the enable set or clear, the last
       60 of them at 1 MHz

.. list-table:: Empty data field cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``empty_w<w>_f<f>_a1_l0``
     - BCC, aggregation 1, LENGTH 0, at 2, 4 and 8 MHz in both formats, which
       must be unsupported
   * - ``empty_w<w>_m0_a1_l1``
     - BCC, MCS 0, aggregation 1, LENGTH 1, the shortest supported data field
   * - ``empty_1m_m<m>_a1_l<n>_g<g>``
     - 1 MHz BCC with aggregation 1: MCS 10 with LENGTH 0 and 1 and MCS 0 and 3
       with LENGTH 0, which must be unsupported, and MCS 10 with LENGTH 2 and 3
       and MCS 0 with LENGTH 1 and 2, which leave 6 to 42 bits
   * - ``empty_ldpc_*``
     - the same for LDPC with the enable set: aggregation 1 with LENGTH 0, or
       LENGTH 1 with the extra-symbol bit, and aggregation 0 with LENGTH 0

The bench checks ``ctx.ldpc`` in every vector, every layout field against the
model for every LDPC SIG that the model maps, and a zero layout for every BCC
SIG. ``gen.py`` reports how many vectors carry a layout and how many of those
split a count unevenly over their codewords. The checker asserts at every
``done`` of a supported LDPC PPDU that the codewords carry exactly N_pld
information bits and fill exactly N_avbits, and that no PPDU is both
punctured and repeated.

.. list-table:: 1 MHz cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``rate_1m_m<m>_a<a>_l<n>_g<g>``
     - MCS 0 to 10, aggregation 0 with LENGTH 1, 100 and 511, aggregation 1
       with LENGTH 1, 37 and 511, both guard intervals, with the reserved and
       extra-symbol bits set as a transmitter sends them
   * - ``1m_reserved_bit_clear``
     - the reserved bit received as 0, which is not checked
   * - ``1m_crc_data_bit``, ``1m_crc_field_bit``
     - a data bit and a CRC bit flipped
   * - ``1m_two_streams``, ``1m_four_streams``, ``1m_stbc``, ``1m_ndp``
     - unsupported with a computed end
   * - ``1m_stbc_odd_streams``, ``1m_reserved_mcs11``, ``12``, ``15``
     - no computable end
   * - ``1m_id_filter_on``
     - ID filter on with a pair that would not match, which the SIG passes
   * - ``1m_ldpc_disabled``
     - LDPC at MCS 10 with the enable clear
   * - ``1m_longest``, ``1m_longest_wrap``
     - 511 bytes at MCS 10 (684 symbols), with a timing offset and with the
       end wrapping the sample index
