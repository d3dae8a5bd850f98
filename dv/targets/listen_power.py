#!/usr/bin/env python3
# Listen power target

import argparse
import copy
import sys
from pathlib import Path

import numpy as np

import common
from common import say

WIDTH = 2
SNR_DB = 30.0
RATIO_LIMIT = 0.25
FULL_COUNT = 100
MPDU_SPLIT_BYTES = 400


def draw_mix(count, table, rng):
    """PPDUs of the mix in air order, with the addressing rule applied in airtime order."""
    drawn = []
    for index in range(count):
        mcs = int(rng.integers(0, 8))
        size = int(rng.integers(100, 1501))
        fmt = "long" if rng.integers(0, 2) else "short"
        drawn.append({"mcs": mcs, "size": size, "fmt": fmt, "seq": index + 1})

    # Airtime of each with a placeholder address, which does not change the length
    for item in drawn:
        item["airtime"] = len(build_ppdu(item, common.OWN_ID, common.OWN_ADDRESS, table)[1].samples)
    order = sorted(range(count), key=lambda i: (drawn[i]["airtime"], i))
    split = 0
    for rank, index in enumerate(order):
        item = drawn[index]
        # Take the middle PPDU of every five, so the addressed airtime stays near 20 %
        if rank % 5 == 2:
            item["kind"] = "own"
        elif item["size"] > 511:
            item["kind"] = "foreign ID"
        else:
            item["kind"] = ("foreign ID", "foreign RA")[split % 2]
            split += 1
    return drawn


