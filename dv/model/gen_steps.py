#!/usr/bin/env python3
# Gain step case generator

import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import gen_listen  # noqa: E402
from gen_listen import ListenCase, NoiseStep, good  # noqa: E402

from kdmodel import cases, tx  # noqa: E402

# Sample line of the CTRL write that sets CTRL.RX_EN with CTRL.AGC_EN, in microseconds
ENABLE_US = 100

# Start bound from which an STF is detected as in listen, in samples (gain-loop guide, Start)
SECOND_BOUND = {1: 140, 2: 200, 4: 400, 8: 800}

FALL_PLACEMENTS = 16
FALL_LENGTHS = (40, 56, 72, 48, 64, 80)

# Placements with their own noise on each chain, started right after the boot at every width
PAIR_PLACEMENTS = 24
PAIR_ENABLE_US = 60


def builds_of(width):
    return ("ap",) if width == 8 else ("ap", "sta")


def four_periods(width):
    """Four STF periods of noise in samples: 32 us, 64 us at 1 MHz."""
    return 64 if width == 1 else 32 * width


def fall_case(width, index, fall_us, stf_us, seed, enable_us=ENABLE_US):
    us = width
    enable = enable_us * us
    fall = enable + fall_us * us
    stf = fall + round(stf_us * us)
    length = FALL_LENGTHS[index % len(FALL_LENGTHS)]
    bursts = [NoiseStep(12.0, fall),
              good(width, 2, length, 60 + index, 55.0, stf - fall)]
    return ListenCase(
        "", seed,
        f"{width} MHz: noise of 20 dB from before reset, CTRL.AGC_EN and CTRL.RX_EN set "
        f"{enable_us} us after the first sample, the noise falling to 12 dB {fall_us} us after "
        f"that, and an MCS 2 PPDU of {length} bytes at 55 dB whose STF starts "
        f"{(stf - fall) / us:g} us after the fall",
        width, bursts, builds=builds_of(width), noise_db=20.0, tail=100 * us,
        enable_us=enable_us)


def fall_cases():
    out = []
    for slot, width in enumerate((1, 2, 4, 8)):
        us = width
        for index in range(FALL_PLACEMENTS):
            # Spread the STFs over 30 to 60 us after the fall in whole samples
            offset = 30 * us + index * 30 * us // FALL_PLACEMENTS
            case = fall_case(width, index, 160, offset / us, 600 + 40 * slot + index)
            case.name = f"step_fall_w{width}_p{index:02d}"
            out.append(case)
        if width == 8:
            # Add one STF 1,585 samples after the write
            case = fall_case(width, FALL_PLACEMENTS + 2, 160, 305 / us, 600 + 40 * slot + 18)
            case.name = "step_fall_w8_s1585"
            out.append(case)
        for fall_us, index in ((460, FALL_PLACEMENTS), (1500, FALL_PLACEMENTS + 1)):
            case = fall_case(width, index, fall_us, 45.0, 600 + 40 * slot + index)
            case.name = f"step_fall{fall_us}_w{width}"
            out.append(case)
    return out


def pair_cases():
    """The fall with noise of its own on chain 1, which the station build does not play."""
    out = []
    for width in (1, 2, 4):
        us = width
        for index in range(PAIR_PLACEMENTS):
            offset = 30 * us + index * 30 * us // PAIR_PLACEMENTS
            case = fall_case(width, index, 160, offset / us, 5000 + 100 * width + index,
                             enable_us=PAIR_ENABLE_US)
            case.name = f"step_fall2c_w{width}_p{index:02d}"
            case.second_seed = 9000 + 100 * width + index
            out.append(case)
    return out


def bound_cases():
    """STF at the second bound after a noise fall in the start, then two at four periods."""
    out = []
    for slot, width in enumerate((1, 2, 4, 8)):
        us = width
        enable = ENABLE_US * us
        change = enable + 40 * us
        first = enable + SECOND_BOUND[width]
        gap = four_periods(width)
        bursts = [NoiseStep(12.0, change),
                  good(width, 2, 60, 80, 55.0, first - change),
                  good(width, 1, 60, 81, 44.0, gap),
                  good(width, 3, 60, 82, 58.0, gap)]
        out.append(ListenCase(
            f"step_bound_w{width}", 700 + slot,
            f"{width} MHz: noise of 20 dB from before reset, CTRL.AGC_EN and CTRL.RX_EN set "
            f"{ENABLE_US} us after the first sample, the noise falling to 12 dB 40 us after that, "
            f"an MCS 2 PPDU at 55 dB whose STF starts {SECOND_BOUND[width]} samples after the "
            f"write, then MCS 1 at 44 dB and MCS 3 at 58 dB, each {gap} samples after the end "
            "of the one before",
            width, bursts, builds=builds_of(width), noise_db=20.0, tail=100 * us,
            enable_us=ENABLE_US))
    return out


