#!/usr/bin/env python3
# Stress case generator

import argparse
import os
import re
import sys
import tempfile
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import gen_decode  # noqa: E402
from kdmodel import cases, channel, ldpc_fixed, phy, rx, tables, tx  # noqa: E402

FILE_UNITS_PER_LSB = 16
CYCLES_PER_SAMPLE = {1: 32, 2: 16, 4: 8, 8: 4}

# Largest iteration cap at every width
LDPC_CAPS_MAX = 31 | 31 << 8 | 31 << 16 | 31 << 24

# Headroom over the model's decoding edge that the pilot-order cases require of every order
ORDER_MARGIN_DB = 2.0
ORDER_EDGE_DB = 0.5
SWEEP_STEP_DB = 0.5

# Cycles allowed beyond the air of a case: boot, the last decode and the drain wait
BUDGET_EXTRA_CYCLES = 60000


@dataclass
class Burst:
    """One PPDU at a level in dB re 1 LSB squared at gain index 64, gap samples after the last."""
    ppdu: tx.Ppdu
    level_db: float
    gap: int
    mpdus: list = field(default_factory=list)
    cfo_hz: float = 0.0
    reason: str = "good"
    cut_after: int = None
    outcome: str = None
    label: str = ""
    sweep: object = None


@dataclass
class StressCase:
    name: str
    seed: int
    summary: str
    width: int
    bursts: list
    builds: tuple = ("ap", "sta")
    noise_db: float = 12.0
    tone: tuple = None
    taps: tuple = None
    ctrl: int = gen_cases.CTRL_RX_ENABLE | gen_cases.CTRL_LDPC_ENABLE
    ldpc_cfg: int = None
    pilot_order: str = None
    tail: int = 300
    plusargs: str = ""
    sweep: str = None
    sweep_top_db: float = 32.0
    chains: int = 1


def us(width, micro):
    return int(round(width * micro))


def sig_id(width):
    """The own ID, which the 1 MHz SIG does not carry."""
    return 0 if width == 1 else gen_cases.OWN_ID


def ppdu_of(width, mcs, frame, seed, ldpc=False, traveling=False, fmt="short", sgi=False):
    return tx.Ppdu(fmt="1m" if width == 1 else fmt, width=width, mcs=mcs, sgi=sgi,
                   traveling=traveling, id=sig_id(width), psdu=frame, seed=seed, ldpc=ldpc)


def own(width, mcs, length, sequence, level_db, gap, ldpc=False, traveling=False, fmt="short",
        sgi=False, cfo_hz=0.0):
    """A PPDU of one MPDU to the own address."""
    frame = gen_cases.own_frame(length, sequence, 0x20 + sequence % 96)
    ppdu = ppdu_of(width, mcs, frame, (0x13 + 7 * sequence) & 0x7F or 0x5D, ldpc, traveling, fmt,
                   sgi)
    code = "LDPC" if ldpc else "BCC"
    label = (f"{code} MCS {mcs} {length} B" + (" TP" if traveling else "")
             + (" long" if fmt == "long" and width != 1 else "") + (" SGI" if sgi else ""))
    return Burst(ppdu, level_db, gap, [gen_cases.plain(frame)], cfo_hz, label=label)


def empty(width, level_db, gap):
    """An aggregated BCC PPDU with LENGTH 0, whose data field leaves no bit and no symbol."""
    ppdu = tx.Ppdu(fmt="1m" if width == 1 else "short", width=width, mcs=0, id=sig_id(width),
                   psdu=bytes(1), seed=0x2D, extra={"AGGREGATION": 1, "LENGTH": 0})
    return Burst(ppdu, level_db, gap, reason="unsupported", cut_after=0, outcome="E",
                 label="BCC aggregated LENGTH 0")


# Tone interferer cases

TONE_KINDS = ("pilot", "tp", "data", "edge", "dc")
TONE_LEVELS = (9.0, 13.0, 17.0, 20.0)
TONE_WIDTHS = (1, 2, 4, 8)

# Patterns that the data tone keeps clear of, one for each symbol of the longest traveling-pilot
# PPDU of a tone case
DATA_TONE_CLEAR = 8


