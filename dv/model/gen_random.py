#!/usr/bin/env python3
# Random top-level cases

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
from gen_cases import (CTRL_ID_FILTER, CTRL_LDPC_ENABLE, CTRL_RA_FILTER,  # noqa: E402
                       CTRL_RX_ENABLE, FOREIGN_ADDRESS, FOREIGN_ID, GROUP_ADDRESS, GROUP_ID, LDPC_CAPS, OWN_ADDRESS,
                       OWN_ID, PEER_ADDRESS, Case, Item, plain)
from kdmodel import cases, mac, phy, tables, tx  # noqa: E402

WIDTHS = {"ap": (2, 4, 8), "sta": (2, 4)}
TOP_MCS = {"ap": 9, "sta": 7}
CI_SEEDS = (1,)
LONG_SEEDS = tuple(range(2, 12))
CI_PPDUS = 6
LONG_PPDUS = 20
LDPC_SHARE = 0.5


def draw_ppdu(rng, build, width, sequence, ldpc_share=0.0):
    """One PPDU descriptor with its expected outcome; ldpc_share > 0 codes some with LDPC."""
    fmt = "long" if rng.random() < 0.3 else "short"
    sgi = bool(rng.random() < 0.4)
    if rng.random() < 0.1:
        mcs = int(rng.integers(TOP_MCS[build] + 1, 10)) if build == "sta" else 9
    else:
        mcs = int(rng.integers(0, TOP_MCS[build] + 1))
    if width == 2 and mcs == 9 and build == "ap" and rng.random() < 0.5:
        mcs = 8
    invalid = phy.mcs_params(width, mcs) is None
    unsupported = invalid or mcs > TOP_MCS[build]
    carrier = tx.carrier_mcs(width, mcs)

    # Addressing and the filters' outcome
    foreign_id = rng.random() < 0.15
    ppdu_id = FOREIGN_ID if foreign_id else (GROUP_ID if rng.random() < 0.2 else OWN_ID)
    address = rng.choice(["own", "own", "group", "foreign"])
    receiver = {"own": OWN_ADDRESS, "group": GROUP_ADDRESS, "foreign": FOREIGN_ADDRESS}[address]
    aggregation = bool(rng.random() < 0.4) and not invalid
    seed = int(rng.integers(1, 127))
    # Drawn only for the LDPC sets, so that the BCC sets keep their sequences
    use_ldpc = bool(ldpc_share) and not invalid and bool(rng.random() < ldpc_share)

    if aggregation:
        count = int(rng.integers(1, 5))
        frames = [mac.frame_with_length(receiver, PEER_ADDRESS, int(rng.integers(30, 200)),
                                        sequence + k, int(rng.integers(0, 256)))
                  for k in range(count)]
        raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
        if use_ldpc:
            n_sym_init = tx.ldpc_symbols_for(width, carrier, raw)
            psdu = mac.build_ampdu(frames, tx.ldpc_psdu_capacity(width, carrier, n_sym_init))
        else:
            n_sym = tx.symbols_for(width, carrier, raw)
            psdu = mac.build_ampdu(frames, tx.psdu_capacity(width, carrier, n_sym))
        expected = [cases.ExpectedMpdu(k, True, False, True, False, f) for k, f in enumerate(frames)]
    else:
        frame = mac.frame_with_length(receiver, PEER_ADDRESS, int(rng.integers(30, 400)), sequence,
                                      int(rng.integers(0, 256)))
        psdu = frame
        expected = [plain(frame)]

    if unsupported:
        reason, expected = "unsupported", []
    elif foreign_id:
        reason, expected = "filtered", []
    elif address == "foreign":
        # An A-MPDU of several MPDUs is judged on its first good MPDU, which is delivered
        reason, expected = "filtered", expected[:1] if aggregation and len(expected) > 1 else []
    else:
        reason = "good"
    ppdu = tx.Ppdu(fmt=fmt, width=width, mcs=mcs, sgi=sgi, aggregation=aggregation, id=ppdu_id,
                   psdu=psdu, seed=seed, allow_invalid=invalid, ldpc=use_ldpc)
    return Item(ppdu, reason=reason, mpdus=expected)


