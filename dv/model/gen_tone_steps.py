#!/usr/bin/env python3
# Tone across gain steps case generator

import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import gen_listen  # noqa: E402
from gen_listen import Burst, NoiseBurst  # noqa: E402

from kdmodel import cases, channel, phy, rx, tx  # noqa: E402

FILE_UNITS_PER_LSB = 16
CYCLES_PER_SAMPLE = {1: 32, 2: 16, 4: 8, 8: 4}
BUDGET_EXTRA_CYCLES = 60000

# Time from the first sample to the CTRL write that starts the receiver and the gain loop
START_US = 250

# Detector figures of doc/det.rst used by the antenna screen
DET_THRESHOLD = 0x80 / 256
RISE_MARGIN_DB = 3.0
SCREEN_HEADROOM_DB = 0.5
EARLY_BLOCKS_AFTER_START = {1: 3, 2: 7, 4: 7, 8: 7}

BURSTS_PER_TRAIN = 16
TOGGLES = 10


@dataclass
class Step:
    """New noise levels of some chains from gap samples after the end of the previous item."""
    levels: dict
    gap: int


@dataclass
class Case:
    name: str
    seed: int
    summary: str
    width: int
    items: list
    noise_db: tuple
    tone_db: tuple
    tone_index: int = None
    tone_on_us: float = None
    off_us: float = None
    on_us: float = None
    builds: tuple = ("ap", "sta")
    ctrl: int = gen_cases.CTRL_RX_ENABLE
    tail_us: int = 400
    ci: bool = False


def per_us(width):
    return width


def start_line(case):
    return START_US * per_us(case.width)


def tone_of(case):
    if case.tone_index is not None:
        return case.tone_index
    return phy.PLANS[case.width].pilots[-2]


def tone_text(case):
    index = tone_of(case)
    kind = "pilot" if index in phy.PLANS[case.width].pilots else "data"
    return f"{kind} tone {index:+d}"


def builds_of(width, split=False):
    return ("ap",) if width == 8 or split else ("ap", "sta")


# PPDUs

def good(width, mcs, length, sequence, level_db, gap):
    return gen_listen.good(width, mcs, min(length, 30) if width == 1 else length, sequence,
                           level_db, gap)


def sig_crc(width, sequence, level_db, gap):
    return gen_listen.sig_failure(width, 2, 30 if width == 1 else 90, sequence, level_db, gap)


def filtered(width, sequence, level_db, gap):
    """A PPDU to a foreign ID, which the ID filter refuses at its SIG."""
    frame = gen_listen.own(100, sequence)
    ppdu = tx.Ppdu(fmt="short", width=width, mcs=1, id=gen_cases.FOREIGN_ID, psdu=frame,
                   seed=(0x21 + sequence) & 0x7F or 0x5D)
    return Burst(ppdu, level_db, gap, reason="filtered")


def stbc(width, sequence, level_db, gap):
    """A PPDU whose SIG asks for STBC over two streams, unsupported and asleep to its computed end."""
    frame = gen_listen.own(30 if width == 1 else 80, sequence)
    ppdu = tx.Ppdu(fmt="1m" if width == 1 else "short", width=width, mcs=2 if width == 1 else 1,
                   id=gen_listen.sig_id(width), psdu=frame, seed=(0x31 + sequence) & 0x7F or 0x5D,
                   extra={"STBC": 1, "NSTS": 1})
    return Burst(ppdu, level_db, gap, reason="unsupported")


def refused(width, kind, sequence, level_db, gap):
    if kind == "sig_crc":
        return sig_crc(width, sequence, level_db, gap)
    if kind == "filtered":
        return filtered(width, sequence, level_db, gap)
    return stbc(width, sequence, level_db, gap)


REFUSED_TEXT = {"sig_crc": "a SIG CRC failure", "filtered": "a foreign ID (filtered)",
                "unsupported": "STBC (unsupported)"}


# Cases

