MPDU unit
=========

``kd_mpdu`` turns the decoded data bits of a PPDU into MPDUs on the AXI4-Stream
port. It takes the bits from the Viterbi decoder or from the LDPC decoder,
descrambles them, realigns them into PSDU words of four bytes, frames the
MPDUs word by word (one PSDU for aggregation 0, delimited subframes for
aggregation 1), checks each FCS, applies the early receiver-address filter,
and writes the MPDUs with their status into a 4 KiB buffer that the MAC
drains.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``unit``
     - in/out
     - enable, flush, tag (the PPDU sequence number), idle
   * - ``cfg``
     - in
     - ``ra_filter_enable`` and ``mac_address``
   * - ``sig_result``
     - in
     - ``ctx.aggregation`` and ``ctx.length``
   * - ``bits``
     - in
     - bits from ``kd_vit``, taken only with ``sig_mode`` clear
   * - ``ldpc_bits``
     - in
     - bits from ``kd_ldpc``, taken only with ``sig_mode`` clear
   * - ``axis``
     - out
     - MPDU stream, one MPDU per packet
   * - ``event_out``
     - out
     - EV_RA_FILTER, EV_OVERFLOW or EV_DONE with the PPDU tag

Only one of the two bit ports carries a PPDU. Either port brings the data
field as one continuous stream in air order, in beats of 1 to 32 bits with
bit 0 first and ``last`` on the final beat. A beat is taken in every cycle
in which the unit is enabled, so neither port has a ready. The unit needs no
data field length from the context, because ``last`` ends the stream
(``ctx.n_data_bits`` gives it for either coding).

The PPDU context (aggregation, LENGTH, tag, RA filter enable and address) is
latched when the unit takes the first data beat of the PPDU, so a later
detection does not disturb a PPDU that is still draining. The context must
hold from that beat's arrival until the unit takes it (see Start queue).

Start queue
-----------

A PPDU's first data beat may arrive in any cycle after the last beat of the
PPDU before it, on either port. The descrambler, realigner and framer work on
one PPDU at a time, and after the last beat of a PPDU the realigner may need
one more cycle for its last word and the framer up to three more for its last
write and event. A first beat that arrives before then waits in the start
queue (``kd_mpdu_queue``, 8 beats), and the beats behind it queue up too,
because neither bit port has a ready. The queue hands one beat per cycle to
the descrambler. A first beat leaves it only when the realigner and the framer
are free, at most 5 cycles after the last beat of the PPDU before it has left
the queue, and every other beat at once. When the queue is empty a beat passes
straight through in the cycle it arrives, so a PPDU that starts on a free unit
is not delayed.

The queue fills only while a first beat waits, by at most 4 beats for each
PPDU, and empties by one beat in every cycle without an arriving beat. It
therefore holds two PPDUs that follow each other with no free cycle at all,
and any number whose starts are each preceded by 4 cycles without a beat.
``kd_ldpc`` leaves more than that between its PPDUs, because it decodes the
next PPDU's first codeword before sending its first beat, and ``kd_vit`` leaves
more than that between the data fields of two PPDUs. The checker asserts that
no beat is ever dropped (``a_queue_no_loss``) and that a first beat leaves the
queue only for a free realigner and framer (``a_first_beat_when_free``).
``unit.idle`` is high only while the queue is empty.

Bits to words
-------------

The first seven bits of the SERVICE field are zero before scrambling, so the
received bits are the scrambler state and are used as the seed. From the
eighth bit on, the descrambler (x^7 + x^4 + 1) runs from that state, which is
carried from beat to beat and across LDPC codewords, so the seed may arrive
over several beats. The SERVICE field (``kd_pkg::SERVICE_BITS``) is dropped.
The descrambler is combinational and works on a whole beat in the cycle it
arrives.

The realigner appends the PSDU bits of each beat behind the bits it holds
from earlier beats (at most 31, so 63 bits in all) and sends a word of
32 bits as soon as it has one. Byte 0 of a word is in bits 7:0, and word
``n`` holds PSDU bytes ``4n`` to ``4n + 3`` whatever the beat sizes and the
codeword boundaries. At the end of the stream the whole bytes that are left
leave as one partial word with their byte count, and the bits after the last
whole byte are dropped. The realigner sends one word per cycle. When the last
beat completes a word and leaves at least one more byte, that byte's word
follows a cycle later. The first beat of a PPDU never yields a word, because
it ends at most 24 bits into the PSDU. A PPDU whose whole data field is one
beat sends its word a cycle later, so no word comes with the start of a PPDU.

Framing
-------

