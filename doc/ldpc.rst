LDPC decoder
============

``kd_ldpc`` decodes the data field of LDPC-coded PPDUs. It takes the demapper's
LLRs of each codeword in coded-bit order, builds the codeword in one of two
posterior banks, decodes it with a layered normalized min-sum decoder, and
sends the information bits of each codeword in order to ``kd_mpdu``. One bank
fills while the other is decoded and drained, so decoding of codeword ``i``
overlaps the arrival of codeword ``i + 1``.

The codes are the twelve parity-check matrices of the 802.11n LDPC code
(codeword lengths 648, 1296 and 1944, rates 1/2, 2/3, 3/4 and 5/6). Their
base matrices are kept in ``dv/tables/ldpc_matrices.txt``, from which
``rtl/ldpc/gen_ldpc_rom.py`` writes the ROM package ``kd_ldpc_rom_pkg`` and
which the reference model reads.

Codeword parameters
-------------------

``kd_sig`` computes the codeword layout of every LDPC PPDU from the SIG and
passes it in ``ctx.ldpc_params`` of the PPDU context (``kd_pkg::kd_ldpc_params_t``).

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``length``
     - codeword length L_LDPC (648, 1296 or 1944)
   * - ``n_cw``
     - number of codewords N_CW
   * - ``shorten_base``, ``shorten_extra``
     - shortened bits per codeword: ``shorten_base + 1`` for the first
       ``shorten_extra`` codewords, ``shorten_base`` for the rest
   * - ``puncture_base``, ``puncture_extra``
     - punctured parity bits per codeword, split the same way
   * - ``repeat_base``, ``repeat_extra``
     - repeated bits per codeword, split the same way
   * - ``n_pld``, ``n_avbits``
     - payload bits and available coded bits of the data field

The rate is ``ctx.rate``. Codeword ``i`` carries
``K - shorten(i)`` information bits, where K is L_LDPC times the rate. On air
it is sent as those information bits, then the parity bits less the last
``puncture(i)``, then ``repeat(i)`` repeated bits. The repeated bits copy the
transmitted bits of the codeword (information bits, then the kept parity
bits) from its first bit on. Because N_pld is a whole number of symbols, the
repeat count never exceeds the transmitted bits of a codeword, so every
position is repeated at most once and no copy wraps. With the extra-symbol bit
as the transmitter's rule sets it, the largest case is 1,314 repeated bits over
1,494 transmitted (8 MHz MCS 7, one symbol and the extra symbol). A SIG may set
the bit where the rule would not, and the receiver follows it. The largest
case is then 1,860 repeated bits over 1,884 transmitted (8 MHz MCS 9, one
symbol), and at 4 MHz MCS 5 and 7 a one-symbol PPDU with the bit set repeats
all 648 bits of its codeword once.

The receiver computes the layout from the SIG's width, MCS (N_DBPS, N_CBPS
and R), aggregation bit, LENGTH and LDPC extra-symbol bit, with one spatial
stream, m_STBC = 1 and N_service = 8 (the S1G SERVICE field). All
comparisons are exact in integers (multiply by the rate's denominator).

1. Payload and available bits.

   * Aggregation 0 (LENGTH in bytes):
     N_SYM_init = ceil((8 LENGTH + N_service) / N_DBPS).
   * Aggregation 1 (LENGTH in symbols, the extra symbol included):
     N_SYM_init = LENGTH - ldpc_extra. A SIG that leaves N_SYM_init below 1 has
     no data field to decode.

   In both cases N_pld = N_SYM_init N_DBPS and N_avbits = N_SYM_init N_CBPS.
   The data field that is encoded is the 8 SERVICE bits, the PSDU and then
   padding bits up to N_pld bits in all. The padding bits are zeros before the
   scrambler and are scrambled with the SERVICE field and the PSDU, so they
   reach the encoder as the scrambler sequence. An A-MPDU fills N_SYM_init
   symbols to the last whole byte, so its padding is at most 7 bits. The
   receiver decodes the padding bits as information bits and sends them on
   after the PSDU. Without aggregation, ``kd_mpdu`` takes the LENGTH bytes
   after the SERVICE field as the MPDU (``doc/mpdu.rst``).

2. Codeword count and length:

   .. list-table::
      :header-rows: 1

      * - N_avbits
        - N_CW
        - L_LDPC
      * - up to 648
        - 1
        - 1296 if N_avbits >= N_pld + 912 (1 - R), else 648
      * - 649 to 1296
        - 1
        - 1944 if N_avbits >= N_pld + 1464 (1 - R), else 1296
      * - 1297 to 1944
        - 1
        - 1944
      * - 1945 to 2592
        - 2
        - 1944 if N_avbits >= N_pld + 2916 (1 - R), else 1296
      * - above 2592
        - ceil(N_pld / (1944 R))
        - 1944

3. N_shrt = max(0, N_CW L_LDPC R - N_pld).
4. If the SIG's LDPC extra-symbol bit is set, N_avbits = N_avbits + N_CBPS.
   (The transmitter sets the bit when, with N_punc from step 5 on the
   initial N_avbits, N_punc > 0.1 N_CW L_LDPC (1 - R) and
   N_shrt < 1.2 N_punc R / (1 - R), or N_punc > 0.3 N_CW L_LDPC (1 - R). The
   receiver follows the bit and does not recompute the rule.)
5. N_punc = max(0, N_CW L_LDPC - N_avbits - N_shrt).
6. N_rep = max(0, N_avbits - N_CW L_LDPC (1 - R) - N_pld).
7. Each count x of steps 3, 5 and 6 is spread as floor(x / N_CW) per
   codeword (``*_base``) plus one for the first x mod N_CW codewords
   (``*_extra``).
8. N_SYM = N_SYM_init + ldpc_extra.

N_punc and N_rep are never both above zero, and the codewords' transmitted
bits always add up to N_avbits = N_SYM N_CBPS. Over every width, MCS,
aggregation bit, LENGTH of 0 to 511 and extra bit, the largest values are
N_CW 493, ``shorten_base`` 493, ``puncture_base`` 322, ``repeat_base`` 1860,
each ``*_extra`` 476 at most, N_pld 797,160 and N_avbits 956,592, within the
field widths of ``kd_ldpc_params_t``. A SIG with aggregation 1 and LENGTH below
1 + ldpc_extra has no layout, and the model then reports the PPDU
unsupported and sleeps LENGTH symbols.

The model's ``kdmodel.ldpc.codeword_params(width, mcs, aggregation, length,
ldpc_extra)`` computes these steps and returns ``n_sym`` and every field of
``kd_ldpc_params_t``; ``dv/model/test_model.py`` checks it on worked examples
(``test_ldpc_codeword_params``). At 8 MHz MCS 9 (N_DBPS 1560, N_CBPS 1872,
R 5/6) it gives:

.. list-table::
   :header-rows: 1

   * - PSDU
     - Layout
   * - 1 to 194 bytes
     - one symbol, N_pld 1560, one 1944 codeword with 60 shortened and 12
       punctured bits and no extra symbol (12 is below 0.1 x 324). The 14-,
       75- and 76-byte PSDUs differ only in their 1440, 952 and 944 padding
       bits.
   * - 1 to 194 bytes, extra bit set in the SIG
     - two symbols, the same codeword with 1860 repeated bits over 1884 sent
   * - 195 to 389 bytes
     - two symbols, N_pld 3120, two 1944 codewords of 1560 information bits,
       60 shortened and 12 punctured in each
   * - 400 bytes
     - three symbols, N_pld 4680, three 1944 codewords of 1560 information
       bits, 60 shortened and 12 punctured in each