def tone_index(width, kind, table):
    """Subcarrier of each kind of tone at a width."""
    plan = phy.PLANS[width]
    if kind == "pilot":
        return plan.pilots[-2]
    if kind == "edge":
        return plan.edge
    if kind == "dc":
        return min(k for k in plan.used if k > 0)
    if kind == "tp":
        # A traveling pilot of the first patterns that is no fixed pilot, edge or DC neighbour
        for pattern in table.tp_patterns[phy.TABLE_INDEX[width]]:
            for k in pattern:
                if k not in plan.pilots and 3 < abs(k) < plan.edge - 1:
                    return k
    # A data tone below the lowest fixed pilot that no traveling pilot takes in the first symbols
    early = {k for pattern in table.tp_patterns[phy.TABLE_INDEX[width]][:DATA_TONE_CLEAR]
             for k in pattern}
    k = (min(plan.pilots) - plan.edge) // 2
    while k in plan.pilots or k in early or k not in plan.used:
        k += 1
    return k


def tone_bursts(width):
    """BCC and LDPC PPDUs at 45 to 53 dB with fixed and traveling pilots.

    The 1 MHz PPDUs carry shorter MPDUs and follow closer, so that the test stays short.
    """
    lead = us(width, 500 if width > 1 else 300)
    gap = us(width, 250 if width > 1 else 150)
    size = 1.0 if width > 1 else 0.4
    return [own(width, 1, 50, 1, 49.0, lead, cfo_hz=-3e3),
            own(width, 4, int(120 * size), 2, 45.0, gap, traveling=True, cfo_hz=2e3),
            own(width, 2, int(150 * size), 3, 51.0, gap, ldpc=True),
            own(width, 7, int(200 * size), 4, 53.0, gap, fmt="long", sgi=True, cfo_hz=-1e3),
            own(width, 5, int(200 * size), 5, 47.0, gap, ldpc=True, traveling=True,
                cfo_hz=4e3)]


def tone_cases(table):
    out = []
    seed = 801
    plan_levels = {}
    for kind_index, kind in enumerate(TONE_KINDS):
        for width_index, width in enumerate(TONE_WIDTHS):
            plan_levels[(kind, width)] = [TONE_LEVELS[(width_index + kind_index) % 4]]

    # The fixed pilot also at the strongest level, and at 8 MHz at the level of the first report
    for width in (1, 2, 4):
        plan_levels[("pilot", width)].append(20.0)
    plan_levels[("pilot", 8)].append(15.0)
    for kind in TONE_KINDS:
        for width in TONE_WIDTHS:
            for level in plan_levels[(kind, width)]:
                index = tone_index(width, kind, table)
                name = f"tone_{kind}{level:g}_w{width}"
                out.append(StressCase(
                    name, seed,
                    f"{width} MHz: a tone at {level:g} dB on subcarrier {index:+d} "
                    f"({kind_text(kind)}) over noise of 12 dB over the whole file on two chains, "
                    "each with its own noise and tone phase, then BCC PPDUs at MCS 1, 4 (traveling "
                    f"pilots) and 7 ({'' if width == 1 else 'S1G_LONG, '}short GI) and LDPC PPDUs "
                    "at MCS 2 and 5 (traveling pilots) at 45 to 53 dB, "
                    f"{250 if width > 1 else 150} us apart",
                    width, tone_bursts(width), builds=("ap",) if width == 8 else ("ap", "sta"),
                    noise_db=12.0, tone=(index, level), chains=2,
                    plusargs="+scenario=bring_up +gain_loop"))
                seed += 1

    # One chain, which the access point hears on both chains with the same noise, as in the
    # first report of the fault
    for kind, level, width in (("pilot", 20.0, 2), ("tp", 17.0, 2), ("pilot", 17.0, 4)):
        index = tone_index(width, kind, table)
        out.append(StressCase(
            f"tone_{kind}{level:g}_w{width}_shared", seed,
            f"{width} MHz: a tone at {level:g} dB on subcarrier {index:+d} ({kind_text(kind)}) "
            "over noise of 12 dB over the whole file on one chain, which the access point plays "
            "into both chains, then the PPDUs of the two-chain tone cases",
            width, tone_bursts(width), builds=("ap",), noise_db=12.0, tone=(index, level),
            plusargs="+scenario=bring_up +gain_loop"))
        seed += 1
    return out


