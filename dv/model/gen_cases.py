#!/usr/bin/env python3
# Test case generator

import argparse
import filecmp
import os
import sys
import tempfile
from dataclasses import dataclass, field

import numpy as np
from scipy.signal import resample_poly

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kdmodel import (cases, channel, coding, ldpc, ldpc_fixed, mac, phy, quality, rx,  # noqa: E402
                     tables, tx)

OWN_ADDRESS = "02:00:00:00:00:01"
PEER_ADDRESS = "02:00:00:00:00:10"
FOREIGN_ADDRESS = "02:00:00:00:00:77"
GROUP_ADDRESS = "ff:ff:ff:ff:ff:ff"
OWN_ID = 0x05A
FOREIGN_ID = 0x0AB
GROUP_ID = 0x155
LOW_NOISE_DB = -50.0

CASES_DIR = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                          "..", "tests", "cases"))
TESTS_PATH = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                           "tests", "tests.txt"))
TARGETS_DIR = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                            "..", "targets"))
SENSITIVITY_LEAD = 300

CTRL_RX_ENABLE = 1
CTRL_ID_FILTER = 2
CTRL_RA_FILTER = 4
CTRL_SMOOTHING = 8
CTRL_LDPC_ENABLE = 32
REG_LDPC_CFG = 0x04C
LDPC_CFG_RESET = 0x0005080B
AGC_CFG_RESET = 0x00402833

# The demapper gives twice the max-log LLR with the sign of bit 1, the model's receiver the
# max-log LLR with the sign of bit 0. The extra scales cover a receiver whose LLRs are off by a
# factor of two either way.
DEMAPPER_LLR_FACTOR = -2.0
DEMAPPER_LLR_LIMIT = 31
LLR_SCALES = (0.5, 1.0, 2.0)


@dataclass
class Item:
    ppdu: tx.Ppdu
    reason: str = "good"
    mpdus: list = field(default_factory=list)
    cut_after: int = None
    ldpc_noisy: bool = False
    spec_end: bool = False
    lead: int = 0
    rate: tuple = None
    expect: dict = None


@dataclass
class Path:
    snr_db: float
    second_tap_db: float = None
    delay: int = 1
    phase: float = 1.0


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
    builds: tuple = ("ap", "sta")
    paths: list = None
    drift_hz: float = 0.0
    interferer: tuple = None
    group_id: int = None
    quality: bool = False
    drawn: bool = False
    chains: int = 1
    channel_note: str = None
    energy_threshold_db: int = None
    noise_rise: tuple = None
    exp_note: str = None
    quality_rule: str = "model"
    ldpc_cfg: int = None
    group_uplink: bool = False


@dataclass
class Drawn:
    """A PPDU through its own channel, padded with noise at its own level on either side."""
    item: Item
    link: quality.Link
    cfo_hz: float = 0.0
    lead: int = 300
    tap_phases: tuple = (1.0,)


@dataclass
class Recorded:
    """PPDUs of the make sensitivity stimulus at 2 MHz, cut out with the noise around them."""
    mcs: int
    index: int
    history: int
    chains: int = 1
    from_start: bool = False


def assert_regenerated(name, scratch, directory):
    """Fail unless the three files of a case written to scratch equal the committed ones."""
    for suffix in (".smp", ".cfg", ".exp"):
        file = name + suffix
        assert filecmp.cmp(os.path.join(scratch, file), os.path.join(directory, file),
                           shallow=False), f"{file} differs from a fresh generation"


def committed_lines():
    """Lines of the top-level test list by test name, without their comments."""
    lines = {}
    with open(TESTS_PATH, encoding="ascii") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                lines[words[0]] = " ".join(words[1:])
    return lines


def check_test_lines(lines):
    """Require each generated test line to stand in the committed test list as it is."""
    listed = committed_lines()
    for line in lines:
        words = line.split()
        held = listed.get(words[0])
        assert held is not None, f"{words[0]} is not in the test list"
        assert held.split() == words[1:], f"{words[0]}: test list has '{held}'"


def check_cases(selected, table, directory, write, check):
    """Regenerate cases into a scratch folder, compare them with the committed ones and check
    each with check(case, table, directory, what write returned)."""
    with tempfile.TemporaryDirectory() as scratch:
        for case in selected:
            written = write(case, table, scratch)
            assert_regenerated(case.name, scratch, directory)
            check(case, table, directory, written)
            print(f"checked {case.name}", flush=True)