With aggregation 0 the LENGTH bytes form one MPDU. With aggregation 1 every
delimiter and every MPDU starts on a 4-byte boundary of the PSDU, so each word
holds one delimiter or bytes of one MPDU:

.. list-table::
   :header-rows: 1

   * - Delimiter bits (air order)
     - Field
   * - 0
     - EOF
   * - 2 to 3
     - MPDU length bits 13:12
   * - 4 to 15
     - MPDU length bits 11:0
   * - 16 to 23
     - CRC-8 over bits 0 to 15 (x^8 + x^2 + x + 1, preset to ones, output
       complemented, c7 in bit 16)
   * - 24 to 31
     - signature 0x4E

A delimiter is valid when its CRC and its signature are good. A valid
delimiter with a nonzero length starts an MPDU, and the subframe index counts
these MPDUs from 0. A valid delimiter with length 0 is skipped, and with EOF
set it ends delivery for the PPDU. An invalid delimiter starts a scan that
tests each following word as a delimiter, and the next MPDU found is flagged
as resynchronized. A partial word at the end of the PSDU holds no delimiter.
After an MPDU, the bytes of its last word past its length are skipped and the
next word is parsed as a delimiter.

An MPDU takes up to four bytes per word. The FCS CRC-32 advances over those
bytes in one cycle, and each MPDU is checked with the CRC-32 residue
(0xDEBB20E3 after the FCS). An MPDU shorter than four bytes has a bad FCS.
The latest word of an MPDU is held until the next word of the same MPDU
arrives, and is then written as a full beat. A word that completes the
MPDU's length is written in the next cycle as the last beat, with ``tkeep``
for the bytes it holds. Because the word after it is a delimiter or lies past
the PSDU, the framer writes at most one word per cycle.

Receiver-address filter
-----------------------

``cfg.ra_filter_enable`` is latched with the PPDU context. The filter reads
the frame type from word 0 of an MPDU and its first address from words 1 and
2. ``cfg.mac_address[7:0]`` is compared with byte 4. An address passes if it
matches or has the group bit (bit 0 of byte 4) set, and so does every frame of
protocol version 1 or of the extension type (type 3, such as the S1G Beacon).
The first judgement of a PPDU is final.

With aggregation 0, and with aggregation 1 when the first PSDU word is a valid
delimiter with EOF set and a nonzero length, the first ten bytes of the first
MPDU are held in the buffer, uncommitted, until the address is known. The
frame type is read from word 0, and the address is judged when word 2, with
bytes 8 and 9, arrives. The MPDU is released if it passes. Otherwise the
uncommitted words are dropped, nothing of the PPDU is delivered and
EV_RA_FILTER is raised. Extension and protocol version 1 frames are released
after word 0. An MPDU that ends before byte 9 is released with its FCS result.
If the held word 1 finds the buffer full when word 2 arrives, the overflow
rule below applies and the address is not judged.

In any other A-MPDU, including one whose first MPDU was found by the scan,
nothing is held. The type and address of every MPDU are kept as its words pass,
and the first MPDU that closes with a good FCS and has at least ten bytes is
judged. If it fails, its close is still written, EV_RA_FILTER is raised with
that write, and the rest of the PPDU is dropped with no EV_DONE. An overflow
at that close takes precedence, and the address is not judged.

Output stream
-------------

.. list-table::
   :header-rows: 1

   * - tuser bits
     - Content
   * - 3:0
     - PPDU tag
   * - 9:4
     - subframe index (0 for aggregation 0)
   * - 10
     - aggregated
   * - 11
     - resynchronized
   * - 12
     - FCS good, last beat only
   * - 13
     - truncated, last beat only

