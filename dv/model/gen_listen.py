#!/usr/bin/env python3
# Listen case generator

import argparse
import os
import sys
import tempfile
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
from kdmodel import cases, channel, phy, rx, tables, tx  # noqa: E402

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
    return item1_cases() + item4_cases() + item6_cases() + item7_cases()


def build(case, table):
    """Samples in file units and the expected PPDUs."""
    rng = np.random.default_rng(case.seed)
    fs = case.width * 1e6
    placed = []
    position = 0
    for burst in case.bursts:
        result = tx.transmit(burst.ppdu, table)
        samples = result.samples
        if burst.cut_after is not None and burst.cut_after < result.n_sym:
            samples = samples[:result.symbol_starts[burst.cut_after]]
        samples = channel.frequency_offset(samples, burst.cfo_hz, fs)
        start = position + burst.gap
        placed.append((burst, result, start, samples))
        position = start + len(samples)
    total = max(start + len(samples) for _, _, start, samples in placed) + case.tail
    air = np.zeros(total, complex)
    for burst, _, start, samples in placed:
        air[start:start + len(samples)] += samples * np.sqrt(10 ** (burst.level_db / 10))
    if case.tone_db is not None:
        plan = phy.PLANS[case.width]
        air += channel.tone(total, 10 ** (case.tone_db / 10), plan.pilots[-2], plan.n_fft,
                            rng.uniform(0, 2 * np.pi))
    air += channel.noise(rng, total, 10 ** (case.noise_db / 10))

    expected = []
    for burst, result, start, samples in placed:
        if burst.reason == "undetected":
            continue
        ppdu = burst.ppdu
        sent = tx.sig_values(ppdu, result.length)
        n_sym = burst.cut_after if burst.cut_after is not None else result.n_sym
        reason = "good" if burst.reason == "open" else burst.reason
        expected.append(cases.ExpectedPpdu(
            len(expected), start, reason, "1m" if ppdu.width == 1 else ppdu.fmt,
            ppdu.width if ppdu.width == 1 else phy.CODE_WIDTH[sent["BW"]], sent["MCS"],
            sent["LENGTH"], bool(sent["AGGREGATION"]), bool(sent["SGI"]), sent["ID"],
            bool(sent["UPLINK"]), n_sym, start + len(samples), list(burst.mpdus)))
    i_values = np.round(FILE_UNITS_PER_LSB * air.real)
    q_values = np.round(FILE_UNITS_PER_LSB * air.imag)
    return i_values, q_values, expected, placed


def enable_line(case, placed):
    """Sample line at which the test sets CTRL.RX_EN, or None when the boot sets it."""
    if case.enable_us is not None:
        return int(case.enable_us * samples_per_us(case.width))
    if case.enable_third:
        _, _, start, samples = placed[0]
        return start + len(samples) // 3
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
             f"impairments: AWGN of {case.noise_db:g} dB at the antenna over the whole file"
             + (f", a tone at {case.tone_db:g} dB on pilot tone +{phy.PLANS[case.width].pilots[-2]}"
                " over the whole file" if case.tone_db is not None else "")
             + ", each PPDU at its own level"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    return lines


def write_case(case, table, directory):
    i_values, q_values, expected, placed = build(case, table)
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
    if line is not None and case.enable_third:
        notes.append(f"to be played with CTRL.AGC_EN set after the boot and CTRL.RX_EN at sample "
                     f"line {line}")
    elif line is not None:
        notes.append(f"to be played with CTRL.AGC_EN and CTRL.RX_EN set together at sample line "
                     f"{line}")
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
    opened = [burst.reason == "open" for burst in case.bursts if burst.reason != "undetected"]
    for build_name in case.builds:
        config.max_mcs = rx.BUILD_MAX_MCS[build_name]
        found = rx.Receiver(config, table).receive(samples[first:])
        if not any(opened):
            assert len(found) == len(expected), f"{case.name} {build_name}: {len(found)} PPDUs"
        for want, open_outcome in zip(expected, opened):
            where = f"{case.name} {build_name} PPDU {want.index}"
            if open_outcome:
                continue
            matches = [p for p in found if abs(int(p.start) + first - want.start) <= 4]
            assert len(matches) == 1, f"{where}: not found at line {want.start}"
            got = matches[0]
            if not want.mpdus:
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


def check_all(selected, table, directory):
    """Regenerate cases into a scratch folder, compare them and decode the committed ones."""
    with tempfile.TemporaryDirectory() as scratch:
        for case in selected:
            write_case(case, table, scratch)
            gen_cases.assert_regenerated(case.name, scratch, directory)
            check_case(case, table, directory)
            print(f"checked {case.name}")


def main():
    parser = argparse.ArgumentParser(description="Write the listen test cases")
    parser.add_argument("names", nargs="*", help="cases to write (default: all)")
    parser.add_argument("--out", default=gen_cases.CASES_DIR)
    parser.add_argument("--check", action="store_true",
                        help="regenerate into a scratch folder, compare with the committed cases "
                             "and decode them with the floating-point receiver")
    args = parser.parse_args()
    table = tables.load()
    selected = [c for c in case_list() if not args.names or c.name in args.names]
    if args.names and len(selected) != len(args.names):
        parser.error("unknown case name")
    if args.check:
        check_all(selected, table, args.out)
        return
    os.makedirs(args.out, exist_ok=True)
    for case in selected:
        count, expected, line = write_case(case, table, args.out)
        print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs "
              f"({', '.join(p.reason for p in expected)})"
              + (f", {'+enable_line' if case.enable_third else '+start_line'}={line}"
                 if line is not None else "")
              + (f", DET_CFG restored at line {case.restore_line}" if case.restore_line else ""))
        for record in expected:
            print(f"  PPDU {record.index} lines {record.start} to {record.end}, {record.fmt} "
                  f"MCS {record.mcs} LENGTH {record.length}")


if __name__ == "__main__":
    main()
