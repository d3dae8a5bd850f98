#!/usr/bin/env python3
# Sensitivity target

import argparse
import concurrent.futures
import json
import math
import sys
from collections import Counter
from pathlib import Path

import numpy as np

import common
from common import say
from kdmodel import per, rx

# Point name: (width, MCS, first SNR of the coarse search with one chain and BCC)
POINTS = {
    "2mhz_mcs0": (2, 0, 2.0),
    "2mhz_mcs4": (2, 4, 12.0),
    "2mhz_mcs7": (2, 7, 20.0),
    "8mhz_mcs9": (8, 9, 26.0),
}
CODINGS = ("bcc", "ldpc")
BUILDS = ("sta", "ap")
CHAINS = {"sta": 1, "ap": 2}
WIDTHS = {"sta": (2, 4), "ap": (2, 4, 8)}
TOP_MCS = {"sta": 7, "ap": 9}
TARGET_PER = 0.10
MARGIN_DB = 1.0
COARSE_COUNT = 100
FINE_COUNT = 400
COARSE_SEED = 101
FINE_SEED = 202
STIMULUS_SEED = 303
LDPC_SEED_OFFSET = 500
PSDU_BYTES = 100

# Start lower for LDPC and for two combined chains, so that the coarse search takes fewer steps
START_OFFSET_DB = {"ldpc": -1.0, "bcc": 0.0}
SECOND_CHAIN_DB = -3.0

# Energy detect above every PPDU, so that cca_busy falls at the computed end
ED_IDLE_DB = 127

# Computed end within two samples of the true end, and cca_busy down 1 to 4 cycles after its strobe
END_SAMPLES = 2
FALL_CYCLES = (1, 4)

# Every PPDU of the run is supported and addressed to the receiver, so these ends mean a lost SIG
SIG_LOST = ("not_detected", "sig_crc", "unsupported", "filtered")


def chain_words(chains):
    return "one chain" if chains == 1 else f"{chains} chains"


def search(label, width, mcs, chains, coding, start, fine_count):
    """SNR where the floating-point receiver reaches 10 % PER, with its uncertainty."""
    table = common.tables.load()
    cache = {}

    def measure(snr, count, seed):
        key = (round(snr, 3), count, seed)
        if key not in cache:
            cache[key] = per.packet_error_rate(width, mcs, snr, count, seed, chains, PSDU_BYTES,
                                               table, ldpc=coding == "ldpc")
            say(f"  {label}: floating-point PER {cache[key]:.3f} at {snr:5.2f} dB ({count} PPDUs)")
        return cache[key]

    # Bracket the 10 % point in 1 dB steps
    snr = start
    above = measure(snr, COARSE_COUNT, COARSE_SEED) > TARGET_PER
    for _ in range(20):
        next_snr = snr + (1.0 if above else -1.0)
        if (measure(next_snr, COARSE_COUNT, COARSE_SEED) > TARGET_PER) != above:
            break
        snr = next_snr
    else:
        raise RuntimeError(f"{label}: no 10 % crossing within 20 dB of {start} dB")
    low = min(snr, next_snr)

    # Refine on a 0.5 dB grid with more PPDUs until two neighbours straddle 10 %
    grid = [low, low + 0.5, low + 1.0]
    for _ in range(6):
        rates = [measure(s, fine_count, FINE_SEED) for s in grid]
        crossing = [i for i in range(len(grid) - 1)
                    if rates[i] > TARGET_PER >= rates[i + 1]]
        if crossing:
            break
        grid = [grid[0] - 0.5] + grid if rates[0] <= TARGET_PER else grid + [grid[-1] + 0.5]
    else:
        raise RuntimeError(f"{label}: the fine grid never straddles 10 %")
    i = crossing[-1]
    floor = 0.5 / fine_count
    x0, x1 = grid[i], grid[i + 1]
    y0, y1 = math.log10(max(rates[i], floor)), math.log10(max(rates[i + 1], floor))
    slope = (y1 - y0) / (x1 - x0)

    def at(rate):
        return x0 + (math.log10(rate) - y0) / slope

    delta = 1.96 * math.sqrt(TARGET_PER * (1 - TARGET_PER) / fine_count)
    snr10 = at(TARGET_PER)
    spread = abs(at(TARGET_PER - delta) - at(TARGET_PER + delta)) / 2
    return {"snr10": snr10, "uncertainty": spread, "grid": grid, "rates": rates,
            "fine_count": fine_count, "coarse": {f"{k[0]:.2f}": v for k, v in cache.items()
                                                  if k[1] == COARSE_COUNT}}


