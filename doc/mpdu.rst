MPDU unit
=========

``kd_mpdu`` turns the decoded data bits of a PPDU into MPDUs on the AXI4-Stream
port. It descrambles the bits, packs them into bytes, frames the MPDUs
(one PSDU for aggregation 0, delimited subframes for aggregation 1), checks
each FCS, applies the early receiver-address filter, and writes the MPDUs
with their status into a 4 KiB buffer that the MAC drains.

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
     - decoded bits, taken only with ``sig_mode`` clear
   * - ``axis``
     - out
     - MPDU stream, one MPDU per packet
   * - ``event_out``
     - out
     - EV_RA_FILTER, EV_OVERFLOW or EV_DONE with the PPDU tag

The PPDU context (aggregation, LENGTH, tag, RA filter enable and address) is
latched with the first data beat after the unit was idle, so a later
detection does not disturb a PPDU that is still draining.

Bits to bytes
-------------

The first seven bits of the SERVICE field are zero before scrambling, so the
received bits are the scrambler state and are used as the seed. From the
eighth bit on, the descrambler (x^7 + x^4 + 1) runs from that state. The
SERVICE field (``kd_pkg::SERVICE_BITS``) is dropped and the remaining bits are
packed least significant bit first. Bits after the last whole byte are
dropped.

Framing
-------

With aggregation 0 the LENGTH bytes form one MPDU. With aggregation 1 the
PSDU is parsed as delimiters on 4-byte boundaries:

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
set it ends delivery for the PPDU. An invalid delimiter starts a scan of the
following 4-byte words, and the next MPDU found is flagged as resynchronized.
After an MPDU, bytes up to the next 4-byte boundary are skipped.

Each MPDU is checked with the CRC-32 residue (0xDEBB20E3 after the FCS). An
MPDU shorter than four bytes has a bad FCS.

Receiver-address filter
-----------------------

With ``cfg.ra_filter_enable`` and aggregation 0, the first ten bytes of a
frame of protocol version 0 whose type is data, management or control are
held in the buffer, uncommitted, until the receiver address (bytes 4 to 9) is
known. ``cfg.mac_address[7:0]`` is compared with byte 4. The frame is released
if the address matches or has the group bit (bit 0 of byte 4) set. Otherwise
the uncommitted words are dropped, nothing of the PPDU is delivered and
EV_RA_FILTER is raised. Extension frames (type 3, such as the S1G Beacon) and
protocol version 1 frames are released after byte 0. A PSDU that ends before
byte 9 is released with its FCS result.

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

Words of data and status are stored in one single-port RAM of 1,024 words,
followed by a four-word read FIFO ahead of the port. Reads take the RAM cycles
that writes leave free. Words in the read FIFO and a read on its way to it
count as occupied, so the RAM and the FIFO together never hold more than 1,024
words (4 KiB). The latest word of an MPDU is held in a register and written
only when the next byte of the same MPDU arrives, or as the last beat when the
MPDU ends.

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

When the beat with ``bits.last`` has been consumed, an MPDU that is still open
(a length running past the PPDU, or a PPDU cut short) is closed as truncated
with FCS bad, held bytes are released, and EV_DONE follows the last write.
A PPDU without a valid delimiter just raises EV_DONE. An MPDU whose delimiter
was received but none of its bytes is not delivered.

A flush closes an open MPDU as truncated and returns to idle within four
cycles, with no event. Bytes still in the pipeline when the flush arrives are
dropped. Reset empties the buffer.

Verification
------------

``dv/unit/mpdu/gen.py`` builds frames with scapy, packs A-MPDUs, scrambles
them with random seeds and writes the streams and the expected MPDUs.
``tb_mpdu`` plays the streams with random beat sizes, enable gaps and sink
stalls, and ``dv/unit/mpdu/check.py`` compares the recorded packets and
events. In the overflow cases the sink stalls until the event, and
``gen.py`` applies the overflow rule of the interface to the expected MPDUs
word by word. The overflow word falls on the first, a middle and the last word
of an MPDU, on the only word of MPDUs of four and three bytes, and on the
truncated close of an MPDU that runs past the PSDU. Two cases keep the sink
stalled into the next PPDU, which then starts with one word free and with
none.

The deaggregator and the buffer are proved together in
``dv/formal/mpdu/``, with a buffer of four words and a read FIFO of two, on
free bytes, enables, flushes, resets, sink stalls and the receiver-address
filter. The environment keeps MPDUs short: the PPDU length and every
delimiter length are below 16 bytes, a PPDU holds fewer than 63 MPDUs, and the
PPDU tags rise without wrapping. The FCS, data word and address registers are
cut to free values, which only adds behaviour. Both proofs are unbounded and
run in ``make formal``.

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
       over-full, the stream held under backpressure, at most one terminal
       event per PPDU with its tag, and EV_DONE only after the last write.
   * - ``mpdu_cover.sby``
     - cover, depth 24
     - A full buffer, an overflow event, a truncated close into the spare
       word, a PPDU start on a full buffer, a rollback by the address filter,
       a second MPDU of one PPDU and an MPDU of a later PPDU at the port, and
       the watched MPDU's last beat. Each is reached within 20 cycles.

The induction holds only with the invariants in the ``KD_ORDER_PROOF`` part
of the harness, which relate the words held in the RAM, the returning read
and the read FIFO to the packet at the port and to the framer's state. The
same properties are written as concurrent assertions in ``kd_mpdu_check``,
which runs in every unit and top-level test. There, a table of started MPDUs
with the number of their PPDU stands in for the proof's rising tags, so the
checks hold across tag wraps.

For the beat order, the harness marks every word the framer writes with its
position in its MPDU and its last flag. The marks are kept in a shadow memory
and a shadow read FIFO that are written and read with the buffer's own
address, enables and FIFO pointers, so they follow the words through the
buffer. At the port the position of the head mark must equal the count of
beats of the current packet, and its last flag must equal ``tlast``. The
invariants tie the marks of the held words to one another, to the count at
the port and to the framer's next position. In ``kd_mpdu_check``
(``a_beat_in_order``) the marks are written at the write pointer, taken into
the checker's own read FIFO from the address before the read pointer when
the read returns, and compared with the port in the same way. That checker
does not see the read FIFO's pointers, so a fault inside the read FIFO alone
is caught by the proof only.