Every N_pld is a multiple of N_DBPS, which is even at every rate-5/6 MCS, so
no rate-5/6 PPDU splits its information bits 1603 and 1604, aggregated or
not. Two codewords split unevenly only with an odd N_shrt, which needs an odd
N_DBPS and an odd N_SYM_init. Over every SIG this happens only at 8 MHz MCS 0
(N_DBPS 117, 1296 codewords of 643 and 644 bits or 1944 codewords of 877 and
878) and MCS 2 (N_DBPS 351, 1296 codewords of 877 and 878 or 1944 codewords
of 1228 and 1229). The cases in ``doc/test_plan.rst`` name the ones used.

Sources
-------

(a) Parity-check matrices. ``dv/tables/ldpc_matrices.txt`` was transcribed
from the public repository tavildar/LDPC, file ``LdpcC/WiFiLDPC.h`` (the
802.11n matrix prototypes of all twelve codes), and compared entry by entry
by a script, all 2,160 entries, with jirimilos/802.11ad-phy-sim, file
``LDPC_matrix.m`` (cases 648, 1296 and 1944), and for the information
columns with yonch/wireless, file ``src/codes/ldpc/WifiLDPC.cpp`` (a sparse
row/column/shift form). The only difference is code 1296, rate 2/3, block
row 3, block column 10: 23 in jirimilos/802.11ad-phy-sim, 22 in the other
two and in a public S1G implementation that says it transcribed IEEE Std
802.11-2024 Tables F-1 to F-3; 22 is kept. The parity columns of every code
have the dual-diagonal structure of the standard (first parity column with
shifts 1, 0 and 1 at the first, middle and last block rows), every H has full
rank, and every encoded word satisfies H c = 0 (``test_ldpc_encoder``). The
standard's own tables (IEEE Std 802.11, Annex F, Tables F-1 to F-3, as the
restatements name them) were not at hand.

(b) Encoding process. The selection table, shortening, puncturing, the
extra-symbol rule, repetition and the spread over codewords are those of the
HT LDPC PPDU encoding process, IEEE Std 802.11-2012 20.3.11.7.5, Table 20-16
and Equations 20-36 to 20-42 (19.3.11.7.5 and Table 19-16 of IEEE Std
802.11-2024, as the S1G implementation below cites them), as restated by MathWorks' ``getLDPCparameters.m`` (public copy in
Usaeed8187/dmimo_fpga_esn, ``matlab/wlan/getLDPCparameters.m``), which also
gives the VHT form of 802.11ac 22.3.10.5.4 (N_pld = N_SYM_init N_DBPS). A
public S1G implementation that cites IEEE Std 802.11-2024 23.3.9.4.4 and
Equations 23-45 to 23-48 uses the same steps, copies repeated bits from the
codeword's transmitted bits from its first bit on, and places shortened bits
at the end of the information bits and punctured bits at the end of the
parity bits. It was found by text search in the public code index, which does
not name its repository.

(c) N_pld without aggregation. The same S1G implementation takes
N_SYM_init = ceil((8 LENGTH + N_service) / N_DBPS) for an unaggregated PPDU,
citing Equations 23-46 and 23-47, and N_pld = N_SYM_init N_DBPS (Equation
23-45) for both aggregation values. Its transmitter appends zero padding bits
after the PSDU up to N_pld and scrambles them with the rest, and its worked
example (2 MHz MCS 0, 100 bytes: N_pld 832, N_shrt 140, N_punc 140, then the
extra symbol and N_punc 88) is one of the model's. This is the VHT form of
the process (802.11ac 22.3.10.5.4), in which N_pld counts the SERVICE, PSDU
and padding bits, as ``getLDPCparameters.m`` above notes. The TGac
specification framework, section 3.2.4.2.2 (LDPC coding), likewise computes
N_SYM_init from the PSDU length before the LDPC process. The HT form,
N_pld = 8 LENGTH + N_service, is what the receiver took before. A second
search of public implementations, test-vector generators and vendor documents
found no other statement of either form for S1G. MathWorks' WLAN Toolbox,
the usual source of test vectors, does not generate S1G LDPC PPDUs at all:
its ``wlanS1GConfig`` object documents the ``ChannelCoding`` property as
read-only and BCC only, and computes the S1G symbol count with the BCC tail
(public copy found by text search, repository not named). The receiver
therefore takes N_pld = N_SYM_init N_DBPS for both aggregation values. The
standard's own text of 23.3.9.4.4 was not at hand, so the reading rests on one
implementation that cites it, and ``doc/known_issues.rst`` says so.

(d) Tone mapping. Without the BCC interleaver, coded bits are grouped into
constellation points in order, and point k of a symbol goes to data tone
t(k) = D_TM (k mod (N_SD / D_TM)) + floor(k D_TM / N_SD), counting data tones
upward from the lowest. D_TM is 4, 6 and 9 at 2, 4 and 8 MHz (N_SD 52, 108,
234), the values of the VHT LDPC tone mapper at 20, 40 and 80 MHz. The
formula and D_TM 4 and 6 for 64 and 128 tones are those of u-blox/ubx-v2x,
``functions/ldpc_tonemap.m``; D_TM 4, 6 and 9 for VHT 20, 40 and 80 MHz are
also in a public Python VHT model found by text search (repository not
named). The public S1G implementation above states D_TM = 4 for 2 MHz and
the formula, citing IEEE Std 802.11-2024 23.3.9.9.2, Table 21-19 and
Equation 21-86. D_TM 6 and 9 at 4 and 8 MHz rest on the S1G rule that 2, 4
and 8 MHz reuse the 20, 40 and 80 MHz parameters, which a public S1G digest
quotes for the interleaver (23.3.9.8); no public statement of D_TM at 4 and
8 MHz for S1G itself was found.

(e) SERVICE field. N_service = 8 for S1G: a public digest of IEEE Std
802.11-2024 clause 23 (23.3.9.2, Table 23-20, and Table 23-5) gives the S1G
SERVICE field as 8 bits (B0 to B6 scrambler initialization, B7 reserved),
found by text search in the public code index (repository not named). The
model and ``kd_pkg::SERVICE_BITS`` already use 8.

Bit convention
--------------

The demapper's LLRs are positive for bit 1. ``kd_ldpc`` negates each LLR as it
takes it, so inside the decoder a positive value favours bit 0, and the hard
decision of a value ``v`` is 1 when ``v < 0``. All values below are in that
internal convention.

Codeword assembly
-----------------

Each codeword position holds an 8-bit signed posterior, saturated to
[-127, 127]. Positions are filled as follows:

* a transmitted bit takes the negated 6-bit LLR;
* a repeated bit adds its negated LLR to the position it repeats (two 6-bit
  LLRs never reach the 8-bit limit, and the sum is saturated to [-127, 127]
  all the same);
* a shortened information bit (the last ``shorten(i)`` of the K information
  positions) takes +127;
* a punctured parity bit (the last ``puncture(i)`` of the parity positions)
  takes 0.

Decoding
--------

The parity-check matrix of a code has ``M = 24 (1 - R)`` block rows (layers)
and 24 block columns, each entry either empty or a Z x Z identity matrix
cyclically shifted by ``s``. Row ``r`` of block row ``m`` (``0 <= r < Z``) checks
codeword bit ``c Z + ((r + s) mod Z)`` of every non-empty block ``(m, c)``
with shift ``s``.