def kind_text(kind):
    return {"pilot": "a fixed pilot", "tp": "a traveling pilot of the first patterns",
            "data": "a data tone", "edge": "the edge tone", "dc": "next to DC"}[kind]


# Drain cases

def drain_bursts(width, plan):
    """PPDUs from a plan of (kind, MCS, bytes, gap in us, outcome) with swept levels."""
    bursts = []
    for sequence, (kind, mcs, length, gap_us, outcome) in enumerate(plan, 40):
        gap = us(width, gap_us)
        if kind == "empty":
            bursts.append(empty(width, 50.0, gap))
            continue
        burst = own(width, mcs, length, sequence, 40.0, gap, ldpc=kind != "bcc")
        burst.outcome = outcome
        burst.label += {"edge": ", lowest level that decodes", "fail": ", a level that does not "
                        "decode"}.get(kind, "")
        burst.sweep = kind if kind in ("edge", "fail") else "good"
        bursts.append(burst)
    return bursts


DRAIN_PLANS = {
    2: [("edge", 5, 511, 400, None), ("fail", 5, 511, 160, None), ("edge", 7, 511, 80, None),
        ("fail", 7, 511, 40, None), ("edge", 6, 400, 36, None), ("fail", 6, 300, 16, "O"),
        ("bcc", 2, 60, 160, None), ("empty", 0, 0, 160, None), ("edge", 7, 300, 60, None),
        ("empty", 0, 0, 160, None), ("good", 3, 60, 0, "O"), ("good", 4, 60, 160, None)],
    8: [("edge", 3, 511, 400, None), ("fail", 4, 511, 160, None), ("edge", 9, 511, 160, None),
        ("fail", 9, 511, 80, None), ("edge", 4, 511, 40, None), ("fail", 3, 511, 36, None),
        ("edge", 7, 511, 16, "O"), ("fail", 5, 511, 160, None), ("edge", 6, 511, 36, None),
        ("bcc", 3, 100, 160, None), ("empty", 0, 0, 160, None), ("edge", 5, 511, 60, None),
        ("empty", 0, 0, 160, None), ("good", 2, 200, 0, "O"), ("good", 4, 100, 160, None)],
    1: [("edge", 7, 250, 200, None), ("fail", 7, 250, 160, None), ("edge", 6, 200, 72, None),
        ("fail", 5, 150, 16, "O"), ("bcc", 3, 40, 160, None), ("empty", 0, 0, 160, None),
        ("edge", 7, 150, 120, None), ("good", 4, 40, 160, None)],
}


def drain_cases():
    out = []
    for name, seed, width, builds in (("drain_w2", 901, 2, ("ap", "sta")),
                                      ("drain_w8", 902, 8, ("ap",)),
                                      ("drain_w1", 903, 1, ("sta",))):
        out.append(StressCase(
            name, seed,
            f"{width} MHz, LDPC_CFG caps of 31 at every width: LDPC PPDUs of up to "
            f"{511 if width > 1 else 250} bytes at the lowest level that decodes or a level that "
            "does not, back to back with gaps of 160 us (SIFS) and less, then a BCC PPDU, data "
            f"fields with no bit followed {60 if width > 1 else 120} us"
            + (" and 0 us" if width > 1 else "") + " later by a PPDU, over noise of 20 dB",
            width, drain_bursts(width, DRAIN_PLANS[width]), builds=builds, noise_db=20.0,
            ldpc_cfg=LDPC_CAPS_MAX, tail=us(width, 300), sweep="drain"))
    return out


# Pilot-order cases

ORDERS = ("ascending", "wrapped", "descending")


# Notches at a pilot that the descending and the wrapped order read first in an early symbol
ORDER_NOTCHES = {4: (41, -18), 8: (92, -91)}
ORDER_NOTCH_RADIUS = 0.985


def order_taps(width):
    """Three taps with a zero close to the unit circle at each notch tone."""
    n_fft = phy.PLANS[width].n_fft
    zeros = [ORDER_NOTCH_RADIUS * np.exp(2j * np.pi * k / n_fft) for k in ORDER_NOTCHES[width]]
    return ((0, 1.0 + 0j), (1, -(zeros[0] + zeros[1])), (2, zeros[0] * zeros[1]))