def split_cases():
    """Tone on chain 1 alone, while chain 0 has its own noise and steps on its own."""
    out = []
    # A rise of chain 0's noise passes the rule's correlation test unless the tone is weak
    # enough to be buried by it or strong enough that the total power hardly rises
    for width, tone_over, index, risen, seed in ((1, 15.0, None, 24.0, 601),
                                                 (2, 12.0, None, 24.0, 602),
                                                 (4, 24.0, "data", 18.0, 603),
                                                 (8, 27.0, None, 18.0, 604)):
        us = per_us(width)
        noise = (26.0, 0.0)
        tone = (None, noise[1] + tone_over)
        items = [good(width, 1, 60, 1, 52.0, (START_US + 1000) * us),
                 Step({0: 12.0}, 400 * us),
                 good(width, 2, 60, 2, 50.0, 500 * us),
                 sig_crc(width, 4, 52.0, 400 * us),
                 good(width, 1, 60, 5, 48.0, 600 * us),
                 Step({0: risen}, 300 * us),
                 good(width, 2, 60, 6, 54.0, 1500 * us)]
        out.append(Case(
            f"tstep_split_w{width}", seed,
            f"{width} MHz access point: a tone at {tone[1]:g} dB on chain 1 alone over noise of "
            f"{noise[1]:g} dB, chain 0 with noise of {noise[0]:g} dB and no tone. After 1 ms of "
            "listening and a PPDU, chain 0's noise falls to 12 dB, then a PPDU, a PPDU refused by "
            f"its SIG CRC, a PPDU, a rise of chain 0's noise to {risen:g} dB and a PPDU 1.5 ms "
            "later, PPDUs at 48 to 55 dB",
            width, items, noise, tone, gen_listen.DATA_TONE[width] if index else None,
            builds=builds_of(width, split=True), ci=width == 2))
    return out


def both_cases():
    """Tone on both chains at different levels, noise rises and falls, and refused PPDUs.

    The noise rises while it still lies over the tone, because a rise of non-periodic power
    under a tone more than about 9 dB over the noise passes both checks of the detection rule.
    """
    out = []
    plans = ((1, (24.0, 22.0), (6.0, 3.0), (15.0, 12.0), "data", 611),
             (2, (26.0, 30.0), (6.0, 3.0), (12.0, 20.0), None, 612),
             (4, (24.0, 30.0), (9.0, 6.0), (12.0, 24.0), None, 613),
             (8, (22.0, 28.0), (3.0, 6.0), (12.0, 18.0), "data", 614))
    for width, high, low, tone, index, seed in plans:
        us = per_us(width)
        kinds = ("sig_crc", "sig_crc") if width == 1 else ("unsupported", "filtered")
        items = [good(width, 1, 60, 10, 52.0, (START_US + 1000) * us),
                 Step({0: high[0] + 6.0, 1: high[1] + 6.0}, 300 * us),
                 good(width, 2, 60, 11, 56.0, 1500 * us),
                 Step({0: low[0], 1: low[1]}, 400 * us),
                 good(width, 3, 60, 12, 50.0, 500 * us),
                 refused(width, kinds[0], 13, 56.0, 400 * us),
                 good(width, 1, 60, 14, 49.0, 600 * us),
                 refused(width, kinds[1], 15, 53.0, 400 * us),
                 good(width, 2, 60, 16, 51.0, 600 * us)]
        case = Case(f"tstep_both_w{width}", seed, "", width, items, high, tone,
                    gen_listen.DATA_TONE[width] if index else None, builds=builds_of(width),
                    ctrl=gen_cases.CTRL_RX_ENABLE | gen_cases.CTRL_ID_FILTER, ci=width == 4)
        case.summary = (
            f"{width} MHz: a tone on {tone_text(case)} at {tone[0]:g} dB on chain 0 and "
            f"{tone[1]:g} dB on chain 1, under noise of {high[0]:g} and {high[1]:g} dB. After "
            "1 ms of listening and a PPDU the noise rises by 6 dB, and 1.5 ms later comes a "
            f"PPDU. The noise then falls to {low[0]:g} and {low[1]:g} dB, followed by a PPDU, "
            f"{REFUSED_TEXT[kinds[0]]}, a PPDU, {REFUSED_TEXT[kinds[1]]} and a PPDU, each "
            "refused PPDU followed by 600 us of tone and noise alone, PPDUs at 49 to 56 dB")
        out.append(case)
    return out


