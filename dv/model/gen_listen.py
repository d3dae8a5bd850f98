#!/usr/bin/env python3
# Listen case generator

import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
from scipy.signal import resample_poly  # noqa: E402

from kdmodel import cases, channel, phy, rx, tx, vector  # noqa: E402

FILE_UNITS_PER_LSB = 16
REG_DET_CFG = 0x01C
DET_CFG_RESET = 0x00000380


@dataclass
class Burst:
    """One PPDU at an antenna level, placed gap samples after the end of the previous one."""
    ppdu: tx.Ppdu
    level_db: float
    gap: int
    reason: str = "good"
    mpdus: list = field(default_factory=list)
    cut_after: int = None
    cfo_hz: float = 0.0
    rate: tuple = None


@dataclass
class NoiseBurst:
    """Gaussian noise at an antenna level, placed gap samples after the end of the previous item."""
    level_db: float
    length: int
    gap: int


@dataclass
class NoiseStep:
    """A new level of the case's noise from gap samples after the end of the previous item."""
    noise_db: float
    gap: int


@dataclass
class ListenCase:
    name: str
    seed: int
    summary: str
    width: int
    bursts: list
    builds: tuple = ("ap", "sta")
    noise_db: float = 15.0
    tone_db: float = None
    tail: int = 800
    ctrl: int = gen_cases.CTRL_RX_ENABLE
    det_cfg: int = None
    energy_threshold_db: int = None
    enable_us: float = None
    enable_third: bool = False
    restore_line: int = None
    any_fcs: bool = False
    tone_index: int = None
    vector: bool = False
    ldpc_lines: bool = False
    agc_on_line: int = None
    off_line: int = None
    on_line: int = None
    fair: bool = False


def samples_per_us(width):
    return width


def sig_id(width):
    """The own ID, which the 1 MHz SIG does not carry."""
    return 0 if width == 1 else gen_cases.OWN_ID


def own(length, sequence, fill=0x30):
    return gen_cases.own_frame(length, sequence, fill)


def good(width, mcs, length, sequence, level_db, gap, fmt="short", cfo_hz=0.0):
    """A PPDU of one MPDU to the own address that must be received."""
    frame = own(length, sequence, 0x40 + sequence % 64)
    ppdu = tx.Ppdu(fmt="1m" if width == 1 else fmt, width=width, mcs=mcs, id=sig_id(width),
                   psdu=frame, seed=(0x11 + sequence) & 0x7F or 0x5D)
    return Burst(ppdu, level_db, gap, mpdus=[gen_cases.plain(frame)], cfo_hz=cfo_hz)


