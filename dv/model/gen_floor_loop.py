#!/usr/bin/env python3
# Gain loop steps to the ADC floor case generator

import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import gen_tone_steps  # noqa: E402
from gen_listen import NoiseBurst  # noqa: E402
from gen_tone_steps import Step, good, per_us, start_line  # noqa: E402

from kdmodel import cases  # noqa: E402

REG_AGC_CFG = 0x020
AGC_TARGET_MASK = 0x7F
RESET_TARGET_DB = gen_cases.AGC_CFG_RESET & AGC_TARGET_MASK

# Time from the start of the receiver to the first burst, past the start's bounds and the
# detector's first complete window
FIRST_BURST_US = 400
PPDU_SPACING_US = 400

# Low targets put the noise of the listen band near 1 LSB squared, so that an attack leaves
# the ADC at its floor. Level and MCS of the PPDUs after the bursts are kept where the
# quantization of the lowered gain still leaves them well above their sensitivity.
LOW_TARGET_DB = 20
BACKOFF_TARGET_DB = 14


@dataclass
class FloorCase(gen_tone_steps.Case):
    target_db: int = None


def period(width):
    """One STF period in samples, 8 us at every width."""
    return 8 * per_us(width)


def builds_of(width, split):
    return ("ap",) if width == 8 or split else ("ap", "sta")


def floors_text(noise):
    if noise[0] == noise[1]:
        return f"noise of {noise[0]:g} dB on each chain"
    return f"noise of {noise[0]:g} dB on chain 0 and {noise[1]:g} dB on chain 1"


def target_text(case):
    if case.target_db is None:
        return f"AGC_CFG at reset (target {RESET_TARGET_DB} dB)"
    return f"AGC_CFG target {case.target_db} dB"


def train(width, draw, count, floor, over, lengths, gaps_us):
    """Noise bursts at random levels over a floor and random gaps. Each length is drawn from one
    of the ranges of lengths, given in STF periods."""
    us = per_us(width)
    items = []
    for index in range(count):
        level = floor + float(draw.integers(over[0], over[1] + 1))
        low, high = lengths[int(draw.integers(0, len(lengths)))]
        length = int(draw.integers(max(1, int(low * period(width))),
                                   int(high * period(width)) + 1))
        gap = int(draw.integers(gaps_us[0] * us, gaps_us[1] * us + 1))
        if index == 0:
            gap = (gen_tone_steps.START_US + FIRST_BURST_US) * us
        items.append(NoiseBurst(level, length, gap))
    return items


def closing(width, noise, sequence, mcs):
    """Two PPDUs at 40 to 50 dB over the stronger floor after the last burst."""
    us = per_us(width)
    top = max(noise)
    return [good(width, mcs[0], 60, sequence, top + 45.0, PPDU_SPACING_US * us),
            good(width, mcs[1], 60, sequence + 1, top + 40.0 + 10.0 * (sequence % 2),
                 PPDU_SPACING_US * us)]


def burst_summary(case, count, over, lengths, gaps_us, base="the stronger floor"):
    ranges = " or ".join(f"{low:g} to {high:g}" for low, high in lengths)
    return (f"{case.width} MHz: {floors_text(case.noise_db)}, {target_text(case)}, the receiver "
            f"and the gain loop started at sample line {start_line(case)}. From "
            f"{FIRST_BURST_US} us after that, {count} noise bursts {over[0]} to {over[1]} dB over "
            f"{base}, {ranges} STF periods long and {gaps_us[0]} to {gaps_us[1]} us apart, then "
            f"two PPDUs {PPDU_SPACING_US} us apart at 40 to 50 dB over the stronger floor")


# Bursts at the reset target with both chains at the same floor, two draws at 1, 2 and 4 MHz and
# one at 8 MHz, and one more draw of the access point with chain 1 20 dB over chain 0
TRAIN_SEEDS = {1: (4100, 4103), 2: (4200, 4202), 4: (4400, 4401), 8: (4801,)}
TRAIN_SPLIT_SEEDS = {1: 4150, 2: 4250, 4: 4450, 8: 4850}
TRAIN_BURSTS = 6
TRAIN_OVER = (20, 60)
TRAIN_LENGTHS = ((0.25, 1.0), (2.5, 3.0), (3.0, 6.0))
TRAIN_GAPS_US = (150, 250)
TRAIN_SPLIT_DB = 20.0


def train_case(width, seed, number, split_db=0.0):
    draw = np.random.default_rng(seed)
    floor = float(draw.integers(0, 11))
    noise = (floor, floor + split_db)
    items = train(width, draw, TRAIN_BURSTS, floor, TRAIN_OVER, TRAIN_LENGTHS, TRAIN_GAPS_US)
    items += closing(width, noise, 100 + 10 * width + 2 * number, (1, 2))
    kind = "train_split" if split_db else "train"
    case = FloorCase(f"floor_loop_{kind}_w{width}_s{seed}", seed, "", width, items, noise,
                     (None, None), builds=builds_of(width, bool(split_db)), tail_us=300,
                     ci=width == 2 and number == 0)
    case.summary = burst_summary(case, TRAIN_BURSTS, TRAIN_OVER, TRAIN_LENGTHS, TRAIN_GAPS_US,
                                 "the floor of chain 0" if split_db else "the stronger floor")
    return case


def train_cases():
    out = [train_case(width, seed, number) for width, seeds in TRAIN_SEEDS.items()
           for number, seed in enumerate(seeds)]
    return out + [train_case(width, seed, 2, TRAIN_SPLIT_DB)
                  for width, seed in TRAIN_SPLIT_SEEDS.items()]