def burst_cases():
    """Strong noise bursts that the loop attacks and returns from, and PPDUs refused at the SIG."""
    out = []
    plans = ((1, (12.0, 15.0), (18.0, 21.0), 100, 621), (2, (12.0, 9.0), (15.0, 18.0), 200, 622),
             (4, (9.0, 12.0), (15.0, 15.0), 300, 623), (8, (12.0, 12.0), (15.0, 18.0), 200, 624))
    for width, noise, tone, burst_us, seed in plans:
        us = per_us(width)
        loud = max(noise) + 30.0
        kind = "sig_crc" if width == 1 else "filtered"
        items = [good(width, 2, 60, 20, 55.0, (START_US + 1000) * us),
                 NoiseBurst(loud, burst_us * us, 400 * us),
                 good(width, 1, 60, 21, 53.0, 600 * us),
                 NoiseBurst(loud, (400 - burst_us) * us, 400 * us),
                 good(width, 3, 60, 22, 56.0, 600 * us),
                 sig_crc(width, 23, 58.0, 400 * us),
                 good(width, 1, 60, 24, 54.0, 600 * us),
                 refused(width, kind, 25, 57.0, 400 * us),
                 good(width, 2, 60, 26, 55.0, 600 * us)]
        case = Case(f"tstep_burst_w{width}", seed, "", width, items, noise, tone,
                    builds=builds_of(width),
                    ctrl=gen_cases.CTRL_RX_ENABLE | gen_cases.CTRL_ID_FILTER)
        case.summary = (
            f"{width} MHz: a tone on {tone_text(case)} at {tone[0]:g} dB on chain 0 and "
            f"{tone[1]:g} dB on chain 1, over noise of {noise[0]:g} and {noise[1]:g} dB. After "
            f"1 ms of listening and a PPDU, noise bursts at {loud:g} dB of {burst_us} and "
            f"{400 - burst_us} us, then {REFUSED_TEXT['sig_crc']} and {REFUSED_TEXT[kind]}, each "
            "burst and refused PPDU followed by 600 us of tone and noise alone and a PPDU at 53 "
            "to 56 dB")
        out.append(case)
    return out