The decoder keeps, for every check row, its previous check messages in
compressed form: the two smallest magnitudes, the block column of the
smallest, and the sign of each edge. In the first iteration every previous
message is 0. One iteration processes the layers in order ``m = 0 .. M - 1``.
For each check row of layer ``m``:

1. For each edge ``e`` (bit ``j``), ``Q_e = sat8(L_j - R_e_old)``, where
   ``sat8`` saturates to [-127, 127].
2. Each edge's magnitude is ``m(Q_e) = min(|Q_e|, 63)``. ``min1`` is the
   smallest ``m(Q_e)``, ``min2`` the second smallest (equal to ``min1`` if two
   edges share it), ``first`` the edge of ``min1``, and ``S`` the
   exclusive-or of the sign bits (``Q_e < 0``) of all edges.
3. Each edge gets the new message ``R_e = (-1)^(S xor sign(Q_e)) floor(3 m_e / 4)``,
   with ``m_e = min2`` for ``e = first`` and ``min1`` otherwise.

   The limit of 63 keeps every message within 47, so a posterior saturated at
   127 still keeps at least 80 after its old message is taken off. Without it,
   messages of up to 95 against posteriors capped at 127 made codewords with
   strong LLRs oscillate and fail their checks at the cap.
4. ``L_j = sat8(Q_e + R_e)``.

Every edge of a layer reads its posterior before any edge of that layer
writes, and a layer reads only posteriors written by every earlier layer. The
order in which the hardware visits the block columns of a layer does not
change the result.

Stopping
--------

While it reads layer ``m``, the decoder checks each row of the layer: the
exclusive-or of the hard decisions of its posteriors ``L_j`` as read is 0.
It also notes every write in which the hard decision of ``L_j`` changes. After
iteration ``n`` the decoder stops when every row of every layer held its
check and no hard decision changed in that iteration, so the hard decisions
satisfy every parity check. It also stops after the iteration that reaches
the cap of the PPDU's width (``LDPC_CFG``, a cap of 0 counts as 1). The
iteration count of a codeword is the number of iterations run, including the
last one.

``parity_ok`` of a codeword is 1 exactly when the hard decisions that are
delivered satisfy every parity check of the code (the syndrome ``H c`` is
zero). After an early stop this holds by the stop rule. A codeword that
reaches the cap without the stop rule holding is checked once more: the
decoder reads the layers again without writing and evaluates every row on the
final hard decisions. A codeword whose ``parity_ok`` is 0 counts in
``LDPC_FAILED``, and its hard decisions are still delivered.

Decoder
-------

``kd_ldpc_core`` holds the two posterior banks and the decoder. The unit top
fills one bank through the core's line port, starts the decoder on the other
bank and reads the hard decisions of a decoded bank a line at a time. The
decoder processes ``COLUMNS`` block columns of one layer per cycle (4 in
``kd_rx_ap``, 2 in ``kd_rx_sta``), one in each decoder slot, with all 81
lanes, in two pipeline stages: a read stage that computes the new check
messages of a layer and a write stage that writes the layer's posteriors
back. The write stage of layer ``m`` runs while the read stage works on layer
``m + 1``.

The core holds only instances, each of which can be laid out as a block of
its own:

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``u_banks``
     - ``kd_ldpc_banks``
     - One ``kd_ldpc_lines`` per bank and column group
       (``g_bank[b].g_group[g].u_lines``), and the line selects of the
       ``fill_read`` and ``drain_hard`` ports
   * - ``g_slot[s].u_slot``
     - ``kd_ldpc_slot``
     - Datapath of slot ``s``: bank select, write-to-read bypass, read
       shifter and subtraction, write-side message expansion, shifter and
       additions
   * - ``u_read``
     - ``kd_ldpc_read``
     - Row minima, signs and row checks of the layer being read
   * - ``u_messages``
     - ``kd_ldpc_messages``
     - Check message store
   * - ``u_write``
     - ``kd_ldpc_write``
     - Old and new rows of the layer being written
   * - ``u_decode``
     - ``kd_ldpc_decode``
     - Job, schedule ROM lookup, scoreboard, stop rule and check pass

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``COLUMNS``
     - parameter
     - Decoder slots, and column groups of each bank.
   * - ``enable``
     - in
     - Every register holds while ``enable`` is low, the banks included.
   * - ``flush``
     - in
     - Abandons the job. ``busy`` is low in the next cycle and no ``done``
       follows.
   * - ``start``, ``start_bank``, ``length``, ``rate``, ``iteration_cap``
     - in
     - Starts a job on ``start_bank`` while ``busy`` is low. The inputs are
       taken in the cycle of ``start``. A cap of 0 counts as 1.
   * - ``busy``
     - out
     - High from the cycle after ``start`` until the cycle before ``done``.
       It is low in the cycle of ``done``, and a new ``start`` may come in
       that cycle.
   * - ``done``, ``parity_ok``, ``iterations``
     - out
     - One-cycle pulse at the end of a job, with the parity outcome of
       "Stopping" and the iteration count. ``parity_ok`` and ``iterations``
       hold until the next ``done``.
   * - ``fill_bank``, ``fill_write``, ``fill_group``, ``fill_line``,
       ``fill_lanes``, ``fill_data``
     - in
     - Line write port of the assembly: writes the lanes set in
       ``fill_lanes`` (81 bits) of line ``fill_line`` of column group
       ``fill_group`` of bank ``fill_bank`` with ``fill_data`` (81 posteriors).
   * - ``fill_read``
     - out
     - The 81 posteriors of the line that ``fill_bank``, ``fill_group`` and
       ``fill_line`` name, combinationally, for the read-modify-write of
       repetition. It shows the line before this cycle's write.
   * - ``drain_bank``, ``drain_group``, ``drain_line``, ``drain_hard``
     - in, out
     - Hard decisions (sign bits) of the 81 lanes of one line,
       combinationally.

The unit writes the fill port only into a bank that the decoder and the
output do not own, and reads the drain port only on a decoded bank.

Storage
~~~~~~~

Each bank is kept as ``COLUMNS`` column groups of ``24 / COLUMNS`` lines (6
in the access-point build, 12 in the station build), each line 81 posteriors
of 8 bits. Block column ``c`` of code ``k`` sits in group and line
``LDPC_PLACE_<COLUMNS>[k][c]`` of the schedule ROM. Decoder slot ``s`` reads
and writes only column group ``s``, so a line has two write sources, the
fill port and its own slot, and never both in one cycle. No port addresses a
single position.

Each (bank, column group) has two line-read ports. Port A serves the read
stage of the decoder or, on any other bank, the repetition read of the fill
port. Port B serves the write stage's re-read or, on any other bank, the
drain port. The ports belong to the decoder while ``busy`` is high and the
bank is the one being decoded. Every line is kept in registers of its own,
so that no column group is inferred as a memory (a station group holds
7,776 bits, above the 4,096-bit limit of synthesis for register arrays).

Each line is clocked through a clock gate of its own (``kd_clock_gate``),
which opens only in a cycle that writes the line, so the lines of an idle
bank take no clock edge. The line is then loaded whole. The lanes outside the
write's lane mask are loaded with their own value, which the port of the
writer reads in the same cycle (port B while the slot writes, port A while
the fill port writes). The registers therefore hold no multiplexer of their
own, and the values they hold are those of a write of the masked lanes alone.
The bound checker ``kd_ldpc_lines_check`` asserts that the merging port names
the written line in every write cycle.

