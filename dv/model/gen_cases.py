#!/usr/bin/env python3
# Test case generator

import argparse
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kdmodel import cases, channel, mac, phy, tables, tx  # noqa: E402

OWN_ADDRESS = "02:00:00:00:00:01"
PEER_ADDRESS = "02:00:00:00:00:10"
FOREIGN_ADDRESS = "02:00:00:00:00:77"
GROUP_ADDRESS = "ff:ff:ff:ff:ff:ff"
OWN_ID = 0x05A
FOREIGN_ID = 0x0AB
LOW_NOISE_DB = -50.0

CASES_DIR = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                          "..", "tests", "cases"))

CTRL_RX_ENABLE = 1
CTRL_ID_FILTER = 2
CTRL_RA_FILTER = 4


@dataclass
class Item:
    ppdu: tx.Ppdu
    reason: str = "good"
    mpdus: list = field(default_factory=list)
    cut_after: int = None


@dataclass
class Case:
    name: str
    seed: int
    summary: str
    ctrl: int = CTRL_RX_ENABLE
    width: int = 2
    segments: list = field(default_factory=list)
    cfo_hz: float = 0.0
    ppm: float = 0.0
    second_tap_db: float = None
    snr_db: float = None


def plain(frame, index=0):
    return cases.ExpectedMpdu(index, False, False, True, False, frame)


def own_frame(length, sequence, fill=0x30):
    return mac.frame_with_length(OWN_ADDRESS, PEER_ADDRESS, length, sequence, fill)


def aggregated(frames, mcs, width=2):
    """PSDU of an A-MPDU holding frames, with its symbol count."""
    raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
    n_sym = tx.symbols_for(width, mcs, raw)
    capacity = tx.psdu_capacity(width, mcs, n_sym)
    return mac.build_ampdu(frames, capacity), n_sym