# Short bursts at a low target, both chains at the floor at every width, and chain 1 25 dB over
# chain 0 at 2 MHz, so that only chain 0 reaches the floor after the attack
LOW_SEEDS = {1: 5100, 2: 5200, 4: 5400, 8: 5800}
LOW_SPLIT_SEED = 5204
LOW_BURSTS = 6
LOW_OVER = (20, 60)
LOW_LENGTHS = ((0.25, 1.0),)
LOW_GAPS_US = (150, 250)
SPLIT_DB = 25.0


def low_case(width, seed, number, split):
    draw = np.random.default_rng(seed)
    floor = float(draw.integers(0, 11))
    noise = (floor, floor + SPLIT_DB) if split else (floor, floor)
    over = (LOW_OVER[0] + int(SPLIT_DB), LOW_OVER[1]) if split else LOW_OVER
    items = train(width, draw, LOW_BURSTS, floor, over, LOW_LENGTHS, LOW_GAPS_US)
    items += closing(width, noise, 200 + 10 * width + 2 * number, (0, 0))
    name = f"floor_loop_{'split' if split else 'low'}_w{width}_s{seed}"
    case = FloorCase(name, seed, "", width, items, noise, (None, None),
                     builds=builds_of(width, split), tail_us=300,
                     ci=width == 4 and number == 0, target_db=LOW_TARGET_DB)
    case.summary = burst_summary(case, LOW_BURSTS, over, LOW_LENGTHS, LOW_GAPS_US,
                                 "the floor of chain 0" if split else "the stronger floor")
    return case


def low_cases():
    out = [low_case(width, seed, 0, False) for width, seed in LOW_SEEDS.items()]
    return out + [low_case(2, LOW_SPLIT_SEED, 3, True)]


# A rise of the noise that the listen back-off takes down to 16 dB under a low target
BACKOFF_FLOOR_DB = 5.0
BACKOFF_RISE_DB = 5.0
BACKOFF_RISE_US = 300
BACKOFF_LISTEN_US = 2500
BACKOFF_SEEDS = {1: 6101, 2: 6201, 4: 6401, 8: 6801}


def backoff_case(width, seed, noise, name):
    us = per_us(width)
    risen = tuple(level + BACKOFF_RISE_DB for level in noise)
    items = [Step({0: risen[0], 1: risen[1]}, BACKOFF_RISE_US * us),
             good(width, 0, 60, 300 + width, max(risen) + 45.0, BACKOFF_LISTEN_US * us),
             good(width, 1, 60, 301 + width, max(risen) + 40.0, PPDU_SPACING_US * us)]
    case = FloorCase(name, seed, "", width, items, noise, (None, None),
                     builds=builds_of(width, noise[0] != noise[1]), tail_us=300,
                     target_db=BACKOFF_TARGET_DB)
    case.summary = (
        f"{width} MHz: {floors_text(noise)}, {target_text(case)}, the receiver and the gain "
        f"loop started at sample line {start_line(case)}. The noise rises by "
        f"{BACKOFF_RISE_DB:g} dB {BACKOFF_RISE_US} us after that, into the band where the "
        f"listen back-off lowers the gain, and nothing else is on the air for "
        f"{BACKOFF_LISTEN_US} us, then two PPDUs {PPDU_SPACING_US} us apart at 45 and 40 dB "
        "over the risen noise")
    return case


def backoff_cases():
    out = [backoff_case(width, seed, (BACKOFF_FLOOR_DB, BACKOFF_FLOOR_DB),
                        f"floor_loop_backoff_w{width}")
           for width, seed in BACKOFF_SEEDS.items()]
    out.append(backoff_case(2, 6202, (BACKOFF_FLOOR_DB, BACKOFF_FLOOR_DB + SPLIT_DB),
                            "floor_loop_backoff_split_w2"))
    return out


def case_list():
    return train_cases() + low_cases() + backoff_cases()


# Files

def config_writes(case):
    writes = gen_tone_steps.config_writes(case)
    if case.target_db is not None:
        data = gen_cases.AGC_CFG_RESET & ~AGC_TARGET_MASK | case.target_db
        writes.insert(-1, (REG_AGC_CFG, data, f"AGC_CFG target {case.target_db} dB"))
    return writes


def describe(case):
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_floor_loop.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, "
             f"{len(case.noise_db)} chains, each with its own noise",
             "impairments at first: " + gen_tone_steps.chain_text(case)
             + ", each PPDU and burst at its own level on both chains"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    else:
        lines.append("the station build plays chain 0")
    return lines


def write_case(case, table, directory):
    values, expected, placed, steps, bursts = gen_tone_steps.build(case, table)
    air = values / gen_tone_steps.FILE_UNITS_PER_LSB

    # Screen the antenna signal with the detection rule, so that only the gain can report
    rises = {}
    for build_name in case.builds:
        heard = air if build_name == "ap" else air[:, :1]
        flagged, worst = gen_tone_steps.screen(case, heard, placed)
        assert not len(flagged), f"{case.name} {build_name}: the antenna rule passes both " \
            f"checks at lines {list(flagged[:5])}"
        rises[build_name] = worst

    header = describe(case) + gen_tone_steps.event_notes(case, steps, bursts) + [
        "one line per sample: I Q of each chain, chain 0 first, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop on",
        f"{len(values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, values.real, values.imag)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG",
             "to be played with CTRL.AGC_EN and CTRL.RX_EN set together at sample line "
             f"{start_line(case)}",
             "no rx_start is expected outside the PPDUs listed"]
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(values), expected, rises


def main():
    gen_cases.generator_main("Write the cases of gain loop steps to the ADC floor", case_list(),
                             write_case, gen_tone_steps.check_written, gen_tone_steps.report,
                             "test lines, and decode them with the floating-point receiver")


if __name__ == "__main__":
    main()
