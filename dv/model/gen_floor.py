#!/usr/bin/env python3
# Manual gain at the ADC floor case generator

import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import gen_listen  # noqa: E402

from kdmodel import cases, channel, phy, rx, tx  # noqa: E402

FILE_UNITS_PER_LSB = 16
CYCLES_PER_SAMPLE = {1: 32, 2: 16, 4: 8, 8: 4}
BUDGET_EXTRA_CYCLES = 60000
REG_AGC_CFG = 0x020
MANUAL_SHIFT = 16
THRESHOLD_SHIFT = 8
RESET_INDEX = 64

# Set energy detect 8 dB or more over the ADC's own floor referred to the antenna, which lies at
# about 46 dB at index 10, because a threshold under it keeps cca_busy high (interface guide,
# Clear channel assessment)
ENERGY_THRESHOLD_DB = 60

# Sample line of the first STF, and the time from the end of the first PPDU to the second
FIRST_STF_US = 1000
SECOND_GAP_US = 300
TAIL_US = 200

# Detector figures of doc/det.rst used by the screens
DET_THRESHOLD = 0x80 / 256
RISE_MARGIN_DB = 3.0
SCREEN_HEADROOM_DB = 0.5
EARLY_BLOCKS = (13, 11)

# The gain index moves one cycle after the write and reaches the ADC 32 cycles later
GAIN_DELAY_CYCLES = 33

# Level of every PPDU at the ADC, as a PPDU 45 dB over noise of 0 dB gives at index 64
PPDU_ADC_DB = 45.0


@dataclass
class Draw:
    """One test of a case: the manual index written and the sample line of the write."""
    name: str
    build: str
    index: int
    line: int
    ci: bool = False
    allow: bool = False
    fault: bool = False


@dataclass
class Case:
    name: str
    seed: int
    summary: str
    width: int
    noise_db: tuple
    ppdu_db: float
    boot_index: int = RESET_INDEX
    draws: list = None


def per_us(width):
    return width


def lag_of(width):
    return phy.PLANS[width].n_fft // 4


def window_of(width):
    return (19 if width == 1 else 9) * lag_of(width)


def block_of(width):
    return 2 * lag_of(width) if width == 1 else lag_of(width)


def builds_of(width):
    return ("ap",) if width == 8 else ("ap", "sta")


def agc_cfg(index):
    cleared = gen_cases.AGC_CFG_RESET & ~(0x7F << MANUAL_SHIFT | 0x7F << THRESHOLD_SHIFT)
    return cleared | index << MANUAL_SHIFT | ENERGY_THRESHOLD_DB << THRESHOLD_SHIFT


def first_stf(case):
    return FIRST_STF_US * per_us(case.width)


def quiet_lines(width):
    """Lines from the write to the first STF in the fault tests: the window and eight blocks."""
    return window_of(width) + 8 * block_of(width)


# PPDUs

def ppdus(case):
    width = case.width
    length = 40 if width == 1 else 60
    first = gen_listen.good(width, 1, length, 1, case.ppdu_db, first_stf(case))
    second = gen_listen.good(width, 3, length, 2, case.ppdu_db, SECOND_GAP_US * per_us(width))
    return [first, second]


# Draws

def low_draws(case, count, seed, low=10, high=19, stem="floor_low"):
    """Indices from low to high written 4 L samples to a window and four blocks before the first
    STF."""
    rng = np.random.default_rng(seed)
    width = case.width
    near = 4 * lag_of(width) + 4
    far = window_of(width) + 4 * block_of(width)
    draws = []
    for build_name in builds_of(width):
        for number in range(count):
            index = int(rng.integers(low, high + 1))
            offset = near + (far - near) * number // max(count - 1, 1) + int(rng.integers(0, 4))
            prefix = "" if build_name == "ap" else "sta_"
            draws.append(Draw(f"{prefix}{stem}_w{width}_d{number:02d}", build_name, index,
                              first_stf(case) - offset))
    return draws


def ranged_draws(case, counts, seed, low, high, fault=False):
    """Indices from low to high written a window and eight blocks before the first STF, at a
    random phase within two blocks, counts[build] draws for each build."""
    rng = np.random.default_rng(seed)
    draws = []
    for build_name, count in counts.items():
        for number in range(count):
            index = int(rng.integers(low, high + 1))
            phase = int(rng.integers(0, 2 * block_of(case.width)))
            line = first_stf(case) - quiet_lines(case.width) - phase
            prefix = "" if build_name == "ap" else "sta_"
            draws.append(Draw(f"{prefix}{case.name}_d{number:02d}", build_name, index, line,
                              fault=fault))
    return draws


