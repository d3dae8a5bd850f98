#!/usr/bin/env python3
# Latency target

import argparse
import functools
import math
import re
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

import common
from common import say
from kdmodel import ldpc, ldpc_fixed

BUILDS = {"sta": ((2, 4), 8), "ap": ((2, 4, 8), 10)}
SNR_DB = 40.0
GAP_SYMBOLS = 12
SHORTEST_PSDU = 40
LONGEST_PSDU = 511
LEAD_SAMPLES = 300
SHORTENING_MCS = (6, 7, 8)
SHORTENING_LENGTHS = (1, 2)
CAP_MCS = 3
CAP_SPLICE_SHARE = 0.4
HOLD_MCS = 0
HOLD_CANDIDATES = 3
HOLD_SEED = 1300
HOLD_SEARCH_TRIALS = 3000
HOLD_MAGNITUDES = (31, 24, 16)


def fitted_length(width, mcs):
    """Shortest PSDU whose tail ends closest to the end of its last symbol."""
    n_dbps = common.phy.mcs_params(width, mcs)[2]
    best = None
    for length in range(SHORTEST_PSDU, LONGEST_PSDU + 1):
        used = 8 * length + common.phy.SERVICE_BITS + common.phy.TAIL_BITS

        # Keep two data symbols at least, because the first one always has the normal GI
        if used <= n_dbps:
            continue
        pad = -used % n_dbps
        if best is None or pad < best[1]:
            best = (length, pad)
    return best


def impaired(rng, samples, width, chains, channel):
    """Two taps per chain, then the clock and carrier offsets, as in the sensitivity channel."""
    padded = np.concatenate((np.zeros(LEAD_SAMPLES, complex), samples,
                             np.zeros(LEAD_SAMPLES, complex)))
    out = []
    for _ in range(chains):
        path = padded
        if channel.two_tap:
            path = common.channel.two_tap(path, -10.0, 1, float(rng.uniform(0, 2 * np.pi)))
        path = common.channel.sample_offset(path, channel.ppm)
        path = common.channel.frequency_offset(path, channel.cfo, width * 1e6,
                                               float(rng.uniform(0, 2 * np.pi)))
        out.append(common.channel.awgn(rng, path, SNR_DB))
    return np.stack(out, axis=1)


def stimulus(width, chains, mcs_list, table, rng, channel):
    clean = not channel.two_tap and channel.ppm == 0 and channel.cfo == 0
    stim = common.Stimulus(width, 1 if clean else chains)
    gap = GAP_SYMBOLS * common.symbol_samples(width)
    noise_power = 10 ** (-SNR_DB / 10)

    def noise(length):
        return np.stack([common.channel.noise(rng, length, noise_power)
                         for _ in range(stim.chains)], axis=1)

    stim.add(noise(gap))
    for index, mcs in enumerate(mcs_list):
        length, pad = fitted_length(width, mcs)
        frame = common.mac.frame_with_length(common.OWN_ADDRESS, common.PEER_ADDRESS, length,
                                             index + 1, 16 * index)
        ppdu = common.tx.Ppdu(width=width, mcs=mcs, sgi=True, id=common.OWN_ID, psdu=frame,
                              seed=0x11 + index)
        result = common.tx.transmit(ppdu, table)
        label = f"MCS {mcs}, {length} bytes, {result.n_sym} symbols, {pad} pad bits"
        if clean:
            samples = common.channel.awgn(rng, result.samples, SNR_DB)
            stim.add_ppdu(ppdu, result, samples, 0, "good", [common.plain(frame)], label=label)
        else:
            samples = impaired(rng, result.samples, width, chains, channel)
            stim.add_ppdu(ppdu, result, samples, LEAD_SAMPLES, "good", [common.plain(frame)],
                          ppm=channel.ppm, label=label)
        stim.add(noise(gap))
    return stim


def ldpc_layout(width, mcs, length, extra=None):
    ppdu = common.tx.Ppdu(width=width, mcs=mcs, psdu=bytes(length), ldpc=True, ldpc_extra=extra)
    return common.tx.ldpc_layout(ppdu)[2]


def ldpc_pad(layout, length):
    return layout.n_pld - common.phy.SERVICE_BITS - 8 * length