def case_list():
    frame100 = own_frame(100, 1)
    out = []

    out.append(Case(
        "mcs0_clean", 101,
        "One 100-byte MPDU to the own address, 2 MHz S1G_SHORT MCS 0, no impairment",
        segments=[("noise", 400), Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x5D),
                                       mpdus=[plain(frame100)]), ("noise", 400)]))

    out.append(Case(
        "mcs0_impaired", 102,
        "Same PPDU with +50 kHz CFO, 25 ppm SFO, two taps (0 dB, -10 dB at one sample), SNR 15 dB",
        segments=[("noise", 400), Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x5D),
                                       mpdus=[plain(frame100)]), ("noise", 400)],
        cfo_hz=50e3, ppm=25.0, second_tap_db=-10.0, snr_db=15.0))

    out.append(Case(
        "mcs0_cfo_neg", 103,
        "Same PPDU with -50 kHz CFO and nothing else",
        segments=[("noise", 400), Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x5D),
                                       mpdus=[plain(frame100)]), ("noise", 400)],
        cfo_hz=-50e3))

    first = own_frame(60, 2)
    group = mac.frame_with_length(GROUP_ADDRESS, PEER_ADDRESS, 48, 3, 0x50)
    third = own_frame(80, 4, 0x70)
    out.append(Case(
        "back_to_back", 104,
        "Three PPDUs 200 samples apart, the middle one to the broadcast address, RA filter on",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=first, seed=0x11), mpdus=[plain(first)]),
                  ("noise", 200),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=group, seed=0x22), mpdus=[plain(group)]),
                  ("noise", 200),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=third, seed=0x33), mpdus=[plain(third)]),
                  ("noise", 400)],
        snr_db=30.0))

    out.append(Case(
        "carrier_lost", 105,
        "The 100-byte PPDU stops after its fifth data symbol; low noise follows",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x44), reason="carrier_lost",
                       cut_after=5),
                  ("noise", 3200)]))

    out.append(Case(
        "filtered_id", 106,
        "A PPDU with a foreign SIG ID while the ID filter is on",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=FOREIGN_ID, psdu=frame100, seed=0x55), reason="filtered"),
                  ("noise", 400)],
        snr_db=30.0))

    foreign40 = mac.frame_with_length(FOREIGN_ADDRESS, PEER_ADDRESS, 40, 5)
    out.append(Case(
        "filtered_ra", 107,
        "A 40-byte MPDU to a foreign receiver address while the RA filter is on",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=foreign40, seed=0x66), reason="filtered"),
                  ("noise", 400)],
        snr_db=30.0))

    ack = mac.ack_frame(FOREIGN_ADDRESS)
    out.append(Case(
        "short_frame_ra", 108,
        "A 14-byte ACK to a foreign address at MCS 7, RA filter on; the RA is known only after the end",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=7, id=OWN_ID, psdu=ack, seed=0x77), reason="filtered"),
                  ("noise", 400)],
        snr_db=35.0))

    beacon = mac.s1g_beacon(FOREIGN_ADDRESS, 0x12345678, bytes((0xD5, 0x04, 0x01, 0x02, 0x03, 0x04)))
    out.append(Case(
        "beacon", 109,
        "An S1G Beacon (extension frame) from a foreign sender with the RA filter on; it must pass",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=beacon, seed=0x0F), mpdus=[plain(beacon)]),
                  ("noise", 400)],
        snr_db=30.0))

    frames = [own_frame(40, 10, 0x10), own_frame(60, 11, 0x20), own_frame(50, 12, 0x40)]
    psdu, n_sym = aggregated(frames, 0)
    out.append(Case(
        "ampdu", 110,
        "An A-MPDU of three MPDUs with EOF padding, aggregation 1, MCS 0",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=psdu, aggregation=True, seed=0x2A),
                       mpdus=[cases.ExpectedMpdu(i, True, False, True, False, f)
                              for i, f in enumerate(frames)]),
                  ("noise", 400)],
        snr_db=30.0))

    frames = [own_frame(40, 20, 0x11), own_frame(60, 21, 0x21), own_frame(52, 22, 0x41)]
    psdu, n_sym = aggregated(frames, 0)
    broken = bytearray(psdu)
    second = 4 + len(frames[0]) + (-len(frames[0]) % 4)
    broken[second] ^= 0x08
    assert not mac.delimiter_valid(bytes(broken[second:second + 4]))
    out.append(Case(
        "ampdu_resync", 111,
        "The A-MPDU with the second delimiter's length corrupted; the third MPDU is found by the "
        "signature scan",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=bytes(broken), aggregation=True, seed=0x3C),
                       mpdus=[cases.ExpectedMpdu(0, True, False, True, False, frames[0]),
                              cases.ExpectedMpdu(1, True, True, True, False, frames[2])]),
                  ("noise", 400)],
        snr_db=30.0))

    out.append(Case(
        "long_dstf_sigfail", 112,
        "An S1G_LONG PPDU whose SIG-A CRC fails; its D-STF must not restart detection",
        segments=[("noise", 400),
                  Item(tx.Ppdu(fmt="long", mcs=0, id=OWN_ID, psdu=frame100, seed=0x4B,
                               corrupt_crc=True), reason="sig_crc"),
                  ("noise", 400)],
        snr_db=30.0))

    out.append(Case(
        "noise_after", 113,
        "The 100-byte PPDU, then 20 ms of noise at the same level; there must be no second detection",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x5A), mpdus=[plain(frame100)]),
                  ("noise", 40000)],
        snr_db=20.0))

    out.append(Case(
        "mcs0_long", 114,
        "The 100-byte MPDU in an S1G_LONG PPDU at MCS 0",
        segments=[("noise", 400),
                  Item(tx.Ppdu(fmt="long", mcs=0, id=OWN_ID, psdu=frame100, seed=0x69),
                       mpdus=[plain(frame100)]),
                  ("noise", 400)],
        snr_db=30.0))
    return out


def config_writes(case):
    own = mac.mac_bytes(OWN_ADDRESS)
    low = int.from_bytes(own[:4], "little")
    high = int.from_bytes(own[4:], "little")
    notes = []
    if case.ctrl & CTRL_ID_FILTER:
        notes.append("ID filter")
    if case.ctrl & CTRL_RA_FILTER:
        notes.append("RA filter")
    return [
        (0x008, phy.WIDTH_CODE[case.width], f"CHAN {case.width} MHz"),
        (0x00C, (1 << 10) | OWN_ID, f"ID_MATCH0 ID {OWN_ID}, downlink, enabled"),
        (0x014, low, "MAC_ADDR_LO"),
        (0x018, high, "MAC_ADDR_HI"),
        (0x004, case.ctrl, "CTRL receive enable" + "".join(", " + n for n in notes)),
    ]