def empty(width, mcs, length, level_db, gap, fmt="short", seed=0x2D):
    """An aggregated BCC PPDU whose SIG gives LENGTH symbols, each sent, and no MPDU.

    A data field that leaves no bit after the tail is unsupported, and any other ends good.
    """
    n_dbps = phy.mcs_params(width, mcs)[2]
    reason = "good" if length * n_dbps > phy.TAIL_BITS else "unsupported"

    # Pick a PSDU long enough for the transmitter to give at least LENGTH data symbols. The
    # symbols sent carry the start of that unaggregated data field, which leaves the receiver no
    # bit for an MPDU either way.
    psdu = bytes(max(0, (length * n_dbps - phy.SERVICE_BITS - phy.TAIL_BITS) // 8 + 1))
    ppdu = tx.Ppdu(fmt="1m" if width == 1 else fmt, width=width, mcs=mcs, id=sig_id(width),
                   psdu=psdu, seed=seed, extra={"AGGREGATION": 1, "LENGTH": length})
    return Burst(ppdu, level_db, gap, reason=reason, cut_after=length)


def item1_cases():
    out = []

    # LENGTH 0 with aggregation leaves no data symbol and a negative bit count
    for width, builds, seed in ((2, ("ap", "sta"), 401), (4, ("ap", "sta"), 402),
                                (8, ("ap",), 403)):
        us = samples_per_us(width)
        bursts = [empty(width, 0, 0, 55.0, 400 * us),
                  good(width, 0, 40, 1, 55.0, 200 * us),
                  empty(width, 3, 0, 55.0, 200 * us, fmt="long"),
                  good(width, 2, 60, 2, 55.0, 200 * us),
                  empty(width, 1, 0, 55.0, 200 * us),
                  good(width, 1, 50, 3, 55.0, 200 * us, fmt="long")]
        out.append(ListenCase(
            f"empty_data_w{width}", seed,
            f"{width} MHz aggregated BCC PPDUs whose SIG gives LENGTH 0 (S1G_SHORT MCS 0, "
            "S1G_LONG MCS 3, S1G_SHORT MCS 1), each with no data symbol, unsupported and "
            "followed 200 us later by a PPDU that must be received, at 40 dB over noise of 15 dB",
            width, bursts, builds=builds, ctrl=gen_cases.CTRL_RX_ENABLE))

    # One MCS 10 symbol of 6 bits, all of them tail, and the controls that leave bits
    bursts = [empty(1, 10, 1, 58.0, 400),
              good(1, 10, 30, 4, 58.0, 200),
              empty(1, 10, 2, 58.0, 200),
              empty(1, 10, 3, 58.0, 200),
              empty(1, 0, 1, 58.0, 200),
              empty(1, 0, 2, 58.0, 200),
              good(1, 0, 30, 5, 58.0, 200)]
    out.append(ListenCase(
        "empty_data_w1", 404,
        "1 MHz aggregated BCC PPDUs: MCS 10 with LENGTH 1 (6 data bits, all tail), which is "
        "unsupported, a good PPDU, then MCS 10 with LENGTH 2 and 3 and MCS 0 with LENGTH 1 and "
        "2, which end good with no MPDU, then a good PPDU, at 43 dB over noise of 15 dB",
        1, bursts, ctrl=gen_cases.CTRL_RX_ENABLE))
    return out


def tone_bursts(width, count, levels):
    us = samples_per_us(width)
    bursts = []
    for index in range(count):
        gap = 1000 * us if index == 0 else 400 * us
        bursts.append(good(width, index % 4, 40 + 10 * (index % 3), 10 + index,
                           levels[index % len(levels)], gap,
                           cfo_hz=(-1) ** index * 3e3 * (index % 5)))
    return bursts


def item4_cases():
    out = []
    levels = (45.0, 49.0, 53.0, 47.0, 51.0, 46.0, 50.0, 48.0)

    # A tone on a pilot tone from before reset, then PPDUs 400 us apart after 1 ms
    for width, tone, builds, seed in ((2, 12.0, ("ap", "sta"), 411), (4, 12.0, ("ap", "sta"), 412),
                                      (8, 15.0, ("ap",), 413)):
        out.append(ListenCase(
            f"tone_w{width}", seed,
            f"{width} MHz: a tone at {tone:g} dB on pilot tone +{phy.PLANS[width].pilots[-2]} over "
            "noise of 12 dB over the whole file, 1 ms of them alone, then 8 PPDUs at 45 to 53 dB "
            "400 us apart",
            width, tone_bursts(width, 8, levels), builds=builds, noise_db=12.0, tone_db=tone,
            tail=400 * samples_per_us(width)))

    # Each PPDU answered by a response 160 us (SIFS) after its end
    bursts = []
    for pair in range(4):
        lead = 1000 * 8 if pair == 0 else 400 * 8
        bursts.append(good(8, 2 + pair % 3, 60, 20 + 2 * pair, levels[pair], lead))
        bursts.append(good(8, 0, 32, 21 + 2 * pair, levels[pair + 4], 160 * 8))
    out.append(ListenCase(
        "tone_sifs_w8", 414,
        "8 MHz: a tone at 12 dB on pilot tone +75 over noise of 12 dB over the whole file, "
        "1 ms of them alone, then 4 PPDUs 400 us apart, each answered by a response 160 us "
        "after its end",
        8, bursts, builds=("ap",), noise_db=12.0, tone_db=12.0, tail=400 * 8))
    return out


def coded(width, code, mcs, length, sequence, level_db, gap, fmt="short", cfo_hz=0.0):
    """A PPDU of one MPDU to the own address, BCC or LDPC, that must be received."""
    burst = good(width, mcs, length, sequence, level_db, gap, fmt=fmt, cfo_hz=cfo_hz)
    burst.ppdu.ldpc = code == "ldpc"
    return burst


def sig_failure(width, mcs, length, sequence, level_db, gap):
    """A PPDU whose SIG fails its CRC, so the loop listens to the rest of it."""
    burst = good(width, mcs, length, sequence, level_db, gap)
    burst.ppdu.corrupt_crc = True
    burst.reason = "sig_crc"
    burst.mpdus = []
    return burst


def other_width(width, length, sequence, level_db, gap):
    """A 1 MHz PPDU in a wider channel, which the width check ends before its SIG."""
    ppdu = tx.Ppdu(fmt="1m", width=1, mcs=4, psdu=own(length, sequence),
                   seed=(0x11 + sequence) & 0x7F or 0x5D)
    return Burst(ppdu, level_db, gap, reason="unsupported", rate=(width, 1))


# PPDUs of the tone cases, as code and MCS, each build's own at every width
TONE_MIX = {1: (("bcc", 2), ("ldpc", 1), ("bcc", 5), ("ldpc", 4), ("bcc", 3), ("ldpc", 7)),
            2: (("bcc", 0), ("ldpc", 2), ("bcc", 4), ("ldpc", 5), ("bcc", 7), ("ldpc", 3)),
            4: (("bcc", 1), ("ldpc", 0), ("bcc", 5), ("ldpc", 6), ("bcc", 3), ("ldpc", 7)),
            8: (("bcc", 2), ("ldpc", 1), ("bcc", 8), ("ldpc", 4), ("bcc", 6), ("ldpc", 9))}
TONE_LEVELS = (45.0, 49.0, 53.0, 47.0, 51.0, 46.0, 50.0, 48.0)
# A data tone of each width, clear of the pilots
DATA_TONE = {1: 3, 2: -13, 4: 37, 8: -51}
TONE_CTRL = gen_cases.CTRL_RX_ENABLE | gen_cases.CTRL_LDPC_ENABLE


def builds_of(width):
    return ("ap",) if width == 8 else ("ap", "sta")


def mixed(width, first_gap, sequence, count=6, offset=0, gap_us=400, top_mcs=9):
    """PPDUs of both codes at several MCS, gap_us apart, the first first_gap samples in."""
    us = samples_per_us(width)
    bursts = []
    plan = TONE_MIX[width]
    for index in range(count):
        code, mcs = plan[(index + offset) % len(plan)]
        mcs = min(mcs, top_mcs)
        length = 30 if width == 1 else 40 + 20 * (index % 3)
        fmt = "long" if width > 1 and index % 4 == 3 else "short"
        # Keep 256-QAM well above its sensitivity with the tone on a pilot tone
        level = TONE_LEVELS[(index + offset) % len(TONE_LEVELS)]
        bursts.append(coded(width, code, mcs, length, sequence + index,
                            max(level, 51.0) if mcs >= 8 else level,
                            first_gap if index == 0 else gap_us * us, fmt=fmt,
                            cfo_hz=(-1) ** index * 4e3 * (index % 4)))
    return bursts


def tone_case(name, seed, summary, width, bursts, tone_db, noise_db, tone_index=None, **options):
    builds = options.pop("builds", builds_of(width))
    return ListenCase(name, seed, summary, width, bursts, builds=builds,
                      noise_db=noise_db, tone_db=tone_db, tail=400 * samples_per_us(width),
                      ctrl=TONE_CTRL, tone_index=tone_index, vector=True, ldpc_lines=True,
                      fair=True, **options)


def tone_name(case):
    index = tone_of(case)
    kind = "pilot" if index in phy.PLANS[case.width].pilots else "data"
    return f"{kind} tone {index:+d}"


def item4_tone_cases():
    out = []
    levels = {1: (9.0, 3.0), 2: (15.0, 12.0), 4: (12.0, 9.0), 8: (15.0, 12.0)}

    # A tone on a pilot tone and on a data tone, with PPDUs of both codes 400 us apart
    for width, seed in ((1, 441), (2, 442), (4, 443), (8, 444)):
        us = samples_per_us(width)
        tone_db, noise_db = levels[width]
        for kind, tone_index, shift in (("pilot", None, 0), ("data", DATA_TONE[width], 3)):
            out.append(tone_case(
                f"tone_{kind}_w{width}", seed + 10 * shift,
                f"{width} MHz: a tone at {tone_db:g} dB on a {kind} tone over noise of "
                f"{noise_db:g} dB over the whole file, 1 ms of them alone, then 6 BCC and LDPC "
                "PPDUs at 45 to 53 dB 400 us apart",
                width, mixed(width, 1000 * us, 100 + shift * 10, offset=shift),
                tone_db, noise_db, tone_index))

    # The antenna noise steps down while the tone stays, so the loop climbs in listen, then up
    # The tone lies under the noise, so that each fall of 10 dB takes the level far enough under
    # the listen band for the loop to climb by 3 dB, the second with the tone over the noise
    steps = (-3.0, 3.0, -10.0, -10.0, 4.0, 6.0)
    for width, noise_db, tone_db, tone_index, seed in ((1, 18.0, 9.0, None, 451),
                                                       (2, 18.0, 9.0, None, 452),
                                                       (4, 18.0, 9.0, DATA_TONE[4], 453),
                                                       (8, 18.0, 9.0, DATA_TONE[8], 454)):
        us = samples_per_us(width)
        bursts = mixed(width, 1000 * us, 200, count=len(steps) // 2 + 1, offset=2)
        for burst in bursts:
            burst.level_db += noise_db - 12.0
        sequence = [bursts[0]]
        level = noise_db
        for pair, burst in enumerate(bursts[1:]):
            for step in steps[2 * pair:2 * pair + 2]:
                level += step
                sequence.append(NoiseStep(level, 250 * us))
            burst.gap = 400 * us
            sequence.append(burst)
        case = tone_case(f"tone_decay_w{width}", seed, "", width, sequence, tone_db, noise_db,
                         tone_index)
        case.summary = (
            f"{width} MHz: a tone at {tone_db:g} dB on {tone_name(case)} and noise of "
            f"{noise_db:g} dB, 1 ms of them alone and a PPDU, then the noise steps by "
            + ", ".join(f"{step:+g}" for step in steps) + " dB, 250 us apart with a PPDU 400 us "
            f"after every second step, {len(bursts)} BCC and LDPC PPDUs at {33 + noise_db:g} to "
            f"{41 + noise_db:g} dB")
        out.append(case)

    # Signals that end while the loop listens, each followed by 1 ms of the tone and noise alone
    for width, seed in ((1, 461), (2, 462), (4, 463), (8, 464)):
        tone_db, noise_db = 12.0, 9.0
        out.append(tone_case(
            f"tone_end_w{width}", seed,
            f"{width} MHz: a tone at {tone_db:g} dB on data tone {DATA_TONE[width]:+d} over noise "
            f"of {noise_db:g} dB, then " + endings_summary(width),
            width, endings(width, noise_db, 300), tone_db, noise_db, DATA_TONE[width]))

    # The endings with rise margins of 1 and 2 dB, where the tone and noise are chosen so that
    # the detection rule on the antenna signal reports nothing but the STFs. The tone lies up to
    # 25 dB over the noise on a data tone, so the PPDUs stay at 16-QAM and below, whose symbols
    # on that tone are still decided right.
    for margin, width, tone_db, noise_db, burst, other, builds, seed in (
            (1, 2, 15.0, -10.0, False, False, ("ap", "sta"), 471),
            (1, 4, 15.0, 0.0, False, False, ("ap", "sta"), 472),
            (1, 8, 15.0, 0.0, False, False, ("ap",), 473),
            (2, 1, 12.0, 6.0, False, False, ("ap", "sta"), 474),
            (2, 2, 15.0, 5.0, True, False, ("ap", "sta"), 475),
            (2, 4, 15.0, 8.0, True, False, ("sta",), 476),
            (2, 8, 12.0, 9.0, True, False, ("ap",), 477)):
        out.append(tone_case(
            f"tone_margin{margin}_w{width}", seed,
            f"{width} MHz, DET_CFG rise margin {margin} dB: a tone at {tone_db:g} dB on data tone "
            f"{DATA_TONE[width]:+d} over noise of {noise_db:g} dB, then "
            + endings_summary(width, burst=burst, other=other),
            width, endings(width, noise_db, 320 + 10 * margin, burst=burst, other=other,
                           top_mcs=3), tone_db,
            noise_db, DATA_TONE[width], det_cfg=margin << 8 | DET_CFG_RESET & 0xFF,
            builds=builds))

    # Responses 160 us (SIFS) after the end of each PPDU
    for width, tone_db, noise_db, tone_index, seed in ((2, 15.0, 12.0, DATA_TONE[2], 481),
                                                       (4, 12.0, 9.0, None, 482)):
        us = samples_per_us(width)
        plan = mixed(width, 1000 * us, 400, count=4, offset=2)
        bursts = []
        for pair, burst in enumerate(plan):
            bursts += [burst, coded(width, "bcc" if pair % 2 else "ldpc", pair % 2, 32,
                                    410 + pair, TONE_LEVELS[pair + 4], 160 * us)]
        case = tone_case(f"tone_sifs_w{width}", seed, "", width, bursts, tone_db, noise_db,
                         tone_index)
        case.summary = (f"{width} MHz: a tone at {tone_db:g} dB on {tone_name(case)} over noise of "
                        f"{noise_db:g} dB, 1 ms of them alone, then 4 BCC and LDPC PPDUs 400 us "
                        "apart, each answered by a response 160 us after its end")
        out.append(case)

    # The receiver starts with the tone on the air: CTRL.AGC_EN set after a PPDU at the manual
    # gain, CTRL.RX_EN set after the boot, and CTRL.RX_EN cleared and set again
    for width, seed in ((2, 491), (8, 492)):
        us = samples_per_us(width)
        plan = mixed(width, 1000 * us, 420, count=3, offset=4)
        plan[0].level_db = 45.0
        first_end = 1000 * us + len(tx.transmit(plan[0].ppdu).samples)
        plan[1].gap = 1000 * us
        out.append(tone_case(
            f"tone_agc_on_w{width}", seed,
            f"{width} MHz: a tone at 15 dB on a pilot tone over noise of 12 dB, the gain loop off, "
            "a PPDU at 45 dB after 1 ms, CTRL.AGC_EN set 400 us after its end, then 2 BCC and "
            "LDPC PPDUs 600 us after the write and 400 us apart",
            width, plan, 15.0, 12.0, agc_on_line=first_end + 400 * us))
    for width, tone_index, seed in ((1, None, 493), (4, DATA_TONE[4], 494)):
        us = samples_per_us(width)
        on = 500 * us
        out.append(tone_case(
            f"tone_rx_on_w{width}", seed,
            f"{width} MHz: a tone at 12 dB on a {'pilot' if tone_index is None else 'data'} tone "
            "over noise of 9 dB, CTRL.AGC_EN set after the boot and CTRL.RX_EN 500 us after the "
            "first sample, then 3 BCC and LDPC PPDUs from 1 ms after it, 400 us apart",
            width, mixed(width, on + 1000 * us, 430, count=3, offset=1), 12.0, 9.0, tone_index,
            on_line=on))
    for width, seed in ((2, 495), (8, 496)):
        us = samples_per_us(width)
        off = 1000 * us
        on = off + 300 * us
        out.append(tone_case(
            f"tone_rx_again_w{width}", seed,
            f"{width} MHz: a tone at 15 dB on data tone {DATA_TONE[width]:+d} over noise of 12 dB, "
            "the receiver on from the boot with the gain loop, CTRL.RX_EN cleared 1 ms after the "
            "first sample and set again 300 us later, then 3 BCC and LDPC PPDUs from 400 us after "
            "it, 400 us apart",
            width, mixed(width, on + 400 * us, 440, count=3, offset=3), 15.0, 12.0,
            DATA_TONE[width], off_line=off, on_line=on))
    return out


def endings_summary(width, burst=True, other=True):
    """Summary of the endings, which at 1 MHz hold no PPDU of another width.

    A 2 MHz STF is shorter than the window of the 1 MHz detector, so when the width check has
    ended it the detector can find the same STF again, which the detector guide allows.
    """
    signals = ["a PPDU at 50 dB whose SIG fails its CRC"]
    if other and width > 1:
        signals.append("a 1 MHz PPDU in the wider channel at 48 dB")
    if burst:
        signals.append("200 us of noise 30 dB over the noise")
    listed = signals[0] if len(signals) == 1 else ", ".join(signals[:-1]) + " and " + signals[-1]
    return ("1 ms of them alone and a PPDU, then 400 us after each PPDU in turn " + listed
            + (", each" if len(signals) > 1 else ",") + " followed by 1 ms of the tone and noise "
            "alone and a BCC or LDPC PPDU at 45 to 53 dB")


def endings(width, noise_db, sequence, burst=True, other=True, top_mcs=9):
    """Signals that end while the loop listens, each between two PPDUs that must be received."""
    us = samples_per_us(width)
    other = other and width > 1
    plan = mixed(width, 1000 * us, sequence, count=2 + other + burst, offset=1, top_mcs=top_mcs)
    for later in plan[1:]:
        later.gap = 1000 * us
    bursts = plan[:1] + [sig_failure(width, 2, 30, sequence + 5, 50.0, 400 * us), plan[1]]
    if other:
        bursts += [other_width(width, 30, sequence + 6, 48.0, 400 * us), plan[2]]
    if burst:
        bursts += [NoiseBurst(noise_db + 30.0, 200 * us, 400 * us), plan[-1]]
    return bursts


# Time from the first sample to the write of CTRL.RX_EN in the bring-up cases
ENABLE_US = 250


def item6_cases():
    out = []

    # A weak PPDU 200 us after the receiver starts
    out.append(ListenCase(
        "start_weak_w2", 421,
        f"2 MHz MCS 0 PPDU of 200 bytes at 4 dB over noise of 15 dB, 200 us after CTRL.AGC_EN "
        f"and CTRL.RX_EN, which are set {ENABLE_US} us after the first sample",
        2, [good(2, 0, 200, 30, 19.0, (ENABLE_US + 200) * 2)], enable_us=ENABLE_US,
        any_fcs=True))

    # A strong PPDU, then a weak one 50 us after it (80 us at 1 MHz)
    for width, builds, seed in ((1, ("ap", "sta"), 422), (2, ("ap", "sta"), 423),
                                (4, ("ap", "sta"), 424), (8, ("ap",), 425)):
        us = samples_per_us(width)
        pause = 80 if width == 1 else 50
        out.append(ListenCase(
            f"start_strong_w{width}", seed,
            f"{width} MHz: MCS 4 PPDU of 200 bytes at 56 dB over noise of 15 dB 210 us after "
            f"CTRL.RX_EN, then MCS 1 of 300 bytes at 15 dB over the noise {pause} us after its "
            f"end; CTRL.AGC_EN and CTRL.RX_EN are set {ENABLE_US} us after the first sample",
            width, [good(width, 4, 200, 31, 71.0, (ENABLE_US + 210) * us),
                    good(width, 1, 300, 32, 30.0, pause * us)], builds=builds,
            enable_us=ENABLE_US))

    # The receiver enabled a third into a long PPDU, then a PPDU 100 us after its end
    for width, builds, seed in ((2, ("ap", "sta"), 426), (4, ("ap", "sta"), 427),
                                (8, ("ap",), 428)):
        us = samples_per_us(width)
        first = good(width, 0, 511, 33, 67.0, 100 * us)
        first.reason = "undetected"
        out.append(ListenCase(
            f"enable_mid_ppdu_w{width}", seed,
            f"{width} MHz: CTRL.AGC_EN alone, noise of 12 dB, an MCS 0 PPDU of 511 bytes at 55 dB "
            "over it from 100 us, CTRL.RX_EN set a third into it, then MCS 1 of 120 bytes at 43 dB "
            "over the noise 100 us after its end",
            width, [first, good(width, 1, 120, 34, 55.0, 100 * us)], builds=builds, noise_db=12.0,
            enable_third=True))
    return out


def item7_cases():
    out = []

    # The detector at threshold 0 with no rise margin, firing on noise until DET_CFG is written
    # back to its reset value, then a last PPDU 500 us later that must be received
    for width, millis, builds, seed in ((2, 8, ("ap", "sta"), 431), (8, 4, ("ap",), 432)):
        us = samples_per_us(width)
        first = good(width, 0, 60, 40, 45.0, 1000 * us)
        first.reason = "open"
        first_end = 1000 * us + len(tx.transmit(first.ppdu).samples)
        restore = millis * 1000 * us
        last = good(width, 0, 60, 41, 45.0, restore + 500 * us - first_end)
        out.append(ListenCase(
            f"det_noise_w{width}", seed,
            f"{width} MHz, DET_CFG threshold 0 and rise margin 0 dB, noise of 15 dB, an MCS 0 PPDU "
            f"at 45 dB after 1 ms, DET_CFG written back to its reset value {millis} ms after the "
            "first sample, and another MCS 0 PPDU at 45 dB 500 us after that",
            width, [first, last], builds=builds, det_cfg=0, tail=400 * us,
            restore_line=restore))

    # PPDU B starting 0 to 11 STF periods before the last sample of PPDU A, each pair followed
    # 400 us later by a clean PPDU
    for width, builds, seed in ((4, ("ap", "sta"), 434), (8, ("ap",), 435)):
        us = samples_per_us(width)
        period = phy.PLANS[width].n_fft // 4
        bursts = []
        for pair, periods in enumerate(range(12)):
            first = good(width, 0, 30 + 10 * (pair % 5), 50 + 3 * pair, 45.0 + pair % 6,
                         1000 * us if pair == 0 else 400 * us)
            second = good(width, 4, 150, 51 + 3 * pair, 54.0 + pair % 6, -1 - periods * period)
            first.reason = second.reason = "open"
            bursts += [first, second, good(width, 2, 60, 52 + 3 * pair, 50.0, 400 * us)]
        out.append(ListenCase(
            f"overlap_w{width}", seed,
            f"{width} MHz: MCS 0 PPDUs of 30 to 70 bytes at 45 to 50 dB, each overlapped by an "
            "MCS 4 PPDU of 150 bytes at 54 to 59 dB whose STF starts 0 to 11 STF periods before "
            "its last sample, and a clean MCS 2 PPDU 400 us after each pair, over noise of 15 dB",
            width, bursts, builds=builds))
    return out


def case_list():
    return item1_cases() + item4_cases() + item6_cases() + item7_cases() + item4_tone_cases()


def build(case, table):
    """Samples in file units and the expected PPDUs."""
    rng = np.random.default_rng(case.seed)
    fs = case.width * 1e6
    placed = []
    noise_bursts = []
    steps = []
    position = 0
    end = 0
    for burst in case.bursts:
        if isinstance(burst, NoiseStep):
            position += burst.gap
            steps.append((position, burst.noise_db))
            continue
        if isinstance(burst, NoiseBurst):
            start = position + burst.gap
            noise_bursts.append((burst, start))
            position = start + burst.length
            end = max(end, position)
            continue
        result = tx.transmit(burst.ppdu, table)
        samples = result.samples
        if burst.cut_after is not None and burst.cut_after < result.n_sym:
            samples = samples[:result.symbol_starts[burst.cut_after]]
        if burst.rate is not None:
            samples = resample_poly(samples, *burst.rate)
        samples = channel.frequency_offset(samples, burst.cfo_hz, fs)
        start = position + burst.gap
        placed.append((burst, result, start, samples))
        position = start + len(samples)
        end = max(end, position)
    total = end + case.tail
    air = np.zeros(total, complex)
    for burst, _, start, samples in placed:
        air[start:start + len(samples)] += samples * np.sqrt(10 ** (burst.level_db / 10))
    if case.tone_db is not None:
        plan = phy.PLANS[case.width]
        air += channel.tone(total, 10 ** (case.tone_db / 10), tone_of(case), plan.n_fft,
                            rng.uniform(0, 2 * np.pi))
    clean = air.copy()
    if steps:
        profile = noise_profile(case, steps, total)
        air += channel.noise(rng, total, 1.0) * np.sqrt(profile)
    else:
        profile = np.full(total, 10 ** (case.noise_db / 10))
        air += channel.noise(rng, total, 10 ** (case.noise_db / 10))
    for burst, start in noise_bursts:
        air[start:start + burst.length] += channel.noise(rng, burst.length,
                                                         10 ** (burst.level_db / 10))

    expected = []
    for burst, result, start, samples in placed:
        if burst.reason == "undetected":
            continue
        expected.append(expected_record(case, burst, result, start, samples, len(expected),
                                        clean, profile))
    i_values = np.round(FILE_UNITS_PER_LSB * air.real)
    q_values = np.round(FILE_UNITS_PER_LSB * air.imag)
    return i_values, q_values, expected, placed


def tone_of(case):
    """Tone of the case's interferer, a pilot tone unless the case names another."""
    if case.tone_index is not None:
        return case.tone_index
    return phy.PLANS[case.width].pilots[-2]


def noise_profile(case, steps, total):
    """Noise power of every sample line with the case's steps applied."""
    profile = np.full(total, 10 ** (case.noise_db / 10))
    for line, level_db in steps:
        profile[line:] = 10 ** (level_db / 10)
    return profile


def expected_record(case, burst, result, start, samples, index, clean, profile):
    ppdu = burst.ppdu
    sent = tx.sig_values(ppdu, result.length)
    n_sym = burst.cut_after if burst.cut_after is not None else result.n_sym
    reason = "good" if burst.reason == "open" else burst.reason
    fmt = "1m" if ppdu.width == 1 else ppdu.fmt
    width = ppdu.width if ppdu.width == 1 else phy.CODE_WIDTH[sent["BW"]]
    end = start + len(samples)
    if burst.rate is not None:
        # The width check ends it before its SIG, one symbol after LTF1 at the receiver's width
        plan = phy.PLANS[case.width]
        fmt = "1m" if case.width == 1 else "short"
        width = case.width
        n_sym = 0
        end = start + len(tx.stf_samples(plan, plan.stf_symbols)) + len(tx.ltf1_samples(plan)) \
            + plan.n_fft + plan.guard
    record = cases.ExpectedPpdu(
        index, start, reason, fmt, width, sent["MCS"], sent["LENGTH"], bool(sent["AGGREGATION"]),
        bool(sent["SGI"]), sent["ID"], bool(sent["UPLINK"]), n_sym, end, list(burst.mpdus))
    if case.ldpc_lines:
        record.ldpc = expected_ldpc(case, burst, result)
    if case.vector and reason == "good" and burst.reason != "open" and case.width > 1:
        # The PPDU's own signal sets the CFO tolerance, and the tone counts in the power
        alone = np.zeros(len(clean), complex)
        alone[start:end] = samples * np.sqrt(10 ** (burst.level_db / 10))
        expected_vector = vector.expected([clean], [profile[start]], start, case.width,
                                          burst.cfo_hz)
        solo = vector.expected([alone], [profile[start]], start, case.width, burst.cfo_hz)
        expected_vector.cfo_tolerance_hz = solo.cfo_tolerance_hz
        record.vector = expected_vector
    return record


def expected_ldpc(case, burst, result):
    """Codewords of one PPDU that the receiver decodes, none of them failing."""
    config = gen_cases.Case(case.name, case.seed, case.summary, ctrl=case.ctrl, width=case.width)
    cap = gen_cases.iteration_cap(config, case.width)
    if not burst.ppdu.ldpc or burst.reason != "good" or result.ldpc_params is None:
        return cases.ExpectedLdpc(0, 0, 0, 0, cap)
    count = result.ldpc_params.n_cw
    return cases.ExpectedLdpc(count, count, 0, 0, cap)


# Headroom of the fairness check under the case's rise margin, for the 0.3 dB of the power
# measurement and the quarter-decibel steps of the rise check
FAIR_HEADROOM_DB = 0.5
DET_THRESHOLD = 0x80 / 256


def detection_sums(case, air):
    """Correlation magnitude, window power and rise in dB at every line, as doc/det.rst has them."""
    plan = phy.PLANS[case.width]
    lag = plan.n_fft // 4
    window = (19 if case.width == 1 else 9) * lag
    block = 2 * lag if case.width == 1 else lag
    ratio_db = 10 * np.log10(window / (3 * block))
    power = np.abs(air) ** 2
    products = np.concatenate((np.zeros(lag, complex), air[lag:] * np.conj(air[:-lag])))
    correlation = np.convolve(products, np.ones(window))[:len(air)]
    window_power = np.convolve(power, np.ones(window))[:len(air)]
    whole = len(air) // block * block
    blocks = np.add.reduceat(power[:whole], np.arange(0, whole, block))
    early = np.convolve(blocks, np.ones(3))[:len(blocks)]
    lines = np.arange(len(air))
    index = np.minimum(lines // block - 11, len(early) - 1)
    valid = (index >= 2) & (lines >= window + lag)
    early_power = np.where(valid, early[np.maximum(index, 0)], 1.0)
    high = np.maximum(np.abs(correlation.real), np.abs(correlation.imag))
    low = np.minimum(np.abs(correlation.real), np.abs(correlation.imag))
    magnitude = np.maximum(high, 7 / 8 * high + low / 2)
    with np.errstate(divide="ignore"):
        rise = 10 * np.log10(np.maximum(window_power, 1e-12) / early_power) - ratio_db
    return magnitude, window_power, np.where(valid, rise, -np.inf), lag, window


def antenna_reports(case, air, placed):
    """Lines at which the detection rule reports the antenna signal where no STF ends.

    The rule is the detector's own (doc/det.rst): the peak search on the correlation test, the
    rise check less a headroom, and the report of the peak, run on the antenna signal. It is the
    detector with every gain step taken out. After a report at the end of a PPDU's STF it stays
    off until the receiver would listen again and then starts a new search. A case that this
    rule reports elsewhere, on the tone and noise alone or at the onset of a signal, would let
    the receiver report it for a reason other than the gain, and is not written.
    """
    magnitude, window_power, rise, lag, window = detection_sums(case, air)
    margin = (case.det_cfg >> 8 & 0xFF) if case.det_cfg is not None else 3
    passes = magnitude >= DET_THRESHOLD * window_power
    rises = rise >= margin - FAIR_HEADROOM_DB
    # Find each PPDU's STF and the line from which the receiver listens again
    plan = phy.PLANS[case.width]
    listen_after = []
    for burst, result, start, samples in placed:
        own = phy.PLANS[burst.ppdu.width]
        own_stf = len(tx.stf_samples(own, own.stf_symbols))
        if burst.rate is not None:
            own_stf = own_stf * burst.rate[0] // burst.rate[1]
        if burst.reason == "good":
            resume = start + len(samples)
        else:
            resume = start + own_stf + len(tx.ltf1_samples(plan)) + 2 * (plan.n_fft + plan.guard)
        listen_after.append((start, start + own_stf, resume))
    # Run the peak search, skipping each PPDU whose STF it reports
    reports = []
    line = 0
    state = "idle"
    peak = 0
    seen = False
    while line < len(air):
        if state == "idle":
            if passes[line]:
                state, peak, seen = "search", line, rises[line]
        elif state == "after":
            if not passes[line]:
                state = "idle"
        else:
            if passes[line] and magnitude[line] > magnitude[peak]:
                peak = line
            seen = seen or (passes[line] and rises[line])
            if (line - peak >= lag or state == "wait") and (seen or state == "wait"):
                if seen:
                    matched = [resume for start, stf_end, resume in listen_after
                               if start + window - 2 * lag <= peak <= stf_end + lag]
                    if matched:
                        line, state = matched[0], "idle"
                        continue
                    reports.append(peak)
                    state = "after"
                elif not passes[line]:
                    state = "idle"
            elif line - peak >= lag:
                state = "wait"
        line += 1
    return reports


def enable_line(case, placed):
    """Sample line at which the test sets CTRL.RX_EN, or None when the boot sets it."""
    if case.enable_us is not None:
        return int(case.enable_us * samples_per_us(case.width))
    if case.enable_third:
        _, _, start, samples = placed[0]
        return start + len(samples) // 3
    if case.on_line is not None:
        return case.on_line
    return None


def config_writes(case):
    writes = gen_cases.config_writes(gen_cases.Case(case.name, case.seed, case.summary,
                                                    ctrl=case.ctrl, width=case.width,
                                                    energy_threshold_db=case.energy_threshold_db))
    if case.det_cfg is not None:
        threshold = case.det_cfg & 0xFF
        rise = case.det_cfg >> 8 & 0xFF
        writes.insert(-1, (REG_DET_CFG, case.det_cfg,
                           f"DET_CFG threshold {threshold}, rise margin {rise} dB"))
    return writes


def describe(case):
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_listen.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, 1 chain",
             f"impairments: AWGN of {case.noise_db:g} dB at the antenna "
             + ("at first, stepped as the summary says" if stepped(case) else "over the whole file")
             + (f", a tone at {case.tone_db:g} dB on {tone_name(case)} over the whole file"
                if case.tone_db is not None else "")
             + ", each PPDU at its own level"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    return lines


def stepped(case):
    return any(isinstance(burst, NoiseStep) for burst in case.bursts)


def write_case(case, table, directory):
    i_values, q_values, expected, placed = build(case, table)
    if case.fair:
        reports = antenna_reports(case, (i_values + 1j * q_values) / FILE_UNITS_PER_LSB, placed)
        assert not reports, f"{case.name}: the detection rule reports the antenna signal at " \
            f"lines {reports[:5]}, where no STF ends"
    undetected = [f"line {start}" for burst, _, start, _ in placed if burst.reason == "undetected"]
    opened = [str(i) for i, (burst, _, _, _) in enumerate(
        [p for p in placed if p[0].reason != "undetected"]) if burst.reason == "open"]
    header = describe(case) + [
        "one line per sample: I Q, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop on",
        f"{len(i_values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, i_values, q_values)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG"]
    line = enable_line(case, placed)
    if case.off_line is not None:
        pass
    elif line is not None and (case.enable_third or case.on_line is not None):
        notes.append(f"to be played with CTRL.AGC_EN set after the boot and CTRL.RX_EN at sample "
                     f"line {line}")
    elif line is not None:
        notes.append(f"to be played with CTRL.AGC_EN and CTRL.RX_EN set together at sample line "
                     f"{line}")
    if case.agc_on_line is not None:
        notes.append(f"to be played with the gain loop off at first and CTRL.AGC_EN set at sample "
                     f"line {case.agc_on_line}")
    if case.off_line is not None:
        notes.append(f"to be played with CTRL.RX_EN cleared at sample line {case.off_line} and set "
                     f"again at line {case.on_line}")
    if case.restore_line is not None:
        notes.append(f"to be played with DET_CFG written back to 0x{DET_CFG_RESET:08x} at sample "
                     f"line {case.restore_line}")
    if undetected:
        notes.append("a PPDU that starts before CTRL.RX_EN is set is not listed: "
                     + ", ".join(undetected))
    if opened:
        notes.append("the outcome of PPDU " + ", ".join(opened) + " is open, as the summary "
                     "explains, and the test marks it so")
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(i_values), expected, line




def check_case(case, table, directory):
    """Decode a case with the floating-point receiver from the line where the receiver starts.

    The model takes no DET_CFG, so it decodes the det_noise cases at its own threshold. PPDUs of
    open outcome are not checked, and the model may find any number of them.
    """
    base = os.path.join(directory, case.name)
    samples = cases.read_samples(base + ".smp")[:, 0] / FILE_UNITS_PER_LSB
    expected = cases.read_expected(base + ".exp")
    config = rx.RxConfig.from_writes(cases.read_config(base + ".cfg"))
    _, _, _, placed = build(case, table)
    first = enable_line(case, placed) or 0

    # Take out the PPDU that the receiver must not detect, keeping the same noise. The model's
    # carrier-loss floor is the power of up to four symbols before a detection, which would
    # still hold the end of that PPDU, whereas the specification's floor is averaged over the
    # whole listen.
    if case.enable_third:
        silent = ListenCase(**{**case.__dict__, "bursts": list(case.bursts)})
        silent.bursts[0] = Burst(**{**case.bursts[0].__dict__, "level_db": -300.0})
        i_values, q_values, _, _ = build(silent, table)
        samples = (i_values + 1j * q_values) / FILE_UNITS_PER_LSB
    # The expected end of a PPDU of another width comes from the interface specification. The
    # model need not find it, because its detector is not held to a 1 MHz STF in a wider channel.
    kept = [burst for burst in case.bursts
            if isinstance(burst, Burst) and burst.reason != "undetected"]
    opened = [burst.reason == "open" or burst.rate is not None for burst in kept]
    for build_name in case.builds:
        config.max_mcs = rx.BUILD_MAX_MCS[build_name]
        found = rx.Receiver(config, table).receive(samples[first:])
        if case.fair:
            # The model's own detector has a lower threshold than DET_CFG, so it may also find a
            # tone that the screen of write_case has cleared, but never an MPDU there
            starts = [want.start for want in expected]
            extra = [p for p in found if min(abs(int(p.start) + first - s) for s in starts) > 4]
            assert all(not p.mpdus for p in extra), f"{case.name} {build_name}: MPDUs outside"
            if extra:
                print(f"  {case.name} {build_name}: the model also detects at lines "
                      + ", ".join(str(int(p.start) + first) for p in extra))
        elif not any(opened):
            assert len(found) == len(expected), f"{case.name} {build_name}: {len(found)} PPDUs"
        for want, open_outcome in zip(expected, opened):
            where = f"{case.name} {build_name} PPDU {want.index}"
            if open_outcome:
                continue
            matches = [p for p in found if abs(int(p.start) + first - want.start) <= 4]
            assert len(matches) == 1, f"{where}: not found at line {want.start}"
            got = matches[0]
            if want.reason == "sig_crc":
                assert got.reason == "sig_crc", f"{where}: reason {got.reason}"
            elif not want.mpdus:
                # The model ends a data field of no bit after the tail good when it has a symbol
                assert got.reason in ("good", "unsupported") and not got.mpdus, \
                    f"{where}: {got.reason} with {len(got.mpdus)} MPDUs"
            elif case.any_fcs:
                assert got.reason == want.reason, f"{where}: reason {got.reason}"
                assert [len(m.data) for m in got.mpdus] == [len(m.data) for m in want.mpdus], \
                    f"{where}: MPDU lengths"
            else:
                assert got.reason == want.reason, f"{where}: reason {got.reason}"
                assert [m.data for m in got.mpdus] == [m.data for m in want.mpdus], \
                    f"{where}: MPDUs"
            print(f"  {where}: {got.reason}, {len(got.mpdus)} MPDUs as expected")


def report(case, written):
    count, expected, line = written
    print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs "
          f"({', '.join(p.reason for p in expected)})"
          + (f", {'+start_line' if case.enable_us is not None else '+enable_line'}={line}"
             if line is not None else "")
          + (f", DET_CFG restored at line {case.restore_line}" if case.restore_line else ""))
    for record in expected:
        print(f"  PPDU {record.index} lines {record.start} to {record.end}, {record.fmt} "
              f"MCS {record.mcs} LENGTH {record.length}")


def main():
    gen_cases.generator_main("Write the listen test cases", case_list(), write_case,
                             lambda case, table, directory, _: check_case(case, table, directory),
                             report)


if __name__ == "__main__":
    main()