ORDER_PLANS = {4: (("bcc", 3, 300), ("bcc", 5, 300), ("bcc", 7, 300), ("ldpc", 5, 300),
                   ("ldpc", 7, 300)),
               8: (("bcc", 5, 300), ("bcc", 7, 300), ("bcc", 9, 300), ("ldpc", 7, 300),
                   ("ldpc", 9, 300))}


def order_bursts(width):
    bursts = []
    sequence = 60
    for margin in (ORDER_EDGE_DB, ORDER_MARGIN_DB):
        for code, mcs, length in ORDER_PLANS[width]:
            burst = own(width, mcs, length, sequence, 40.0,
                        us(width, 400 if sequence == 60 else 100), ldpc=code == "ldpc",
                        traveling=True, cfo_hz=1.5e3 * (sequence % 3 - 1))
            burst.sweep = margin
            if margin < ORDER_MARGIN_DB:
                burst.outcome = "F"
            bursts.append(burst)
            sequence += 1
    return bursts


def order_cases():
    out = []
    seed = 951
    for width, noise_db in ((4, 20.0), (8, 10.0)):
        for order in ORDERS:
            taps = order_taps(width)
            out.append(StressCase(
                f"tp_order_{order}_w{width}", seed,
                f"{width} MHz, traveling-pilot patterns in {order} order, a three-tap channel "
                f"({taps_text(taps)}) with notches of about 35 dB at subcarriers "
                + " and ".join(f"{k:+d}" for k in ORDER_NOTCHES[width])
                + ", traveling-pilot PPDUs of 300 bytes ("
                + ", ".join(f"{c.upper()} MCS {m}" for c, m, _ in ORDER_PLANS[width])
                + f"), each once {ORDER_EDGE_DB:g} dB and once {ORDER_MARGIN_DB:g} dB over the "
                f"level below which the model fails in some order, over noise of {noise_db:g} dB",
                width, order_bursts(width), builds=("ap",) if width == 8 else ("ap", "sta"),
                noise_db=noise_db, taps=taps, pilot_order=None if order == "ascending" else order,
                tail=us(width, 200), sweep="order", sweep_top_db=45.0 if width == 8 else 32.0))
        seed += 1
    return out


# Taps that leave the pilots below DC 10 to 20 dB under those above it at 8 MHz, so that the
# first pilots read in ascending order set a maximum exponent well below the symbol's
TILT_TAPS = ((0, 1.0 + 0j), (3, 0.9 * np.exp(2.225j)), (8, 0.943 * np.exp(1.425j)),
             (11, 0.548 * np.exp(-2.505j)))
TILT_PLAN = (("bcc", 7, 300, False), ("bcc", 9, 300, False), ("ldpc", 9, 300, False),
             ("bcc", 7, 300, True), ("bcc", 9, 300, True), ("ldpc", 9, 300, True))


# Margin of the tilted-channel cases, as much as the receiver needs over the model's
# floating-point receiver there for BCC MCS 9 with fixed pilots
TILT_MARGIN_DB = 3.0


def tilt_cases():
    """Fixed and traveling pilots over a channel that tilts across the band, near the edge."""
    out = []
    for order in ORDERS:
        bursts = []
        sequence = 80
        for margin in (ORDER_EDGE_DB, TILT_MARGIN_DB):
            for code, mcs, length, traveling in TILT_PLAN:
                burst = own(8, mcs, length, sequence, 40.0, us(8, 400 if sequence == 80 else 100),
                            ldpc=code == "ldpc", traveling=traveling,
                            cfo_hz=1.5e3 * (sequence % 3 - 1))
                burst.sweep = margin
                if margin < TILT_MARGIN_DB:
                    burst.outcome = "F"
                bursts.append(burst)
                sequence += 1
        out.append(StressCase(
            f"tp_tilt_{order}_w8", 961,
            f"8 MHz, traveling-pilot patterns in {order} order, four taps ({taps_text(TILT_TAPS)}) "
            "that leave the pilots below DC 10 to 20 dB under those above it, BCC MCS 7 and 9 and "
            "LDPC MCS 9 PPDUs of 300 bytes with fixed and then traveling pilots, each once "
            f"{ORDER_EDGE_DB:g} dB and once {TILT_MARGIN_DB:g} dB over the level below which the "
            "model fails in some order, over noise of 10 dB",
            8, bursts, builds=("ap",), noise_db=10.0, taps=TILT_TAPS,
            pilot_order=None if order == "ascending" else order, tail=us(8, 200),
            sweep="order", sweep_top_db=45.0))
    return out