def ldpc_fitted(width, mcs):
    """For each codeword length of a width and MCS, the PSDU that leaves the fewest pad bits,
    the longest of those, so that the last byte is decoded from the end of the last codeword."""
    best = {}
    for length in range(1, LONGEST_PSDU + 1):
        layout = ldpc_layout(width, mcs, length)
        key = (ldpc_pad(layout, length), -length)
        if layout.length not in best or key < best[layout.length][0]:
            best[layout.length] = (key, length, layout)
    return {code: (length, layout) for code, (_, length, layout) in sorted(best.items())}


@functools.lru_cache(maxsize=None)
def ldpc_heaviest_repetition(variant, forced):
    """Width, MCS and PSDU of the most repeated bits in a build, with the extra-symbol bit as
    the transmitter's rule sets it or set in every SIG."""
    widths, mcs_count = BUILDS[variant]
    best = None
    for width in widths:
        for mcs in range(mcs_count):
            if common.phy.mcs_params(width, mcs) is None:
                continue
            for length in range(1, LONGEST_PSDU + 1):
                layout = ldpc_layout(width, mcs, length, True if forced else None)
                repeated = layout.repeat(0)
                key = (repeated, repeated / layout.sent_bits(0), -ldpc_pad(layout, length))
                if repeated and (best is None or key > best[0]):
                    best = (key, width, mcs, length)
    return best[1:]


def ldpc_items(variant, width, mcs_list):
    """(kind, MCS, PSDU length, forced extra bit) of the LDPC PPDUs of one build and width."""
    kinds = {}
    for mcs in mcs_list:
        for length, _ in ldpc_fitted(width, mcs).values():
            kinds[(mcs, length, None)] = "sweep"

    # Most shortened bits: the shortest PSDUs at the top 2 MHz MCS
    if width == 2:
        for mcs in SHORTENING_MCS:
            if mcs in mcs_list:
                kinds.update({(mcs, length, None): "shortening" for length in SHORTENING_LENGTHS})

    # Most repeated bits, which may be a PPDU of the sweep already
    for forced in (False, True):
        where = ldpc_heaviest_repetition(variant, forced)
        if where[0] == width and where[1] in mcs_list:
            kinds[(where[1], where[2], True if forced else None)] = (
                "repetition, extra bit in the SIG" if forced else "repetition")
    return [(kind, *key) for key, kind in kinds.items()]


def ldpc_cap_item(width):
    """PSDU whose last codeword is spliced from another, so that it never meets its checks."""
    length, layout = ldpc_fitted(width, CAP_MCS)[1944]
    return ("cap", CAP_MCS, length, None), layout


def ldpc_hold_items(width):
    """BPSK PPDUs whose last codeword is to converge in the iteration at the cap."""
    length, _ = ldpc_fitted(width, HOLD_MCS)[1944]
    return [("cap, checks hold", HOLD_MCS, length, None)] * HOLD_CANDIDATES