The check messages are kept in a one-read one-write RAM behind
``kd_ram_1r1w``, one word per layer index. The read stage fetches the row of
the next layer in the cycle of a layer's last read group, in which it also
writes the new row of the ending layer. The read data holds between
fetches, so the old row stays in place for every group of the layer.

.. list-table::
   :header-rows: 1

   * - Storage
     - Arrays
     - Bits
   * - Posterior banks
     - 2 banks x 24 lines of 81 x 8 bits, in ``2 x COLUMNS`` groups of
       registers
     - 31,104
   * - Check messages
     - RAM of 12 words of 81 rows of 39 bits
     - 37,908
   * - Rows of the write stage
     - old and new row, 81 x 39 bits each
     - 6,318
   * - Running state of the read stage
     - minima, first edge, signs, parity and check of 81 rows
     - 3,321

A row holds ``floor(3 min1 / 4)`` and ``floor(3 min2 / 4)`` (6 bits each,
at most 47), the edge index of ``min1`` (5 bits) and the sign of each of up
to 22 edge messages. The station build has the same storage.

Schedule
~~~~~~~~

``rtl/ldpc/gen_ldpc_rom.py`` writes the schedule ROM ``kd_ldpc_rom_pkg`` from
``dv/tables/ldpc_matrices.txt``. Run it again whenever the table changes. For
each code (index ``4 * length + rate``) and each build it gives:

* ``LDPC_PLACE_<COLUMNS>``: the column group and line of each block column.
  Every group holds ``24 / COLUMNS`` block columns.
* ``LDPC_READ_<COLUMNS>`` and ``LDPC_WRITE_<COLUMNS>``: for every layer, a
  read order and a write order in issue groups. Entry ``s`` of a group is the
  block column in slot ``s``, so in column group ``s``: its line, its
  rotation (``s`` for reads, ``(Z - s) mod Z`` for writes) and the edge's
  index in the row. A layer of weight ``w`` takes ``ceil(w / COLUMNS)``
  groups in each order.
* ``LDPC_ITERATION_CYCLES_<COLUMNS>``: the cycles per iteration by the timing
  rules below.

The decoder keeps the following timing, and the generator orders the groups
and counts the cycles by the same rules:

1. The read stage issues at most one group per cycle, the layers of an
   iteration in order and each layer's groups in ROM order, and goes on from
   the last layer to layer 0 of the next iteration.
2. When the last read group of layer ``m`` issues in cycle ``T``, write group
   ``k`` of layer ``m`` issues in cycle ``T + 1 + k``.
3. A block column is pending from the read that takes it until the write that
   returns it. A read group issues in cycle ``t`` only if each of its columns
   is not pending or is written in cycle ``t``, in which case the written
   value is bypassed to the read.
4. The last read group of a layer issues only in a cycle in which the write
   stage is idle or issues its last group.

Rule 3 is read as follows. A write issued in cycle ``t`` reaches a read group
issued in the same cycle through the bypass of its slot, and the bank holds
the written value from cycle ``t + 1``. A layer writes only columns that it
has read, so a pending column is always written by the layer that read it.

The generator places every block column of a code in a column group so that
each layer has at most ``ceil(w / COLUMNS)`` columns in each group, which
gives every code the least issue-group count. Lines within a group follow the
block-column order. In each column group, a layer writes first the columns
that it shares with the next layer, and the next layer reads them last, in
the same order. The other columns take the free positions in block-column
order, and a free position is an all-zero entry. With the bypass this
schedule never stalls a read group for a pending column. The last read
groups of layers ``m - 1`` and ``m`` are then ``max(G(m - 1), G(m))`` cycles
apart, where ``G(m)`` is ``ceil(w / COLUMNS)`` of layer ``m``, and the
generator stops with an error if a code takes more.

Every assignment that meets the group limit reaches that figure. Among them
the generator searches, by simulated annealing over swaps of two block
columns from a fixed seed, for one that also takes the fewest cycles if a
write reached the reads only from the next cycle, and prints that figure
beside the cycles of rule 3. The output is the same on every run.

The generator stops with an error, and writes no package, if any of the
following fails:

* every layer's edges appear exactly once in its read order and once in its
  write order, in ``ceil(w / COLUMNS)`` groups;
* entry ``s`` of every group holds a block column of column group ``s``;
* the places of each code are a one-to-one map of the 24 block columns onto
  lines 0 to ``24 / COLUMNS - 1`` of the column groups;
* every ROM entry unpacks to its block column's line, rotation and edge
  index, and every free entry is zero;
* a cycle-by-cycle run of rules 1 to 4 over six iterations never reads a
  pending column other than through the bypass and never writes a column
  that the layer has not read;
* the cycles per iteration from that run repeat, and agree with a count made
  layer pair by layer pair from the assignment.

Pipeline
~~~~~~~~

In the read stage, each slot reads its line through port A of the bank
being decoded and rotates it into row order. The shifter writes the
rotation in base 3, because every Z is a multiple of 27, and each of its four
levels is a three-way select per lane. The first level rotates the three
blocks of 27 lanes by the multiple of 27 and repeats them with period Z. The
other three rotate all 81 lanes by the rest below 27, one digit per level.
For Z = 54 the first level's output is not periodic over 81 lanes, but an
output lane below 54 never reads past lane 80, so the wrap at 81 does not
reach it. The old message of each edge is expanded
from the layer's row (0 in the first iteration) and subtracted with
saturation. ``kd_ldpc_read`` folds the new magnitudes of each lane into its
two minima and first edge one slot after the other, and collects the signs
and the parity of the hard decisions as read. At the last group of a layer
it scales the minima and forms the message signs, the new row goes into the
message RAM, and the write stage takes the old and the new row.

In the write stage, each slot reads its line again through port B. The line
still holds the value that the read stage saw, because the scoreboard holds
off every other read of it until the write. The old and new messages are
expanded in row order and rotated into codeword order by one shifter of
14-bit lanes, each message as a sign and a 6-bit magnitude. The slot then
forms ``Q = sat8(L - R_old)`` and ``L = sat8(Q + R_new)``, exactly as the
read stage did, writes the lanes below Z and notes whether any hard decision
changed. Both stages add a message in sign and magnitude by inverting the
magnitude and setting the adder's carry input, so no message is negated on
its own.

Group ``k`` of layer ``m`` is written in cycle ``T + 1 + k``, where ``T`` is
the cycle of the layer's last read group. A read that names a line written
in the same cycle takes the written value through a bypass within its slot,
selected by comparing the two lines, so it issues without a stall. The
scoreboard keeps one pending bit per slot and line.

The longest path starts at the write stage's counters, runs through the
schedule ROM, port B, the message expansion, the write shifter and the two
saturating additions, then through the bypass, the read shifter, the
subtraction, the minima of the slots and the 3/4 scaling into the message
RAM and the write stage's rows. Neither stage is split further.

Stopping and iteration count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read stage collects whether any row check of the iteration failed and
hands the flag on with the last group of layer ``M - 1``. The write stage
collects the changed hard decisions. With the last write group of layer
``M - 1`` the decoder applies the stop rule of "Stopping", and on a stop it
raises ``done`` in the next cycle with ``parity_ok`` 1 and clears the read
stage, the write stage and the scoreboard. The read stage starts the next
iteration before the decision, but its first layer reaches the write stage
only after the decision, so a stop leaves the banks as the stopping
iteration wrote them. The read stage issues no group beyond the last layer
of the iteration at the cap.