def taps_text(taps):
    return ", ".join(f"{abs(g):.3f} at {np.angle(g):+.2f} rad at {d}" for d, g in taps)


def case_list(table=None):
    table = table or tables.load()
    return tone_cases(table) + drain_cases() + order_cases() + tilt_cases()


# Samples

def table_of(case):
    return gen_decode.load_with_order(case.pilot_order)


def place(case, table):
    """Clean unit-power samples of every PPDU after its channel, with its start line."""
    fs = case.width * 1e6
    placed = []
    position = 0
    for burst in case.bursts:
        result = tx.transmit(burst.ppdu, table)
        samples = result.samples
        if burst.cut_after is not None and burst.cut_after < result.n_sym:
            samples = samples[:result.symbol_starts[burst.cut_after]]
        if case.taps is not None:
            samples = channel.multipath(samples, case.taps)
        samples = channel.frequency_offset(samples, burst.cfo_hz, fs)
        start = position + burst.gap
        placed.append((burst, result, start, samples))
        position = start + len(samples)
    return placed, position + case.tail


def background(case, total):
    """Noise and tone of the whole file, in LSB at gain index 64, one column per chain.

    Each chain has its own noise, and the tone reaches each chain at its own phase.
    """
    rng = np.random.default_rng(case.seed)
    columns = []
    for _ in range(case.chains):
        air = np.zeros(total, complex)
        if case.tone is not None:
            index, level_db = case.tone
            air += channel.tone(total, 10 ** (level_db / 10), index, phy.PLANS[case.width].n_fft,
                                rng.uniform(0, 2 * np.pi))
        columns.append(air + channel.noise(rng, total, 10 ** (case.noise_db / 10)))
    return columns[0] if case.chains == 1 else np.stack(columns, axis=1)


def compose(placed, levels, base):
    air = base.copy()
    for (burst, _, start, samples), level_db in zip(placed, levels):
        signal = samples * np.sqrt(10 ** (level_db / 10))
        air[start:start + len(samples)] += signal if air.ndim == 1 else signal[:, None]
    return air


def file_values(air):
    return np.round(FILE_UNITS_PER_LSB * air.real), np.round(FILE_UNITS_PER_LSB * air.imag)


def config_case(case):
    return gen_cases.Case(case.name, case.seed, case.summary, ctrl=case.ctrl, width=case.width,
                          ldpc_cfg=case.ldpc_cfg)


def config_writes(case):
    return gen_cases.config_writes(config_case(case))


# Model decisions

def receiver(case, table, build_name):
    config = rx.RxConfig.from_writes([(a, d) for a, d, _ in config_writes(case)],
                                     max_mcs=rx.BUILD_MAX_MCS[build_name])
    return rx.Receiver(config, table)


def fixed_failures(params, llrs, cap):
    """Failed codewords of the fixed-point decoder at each LLR scale of gen_cases."""
    failures = []
    for scale in gen_cases.LLR_SCALES:
        quantized = np.clip(np.round(gen_cases.DEMAPPER_LLR_FACTOR * scale * llrs),
                            -gen_cases.DEMAPPER_LLR_LIMIT,
                            gen_cases.DEMAPPER_LLR_LIMIT).astype(np.int64)
        _, words = ldpc_fixed.decode_ppdu(params, params.rate, quantized, cap)
        failures.append(sum(not word.parity_ok for word in words))
    return failures


def cap_of(case, width):
    return gen_cases.iteration_cap(config_case(case), width)