def generator_main(description, all_cases, write, check, report,
                   checked="decode them with the floating-point receiver"):
    """Write the named cases with write(case, table, folder) and print report(case, what write
    returned), or with --check run check_cases on them."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("names", nargs="*", help="cases to write (default: all)")
    parser.add_argument("--out", default=CASES_DIR)
    parser.add_argument("--check", action="store_true",
                        help="regenerate into a scratch folder, compare with the committed cases "
                             f"and {checked}")
    args = parser.parse_args()
    table = tables.load()
    selected = [c for c in all_cases if not args.names or c.name in args.names]
    if args.names and len(selected) != len(args.names):
        parser.error("unknown case name")
    if args.check:
        check_cases(selected, table, args.out, write, check)
        return
    os.makedirs(args.out, exist_ok=True)
    for case in selected:
        report(case, write(case, table, args.out))


def plain(frame, index=0):
    return cases.ExpectedMpdu(index, False, False, True, False, frame)


def own_frame(length, sequence, fill=0x30):
    return mac.frame_with_length(OWN_ADDRESS, PEER_ADDRESS, length, sequence, fill)


def aggregated(frames, mcs, width=2, n_sym=None):
    """PSDU of an A-MPDU holding frames, with its symbol count."""
    raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
    n_sym = n_sym or tx.symbols_for(width, mcs, raw)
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

    out.extend(wide_cases())
    out.extend(corner_cases())
    out.extend(sweep_cases())
    out.extend(directed_cases())
    out.extend(testbench_cases())
    out.extend(noise_rise_cases())
    out.extend(end_and_smoothing_cases())
    out.extend(ldpc_cases())
    out.extend(reset_cases())
    out.extend(ldpc_counter_cases())
    out.extend(ldpc_output_cases())
    out.extend(open_row_cases())
    out.extend(cases_1mhz())
    return out


def wide_cases():
    frame100 = own_frame(100, 30)
    out = []

    out.append(Case(
        "mrc_equal", 115,
        "2 MHz MCS 4 on two chains, each at 20 dB SNR behind its own two-tap channel",
        builds=("ap",),
        segments=[("noise", 400), Item(tx.Ppdu(mcs=4, id=OWN_ID, psdu=frame100, seed=0x13),
                                       mpdus=[plain(frame100)]), ("noise", 400)],
        cfo_hz=20e3,
        paths=[Path(20.0, -3.0, 1, 0.5), Path(20.0, -3.0, 2, 2.5)]))

    frame60 = own_frame(60, 31, 0x61)
    out.append(Case(
        "mrc_unequal", 116,
        "8 MHz MCS 9 on two chains at 35 dB and 15 dB SNR; only weights that follow each "
        "chain's noise decode it",
        width=8,
        builds=("ap",),
        segments=[("noise", 800), Item(tx.Ppdu(width=8, mcs=9, id=OWN_ID, psdu=frame60, seed=0x27),
                                       mpdus=[plain(frame60)]), ("noise", 800)],
        cfo_hz=-15e3,
        paths=[Path(35.0, -15.0, 1, 1.0), Path(15.0, -15.0, 2, -2.0)]))

    out.append(Case(
        "w4_mcs7", 117,
        "4 MHz S1G_SHORT MCS 7, one 100-byte MPDU, SNR 30 dB",
        width=4,
        segments=[("noise", 600), Item(tx.Ppdu(width=4, mcs=7, id=OWN_ID, psdu=frame100, seed=0x35),
                                       mpdus=[plain(frame100)]), ("noise", 600)],
        cfo_hz=20e3, snr_db=30.0))

    frame300 = own_frame(300, 32, 0x05)
    out.append(Case(
        "w8_mcs9_sgi", 118,
        "8 MHz S1G_SHORT MCS 9 with short GI, one 300-byte MPDU, two chains at 35 dB",
        width=8,
        builds=("ap",),
        segments=[("noise", 800),
                  Item(tx.Ppdu(width=8, mcs=9, sgi=True, id=OWN_ID, psdu=frame300, seed=0x49),
                       mpdus=[plain(frame300)]), ("noise", 800)],
        cfo_hz=10e3,
        paths=[Path(35.0, -15.0, 1, 0.3), Path(35.0, -15.0, 1, 2.1)]))

    out.append(Case(
        "w2_mcs7_sgi", 119,
        "2 MHz S1G_SHORT MCS 7 with short GI, one 100-byte MPDU, SNR 35 dB",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=7, sgi=True, id=OWN_ID, psdu=frame100, seed=0x52),
                       mpdus=[plain(frame100)]), ("noise", 400)],
        cfo_hz=-25e3, snr_db=35.0))

    out.append(Case(
        "w4_mcs0_long", 120,
        "4 MHz S1G_LONG MCS 0, one 100-byte MPDU, SNR 25 dB",
        width=4,
        segments=[("noise", 600),
                  Item(tx.Ppdu(fmt="long", width=4, mcs=0, id=OWN_ID, psdu=frame100, seed=0x6E),
                       mpdus=[plain(frame100)]), ("noise", 600)],
        cfo_hz=30e3, snr_db=25.0))
    return out


def corner_cases():
    table = tables.load()
    frame100 = own_frame(100, 40)
    out = []

    frames = [own_frame(400, 41 + i, 0x10 * i) for i in range(4)]
    psdu, n_sym = aggregated(frames, 0, n_sym=511)
    out.append(Case(
        "tp_wrap", 121,
        "A 511-symbol A-MPDU at MCS 0 with traveling pilots, across the 14-pattern and 127-symbol "
        "wraps, with a drifting CFO that turns the pilot phase through several cycles",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=psdu, aggregation=True, traveling=True,
                               seed=0x71),
                       mpdus=[cases.ExpectedMpdu(i, True, False, True, False, f)
                              for i, f in enumerate(frames)]),
                  ("noise", 400)],
        cfo_hz=40e3, drift_hz=300.0, ppm=10.0, snr_db=25.0))

    out.append(Case(
        "sgi_first_symbol", 122,
        "2 MHz MCS 5 with short GI; it decodes only if the first data symbol keeps the normal "
        "guard",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=5, sgi=True, id=OWN_ID, psdu=frame100, seed=0x1D),
                       mpdus=[plain(frame100)]), ("noise", 400)],
        snr_db=30.0))

    pilot = table.pilots(phy.WIDTH_CODE[2], 0)[1]
    out.append(Case(
        "pilot_interferer", 123,
        f"2 MHz MCS 2 with traveling pilots and a tone at -20 dB on subcarrier {pilot}, a pilot of "
        "the first pattern",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=2, traveling=True, id=OWN_ID, psdu=frame100, seed=0x2E),
                       mpdus=[plain(frame100)]), ("noise", 400)],
        interferer=(pilot, -20.0), snr_db=25.0))

    lone = own_frame(80, 50, 0x22)
    psdu, n_sym = aggregated([lone], 0)
    broken = bytearray(psdu)
    broken[0] ^= 0x20
    assert not mac.delimiter_valid(bytes(broken[:4]))
    assert not mac.parse_ampdu(bytes(broken))
    out.append(Case(
        "ampdu_only_delim_bad", 124,
        "An A-MPDU whose only MPDU has a corrupt delimiter; the PPDU ends good with no MPDU",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=bytes(broken), aggregation=True, seed=0x3A)),
                  ("noise", 400)],
        snr_db=30.0))

    head = own_frame(40, 51, 0x12)
    tail = own_frame(60, 52, 0x32)
    body = mac.delimiter(len(head)) + head + mac.delimiter(300) + tail
    n_sym = tx.symbols_for(2, 0, len(body)) + 2
    capacity = tx.psdu_capacity(2, 0, n_sym)
    psdu = body + bytes(capacity - len(body))
    cut = psdu[4 + len(head) + 4:]
    assert not coding.fcs_ok(cut)
    assert mac.parse_ampdu(psdu) == [(0, False, True, False, head), (1, False, False, True, cut)]
    out.append(Case(
        "ampdu_len_past_end", 125,
        "An A-MPDU whose second delimiter has a valid CRC and a length of 300 that runs past the "
        "PSDU; that MPDU closes truncated",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=psdu, aggregation=True, seed=0x4D),
                       mpdus=[cases.ExpectedMpdu(0, True, False, True, False, head),
                              cases.ExpectedMpdu(1, True, False, False, True, cut)]),
                  ("noise", 400)],
        snr_db=30.0))

    group = mac.frame_with_length(GROUP_ADDRESS, PEER_ADDRESS, 60, 53, 0x44)
    out.append(Case(
        "group_id", 126,
        f"A PPDU with the group ID {GROUP_ID} programmed in ID_MATCH1, ID filter on; it is "
        "received",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=GROUP_ID, psdu=group, seed=0x5E), mpdus=[plain(group)]),
                  ("noise", 400)],
        snr_db=30.0, group_id=GROUP_ID))

    out.append(Case(
        "mcs8_sta_unsupported", 127,
        "2 MHz MCS 8 to the station build, which stops at MCS 7; it sleeps to the computed end",
        builds=("sta",),
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=8, id=OWN_ID, psdu=frame100, seed=0x6F), reason="unsupported"),
                  ("noise", 400)],
        snr_db=30.0))

    out.append(Case(
        "mcs9_2mhz_invalid", 128,
        "2 MHz MCS 9, a pair that does not exist; unsupported and back in listen at once",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=9, id=OWN_ID, psdu=frame100, seed=0x70, allow_invalid=True),
                       reason="unsupported"),
                  ("noise", 400)],
        snr_db=30.0))

    out.append(Case(
        "ldpc_unsupported", 129,
        "A PPDU with the coding bit set (LDPC); unsupported, it sleeps to the computed end",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x07, extra={"CODING": 1}),
                       reason="unsupported"),
                  ("noise", 400)],
        snr_db=30.0))

    first = own_frame(60, 54, 0x15)
    second = own_frame(40, 55, 0x25)
    out.append(Case(
        "back_to_back_short", 130,
        "Two PPDUs with 40 us of noise between them",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=3, id=OWN_ID, psdu=first, seed=0x19), mpdus=[plain(first)]),
                  ("noise", 80),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=second, seed=0x29), mpdus=[plain(second)]),
                  ("noise", 400)],
        snr_db=30.0))
    return out


SWEEP_MODES = (("short", False), ("short", True), ("long", False), ("long", True))


def sweep_length(width, mcs):
    """Shortest PSDU of 40 bytes or more that needs three data symbols, so that short GI shows."""
    n_dbps = phy.mcs_params(width, mcs)[2]
    return max(40, (2 * n_dbps - phy.SERVICE_BITS - phy.TAIL_BITS) // 8 + 1)


def sweep_case(name, seed, width, mcs_list, builds, ampdu_mcs=None):
    symbol = phy.PLANS[width].n_fft + phy.PLANS[width].guard
    segments = [("noise", 4 * symbol)]
    count = 0

    # One PPDU per format, guard interval and MCS, two symbols apart
    for fmt, sgi in SWEEP_MODES:
        for mcs in mcs_list:
            frame = own_frame(sweep_length(width, mcs), 100 + count, (16 * count) & 0xFF)
            ppdu = tx.Ppdu(fmt=fmt, width=width, mcs=mcs, sgi=sgi, id=OWN_ID, psdu=frame,
                           seed=1 + count % 127)
            segments += [Item(ppdu, mpdus=[plain(frame)]), ("noise", 2 * symbol)]
            count += 1
    summary = (f"{width} MHz MCS {mcs_list[0]} to {mcs_list[-1]}, S1G_SHORT and S1G_LONG with "
               "normal and short GI, one short PSDU each")

    # Close with an A-MPDU of three MPDUs
    if ampdu_mcs is not None:
        frames = [own_frame(length, 100 + count + i, 0x20 * i)
                  for i, length in enumerate((40, 60, 50))]
        psdu, n_sym = aggregated(frames, ampdu_mcs, width)
        segments += [Item(tx.Ppdu(width=width, mcs=ampdu_mcs, aggregation=True, id=OWN_ID,
                                  psdu=psdu, seed=0x3B),
                          mpdus=[cases.ExpectedMpdu(i, True, False, True, False, f)
                                 for i, f in enumerate(frames)]),
                     ("noise", 2 * symbol)]
        summary += f", then an A-MPDU of three MPDUs at MCS {ampdu_mcs}"
    return Case(name, seed, summary, width=width, segments=segments, builds=builds,
                cfo_hz=10e3, snr_db=35.0)


def sweep_cases():
    return [
        sweep_case("sweep_w2", 131, 2, list(range(8)), ("ap", "sta")),
        sweep_case("sweep_w2_mcs8", 132, 2, [8], ("ap",)),
        sweep_case("sweep_w4", 133, 4, list(range(8)), ("ap", "sta"), ampdu_mcs=5),
        sweep_case("sweep_w4_mcs8_9", 134, 4, [8, 9], ("ap",)),
        sweep_case("sweep_w8_mcs0_4", 135, 8, list(range(5)), ("ap",)),
        sweep_case("sweep_w8_mcs5_9", 136, 8, list(range(5, 10)), ("ap",), ampdu_mcs=5),
    ]


# Floating-point 10 % points of the make sensitivity search at 2 MHz with BCC, to full
# precision, for one chain and for two
SENSITIVITY_POINT_DB = {0: 5.8474756500557605, 4: 15.180299604485349, 7: 21.817634039536074}
SENSITIVITY_TWO_CHAIN_POINT_DB = {0: 3.023054875552305}


def sensitivity_snr(mcs, chains=1):
    """SNR of the make sensitivity stimulus: the 10 % point plus its margin."""
    sys.path.insert(0, TARGETS_DIR)
    import sensitivity
    points = SENSITIVITY_POINT_DB if chains == 1 else SENSITIVITY_TWO_CHAIN_POINT_DB
    return points[mcs] + sensitivity.MARGIN_DB


def sensitivity_case(name, seed, mcs, index, history=0, suffix="", chains=1, from_start=False,
                     **options):
    """PPDUs index - history to index of the make sensitivity stimulus at 2 MHz, as it draws them."""
    if history:
        stretch, them = f"PPDUs {index - history} to {index}", "them"
    else:
        stretch, them = f"PPDU {index}", "it"
    around = f"the noise around {them}"
    if from_start:
        around = "the noise from the start of the stimulus"
    snr = sensitivity_snr(mcs, chains)
    if chains == 1:
        on_chains, per_chain, own_noise = "", "", ""
    else:
        on_chains, per_chain = " on two chains", " on each chain"
        own_noise = " and noise of its own on each chain"
    return Case(
        name, seed,
        f"{stretch} of the make sensitivity stimulus at 2 MHz MCS {mcs}{on_chains}, as it draws "
        f"{them}, with {around}{suffix}",
        builds=("sta", "ap") if chains == 1 else ("ap",),
        segments=[Recorded(mcs, index, history, chains, from_start)], drawn=True, chains=chains,
        snr_db=snr,
        channel_note=f"SNR {snr:.2f} dB{per_chain}, +50 kHz or -50 kHz CFO drawn per PPDU, "
                     "25 ppm SFO, a second tap at -10 dB one sample late with a drawn phase"
                     f"{own_noise}, as dv/targets/sensitivity.py draws them",
        **options)


def sensitivity_window(mcs, index, history, chains=1, from_start=False):
    """PPDU index of the make sensitivity stimulus and those before it, with their noise."""
    sys.path.insert(0, TARGETS_DIR)
    import sensitivity
    table = tables.load()
    width = 2
    rng = np.random.default_rng(sensitivity.STIMULUS_SEED + width * 16 + mcs)
    stim = sensitivity.stimulus(f"{width}mhz_mcs{mcs}", width, mcs, chains,
                                sensitivity_snr(mcs, chains), index + 1, table, rng)
    gap = 4 * (phy.PLANS[width].n_fft + phy.PLANS[width].guard)
    first = 0 if from_start else stim.placed[index - history].start - SENSITIVITY_LEAD - gap
    placed = []
    for placed_item in stim.placed[index - history:]:
        item = Item(placed_item.ppdu, placed_item.reason, list(placed_item.mpdus))
        placed.append((item, placed_item.result, placed_item.start - first,
                       placed_item.end - first))
    return stim.samples()[first:], placed


def directed_cases():
    out = []

    # rxv_snr over four SNRs with fixed and traveling pilots, each PPDU in its own noise. Raise
    # the energy-detect threshold above the 44 dB of noise at the 10 dB step, because cca_busy
    # would otherwise stay high from one 10 dB PPDU into the next.
    frame100 = own_frame(100, 70)
    segments = []
    for step, snr in enumerate((10.0, 20.0, 30.0, 40.0)):
        for traveling in (False, True):
            ppdu = tx.Ppdu(mcs=0, traveling=traveling, id=OWN_ID, psdu=frame100,
                           seed=0x21 + 2 * step + traveling)
            segments.append(Drawn(Item(ppdu, mpdus=[plain(frame100)]), quality.Link(snr),
                                  cfo_hz=20e3))
    out.append(Case(
        "snr_steps", 141,
        "2 MHz MCS 0, 100 bytes, at 10, 20, 30 and 40 dB SNR, fixed and then traveling pilots at "
        "each; rxv_snr must follow the model",
        segments=segments, quality=True, drawn=True, energy_threshold_db=50,
        channel_note="CFO +20 kHz, AWGN at each PPDU's own SNR from 300 samples before it to 300 "
                     "samples after it"))

    # A PPDU cut in its second data symbol, then a good one a symbol after its computed end
    cut = own_frame(150, 71, 0x60)
    symbol = phy.PLANS[2].n_fft + phy.PLANS[2].guard
    lost = tx.Ppdu(mcs=7, id=OWN_ID, psdu=cut, seed=0x2F)
    remaining = tx.transmit(lost).n_sym - 1
    out.append(Case(
        "quality_tag", 142,
        "An MCS 7 PPDU that stops after its first data symbol, then an MCS 0 PPDU one symbol after "
        "the first one's computed end; each receive vector carries its own quality",
        segments=[("noise", 400),
                  Item(lost, reason="carrier_lost", cut_after=1),
                  ("noise", (remaining + 1) * symbol),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame100, seed=0x3F),
                       mpdus=[plain(frame100)]),
                  ("noise", 400)],
        cfo_hz=-20e3, ppm=25.0, snr_db=30.0, quality=True))

    # The worst latency: 8 MHz MCS 9 short GI with the last byte at the end of the last symbol
    n_dbps = phy.mcs_params(8, 9)[2]
    length = (2 * n_dbps - phy.SERVICE_BITS - phy.TAIL_BITS) // 8
    assert tx.symbols_for(8, 9, length) == 2
    segments = [("noise", 4 * (phy.PLANS[8].n_fft + phy.PLANS[8].guard))]
    for index, (cfo, phases) in enumerate(((50e3, (0.4, 2.2)), (-50e3, (4.1, 5.6)))):
        frame = own_frame(length, 72 + index, 0x11 * index)
        ppdu = tx.Ppdu(width=8, mcs=9, sgi=True, id=OWN_ID, psdu=frame, seed=0x4A + index)
        segments += [Drawn(Item(ppdu, mpdus=[plain(frame)]),
                           quality.Link(35.0, -10.0, 1, phases[0], 25.0), cfo_hz=cfo,
                           tap_phases=phases),
                     ("noise", 4 * (phy.PLANS[8].n_fft + phy.PLANS[8].guard))]
    out.append(Case(
        "latency_w8_mcs9_sgi", 143,
        f"8 MHz MCS 9 short GI, {length}-byte MPDUs whose last byte ends 2 bits before the tail "
        "of the last symbol, at +50 kHz and then -50 kHz",
        width=8, builds=("ap",), segments=segments, drawn=True, chains=2, snr_db=35.0,
        channel_note="25 ppm SFO, on each chain a second tap at -10 dB one sample late with its "
                     "own phase, AWGN at 35 dB SNR on each chain over the whole file"))

    # PPDUs that the gain loop missed in make sensitivity, with one and two PPDUs before them.
    # PPDU 106 at MCS 4 is missed from reset only after 32 PPDUs or more, and those take in
    # PPDU 80, which the model loses as well, so its case keeps the short history.
    for name, seed, mcs, index, history in (("agc_sens_mcs4_ppdu106", 144, 4, 106, 1),
                                            ("agc_sens_mcs7_ppdu33", 145, 7, 33, 2)):
        out.append(sensitivity_case(name, seed, mcs, index, history))

    # The first PPDU at MCS 0, whose SIG2 the receiver once took for S1G_LONG because its
    # rotation test ran before the pilot phase was fitted. Energy detect sits 8 dB over the
    # noise of 47.4 dB, as the sensitivity run sets it.
    out.append(sensitivity_case("sig_sens_mcs0_ppdu0", 146, 0, 0, energy_threshold_db=56))

    # PPDU 122 at MCS 0, whose SIG the receiver lost in make sensitivity
    out.append(sensitivity_case("sig_sens_mcs0_ppdu122", 147, 0, 122, energy_threshold_db=56))
    return out


def expected_quality(case, item, result, link):
    """Quality that the receive vector must report for one PPDU, or None where none is due."""
    if not case.quality:
        return None
    if item.cut_after is not None:
        return quality.unmeasured()
    if item.reason != "good":
        return None
    ppdu = item.ppdu
    if case.quality_rule == "interface":
        smoothed = ppdu.smoothing and bool(case.ctrl & CTRL_SMOOTHING)
        return quality.interface_expected(ppdu.width, link, result.n_sym, ppdu.sgi,
                                          ppdu.traveling, smoothed)
    return quality.expected(ppdu.width, link, result.n_sym, ppdu.sgi, ppdu.traveling)


def build_drawn(case, table):
    """Samples of a case whose PPDUs each have their own channel."""
    rng = np.random.default_rng(case.seed)
    fs = case.width * 1e6
    noise_db = -case.snr_db if case.snr_db is not None else LOW_NOISE_DB
    pieces = []
    expected = []
    position = 0
    for segment in case.segments:
        if isinstance(segment, tuple):
            block = np.stack([channel.noise(rng, segment[1], 10 ** (noise_db / 10))
                              for _ in range(case.chains)], axis=1)
        elif isinstance(segment, Recorded):
            block, placed = sensitivity_window(segment.mcs, segment.index, segment.history,
                                               segment.chains, segment.from_start)
            for item, result, start, end in placed:
                expected.append(expected_ppdu(len(expected), item, result, position + start,
                                              position + end))
        else:
            # Pad the PPDU and send it through its channel on each chain
            link = segment.link
            result = tx.transmit(segment.item.ppdu, table)
            quiet = np.zeros(segment.lead, dtype=complex)
            padded = np.concatenate((quiet, result.samples, quiet))
            columns = []
            for phase in segment.tap_phases:
                path = padded
                if link.second_tap_db is not None:
                    path = channel.two_tap(path, link.second_tap_db, link.delay, phase)
                path = channel.sample_offset(path, link.ppm)
                if segment.cfo_hz:
                    path = channel.frequency_offset(path, segment.cfo_hz, fs)
                columns.append(channel.awgn(rng, path, link.snr_db))
            block = np.stack(columns, axis=1)
            start = position + segment.lead
            end = start + int(round(len(result.samples) * (1 + link.ppm * 1e-6)))
            record = expected_ppdu(len(expected), segment.item, result, start, end)
            record.quality = expected_quality(case, segment.item, result, link)
            expected.append(record)
        pieces.append(block)
        position += len(block)
    stream = np.concatenate(pieces)
    columns = [channel.quantize(stream[:, chain], cases.SCALE) for chain in range(case.chains)]
    if case.chains == 1:
        return columns[0][0], columns[0][1], expected
    return (np.stack([c[0] for c in columns], axis=1), np.stack([c[1] for c in columns], axis=1),
            expected)


def expected_ppdu(index, item, result, start, end):
    ppdu = item.ppdu
    return cases.ExpectedPpdu(index, start, item.reason, ppdu.fmt, ppdu.width, ppdu.mcs,
                              result.length, ppdu.aggregation, ppdu.sgi, ppdu.id, ppdu.uplink,
                              result.n_sym, end, list(item.mpdus), smoothing=ppdu.smoothing)



BUFFER_WORDS = 1023


def filler_frames(words, first_sequence):
    """Own frames of whole words that fill exactly the given number of buffer words."""
    sizes = []
    left = 4 * words
    while left > 0:
        size = min(1020, left)
        if 0 < left - size < 32:
            size -= 32
        sizes.append(size)
        left -= size
    return [own_frame(size, first_sequence + index, 0x11 * index) for index, size in enumerate(sizes)]


def fill_case(name, seed, summary, words_before, target):
    """A 4 MHz MCS 7 A-MPDU that fills the buffer up to the target MPDU, then a PPDU that starts on
    the full buffer while the MAC still stalls."""
    frames = filler_frames(words_before, 70) + [target, own_frame(60, 79, 0x66)]
    psdu, n_sym = aggregated(frames, 7, width=4)
    last = own_frame(80, 80, 0x77)
    fcs = [coding.fcs_ok(frame) for frame in frames]
    return Case(
        name, seed, summary, width=4,
        segments=[("noise", 600),
                  Item(tx.Ppdu(width=4, mcs=7, id=OWN_ID, psdu=psdu, aggregation=True, seed=seed & 0x7F),
                       mpdus=[cases.ExpectedMpdu(i, True, False, fcs[i], False, f)
                              for i, f in enumerate(frames)]),
                  ("noise", 300),
                  Item(tx.Ppdu(width=4, mcs=7, id=OWN_ID, psdu=last, seed=(seed + 1) & 0x7F),
                       mpdus=[plain(last)]),
                  ("noise", 600)],
        snr_db=30.0)


def testbench_cases():
    out = []

    frame = own_frame(100, 60, 0x3C)
    bad = frame[:-1] + bytes((frame[-1] ^ 0xFF,))
    assert not coding.fcs_ok(bad)
    out.append(Case(
        "sigcrc_then_fcs_bad", 131,
        "A PPDU whose SIG CRC fails, then the same 100-byte MPDU with a bad FCS in a good PPDU",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame, seed=0x15, corrupt_crc=True),
                       reason="sig_crc"),
                  ("noise", 200),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=bad, seed=0x16),
                       mpdus=[cases.ExpectedMpdu(0, False, False, False, False, bad)]),
                  ("noise", 400)],
        snr_db=30.0))

    out.append(fill_case(
        "fill_first_word", 132,
        f"A-MPDU whose first MPDUs fill {BUFFER_WORDS} buffer words, so the next MPDU finds no room "
        "for its first word, then a PPDU on the full buffer",
        BUFFER_WORDS, own_frame(100, 90, 0x21)))
    out.append(fill_case(
        "fill_mid_mpdu", 133,
        "A-MPDU whose first MPDUs fill 1,010 buffer words, so a 200-byte MPDU meets the full buffer "
        "in its middle, then a PPDU on the full buffer",
        1010, own_frame(200, 91, 0x22)))
    out.append(fill_case(
        "fill_at_close", 134,
        f"A-MPDU whose first MPDUs fill {BUFFER_WORDS - 24} buffer words, so the last word of a "
        "100-byte MPDU meets the full buffer, then a PPDU on the full buffer",
        BUFFER_WORDS - 24, own_frame(100, 92, 0x23)))
    out.append(fill_case(
        "fill_four_bytes", 135,
        f"A-MPDU whose first MPDUs fill {BUFFER_WORDS} buffer words, followed by a four-byte MPDU, "
        "then a PPDU on the full buffer",
        BUFFER_WORDS, bytes((0x11, 0x22, 0x33, 0x44))))

    frame60 = own_frame(60, 93, 0x4E)
    out.append(Case(
        "cca_low_snr", 136,
        "A 60-byte MPDU at 2 MHz MCS 0 and 6 dB SNR, then 3,000 samples of the same noise, with "
        "energy detect set 8 dB over the noise floor of 48.2 dB",
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame60, seed=0x24), mpdus=[plain(frame60)]),
                  ("noise", 3000)],
        snr_db=6.0, energy_threshold_db=57))
    return out


# Quiet noise before the rise, and the wait from the rise to the PPDU
RISE_SETTLE_US = 1000
RISE_WAIT_US = 12500
RISE_DB = 10.0


def noise_rise_cases():
    out = []

    # A PPDU that stops midway, 12.5 ms after the noise rose by 10 dB. Energy detect sits 8 dB
    # over the risen noise, which lies 20 dB under the PPDU.
    for name, seed, width, length, cut_after, builds in (
            ("noise_rise_carrier_lost", 151, 2, 100, 16, ("ap", "sta")),
            ("noise_rise_carrier_lost_w4", 152, 4, 100, 8, ("ap", "sta")),
            ("noise_rise_carrier_lost_w8", 153, 8, 300, 10, ("ap",))):
        frame = own_frame(length, 94, 0x5A)
        ppdu = tx.Ppdu(width=width, mcs=0, id=OWN_ID, psdu=frame, seed=0x2B)
        n_sym = tx.transmit(ppdu).n_sym
        settle = RISE_SETTLE_US * width
        wait = RISE_WAIT_US * width
        symbol = phy.PLANS[width].n_fft + phy.PLANS[width].guard
        snr = 30.0
        risen = 10 ** (-(snr - RISE_DB) / 10) * (cases.SCALE / cases.FILE_UNITS_PER_LSB) ** 2
        threshold = int(np.ceil(10 * np.log10(risen) + 8))
        out.append(Case(
            name, seed,
            f"{width} MHz MCS 0, {length} bytes, stopping after {cut_after} of its {n_sym} data "
            f"symbols, 12.5 ms after the noise rose by 10 dB, energy detect at {threshold} dB",
            width=width, builds=builds, snr_db=snr, noise_rise=(settle, RISE_DB),
            energy_threshold_db=threshold,
            segments=[("noise", settle + wait),
                      Item(ppdu, reason="carrier_lost", cut_after=cut_after),
                      ("noise", (n_sym - cut_after + 8) * symbol)],
            channel_note=f"AWGN 30 dB under the PPDU for the first {settle} samples (1 ms), then "
                         f"20 dB under it to the end of the file"))
    return out


# PPDU of the make sensitivity stimulus at 2 MHz MCS 0 whose STF end the receiver took early
CCA_END_PPDU = 149


def end_and_smoothing_cases():
    out = []

    # The computed end of a low-SNR PPDU, seen as the fall of cca_busy with energy detect idle
    out.append(sensitivity_case(f"cca_end_sens_mcs0_ppdu{CCA_END_PPDU}", 154, 0, CCA_END_PPDU,
                                suffix=", and energy detect idle", energy_threshold_db=127))

    # rxv_snr with traveling pilots and the SIG smoothing bit set while CTRL.SMOOTHING is clear,
    # so the estimate is not smoothed and its error is half the LTF noise
    frame100 = own_frame(100, 95)
    segments = []
    for step, snr in enumerate((10.0, 20.0, 30.0, 40.0)):
        ppdu = tx.Ppdu(mcs=0, traveling=True, smoothing=True, id=OWN_ID, psdu=frame100,
                       seed=0x31 + step)
        segments.append(Drawn(Item(ppdu, mpdus=[plain(frame100)]), quality.Link(snr),
                              cfo_hz=20e3))
    out.append(Case(
        "snr_steps_sig_smoothing", 155,
        "2 MHz MCS 0, 100 bytes, traveling pilots and the SIG smoothing bit, CTRL.SMOOTHING "
        "clear, at 10, 20, 30 and 40 dB SNR; rxv_snr within the interface rule with s = 1/2",
        segments=segments, quality=True, drawn=True, energy_threshold_db=50,
        quality_rule="interface",
        channel_note="CFO +20 kHz, AWGN at each PPDU's own SNR from 300 samples before it to 300 "
                     "samples after it"))
    return out


def reset_cases():
    out = []

    # The first PPDU after reset in the two-chain BCC run of make sensitivity at 2 MHz MCS 0,
    # from the first sample of the stimulus, with energy detect idle as that run sets it. Its
    # noise of 50.2 dB at the antenna lies 0.8 dB below the gain target at the reset index.
    out.append(sensitivity_case("reset_sens_mcs0_ppdu0", 156, 0, 0, chains=2, from_start=True,
                                suffix=", and energy detect idle", energy_threshold_db=127))
    return out


LDPC_CTRL = CTRL_RX_ENABLE | CTRL_LDPC_ENABLE
LDPC_CAPS = 16 | 16 << 8 | 16 << 16


def ldpc_ampdu(frames, width, mcs):
    """PSDU of an LDPC A-MPDU holding frames, filling N_SYM_init symbols."""
    raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
    n_sym_init = tx.ldpc_symbols_for(width, mcs, raw)
    return mac.build_ampdu(frames, tx.ldpc_psdu_capacity(width, mcs, n_sym_init))


def ldpc_item(width, mcs, frame, seed, fmt="short", sgi=False, **options):
    """An unaggregated LDPC PPDU to the own ID with its one MPDU expected."""
    return Item(tx.Ppdu(fmt=fmt, width=width, mcs=mcs, sgi=sgi, id=OWN_ID, psdu=frame, seed=seed,
                        ldpc=True, **options), mpdus=[plain(frame)])


def ldpc_ampdu_item(width, mcs, frames, seed, fmt="short", sgi=False):
    psdu = ldpc_ampdu(frames, width, mcs)
    return Item(tx.Ppdu(fmt=fmt, width=width, mcs=mcs, sgi=sgi, id=OWN_ID, psdu=psdu,
                        aggregation=True, seed=seed, ldpc=True),
                mpdus=[cases.ExpectedMpdu(i, True, False, True, False, f)
                       for i, f in enumerate(frames)])


def ldpc_layout_of(item):
    return tx.transmit(item.ppdu).ldpc_params


def with_gaps(items, gap=200, lead=400, tail=400):
    segments = [("noise", lead)]
    for index, item in enumerate(items):
        segments.append(item)
        segments.append(("noise", tail if index == len(items) - 1 else gap))
    return segments


def ldpc_cases():
    out = []

    # Every codeword length and rate at 4 MHz in PPDUs of one to three symbols
    codes = [(1, 30, 648, (1, 2)), (5, 43, 648, (2, 3)), (4, 30, 648, (3, 4)),
             (7, 62, 648, (5, 6)), (3, 30, 1296, (1, 2)), (5, 54, 1296, (2, 3)),
             (6, 60, 1296, (3, 4)), (7, 67, 1296, (5, 6)), (3, 81, 1944, (1, 2)),
             (5, 108, 1944, (2, 3)), (4, 121, 1944, (3, 4)), (7, 135, 1944, (5, 6))]
    items = []
    for index, (mcs, length, code, rate) in enumerate(codes):
        item = ldpc_item(4, mcs, own_frame(length, 300 + index, 0x10 + index), 0x11 + 7 * index,
                         fmt="long" if index % 3 == 2 else "short", sgi=index % 4 == 1)
        params = ldpc_layout_of(item)
        assert (params.length, params.rate) == (code, rate), (mcs, length, params)
        items.append(item)
    out.append(Case(
        "ldpc_codes_w4", 301,
        "Twelve LDPC PPDUs at 4 MHz, one for each codeword length (648, 1296, 1944) and rate "
        "(1/2, 2/3, 3/4, 5/6), S1G_SHORT and S1G_LONG, some with short GI",
        ctrl=LDPC_CTRL, width=4, segments=with_gaps(items), cfo_hz=12e3, snr_db=30.0,
        ldpc_cfg=LDPC_CAPS))

    codes = [(0, 30, 648, (1, 2)), (3, 30, 648, (1, 2)), (5, 52, 1296, (2, 3)),
             (6, 117, 1944, (3, 4)), (7, 65, 1296, (5, 6)), (7, 30, 648, (5, 6)),
             (3, 78, 1944, (1, 2))]
    items = []
    for index, (mcs, length, code, rate) in enumerate(codes):
        item = ldpc_item(2, mcs, own_frame(length, 320 + index, 0x30 + index), 0x13 + 5 * index,
                         fmt="long" if index % 3 == 1 else "short", sgi=index % 2 == 1)
        params = ldpc_layout_of(item)
        assert (params.length, params.rate) == (code, rate), (mcs, length, params)
        items.append(item)
    out.append(Case(
        "ldpc_codes_w2", 302,
        "Seven LDPC PPDUs at 2 MHz, MCS 0 to 7, every rate and each codeword length, S1G_SHORT "
        "and S1G_LONG, some with short GI",
        ctrl=LDPC_CTRL, segments=with_gaps(items), cfo_hz=-8e3, snr_db=30.0, ldpc_cfg=LDPC_CAPS))

    # Padding to one symbol at 8 MHz MCS 9: the same codeword for 14, 75 and 76 bytes
    ack = mac.ack_frame(OWN_ADDRESS)
    items = [ldpc_item(8, 9, ack, 0x21), ldpc_item(8, 9, own_frame(75, 330, 0x75), 0x22),
             ldpc_item(8, 9, own_frame(76, 331, 0x76), 0x23)]
    layouts = [ldpc_layout_of(i) for i in items]
    for item, layout in zip(items, layouts):
        assert (layout.n_sym, layout.n_cw, layout.length, layout.n_pld) == (1, 1, 1944, 1560)
        assert (layout.n_shrt, layout.n_punc, layout.n_rep) == (60, 12, 0), layout
    assert [layout.n_pld - 8 - 8 * len(i.ppdu.psdu) for i, layout in zip(items, layouts)] == [
        1440, 952, 944]
    out.append(Case(
        "ldpc_w8_mcs9", 303,
        "14-, 75- and 76-byte PSDUs at 8 MHz MCS 9 with LDPC, padded with 1440, 952 and 944 "
        "bits to one symbol: one 1944 codeword each, 60 shortened and 12 punctured bits",
        ctrl=LDPC_CTRL, width=8, builds=("ap",), segments=with_gaps(items, 400, 800, 800),
        cfo_hz=6e3, snr_db=35.0, ldpc_cfg=LDPC_CAPS))

    # Two codewords: an even split, and the uneven splits of odd shortening
    frames = [own_frame(100, 333, 0x5A), own_frame(100, 334, 0xA5)]
    items = [ldpc_item(8, 9, own_frame(300, 332, 0x40), 0x24),
             ldpc_ampdu_item(8, 2, frames, 0x25, fmt="long"),
             ldpc_item(8, 2, own_frame(306, 335, 0x4C), 0x35)]
    even, uneven, unaggregated = (ldpc_layout_of(i) for i in items)
    assert (even.n_cw, even.info_bits(0), even.info_bits(1)) == (2, 1560, 1560), even
    assert (uneven.n_cw, uneven.info_bits(0), uneven.info_bits(1)) == (2, 877, 878), uneven
    assert (unaggregated.n_cw, unaggregated.info_bits(0), unaggregated.info_bits(1)) == (
        2, 1228, 1229), unaggregated
    out.append(Case(
        "ldpc_two_codewords", 304,
        "Two-codeword LDPC PPDUs at 8 MHz: a 300-byte PSDU at MCS 9 (two 1944 codewords of 1560 "
        "information bits), an S1G_LONG A-MPDU at MCS 2 whose odd shortening gives 877 and 878 "
        "information bits, and a 306-byte PSDU at MCS 2 padded to 8 symbols, 1228 and 1229",
        ctrl=LDPC_CTRL, width=8, builds=("ap",), segments=with_gaps(items, 400, 800, 800),
        cfo_hz=-5e3, snr_db=35.0, ldpc_cfg=LDPC_CAPS))

    frames = [own_frame(40, 340, 0x12), own_frame(60, 341, 0x22), own_frame(50, 342, 0x42)]
    out.append(Case(
        "ldpc_ampdu", 305,
        "An LDPC A-MPDU of three MPDUs, 2 MHz S1G_LONG MCS 4 with short GI, ID filter on",
        ctrl=LDPC_CTRL | CTRL_ID_FILTER,
        segments=with_gaps([ldpc_ampdu_item(2, 4, frames, 0x26, fmt="long", sgi=True)]),
        snr_db=30.0, ldpc_cfg=LDPC_CAPS))

    frames = [own_frame(40, 343, 0x13), own_frame(60, 344, 0x23), own_frame(52, 345, 0x43)]
    psdu = ldpc_ampdu(frames, 4, 3)
    broken = bytearray(psdu)
    second = 4 + len(frames[0]) + (-len(frames[0]) % 4)
    broken[second] ^= 0x08
    assert not mac.delimiter_valid(bytes(broken[second:second + 4]))
    out.append(Case(
        "ldpc_ampdu_resync", 306,
        "A 4 MHz MCS 3 LDPC A-MPDU with the second delimiter's length corrupted; the third MPDU "
        "is found by the signature scan",
        ctrl=LDPC_CTRL | CTRL_ID_FILTER, width=4,
        segments=with_gaps([Item(tx.Ppdu(width=4, mcs=3, id=OWN_ID, psdu=bytes(broken),
                                         aggregation=True, seed=0x27, ldpc=True),
                                 mpdus=[cases.ExpectedMpdu(0, True, False, True, False, frames[0]),
                                        cases.ExpectedMpdu(1, True, True, True, False,
                                                           frames[2])])]),
        snr_db=30.0, ldpc_cfg=LDPC_CAPS))

    items = [ldpc_ampdu_item(2, 7, [own_frame(90, 346, 0x14)], 0x28),
             ldpc_item(2, 4, own_frame(37, 347, 0x24), 0x29, fmt="long", sgi=True)]
    layouts = [ldpc_layout_of(i) for i in items]
    assert layouts[0].n_sym == layouts[0].n_sym_init + 1 == 4
    assert layouts[1].n_sym == layouts[1].n_sym_init + 1
    out.append(Case(
        "ldpc_extra_symbol", 307,
        "Two LDPC PPDUs with the extra symbol: a 2 MHz MCS 7 A-MPDU whose LENGTH of 4 symbols "
        "counts it, and a 37-byte MPDU at MCS 4 in S1G_LONG with short GI",
        ctrl=LDPC_CTRL, segments=with_gaps(items), snr_db=30.0, ldpc_cfg=LDPC_CAPS))

    foreign = mac.frame_with_length(FOREIGN_ADDRESS, PEER_ADDRESS, 40, 348)
    own = own_frame(40, 349, 0x25)
    items = [Item(tx.Ppdu(mcs=2, id=OWN_ID, psdu=foreign, seed=0x2A, ldpc=True),
                  reason="filtered"),
             ldpc_item(2, 2, own, 0x2B)]
    out.append(Case(
        "ldpc_filtered_ra", 308,
        "A 40-byte LDPC MPDU to a foreign receiver address with the RA filter on, then one to "
        "the own address",
        ctrl=LDPC_CTRL | CTRL_RA_FILTER, segments=with_gaps(items), snr_db=30.0,
        ldpc_cfg=LDPC_CAPS))

    first = own_frame(60, 350, 0x26)
    second = own_frame(40, 351, 0x36)
    items = [Item(tx.Ppdu(mcs=1, id=OWN_ID, psdu=first, seed=0x2C, ldpc=True),
                  reason="unsupported"),
             Item(tx.Ppdu(mcs=1, id=OWN_ID, psdu=second, seed=0x2D), mpdus=[plain(second)])]
    out.append(Case(
        "ldpc_disabled", 309,
        "An LDPC PPDU with CTRL.LDPC_EN clear: unsupported, it sleeps to the computed end; a BCC "
        "PPDU 200 samples later is decoded",
        segments=with_gaps(items), snr_db=30.0))

    frames = [own_frame(50, 352 + k, 0x17 + 16 * k) for k in range(4)]
    items = [Item(tx.Ppdu(mcs=3, id=OWN_ID, psdu=frames[0], seed=0x2E), mpdus=[plain(frames[0])]),
             ldpc_item(2, 3, frames[1], 0x2F),
             ldpc_item(2, 5, frames[2], 0x30, fmt="long"),
             Item(tx.Ppdu(mcs=5, id=OWN_ID, psdu=frames[3], seed=0x31), mpdus=[plain(frames[3])])]
    out.append(Case(
        "ldpc_bcc_mix", 310,
        "BCC, LDPC, LDPC, BCC PPDUs at 2 MHz, 200 samples apart, so LDPC follows BCC and BCC "
        "follows LDPC directly",
        ctrl=LDPC_CTRL, segments=with_gaps(items), snr_db=30.0, ldpc_cfg=LDPC_CAPS))

    frame200 = own_frame(200, 356, 0x38)
    item = Item(tx.Ppdu(mcs=3, id=OWN_ID, psdu=frame200, seed=0x32, ldpc=True),
                reason="carrier_lost", cut_after=13)
    layout = ldpc_layout_of(item)
    first_end = layout.sent_bits(0) + layout.repeat(0)
    n_cbps = phy.mcs_params(2, 3)[1]
    assert layout.n_cw == 2 and first_end < 13 * n_cbps < layout.n_avbits
    out.append(Case(
        "ldpc_carrier_lost", 311,
        "A 200-byte LDPC PPDU at 2 MHz MCS 3 (two codewords) stops after its 13th data symbol, "
        "in the middle of the second codeword; low noise follows",
        ctrl=LDPC_CTRL, segments=[("noise", 400), item, ("noise", 3200)], ldpc_cfg=LDPC_CAPS))

    frames = [own_frame(400, 357 + k, 0x19 + 32 * k) for k in range(3)]
    out.append(Case(
        "ldpc_w8_ampdu", 312,
        "An 8 MHz MCS 9 LDPC A-MPDU of three 400-byte MPDUs, seven codewords, for the reset "
        "and buffer-overflow scenarios",
        ctrl=LDPC_CTRL | CTRL_ID_FILTER, width=8, builds=("ap",),
        segments=with_gaps([ldpc_ampdu_item(8, 9, frames, 0x33)], lead=800, tail=800),
        cfo_hz=4e3, snr_db=35.0, ldpc_cfg=LDPC_CAPS))

    frames = [own_frame(400, 360 + k, 0x1B + 32 * k) for k in range(3)]
    out.append(Case(
        "ldpc_w4_ampdu", 313,
        "A 4 MHz MCS 7 LDPC A-MPDU of three 400-byte MPDUs, for the reset and buffer-overflow "
        "scenarios of both builds",
        ctrl=LDPC_CTRL | CTRL_ID_FILTER, width=4,
        segments=with_gaps([ldpc_ampdu_item(4, 7, frames, 0x34)], lead=600, tail=600),
        cfo_hz=-4e3, snr_db=32.0, ldpc_cfg=LDPC_CAPS))

    # The same A-MPDU with enough noise that some codewords take a second iteration
    out.append(Case(
        "ldpc_w4_ampdu_noisy", 330,
        "A 4 MHz MCS 7 LDPC A-MPDU of three 400-byte MPDUs at 27 dB SNR, whose codewords need "
        "more than one iteration, for the iteration-cap scenario of the station build",
        ctrl=LDPC_CTRL | CTRL_ID_FILTER, width=4,
        segments=with_gaps([ldpc_ampdu_item(4, 7, frames, 0x34)], lead=600, tail=600),
        cfo_hz=-4e3, snr_db=27.0, ldpc_cfg=LDPC_CAPS))

    # A 1-byte and a 2-byte PSDU, whose constant lines are the most against the fewest LLRs
    one = bytes((0x5A,))
    two = bytes((0xC3, 0x3C))
    frame = own_frame(40, 363, 0x27)
    items = [Item(tx.Ppdu(mcs=7, id=OWN_ID, psdu=one, seed=0x36, ldpc=True),
                  mpdus=[cases.ExpectedMpdu(0, False, False, False, False, one)]),
             Item(tx.Ppdu(mcs=6, id=OWN_ID, psdu=two, seed=0x37, ldpc=True),
                  mpdus=[cases.ExpectedMpdu(0, False, False, False, False, two)]),
             ldpc_item(2, 7, frame, 0x38)]
    layout = ldpc_layout_of(items[0])
    assert (layout.n_sym, layout.length, layout.n_pld, layout.n_shrt, layout.n_rep) == (
        2, 648, 260, 280, 256), layout
    out.append(Case(
        "ldpc_w2_mcs7_1byte", 314,
        "A 1-byte PSDU at 2 MHz MCS 7 with LDPC (one 648 codeword of 260 information bits, 280 "
        "shortened, 256 repeated), a 2-byte PSDU at MCS 6, then a 40-byte MPDU at MCS 7",
        ctrl=LDPC_CTRL, segments=with_gaps(items), snr_db=30.0, ldpc_cfg=LDPC_CAPS))

    # Unaggregated PSDUs whose padding to whole symbols changes the layout
    for name, seed, width, picks in (
            ("ldpc_npld_w2", 315, 2, ((0, 100, "extra"), (2, 48, "length"), (3, 234, "count"))),
            ("ldpc_npld_w4", 316, 4, ((1, 67, "length"), (5, 216, "extra"), (3, 30, "extra"))),
            ("ldpc_npld_w8", 317, 8, ((3, 117, "count"), (0, 234, "count"), (2, 43, "length")))):
        items = []
        notes = []
        for index, (mcs, length, change) in enumerate(picks):
            item = ldpc_item(width, mcs, own_frame(length, 364 + 4 * (seed - 315) + index,
                                                   0x51 + 16 * index), 0x39 + index,
                             fmt="long" if index == 1 else "short", sgi=index == 2)
            padded = ldpc_layout_of(item)
            plain_layout = byte_reading_layout(item.ppdu)
            differs = {"extra": padded.n_sym != plain_layout.n_sym,
                       "length": padded.length != plain_layout.length,
                       "count": padded.n_cw != plain_layout.n_cw}
            assert differs[change], (name, mcs, length, padded, plain_layout)
            items.append(item)
            notes.append(f"MCS {mcs} {length} bytes ({padded.n_cw} x {padded.length}, "
                         f"{padded.n_sym} symbols)")
        out.append(Case(
            name, seed,
            f"Unaggregated LDPC PPDUs at {width} MHz whose padding to N_SYM_init N_DBPS changes "
            "the extra symbol, the codeword length or the codeword count: " + ", ".join(notes),
            ctrl=LDPC_CTRL, width=width, builds=("ap",) if width == 8 else ("ap", "sta"),
            segments=with_gaps(items, 200 * width, 200 * width, 200 * width),
            cfo_hz=3e3, snr_db=32.0, ldpc_cfg=LDPC_CAPS))

    # The heaviest repetition: by the extra-symbol rule (8 MHz MCS 7, one symbol and the extra
    # one, least and most padding) and by any SIG (8 MHz MCS 9 with the extra bit set)
    items = [ldpc_item(8, 7, own_frame(40, 376, 0x61), 0x3C),
             ldpc_item(8, 7, own_frame(145, 377, 0x62), 0x3D),
             ldpc_item(8, 9, own_frame(60, 378, 0x63), 0x3E, ldpc_extra=True)]
    layouts = [ldpc_layout_of(i) for i in items]
    assert [(p.repeat(0), p.sent_bits(0), p.n_sym) for p in layouts] == [
        (1314, 1494, 2), (1314, 1494, 2), (1860, 1884, 2)], layouts
    out.append(Case(
        "ldpc_w8_repeat", 318,
        "The heaviest LDPC repetition at 8 MHz: 40- and 145-byte PSDUs at MCS 7 in one symbol "
        "and the extra one (1314 repeated bits over 1494 sent), and a 60-byte PSDU at MCS 9 "
        "whose SIG sets the extra bit (1860 over 1884)",
        ctrl=LDPC_CTRL, width=8, builds=("ap",), segments=with_gaps(items, 400, 800, 800),
        cfo_hz=-3e3, snr_db=35.0, ldpc_cfg=LDPC_CAPS))

    # Repetition of every transmitted bit once, with the extra bit set in the SIG
    items = [ldpc_item(4, 5, own_frame(40, 379, 0x64), 0x3F, ldpc_extra=True),
             ldpc_item(4, 7, own_frame(60, 380, 0x65), 0x40, fmt="long", ldpc_extra=True)]
    layouts = [ldpc_layout_of(i) for i in items]
    assert [(p.repeat(0), p.sent_bits(0), p.length) for p in layouts] == [
        (648, 648, 648), (648, 648, 648)], layouts
    out.append(Case(
        "ldpc_w4_repeat", 319,
        "Two one-symbol LDPC PPDUs at 4 MHz (MCS 5 and MCS 7) whose SIG sets the extra bit, so "
        "each repeats all 648 bits of its codeword once",
        ctrl=LDPC_CTRL, width=4, segments=with_gaps(items, 400, 600, 600),
        cfo_hz=5e3, snr_db=32.0, ldpc_cfg=LDPC_CAPS))
    return out


def ldpc_counter_cases():
    out = []

    def noisy(width, mcs, length, sequence, seed):
        item = ldpc_item(width, mcs, own_frame(length, sequence, 0x70 + sequence % 16), seed)
        item.ldpc_noisy = True
        return item

    # The cap of the channel's width differs from the other two fields in every case. At 12 dB
    # the noise lies 2 dB over the energy-detect threshold at reset, so that case raises it.
    for name, seed, width, caps, snr_db, builds, note, threshold_db in (
            ("ldpc_cap1_w2", 320, 2, (1, 5, 9), 18.0, ("ap", "sta"), "a cap of 1 at 2 MHz", None),
            ("ldpc_cap0_w4", 321, 4, (5, 0, 9), 18.0, ("ap", "sta"),
             "a cap field of 0 at 4 MHz, which counts as 1", None),
            ("ldpc_cap4_w8", 322, 8, (1, 0, 4), 15.0, ("ap",), "a cap of 4 at 8 MHz", None),
            ("ldpc_low_snr_w2", 323, 2, (31, 16, 16), 12.0, ("ap", "sta"),
             "the largest cap, 31, at 2 MHz", 50)):
        items = [noisy(width, 5, length, 400 + 4 * (seed - 320) + k, 0x41 + 3 * k)
                 for k, length in enumerate((100, 200, 300))]
        cfg = caps[0] | caps[1] << 8 | caps[2] << 16
        out.append(Case(
            name, seed,
            f"Three LDPC PPDUs of 100, 200 and 300 bytes at {width} MHz MCS 5, SNR {snr_db:g} dB, "
            f"with LDPC_CFG caps of {caps[0]}, {caps[1]} and {caps[2]} at 2, 4 and 8 MHz, so "
            f"{note}; codewords may fail their parity checks",
            ctrl=LDPC_CTRL, width=width, builds=builds,
            segments=with_gaps(items, 200 * width, 200 * width, 200 * width),
            snr_db=snr_db, ldpc_cfg=cfg, energy_threshold_db=threshold_db))
    return out


def exact_ampdu_item(width, mcs, n_sym_init, frames, seed):
    """An LDPC A-MPDU whose last MPDU ends with the PSDU, so no EOF padding follows it."""
    capacity = tx.ldpc_psdu_capacity(width, mcs, n_sym_init)
    psdu = mac.build_ampdu(frames, capacity)
    assert len(psdu) == capacity and psdu.endswith(frames[-1]), (mcs, capacity)
    return Item(tx.Ppdu(width=width, mcs=mcs, id=OWN_ID, psdu=psdu, aggregation=True, seed=seed,
                        ldpc=True),
                mpdus=[cases.ExpectedMpdu(i, True, False, coding.fcs_ok(f), False, f)
                       for i, f in enumerate(frames)])


def checked_mpdus(item):
    """Expected MPDUs of an A-MPDU item, confirmed by the model's deaggregator."""
    parsed = mac.parse_ampdu(item.ppdu.psdu)
    assert [(m.index, m.resync, m.fcs_ok, m.truncated, m.data) for m in item.mpdus] == parsed
    return item