When the iteration at the cap ends without the stop rule, the decoder runs a
check pass from the next cycle on. The read stage reads the groups of every
layer again, one per cycle, without storing messages or starting the write
stage, and evaluates each row on the final hard decisions. The pass ends
with the first layer that has a failing row (``parity_ok`` 0) or after the
last layer (``parity_ok`` 1), and ``done`` follows in the next cycle.
``iterations`` is the cap in both cases.

Cycles
~~~~~~

The cycles per iteration ``C`` of a code are the cycles from the first read
group of one iteration to the first read group of the next, by rules 1 to 4,
once every iteration repeats the one before. The generator runs six
iterations cycle by cycle and stops with an error unless iterations 2 to 5
take the same count and every iteration, the first included, ends (issues
the last write group of its last layer) ``C`` cycles after the one before.
The first iteration also takes ``C`` cycles for every code. ``C`` is the sum
of ``max(G(m - 1), G(m))`` over the layers, with layer ``M - 1`` before layer
0, which exceeds the issue groups only where a layer has fewer groups than
the one before it.

The table gives the issue groups and cycles per iteration that
``rtl/ldpc/gen_ldpc_rom.py`` prints and writes into
``LDPC_ITERATION_CYCLES_<COLUMNS>``.

``done`` comes about ``n C`` cycles after ``start``, where ``n`` is the
iteration count, plus a few cycles for the pipeline and the last layer's
write-back. A check pass adds at most the groups of one iteration.

.. list-table::
   :header-rows: 1

   * - Code
     - Groups per iteration, 4 columns
     - Cycles per iteration, 4 columns
     - Groups per iteration, 2 columns
     - Cycles per iteration, 2 columns
   * - 648 rate 1/2
     - 24
     - 24
     - 48
     - 48
   * - 648 rate 2/3
     - 24
     - 24
     - 48
     - 48
   * - 648 rate 3/4
     - 24
     - 24
     - 46
     - 47
   * - 648 rate 5/6
     - 24
     - 24
     - 44
     - 44
   * - 1,296 rate 1/2
     - 24
     - 24
     - 48
     - 48
   * - 1,296 rate 2/3
     - 24
     - 24
     - 48
     - 48
   * - 1,296 rate 3/4
     - 24
     - 24
     - 46
     - 48
   * - 1,296 rate 5/6
     - 24
     - 24
     - 44
     - 44
   * - 1,944 rate 1/2
     - 24
     - 24
     - 48
     - 48
   * - 1,944 rate 2/3
     - 24
     - 24
     - 48
     - 48
   * - 1,944 rate 3/4
     - 24
     - 24
     - 43
     - 44
   * - 1,944 rate 5/6
     - 20
     - 20
     - 40
     - 40

The same orders would take more cycles if a write reached the reads only
from the next cycle, 30 per iteration for 1,944 bits at rate 1/2 with 4
columns and 35 for 648 bits at rate 1/2. The generator prints this figure
for every code in its last column.

The core testbench (``dv/unit/ldpc_core``, run by ``make test``) prints the
cycles from ``start`` to ``done`` of every job, and fails a job in which an
iteration after the first does not end exactly ``LDPC_ITERATION_CYCLES``
cycles after the one before. Every code matches the generator's figure in
both builds. A 1,944-bit codeword at rate 1/2 that stops after 5 iterations
takes 125 cycles in the access-point build and 249 in the station build, and
no job takes more than 133 cycles for 5 iterations in the access-point
build. One at rate 5/6 that stops after 4 iterations takes 86 and 171 cycles.
The check pass adds up to one more reading of the layers: a 1,944-bit
codeword at rate 1/2 with a cap of 1 takes 51 cycles in the access-point
build and 101 in the station build when its decisions hold, and 31 and 61
when the pass stops at a failing layer after layer 0. The testbench fails a
1,944-bit job of 5 iterations in the access-point build that takes more than
150 cycles.

Output
------

The information bits of codeword ``i`` are the hard decisions of positions
0 to ``K - shorten(i) - 1``, sent in that order. Codewords leave in order, and
the bits of the whole data field form one continuous stream (SERVICE, PSDU,
padding) on ``kd_bit_if`` in beats of 1 to 32 bits, with ``last`` on the final
beat of the last codeword.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``COLUMNS``
     - parameter
     - Block columns the decoder processes per cycle: 4 in the access-point
       build, 2 in the station build.
   * - ``unit``
     - ``kd_unit_if.unit``
     - ``enable``, ``flush`` and ``idle``. With ``enable`` low every register
       holds, ``in.ready`` is low and no beat or status pulse is shown.
   * - ``cfg``
     - in
     - ``ldpc_iteration_cap`` of each width, taken with the first beat.
   * - ``sig_result``
     - ``kd_sig_if.sink``
     - ``ctx.ldpc_params``, ``ctx.rate``, ``ctx.bw`` and ``ctx.tag``, taken
       with the first beat of a PPDU.
   * - ``in``
     - ``kd_llr_if.dst``
     - Demapper LLRs of the data field in coded-bit order, 1 to 8 per beat
       (``count``), ``llr[0]`` first. The stream of a PPDU holds exactly
       ``n_avbits`` LLRs.
   * - ``out``
     - ``kd_bit_if.src``
     - Information bits, 1 to 32 per beat, first bit in bit 0. ``sig_mode``
       is 0, ``tag`` is ``ctx.tag`` and ``last`` marks the final beat of the
       PPDU. There is no ``ready``, so ``kd_mpdu`` must take every beat.
   * - ``status``
     - ``kd_ldpc_status_if.src``
     - One ``codeword_done`` pulse per decoded codeword, with ``parity_ok``,
       ``iterations`` and ``tag``.

A PPDU starts with the first beat that ``kd_ldpc`` takes while it is idle.
The context must be valid in that cycle and may change after it. The
iteration cap is the field of ``cfg.ldpc_iteration_cap`` that
``width_index(ctx.bw)`` selects (2, 4, 8 and 1 MHz in turn).
Once the last LLR of a PPDU is taken, ``in.ready`` stays low until the last
beat of the PPDU has left, so the first beat of the next PPDU always finds
the unit idle.

``kd_ldpc`` holds no logic of its own, only the four instances below, and the
layout flow places each of them as a block of its own.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``u_handoff``
     - ``kd_ldpc_handoff``
     - PPDU context, bank states, decoder start, status pulse and
       ``unit.idle``
   * - ``u_assemble``
     - ``kd_ldpc_assemble``
     - Holding register, line registers, constant and repetition lines
   * - ``u_core``
     - ``kd_ldpc_core``
     - Posterior banks and the decoder
   * - ``u_output``
     - ``kd_ldpc_output``
     - Drain pointer, held column and beat register

Filling a bank
--------------

``kd_ldpc_assemble`` negates each beat and places it in the cycle it is
taken. A cursor gives the place of the next LLR as a range, a block column,
a lane and the LLRs already taken in the range. The ranges of codeword ``i``
follow one another:

.. list-table::
   :header-rows: 1

   * - Range
     - LLRs
     - First place
   * - Information
     - ``K - shorten(i)``
     - block column 0, lane 0
   * - Kept parity
     - ``L_LDPC - K - puncture(i)``
     - block column ``K / Z``, lane 0
   * - Repeated information
     - ``min(repeat(i), K - shorten(i))``
     - block column 0, lane 0
   * - Repeated parity
     - the rest of ``repeat(i)``
     - block column ``K / Z``, lane 0