def judge(case, burst, result, start, found):
    """The model's result for one PPDU: (decoded, SIG known, fixed-point failures per scale)."""
    matches = [p for p in found if abs(int(p.start) - start) <= 8]
    if len(matches) != 1:
        return False, False, None
    got = matches[0]
    sig_known = got.reason not in ("sig_crc",) and got.fields.get("MCS") == burst.ppdu.mcs
    decoded = got.reason == burst.reason and [m.data for m in got.mpdus] == [
        m.data for m in burst.mpdus]
    failures = None
    if burst.ppdu.ldpc and result.ldpc_params is not None:
        if got.ldpc_llrs is None or len(got.ldpc_llrs) != result.ldpc_params.n_avbits:
            return False, sig_known, None
        failures = fixed_failures(result.ldpc_params, got.ldpc_llrs, cap_of(case, case.width))
    return decoded, sig_known, failures


def window_decode(case, table, placed, index, level_db, base):
    """Decode one PPDU alone at a level, with the file's noise around it."""
    burst, result, start, samples = placed[index]
    first = max(0, start - us(case.width, 200))
    last = min(len(base), start + len(samples) + us(case.width, 100))
    air = base[first:last].copy()
    air[start - first:start - first + len(samples)] += samples * np.sqrt(10 ** (level_db / 10))
    found = receiver(case, table, case.builds[0]).receive(air)
    return judge(case, burst, result, start - first, found)


def clean_decode(judged):
    """Decoded by the model's receiver, where for LDPC the fixed-point decoder decides.

    The floating-point decoder runs sum-product on unclipped LLRs, which a strong tone can
    push out of range, so an LDPC PPDU whose SIG is known counts as decoded when the decoder of
    the specification clears every codeword at each LLR scale.
    """
    decoded, sig_known, failures = judged
    if failures is not None:
        return sig_known and max(failures) == 0
    return decoded


def failed_decode(judged):
    decoded, sig_known, failures = judged
    return sig_known and not decoded and (failures is None or min(failures) > 0)


def sweep_levels(case, tables_by_order):
    """Set the level of every swept PPDU from decodes of it alone at its place in the file.

    A level decodes when the model's receiver delivers the MPDU in every order and, for LDPC,
    the fixed-point decoder clears every codeword at each LLR scale.
    """
    noise = case.noise_db
    placed_by_order = [(table, place(case, table)[0]) for table in tables_by_order]
    base = background(case, place(case, tables_by_order[0])[1])

    def judged_all(index, level):
        return [window_decode(case, table, placed, index, level, base)
                for table, placed in placed_by_order]

    for index, burst in enumerate(case.bursts):
        if burst.sweep is None:
            continue
        if burst.sweep == "good":
            burst.level_db = noise + 22.0
            continue

        # Walk down from a level that decodes to the last one that still does
        level = noise + case.sweep_top_db
        assert all(clean_decode(j) for j in judged_all(index, level)), (case.name, index)
        while level - SWEEP_STEP_DB > noise and all(
                clean_decode(j) for j in judged_all(index, level - SWEEP_STEP_DB)):
            level -= SWEEP_STEP_DB
        edge = level
        burst.label += f", edge {edge - noise:g} dB over the noise"
        if burst.sweep == "edge":
            burst.level_db = edge
        elif burst.sweep == "fail":
            # Go on down until the SIG is known and no LLR scale decodes, then 1.5 dB further
            level = edge - SWEEP_STEP_DB
            while not all(failed_decode(j) for j in judged_all(index, level)):
                level -= SWEEP_STEP_DB
                assert level > noise, (case.name, index)
            # Keep the SIG well above its own threshold
            if level - 1.5 >= noise + 9.0 and all(
                    failed_decode(j) for j in judged_all(index, level - 1.5)):
                level -= 1.5
            burst.level_db = level
        else:
            burst.level_db = edge + burst.sweep


SWEPT = {}


def prepare(case):
    """Fix the swept levels of a case, once for the cases that share its PPDUs and noise."""
    if case.sweep is None:
        return
    key = (case.sweep, case.width, case.seed)
    if key not in SWEPT:
        if case.sweep == "order":
            # One edge over every order, so the three orders carry the same levels
            sweep_levels(case, [gen_decode.load_with_order(None if o == "ascending" else o)
                                for o in ORDERS])
        else:
            sweep_levels(case, [table_of(case)])
        SWEPT[key] = [(b.level_db, b.label) for b in case.bursts]
    for burst, (level, label) in zip(case.bursts, SWEPT[key]):
        burst.level_db, burst.label = level, label