def stall_frames(first_sequence):
    """MPDUs of every last-beat size that fill exactly 1,023 buffer words."""
    frames = [mac.ack_frame(OWN_ADDRESS)]
    for index, length in enumerate((997, 31, 998)):
        frames.append(own_frame(length, first_sequence + index, 0x21 + 0x10 * index))
    frames.append(bytes((0x6D,)))
    for index, length in enumerate((999, 34, 1000)):
        frames.append(own_frame(length, first_sequence + 3 + index, 0x51 + 0x10 * index))
    frames.append(bytes((0x15, 0x26, 0x37, 0x48)))
    assert sum(-(-len(f) // 4) for f in frames) == BUFFER_WORDS
    return frames


def ldpc_output_cases():
    out = []

    # Unaggregated PSDUs with every last-beat size, some ending exactly with the data field
    three = bytes((0xE5, 0x5E, 0x96))
    single = [(7, three), (7, own_frame(45, 400, 0x81)), (7, own_frame(134, 401, 0x82)),
              (5, own_frame(107, 402, 0x83)), (3, own_frame(80, 403, 0x84))]
    items = []
    for index, (mcs, frame) in enumerate(single):
        items.append(Item(tx.Ppdu(width=4, mcs=mcs, id=OWN_ID, psdu=frame, seed=0x41 + index,
                                  ldpc=True),
                          mpdus=[cases.ExpectedMpdu(0, False, False, coding.fcs_ok(frame), False,
                                                    frame)]))
    for item in items[2:]:
        n_dbps = phy.mcs_params(4, item.ppdu.mcs)[2]
        assert (8 * len(item.ppdu.psdu) + phy.SERVICE_BITS) % n_dbps == 0

    # A-MPDUs with MPDUs of 1 to 4 bytes, an ACK and padding of 0 to 3 bytes, whose last
    # MPDU ends on a partial word of 3, 2 and 1 bytes with the PSDU
    short = [bytes((0x5B,)), bytes((0xA6, 0x6A)), bytes((0x71, 0x17, 0x39)),
             bytes((0x11, 0x22, 0x33, 0x44))]
    first = short + [mac.ack_frame(OWN_ADDRESS)] + [
        own_frame(length, 404 + k, 0x90 + k) for k, length in enumerate((49, 50, 51, 247))]
    second = [own_frame(48, 408, 0xA0), own_frame(45, 409, 0xA1), own_frame(134, 410, 0xA2)]
    third = [own_frame(46, 411, 0xB0), own_frame(53, 412, 0xB1), own_frame(45, 413, 0xB2)]
    items += [checked_mpdus(exact_ampdu_item(4, 7, 7, first, 0x46)),
              checked_mpdus(exact_ampdu_item(4, 4, 6, second, 0x47)),
              checked_mpdus(exact_ampdu_item(4, 5, 3, third, 0x48))]
    assert [len(i.ppdu.psdu) % 4 for i in items[5:]] == [3, 2, 1]
    out.append(Case(
        "ldpc_last_beat_w4", 320,
        "LDPC PPDUs at 4 MHz whose MPDUs end on last beats of 1 to 4 bytes: PSDUs of 3, 45, 134, "
        "107 and 80 bytes (the last three fill their symbols exactly), and three A-MPDUs with "
        "MPDUs of 1 to 4 bytes, an ACK, delimiter padding of 0 to 3 bytes and a last MPDU that "
        "ends with the PSDU on a partial word of 3, 2 and 1 bytes",
        ctrl=LDPC_CTRL, width=4, segments=with_gaps(items), cfo_hz=-6e3, snr_db=32.0,
        ldpc_cfg=LDPC_CAPS))

    # A-MPDUs whose MPDUs fill exactly the 1,023 buffer words that a stalled MAC can leave
    # waiting without an overflow, then a PPDU written after the buffer has wrapped
    for name, seed, width, mcs, builds, sequence in (
            ("ldpc_stall_w8", 321, 8, 9, ("ap",), 420),
            ("ldpc_stall_w4", 322, 4, 7, ("ap", "sta"), 430)):
        frames = stall_frames(sequence)
        burst = ldpc_ampdu_item(width, mcs, frames, seed & 0x7F)
        burst.mpdus = [cases.ExpectedMpdu(i, True, False, coding.fcs_ok(f), False, f)
                       for i, f in enumerate(frames)]
        checked_mpdus(burst)
        after = own_frame(203, sequence + 6, 0xC0)
        n_sym = ldpc_layout_of(burst).n_sym
        out.append(Case(
            name, seed,
            f"An LDPC A-MPDU at {width} MHz MCS {mcs} ({n_sym} data symbols) of nine MPDUs of "
            "1 to 1,000 bytes that fill exactly 1,023 buffer words, then a 203-byte MPDU",
            ctrl=LDPC_CTRL, width=width, builds=builds,
            segments=with_gaps([burst, ldpc_item(width, mcs, after, (seed + 1) & 0x7F)],
                               200 * width, 200 * width, 200 * width),
            cfo_hz=4e3, snr_db=34.0, ldpc_cfg=LDPC_CAPS))
    return out


# 1 MHz cases
LDPC_CFG_RESET_1MHZ = LDPC_CFG_RESET | 11 << 24
W1_LDPC_CFG = LDPC_CFG_RESET | 16 << 24
W1_LDPC_CTRL = CTRL_RX_ENABLE | CTRL_LDPC_ENABLE
W1_MCS = (0, 1, 2, 3, 4, 5, 6, 7, 10)


def shaped_samples(item, samples):
    """Samples of an item, its STF drawn out earlier and resampled to the receiver's rate."""
    if item.lead:
        # The STF repeats every 8 samples at 1 MHz, so its earlier samples are its later ones
        samples = np.concatenate((samples[160 - item.lead:160], samples))
    if item.rate is not None:
        up, down = item.rate
        samples = resample_poly(samples, up, down)
    return samples


def override_expected(record, item):
    if not item.expect:
        return
    for name in ("fmt", "width", "n_sym", "mcs", "length", "aggregation", "sgi"):
        if name in item.expect:
            setattr(record, name, item.expect[name])
    if "end" in item.expect:
        record.end = record.start + item.expect["end"]


def w1_ppdu(mcs, psdu, seed, **options):
    return tx.Ppdu(fmt="1m", width=1, mcs=mcs, psdu=psdu, seed=seed & 0x7F or 0x5D, **options)


def w1_item(mcs, frame, seed, **options):
    return Item(w1_ppdu(mcs, frame, seed, **options), mpdus=[plain(frame)])


def w1_ampdu_item(mcs, frames, seed, ldpc=False, **options):
    if ldpc:
        psdu = ldpc_ampdu(frames, 1, mcs)
    else:
        psdu, _ = aggregated(frames, mcs, 1)
    return checked_mpdus(Item(w1_ppdu(mcs, psdu, seed, aggregation=True, ldpc=ldpc, **options),
                              mpdus=[cases.ExpectedMpdu(i, True, False, coding.fcs_ok(f), False, f)
                                     for i, f in enumerate(frames)]))


def wrong_width_item(ppdu, receiver_width, rate):
    """A PPDU of the other width, which the width check ends unsupported before its SIG."""
    plan = phy.PLANS[receiver_width]
    symbol = plan.n_fft + plan.guard
    return Item(ppdu, reason="unsupported", rate=rate,
                expect={"fmt": "1m" if receiver_width == 1 else "short", "width": receiver_width,
                        "n_sym": 0, "end": 320 + symbol})


def cases_1mhz():
    out = []

    # Sweep every MCS of each build with BCC, normal and short GI in turn
    items = []
    for index, mcs in enumerate(W1_MCS):
        for sgi in (False, True):
            frame = own_frame(40, 600 + 2 * index + sgi, 0x40 + index)
            items.append(w1_item(mcs, frame, 0x11 + 2 * index + sgi, sgi=sgi))
    out.append(Case(
        "w1_sweep", 601,
        "1 MHz S1G_1M, 40-byte MPDUs at MCS 0 to 7 and 10, each with normal and then short GI",
        width=1, segments=with_gaps(items, gap=80, lead=300, tail=300), cfo_hz=10e3,
        snr_db=35.0))

    items = []
    for index, mcs in enumerate((8, 9)):
        for sgi in (False, True):
            frame = own_frame(60, 620 + 2 * index + sgi, 0x50 + index)
            items.append(w1_item(mcs, frame, 0x21 + 2 * index + sgi, sgi=sgi))
    out.append(Case(
        "w1_sweep_mcs8_9", 602,
        "1 MHz S1G_1M, 60-byte MPDUs at MCS 8 and 9 with normal and short GI (access point)",
        width=1, builds=("ap",), segments=with_gaps(items, gap=80, lead=300, tail=300),
        cfo_hz=-8e3, snr_db=38.0))

    items = []
    for index, mcs in enumerate(W1_MCS):
        frame = own_frame(60, 640 + index, 0x60 + index)
        items.append(w1_item(mcs, frame, 0x31 + index, sgi=bool(index % 2), ldpc=True))
    out.append(Case(
        "w1_ldpc_sweep", 603,
        "1 MHz LDPC, 60-byte MPDUs at MCS 0 to 7 and 10, short GI on every second PPDU",
        ctrl=W1_LDPC_CTRL, ldpc_cfg=W1_LDPC_CFG, width=1,
        segments=with_gaps(items, gap=80, lead=300, tail=300), cfo_hz=6e3, snr_db=35.0))

    items = [w1_item(mcs, own_frame(80, 660 + i, 0x70 + i), 0x41 + i, sgi=bool(i), ldpc=True)
             for i, mcs in enumerate((8, 9))]
    out.append(Case(
        "w1_ldpc_mcs8_9", 604,
        "1 MHz LDPC, 80-byte MPDUs at MCS 8 and 9, the second with short GI (access point)",
        ctrl=W1_LDPC_CTRL, ldpc_cfg=W1_LDPC_CFG, width=1, builds=("ap",),
        segments=with_gaps(items, gap=80, lead=300, tail=300), cfo_hz=-5e3, snr_db=38.0))

    # Send A-MPDUs with traveling pilots and the smoothing bit
    items = [
        w1_ampdu_item(2, [own_frame(n, 680 + i, 0x80 + i) for i, n in enumerate((40, 60, 50))],
                      0x51, traveling=True, smoothing=True),
        w1_ampdu_item(10, [own_frame(32, 690), own_frame(36, 691)], 0x52, traveling=True,
                      sgi=True),
        w1_ampdu_item(4, [own_frame(70, 692), own_frame(90, 693)], 0x53, ldpc=True,
                      traveling=True, smoothing=True),
        w1_item(5, own_frame(120, 694), 0x54, traveling=True, sgi=True),
    ]
    out.append(Case(
        "w1_ampdu_tp", 605,
        "1 MHz A-MPDUs with traveling pilots: three MPDUs at MCS 2 with the smoothing bit, two "
        "at MCS 10 with short GI, two at MCS 4 with LDPC and the smoothing bit, then a 120-byte "
        "MPDU at MCS 5 with short GI",
        ctrl=W1_LDPC_CTRL, ldpc_cfg=W1_LDPC_CFG, width=1,
        segments=with_gaps(items, gap=80, lead=300, tail=300), cfo_hz=12e3, ppm=10.0,
        snr_db=32.0))

    # Send the longest PPDU, 511 bytes at MCS 10 over 684 symbols, past both pilot wraps
    for name, seed, ldpc in (("w1_long_mcs10", 606, False), ("w1_long_mcs10_ldpc", 607, True)):
        frame = own_frame(511, 700 + ldpc, 0x90 + ldpc)
        item = w1_item(10, frame, 0x61 + ldpc, traveling=True, ldpc=ldpc)
        assert tx.transmit(item.ppdu).n_sym >= 684
        out.append(Case(
            name, seed,
            f"1 MHz MCS 10 {'LDPC' if ldpc else 'BCC'}, one 511-byte MPDU over 684 data symbols "
            "with traveling pilots, +20 kHz CFO and 25 ppm SFO",
            ctrl=W1_LDPC_CTRL if ldpc else CTRL_RX_ENABLE,
            ldpc_cfg=W1_LDPC_CFG if ldpc else None, width=1,
            segments=with_gaps([item], lead=300, tail=300), cfo_hz=20e3, ppm=25.0, snr_db=25.0))

    # Draw the STF out 4, 8 and 12 samples early, so that coarse timing is up to 1.5 T_cp early
    items = []
    for i, (mcs, lead) in enumerate(((0, 4), (10, 8), (5, 12), (3, 12))):
        items.append(w1_item(mcs, own_frame(60, 710 + i, 0xA0 + i), 0x71 + i))
        items[-1].lead = lead
    out.append(Case(
        "w1_early_timing", 608,
        "1 MHz PPDUs at MCS 0, 10, 5 and 3 whose STF is drawn out 4, 8, 12 and 12 samples "
        "earlier, with a second tap at -10 dB",
        width=1, segments=with_gaps(items, gap=120, lead=300, tail=300), second_tap_db=-10.0,
        cfo_hz=-15e3, snr_db=30.0))

    # Play a PPDU of the other width, which ends unsupported at once, then one of the right width
    wide = tx.Ppdu(mcs=0, id=OWN_ID, psdu=own_frame(100, 720), seed=0x23)
    out.append(Case(
        "w1_rx_w2_ppdu", 609,
        "A 2 MHz S1G_SHORT MCS 0 PPDU seen through the 1 MHz channel (resampled to 1 Msps), "
        "then a 1 MHz MCS 0 PPDU",
        width=1, segments=with_gaps([wrong_width_item(wide, 1, (1, 2)),
                                     w1_item(0, own_frame(60, 721), 0x24)], gap=200),
        cfo_hz=5e3, snr_db=35.0))
    narrow = w1_ppdu(0, own_frame(60, 722), 0x25)
    out.append(Case(
        "w2_rx_w1_ppdu", 610,
        "A 1 MHz S1G_1M MCS 0 PPDU in a 2 MHz channel (resampled to 2 Msps), then a 2 MHz MCS 0 "
        "PPDU",
        width=2, segments=with_gaps([wrong_width_item(narrow, 2, (2, 1)),
                                     Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=own_frame(100, 723),
                                                  seed=0x26), mpdus=[plain(own_frame(100, 723))])],
                                    gap=400), cfo_hz=5e3, snr_db=35.0))

    # Send foreign and own A-MPDUs through the early address check
    foreign = [mac.frame_with_length(FOREIGN_ADDRESS, PEER_ADDRESS, n, 730 + i, 0xB0 + i)
               for i, n in enumerate((80, 60, 70))]
    own = [own_frame(n, 740 + i, 0xC0 + i) for i, n in enumerate((80, 60, 70))]
    broken = bytearray(own[0])
    broken[5] ^= 0x04
    broken = bytes(broken)
    items = [
        Item(w1_ampdu_item(3, foreign[:1], 0x81).ppdu, reason="filtered"),
        Item(w1_ampdu_item(3, foreign, 0x82).ppdu, reason="filtered",
             mpdus=w1_ampdu_item(3, foreign, 0x82).mpdus[:1]),
        w1_ampdu_item(3, own[:1], 0x83),
        w1_ampdu_item(3, own, 0x84),
        w1_ampdu_item(3, [broken] + own[1:], 0x85),
    ]
    assert mac.first_delimiter_eof(items[0].ppdu.psdu) and not mac.first_delimiter_eof(
        items[1].ppdu.psdu)
    out.append(Case(
        "w1_ampdu_ra", 611,
        "1 MHz A-MPDUs at MCS 3 with the RA filter on: a foreign one of one MPDU (EOF set) and of "
        "three, an own one of one and of three, and an own one of three whose first MPDU has a "
        "bit of Address 1 flipped",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER, width=1,
        segments=with_gaps(items, gap=100, lead=300, tail=300), cfo_hz=3e3, snr_db=33.0))

    # Send SIG failures, unsupported fields and foreign unaggregated PPDUs
    good = own_frame(50, 750)
    items = [
        Item(w1_ppdu(0, own_frame(50, 751), 0x91, corrupt_crc=True), reason="sig_crc"),
        Item(w1_ppdu(0, own_frame(50, 752), 0x92, extra={"NSTS": 1}), reason="unsupported"),
        Item(w1_ppdu(10, own_frame(30, 753), 0x93, extra={"STBC": 1}), reason="unsupported"),
        Item(w1_ppdu(2, own_frame(50, 754), 0x94, extra={"NDP": 1}), reason="unsupported"),
        w1_item(0, good, 0x95),
    ]
    out.append(Case(
        "w1_sig_errors", 612,
        "1 MHz: a SIG whose CRC fails, then SIGs announcing two streams, STBC and NDP, then a "
        "good PPDU",
        width=1, segments=with_gaps(items, gap=100, lead=300, tail=300), cfo_hz=-4e3,
        snr_db=32.0))
    items = [Item(w1_ppdu(0, mac.frame_with_length(FOREIGN_ADDRESS, PEER_ADDRESS, 60, 760), 0xA1),
                  reason="filtered"),
             w1_item(10, own_frame(40, 761), 0xA2)]
    out.append(Case(
        "w1_ra_filter", 613,
        "1 MHz with the RA filter on: a 60-byte MPDU to a foreign address, then one to the own "
        "address at MCS 10",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER, width=1,
        segments=with_gaps(items, gap=100, lead=300, tail=300), snr_db=32.0))
    out.append(Case(
        "w1_sta_mcs8_unsupported", 614,
        "1 MHz MCS 8 and 9, outside the station build, then MCS 10",
        width=1, builds=("sta",),
        segments=with_gaps([Item(w1_ppdu(8, own_frame(60, 770), 0xB1), reason="unsupported"),
                            Item(w1_ppdu(9, own_frame(60, 771), 0xB2), reason="unsupported"),
                            w1_item(10, own_frame(40, 772), 0xB3)], gap=100), snr_db=32.0))

    # Stop PPDUs in mid-data
    items = [Item(w1_ppdu(10, own_frame(200, 780), 0xC1), reason="carrier_lost", cut_after=120),
             w1_item(0, own_frame(40, 781), 0xC2)]
    out.append(Case(
        "w1_carrier_lost", 615,
        "1 MHz MCS 10, a 200-byte MPDU cut after 120 of its 270 data symbols, then a good PPDU",
        width=1, segments=with_gaps(items, gap=600, lead=300, tail=300), snr_db=25.0))
    items = [Item(w1_ppdu(4, own_frame(300, 782), 0xC3, ldpc=True), reason="carrier_lost",
                  cut_after=24),
             w1_item(7, own_frame(100, 783), 0xC4, ldpc=True)]
    out.append(Case(
        "w1_stop_mid_data", 616,
        "1 MHz LDPC MCS 4, a 300-byte MPDU that stops after 24 of its data symbols, then a good "
        "LDPC PPDU at MCS 7",
        ctrl=W1_LDPC_CTRL, ldpc_cfg=W1_LDPC_CFG, width=1,
        segments=with_gaps(items, gap=600, lead=300, tail=300), snr_db=28.0))

    # Write single PPDUs for the reset, stall, overflow and width-change scenarios
    out.append(Case(
        "w1_mcs0_clean", 617, "One 100-byte MPDU at 1 MHz MCS 0, no impairment", width=1,
        segments=[("noise", 300), w1_item(0, own_frame(100, 790), 0x5D), ("noise", 300)]))
    out.append(Case(
        "w1_mcs7_511", 618, "One 511-byte MPDU at 1 MHz MCS 7, SNR 35 dB", width=1,
        segments=[("noise", 200), w1_item(7, own_frame(511, 791, 0xD0), 0x5E), ("noise", 200)],
        snr_db=35.0))
    return out