def search_all(wanted, build, fine_count, workers, again):
    """Floating-point 10 % point of each (point, coding, chains), from the cache or searched."""
    found = {}
    pending = {}
    for key in wanted:
        name, coding, chains = key
        path = build / f"float_{name}_{coding}_chains{chains}_fine{fine_count}.json"
        if path.exists() and not again:
            found[key] = json.loads(path.read_text())
        else:
            pending[key] = path
    if pending:
        say(f"searching {len(pending)} floating-point 10 % points, {workers} at a time")
    with concurrent.futures.ProcessPoolExecutor(max_workers=workers) as pool:
        futures = {}
        for key in pending:
            name, coding, chains = key
            width, mcs, start = POINTS[name]
            start += START_OFFSET_DB[coding] + (SECOND_CHAIN_DB if chains > 1 else 0.0)
            label = f"{name} {coding} {chain_words(chains)}"
            futures[pool.submit(search, label, width, mcs, chains, coding, start, fine_count)] = key
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            found[key] = future.result()
            pending[key].write_text(json.dumps(found[key], indent=1))
    for key in wanted:
        name, coding, chains = key
        say(f"{name} {coding} {chain_words(chains)}: floating-point 10 % PER at "
            f"{found[key]['snr10']:.2f} dB +/- {found[key]['uncertainty']:.2f} dB")
    return found


def stimulus(name, width, mcs, chains, snr, count, table, rng, kept=None, coding="bcc"):
    """PPDUs through the sensitivity channel of the PER tool, separated by noise."""
    stim = common.Stimulus(width, chains)
    noise_power = 10 ** (-snr / 10)
    gap = 4 * common.symbol_samples(width)

    def noise(length):
        return np.stack([common.channel.noise(rng, length, noise_power) for _ in range(chains)],
                        axis=1)

    stim.add(noise(8 * common.symbol_samples(width)))
    for index in range(count):
        frame = common.mac.frame_with_length(common.OWN_ADDRESS, common.PEER_ADDRESS, PSDU_BYTES,
                                             index + 1, (index * 7) & 0xFF)
        ppdu = common.tx.Ppdu(width=width, mcs=mcs, id=common.OWN_ID, psdu=frame,
                              seed=1 + index % 127, ldpc=coding == "ldpc")
        result = common.tx.transmit(ppdu, table)
        samples = per.impaired(rng, result.samples, width, snr, chains)
        if kept is not None:
            kept.append(samples)
        stim.add_ppdu(ppdu, result, samples, 300, "good", [common.plain(frame)], ppm=25.0)
        stim.add(noise(gap))
    stim.add(noise(8 * common.symbol_samples(width)))
    return stim


def float_outcomes(label, width, coding, samples, table):
    """End reason of the floating-point receiver on each PPDU's own samples."""
    receiver = rx.Receiver(rx.RxConfig(width=width, ldpc_enable=coding == "ldpc"), table)
    outcomes = []
    for ppdu_samples in samples:
        found = receiver.receive(ppdu_samples)
        outcomes.append(found[0].reason if found else "not_detected")
    lost = sum(reason in SIG_LOST for reason in outcomes)
    say(f"{label}: floating-point receiver on the same {len(samples)} PPDUs, end reasons "
        f"{dict(Counter(outcomes))}, {lost} without a good SIG")
    return outcomes


