#!/usr/bin/env python3
"""Write scrambled data-field streams and the expected MPDUs for tb_mpdu."""

import json
import random
import struct
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from kdmodel import coding, mac  # noqa: E402

SERVICE_BITS = 8
OWN = "02:00:00:00:00:01"
PEER = "02:00:00:00:00:99"
OTHER = "02:00:00:00:00:42"
EV_RA_FILTER, EV_OVERFLOW, EV_DONE, NO_EVENT = 3, 5, 6, 7
STALL_RANDOM, STALL_UNTIL_EVENT, STALL_NONE, STALL_KEEP = 0, 1, 2, 3
PORT_VIT, PORT_LDPC = 0, 1
# A chained case is a burst whose next case starts as soon as the unit reports idle, and a
# contiguous one is a burst whose next case starts in the cycle after its last beat
FEED_GAPS, FEED_BURST, FEED_CHAINED, FEED_CONTIGUOUS = 0, 1, 2, 3
MAX_BEAT_BITS = 32
# Information bits of the codewords in turn, as L_LDPC R less the shortened bits
CODEWORD_BITS = (1604, 1603)
# The 1,024 words count the read FIFO ahead of the port
BUFFER_WORDS = 1024


def qos_data(receiver, length, sequence=0):
    return mac.frame_with_length(receiver, PEER, length, sequence, fill=0x40)


def pv1_frame():
    body = bytes((0x01, 0x00)) + mac.mac_bytes(OTHER) + mac.mac_bytes(PEER) + b"pv1 body"
    return body + coding.fcs(body)


def expected_ampdu(psdu):
    """MPDUs that the model finds in an A-MPDU, those with no byte left out."""
    return [(mpdu, index, resync, ok, truncated)
            for index, resync, ok, truncated, mpdu in mac.parse_ampdu(psdu) if mpdu]


def ra_ampdu(psdu, mpdus, own):
    """Apply the receiver-address filter of the interface to an A-MPDU's expected MPDUs.

    An EOF first delimiter judges the first MPDU on its address and delivers nothing if it
    fails; otherwise the first MPDU with a good FCS and ten bytes is judged and delivered, and
    a foreign one ends delivery. Returns the MPDUs and whether the PPDU was filtered.
    """
    first = psdu[:4]
    if len(first) == 4 and mac.delimiter_valid(first):
        value = struct.unpack("<H", first[:2])[0]
        length = (((value >> 2) & 3) << 12) | ((value >> 4) & 0xFFF)
        if value & 1 and length:
            if mpdus and not mac.receiver_address_check(mpdus[0][0], own):
                return [], True
            return mpdus, False
    for position, (data, _, _, ok, _) in enumerate(mpdus):
        if ok and len(data) >= 10:
            if not mac.receiver_address_check(data, own):
                return mpdus[:position + 1], True
            break
    return mpdus, False