def byte_reading_layout(ppdu):
    """Layout of an unaggregated PPDU under N_pld = 8 LENGTH + N_service, for comparison."""
    _, n_cbps, n_dbps, rate = phy.mcs_params(ppdu.width, ppdu.mcs)
    n_pld = 8 * len(ppdu.psdu) + phy.SERVICE_BITS
    n_sym_init = -(-n_pld // n_dbps)
    probe = ldpc.layout(n_sym_init, n_pld, n_cbps, rate, False)
    extra = ldpc.needs_extra_symbol(probe.n_punc, probe.n_shrt, probe.n_cw, probe.length, *rate)
    return ldpc.layout(n_sym_init, n_pld, n_cbps, rate, extra)


def spec_end_offset(ppdu, result, width):
    """Samples from the first STF sample to the end that the SIG as sent gives.

    N_LTF comes from N_STS, N_DBPS from the SIG width for N_STS streams or N_STS / 2 with STBC,
    the count is even with STBC, and an NDP has no data symbol. The transmitter always sends one
    LTF, so the extra LTFs push the data start back.
    """
    sent = tx.sig_values(ppdu, result.length)
    assert not sent["SGI"]
    plan = phy.PLANS[width]
    symbol = plan.n_fft + plan.guard
    n_sts = sent["NSTS"] + 1
    n_ltf = {1: 1, 2: 2, 3: 4, 4: 4}[n_sts]
    data_start = result.data_start + (n_ltf - 1) * symbol
    if sent["NDP"]:
        return data_start
    streams = n_sts // 2 if sent["STBC"] else n_sts
    n_dbps = phy.mcs_params(phy.CODE_WIDTH[sent["BW"]], sent["MCS"])[2] * streams
    if sent["AGGREGATION"]:
        n_sym = sent["LENGTH"]
    else:
        n_sym = -(-(8 * sent["LENGTH"] + phy.SERVICE_BITS + phy.TAIL_BITS) // n_dbps)
    if sent["STBC"]:
        n_sym += n_sym % 2
    return data_start + n_sym * symbol


def open_row_cases():
    out = []
    frame40 = own_frame(40, 80, 0x13)
    frame60 = own_frame(60, 81, 0x23)

    # Unsupported SIGs that sleep to their computed end, with energy detect idle so that
    # cca_busy shows that end. The LENGTH of the two-stream and 4 MHz SIGs is raised so that
    # their ends lie after the air end. The model's receiver counts the two-stream PPDU as one
    # stream, so a long gap follows it.
    sleepers = [
        ({"STBC": 1, "NSTS": 1}, "short", 400),
        ({"NSTS": 1, "LENGTH": 80}, "short", 1200),
        ({"MU_SU": 1}, "long", 400),
        ({"BW": 1, "LENGTH": 87}, "short", 400),
    ]
    segments = [("noise", 400)]
    for index, (extra, fmt, gap) in enumerate(sleepers):
        ppdu = tx.Ppdu(fmt=fmt, mcs=0, id=OWN_ID, psdu=frame40, seed=0x61 + index, extra=extra)
        segments += [Item(ppdu, reason="unsupported", spec_end=True), ("noise", gap)]
    segments += [Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame60, seed=0x69), mpdus=[plain(frame60)]),
                 ("noise", 400)]
    out.append(Case(
        "unsupported_sig", 160,
        "SIGs with STBC over two streams, two streams, MU and a 4 MHz bandwidth on a 2 MHz "
        "channel, each unsupported and asleep to the end its SIG gives, then a good PPDU",
        segments=segments, snr_db=30.0, energy_threshold_db=127,
        exp_note="the end of an unsupported PPDU is the one its SIG gives by the rules of the "
                 "SIG parser, which can lie after its air end"))

    # Reserved values and an NDP, which end with the SIG
    segments = [("noise", 400)]
    for index, extra in enumerate(({"MCS": 11}, {"STBC": 1}, {"NDP": 1})):
        ppdu = tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame40, seed=0x71 + index, extra=extra)
        segments += [Item(ppdu, reason="unsupported"), ("noise", 400)]
    segments += [Item(tx.Ppdu(mcs=0, id=OWN_ID, psdu=frame60, seed=0x79), mpdus=[plain(frame60)]),
                 ("noise", 400)]
    out.append(Case(
        "reserved_sig", 161,
        "SIGs with MCS 11, STBC with one stream and the NDP indication, each unsupported with "
        "nothing to sleep for, then a good PPDU",
        segments=segments, snr_db=30.0,
        exp_note="a reserved value or an NDP lists the air end, because its SIG gives no end "
                 "after the SIG itself"))

    # Both ID pairs with each uplink value, ID_MATCH1 set for uplink
    segments = [("noise", 400)]
    for index, (sig_id, uplink, reason) in enumerate(((OWN_ID, False, "good"),
                                                      (OWN_ID, True, "filtered"),
                                                      (GROUP_ID, True, "good"),
                                                      (GROUP_ID, False, "filtered"))):
        frame = own_frame(60, 82 + index, 0x10 * index)
        ppdu = tx.Ppdu(mcs=2, id=sig_id, uplink=uplink, psdu=frame, seed=0x41 + index)
        segments += [Item(ppdu, reason=reason, mpdus=[plain(frame)] if reason == "good" else []),
                     ("noise", 400)]
    out.append(Case(
        "uplink_id", 162,
        f"ID filter with ID_MATCH0 for ID {OWN_ID} downlink and ID_MATCH1 for ID {GROUP_ID} "
        "uplink, a PPDU of each ID with each uplink value",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER, segments=segments, snr_db=30.0,
        group_id=GROUP_ID, group_uplink=True))

    # Smoothing allowed on a channel of little delay spread
    segments = [("noise", 400)]
    for index, (fmt, mcs, smoothing, traveling, sgi) in enumerate((
            ("short", 7, True, False, False), ("short", 7, False, False, False),
            ("long", 5, True, False, False), ("short", 2, True, True, False),
            ("short", 7, True, False, True))):
        frame = own_frame(100, 86 + index, 0x20 + index)
        ppdu = tx.Ppdu(fmt=fmt, mcs=mcs, sgi=sgi, traveling=traveling, smoothing=smoothing,
                       id=OWN_ID, psdu=frame, seed=0x51 + index)
        segments += [Item(ppdu, mpdus=[plain(frame)]), ("noise", 400)]
    out.append(Case(
        "smoothing_mix", 163,
        "PPDUs with and without the SIG smoothing bit, S1G_SHORT and S1G_LONG, fixed and "
        "traveling pilots, with CTRL.SMOOTHING set",
        ctrl=CTRL_RX_ENABLE | CTRL_SMOOTHING, segments=segments, second_tap_db=-10.0,
        snr_db=30.0))

    # A second tap at 8 samples, where the (1, 2, 1) / 4 filter would leave an estimate error of
    # -16 dB on average and -9 dB at the notches, too much for 64-QAM. The receiver must not
    # smooth while either bit is clear. The echo keeps energy detect busy for 8 samples after
    # the PPDU, so energy detect is set idle.
    selective = [Path(35.0, -3.0, 8, 0.7)]
    segments = [("noise", 400)]
    for index, smoothing in enumerate((True, False)):
        frame = own_frame(100, 91 + index, 0x50 + index)
        ppdu = tx.Ppdu(mcs=7, smoothing=smoothing, id=OWN_ID, psdu=frame, seed=0x59 + index)
        segments += [Item(ppdu, mpdus=[plain(frame)]), ("noise", 400)]
    out.append(Case(
        "smoothing_selective", 164,
        "MCS 7 with and without the SIG smoothing bit behind a -3 dB tap at 8 samples, "
        "CTRL.SMOOTHING clear",
        segments=segments, paths=selective, energy_threshold_db=127))
    frame = own_frame(100, 93, 0x52)
    out.append(Case(
        "smoothing_selective_bit_clear", 165,
        "MCS 7 without the SIG smoothing bit behind a -3 dB tap at 8 samples, CTRL.SMOOTHING set",
        ctrl=CTRL_RX_ENABLE | CTRL_SMOOTHING,
        segments=[("noise", 400),
                  Item(tx.Ppdu(mcs=7, id=OWN_ID, psdu=frame, seed=0x5B), mpdus=[plain(frame)]),
                  ("noise", 400)],
        paths=selective, energy_threshold_db=127))

    # Filters off at detection, turned on by the testbench during the first PPDU, a one-symbol
    # ACK whose address is decoded only after its computed end
    segments = [("noise", 400)]
    for index, (sig_id, frame) in enumerate(((FOREIGN_ID, mac.ack_frame(FOREIGN_ADDRESS)),
                                             (FOREIGN_ID, own_frame(60, 96, 0x32)),
                                             (OWN_ID, mac.frame_with_length(
                                                 FOREIGN_ADDRESS, PEER_ADDRESS, 60, 97, 0x33)),
                                             (OWN_ID, own_frame(60, 98, 0x34)))):
        ppdu = tx.Ppdu(mcs=7, id=sig_id, psdu=frame, seed=0x31 + index)
        segments += [Item(ppdu, mpdus=[plain(frame)]), ("noise", 400)]
    out.append(Case(
        "config_meet", 166,
        "MCS 7 PPDUs: an ACK with a foreign ID and address, then 60-byte MPDUs with a foreign ID, "
        "a foreign address and the own ones, all received with both filters off",
        segments=segments, snr_db=30.0))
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
    if case.ctrl & CTRL_LDPC_ENABLE:
        notes.append("LDPC")
    writes = [
        (0x008, phy.CHAN_CODE[case.width], f"CHAN {case.width} MHz"),
        (0x00C, (1 << 10) | OWN_ID, f"ID_MATCH0 ID {OWN_ID}, downlink, enabled"),
    ]
    if case.group_id is not None:
        direction = "uplink" if case.group_uplink else "downlink"
        writes.append((0x010, (1 << 10) | int(case.group_uplink) << 9 | case.group_id,
                       f"ID_MATCH1 ID {case.group_id}, {direction}, enabled"))
    if case.ldpc_cfg is not None:
        caps = [(case.ldpc_cfg >> shift) & 0x1F for shift in (0, 8, 16)]
        note = "LDPC_CFG iteration caps {} (2 MHz), {} (4 MHz), {} (8 MHz)".format(*caps)
        if case.ldpc_cfg >> 24 & 0x1F:
            note += f", {case.ldpc_cfg >> 24 & 0x1F} (1 MHz)"
        writes.append((REG_LDPC_CFG, case.ldpc_cfg, note))
    if case.energy_threshold_db is not None:
        writes.append((0x020, AGC_CFG_RESET & ~0x7F00 | case.energy_threshold_db << 8,
                       f"AGC_CFG energy-detect threshold {case.energy_threshold_db} dB"))
    return writes + [
        (0x014, low, "MAC_ADDR_LO"),
        (0x018, high, "MAC_ADDR_HI"),
        (0x004, case.ctrl, "CTRL receive enable" + "".join(", " + n for n in notes)),
    ]