def compare_sig(outcomes, run):
    """List the PPDUs whose SIG only one of the two receivers lost."""
    rtl = {index: run.ends.get(index, ("not_detected", 0))[0] for index in range(len(outcomes))}
    rtl_lost = {index for index, reason in rtl.items() if reason in SIG_LOST}
    float_lost = {index for index, reason in enumerate(outcomes) if reason in SIG_LOST}
    say(f"  SIG lost: RTL {len(rtl_lost)}, floating point {len(float_lost)}, both "
        f"{len(rtl_lost & float_lost)}, RTL only {sorted(rtl_lost - float_lost) or 'none'}, "
        f"floating point only {sorted(float_lost - rtl_lost) or 'none'}")
    for index in sorted(rtl_lost ^ float_lost):
        say(f"    PPDU {index}: RTL {rtl[index]}, floating point {outcomes[index]}")


def extract(label, width, chains, snr, samples, placed, stem, header, writes):
    """Write one PPDU of the run with eight symbols of noise either side."""
    rng = np.random.default_rng(STIMULUS_SEED)
    noise_power = 10 ** (-snr / 10)
    stim = common.Stimulus(width, chains)

    def noise(length):
        return np.stack([common.channel.noise(rng, length, noise_power) for _ in range(chains)],
                        axis=1)

    stim.add(noise(8 * common.symbol_samples(width)))
    stim.add_ppdu(placed.ppdu, placed.result, samples, 300, placed.reason, placed.mpdus, ppm=25.0)
    stim.add(noise(8 * common.symbol_samples(width)))
    lines = stim.write(stem, header, writes)
    say(f"{label}: wrote {stem}.smp, {lines} sample lines")


def check_end(cycles_per_sample, decoded, falls):
    """Fall of cca_busy of every decoded PPDU against its true end, in cycles."""
    low = -END_SAMPLES * cycles_per_sample + FALL_CYCLES[0]
    high = END_SAMPLES * cycles_per_sample + FALL_CYCLES[1]
    unseen = [index for index in decoded if index not in falls]
    offsets = {index: falls[index] for index in decoded if index in falls}
    outside = sorted(index for index, offset in offsets.items() if not low <= offset <= high)
    ok = bool(offsets) and not unseen and not outside
    if offsets:
        worst = max(offsets, key=lambda index: abs(offsets[index]))
        say(f"  computed end: cca_busy fell {min(offsets.values())} to {max(offsets.values())} "
            f"cycles from the true end of {len(offsets)} decoded PPDUs, worst {offsets[worst]} "
            f"(PPDU {worst}), window {low} to {high}, {common.verdict(ok)}")
    else:
        say("  computed end: no fall of cca_busy seen for any decoded PPDU, FAIL")
    for index in outside:
        say(f"    PPDU {index}: cca_busy fell {offsets[index]} cycles from its true end")
    if unseen:
        say(f"    no fall of cca_busy seen for PPDUs {unseen}")
    return ok