Empty ranges are skipped. The repeated ranges walk the transmitted positions
a second time, so they skip the shortened and punctured positions. Because
``repeat(i)`` is at most the transmitted bits of the codeword, no position is
repeated twice and the cursor has no wrap. The bound checker asserts this for
each beat that is placed. The cursor counts lanes up to Z and block columns,
so no position needs a division.

A beat is cut into runs, each ending where its line, its range or the beat
ends. The first run continues the current line from the cursor's lane, and
each later run starts a line at lane 0. A run that reaches the end of its line
or range seals the line. Since the information and kept parity ranges hold
at least 8 LLRs, a beat seals at most three lines and then opens a line of
the next codeword. An example is a beat that ends a parity column, ends the
kept parity range a few lanes into the next column and ends the codeword
with a short repetition.

Four line registers of 81 lanes are used in order as a ring. One gathers the
current line and the others hold sealed lines until the port takes them.
Each lane of a line register chooses among the 8 LLRs of the beat and among
no other values. ``in.ready`` is high while the line registers can take every
line that a beat of 8 LLRs would seal at the cursor, counting the line that
the port writes in the same cycle, so it does not depend on the beat itself.
The number of lines that such a beat would seal is counted a cycle early, at
the cursor and codeword that the current beat leaves, and kept in a register,
because counting it from the PPDU's context within the cycle misses the port
budget of the assembly's layout block. The count is needed only while a line
is sealed. That is never the case in the cycle after a PPDU's first beat, in
which the context is taken and the early count is still that of the last
PPDU. With no sealed line, the port decides on writing the first run of a beat
(item 2 below) from ``in.valid`` and the cursor alone, because ``in.ready`` is
then high whenever the cursor has LLRs left to place.
A beat that ends one codeword and starts the next one is placed in one cycle.
The lines of the next codeword wait in the line registers until the codeword
before them is complete and its bank is free, and the input stalls only when
the line registers are full.

The line port takes one line per cycle, with a lane mask, at the place that
``LDPC_PLACE_<COLUMNS>`` gives for its block column. It has three users:

.. list-table::
   :header-rows: 1

   * - User
     - Lines
     - Data
   * - LLR line
     - each block column of the information and kept parity ranges, from
       lane 0 to the last lane reached
     - the negated LLRs
   * - Repetition line
     - each block column of the repeated ranges, from lane 0 to the last lane
       reached
     - the line read through ``fill_read`` plus the negated LLRs, saturated
       to [-127, 127]
   * - Constant line
     - the shortened positions (``K - shorten(i)`` to ``K - 1``) and the
       punctured positions (the last ``puncture(i)``), whole lines and one
       partial line at the low end of each range
     - +127 for shortened positions, 0 for punctured ones

The port takes, in this order of priority:

1. the oldest sealed line, unless it closes a codeword whose constant lines
   are not all written;
2. when no sealed line waits, the line that the first run of the current beat
   seals, merged with the line register in the same cycle, with the same
   exception;
3. the next constant line.

The constant lines are written from the top block column of each range
downward, the shortened range first. Those of codeword 0 may start in the
cycle after the PPDU's first beat, and those of a later codeword in the cycle
after the codeword before it is complete. The port writes only while the
handoff shows the filling bank free.

``codeword_complete`` is high in the cycle that the closing line is written,
with ``codeword_final`` and ``codeword_bits`` of that codeword. Because the
closing line waits for the constant lines, a bank is whole when it is handed
on. When the closing line is the only line that the last beat seals, it is
written in the cycle the beat is taken, and the decoder can start in that
cycle. At one beat of ``N_BPSCS`` LLRs per cycle, with
the filling bank free, the closing line does not wait for a constant line at
any width, MCS, aggregation bit, LENGTH of 0 to 511 and extra bit. A repeated
LLR adds to a posterior that holds one LLR, so the saturation is not reached,
and the bound checker asserts that too.

The codeword counts come from ``ctx.ldpc_params`` and the codeword index,
with one more shortened, punctured or repeated bit for each of the first
``*_extra`` codewords. The placing side and the writing side each keep a
codeword index, because the line registers can hold the end of one codeword
and the start of the next. The first beat of a PPDU is placed before the
handoff has registered the context, which is safe because it ends neither a
line nor a range. A flush or a reset empties the line registers and returns
both indexes, the cursor and the constant lines to the start of a PPDU.

Bank handoff
------------

The core holds two posterior banks, and ``kd_ldpc_handoff`` passes each one
from assembly to the decoder to the output and back:

.. list-table::
   :header-rows: 1

   * - Bank state
     - Owner
     - Left when
   * - free
     - assembly
     - the codeword in it is complete (``codeword_complete``)
   * - full
     - none
     - the decoder is free and this bank is next in codeword order
   * - decoding
     - decoder
     - ``done``
   * - decoded
     - output
     - the last information bit has been sent

Assembly fills the banks alternately, and the decoder and the output take
them in the same order, so every codeword is decoded exactly once and its
bits leave in codeword order. The handoff keeps three bank pointers (fill,
decode and drain) and the information-bit count and final flag of each bank
for the output. A reset or a flush sets every pointer to bank 0. The end of a
PPDU leaves them as they are, so the first codeword of the next PPDU goes
into the bank after the one that held the last codeword. The handoff drives
the following:

.. list-table::
   :header-rows: 1

   * - Signal
     - To
     - Meaning
   * - ``bank_free``
     - assembly
     - The bank at the fill pointer is free. The assembly writes only while it
       is high.
   * - ``fill_bank``
     - core
     - Bank of the line port. It is the fill pointer, except that it names
       the other bank while the fill pointer's bank is decoding, because that
       bank's first read port then serves the decoder. No write is
       redirected, since a decoding bank is never free.
   * - ``start``, ``start_bank``
     - core
     - Starts the decoder on the bank at the decode pointer when that bank
       is full, or in the cycle of its ``codeword_complete``, while the
       decoder has no job. The core takes a bank only from the cycle after
       ``start``, so the codeword's last line still reaches it through the
       line port.
   * - ``drain_bank``, ``drain_ready``
     - core, output
     - The drain pointer and whether its bank is decoded.
   * - ``start_allowed``
     - assembly
     - A new PPDU may open: the core is not busy and no beat is pending.

The decoder therefore starts in the cycle that writes a codeword's last line
if it is free, and otherwise in the cycle after the previous codeword's
``done``. The assembly writes the last line in the cycle that takes the beat
with the codeword's last LLR, or one cycle later when that beat seals two
lines. The start therefore depends on the beat combinationally, through the
assembly and the handoff.
When neither bank is free, the holding register fills and ``in.ready`` stays
low, which stalls pass 2 of the equalizer through the demapper.

Each ``done`` of the core gives one ``status.codeword_done`` pulse in the
next cycle, with the codeword's ``parity_ok`` and ``iterations`` and the PPDU
tag.

Output beats
------------

The output reads a decoded bank from the cycle after ``done`` on, one line per
cycle through the core's drain port, at the place that ``LDPC_PLACE_<COLUMNS>``
gives for each block column. It keeps the hard decisions of the column that
holds the next bit in a register and reads the column after it, so a beat
sees two block columns. A beat takes the next ``n`` bits of the
codeword, with