def truncated_prefix(item, result=None):
    """Bytes of the PSDU fully carried by the symbols sent before the cut."""
    _, n_cbps, n_dbps, _ = phy.mcs_params(item.ppdu.width, item.ppdu.mcs)
    usable = item.cut_after * n_dbps - phy.SERVICE_BITS
    params = result.ldpc_params if result is not None else None
    if params is not None:
        # Information bits come first in each codeword, so count those sent before the cut
        sent = item.cut_after * n_cbps
        offset = 0
        carried = 0
        for i in range(params.n_cw):
            carried += max(0, min(params.info_bits(i), sent - offset))
            offset += params.sent_bits(i) + params.repeat(i)
            if offset >= sent:
                break
        usable = carried - phy.SERVICE_BITS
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
        samples = shaped_samples(segment, samples)
        placed.append((segment, result, position))
        pieces.append(samples)
        position += len(samples)
    stream = np.concatenate(pieces)

    # Apply the channel of each chain in air order: taps, clock offset, frequency offset,
    # interferer, noise
    paths = case.paths or [Path(case.snr_db, case.second_tap_db)]
    columns = []
    for path in paths:
        received = stream
        if path.second_tap_db is not None:
            received = channel.two_tap(received, path.second_tap_db, path.delay, path.phase)
        received = channel.sample_offset(received, case.ppm)
        if case.drift_hz:
            received = channel.frequency_ramp(received, case.cfo_hz, case.cfo_hz + case.drift_hz,
                                              fs)
        elif case.cfo_hz:
            received = channel.frequency_offset(received, case.cfo_hz, fs)
        if case.interferer is not None:
            tone_index, power_db = case.interferer
            received = received + channel.tone(len(received), 10 ** (power_db / 10), tone_index,
                                               phy.PLANS[case.width].n_fft)
        if path.snr_db is not None:
            received = channel.awgn(rng, received, path.snr_db)

            # Raise the noise from the given line on with independent noise of the difference
            if case.noise_rise is not None:
                line, rise_db = case.noise_rise
                extra = 10 ** (-path.snr_db / 10) * (10 ** (rise_db / 10) - 1)
                received[line:] += channel.noise(rng, len(received) - line, extra)
        columns.append(channel.quantize(received, cases.SCALE))
    if len(columns) == 1:
        i_values, q_values = columns[0]
    else:
        i_values = np.stack([c[0] for c in columns], axis=1)
        q_values = np.stack([c[1] for c in columns], axis=1)

    expected = []
    for index, (item, result, start) in enumerate(placed):
        ppdu = item.ppdu
        rx_start = int(round(start * (1 + case.ppm * 1e-6)))
        mpdus = list(item.mpdus)
        if item.cut_after is not None:
            prefix = truncated_prefix(item, result)
            mpdus = [cases.ExpectedMpdu(0, False, False, False, True, prefix)]
        sent = tx.sig_values(ppdu, result.length)
        end = rx_start + item.lead + len(result.samples)
        if item.spec_end:
            end = rx_start + spec_end_offset(ppdu, result, case.width)
        expected.append(cases.ExpectedPpdu(
            index, rx_start, item.reason, ppdu.fmt,
            ppdu.width if ppdu.width == 1 else phy.CODE_WIDTH[sent["BW"]], sent["MCS"],
            sent["LENGTH"], bool(sent["AGGREGATION"]), bool(sent["SGI"]), sent["ID"],
            bool(sent["UPLINK"]), result.n_sym, end, mpdus, smoothing=bool(sent["SMOOTHING"])))
        override_expected(expected[-1], item)
        expected[-1].quality = expected_quality(
            case, item, result, quality.Link(case.snr_db, case.second_tap_db, ppm=case.ppm))
        expected[-1].ldpc = expected_ldpc(case, item, result)
    if any(item.ldpc_noisy for item, _, _ in placed):
        least_failures(case, table, placed, expected, i_values, q_values)
    return i_values, q_values, expected