def onset_cases():
    """The tone switches on during the start's first windows, at 3 to 30 dB over the noise."""
    out = []
    plans = ((1, 3.0, None, 631), (2, 30.0, None, 632), (2, 15.0, "data", 633),
             (4, 9.0, None, 634), (8, 21.0, "data", 635))
    for width, tone_over, index, seed in plans:
        us = per_us(width)
        noise = (12.0, 6.0) if tone_over < 25.0 else (0.0, -3.0)
        tone = (noise[0] + tone_over, noise[1] + tone_over)
        level = max(tone) + 25.0
        items = [good(width, 1, 60, 30, level, (START_US + 300) * us),
                 good(width, 2, 60, 31, level + 3.0, 400 * us),
                 good(width, 0, 40, 32, level - 2.0, 400 * us)]
        window = phy.PLANS[width].n_fft // 8
        on = START_US + (16 + 5 * window // 2) / us
        suffix = f"_{index}" if index else ""
        case = Case(f"tstep_onset{tone_over:g}{suffix}_w{width}", seed, "", width, items, noise,
                    tone, gen_listen.DATA_TONE[width] if index else None, tone_on_us=on,
                    builds=builds_of(width), tail_us=300, ci=width == 2 and tone_over > 25.0)
        case.summary = (
            f"{width} MHz: noise of {noise[0]:g} and {noise[1]:g} dB, a tone on "
            f"{tone_text(case)} {tone_over:g} dB over it that switches on "
            f"{16 + 5 * window // 2} samples after the start, well before the start's eighth "
            f"window, then PPDUs at {level - 2:g} to {level + 3:g} dB 300 us after the start "
            "and 400 us apart")
        out.append(case)
    return out


def dead_cases():
    """Tone on chain 0 while chain 1 gives zeros, so its early power is 0."""
    out = []
    for width, index, seed in ((2, None, 641), (4, "data", 642), (8, None, 643)):
        us = per_us(width)
        items = [good(width, 1, 60, 40, 52.0, (START_US + 1000) * us),
                 Step({0: 6.0}, 400 * us),
                 good(width, 2, 60, 41, 50.0, 500 * us),
                 sig_crc(width, 42, 52.0, 400 * us),
                 good(width, 3, 60, 43, 48.0, 600 * us),
                 NoiseBurst(36.0, 150 * us, 400 * us),
                 good(width, 1, 60, 44, 54.0, 600 * us)]
        case = Case(f"tstep_dead_w{width}", seed, "", width, items, (24.0, None), (12.0, None),
                    gen_listen.DATA_TONE[width] if index else None, builds=builds_of(width))
        case.summary = (
            f"{width} MHz: a tone at 12 dB on {tone_text(case)} over noise of 24 dB on chain 0, "
            "chain 1 at I = Q = 0. After 1 ms of listening and a PPDU the noise falls to 6 dB, "
            "then a PPDU, a PPDU refused by its SIG CRC, a PPDU, 150 us of noise at 36 dB and a "
            "PPDU, each refused PPDU and burst followed by 600 us of tone and noise alone, PPDUs "
            "at 48 to 54 dB")
        out.append(case)
    return out


def again_cases():
    """The receiver switched off and on again around a fall of the noise under the tone."""
    out = []
    for width, across, seed in ((2, True, 651), (8, False, 652)):
        us = per_us(width)
        fall_us = 1100 if across else 1000
        off_us = 1000 if across else fall_us + 7
        on_us = 1300 + 3 / us
        items = [Step({0: 6.0, 1: 9.0}, fall_us * us),
                 good(width, 1, 60, 50, 52.0, (1700 - fall_us) * us),
                 sig_crc(width, 51, 54.0, 400 * us),
                 good(width, 2, 60, 52, 50.0, 600 * us),
                 good(width, 3, 60, 53, 55.0, 400 * us)]
        case = Case(f"tstep_again_w{width}", seed, "", width, items, (24.0, 28.0), (12.0, 18.0),
                    builds=builds_of(width), off_us=off_us, on_us=on_us)
        when = ("100 us after CTRL.RX_EN is cleared, so that the loop climbs once it is set "
                "again" if across else "7 us before CTRL.RX_EN is cleared, in the loop's climb")
        case.summary = (
            f"{width} MHz: a tone on {tone_text(case)} at 12 dB on chain 0 and 18 dB on chain 1, "
            f"under noise of 24 and 28 dB, the receiver on from the boot. CTRL.RX_EN is cleared "
            f"at {off_us:g} us and set again at {on_us:g} us, and the noise falls to 6 and 9 dB "
            f"{when}. Then a PPDU 400 us after the enable, a PPDU refused by its SIG CRC and two "
            "PPDUs, PPDUs at 50 to 55 dB")
        out.append(case)
    return out


def train_cases():
    """Short noise bursts at random lengths and gaps, so that the loop's attack and return meet
    the detector's blocks at many phases under the tone.

    Seed 4661 draws a train in which one burst of 41 samples is followed by an rx_start. It is
    also played without the tone, where the detection stays.
    """
    out = []
    for width, noise, tone, seed, suffix in (
            (2, (12.0, 9.0), (15.0, 14.0), 661, ""),
            (4, (12.0, 15.0), (15.0, 21.0), 662, ""),
            (8, (12.0, 9.0), (15.0, 12.0), 663, ""),
            (2, (12.0, 9.0), (15.0, 14.0), 4661, "_s4661"),
            (2, (12.0, 9.0), (None, None), 4661, "_notone_s4661")):
        us = per_us(width)
        draw = np.random.default_rng(seed)
        loud = max(noise) + 30.0
        items = [good(width, 2, 60, 60, 55.0, (START_US + 1000) * us)]
        for _ in range(BURSTS_PER_TRAIN):
            length = int(draw.integers(20 * us, 60 * us))
            gap = int(draw.integers(150 * us, 250 * us))
            items.append(NoiseBurst(loud, length, gap))
        items.append(good(width, 1, 60, 61, 53.0, 400 * us))
        name = f"tstep_train{suffix.split('_s')[0]}_w{width}" + ("_s" + suffix.split("_s")[1]
                                                                 if "_s" in suffix else "")
        case = Case(name, seed, "", width, items, noise, tone, builds=builds_of(width))
        heard = ("no tone" if tone[0] is None else
                 f"a tone on {tone_text(case)} at {tone[0]:g} dB on chain 0 and {tone[1]:g} dB "
                 "on chain 1")
        case.summary = (
            f"{width} MHz: {heard}, noise of {noise[0]:g} and {noise[1]:g} dB. After 1 ms of "
            f"listening and a PPDU, {BURSTS_PER_TRAIN} noise bursts at {loud:g} dB of 20 to "
            "60 us, 150 to 250 us apart, then a PPDU 400 us after the last burst, PPDUs at 53 "
            "and 55 dB")
        out.append(case)
    return out


def toggle_cases():
    """Noise that rises far enough for an attack and falls back, at random times, so that the
    loop's attack and its climb of two or three steps meet the detector's blocks at many
    phases under the tone."""
    out = []
    for width, seed in ((2, 671), (4, 672), (8, 673)):
        us = per_us(width)
        draw = np.random.default_rng(seed)
        low, high = (12.0, 9.0), (37.0, 33.0)
        items = [good(width, 2, 60, 70, 55.0, (START_US + 1000) * us)]
        for toggle in range(2 * TOGGLES):
            levels = high if toggle % 2 == 0 else low
            gap = int(draw.integers(150 * us, 300 * us)) if toggle else 200 * us
            items.append(Step({0: levels[0], 1: levels[1]}, gap))
        items.append(good(width, 1, 60, 71, 52.0, 400 * us))
        case = Case(f"tstep_toggle_w{width}", seed, "", width, items, low, (15.0, 12.0),
                    gen_listen.DATA_TONE[width] if width == 4 else None, builds=builds_of(width))
        case.summary = (
            f"{width} MHz: a tone on {tone_text(case)} at 15 and 12 dB on chains 0 and 1 over noise of "
            f"{low[0]:g} and {low[1]:g} dB. After 1 ms of listening and a PPDU the noise rises to "
            f"{high[0]:g} and {high[1]:g} dB and falls back {TOGGLES} times, 150 to 300 us "
            "apart, then a PPDU 400 us after the last fall, PPDUs at 52 and 55 dB")
        out.append(case)
    return out


def case_list():
    return (split_cases() + both_cases() + burst_cases() + onset_cases() + dead_cases()
            + again_cases() + train_cases() + toggle_cases())


# Samples

def build(case, table):
    """File values of each chain, the expected PPDUs and the placed PPDUs."""
    rng = np.random.default_rng(case.seed)
    fs = case.width * 1e6
    chains = len(case.noise_db)
    placed = []
    steps = []
    bursts = []
    position = 0
    for item in case.items:
        if isinstance(item, Step):
            position += item.gap
            steps.append((position, item.levels))
            continue
        if isinstance(item, NoiseBurst):
            start = position + item.gap
            bursts.append((item, start))
            position = start + item.length
            continue
        result = tx.transmit(item.ppdu, table)
        samples = channel.frequency_offset(result.samples, item.cfo_hz, fs)
        start = position + item.gap
        placed.append((item, result, start, samples))
        position = start + len(samples)
    total = position + case.tail_us * per_us(case.width)

    # Lay each chain's tone, noise and bursts under the PPDUs
    air = np.zeros((total, chains), complex)
    tone_from = 0 if case.tone_on_us is None else int(round(case.tone_on_us * per_us(case.width)))
    for chain in range(chains):
        if case.tone_db[chain] is not None:
            wave = channel.tone(total, 10 ** (case.tone_db[chain] / 10), tone_of(case),
                                phy.PLANS[case.width].n_fft, rng.uniform(0, 2 * np.pi))
            wave[:tone_from] = 0
            air[:, chain] += wave
        if case.noise_db[chain] is None:
            continue
        profile = np.full(total, 10 ** (case.noise_db[chain] / 10))
        for line, levels in steps:
            if chain in levels:
                profile[line:] = 10 ** (levels[chain] / 10)
        air[:, chain] += channel.noise(rng, total, 1.0) * np.sqrt(profile)
        for item, start in bursts:
            air[start:start + item.length, chain] += channel.noise(
                rng, item.length, 10 ** (item.level_db / 10))
    live = [chain for chain in range(chains) if case.noise_db[chain] is not None]
    for item, _, start, samples in placed:
        signal = samples * np.sqrt(10 ** (item.level_db / 10))
        air[start:start + len(samples), live] += signal[:, None]

    values = np.round(FILE_UNITS_PER_LSB * air)
    expected = [expected_record(case, item, result, start, samples, index)
                for index, (item, result, start, samples) in enumerate(placed)]
    return values, expected, placed, steps, bursts


def expected_record(case, item, result, start, samples, index):
    holder = gen_listen.ListenCase(case.name, case.seed, case.summary, case.width, [])
    record = gen_listen.expected_record(holder, item, result, start, samples, index, None, None)
    if item.reason == "unsupported":
        record.end = start + gen_cases.spec_end_offset(item.ppdu, result, case.width)
    return record


# Antenna screen

def listen_gaps(case, placed):
    """Line ranges in which the receiver is busy with a PPDU and the detector does not search."""
    plan = phy.PLANS[case.width]
    gaps = []
    for item, result, start, samples in placed:
        if item.reason == "sig_crc":
            stf = len(tx.stf_samples(plan, plan.stf_symbols))
            resume = start + stf + len(tx.ltf1_samples(plan)) + 2 * (plan.n_fft + plan.guard)
        elif item.reason == "unsupported":
            resume = start + gen_cases.spec_end_offset(item.ppdu, result, case.width)
        else:
            resume = start + len(samples)
        gaps.append((start, resume))
    return gaps


def screen(case, air, placed):
    """Lines at which the detection rule, run on the antenna signal of every chain summed,
    passes both the correlation test and the rise check while the receiver listens.

    This is the detector of doc/det.rst with every gain step taken out and the rise margin less
    a headroom. A case that it flags would let the receiver report a tone for a reason other
    than the gain, and is not written.
    """
    plan = phy.PLANS[case.width]
    lag = plan.n_fft // 4
    window = (19 if case.width == 1 else 9) * lag
    block = 2 * lag if case.width == 1 else lag
    ratio_db = 10 * np.log10(window / (3 * block))
    count = len(air)

    # Sum the products and powers over the chains
    power = np.sum(np.abs(air) ** 2, axis=1)
    products = np.zeros(count, complex)
    products[lag:] = np.sum(air[lag:] * np.conj(air[:-lag]), axis=1)
    correlation = np.convolve(products, np.ones(window))[:count]
    window_power = np.convolve(power, np.ones(window))[:count]

    # Take the early power of blocks b - 13 to b - 11
    whole = count // block * block
    blocks = np.add.reduceat(power[:whole], np.arange(0, whole, block))
    early = np.convolve(blocks, np.ones(3))[:len(blocks)]
    lines = np.arange(count)
    index = np.minimum(lines // block - 11, len(early) - 1)

    # Start once the early blocks lie after the start's skipped blocks
    first = start_line(case) + EARLY_BLOCKS_AFTER_START[case.width] * block
    valid = (lines // block - 13 >= -(-first // block)) & (lines >= window + lag)

    # Keep the early blocks after the receiver is on again, because the ring takes no sample
    # while it is off
    if case.off_us is not None:
        off, on = (int(case.off_us * per_us(case.width)), int(case.on_us * per_us(case.width)))
        valid &= (lines < off) | (lines // block - 13 >= -(-on // block))
    early_power = np.where(valid, early[np.maximum(index, 0)], 1.0)

    high = np.maximum(np.abs(correlation.real), np.abs(correlation.imag))
    low = np.minimum(np.abs(correlation.real), np.abs(correlation.imag))
    magnitude = np.maximum(high, 7 / 8 * high + low / 2)
    with np.errstate(divide="ignore"):
        rise = 10 * np.log10(np.maximum(window_power, 1e-12) / early_power) - ratio_db
    passes = valid & (magnitude >= DET_THRESHOLD * window_power) & (
        rise >= RISE_MARGIN_DB - SCREEN_HEADROOM_DB)
    correlated = valid & (magnitude >= DET_THRESHOLD * window_power)
    for start, resume in listen_gaps(case, placed):
        passes[start:resume] = False
        correlated[start:resume] = False
    if not correlated.any():
        return np.flatnonzero(passes), (float("-inf"), None)
    line = int(np.flatnonzero(correlated)[np.argmax(rise[correlated])])
    return np.flatnonzero(passes), (float(rise[line]), line)


# Files

def chain_text(case):
    parts = []
    for chain, (noise, tone) in enumerate(zip(case.noise_db, case.tone_db)):
        text = f"chain {chain}: " + ("I = Q = 0" if noise is None else f"AWGN of {noise:g} dB")
        text += f", a tone at {tone:g} dB on {tone_text(case)}" if tone is not None else ", no tone"
        parts.append(text)
    return "; ".join(parts)


def live_text(case):
    if None in case.noise_db:
        return "the chains that are not at I = Q = 0"
    return "both chains"


def describe(case):
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_tone_steps.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, "
             f"{len(case.noise_db)} chains, each with its own noise and tone phase",
             "impairments at first: " + chain_text(case)
             + (", the tone from the first sample" if case.tone_on_us is None else
                f", the tone from sample line {round(case.tone_on_us * per_us(case.width))}")
             + f", each PPDU at its own level on {live_text(case)}"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    else:
        lines.append("the station build plays chain 0")
    return lines


def event_notes(case, steps, bursts):
    notes = []
    for line, levels in steps:
        notes.append(f"line {line}: noise of " + ", ".join(
            f"chain {chain} to {level:g} dB" for chain, level in sorted(levels.items())))
    for item, start in bursts:
        notes.append(f"lines {start} to {start + item.length}: noise burst at {item.level_db:g} dB "
                     f"on {live_text(case)}")
    return notes


def config_writes(case):
    return gen_cases.config_writes(gen_cases.Case(case.name, case.seed, case.summary,
                                                  ctrl=case.ctrl, width=case.width))


def write_case(case, table, directory):
    values, expected, placed, steps, bursts = build(case, table)
    air = values / FILE_UNITS_PER_LSB
    rises = {}
    for build_name in case.builds:
        heard = air if build_name == "ap" else air[:, :1]
        flagged, worst = screen(case, heard, placed)
        assert not len(flagged), f"{case.name} {build_name}: the antenna rule passes both " \
            f"checks at lines {list(flagged[:5])}"
        rises[build_name] = worst
    header = describe(case) + event_notes(case, steps, bursts) + [
        "one line per sample: I Q of each chain, chain 0 first, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop on",
        f"{len(values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, values.real, values.imag)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG",
             f"to be played with CTRL.AGC_EN and CTRL.RX_EN set together at sample line "
             f"{start_line(case)}" if case.off_us is None else
             f"to be played with CTRL.RX_EN and CTRL.AGC_EN set at the boot, CTRL.RX_EN cleared "
             f"at sample line {int(case.off_us * per_us(case.width))} and set again at line "
             f"{int(case.on_us * per_us(case.width))}",
             "no rx_start is expected outside the PPDUs listed"]
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(values), expected, rises


def test_lines(case, count):
    cycles = count * CYCLES_PER_SAMPLE[case.width] + BUDGET_EXTRA_CYCLES
    budget = -(-cycles // 10000) * 10000
    lines = []
    for build_name in case.builds:
        test = case.name if build_name == "ap" else f"sta_{case.name}"
        if case.off_us is None:
            control = f"+start_line={start_line(case)}"
        else:
            control = (f"+disable_line={int(case.off_us * per_us(case.width))} "
                       f"+enable_line={int(case.on_us * per_us(case.width))}")
        arguments = f"+scenario=bring_up +gain_loop {control} +max_cycles={budget}"
        if not (case.ci and build_name == "ap"):
            arguments += " +make_test_only"
        lines.append(f"{test:<28} {build_name:<3} {case.name:<24} {arguments}")
    return lines


# Model check

def check_case(case, table, directory):
    """Decode the committed case with the floating-point receiver from the start line.

    The model detects at a lower threshold than DET_CFG, so it may find the tone where the
    screen found nothing, which is allowed as long as it delivers no MPDU there.
    """
    base = os.path.join(directory, case.name)
    samples = cases.read_samples(base + ".smp") / FILE_UNITS_PER_LSB
    expected = cases.read_expected(base + ".exp")
    config = rx.RxConfig.from_writes(cases.read_config(base + ".cfg"))
    first = start_line(case)
    for build_name in case.builds:
        config.max_mcs = rx.BUILD_MAX_MCS[build_name]
        heard = samples if build_name == "ap" else samples[:, 0]
        found = rx.Receiver(config, table).receive(heard[first:])
        starts = [want.start for want in expected]
        extra = [p for p in found if min(abs(int(p.start) + first - s) for s in starts) > 4]
        assert all(not p.mpdus for p in extra), f"{case.name} {build_name}: MPDUs outside"
        if extra:
            print(f"  {case.name} {build_name}: the model also detects at lines "
                  + ", ".join(str(int(p.start) + first) for p in extra))
        for want in expected:
            where = f"{case.name} {build_name} PPDU {want.index}"
            matches = [p for p in found if abs(int(p.start) + first - want.start) <= 4]
            assert len(matches) == 1, f"{where}: not found at line {want.start}"
            got = matches[0]
            assert got.reason == want.reason, f"{where}: reason {got.reason}"
            assert [m.data for m in got.mpdus] == [m.data for m in want.mpdus], f"{where}: MPDUs"
            print(f"  {where}: {got.reason}, {len(got.mpdus)} MPDUs as expected")


def check_written(case, table, directory, written):
    """Compare the case's test lines with the committed list, and decode the case."""
    gen_cases.check_test_lines(test_lines(case, written[0]))
    check_case(case, table, directory)


def report(case, written):
    count, expected, rises = written
    print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs "
          f"({', '.join(p.reason for p in expected)}), largest rise under the correlation "
          "test at the antenna " + ", ".join(f"{rise:.2f} dB at line {line} ({build_name})"
                                             for build_name, (rise, line) in rises.items()))
    for line in test_lines(case, count):
        print("  " + line)


def main():
    gen_cases.generator_main("Write the tone cases across gain steps", case_list(), write_case,
                             check_written, report,
                             "test lines, and decode them with the floating-point receiver")


if __name__ == "__main__":
    main()