def spliced(ppdu, result, layout, table):
    """Samples of the PPDU with its last symbols taken from a PPDU that differs in the
    information bits of its last codeword only."""
    n_cbps = common.phy.mcs_params(ppdu.width, ppdu.mcs)[1]
    last = layout.n_cw - 1
    sent = layout.sent_bits(last) + layout.repeat(last)
    symbols = min(math.ceil(CAP_SPLICE_SHARE * sent / n_cbps), layout.n_sym - 1)

    # Invert the last codeword's share of the PSDU, which changes most of its parity bits
    info_before = sum(layout.info_bits(i) for i in range(last))
    first_byte = max(0, (info_before - common.phy.SERVICE_BITS) // 8 + 1)
    other = bytearray(ppdu.psdu)
    for index in range(first_byte, len(other)):
        other[index] ^= 0xFF
    twin = common.tx.transmit(replace(ppdu, psdu=bytes(other)), table)
    assert twin.n_sym == result.n_sym and twin.sig_bits == result.sig_bits
    cut = result.symbol_starts[result.n_sym - symbols]
    return np.concatenate((result.samples[:cut], twin.samples[cut:])), symbols


found_flips = {}


def last_codeword_llrs(ppdu, layout):
    """Coded bits of the PPDU and the offset and count of its last codeword's LLRs."""
    coded = ldpc.encode(layout, common.tx.ldpc_data_bits(ppdu, layout))
    last = layout.n_cw - 1
    count = layout.sent_bits(last) + layout.repeat(last)
    return coded, layout.n_avbits - count, count


def holding_at_cap(code, layout, word, flips, cap):
    """Whether a codeword with these bits flipped ends at the cap with every check holding,
    for every uniform LLR magnitude that the demapper might give at a high SNR."""
    for magnitude in HOLD_MAGNITUDES:
        bits = word.copy()
        bits[flips] ^= 1
        llrs = np.where(bits == 1, magnitude, -magnitude)
        posterior = ldpc_fixed.assemble(code, ldpc_fixed.as_params(layout), layout.n_cw - 1, llrs)
        result = ldpc_fixed.decode(code, posterior, cap)
        if result.settled or not result.parity_ok or result.iterations != cap:
            return False, result
    return True, result


def holding_flips(ppdu, layout, cap, rng):
    """Bits of the last codeword to flip so that it converges in exactly its last iteration."""
    code = ldpc_fixed.code(layout.length, layout.rate)
    coded, offset, count = last_codeword_llrs(ppdu, layout)
    word = coded[offset:offset + count]
    sent = layout.sent_bits(layout.n_cw - 1)

    # Walk the flip count towards the edge between settling early and failing the checks
    flips_count = sent // 16
    for _ in range(HOLD_SEARCH_TRIALS):
        flips = rng.choice(sent, flips_count, replace=False)
        ok, result = holding_at_cap(code, layout, word, flips, cap)
        if ok:
            return flips
        if result.settled:
            flips_count += max(1, flips_count // 40)
        else:
            flips_count -= max(1, flips_count // 40)
    return None


def flipped(ppdu, layout, flips, table):
    """Transmit the PPDU with the given LLR positions of its last codeword inverted."""
    _, offset, _ = last_codeword_llrs(ppdu, layout)
    encode = ldpc.encode

    def flipping_encode(params, data):
        coded = encode(params, data).copy()
        coded[offset + flips] ^= 1
        return coded

    # Swap the model's encoder for this one call, because the transmitter has no hook for
    # coded-bit errors
    ldpc.encode = flipping_encode
    try:
        return common.tx.transmit(ppdu, table)
    finally:
        ldpc.encode = encode


def ldpc_stimulus(variant, width, chains, items, table, rng, channel, cap=None):
    clean = not channel.two_tap and channel.ppm == 0 and channel.cfo == 0
    stim = common.Stimulus(width, 1 if clean else chains)
    gap = GAP_SYMBOLS * common.symbol_samples(width)
    noise_power = 10 ** (-SNR_DB / 10)

    def noise(length):
        return np.stack([common.channel.noise(rng, length, noise_power)
                         for _ in range(stim.chains)], axis=1)

    stim.add(noise(gap))
    for index, (kind, mcs, length, extra) in enumerate(items):
        psdu, fcs_good = common.psdu_of_length(length, index + 1, 16 * index)
        ppdu = common.tx.Ppdu(width=width, mcs=mcs, sgi=True, id=common.OWN_ID, psdu=psdu,
                              seed=0x21 + index, ldpc=True, ldpc_extra=extra)
        result = common.tx.transmit(ppdu, table)
        layout = result.ldpc_params
        label = (f"LDPC MCS {mcs}, {length} bytes, {layout.n_cw} x {layout.length}, "
                 f"{result.n_sym} sym, {ldpc_pad(layout, length)} pad")
        if kind != "sweep":
            label = f"{label}, {kind}"
        samples = result.samples
        if cap == "spliced":
            samples, symbols = spliced(ppdu, result, layout, table)
            label += f", {symbols} sym spliced"
            fcs_good = False
        elif cap == "holding":
            key = (width, mcs, length, index)
            if key not in found_flips:
                found_flips[key] = holding_flips(ppdu, layout, common.LDPC_DEFAULT_CAPS[width],
                                                 np.random.default_rng(HOLD_SEED + index))
            flips = found_flips[key]
            if flips is None:
                say(f"no flips found that hold the checks at the cap for {label}")
                flips = np.zeros(0, dtype=np.int64)
            samples = flipped(ppdu, layout, flips, table).samples
            label += f", {len(flips)} bits flipped"
        expected = [common.cases.ExpectedMpdu(0, False, False, fcs_good, False, psdu)]
        if clean:
            samples = common.channel.awgn(rng, samples, SNR_DB)
            stim.add_ppdu(ppdu, result, samples, 0, "good", expected, label=label)
        else:
            samples = impaired(rng, samples, width, chains, channel)
            stim.add_ppdu(ppdu, result, samples, LEAD_SAMPLES, "good", expected,
                          ppm=channel.ppm, label=label)
        stim.add(noise(gap))
    return stim


def main():
    parser = argparse.ArgumentParser(description="Last byte and rx_end after the last data sample")
    parser.add_argument("--build", default=common.DEFAULT_BUILD)
    parser.add_argument("--builds", nargs="+", default=list(BUILDS), choices=list(BUILDS))
    parser.add_argument("--widths", nargs="+", type=int, default=[2, 4, 8])
    parser.add_argument("--mcs", nargs="+", type=int, default=list(range(10)))
    parser.add_argument("--coding", nargs="+", default=["bcc", "ldpc"], choices=["bcc", "ldpc"],
                        help="BCC sweep, LDPC sweep with its shortening, repetition and cap cases")
    parser.add_argument("--only", default="",
                        help="run only the sample files whose name matches this pattern")
    common.add_options(parser)
    parser.add_argument("--cfo", type=float, default=0.0, help="carrier offset, Hz")
    parser.add_argument("--ppm", type=float, default=0.0, help="clock offset, ppm")
    parser.add_argument("--two-tap", action="store_true",
                        help="second tap 10 dB down at one sample, per chain")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per run, s")
    args = parser.parse_args()
    conditions = "clean"
    if args.cfo or args.ppm or args.two_tap:
        conditions = (f"cfo{args.cfo / 1e3:+.0f}k_ppm{args.ppm:+.0f}"
                      f"{'_two_tap' if args.two_tap else ''}")
    build = Path(args.build).resolve() / "latency" / f"gain_{args.gain}" / conditions
    say(f"latency: {conditions}, gain {args.gain}, {' and '.join(args.coding).upper()}")
    table = common.tables.load()

    # One sample file per build, width and coding, and one more per build and width for the cap
    jobs = []
    stimuli = {}
    binaries = common.build_benches(args.build, args.builds, args.reuse_bench)
    for variant in args.builds:
        widths, mcs_count = BUILDS[variant]
        binary = binaries[variant]
        chains = 2 if variant == "ap" else 1
        for width in widths:
            if width not in args.widths:
                continue
            mcs_list = [m for m in args.mcs
                        if m < mcs_count and common.phy.mcs_params(width, m) is not None]
            files = []
            if "bcc" in args.coding:
                stim = stimulus(width, chains, mcs_list, table, np.random.default_rng(500 + width),
                                args)
                files.append((f"{variant}_{width}mhz", "bcc", stim, common.CTRL_RX_ENABLE))
            if "ldpc" in args.coding:
                ctrl = common.CTRL_RX_ENABLE | common.CTRL_LDPC_ENABLE
                items = ldpc_items(variant, width, mcs_list)
                stim = ldpc_stimulus(variant, width, chains, items, table,
                                     np.random.default_rng(600 + width), args)
                files.append((f"{variant}_{width}mhz_ldpc", "ldpc", stim, ctrl))
                item, _ = ldpc_cap_item(width)
                stim = ldpc_stimulus(variant, width, chains, [item], table,
                                     np.random.default_rng(650 + width), args, cap="spliced")
                files.append((f"{variant}_{width}mhz_cap", "cap", stim, ctrl))
                stim = ldpc_stimulus(variant, width, chains, ldpc_hold_items(width), table,
                                     np.random.default_rng(680 + width), args, cap="holding")
                files.append((f"{variant}_{width}mhz_hold", "hold", stim, ctrl))
            for name, coding, stim, ctrl in files:
                if not re.search(args.only, name):
                    continue
                stimuli[name] = (variant, width, coding, stim)
                header = [f"latency {name}: short GI, {coding.upper()}, MCS {mcs_list[0]} to "
                          f"{mcs_list[-1]}, SNR {SNR_DB:g} dB, {conditions}"]
                lines = stim.write(build / name, header,
                                   common.config_writes(width, ctrl, gain=args.gain))
                cycles = lines * common.CYCLES_PER_SAMPLE[width]
                say(f"{name}: wrote {len(stim.placed)} PPDUs, {lines} sample lines, "
                    f"{cycles} cycles")
                if binary is not None:
                    plusargs = common.bench_plusargs(args, width, cycles)
                    jobs.append((binary, build / name, name, build / "runs", plusargs,
                                 args.timeout))

    say(f"running {len(jobs)} simulations, {common.SIMULATIONS_AT_ONCE} at a time")
    runs = common.simulate_all(jobs)

    # Worst case per build and coding over every PPDU that was measured
    say("")
    say(f"{'run':<17} {'PPDU':<70} {'last byte':>10} {'rx_end':>7}  last codeword")
    measured = {variant: [] for variant in args.builds}
    held = set()
    unmeasured = {variant: [] for variant in args.builds}
    failed_checks = {}
    for name, (variant, width, coding, stim) in stimuli.items():
        run = runs.get(name)
        ldpc_run = common.parse_ldpc(run) if run else None
        if run and run.errors:
            failed_checks[name] = run.errors
        for index, item in enumerate(stim.placed):
            where = f"{width} MHz {item.label}"
            byte = run.byte_latency.get(index) if run else None
            end = run.ends.get(index) if run else None
            reason = end[0] if end else None
            words = ldpc_run.codewords_of(index) if ldpc_run else []
            last_word = ""
            if coding != "bcc":
                last_word = (f"{words[-1][2]} iterations, parity {'ok' if words[-1][1] else 'failed'}"
                             if words else "no report")
            why = None
            if run is None or not run.completed:
                why = "no run" if run is None else run.why
            elif index not in run.starts:
                why = "not detected"
            elif byte is None or end is None or reason != "good":
                why = f"rx_end {reason or 'never'}, last byte {'seen' if byte is not None else 'never'}"
            elif coding == "cap" and (not words or words[-1][1]
                                      or words[-1][2] != common.LDPC_DEFAULT_CAPS[width]):
                why = f"the last codeword did not reach the cap of {common.LDPC_DEFAULT_CAPS[width]} ({last_word})"
            if coding == "hold" and not why and words and words[-1][1] and (
                    words[-1][2] == common.LDPC_DEFAULT_CAPS[width]):
                held.add(name)
            if why:
                unmeasured[variant].append(f"{where} ({why})")
                say(f"{name:<17} {item.label:<70} {'-':>10} {'-':>7}  not measured, {why}")
                continue
            say(f"{name:<17} {item.label:<70} {byte:>10} {end[1]:>7}  {last_word}")
            measured[variant].append((max(byte, end[1]), where, "bcc" if coding == "bcc" else "ldpc"))

    # A holding file counts only if one of its PPDUs ended at the cap with every check holding
    for name, (variant, width, coding, stim) in stimuli.items():
        if coding == "hold" and name not in held:
            unmeasured[variant].append(
                f"{width} MHz: no PPDU of {name} reached the cap of "
                f"{common.LDPC_DEFAULT_CAPS[width]} with every check holding")

    # Scoreboard checks that failed, which the spliced codeword of a cap run is expected to give
    if failed_checks:
        say("")
        for name, errors in failed_checks.items():
            expected = " (expected, the codeword was spliced)" if name.endswith("_cap") else ""
            say(f"{name}: failed checks {', '.join(f'{k} {v}' for k, v in errors.items())}{expected}")

    all_pass = True
    say("")
    for variant in args.builds:
        for coding in args.coding:
            values = [m for m in measured[variant] if m[2] == coding]
            figure = (f"{max(values)[0]} cycles ({max(values)[1]}), {len(values)} PPDUs measured"
                      if values else "nothing measured")
            say(f"latency {variant} {coding.upper()}: worst {figure}")
        value, where, _ = max(measured[variant]) if measured[variant] else (None, "", "")
        ok = value is not None and value <= common.LATENCY_LIMIT_CYCLES and not unmeasured[variant]
        all_pass &= ok
        figure = f"{value} cycles ({where})" if value is not None else "nothing measured"
        say(f"latency {variant}: worst {figure}, {conditions}, gain {args.gain}, "
            f"limit {common.LATENCY_LIMIT_CYCLES}: {common.verdict(ok)}")
        over = sorted(m for m in measured[variant] if m[0] > common.LATENCY_LIMIT_CYCLES)
        if over:
            say(f"  {len(over)} PPDUs over the limit:")
            for value, where, _ in over:
                say(f"    {value} cycles, {where}")
        if unmeasured[variant]:
            say(f"  {len(unmeasured[variant])} PPDUs not measured:")
            for entry in unmeasured[variant]:
                say(f"    {entry}")
    full = (sorted(args.widths) == [2, 4, 8] and sorted(args.mcs) == list(range(10))
            and sorted(args.coding) == ["bcc", "ldpc"] and not args.only)
    say(f"latency: {common.verdict(all_pass)}{'' if full else ' on a reduced sweep'}")
    return 0 if all_pass else 1


if __name__ == "__main__":
    sys.exit(main())
