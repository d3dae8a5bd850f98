#!/usr/bin/env python3
# Sensitivity target

import argparse
import json
import math
import sys
from collections import Counter
from pathlib import Path

import numpy as np

import common
from common import say
from kdmodel import per, rx

# Point name: (width, MCS, build, chains, first SNR of the coarse search)
POINTS = {
    "2mhz_mcs0": (2, 0, "sta", 1, 2.0),
    "2mhz_mcs4": (2, 4, "sta", 1, 12.0),
    "2mhz_mcs7": (2, 7, "sta", 1, 20.0),
    "8mhz_mcs9": (8, 9, "ap", 2, 26.0),
}
WIDTHS = {"sta": (2, 4), "ap": (2, 4, 8)}
TOP_MCS = {"sta": 7, "ap": 9}
TARGET_PER = 0.10
MARGIN_DB = 1.0
COARSE_COUNT = 100
FINE_COUNT = 400
COARSE_SEED = 101
FINE_SEED = 202
STIMULUS_SEED = 303
PSDU_BYTES = 100

# Energy detect above every PPDU, so that cca_busy falls at the computed end
ED_IDLE_DB = 127

# Computed end within two samples of the true end, and cca_busy down 1 to 4 cycles after its strobe
END_SAMPLES = 2
FALL_CYCLES = (1, 4)

# Every PPDU of the run is supported and addressed to the receiver, so these ends mean a lost SIG
SIG_LOST = ("not_detected", "sig_crc", "unsupported", "filtered")


def search(name, width, mcs, chains, start, table, fine_count):
    """SNR where the floating-point receiver reaches 10 % PER, with its uncertainty."""
    cache = {}

    def measure(snr, count, seed):
        key = (round(snr, 3), count, seed)
        if key not in cache:
            cache[key] = per.packet_error_rate(width, mcs, snr, count, seed, chains, PSDU_BYTES,
                                               table)
            say(f"  {name}: floating-point PER {cache[key]:.3f} at {snr:5.2f} dB ({count} PPDUs)")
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
        raise RuntimeError(f"{name}: no 10 % crossing within 20 dB of {start} dB")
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
        raise RuntimeError(f"{name}: the fine grid never straddles 10 %")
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
            "fine_count": fine_count}


def stimulus(name, width, mcs, chains, snr, count, table, rng, kept=None):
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
                              seed=1 + index % 127)
        result = common.tx.transmit(ppdu, table)
        samples = per.impaired(rng, result.samples, width, snr, chains)
        if kept is not None:
            kept.append(samples)
        stim.add_ppdu(ppdu, result, samples, 300, "good", [common.plain(frame)], ppm=25.0)
        stim.add(noise(gap))
    stim.add(noise(8 * common.symbol_samples(width)))
    return stim


def float_outcomes(name, width, samples, table):
    """End reason of the floating-point receiver on each PPDU's own samples."""
    receiver = rx.Receiver(rx.RxConfig(width=width), table)
    outcomes = []
    for ppdu_samples in samples:
        found = receiver.receive(ppdu_samples)
        outcomes.append(found[0].reason if found else "not_detected")
    lost = sum(reason in SIG_LOST for reason in outcomes)
    say(f"{name}: floating-point receiver on the same {len(samples)} PPDUs, end reasons "
        f"{dict(Counter(outcomes))}, {lost} without a good SIG")
    return outcomes


def compare_sig(name, outcomes, run):
    """List the PPDUs whose SIG only one of the two receivers lost."""
    rtl = {index: run.ends.get(index, ("not_detected", 0))[0] for index in range(len(outcomes))}
    rtl_lost = {index for index, reason in rtl.items() if reason in SIG_LOST}
    float_lost = {index for index, reason in enumerate(outcomes) if reason in SIG_LOST}
    say(f"  SIG lost: RTL {len(rtl_lost)}, floating point {len(float_lost)}, both "
        f"{len(rtl_lost & float_lost)}, RTL only {sorted(rtl_lost - float_lost) or 'none'}, "
        f"floating point only {sorted(float_lost - rtl_lost) or 'none'}")
    for index in sorted(rtl_lost ^ float_lost):
        say(f"    PPDU {index}: RTL {rtl[index]}, floating point {outcomes[index]}")