def random_case(build, width, seed, count, ldpc_share=0.0):
    rng = np.random.default_rng(1000 * seed + 10 * width + (1 if build == "sta" else 0)
                                + (502 if ldpc_share else 0))
    segments = [("noise", 400)]
    for index in range(count):
        segments.append(draw_ppdu(rng, build, width, 100 + 8 * index, ldpc_share))
        segments.append(("noise", int(rng.integers(100, 800))))
    segments.append(("noise", 400))
    if ldpc_share:
        return Case(
            f"random_ldpc_{build}_w{width}_s{seed}", 2500 + seed,
            f"{count} random PPDUs for the {build} build at {width} MHz, seed {seed}, BCC and "
            "LDPC mixed: coding, format, MCS, guard interval, aggregation, lengths, own, group "
            "or foreign ID and address",
            ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER | CTRL_RA_FILTER | CTRL_LDPC_ENABLE, width=width,
            segments=segments, cfo_hz=float(rng.uniform(-20e3, 20e3)), snr_db=30.0,
            builds=(build,), group_id=GROUP_ID, ldpc_cfg=LDPC_CAPS)
    return Case(
        f"random_{build}_w{width}_s{seed}", 2000 + seed,
        f"{count} random PPDUs for the {build} build at {width} MHz, seed {seed}: format, MCS, "
        "guard interval, aggregation, lengths, own, group or foreign ID and address",
        ctrl=CTRL_RX_ENABLE | CTRL_ID_FILTER | CTRL_RA_FILTER, width=width, segments=segments,
        cfo_hz=float(rng.uniform(-20e3, 20e3)), snr_db=30.0, builds=(build,), group_id=GROUP_ID)


def case_set(seeds, count):
    return [random_case(build, width, seed, count, share)
            for share in (0.0, LDPC_SHARE)
            for build in WIDTHS for width in WIDTHS[build] for seed in seeds] + case_set_1mhz(
                seeds, count)


# Random 1 MHz cases
W1_MCS = {"ap": (0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10), "sta": (0, 1, 2, 3, 4, 5, 6, 7, 10)}


def draw_ppdu_1mhz(rng, build, sequence, ldpc_share):
    """One S1G_1M PPDU; with no ID field only the receiver address filters it."""
    if build == "sta" and rng.random() < 0.1:
        mcs = int(rng.integers(8, 10))
    else:
        mcs = int(rng.choice(W1_MCS[build]))
    unsupported = mcs not in W1_MCS[build]
    sgi = bool(rng.random() < 0.4)
    traveling = bool(rng.random() < 0.3)
    smoothing = bool(rng.random() < 0.2)
    address = rng.choice(["own", "own", "group", "foreign"])
    receiver = {"own": OWN_ADDRESS, "group": GROUP_ADDRESS, "foreign": FOREIGN_ADDRESS}[address]
    aggregation = bool(rng.random() < 0.4)
    seed = int(rng.integers(1, 127))
    use_ldpc = bool(rng.random() < ldpc_share)

    # Keep A-MPDUs within the 511 symbols that LENGTH counts at MCS 10
    if aggregation:
        frames = [mac.frame_with_length(receiver, PEER_ADDRESS, int(rng.integers(30, 100)),
                                        sequence + k, int(rng.integers(0, 256)))
                  for k in range(int(rng.integers(1, 4)))]
        raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
        if use_ldpc:
            n_sym_init = tx.ldpc_symbols_for(1, mcs, raw)
            psdu = mac.build_ampdu(frames, tx.ldpc_psdu_capacity(1, mcs, n_sym_init))
        else:
            psdu = mac.build_ampdu(frames, tx.psdu_capacity(1, mcs, tx.symbols_for(1, mcs, raw)))
        expected = [cases.ExpectedMpdu(k, True, False, True, False, f) for k, f in enumerate(frames)]
    else:
        frame = mac.frame_with_length(receiver, PEER_ADDRESS, int(rng.integers(30, 300)), sequence,
                                      int(rng.integers(0, 256)))
        psdu = frame
        expected = [plain(frame)]
    if unsupported:
        reason, expected = "unsupported", []
    elif address == "foreign":
        reason, expected = "filtered", expected[:1] if aggregation and len(expected) > 1 else []
    else:
        reason = "good"
    ppdu = tx.Ppdu(fmt="1m", width=1, mcs=mcs, sgi=sgi, traveling=traveling, smoothing=smoothing,
                   aggregation=aggregation, psdu=psdu, seed=seed, ldpc=use_ldpc)
    return Item(ppdu, reason=reason, mpdus=expected)