def counts_ldpc(case):
    """A case whose PPDUs carry the expected LDPC counters."""
    return bool(case.ctrl & CTRL_LDPC_ENABLE) or any(
        isinstance(s, Item) and (s.ppdu.ldpc or s.ppdu.extra.get("CODING")) for s in case.segments)


def iteration_cap(case, width):
    cfg = LDPC_CFG_RESET_1MHZ if case.ldpc_cfg is None else case.ldpc_cfg
    return max(1, cfg >> {2: 0, 4: 8, 8: 16, 1: 24}[width] & 0x1F)


def id_filtered(case, ppdu):
    if not case.ctrl & CTRL_ID_FILTER or ppdu.uplink:
        return False
    return ppdu.id not in (OWN_ID, case.group_id)


def expected_ldpc(case, item, result):
    """Codewords the receiver decodes of one PPDU, and how many of them may fail."""
    if not counts_ldpc(case):
        return None
    cap = iteration_cap(case, item.ppdu.width)
    decoded = (item.ppdu.ldpc and result.ldpc_params is not None
               and bool(case.ctrl & CTRL_LDPC_ENABLE)
               and item.reason in ("good", "carrier_lost", "filtered")
               and not (item.reason == "filtered" and id_filtered(case, item.ppdu)))
    if not decoded:
        return cases.ExpectedLdpc(0, 0, 0, 0, cap)
    n_cw = result.ldpc_params.n_cw

    # The receiver address sits in codeword 0, and a PPDU that the address filter ends on its
    # first MPDU decodes that codeword only. A cut leaves the count to the timing of its rx_end,
    # which the case does not know.
    least = {"good": n_cw, "filtered": 1, "carrier_lost": 0}[item.reason]
    most = 1 if item.reason == "filtered" and not item.ppdu.aggregation else n_cw
    if item.cut_after is not None:
        least = cut_codewords(item, result)
    return cases.ExpectedLdpc(least, most, 0, n_cw if item.ldpc_noisy else 0, cap)