def extract(name, width, chains, snr, samples, placed, stem, header, writes):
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
    say(f"{name}: wrote {stem}.smp, {lines} sample lines")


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
    parser.add_argument("--count", type=int, default=200, help="PPDUs per RTL run")
    parser.add_argument("--fine-count", type=int, default=FINE_COUNT,
                        help="PPDUs per floating-point point of the fine search")
    parser.add_argument("--search-only", action="store_true")
    parser.add_argument("--float-sig", action="store_true",
                        help="also run the floating-point receiver on each PPDU and compare the "
                             "SIGs it loses with those the RTL loses")
    parser.add_argument("--extract", type=int, nargs="+", metavar="INDEX",
                        help="write these PPDUs of the run, each alone in a sample file, and stop")
    parser.add_argument("--builds", nargs="+", choices=list(WIDTHS),
                        help="run every point on each of these builds that has its width and MCS "
                             "(default: the build named by the point)")
    parser.add_argument("--ed-floor", action="store_true",
                        help="set energy detect 8 dB over the noise as a user does, which hides "
                             "the computed end, so it is not checked")
    common.add_options(parser)
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="wall-clock limit per run, s")
    args = parser.parse_args()
    build = Path(args.build).resolve() / "sensitivity"
    build.mkdir(parents=True, exist_ok=True)
    table = common.tables.load()

    # Floating-point 10 % points, kept per point and search setting
    found = {}
    for name in args.points:
        width, mcs, _, chains, start = POINTS[name]
        cache_path = build / f"float_{name}_chains{chains}_fine{args.fine_count}.json"
        if cache_path.exists():
            found[name] = json.loads(cache_path.read_text())
        else:
            say(f"{name}: searching the floating-point 10 % PER point")
            found[name] = search(name, width, mcs, chains, start, table, args.fine_count)
            cache_path.write_text(json.dumps(found[name], indent=1))
        say(f"{name}: floating-point 10 % PER at {found[name]['snr10']:.2f} dB "
            f"+/- {found[name]['uncertainty']:.2f} dB")
    if args.search_only:
        return 0

    # Runs of each point, on its own build or on each build asked for that can receive it
    runs_of = []
    for name in args.points:
        width, mcs, own, _, _ = POINTS[name]
        for variant in args.builds or [own]:
            if width in WIDTHS[variant] and mcs <= TOP_MCS[variant]:
                runs_of.append((name, variant))
            else:
                say(f"{name}: not run on the {variant} build, which lacks {width} MHz MCS {mcs}")

    # Stimuli at the 10 % point plus the margin
    jobs = []
    binaries = {}
    stimuli = {}
    outcomes = {}
    for name in args.points:
        width, mcs, _, chains, _ = POINTS[name]
        snr = found[name]["snr10"] + MARGIN_DB
        rng = np.random.default_rng(STIMULUS_SEED + width * 16 + mcs)
        kept = [] if args.float_sig or args.extract else None
        stim = stimulus(name, width, mcs, chains, snr, args.count, table, rng, kept)
        stem = build / f"gain_{args.gain}" / name
        header = [f"sensitivity {name}: {args.count} PPDUs of {PSDU_BYTES} bytes, SNR {snr:.2f} dB, "
                  f"+/-50 kHz CFO, 25 ppm SFO, two taps, {chains} chains"]

        # Hold energy detect idle so that cca_busy shows the computed end, or set it from the
        # noise floor, which lies near the signal at low SNR
        noise_power = 10 ** (-snr / 10)
        threshold = common.ed_threshold(noise_power) if args.ed_floor else ED_IDLE_DB
        say(f"{name}: noise {common.antenna_db(noise_power):.1f} dB at the antenna, "
            f"energy-detect threshold {threshold} dB")
        writes = common.config_writes(width, common.CTRL_RX_ENABLE, gain=args.gain,
                                      ed_threshold_db=threshold)
        if args.extract:
            for index in args.extract:
                one = [f"sensitivity {name}: PPDU {index} of {args.count}, alone",
                       f"SNR {snr:.4f} dB"]
                extract(name, width, chains, snr, kept[index], stim.placed[index],
                        build / "extract" / f"{name}_ppdu{index}", one, writes)
            continue
        lines = stim.write(stem, header, writes)
        cycles = lines * common.CYCLES_PER_SAMPLE[width]
        say(f"{name}: wrote {args.count} PPDUs at {snr:.2f} dB, {lines} sample lines, "
            f"{cycles} cycles")
        stimuli[name] = stim
        if args.float_sig:
            outcomes[name] = float_outcomes(name, width, kept, table)
        for run_name, variant in runs_of:
            if run_name != name:
                continue
            if variant not in binaries:
                binaries[variant] = common.build_bench(args.build, variant, args.reuse_bench)
            if binaries[variant] is None:
                continue
            plusargs = common.bench_plusargs(args, width, cycles)
            if not args.ed_floor:
                plusargs.append("+cca_end")
            jobs.append((binaries[variant], stem, f"{name}_{variant}", stem.parent / "runs", plusargs,
                         args.timeout))

    if args.extract:
        return 0
    say(f"running {len(jobs)} simulations, {common.SIMULATIONS_AT_ONCE} at a time")
    runs = common.simulate_all(jobs)

    # Count a PPDU as received when its MPDU arrived whole with a good FCS
    all_pass = bool(runs_of)
    if not runs_of:
        say("sensitivity: no point can run on the builds asked for")
    say("")
    say(f"{'point':<11} {'build':<5} {'float 10 %':>12} {'RTL SNR':>8} {'PER':>7} {'limit':>6}  result")
    for name, variant in runs_of:
        stim = stimuli[name]
        snr10 = found[name]["snr10"]
        run = runs.get(f"{name}_{variant}")
        if run is None or not run.completed:
            why = "bench did not build" if run is None else run.why
            say(f"{name:<11} {variant:<5} {snr10:9.2f} dB {snr10 + MARGIN_DB:5.2f} dB {'-':>7} "
                f"{TARGET_PER:6.2f}  FAIL (not measured: {why})")
            all_pass = False
            continue
        good = {frame for frame, flag in run.frames if flag and common.fcs_good(frame)}
        received = sum(item.mpdus[0].data in good for item in stim.placed)
        rate = 1 - received / len(stim.placed)
        ok = rate <= TARGET_PER
        all_pass &= ok
        reasons = Counter(reason for reason, _ in run.ends.values())
        say(f"{name:<11} {variant:<5} {snr10:9.2f} dB {snr10 + MARGIN_DB:5.2f} dB {rate:7.3f} "
            f"{TARGET_PER:6.2f}  {common.verdict(ok)}")
        say(f"  {received} of {len(stim.placed)} PPDUs received, {len(run.starts)} detected, "
            f"rx_end reasons {dict(reasons)}, failed checks {run.errors or 'none'}")
        if name in outcomes:
            compare_sig(name, outcomes[name], run)
        if args.ed_floor:
            say("  computed end: not checked, because energy detect was set from the noise floor")
        else:
            decoded = [index for index, item in enumerate(stim.placed)
                       if item.mpdus[0].data in good]
            all_pass &= check_end(common.CYCLES_PER_SAMPLE[POINTS[name][0]], decoded, run.falls)
    full = args.count == 200 and sorted(args.points) == sorted(POINTS)
    say(f"sensitivity: {common.verdict(all_pass)}{'' if full else ' on a reduced set of runs'}")
    return 0 if all_pass else 1


if __name__ == "__main__":
    sys.exit(main())