LOOSENESS = "E-FO"


def outcomes(case, table, placed, air):
    """Outcome letters of every PPDU for each build, and the loosest decision over the builds.

    The station build plays chain 0 of a two-chain case.
    """
    letters = {}
    details = []
    for build_name in case.builds:
        samples = air[:, 0] if air.ndim > 1 and build_name == "sta" else air
        found = receiver(case, table, build_name).receive(samples)
        row = []
        for burst, result, start, _ in placed:
            judged = judge(case, burst, result, start, found)
            if burst.outcome is not None:
                row.append((burst.outcome, judged))
            elif clean_decode(judged):
                row.append(("-", judged))
            elif judged[1]:
                row.append(("F", judged))
            else:
                row.append(("O", judged))
        letters[build_name] = "".join(letter for letter, _ in row)
        details.append(row)
    loosest = [max(choices, key=lambda d: LOOSENESS.index(d[0])) for choices in zip(*details)]
    return letters, loosest


def expected_of(case, placed, decisions):
    gcase = config_case(case)
    expected = []
    for (burst, result, start, samples), (letter, judged) in zip(placed, decisions):
        ppdu = burst.ppdu
        sent = tx.sig_values(ppdu, result.length)
        n_sym = burst.cut_after if burst.cut_after is not None else result.n_sym
        record = cases.ExpectedPpdu(
            len(expected), start, burst.reason, "1m" if ppdu.width == 1 else ppdu.fmt,
            ppdu.width if ppdu.width == 1 else phy.CODE_WIDTH[sent["BW"]], sent["MCS"],
            sent["LENGTH"], bool(sent["AGGREGATION"]), bool(sent["SGI"]), sent["ID"],
            bool(sent["UPLINK"]), n_sym, start + len(samples), list(burst.mpdus))
        item = gen_cases.Item(ppdu, burst.reason, list(burst.mpdus), burst.cut_after,
                              ldpc_noisy=letter in "FO")
        record.ldpc = gen_cases.expected_ldpc(gcase, item, result)
        if record.ldpc is not None and ppdu.ldpc:
            failures = judged[2]
            record.ldpc.failed_min = min(failures) if failures and letter == "F" else 0
            if letter == "O":
                record.ldpc.codewords_min = 0
        expected.append(record)
    return expected


def build(case):
    prepare(case)
    table = table_of(case)
    placed, total = place(case, table)
    air = compose(placed, [b.level_db for b in case.bursts], background(case, total))
    i_values, q_values = file_values(air)
    letters, decisions = outcomes(case, table, placed, (i_values + 1j * q_values)
                                  / FILE_UNITS_PER_LSB)
    return i_values, q_values, expected_of(case, placed, decisions), letters, placed


# Files

def describe(case):
    impairments = [f"AWGN of {case.noise_db:g} dB at the antenna over the whole file"]
    if case.tone is not None:
        impairments.append(f"a tone at {case.tone[1]:g} dB on subcarrier {case.tone[0]:+d} over "
                           "the whole file")
    if case.taps is not None:
        impairments.append(f"taps {taps_text(case.taps)} (delay in samples), unit total power")
    impairments.append("each PPDU at its own level")
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_stress.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, "
             + ("1 chain" if case.chains == 1 else f"{case.chains} chains, each with its own "
                "noise" + (" and the tone at its own phase" if case.tone else "")),
             "impairments: " + ", ".join(impairments)]
    if case.pilot_order:
        lines.append(f"traveling-pilot patterns of dv/tables/kd_tables_tp_{case.pilot_order}.txt, "
                     "which the test boots after kd_tables.txt")
    if len(case.builds) == 1:
        lines.append(f"the expected results hold for the {case.builds[0]} build")
    return lines


OUTCOME_NOTES = {
    "-": "received good with every MPDU and a good FCS, as the model decodes it",
    "F": "the model does not decode it, so the test takes good with the MPDU's FCS good or bad",
    "O": "open: it may be missed behind a gap shorter than the specification's four STF periods, "
         "or the model does not decode its SIG",
    "E": "a data field with no bit, unsupported after its SIG",
}