def every_build(width, count):
    return {build_name: count for build_name in builds_of(width)}


# Cases

def ppdu_clause(level_db):
    return (f"MCS 1 and MCS 3 PPDUs whose first STF starts {FIRST_STF_US} us after the first "
            f"sample and the second {SECOND_GAP_US} us after the end of the first, at "
            f"{level_db:g} dB")


FAULT_COUNTS = {1: {"ap": 4, "sta": 4}, 2: {"ap": 16, "sta": 16}, 4: {"ap": 4, "sta": 4},
                8: {"ap": 6}}
FAULT_SEEDS = {1: 3101, 2: 3102, 4: 3104, 8: 3108}


def floor_cases():
    out = []
    for width in (1, 2, 4, 8):
        case = Case(
            f"floor_w{width}", 3000 + width,
            f"{width} MHz: noise of 0 dB on each chain, the receiver on at manual index 64 from "
            f"the boot, then {ppdu_clause(RESET_INDEX + PPDU_ADC_DB - 15)}, which reach the ADC "
            "at 40 to 49 dB at indices 19 to 10",
            width, (0.0, 0.0), RESET_INDEX + PPDU_ADC_DB - 15)
        case.draws = ranged_draws(case, FAULT_COUNTS[width], FAULT_SEEDS[width], 10, 19, True)
        case.draws += low_draws(case, 3, FAULT_SEEDS[width] + 10)
        if width == 2:
            case.draws[0].ci = True
            case.draws[FAULT_COUNTS[2]["ap"]].ci = True
            allowed = [d for d in case.draws if d.name.endswith(("_d00", "_d01"))
                       and "low" not in d.name]
            for draw in allowed:
                name = draw.name.replace("floor_w2", "floor_allow_w2")
                case.draws.append(Draw(name, draw.build, draw.index, draw.line, allow=True,
                                       fault=True))
        out.append(case)
    return out


def sparse_cases():
    """Noise of 24 dB and indices 30 to 39, which leave it 10 to 1 dB under 1 LSB^2 at the ADC."""
    out = []
    for width in (1, 2, 4, 8):
        case = Case(
            f"floor_sparse_w{width}", 3010 + width,
            f"{width} MHz: noise of 24 dB on each chain, the receiver on at manual index 64 from "
            f"the boot, then {ppdu_clause(RESET_INDEX + PPDU_ADC_DB - 35)}, which reach the ADC "
            "at 40 to 49 dB at indices 39 to 30",
            width, (24.0, 24.0), RESET_INDEX + PPDU_ADC_DB - 35)
        case.draws = ranged_draws(case, every_build(width, 2), 3210 + width, 30, 39)
        out.append(case)
    return out


def split_cases():
    """Chain 0 at 0 dB and chain 1 at 26 dB, so that indices 30 to 39 leave only chain 1 over the
    floor. The station build plays chain 0 alone."""
    out = []
    for width in (1, 2, 4, 8):
        case = Case(
            f"floor_split_w{width}", 3020 + width,
            f"{width} MHz: noise of 0 dB on chain 0 and 26 dB on chain 1, the receiver on at "
            f"manual index 64 from the boot, then {ppdu_clause(RESET_INDEX + PPDU_ADC_DB - 35)} "
            "on both chains",
            width, (0.0, 26.0), RESET_INDEX + PPDU_ADC_DB - 35)
        case.draws = ranged_draws(case, {"ap": 3}, 3220 + width, 30, 39)
        out.append(case)
    return out


def up_cases():
    """The receiver listens at index 12 from the boot, then an index of 54 to 64 is written."""
    out = []
    for width in (1, 2, 4, 8):
        case = Case(
            f"floor_up_w{width}", 3030 + width,
            f"{width} MHz: noise of 0 dB on each chain, AGC_CFG written with manual index 12 at "
            f"the boot, so that the receiver listens to zeros, then {ppdu_clause(PPDU_ADC_DB)}",
            width, (0.0, 0.0), PPDU_ADC_DB, boot_index=12)
        case.draws = ranged_draws(case, every_build(width, 2), 3230 + width, 54, 64)
        case.draws += low_draws(case, 2, 3240 + width, 54, 64, "floor_up_low")
        if width == 2:
            case.draws[0].ci = True
        out.append(case)
    return out


def case_list():
    return floor_cases() + sparse_cases() + split_cases() + up_cases()


# Samples