# Cycles before rx_end within which a codeword's last data symbol must end to be counted
CUT_COUNT_CYCLES = 770
CYCLES_PER_SAMPLE = {1: 32, 2: 16, 4: 8, 8: 4}


def cut_codewords(item, result):
    """Codewords that a PPDU cut by carrier loss surely counts.

    The receiver ends it no earlier than the last sample of the second symbol after the cut, so
    every codeword whose coded bits end in a symbol at least 770 cycles before that is counted.
    The rest depend on the rx_end, which only the testbench sees.
    """
    params = result.ldpc_params
    n_cbps = phy.mcs_params(item.ppdu.width, item.ppdu.mcs)[1]
    plan = phy.PLANS[item.ppdu.width]
    symbol_cycles = (plan.n_fft + plan.guard) * CYCLES_PER_SAMPLE[item.ppdu.width]
    earliest_end = (item.cut_after + 2) * symbol_cycles
    offset = 0
    counted = 0
    for i in range(params.n_cw):
        offset += params.sent_bits(i) + params.repeat(i)
        last_symbol = (offset - 1) // n_cbps
        if (last_symbol + 1) * symbol_cycles + CUT_COUNT_CYCLES <= earliest_end:
            counted += 1
    return counted


def least_failures(case, table, placed, expected, i_values, q_values):
    """Set the fewest failed codewords of each noisy PPDU from the model's LLRs.

    The model's receiver gives the LLRs, and the fixed-point decoder runs them at the case's
    iteration cap at each of LLR_SCALES. A PPDU expects the fewest failures seen.
    """
    config = rx.RxConfig.from_writes([(a, d) for a, d, _ in config_writes(case)],
                                     max_mcs=rx.BUILD_MAX_MCS[case.builds[0]])
    received = rx.Receiver(config, table).receive(channel.adc(i_values, q_values, 64))
    for record, (item, result, _) in zip(expected, placed):
        if not item.ldpc_noisy:
            continue
        found = [r for r in received if abs(int(r.start) - record.start) <= 4]
        assert len(found) == 1 and found[0].ldpc_llrs is not None, (case.name, record.index)
        llrs = found[0].ldpc_llrs
        params = result.ldpc_params
        assert len(llrs) == params.n_avbits, (case.name, record.index, len(llrs))
        failures = []
        for scale in LLR_SCALES:
            quantized = np.clip(np.round(DEMAPPER_LLR_FACTOR * scale * llrs), -DEMAPPER_LLR_LIMIT,
                                DEMAPPER_LLR_LIMIT).astype(np.int64)
            _, words = ldpc_fixed.decode_ppdu(params, params.rate, quantized, record.ldpc.cap)
            failures.append(sum(not word.parity_ok for word in words))
        record.ldpc.failed_min = min(failures)