# STF of each PPDU after the latest rise of the noise, in microseconds, and the first rise. The
# 2 MHz case starts its first STF two blocks after the back-off at line 20,879 (index 77 to 76),
# and the later STFs 0 to 4 blocks after the first back-off of their rise, which came 1,018 to
# 1,033 us after it in a run of the access-point receiver at both widths. The first fall of the 2 MHz case comes later,
# so that the later rises keep the lines at which they were placed.
BACKOFF_FIRST_RISE_US = {2: 1000, 8: 1000}
BACKOFF_STF_US = {2: (9355.5, 1024, 1030, 1038, 1046, 1054),
                  8: (1023, 1027, 1031, 1039, 1047)}
# Noise after each PPDU: the fall, and the rise that follows it
BACKOFF_FALL_US = 40
BACKOFF_FIRST_FALL_US = {2: 1034, 8: 40}
BACKOFF_RISE_US = 300
# Sample lines of each case, fixed so that the noise at a line does not move with the placements
BACKOFF_LINES = {2: 67000, 8: 92000}


def backoff_cases():
    """PPDUs next to a listen back-off step, each after a rise of the noise from 15 to 25 dB.

    A PPDU ends the back-off, because the loop returns from its index and its first window
    steps into the listen band. The noise therefore falls after each PPDU, so that the loop
    climbs, and rises again to bring the next back-off.
    """
    out = []
    for width, seed in ((2, 720), (8, 721)):
        us = width
        bursts = [NoiseStep(25.0, ENABLE_US * us + BACKOFF_FIRST_RISE_US[width] * us)]
        for index, stf_us in enumerate(BACKOFF_STF_US[width]):
            if index:
                fall = BACKOFF_FIRST_FALL_US[width] if index == 1 else BACKOFF_FALL_US
                bursts += [NoiseStep(15.0, fall * us),
                           NoiseStep(25.0, BACKOFF_RISE_US * us)]
            bursts.append(good(width, 1, 300, 90 + index, 55.0, round(stf_us * us)))
        stfs = ", ".join(f"{stf_us:g}" for stf_us in BACKOFF_STF_US[width])
        case = ListenCase(
            f"step_backoff_w{width}", seed,
            f"{width} MHz: noise of 15 dB, CTRL.AGC_EN and CTRL.RX_EN set {ENABLE_US} us after "
            f"the first sample, the noise rising to 25 dB {BACKOFF_FIRST_RISE_US[width]} us after "
            f"that, then MCS 1 PPDUs of 300 bytes at 55 dB whose STFs start {stfs} us after the "
            f"latest rise, the noise falling to 15 dB {BACKOFF_FIRST_FALL_US[width]} us after the "
            f"first PPDU and {BACKOFF_FALL_US} us after each later one, and rising to 25 dB "
            f"{BACKOFF_RISE_US} us after each fall",
            width, bursts, builds=("ap", "sta") if width == 2 else ("ap",), noise_db=15.0,
            tail=0, enable_us=ENABLE_US)
        case.tail = BACKOFF_LINES[width] - last_line(case)
        out.append(case)
    return out


def last_line(case):
    """First sample line after the case's last burst."""
    position = 0
    for burst in case.bursts:
        if isinstance(burst, NoiseStep):
            position += burst.gap
        else:
            position += burst.gap + len(tx.transmit(burst.ppdu).samples)
    return position


def case_list():
    return fall_cases() + pair_cases() + bound_cases() + backoff_cases()


def describe(case):
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_steps.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, "
             + (f"2 chains, the noise of chain 1 from seed {case.second_seed}"
                if second_seed(case) is not None else "1 chain"),
             f"impairments: AWGN of {case.noise_db:g} dB at the antenna at first, stepped as the "
             "summary says, each PPDU at its own level"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    return lines


def second_seed(case):
    return getattr(case, "second_seed", None)


def write_case(case, table, directory):
    i_values, q_values, expected, placed = gen_listen.build(case, table)
    if second_seed(case) is not None:
        other = dataclasses.replace(case, seed=second_seed(case))
        other_i, other_q, _, _ = gen_listen.build(other, table)
        i_values = np.stack((i_values, other_i), axis=1)
        q_values = np.stack((q_values, other_q), axis=1)
    line = gen_listen.enable_line(case, placed)
    header = describe(case) + [
        "one line per sample: I Q, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop on",
        f"{len(i_values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, i_values, q_values)
    cases.write_writes(base + ".cfg", describe(case)[:2], gen_listen.config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG",
             f"to be played with CTRL.AGC_EN and CTRL.RX_EN set together at sample line {line}"]
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(i_values), expected, line


def report(case, written):
    count, expected, line = written
    print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs, +start_line={line}")
    for record in expected:
        print(f"  PPDU {record.index} lines {record.start} to {record.end}, {record.fmt} "
              f"MCS {record.mcs} LENGTH {record.length}")


def main():
    gen_cases.generator_main(
        "Write the gain step test cases", case_list(), write_case,
        lambda case, table, directory, _: gen_listen.check_case(case, table, directory), report)


if __name__ == "__main__":
    main()