def letters_text(letters):
    """Outcome letters of each build, or of both where they agree."""
    if len(set(letters.values())) == 1:
        return next(iter(letters.values()))
    return ", ".join(f"{build_name} {text}" for build_name, text in letters.items())


def ppdu_notes(case, placed, letters):
    lines = []
    for index, (burst, _, start, _) in enumerate(placed):
        level = burst.level_db - case.noise_db
        letter = "/".join(sorted({text[index] for text in letters.values()}))
        lines.append(f"PPDU {index} ({letter}): {burst.label}, {burst.level_db:.1f} dB "
                     f"({level:.1f} dB over the noise), line {start}, "
                     f"{burst.gap / case.width:g} us after the previous PPDU")
    return lines


def test_lines(case, letters, count):
    cycles = count * CYCLES_PER_SAMPLE[case.width] + BUDGET_EXTRA_CYCLES
    budget = -(-cycles // 10000) * 10000
    plusargs = [case.plusargs] if case.plusargs else []
    if case.pilot_order:
        plusargs.append(f"+pilot_tables=dv/tables/kd_tables_tp_{case.pilot_order}.txt")
    lines = []
    for build_name in case.builds:
        own_args = list(plusargs)
        if set(letters[build_name]) != {"-"}:
            own_args.append(f"+outcome={letters[build_name]}")
        own_args.append(f"+max_cycles={budget}")
        test = case.name if build_name == "ap" else f"sta_{case.name}"
        lines.append(f"{test:<28} {build_name:<3} {case.name:<24} {' '.join(own_args)}")
    return lines


def write_case(case, directory):
    i_values, q_values, expected, letters, placed = build(case)
    header = describe(case) + ppdu_notes(case, placed, letters) + [
        "one line per sample: I Q, in 1/16 ADC LSB at gain index 64" if case.chains == 1 else
        "one line per sample: I Q of each chain, chain 0 first, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64"
        + (" on every chain" if case.chains > 1 else ""),
        f"{len(i_values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, i_values, q_values)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG",
             f"outcome letters of the test line, one per PPDU: {letters_text(letters)}"]
    used = sorted(set("".join(letters.values())))
    notes += [f"{letter}: {OUTCOME_NOTES[letter]}" for letter in used]
    if len(set(letters.values())) > 1:
        notes.append("the ldpc lines allow the failures of the looser outcome of the two builds")
    if case.chains > 1 and "sta" in case.builds:
        notes.append("the station build plays chain 0")
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(i_values), expected, letters


def check_all(selected, directory):
    """Regenerate into a scratch folder, compare the files and the test lines."""
    listed = gen_cases.committed_lines()
    with tempfile.TemporaryDirectory() as scratch:
        for case in selected:
            count, _, letters = write_case(case, scratch)
            gen_cases.assert_regenerated(case.name, scratch, directory)
            for line in test_lines(case, letters, count):
                words = line.split()
                held = listed.get(words[0])
                assert held is not None, f"{words[0]} is not in the test list"
                wanted = " ".join(w for w in words[1:])
                got = re.sub(r"\s*\+make_test_only", "", held)
                assert got == wanted, f"{words[0]}: test list has '{held}', expected '{wanted}'"
            print(f"checked {case.name}: {letters_text(letters)}")


def main():
    parser = argparse.ArgumentParser(description="Write the stress test cases")
    parser.add_argument("names", nargs="*", help="cases to write (default: all)")
    parser.add_argument("--out", default=gen_cases.CASES_DIR)
    parser.add_argument("--check", action="store_true",
                        help="regenerate into a scratch folder and compare the cases and their "
                             "test lines with the committed ones")
    args = parser.parse_args()
    selected = [c for c in case_list() if not args.names or c.name in args.names]
    if args.names and len(selected) != len(args.names):
        parser.error("unknown case name")
    if args.check:
        check_all(selected, args.out)
        return
    os.makedirs(args.out, exist_ok=True)
    for case in selected:
        count, expected, letters = write_case(case, args.out)
        print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs, outcomes "
              f"{letters_text(letters)}")
        for line in test_lines(case, letters, count):
            print("  " + line)


if __name__ == "__main__":
    main()