def random_case_1mhz(build, seed, count, ldpc_share):
    rng = np.random.default_rng(1000 * seed + 10 + (1 if build == "sta" else 0)
                                + (502 if ldpc_share else 0))
    segments = [("noise", 300)]
    for index in range(count):
        segments.append(draw_ppdu_1mhz(rng, build, 300 + 8 * index, ldpc_share))
        segments.append(("noise", int(rng.integers(60, 400))))
    segments.append(("noise", 300))
    coding = "ldpc_" if ldpc_share else ""
    return Case(
        f"random_{coding}{build}_w1_s{seed}", 2700 + seed + (50 if ldpc_share else 0),
        f"{count} random S1G_1M PPDUs for the {build} build, seed {seed}"
        + (", BCC and LDPC mixed" if ldpc_share else "")
        + ": MCS, guard interval, traveling pilots, smoothing bit, aggregation, lengths, own, "
        "group or foreign address",
        ctrl=CTRL_RX_ENABLE | CTRL_RA_FILTER | (CTRL_LDPC_ENABLE if ldpc_share else 0), width=1,
        segments=segments, cfo_hz=float(rng.uniform(-20e3, 20e3)), snr_db=30.0,
        builds=(build,), ldpc_cfg=gen_cases.W1_LDPC_CFG if ldpc_share else None)


def case_set_1mhz(seeds, count):
    return [random_case_1mhz(build, seed, count, share)
            for share in (0.0, LDPC_SHARE) for build in ("ap", "sta") for seed in seeds]


def main():
    parser = argparse.ArgumentParser(description="Write random top-level cases and their test list")
    parser.add_argument("--long", action="store_true", help="the longer seed set, run outside CI")
    parser.add_argument("--out", default=gen_cases.CASES_DIR)
    parser.add_argument("--list", help="write a test list for these cases")
    parser.add_argument("--tables", default=tables.DEFAULT_PATH)
    args = parser.parse_args()
    table = tables.load(args.tables)
    os.makedirs(args.out, exist_ok=True)
    selected = case_set(LONG_SEEDS, LONG_PPDUS) if args.long else case_set(CI_SEEDS, CI_PPDUS)
    lines = []
    for case in selected:
        count, expected = gen_cases.write_case(case, table, args.out)
        reasons = ", ".join(p.reason for p in expected)
        print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs ({reasons})", flush=True)
        build = case.builds[0]
        budget = 40 * count * {1: 32, 2: 16, 4: 8, 8: 4}[case.width] // 10 + 400000
        lines.append(f"{case.name} {build} {case.name} +stall_pct=30 +stall_seed={case.seed + 10 * case.width} "
                     f"+max_cycles={budget}")
    if args.list:
        with open(args.list, "w", encoding="ascii") as handle:
            handle.write("# Random cases written by dv/model/gen_random.py\n")
            handle.write("\n".join(lines) + "\n")
        print(f"wrote {args.list}")


if __name__ == "__main__":
    main()