def build(case, table):
    """File values of both chains, the expected PPDUs and the placed PPDUs."""
    rng = np.random.default_rng(case.seed)
    placed = []
    position = 0
    for burst in ppdus(case):
        result = tx.transmit(burst.ppdu, table)
        start = position + burst.gap
        placed.append((burst, result, start, result.samples))
        position = start + len(result.samples)
    total = position + TAIL_US * per_us(case.width)
    air = np.zeros((total, len(case.noise_db)), complex)
    for chain, level in enumerate(case.noise_db):
        air[:, chain] = channel.noise(rng, total, 10 ** (level / 10))
    for burst, _, start, samples in placed:
        air[start:start + len(samples)] += (samples * np.sqrt(10 ** (burst.level_db / 10)))[:, None]
    values = np.round(FILE_UNITS_PER_LSB * air)
    holder = gen_listen.ListenCase(case.name, case.seed, case.summary, case.width, [])
    expected = [gen_listen.expected_record(holder, burst, result, start, samples, index, None,
                                           None)
                for index, (burst, result, start, samples) in enumerate(placed)]
    return values, expected, placed


# Detection screens at the ADC

def adc_codes(values, width, boot_index, draw):
    """ADC codes of every line and chain with the manual index of the draw from its write on."""
    step = draw.line + -(-GAIN_DELAY_CYCLES // CYCLES_PER_SAMPLE[width])
    gains = np.full(len(values), boot_index)
    gains[step:] = draw.index
    scale = 10 ** ((gains - RESET_INDEX) / 20)[:, None]
    codes = channel.adc(values.real * scale, values.imag * scale, RESET_INDEX)
    return codes, gains


def rule_terms(width, codes, gains):
    """Correlation magnitude, window power, and the early power referred to the gain of the
    window, at every line, as doc/det.rst gives them with the exact mean gain. The chains share
    the manual index, so their early powers are referred together."""
    lag = lag_of(width)
    window = window_of(width)
    block = block_of(width)
    count = len(codes)
    power = np.abs(codes) ** 2
    products = np.zeros(codes.shape, complex)
    products[lag:] = codes[lag:] * np.conj(codes[:-lag])
    correlation = np.convolve(products.sum(axis=1), np.ones(window))[:count]
    window_power = np.convolve(power.sum(axis=1), np.ones(window))[:count]
    high = np.maximum(np.abs(correlation.real), np.abs(correlation.imag))
    low = np.minimum(np.abs(correlation.real), np.abs(correlation.imag))
    magnitude = np.maximum(high, 7 / 8 * high + low / 2)

    # Sum blocks, their mean linear gain and their highest index
    whole = count // block * block
    starts = np.arange(0, whole, block)
    blocks = np.add.reduceat(power[:whole], starts, axis=0)
    linear = np.add.reduceat(10 ** (gains[:whole] / 10), starts) / block
    highest = np.maximum.reduceat(gains[:whole], starts)
    lines = np.arange(count)
    current = np.minimum(lines // block, len(starts) - 1)
    first_window = 10 if width == 1 else 9
    referred = np.full(count, np.inf)
    for line in range(count):
        b = current[line]
        if b - EARLY_BLOCKS[0] < 0 or line < window + lag:
            continue
        early = slice(b - EARLY_BLOCKS[0], b - EARLY_BLOCKS[1] + 1)
        gain_db = np.max(highest[b - first_window:b + 1]) - 10 * np.log10(np.mean(linear[early]))
        referred[line] = np.sum(blocks[early]) * 10 ** (gain_db / 10)
    return magnitude, window_power, referred


def ratio_db(width):
    return 10 * np.log10(window_of(width) / (3 * block_of(width)))


def screen(case, values, draw, until):
    """Lines from the write to the given line at which the rule passes both checks, and the rise
    that a window of zeros would show there if its power were taken as 1 LSB^2."""
    chains = values if draw.build == "ap" else values[:, :1]
    codes, gains = adc_codes(chains, case.width, case.boot_index, draw)
    magnitude, window_power, referred = rule_terms(case.width, codes, gains)
    span = slice(draw.line, until)
    power = window_power[span]
    early = referred[span]
    known = np.isfinite(early) & (early > 0)
    rise = np.full(len(power), -np.inf)
    lit = known & (power > 0)
    rise[lit] = 10 * np.log10(power[lit] / early[lit]) - ratio_db(case.width)
    passes = lit & (magnitude[span] >= DET_THRESHOLD * power) & (
        rise >= RISE_MARGIN_DB - SCREEN_HEADROOM_DB)

    # Take the power of a window of zeros as 1 LSB^2 against a nonzero early power
    empty = known & (power == 0)
    zero_rise = float(np.max(-10 * np.log10(early[empty]))) - ratio_db(case.width) \
        if empty.any() else float("-inf")
    return draw.line + np.flatnonzero(passes), zero_rise


# Files

def describe(case):
    chains = ", ".join(f"chain {chain} AWGN of {level:g} dB"
                       for chain, level in enumerate(case.noise_db))
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_floor.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, 2 chains, each with "
             "its own noise",
             f"impairments: {chains} at the antenna over the whole file, the PPDUs on both chains"]
    if case.width == 8:
        lines.append("the expected results hold for the ap build")
    else:
        lines.append("the station build plays chain 0")
    return lines


def config_writes(case):
    writes = gen_cases.config_writes(gen_cases.Case(case.name, case.seed, case.summary,
                                                    ctrl=gen_cases.CTRL_RX_ENABLE,
                                                    width=case.width))
    writes.insert(-1, (REG_AGC_CFG, agc_cfg(case.boot_index),
                       f"AGC_CFG energy-detect threshold {ENERGY_THRESHOLD_DB} dB, manual index "
                       f"{case.boot_index}"))
    return writes


def write_case(case, table, directory):
    values, expected, placed = build(case, table)
    header = describe(case) + [
        "one line per sample: I Q of each chain, chain 0 first, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop off and "
        "AGC_CFG written once in listen with the manual index of the test",
        f"{len(values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, values.real, values.imag)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG",
             "no rx_start is expected outside the PPDUs listed"]
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(values), expected, values


def test_lines(case, count):
    cycles = count * CYCLES_PER_SAMPLE[case.width] + BUDGET_EXTRA_CYCLES
    budget = -(-cycles // 10000) * 10000
    lines = []
    for draw in case.draws:
        arguments = "+scenario=bring_up"
        if draw.allow:
            arguments += " +false_detections +outcome=O-"
        arguments += (f" +late_write={draw.line},{REG_AGC_CFG:03x},{agc_cfg(draw.index):08x}"
                      f" +max_cycles={budget}")
        if not draw.ci:
            arguments += " +make_test_only"
        lines.append(f"{draw.name:<24} {draw.build:<3} {case.name:<18} {arguments}")
    return lines


def check_written(case, table, directory, written):
    """Compare the test lines with the committed list, screen every draw at the ADC, and decode
    the PPDUs with the floating-point receiver at the ADC of each build."""
    count, expected, values = written
    gen_cases.check_test_lines(test_lines(case, count))

    # Screen each draw from its write to the first STF
    for draw in case.draws:
        until = expected[0].start
        flagged, zero_rise = screen(case, values, draw, until)
        assert not len(flagged), f"{draw.name}: the rule passes both checks at {list(flagged[:5])}"
        if draw.fault:
            assert zero_rise >= RISE_MARGIN_DB + SCREEN_HEADROOM_DB, \
                f"{draw.name}: no window of zeros rises by the margin"
        text = (f"a window of zeros taken as 1 LSB^2 rises by up to {zero_rise:.1f} dB"
                if np.isfinite(zero_rise) else "no window of zeros against a nonzero early power")
        print(f"  {draw.name}: index {draw.index} at line {draw.line}, the rule passes nowhere, "
              + text)

    # Decode at the index of the first draw of each build
    config = rx.RxConfig.from_writes([(a, d) for a, d, _ in config_writes(case)])
    for build_name in sorted({draw.build for draw in case.draws}):
        draw = next(d for d in case.draws if d.build == build_name)
        chains = values if build_name == "ap" else values[:, :1]
        codes, _ = adc_codes(chains, case.width, case.boot_index, draw)
        config.max_mcs = rx.BUILD_MAX_MCS[build_name]
        heard = codes if build_name == "ap" else codes[:, 0]
        found = rx.Receiver(config, table).receive(heard[draw.line:])
        for want in expected:
            where = f"{case.name} {build_name} PPDU {want.index}"
            matches = [p for p in found if abs(int(p.start) + draw.line - want.start) <= 4]
            assert len(matches) == 1, f"{where}: not found at line {want.start}"
            got = matches[0]
            assert got.reason == want.reason, f"{where}: reason {got.reason}"
            assert [m.data for m in got.mpdus] == [m.data for m in want.mpdus], f"{where}: MPDUs"
            print(f"  {where}: {got.reason}, {len(got.mpdus)} MPDUs as expected at index "
                  f"{draw.index}")


def report(case, written):
    count, expected, values = written
    print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs", flush=True)
    for record in expected:
        print(f"  PPDU {record.index} lines {record.start} to {record.end}")
    for line in test_lines(case, count):
        print("  " + line)


def main():
    gen_cases.generator_main("Write the manual-gain floor cases", case_list(), write_case,
                             check_written, report,
                             "test lines, screen every draw at the ADC and decode the PPDUs "
                             "with the floating-point receiver")


if __name__ == "__main__":
    main()