def describe(case):
    chains = f"{len(case.paths)} chains" if case.paths else f"{case.chains} chain" + (
        "s" if case.chains > 1 else "")
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_cases.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, {chains}"]
    impairments = []
    if case.cfo_hz:
        impairments.append(f"CFO {case.cfo_hz / 1e3:+.0f} kHz")
    if case.drift_hz:
        impairments.append(f"drifting by {case.drift_hz:+g} Hz over the file")
    if case.ppm:
        impairments.append(f"SFO {case.ppm:g} ppm")
    if case.interferer is not None:
        impairments.append(f"tone on subcarrier {case.interferer[0]} at {case.interferer[1]:g} dB "
                           "relative to the PPDU over the whole file")
    if case.paths:
        for index, path in enumerate(case.paths):
            text = f"chain {index} SNR {path.snr_db:g} dB"
            if path.second_tap_db is not None:
                text += (f" with a second tap at {path.second_tap_db:g} dB, {path.delay} sample"
                         f"{'s' if path.delay > 1 else ''}, {path.phase:g} rad")
            impairments.append(text)
        impairments.append("AWGN over the whole file on each chain")
    else:
        if case.second_tap_db is not None:
            impairments.append(f"second tap {case.second_tap_db:g} dB at 1 sample")
        if case.snr_db is not None:
            impairments.append(f"AWGN over the whole file, SNR {case.snr_db:g} dB")
        else:
            impairments.append(
                f"noise only between PPDUs, {LOW_NOISE_DB:g} dB below the PPDU power")
    lines.append("impairments: " + (case.channel_note or ", ".join(impairments)))
    if "ap" not in case.builds:
        lines.append("the expected results hold for the " + " and ".join(case.builds)
                     + " build")
    return lines


def write_case(case, table, directory):
    i_values, q_values, expected = (build_drawn if case.drawn else build)(case, table)
    header = describe(case) + [
        ("one line per sample: I Q, in 1/16 ADC LSB at gain index 64"
         if not case.paths and case.chains == 1 else
         "one line per sample: I Q of each chain, chain 0 first, in 1/16 ADC LSB at gain "
         "index 64"),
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
    if "ap" not in case.builds:
        exp_header.append("the expected results hold for the " + " and ".join(case.builds)
                          + " build")
    if case.exp_note:
        exp_header.append(case.exp_note)
    if any(isinstance(s, Item) and phy.mcs_params(s.ppdu.width, s.ppdu.mcs) is None
           for s in case.segments):
        exp_header.append("an invalid width and MCS pair lists the symbol count and air end of "
                          "the transmitter, which the receiver cannot know")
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