def main():
    parser = argparse.ArgumentParser(description="RTL PER 1 dB above the floating-point 10 % point")
    parser.add_argument("--build", default=common.DEFAULT_BUILD)
    parser.add_argument("--points", nargs="+", default=list(POINTS), choices=list(POINTS))
    parser.add_argument("--coding", nargs="+", default=list(CODINGS), choices=list(CODINGS),
                        help="codings to run (default: both)")
    parser.add_argument("--builds", nargs="+", default=list(BUILDS), choices=list(BUILDS),
                        help="builds to run each point on that has its width and MCS")
    parser.add_argument("--count", type=int, default=200, help="PPDUs per RTL run")
    parser.add_argument("--fine-count", type=int, default=FINE_COUNT,
                        help="PPDUs per floating-point point of the fine search")
    parser.add_argument("--workers", type=int, default=2,
                        help="floating-point searches run at once, one process each")
    parser.add_argument("--search-again", action="store_true",
                        help="search every floating-point point again instead of reading the "
                             "kept result")
    parser.add_argument("--search-only", action="store_true")
    parser.add_argument("--float-sig", action="store_true",
                        help="also run the floating-point receiver on each PPDU and compare the "
                             "SIGs it loses with those the RTL loses")
    parser.add_argument("--extract", type=int, nargs="+", metavar="INDEX",
                        help="write these PPDUs of each run, each alone in a sample file, and stop")
    parser.add_argument("--ed-floor", action="store_true",
                        help="set energy detect 8 dB over the noise as a user does, which hides "
                             "the computed end, so it is not checked")
    common.add_options(parser)
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="wall-clock limit per run, s")
    args = parser.parse_args()
    build = Path(args.build).resolve() / "sensitivity"
    build.mkdir(parents=True, exist_ok=True)
    table = common.tables.load()

    # Runs of every point and coding on each build that can receive it
    runs_of = []
    for name in args.points:
        width, mcs, _ = POINTS[name]
        for coding in args.coding:
            for variant in args.builds:
                if width in WIDTHS[variant] and mcs <= TOP_MCS[variant]:
                    runs_of.append((name, coding, variant))
                else:
                    say(f"{name} {coding}: not run on the {variant} build, which lacks "
                        f"{width} MHz MCS {mcs}")

    # Floating-point 10 % points with the chains of each build
    wanted = list(dict.fromkeys((name, coding, CHAINS[variant])
                                for name, coding, variant in runs_of))
    found = search_all(wanted, build, args.fine_count, args.workers, args.search_again)
    if args.search_only:
        return 0

    # Stimuli at the 10 % point plus the margin, one per run because the chains differ
    jobs = []
    binaries = {}
    stimuli = {}
    outcomes = {}
    for name, coding, variant in runs_of:
        width, mcs, _ = POINTS[name]
        chains = CHAINS[variant]
        run_name = f"{name}_{coding}_{variant}"
        label = f"{name} {coding} {variant}"
        snr = found[(name, coding, chains)]["snr10"] + MARGIN_DB
        seed = STIMULUS_SEED + width * 16 + mcs + (LDPC_SEED_OFFSET if coding == "ldpc" else 0)
        rng = np.random.default_rng(seed)
        kept = [] if args.float_sig or args.extract else None
        stim = stimulus(name, width, mcs, chains, snr, args.count, table, rng, kept, coding)
        stem = build / f"gain_{args.gain}" / run_name
        header = [f"sensitivity {label}: {args.count} {coding.upper()} PPDUs of {PSDU_BYTES} bytes, "
                  f"SNR {snr:.2f} dB, +/-50 kHz CFO, 25 ppm SFO, two taps, {chain_words(chains)}"]

        # Hold energy detect idle so that cca_busy shows the computed end, or set it from the
        # noise floor, which lies near the signal at low SNR
        noise_power = 10 ** (-snr / 10)
        threshold = common.ed_threshold(noise_power) if args.ed_floor else ED_IDLE_DB
        say(f"{label}: noise {common.antenna_db(noise_power):.1f} dB at the antenna, "
            f"energy-detect threshold {threshold} dB")

        # Leave LDPC_CFG at reset, so that each width runs at its default iteration cap
        ctrl = common.CTRL_RX_ENABLE | (common.CTRL_LDPC_ENABLE if coding == "ldpc" else 0)
        writes = common.config_writes(width, ctrl, gain=args.gain, ed_threshold_db=threshold)
        if args.extract:
            for index in args.extract:
                one = [f"sensitivity {label}: PPDU {index} of {args.count}, alone",
                       f"SNR {snr:.4f} dB"]
                extract(label, width, chains, snr, kept[index], stim.placed[index],
                        build / "extract" / f"{run_name}_ppdu{index}", one, writes)
            continue
        lines = stim.write(stem, header, writes)
        cycles = lines * common.CYCLES_PER_SAMPLE[width]
        say(f"{label}: wrote {args.count} PPDUs at {snr:.2f} dB, {lines} sample lines, "
            f"{cycles} cycles")
        stimuli[run_name] = stim
        if args.float_sig:
            outcomes[run_name] = float_outcomes(label, width, coding, kept, table)
        if variant not in binaries:
            binaries[variant] = common.build_bench(args.build, variant, args.reuse_bench)
        if binaries[variant] is None:
            continue
        plusargs = common.bench_plusargs(args, width, cycles)
        if not args.ed_floor:
            plusargs.append("+cca_end")
        jobs.append((binaries[variant], stem, run_name, stem.parent / "runs", plusargs,
                     args.timeout, cycles))

    if args.extract:
        return 0

    # Start the longest runs first
    jobs.sort(key=lambda job: -job[-1])
    say(f"running {len(jobs)} simulations, {common.SIMULATIONS_AT_ONCE} at a time")
    runs = common.simulate_all([job[:-1] for job in jobs])

    # Count a PPDU as received when its MPDU arrived whole with a good FCS
    all_pass = bool(runs_of)
    if not runs_of:
        say("sensitivity: no point can run on the builds asked for")
    rows = []
    say("")
    for name, coding, variant in runs_of:
        run_name = f"{name}_{coding}_{variant}"
        chains = CHAINS[variant]
        snr10 = found[(name, coding, chains)]["snr10"]
        head = (f"{name:<10} {coding:<4} {variant:<3} {chains} {snr10:7.2f} dB "
                f"{snr10 + MARGIN_DB:6.2f} dB")
        say(f"{name} {coding} {variant}:")
        run = runs.get(run_name)
        if run is None or not run.completed:
            why = "bench did not build" if run is None else run.why
            rows.append(f"{head} {'-':>7} {TARGET_PER:6.2f}  FAIL (not measured: {why})")
            say(f"  not measured: {why}")
            all_pass = False
            continue
        stim = stimuli[run_name]
        good = {frame for frame, flag in run.frames if flag and common.fcs_good(frame)}
        flagged = sum(flag and not common.fcs_good(frame) for frame, flag in run.frames)
        received = sum(item.mpdus[0].data in good for item in stim.placed)
        rate = 1 - received / len(stim.placed)
        ok = rate <= TARGET_PER
        all_pass &= ok
        reasons = Counter(reason for reason, _ in run.ends.values())
        rows.append(f"{head} {rate:7.3f} {TARGET_PER:6.2f}  {common.verdict(ok)}")
        say(f"  {received} of {len(stim.placed)} PPDUs received, {len(run.starts)} detected, "
            f"rx_end reasons {dict(reasons)}, {flagged} MPDUs flagged good with a bad CRC-32, "
            f"failed checks {run.errors or 'none'}")
        if run_name in outcomes:
            compare_sig(outcomes[run_name], run)
        if args.ed_floor:
            say("  computed end: not checked, because energy detect was set from the noise floor")
        else:
            decoded = [index for index, item in enumerate(stim.placed)
                       if item.mpdus[0].data in good]
            all_pass &= check_end(common.CYCLES_PER_SAMPLE[POINTS[name][0]], decoded, run.falls)
    say("")
    say(f"{'point':<10} {'code':<4} {'top':<3} n {'float 10 %':>10} {'RTL SNR':>9} {'PER':>7} "
        f"{'limit':>6}  result")
    for row in rows:
        say(row)
    full = (args.count == 200 and sorted(args.points) == sorted(POINTS)
            and sorted(args.coding) == sorted(CODINGS) and sorted(args.builds) == sorted(BUILDS))
    say(f"sensitivity: {common.verdict(all_pass)}{'' if full else ' on a reduced set of runs'}")
    return 0 if all_pass else 1


if __name__ == "__main__":
    sys.exit(main())