``n = min(32, bits left in the codeword, 2 Z - lane)``

where ``lane`` is the lane of the next bit. When no column is held, the beat
reads the column of its first bit and sees only that column, so the bound is
``Z - lane`` instead. This is the case for the first beat of every codeword,
which is why the first beat needs no cycle of its own and leaves two cycles
after ``done``.

For Z = 54 and 81 the first beat fits in column 0, and every beat but the
last of a codeword carries 32 bits, so a 1,620-bit codeword leaves in 51
cycles. For Z = 27 the first beat ends exactly at the end of column 0, the
next beat again finds no column held, and every beat but the last carries
the 27 bits of one block column. One line read per cycle cannot deliver more
than 27 bits per cycle at this Z, so a 540-bit codeword leaves in 20 cycles.

A beat never spans two codewords. The first beat of the next decoded bank
needs no held column, so it follows the last beat of the previous codeword
without a gap. The output raises ``drained`` with the last beat of a
codeword, and the handoff frees the bank at the end of that cycle.

Flush and idle
--------------

A flush drops the holding register, the codeword in assembly, every bank
state, the output's pointer and held column and the beat and status
registers, closes the PPDU and flushes the core. ``unit.idle`` is high when
no PPDU is open, no LLR is held, no beat or status pulse is pending and the
core is not busy. After a flush the unit is idle as soon as the core is, and
a new PPDU is taken only then. A reset has the same effect.

1 MHz channels
--------------

The decoder works at 1 MHz as at the other widths, with the layout that
``kd_sig`` computes from the 1 MHz N_CBPS and N_DBPS: 24 times the bits per
tone and its share at the code rate for MCS 0 to 9, and 12 and 6 for MCS 10.
MCS 10 sends each block of 12 coded bits twice, and the repetition combiner
ahead of the split between the decoders adds the two copies, so ``kd_ldpc``
takes the 12 combined LLRs of each symbol and knows nothing of the
repetition. The LLRs of a codeword then arrive over many symbols, up to 162
symbols for a 1,944-bit codeword at MCS 10, and the decoder idles between
them.

The longest 1 MHz LDPC PPDU is 511 bytes at MCS 10: 683 symbols and five
codewords of 1,944 bits at rate 1/2. The shortest ones puncture most of the
parity bits of a 648-bit codeword (a 1-byte PSDU at MCS 10 leaves 48 LLRs of
it). At the noise of ``unit/ldpc`` such a codeword runs to the cap and fails
its checks, in the bench as in the model.

The 1 MHz iteration cap resets to 11, as the 2 MHz cap does, for the same
reason. The slowest code is 1,944 bits at rate 1/2, 48 cycles per iteration
in the station build, and a codeword that reaches the cap with its checks
holding takes one more reading of its layers for the check pass, so the cap
of 11 costs at most 12 x 48 = 576 cycles of decoding. At 2 MHz the rest of
the receive path, from the last sample to the start of that decode and from
its end to the last byte, took 742 - 576 = 166 cycles (``make latency``, see
the known issues), which leaves 26 cycles against the 768-cycle limit, and a
cap of 12 took 790 cycles. At 1 MHz the last FFT window ends 128 cycles before
the last sample and drains in under 100 cycles, and a symbol holds at most 24
data tones, so the rest of the path is no longer than at 2 MHz and the cap of
11 meets the limit. The access-point build takes 24 cycles per iteration, 288
for the same codeword. No 1 MHz latency has been measured, because the 1 MHz
receive path is not in this tree yet; ``make latency`` at 1 MHz must confirm
the value.

Codewords of a PPDU that ends early
-----------------------------------

A codeword is counted by ``LDPC_CODEWORDS``, ``LDPC_FAILED`` and
``LDPC_ITERATIONS`` through its ``codeword_done`` report, which comes in the
cycle after its decode ends and before its first output beat. A flush drops
every codeword that has not been reported. ``kd_ctl`` flushes the decoder after
some terminal events, and a PPDU then counts exactly the codewords reported
before the flush. Codewords are decoded one at a time and in order, so these
are always codewords 0 to some ``n``.

.. list-table::
   :header-rows: 1

   * - Terminal event
     - Flush of ``kd_ldpc``
     - Codewords counted
   * - Good, or ``CTRL.RX_EN`` cleared during the PPDU
     - none
     - all N_CW
   * - Overflow after the computed end (back state DRAIN)
     - none
     - all N_CW
   * - Receiver-address filter on the first MPDU's address
     - 2 cycles after the ``kd_mpdu`` event in DATA, 1 in DRAIN
     - codeword 0 only
   * - Receiver-address filter on a later MPDU of an A-MPDU (the first with a
       good FCS)
     - 2 cycles after the ``kd_mpdu`` event in DATA, 1 in DRAIN
     - 0 to ``k``, and ``k + 1`` if it was reported before the flush
   * - Overflow before the computed end
     - 2 cycles after the ``kd_mpdu`` event
     - 0 to ``k``, and ``k + 1`` if it was reported before the flush
   * - Carrier loss
     - 1 cycle after the power report that decides it, 1 cycle before
       ``rx_end``
     - every codeword reported before the flush, see below

Here ``k`` is the codeword that holds the last bit of the PSDU word on which
``kd_mpdu`` raised the event: the word after the overflow word, or the
overflow word itself when it is the last word of its MPDU or of the PSDU, and
the last word of the judged MPDU for the address filter.

The address of an unaggregated PPDU is judged on PSDU word 2, which ends at
data-field bit 103, and that of an A-MPDU judged on its first MPDU on the
MPDU's word 2, which ends at bit 135. Codeword 0 carries every bit of a PPDU
of one codeword and at least 486 bits otherwise, so the deciding word lies in
codeword 0 and ends in its sixth beat at the latest. Beat ``b`` of codeword 0
leaves ``b + 1`` cycles after its report, ``kd_mpdu`` raises the event two
cycles after the beat (six when its start queue still holds beats of a BCC
PPDU before), and the flush follows two cycles later, so it comes at most 14
cycles after the report of codeword 0. Codeword 1 is decoded only after
codeword 0 and needs at least one iteration and the pipeline (more than 20
cycles with 4 columns, more than 40 with 2), so it is never counted.

After an overflow before the computed end or an address filter on a later
MPDU, codeword ``k + 1`` is counted when
its LLRs were complete and its decode ended before the flush, which depends on
its iterations and is not seen at the ports. Codeword ``k + 2`` is never
counted, because its bank is freed only by the last beat of codeword ``k``,
and filling and decoding it takes longer than the flush.

After carrier loss, a codeword is counted when its decode ended before the
flush. At the reset caps of ``LDPC_CFG`` every codeword whose coded bits all
lie in data symbols whose last sample came at least 770 cycles before
``rx_end`` has been reported, because the interface specification holds the
last byte of any PPDU to 768 cycles after its last sample, and a codeword's
report precedes its bytes. No codeword with a coded bit in a data symbol whose
last sample comes after ``rx_end`` is counted, because its LLRs are not
complete at the flush. A codeword whose last coded bit lies in a data symbol
between these two limits, at most one symbol before ``rx_end``, is counted
when its iterations let it finish before the flush.

Assertions
----------