Byte 0 of each word is in ``tdata[7:0]``. Only the last beat of a packet can
have a partial ``tkeep``. ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` hold
while ``tvalid`` is high and ``tready`` low. The stream side runs whatever the
unit enable, so the MAC can drain the buffer while the rest of the receiver
sleeps, and ``idle`` does not wait for the buffer to empty.

Buffer and overflow
-------------------

Words of data and status are stored in a one-read one-write RAM of 1,024
words (``kd_ram_1r1w``), followed by a four-word read FIFO ahead of the port.
A word can be written and another read in the same cycle, so the buffer
passes one word per cycle in and out. A read takes the word at the read
pointer whenever a committed word is waiting and the read FIFO, counting the
read on its way to it, has room. The read address is never the write address
of the same cycle, because the buffer never holds 1,024 words in the RAM when
a word is written. Words in the read FIFO and a read on its way to it count
as occupied, so the RAM and the FIFO together never hold more than 1,024 words
(4 KiB).

The buffer reports two room levels to the framer, counting the write of the
current cycle: ``room_word`` with at least two words free after it and
``room_close`` with at least one. A word is written normally only with
``room_word``. Without it the word goes into the spare word as the last beat
with truncated set and FCS good clear, whatever its place in the MPDU, the
rest of the PPDU is dropped and EV_OVERFLOW follows the write. Only such a word
ever takes the spare word, so every PPDU finds it free unless the previous one
overflowed and the MAC has read nothing since. Without ``room_close`` as well,
the word is dropped with the rest of the PPDU and EV_OVERFLOW is raised. No
later EV_DONE is raised for an overflowed PPDU. A flush that closes an MPDU
into the spare word raises no event. The cases as the MAC sees them are listed
in ``doc/interface.rst`` under Output buffer.

End of a PPDU
-------------

When the beat with ``last`` has been consumed, an MPDU that is still open
(a length running past the PPDU, or a PPDU cut short) is closed as truncated
with FCS bad, held bytes are released, and EV_DONE follows the last write.
A PPDU without a valid delimiter just raises EV_DONE. An MPDU whose delimiter
was received but none of its bytes is not delivered.

A flush closes an open MPDU as truncated and returns to idle within four
cycles, with no event. Bytes still in the pipeline when the flush arrives are
dropped, and these include the bytes of a word that the realigner has not
completed, so the truncated MPDU ends on a word boundary of the PSDU. Reset
empties the buffer.

Verification
------------

``dv/unit/mpdu/gen.py`` builds frames and A-MPDUs with the reference model
(``kdmodel.mac`` and ``kdmodel.coding``), scrambles them with random seeds and
writes the streams and the MPDUs that the model finds in them. ``tb_mpdu``
plays each stream on the port the case names and ``dv/unit/mpdu/check.py``
compares the recorded packets and events. The beats of a case are one of
these:

.. list-table::
   :header-rows: 1

   * - Beats
     - Port
     - Cases
   * - 1 to 8 bits, with gaps, enable drops and random sink stalls
     - ``bits``
     - unaggregated frames, the address filter, A-MPDUs, flushes, resets and
       the overflow cases
   * - 32 bits every cycle, in codewords of 1,604 and 1,603 information bits
       whose last beats are short
     - ``ldpc_bits``
     - a 400-byte PSDU in two codewords of 1,604 bits, an A-MPDU of 399 bytes
       in two codewords of 1,604 and 1,603 bits, A-MPDUs whose first
       delimiter spans the first two beats behind SERVICE, a corrupted
       delimiter length found again by the scan, the address filter, a PPDU
       of one beat, a PPDU cut short, a flush, and an overflow during the
       burst with a stalled sink
   * - 1 to 32 bits, in codewords or not
     - either
     - unaggregated frames and A-MPDUs

Sixteen ``ampdu_ra_`` cases run A-MPDUs with the address filter on, in
Viterbi and LDPC beats: a foreign and an own A-MPDU of one MPDU behind an EOF
delimiter and of four MPDUs, an own A-MPDU of five MPDUs whose first address
has a bit error (all five delivered, the first with a bad FCS), an own single
MPDU with the same error (dropped, as an unaggregated frame would be), a
foreign A-MPDU whose first MPDU fails its FCS, a foreign MPDU found by the scan,
and group-addressed and protocol version 1 A-MPDUs. ``gen.py`` applies the
filter rule of the interface to the expected MPDUs. Seven of them fail on the
framer without the A-MPDU filter.

Two cases send the SIG on ``bits`` with ``sig_mode`` set before the data, which
the unit must ignore. Four cases run back to back: the first three send
their data field every cycle and the next case starts as soon as the unit
reports idle, without waiting for the buffer to drain. The bench prints how
many cycles after the last bit each of them became idle and when the next
one started (2 to 4 and 4 to 6 cycles in the last run).

Nine ``contiguous_`` cases send PPDUs with no free cycle between them: the
next PPDU's first beat comes in the cycle after the last beat of the one
before. Three run on ``ldpc_bits`` with LDPC beats (32 bits every cycle, in
codewords), three on ``bits`` with Viterbi beats (1 to 8 bits, every cycle),
and three switch from an LDPC PPDU to BCC PPDUs, one of them dropped by the
address filter. The first LDPC PPDU ends with a beat that completes a word
and leaves one byte, so the realigner's extra cycle meets the next first beat.
``check.py`` gives each event and beat to the case of its tag. The bench
prints the largest number of beats the start queue held (6 of 8 in the last
run) and the longest wait of the framer after a last beat (5 cycles). On the RTL without the start queue, ``a_align_no_beat_in_tail`` fails at
the first of these cases, and with the checkers left out five of them end
with no terminal event and the bench's watchdog fails.

Two LDPC bursts run with a sink that never stalls, an
A-MPDU of 3,612 bytes whose last MPDU ends with the PSDU and a 511-byte PSDU.
In them the last beat of the PPDU must leave the port within 8 cycles of the
last input beat, which holds only if the buffer passes a word in and a word
out in every cycle. The limit counts from the cycle in which the last beat
leaves the start queue, which matters only for the bursts that end a
contiguous run. In the overflow cases the sink stalls until the event,
and ``gen.py`` applies the overflow rule of the interface to the expected
MPDUs word by word. Once the sink takes beats again, every held word must
leave one per cycle from the cycle that ``tready`` rises until the buffer is
empty, and the bench fails a case with an idle cycle in that drain (1,024
beats in each overflow case of the last run). The overflow word falls on the first, a middle and the
last word of an MPDU, on the only word of MPDUs of four and three bytes, and
on the truncated close of an MPDU that runs past the PSDU. Two cases keep the
sink stalled into the next PPDU, which then starts with one word free and with
none.

``kd_mpdu_check`` counts the PSDU bits that enter the realigner against the
bits of the words that leave it and the bits it holds. Every bit is in one of
them until the end of the stream, where fewer than eight are dropped. It also
checks that only the last word of a stream is partial, that no word comes with
the start of a PPDU, that at most one decoder sends in a cycle, that the start
queue drops no beat, and that the
buffer reads only committed words that have been written, never at the write
address of the same cycle.

The deaggregator and the buffer are proved together in
``dv/formal/mpdu/``, with a buffer of four words and a read FIFO of two, on
free words, enables, flushes, resets, sink stalls and the receiver-address
filter. The words follow the realigner's rule that only the last word of a
stream is partial. The environment keeps MPDUs short: the PPDU length and
every delimiter length are below 16 bytes, a PPDU holds fewer than 63 MPDUs,
and the PPDU tags rise without wrapping. The FCS, data word and address
registers are cut to free values, which only adds behaviour. Both proofs are
unbounded and run in ``make formal``.

.. list-table::
   :header-rows: 1

   * - Run
     - Method
     - Properties
   * - ``mpdu_order.sby``
     - k-induction, depth 6
     - MPDUs start in increasing order of PPDU tag and subframe index, and
       packets leave the port in that order. Every beat of a packet carries
       its packet's MPDU. The beats of every MPDU leave in the order they were
       written, none twice and none skipped, with ``tlast`` on the last. A
       watched MPDU, chosen freely, leaves a beat only if the framer wrote it
       and a last beat only if the framer closed it.
   * - ``mpdu.sby``
     - PDR
     - An open MPDU takes only its own words until it closes, status only on
       last beats, only the truncated last beat of the overflowing MPDU in the
       spare word, no MPDU left open once the framer is idle, the buffer never
       over-full, reads of committed words only and never at the write
       address, the stream held under backpressure, at most one terminal
       event per PPDU with its tag, and EV_DONE only after the last write.
   * - ``mpdu_cover.sby``
     - cover, depth 24
     - A full buffer, an overflow event, a truncated close into the spare
       word, a PPDU start on a full buffer, a rollback by the address filter,
       a second MPDU of one PPDU and an MPDU of a later PPDU at the port, and
       the watched MPDU's last beat. Each is reached within 10 cycles.

The induction holds only with the invariants in the ``KD_ORDER_PROOF`` part
of the harness, which relate the words held in the RAM, the returning read
and the read FIFO to the packet at the port and to the framer's state. Note
that a close is written a cycle after it is decided, when the framer may
already have taken the next delimiter, so the harness compares each write with
the framer's MPDU of the cycle before. The same properties are written as
concurrent assertions in ``kd_mpdu_check``, which runs in every unit and
top-level test. There, a table of started MPDUs
with the number of their PPDU stands in for the proof's rising tags, so the
checks hold across tag wraps.

For the beat order, the harness marks every word the framer writes with its
position in its MPDU and its last flag. The marks are kept in a shadow memory
and a shadow read FIFO that are written and read with the buffer's own
addresses, enables and FIFO pointers, so they follow the words through the
buffer. At the port the position of the head mark must equal the count of
beats of the current packet, and its last flag must equal ``tlast``. The
invariants tie the marks of the held words to one another, to the count at
the port and to the framer's next position. In ``kd_mpdu_check``
(``a_beat_in_order``) the marks are written at the write pointer, taken into
the checker's own read FIFO from the address before the read pointer when
the read returns, and compared with the port in the same way. That checker
does not see the read FIFO's pointers, so a fault inside the read FIFO alone
is caught by the proof only.