def fill_buffer(mpdus, held):
    """Apply the overflow rule of the interface to MPDUs written behind a stalled sink.

    Every word needs two free words, and a word that finds one ends its MPDU as truncated.
    Returns the MPDUs that leave, the words then held and whether the buffer overflowed.
    """
    out = []
    for data, index, resync, ok, truncated in mpdus:
        for word in range((len(data) + 3) // 4):
            free = BUFFER_WORDS - held
            if free >= 2:
                held += 1
                continue
            if free == 1:
                held += 1
                out.append((data[:4 * (word + 1)], index, resync, False, True))
            return out, held, True
        out.append((data, index, resync, ok, truncated))
    return out, held, False


def scramble(psdu, seed, pad_bits, rng):
    """SERVICE, PSDU and pad bits in air order, scrambled from the seed."""
    clear = np.concatenate([np.zeros(SERVICE_BITS, dtype=np.uint8), coding.bytes_to_bits(psdu),
                            np.array([rng.randrange(2) for _ in range(pad_bits)], dtype=np.uint8)])
    return [int(bit) for bit in clear ^ coding.scrambler_sequence(seed, len(clear))]


def beat_sizes(total, plan, codewords, rng):
    """Bit counts of the beats: Viterbi-like, random, or LDPC codewords of fixed beats."""
    sizes = []
    if plan in ("vit", "random"):
        widest = 8 if plan == "vit" else MAX_BEAT_BITS
        while sum(sizes) < total:
            sizes.append(min(rng.randrange(1, widest + 1), total - sum(sizes)))
        return sizes
    position = 0
    codeword = 0
    while position < total:
        length = min(codewords[codeword % len(codewords)], total - position)
        codeword += 1
        position += length
        while length > 0:
            width = rng.randrange(1, MAX_BEAT_BITS + 1) if plan == "ldpc_random" else MAX_BEAT_BITS
            sizes.append(min(width, length))
            length -= sizes[-1]
    return sizes


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    rng = random.Random(11)
    own = mac.mac_bytes(OWN)
    cases = []
    held_words = 0

    def add(name, psdu, aggregation, ra=0, stall=STALL_RANDOM, cut_bytes=None, flush_byte=None,
            reset_byte=None, plan="vit", feed=FEED_GAPS, sig=0, pad=None, codewords=CODEWORD_BITS,
            expected=None, event=None, seed=None):
        nonlocal held_words
        pad = rng.randrange(8) if pad is None else pad
        length = 0 if aggregation else len(psdu)
        sent = psdu if cut_bytes is None else psdu[:cut_bytes]
        stop = flush_byte if flush_byte is not None else reset_byte
        if expected is None:
            # A flush drops the bytes of a PSDU word that is not complete
            kept = sent if stop is None else sent[:stop - stop % 4]
            if aggregation:
                expected = expected_ampdu(kept)
                if ra:
                    expected, filtered = ra_ampdu(kept, expected, own)
                    if filtered:
                        event = EV_RA_FILTER
            else:
                truncated = len(kept) < len(psdu)
                expected = [] if not kept else [(kept, 0, False,
                                                 coding.fcs_ok(kept) and not truncated, truncated)]
                if ra and len(kept) >= 10 and not mac.receiver_address_check(kept, own):
                    expected = []
                    event = EV_RA_FILTER
        if event is None:
            event = NO_EVENT if (flush_byte is not None or reset_byte is not None) else EV_DONE
        if reset_byte is not None:
            expected = []

        # Behind a stalled sink the buffer fills from what an earlier kept case left
        if stall in (STALL_UNTIL_EVENT, STALL_KEEP):
            expected, held, overflowed = fill_buffer(expected, held_words)
            if overflowed:
                event = EV_OVERFLOW
            held_words = held if stall == STALL_KEEP else 0
        seed = rng.randrange(1, 128) if seed is None else seed
        bits = scramble(sent, seed, pad, rng)
        port = PORT_VIT if plan == "vit" else PORT_LDPC if plan.startswith("ldpc") \
            else rng.choice((PORT_VIT, PORT_LDPC))
        cases.append(dict(name=name, aggregation=aggregation, length=length, ra=ra, stall=stall,
                          flush_bit=-1 if flush_byte is None else SERVICE_BITS + 8 * flush_byte,
                          reset_bit=-1 if reset_byte is None else SERVICE_BITS + 8 * reset_byte,
                          port=port, feed=feed, sig=sig, plan=plan, codewords=codewords,
                          bits=bits, event=event,
                          mpdus=[dict(data=m.hex(), index=i, resync=int(r), fcs_ok=int(ok),
                                      truncated=int(t)) for (m, i, r, ok, t) in expected]))

    # Unaggregated frames
    good = qos_data(OWN, 100, 1)
    add("psdu_good_fcs", good, 0, sig=1)
    bad = bytearray(qos_data(OWN, 90, 2))
    bad[40] ^= 0x10
    add("psdu_bad_fcs", bytes(bad), 0)
    add("psdu_no_stall", qos_data(OWN, 61, 3), 0, stall=STALL_NONE)

    # Receiver-address filter
    add("ra_foreign_filtered", qos_data(OTHER, 60, 4), 0, ra=1)
    add("ra_own_passes", qos_data(OWN, 60, 5), 0, ra=1)
    add("ra_foreign_ack_filtered", mac.ack_frame(OTHER), 0, ra=1)
    add("ra_own_ack_passes", mac.ack_frame(OWN), 0, ra=1)
    add("ra_s1g_beacon_passes", mac.s1g_beacon(OTHER, 0x12345678, b"beacon"), 0, ra=1)
    add("ra_group_passes", qos_data("ff:ff:ff:ff:ff:ff", 48, 6), 0, ra=1)
    add("ra_pv1_passes", pv1_frame(), 0, ra=1)
    add("ra_filter_off_foreign", qos_data(OTHER, 40, 7), 0, ra=0)
    short = b"\x08\x00\x00\x00"
    add("ra_short_psdu_passes", short + coding.fcs(short), 0, ra=1)
    add("ra_ten_byte_foreign", qos_data(OTHER, 40, 8)[:10], 0, ra=1)
    add("ra_nine_byte_foreign", qos_data(OTHER, 40, 9)[:9], 0, ra=1)

    # A-MPDUs
    three = [qos_data(OWN, 100, 10), qos_data(OWN, 57, 11), qos_data(OWN, 203, 12)]
    add("ampdu_three", mac.build_ampdu(three, 420), 1, sig=1)
    add("ampdu_single_eof", mac.build_ampdu([qos_data(OWN, 77, 13)], 120), 1)
    corrupt = bytearray(mac.build_ampdu(three, 420))
    second = 4 + 100 + (-104 % 4)
    corrupt[second] ^= 0x40
    add("ampdu_resync", bytes(corrupt), 1)
    bad_fcs = bytearray(mac.build_ampdu(three, 420))
    bad_fcs[second + 20] ^= 0x01
    add("ampdu_bad_fcs", bytes(bad_fcs), 1)
    add("ampdu_eof_padding", mac.build_ampdu([qos_data(OWN, 30, 14), qos_data(OWN, 31, 15)], 160),
        1)
    run_past = mac.build_ampdu(three, 420)
    add("ampdu_length_past_end", run_past[:second + 60], 1)
    add("ampdu_no_valid_delimiter", bytes(rng.randrange(256) for _ in range(64)), 1)

    # PPDUs cut short
    add("psdu_cut_mid_mpdu", qos_data(OWN, 120, 16), 0, cut_bytes=70)
    add("ampdu_flush_mid_mpdu", mac.build_ampdu(three, 420), 1, flush_byte=150)
    add("psdu_flush_mid_mpdu", qos_data(OWN, 120, 17), 0, flush_byte=50)
    add("psdu_reset_mid_hold", qos_data(OTHER, 120, 18), 0, ra=1, reset_byte=6)
    add("psdu_after_reset", qos_data(OWN, 64, 19), 0)

    # Overflow under a stalled sink, the overflow word at each place in its MPDU
    big = [qos_data(OWN, 1600, 20 + i) for i in range(3)]
    add("overflow_mid_mpdu", mac.build_ampdu(big, 4900), 1, stall=STALL_UNTIL_EVENT)
    first = 2000
    at_close = 4 * BUFFER_WORDS - first
    before_spare = at_close - 4
    edge = [qos_data(OWN, first, 30), qos_data(OWN, at_close, 31), qos_data(OWN, 300, 32)]
    add("overflow_at_close", mac.build_ampdu(edge, 4700), 1, stall=STALL_UNTIL_EVENT)
    edge = [qos_data(OWN, first, 34), qos_data(OWN, before_spare, 35), qos_data(OWN, 300, 36)]
    add("overflow_first_word", mac.build_ampdu(edge, 4700), 1, stall=STALL_UNTIL_EVENT)
    for size in (4, 3):
        edge = [qos_data(OWN, first, 37), qos_data(OWN, before_spare, 38),
                bytes(range(0x60, 0x60 + size)), qos_data(OWN, 100, 39)]
        add(f"overflow_{size}_byte_mpdu", mac.build_ampdu(edge, 4400), 1,
            stall=STALL_UNTIL_EVENT)
    long_second = qos_data(OWN, 2400, 41)
    cut = mac.build_ampdu([qos_data(OWN, first, 40), long_second], 4500)[:4 + first + 4 + at_close]
    add("overflow_cut_close", cut, 1, stall=STALL_UNTIL_EVENT)

    # PPDUs that start on a buffer left full by the previous one
    edge = [qos_data(OWN, first, 42), qos_data(OWN, before_spare, 43)]
    add("fill_to_spare_word", mac.build_ampdu(edge, 4200), 1, stall=STALL_KEEP)
    add("start_on_spare_word", qos_data(OWN, 80, 44), 0, stall=STALL_UNTIL_EVENT)
    edge = [qos_data(OWN, first, 45), qos_data(OWN, before_spare, 46), qos_data(OWN, 300, 47)]
    add("overflow_kept_full", mac.build_ampdu(edge, 4700), 1, stall=STALL_KEEP)
    add("start_on_full_buffer", qos_data(OWN, 80, 48), 0, stall=STALL_UNTIL_EVENT)
    add("after_overflow", qos_data(OWN, 80, 33), 0)

    # LDPC streams: 32-bit beats every cycle, codewords of 1,604 and 1,603 information bits
    add("ldpc_psdu_two_codewords", qos_data(OWN, 400, 50), 0, plan="ldpc", feed=FEED_BURST, pad=0,
        codewords=(1604,))
    # Two codewords of exactly 1,604 and 1,603 bits: SERVICE, 399 bytes and 7 pad bits
    add("ldpc_ampdu_two_codewords", mac.build_ampdu([qos_data(OWN, 210, 59),
                                                     qos_data(OWN, 177, 49)], 399), 1,
        plan="ldpc", feed=FEED_BURST, pad=7)
    ldpc_three = [qos_data(OWN, 700, 51), qos_data(OWN, 93, 52), qos_data(OWN, 302, 53)]
    add("ldpc_ampdu_codewords", mac.build_ampdu(ldpc_three, 1200), 1, plan="ldpc",
        feed=FEED_BURST)
    add("ldpc_ampdu_delimiter_spans_beats",
        mac.build_ampdu([qos_data(OWN, 41, 54), qos_data(OWN, 66, 55)], 132), 1, plan="ldpc",
        feed=FEED_BURST)
    corrupt = bytearray(mac.build_ampdu(ldpc_three, 1200))
    second = 4 + 700
    corrupt[second + 1] ^= 0x21
    add("ldpc_ampdu_length_corrupt_resync", bytes(corrupt), 1, plan="ldpc", feed=FEED_BURST)
    add("ldpc_ra_foreign_filtered", qos_data(OTHER, 200, 56), 0, ra=1, plan="ldpc",
        feed=FEED_BURST)
    add("ldpc_ra_own_passes", qos_data(OWN, 200, 57), 0, ra=1, plan="ldpc", feed=FEED_BURST)
    add("ldpc_single_beat_psdu", bytes((0x08, 0x01, 0x02)), 0, plan="ldpc", feed=FEED_BURST,
        pad=0)
    add("ldpc_ack_one_codeword", mac.ack_frame(OWN), 0, ra=1, plan="ldpc", feed=FEED_BURST)
    add("ldpc_cut_mid_mpdu", qos_data(OWN, 300, 58), 0, cut_bytes=211, plan="ldpc",
        feed=FEED_BURST)
    add("ldpc_flush_mid_mpdu", mac.build_ampdu(ldpc_three, 1200), 1, flush_byte=500,
        plan="ldpc", feed=FEED_BURST)
    big = [qos_data(OWN, 1500, 60 + i) for i in range(4)]
    add("ldpc_overflow_burst", mac.build_ampdu(big, 6100), 1, stall=STALL_UNTIL_EVENT,
        plan="ldpc", feed=FEED_BURST)
    add("ldpc_after_overflow", qos_data(OWN, 120, 64), 0, plan="ldpc", feed=FEED_BURST)
    long = [qos_data(OWN, 1400, 65), qos_data(OWN, 900, 66), qos_data(OWN, 1300, 67)]
    add("ldpc_ampdu_burst_no_stall", mac.build_ampdu(long, 3612), 1, stall=STALL_NONE,
        plan="ldpc", feed=FEED_BURST)
    add("ldpc_psdu_burst_no_stall", qos_data(OWN, 511, 68), 0, stall=STALL_NONE, plan="ldpc",
        feed=FEED_BURST)

    # Beats of 1 to 32 bits on either port
    for number in range(4):
        add(f"random_beats_psdu_{number}", qos_data(OWN, rng.randrange(24, 500), 70 + number), 0,
            plan="random", feed=rng.choice((FEED_GAPS, FEED_BURST)))
    for number in range(4):
        mpdus = [qos_data(rng.choice([OWN, OTHER]), rng.randrange(30, 400), 80 + j)
                 for j in range(rng.randrange(1, 5))]
        size = sum(4 + len(m) + (-len(m) % 4) for m in mpdus) + 4 * rng.randrange(0, 4)
        add(f"random_beats_ampdu_{number}", mac.build_ampdu(mpdus, size), 1, plan="ldpc_random",
            feed=FEED_BURST)

    # Random A-MPDUs under random stalls
    for number in range(6):
        mpdus = [qos_data(rng.choice([OWN, OTHER]), rng.randrange(30, 300), 40 + j)
                 for j in range(rng.randrange(1, 5))]
        size = sum(4 + len(m) + (-len(m) % 4) for m in mpdus) + 4 * rng.randrange(0, 4)
        add(f"ampdu_random_{number}", mac.build_ampdu(mpdus, size, eof_single=bool(number % 2)), 1)

    # PPDUs back to back: each next one starts in the first cycles that the unit is idle
    add("back_to_back_ldpc_psdu", qos_data(OWN, 203, 90), 0, stall=STALL_NONE, plan="ldpc",
        feed=FEED_CHAINED)
    pair = [qos_data(OWN, 150, 91), qos_data(OTHER, 77, 92)]
    add("back_to_back_ldpc_ampdu", mac.build_ampdu(pair, 256), 1, stall=STALL_NONE, plan="ldpc",
        feed=FEED_CHAINED)
    add("back_to_back_vit_psdu", qos_data(OWN, 61, 93), 0, stall=STALL_NONE, plan="vit",
        feed=FEED_CHAINED)
    add("back_to_back_ldpc_last", qos_data(OWN, 97, 94), 0, stall=STALL_NONE, plan="ldpc",
        feed=FEED_BURST)

    # One byte left at the end of the stream, with no pad bits: after a last beat that completes
    # a word (101 bytes in 32-bit beats end with a 16-bit beat), and as the whole data field.
    # Their scrambler seeds are fixed, so that the random draws of the cases above are kept.
    add("ldpc_tail_one_byte", qos_data(OWN, 101, 95), 0, stall=STALL_NONE, plan="ldpc",
        feed=FEED_BURST, pad=0, codewords=(1604,), seed=0x5D)
    add("ldpc_one_byte_psdu", bytes((0x08,)), 0, stall=STALL_NONE, plan="ldpc", feed=FEED_BURST,
        pad=0, seed=0x2B)

    # PPDUs with no free cycle between them, three in a row in each decoder's beats: the first
    # ends with a beat that completes a word and leaves one byte, so the realigner needs its
    # extra cycle just as the next PPDU's first beat arrives
    for plan, port_name in (("ldpc", "ldpc"), ("vit", "vit")):
        add(f"contiguous_{port_name}_tail_byte", qos_data(OWN, 101, 100), 0, stall=STALL_NONE,
            plan=plan, feed=FEED_CONTIGUOUS, pad=0, codewords=(1604,), seed=0x5D)
        add(f"contiguous_{port_name}_ampdu",
            mac.build_ampdu([qos_data(OWN, 70, 101), qos_data(OWN, 45, 102)], 140), 1,
            stall=STALL_NONE, plan=plan, feed=FEED_CONTIGUOUS)
        add(f"contiguous_{port_name}_last", qos_data(OWN, 90, 103), 0, ra=1, stall=STALL_NONE,
            plan=plan, feed=FEED_BURST)
    # An LDPC PPDU followed at once by a BCC one, and a foreign frame dropped by the address
    # filter just before an own one
    add("contiguous_ldpc_then_vit", qos_data(OWN, 64, 104), 0, stall=STALL_NONE, plan="ldpc",
        feed=FEED_CONTIGUOUS)
    add("contiguous_ra_foreign", qos_data(OTHER, 60, 105), 0, ra=1, stall=STALL_NONE, plan="vit",
        feed=FEED_CONTIGUOUS)
    add("contiguous_vit_after_filter", qos_data(OWN, 60, 106), 0, ra=1, stall=STALL_NONE,
        plan="vit", feed=FEED_BURST)

    # Receiver-address filter on A-MPDUs: a single MPDU behind an EOF first delimiter is judged
    # on its address, otherwise the first MPDU with a good FCS decides
    for plan in ("vit", "ldpc"):
        add(f"ampdu_ra_foreign_single_{plan}", mac.build_ampdu([qos_data(OTHER, 90, 110)], 120), 1,
            ra=1, plan=plan, feed=FEED_BURST if plan == "ldpc" else FEED_GAPS)
        add(f"ampdu_ra_own_single_{plan}", mac.build_ampdu([qos_data(OWN, 90, 111)], 120), 1,
            ra=1, plan=plan, feed=FEED_BURST if plan == "ldpc" else FEED_GAPS)
        foreign = [qos_data(OTHER, 80 + 7 * j, 112 + j) for j in range(4)]
        add(f"ampdu_ra_foreign_several_{plan}", mac.build_ampdu(foreign, 420), 1, ra=1, plan=plan,
            feed=FEED_BURST if plan == "ldpc" else FEED_GAPS)
        own_mpdus = [qos_data(OWN, 80 + 7 * j, 116 + j) for j in range(4)]
        add(f"ampdu_ra_own_several_{plan}", mac.build_ampdu(own_mpdus, 420), 1, ra=1, plan=plan,
            feed=FEED_BURST if plan == "ldpc" else FEED_GAPS)
    # Own A-MPDU whose first address has a bit error: every MPDU is delivered, the first with a
    # bad FCS, and the second decides
    own_mpdus = [qos_data(OWN, 70 + 9 * j, 120 + j) for j in range(5)]
    corrupt = bytearray(mac.build_ampdu(own_mpdus, 500))
    corrupt[4 + 6] ^= 0x08
    add("ampdu_ra_own_first_address_error", bytes(corrupt), 1, ra=1)
    single = bytearray(mac.build_ampdu([qos_data(OWN, 90, 125)], 120))
    single[4 + 5] ^= 0x01
    add("ampdu_ra_own_single_address_error", bytes(single), 1, ra=1)
    # Foreign A-MPDU whose first MPDU fails its FCS: the second decides after both are delivered
    foreign = [qos_data(OTHER, 60 + 5 * j, 126 + j) for j in range(3)]
    corrupt = bytearray(mac.build_ampdu(foreign, 240))
    corrupt[4 + 30] ^= 0x02
    add("ampdu_ra_foreign_first_fcs_bad", bytes(corrupt), 1, ra=1)
    # A first MPDU found by the scan, group-addressed and PV1 A-MPDUs
    scanned = bytes((0x00, 0x11, 0x22, 0x33)) + mac.build_ampdu([qos_data(OTHER, 60, 129)], 116)
    add("ampdu_ra_foreign_scanned", scanned, 1, ra=1)
    group = [qos_data("ff:ff:ff:ff:ff:ff", 50, 130), qos_data("ff:ff:ff:ff:ff:ff", 44, 131)]
    add("ampdu_ra_group_passes", mac.build_ampdu(group, 120), 1, ra=1)
    add("ampdu_ra_pv1_passes", mac.build_ampdu([pv1_frame(), pv1_frame()], 64), 1, ra=1)

    # Streams for the testbench, one beat per line
    with open(build / "mpdu_stream.txt", "w") as handle:
        for tag, case in enumerate(cases):
            bits = case["bits"]
            stop = max(case["flush_bit"], case["reset_bit"])
            beats = []
            position = 0
            for count in beat_sizes(len(bits), case["plan"], case["codewords"], rng):
                # Split the beat at a flush or reset point
                pieces = [count]
                if position < stop < position + count:
                    pieces = [stop - position, position + count - stop]
                for piece in pieces:
                    value = sum(bit << i for i, bit in enumerate(bits[position:position + piece]))
                    beats.append((piece, value, int(position + piece == len(bits)), position))
                    position += piece
            handle.write(f"case {tag % 16} {case['aggregation']} {case['length']} {case['ra']} "
                         f"{case['stall']} {case['flush_bit']} {case['reset_bit']} "
                         f"{case['port']} {case['feed']} {case['sig']} {len(beats)}\n")
            for count, value, last, start in beats:
                handle.write(f"{count} {value:x} {last} {start}\n")
        handle.write("end 0 0 0 0 0 0 0 0 0 0 0\n")
    with open(build / "mpdu_expected.json", "w") as handle:
        json.dump([{key: value for key, value in case.items() if key != "bits"}
                   for case in cases], handle, indent=1)
    with open(build / "mpdu_own_address.txt", "w") as handle:
        handle.write(own[::-1].hex() + "\n")
    print(f"gen: {len(cases)} MPDU cases written to {build}")


if __name__ == "__main__":
    main()