``kd_ldpc_check`` is bound to the unit by ``kd_ldpc_bind``. It keeps its own
copy of the bank owners and codeword counters, built from the handoff events
alone (``codeword_complete``, ``start``, ``done`` taken by the handoff, and
the output's last beat of a codeword), and checks the following:

.. list-table::
   :header-rows: 1

   * - Group
     - Properties
   * - LLR handshake
     - A beat is held unchanged until taken, no beat is taken in reset, and
       a beat carries 1 to 8 LLRs.
   * - PPDU context
     - A PPDU asks for at least one codeword, every codeword keeps an
       information bit and more transmitted bits than one beat holds, and
       the LLRs taken never exceed ``n_avbits``.
   * - Bank ownership
     - The line port writes only a bank that assembly owns, never the bank
       being decoded or drained, and never names the bank being decoded,
       written or not. A codeword completes only in a bank that assembly
       owns, the decoder starts only a full bank or the one completing in
       that cycle while it is not busy, and the output reads only a decoded
       bank, never the one being decoded.
   * - Output reads
     - Every line that the output reads lies within the 24 block columns,
       and every beat ends inside its window (below ``2 Z`` with a held
       column, at most ``Z`` without).
   * - Order
     - Codewords are assembled up to ``n_cw``, started, decoded and drained
       once each and in codeword order, and at most two are between assembly
       and the end of their output.
   * - PPDU end
     - A PPDU has exactly one ``last`` beat, after all its codewords, and
       the PPDU closes only with it. No beat leaves while the unit is idle
       or outside a PPDU, and a beat carries 1 to 32 bits.
   * - Status
     - There is one status pulse per decoded codeword, and all of them have
       come by the ``last`` beat.
   * - Flush
     - The unit is idle within 32 cycles of a flush.

Every property is one clocked boolean expression, with the previous cycle
kept in registers of the checker, so that a formal tool can take the file
unchanged.

``kd_ldpc_handoff_check`` is bound to the unit by ``kd_ldpc_handoff_bind``. It
follows the banks with its own fill, decode and drain pointers, built from
``codeword_complete``, ``start``, ``done`` and ``drained`` alone, and checks the
handoff against the three units that use the banks and the line ports of the
core:

.. list-table::
   :header-rows: 1

   * - Group
     - Properties
   * - Ownership
     - ``bank_free`` shows the bank at the fill pointer and no other, and the
       line port writes only a bank that assembly owns. The decoder starts
       only the bank at the decode pointer, full or completing in that cycle,
       and while ``busy`` the core's ``decode_bank`` is the bank that it was
       given. ``drain_ready`` is high exactly when the bank at the drain
       pointer is decoded, and the output reads only that bank.
   * - One unit per bank
     - The fill port never names the bank being decoded, written or not, the
       output never reads it, and the fill port never writes the bank that the
       output reads.
   * - Line ports
     - The fill port and a slot never write the same (bank, column group) in
       one cycle, and no slot writes outside a job. A group of lines takes the
       slot's write while its bank is being decoded and drops any other, so
       either case would lose a write.
   * - Order
     - Codewords are started, decoded and drained in the order in which they
       complete, each exactly once, with at most one in the decoder and at most
       two between assembly and the end of their output. The counters are 4
       bits wide and compared modulo 16, which is exact with two in flight.
   * - Progress
     - A full bank starts within ``DECODE_CYCLES - 1`` enabled cycles and a
       decoded bank is drained within ``2 DRAIN_CYCLES - 4`` enabled cycles.
       ``DECODE_CYCLES`` bounds the enabled cycles from ``start`` to ``done``
       and ``DRAIN_CYCLES`` the beats of one codeword, and the checker asserts
       both.

In simulation ``DECODE_CYCLES`` is 4,096, the job bound of
``kd_ldpc_core_check``, and ``DRAIN_CYCLES`` is 51, the beats of a 1,620-bit
codeword, so a full bank starts within 4,095 enabled cycles and a decoded bank
is drained within 98. Cycles with ``unit.enable`` low are not counted, because
every register of the unit holds in them.

Proof
~~~~~

The SymbiYosys proof ``dv/formal/ldpc/ldpc_handoff.sby`` proves every property
of ``kd_ldpc_handoff_check`` on ``kd_ldpc_handoff`` and ``kd_ldpc_banks`` as
they are, with the ``abc pdr`` engine, which gives an unbounded proof. The
harness ``kd_ldpc_handoff_formal`` replaces the assembly, the decoder and the
output by free environments that keep the rules of their ports:

* The assembly writes the line port, with any group, line and lanes, only in
  an enabled cycle without a flush while ``bank_free`` is high, raises
  ``codeword_complete`` only with a write, and opens a PPDU only while
  ``start_allowed`` is high and no PPDU is open. Codewords complete in any
  number and at any rate.
* The decoder is busy from the cycle after ``start`` until the cycle before
  ``done``, which comes 2 to ``DECODE_CYCLES`` enabled cycles after
  ``start``. It keeps the start bank in ``decode_bank``, may write any group in
  any busy cycle and drops its job on a flush, as ``kd_ldpc_decode`` does.
* The output reads the bank at the drain pointer in every enabled cycle
  without a flush in which ``drain_ready`` is high, and raises ``drained``
  with read 1 to ``DRAIN_CYCLES`` of the codeword, as ``kd_ldpc_output`` does.

Reset, flush and ``enable`` are free in every cycle, and the posteriors are
held at zero, which no property reads. For the same reason the proofs read a
stand-in of ``kd_clock_gate`` (``dv/formal/ldpc/kd_clock_gate_formal.sv``) that
passes the clock to every bank line, which keeps the proof on one clock. The
line write enables, which open the gates in the design, are what the
properties check. The harness also asserts, for each
(bank, column group), that every write of the fill port and of a slot reaches
the group of lines that it names, through the select of ``kd_ldpc_lines``.

The proof runs with ``DECODE_CYCLES`` 4, ``DRAIN_CYCLES`` 6, four column groups
and 3-bit codeword counters. The handoff holds only the state of each bank,
three pointers and a decoding flag, and no count or width that depends on these
sizes, which decide only how the events of the units interleave. A second
bank can reach the output three cycles after the first, so with a drain of 6
beats a decoded bank also waits behind another, which a drain of 3 would not
show. The cover run ``ldpc_handoff_cover.sby`` (28
steps, ``smtbmc``) shows that the environment reaches a start in the cycle of
completion, a full bank behind a busy decoder, both banks decoded, a decode
and a drain together, a fill write and a slot write in the same cycle, a flush
during a job, each progress bound exactly and a wrap of the codeword counters.

A second proof, ``ldpc_handoff_output.sby``, puts ``kd_ldpc_output`` as it is
in place of the output's environment, with ``DRAIN_CYCLES`` 4. The assembly
then completes codewords only inside an open PPDU and up to its final one, of 1
to 100 information bits within the ``K`` of the code in the PPDU context. It
proves the same properties, among them that the output drains each of these
codewords in at most four beats, in order and only from a decoded bank.
``make formal`` runs the three, which take about a minute of CPU time together.

The progress bounds were also proven with the decode and drain lengths 5 and
8, 3 and 9, and 8 and 3, by editing the parameters of the harness, and at each
of these sizes and at 4 and 6 a bound one cycle shorter failed. That the
formulas hold at 4,096 and 51 is checked in simulation by the same checker,
not proven.

The proof takes the rules of the assembly, the decoder and the output as
given. Simulation checks them on the real units: ``a_write_free_bank`` of
``kd_ldpc_assemble_check``, the job and line-writer properties of
``kd_ldpc_core_check``, and ``a_decode_within``, ``a_drain_within`` and
``a_slot_in_job`` of this checker.