def truncated_prefix(item):
    """Bytes of the PSDU fully carried by the symbols sent before the cut."""
    n_dbps = phy.mcs_params(item.ppdu.width, item.ppdu.mcs)[2]
    usable = item.cut_after * n_dbps - phy.SERVICE_BITS
    return item.ppdu.psdu[: max(0, usable) // 8]


def build(case, table):
    rng = np.random.default_rng(case.seed)
    fs = case.width * 1e6
    pieces = []
    position = 0
    placed = []
    for segment in case.segments:
        if isinstance(segment, tuple):
            count = segment[1]
            if case.snr_db is None:
                pieces.append(channel.noise(rng, count, 10 ** (LOW_NOISE_DB / 10)))
            else:
                pieces.append(np.zeros(count, dtype=complex))
            position += count
            continue
        result = tx.transmit(segment.ppdu, table)
        samples = result.samples
        if segment.cut_after is not None:
            samples = samples[: result.symbol_starts[segment.cut_after]]
        placed.append((segment, result, position))
        pieces.append(samples)
        position += len(samples)
    stream = np.concatenate(pieces)

    # Apply the channel in air order: taps, clock offset, frequency offset, noise
    if case.second_tap_db is not None:
        stream = channel.two_tap(stream, case.second_tap_db, 1)
    stream = channel.sample_offset(stream, case.ppm)
    if case.cfo_hz:
        stream = channel.frequency_offset(stream, case.cfo_hz, fs)
    if case.snr_db is not None:
        stream = channel.awgn(rng, stream, case.snr_db)
    i_values, q_values = channel.quantize(stream, cases.SCALE)

    expected = []
    for index, (item, result, start) in enumerate(placed):
        ppdu = item.ppdu
        rx_start = int(round(start * (1 + case.ppm * 1e-6)))
        mpdus = list(item.mpdus)
        if item.cut_after is not None:
            prefix = truncated_prefix(item)
            mpdus = [cases.ExpectedMpdu(0, False, False, False, True, prefix)]
        expected.append(cases.ExpectedPpdu(
            index, rx_start, item.reason, ppdu.fmt, ppdu.width, ppdu.mcs, result.length,
            ppdu.aggregation, ppdu.sgi, ppdu.id, ppdu.uplink, result.n_sym,
            rx_start + len(result.samples), mpdus))
    return i_values, q_values, expected


def describe(case):
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_cases.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, 1 chain"]
    impairments = []
    if case.cfo_hz:
        impairments.append(f"CFO {case.cfo_hz / 1e3:+.0f} kHz")
    if case.ppm:
        impairments.append(f"SFO {case.ppm:g} ppm")
    if case.second_tap_db is not None:
        impairments.append(f"second tap {case.second_tap_db:g} dB at 1 sample")
    if case.snr_db is not None:
        impairments.append(f"AWGN over the whole file, SNR {case.snr_db:g} dB")
    else:
        impairments.append(f"noise only between PPDUs, {LOW_NOISE_DB:g} dB below the PPDU power")
    lines.append("impairments: " + ", ".join(impairments))
    return lines


def write_case(case, table, directory):
    i_values, q_values, expected = build(case, table)
    header = describe(case) + [
        "one line per sample: I Q, in 1/16 ADC LSB at gain index 64",
        f"PPDU level {cases.LEVEL_DBFS:g} dBFS rms on each of I and Q "
        f"(full scale {cases.FULL_SCALE} LSB)",
        f"{len(i_values)} sample lines follow",
    ]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, i_values, q_values)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    exp_header = describe(case)[:2] + [
        "start and end count sample lines from 0, comment lines excluded",
        "end is the first sample line after the PPDU as computed from its SIG",
        "a trunc 1 MPDU lists every byte the air carried; any prefix of it, or no MPDU, "
        "is also correct",
        "a sig_crc PPDU lists its transmitted fields and air end, which the receiver cannot know",
    ]
    cases.write_expected(base + ".exp", exp_header, expected)
    return len(i_values), expected


def main():
    parser = argparse.ArgumentParser(description="Write the receiver test cases")
    parser.add_argument("names", nargs="*", help="cases to write (default: all)")
    parser.add_argument("--out", default=CASES_DIR)
    parser.add_argument("--tables", default=tables.DEFAULT_PATH)
    args = parser.parse_args()
    table = tables.load(args.tables)
    os.makedirs(args.out, exist_ok=True)
    selected = [c for c in case_list() if not args.names or c.name in args.names]
    if args.names and len(selected) != len(args.names):
        parser.error("unknown case name")
    for case in selected:
        count, expected = write_case(case, table, args.out)
        reasons = ", ".join(p.reason for p in expected)
        print(f"wrote {case.name}: {count} samples, {len(expected)} PPDU ({reasons})")


if __name__ == "__main__":
    main()