def build_ppdu(item, sig_id, address, table, ldpc=False):
    """The PPDU and its MPDUs: one MPDU up to 511 bytes, an A-MPDU above."""
    fill = (item["seq"] * 13) & 0xFF
    if item["size"] <= 511:
        frames = [common.mac.frame_with_length(address, common.PEER_ADDRESS, item["size"],
                                               item["seq"], fill)]
        psdu = frames[0]
        aggregated = False
    else:
        count = -(-item["size"] // MPDU_SPLIT_BYTES)
        length = (item["size"] - 4 * count) // count
        frames = [common.mac.frame_with_length(address, common.PEER_ADDRESS, length,
                                               item["seq"] * 8 + k, fill + k) for k in range(count)]
        raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
        if ldpc:
            n_sym = common.tx.ldpc_symbols_for(WIDTH, item["mcs"], raw)
            capacity = common.tx.ldpc_psdu_capacity(WIDTH, item["mcs"], n_sym)
        else:
            n_sym = common.tx.symbols_for(WIDTH, item["mcs"], raw)
            capacity = common.tx.psdu_capacity(WIDTH, item["mcs"], n_sym)
        psdu = common.mac.build_ampdu(frames, capacity)
        aggregated = True
    ppdu = common.tx.Ppdu(fmt=item["fmt"], width=WIDTH, mcs=item["mcs"], aggregation=aggregated,
                          id=sig_id, psdu=psdu, seed=1 + item["seq"] % 127, ldpc=ldpc)
    return ppdu, common.tx.transmit(ppdu, table), frames


def stimuli(drawn, table, rng, ldpc=False):
    """One sample stream with two expectations: filters on and filters off."""
    on = common.Stimulus(WIDTH)
    off = common.Stimulus(WIDTH)
    noise_power = 10 ** (-SNR_DB / 10)
    lead = 8 * common.symbol_samples(WIDTH)
    first = common.channel.noise(rng, lead, noise_power)
    on.add(first)
    off.add(first)
    for item in drawn:
        sig_id = common.FOREIGN_ID if item["kind"] == "foreign ID" else common.OWN_ID
        address = common.OWN_ADDRESS if item["kind"] == "own" else common.FOREIGN_ADDRESS
        ppdu, result, frames = build_ppdu(item, sig_id, address, table, ldpc)
        samples = common.channel.awgn(rng, result.samples, SNR_DB)
        expected = [common.cases.ExpectedMpdu(k, ppdu.aggregation, False, True, False, f)
                    for k, f in enumerate(frames)]
        label = f"{item['kind']}, MCS {item['mcs']}, {len(ppdu.psdu)} bytes, {item['fmt']}"
        if item["kind"] == "own":
            on.add_ppdu(ppdu, result, samples, 0, "good", expected, label=label)
        else:
            on.add_ppdu(ppdu, result, samples, 0, "filtered", [], label=label)
        off.add_ppdu(ppdu, result, samples, 0, "good", expected, label=label)
        gap = common.channel.noise(rng, int(rng.integers(200, 1001)), noise_power)
        on.add(gap)
        off.add(gap)
    return on, off


def main():
    parser = argparse.ArgumentParser(description="Post-FFT duty with the filters on and off")
    parser.add_argument("--build", default=common.DEFAULT_BUILD)
    parser.add_argument("--count", type=int, default=FULL_COUNT, help="PPDUs in the mix")
    parser.add_argument("--seed", type=int, default=900)
    parser.add_argument("--builds", nargs="+", default=["sta"], choices=["sta", "ap"])
    parser.add_argument("--coding", nargs="+", default=["bcc", "ldpc"], choices=["bcc", "ldpc"],
                        help="the mix as drawn (BCC) and the same PPDUs LDPC-coded")
    common.add_options(parser)
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="wall-clock limit per run, s")
    parser.add_argument("--report-only", action="store_true",
                        help="print the figures from the logs of earlier runs without simulating")
    args = parser.parse_args()
    if args.count % 5:
        parser.error("the mix needs a multiple of five PPDUs")
    build = Path(args.build).resolve() / "listen_power" / f"gain_{args.gain}"
    table = common.tables.load()
    cps = common.CYCLES_PER_SAMPLE[WIDTH]

    # Draw the mix once, and give the LDPC-coded copy the same addressing, noise and gaps
    rng = np.random.default_rng(args.seed)
    drawn = draw_mix(args.count, table, rng)
    kinds = {kind: sum(d["kind"] == kind for d in drawn) for kind in ("own", "foreign ID", "foreign RA")}
    mixes = {}
    for coding in args.coding:
        ldpc = coding == "ldpc"
        on, off = stimuli(drawn, table, copy.deepcopy(rng), ldpc)
        mix = f"mix{args.count}{'_ldpc' if ldpc else ''}"
        header = [f"listen power {mix}: seed {args.seed}, 2 MHz, MCS 0 to 7, 100 to 1500 bytes, "
                  f"{coding.upper()}, SNR {SNR_DB:g} dB"]
        ctrl = common.CTRL_RX_ENABLE | (common.CTRL_LDPC_ENABLE if ldpc else 0)
        ctrl_on = ctrl | common.CTRL_ID_FILTER | common.CTRL_RA_FILTER
        lines = on.write(build / f"{mix}_on", header,
                         common.config_writes(WIDTH, ctrl_on, True, gain=args.gain))
        off.write(build / f"{mix}_off", header,
                  common.config_writes(WIDTH, ctrl, True, gain=args.gain))
        own_air = sum(p.end - p.start for p in on.placed if p.label.startswith("own"))
        all_air = sum(p.end - p.start for p in on.placed)
        say(f"{mix}: {kinds}, addressed airtime {100 * own_air / all_air:.1f} %, "
            f"{lines} sample lines, {lines * cps} cycles per run")
        mixes[mix] = (on, off, lines)

    jobs = []
    binaries = common.build_benches(args.build, args.builds, args.reuse_bench)
    for mix, (_, _, lines) in mixes.items():
        for variant in args.builds:
            binary = binaries[variant]
            if binary is None:
                continue
            plusargs = common.bench_plusargs(args, WIDTH, lines * cps)
            for state in ("on", "off"):
                jobs.append((binary, build / f"{mix}_{state}", f"{variant}_{mix}_{state}",
                             build / "runs", plusargs, args.timeout))
    if args.report_only:
        say(f"reading the logs of {len(jobs)} earlier simulations")
        runs = {}
        for job in jobs:
            run = common.Run(job[2], Path(job[3]) / f"{job[2]}.log")
            common.parse_log(run)
            common.parse_pcap(run, Path(job[3]) / f"{job[2]}.pcap")
            runs[run.name] = run
    else:
        say(f"running {len(jobs)} simulations, {common.SIMULATIONS_AT_ONCE} at a time")
        runs = common.simulate_all(jobs)

    # Ratio of the post-FFT duty sums, valid only where every PPDU ended as expected
    all_pass = True
    say("")
    for variant in args.builds:
        for mix, (on, off, _) in mixes.items():
            sums = {}
            problems = []
            for state, stim in (("on", on), ("off", off)):
                run = runs.get(f"{variant}_{mix}_{state}")
                if run is None or not run.completed or len(run.duty) != len(common.UNITS):
                    problems.append(f"filters {state}: not measured ("
                                    f"{'bench did not build' if run is None else run.why or 'no counter readout'})")
                    continue
                sums[state] = sum(run.duty[unit] for unit in common.POST_FFT_UNITS)
                wrong = [i for i, p in enumerate(stim.placed)
                         if run.ends.get(i, ("none",))[0] != p.reason]
                say(f"{variant} {mix} filters {state}: post-FFT duty {sums[state]} cycles "
                    f"({', '.join(f'{u} {run.duty[u]}' for u in common.POST_FFT_UNITS)}), "
                    f"{len(stim.placed) - len(wrong)} of {len(stim.placed)} PPDUs ended as expected"
                    f"{', failed checks ' + str(run.errors) if run.errors else ''}")
                if wrong:
                    first = stim.placed[wrong[0]]
                    problems.append(f"filters {state}: {len(wrong)} PPDUs ended otherwise, first "
                                    f"PPDU {wrong[0]} ({first.label}) ended "
                                    f"{run.ends.get(wrong[0], ('never',))[0]}")
            if sums.get("off") == 0:
                problems.append("filters off: the post-FFT duty counters read 0")
            ratio = sums["on"] / sums["off"] if len(sums) == 2 and sums["off"] > 0 else None
            ok = ratio is not None and ratio <= RATIO_LIMIT and not problems
            all_pass &= ok
            figure = f"{100 * ratio:.1f} %" if ratio is not None else "not measured"
            say(f"listen power {variant} {mix}: duty with filters on is {figure} of filters off, "
                f"limit {100 * RATIO_LIMIT:.0f} %: {common.verdict(ok)}")
            for problem in problems:
                say(f"  {problem}")
    reduced = f" on a reduced mix of {args.count} PPDUs" if args.count != FULL_COUNT else ""
    say(f"listen-power: {common.verdict(all_pass)}{reduced}")
    return 0 if all_pass else 1


if __name__ == "__main__":
    sys.exit(main())
