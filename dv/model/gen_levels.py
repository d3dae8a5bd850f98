#!/usr/bin/env python3
# Antenna level case generator

import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
from kdmodel import cases, channel, phy, quality, rx, tx, vector  # noqa: E402

FILE_UNITS_PER_LSB = 16
QUALITY_RANGE_DB = (10.0, 45.0)


@dataclass
class Burst:
    """One PPDU at a level over the case's noise, through its own channel."""
    snr_db: float
    cfo_hz: float = 0.0
    ppm: float = 0.0
    second_tap_db: float = None
    tap_phase: float = 1.0
    mcs: int = 0
    length: int = 32
    traveling: bool = False
    gap: int = 800


@dataclass
class LevelCase:
    name: str
    seed: int
    summary: str
    width: int
    bursts: list
    builds: tuple = ("ap", "sta")
    chain_offsets_db: tuple = (0.0,)
    noise_db: float = 20.0
    tail: int = 800
    energy_threshold_db: int = None
    quality: bool = False
    vector: bool = True


LADDER_DB = (8.0, 16.0, 30.0, 45.0, 60.0, 75.0)
LADDER_CFO_HZ = (5e3, -15e3, 25e3, -35e3, 45e3, -45e3)


def ladder(width, seed, name):
    """PPDUs from the sensitivity floor to heavy clipping over noise 20 dB at the antenna."""
    return LevelCase(
        name, seed,
        f"{width} MHz MCS 0 PPDUs of 32 bytes at 8, 16, 30, 45, 60 and 75 dB over noise of 20 dB "
        "at the antenna, chain 1 6 dB below chain 0, for the gain loop from the sensitivity floor "
        "to clipping",
        width, [Burst(snr, cfo) for snr, cfo in zip(LADDER_DB, LADDER_CFO_HZ)],
        builds=("ap", "sta") if width < 8 else ("ap",), chain_offsets_db=(0.0, -6.0))


def impaired(width, seed, name):
    """Clean and impaired PPDUs at three levels for the receive-vector values."""
    long_psdu = {2: 100, 4: 150, 8: 250}[width]
    bursts = [Burst(40.0, 10e3, length=40),
              Burst(15.0, -45e3, 25.0, -10.0, 2.1, length=40),
              Burst(30.0, 30e3, 25.0, -6.0, 4.0, length=long_psdu, traveling=width == 2),
              Burst(22.0, -20e3, length=40, mcs=3)]
    return LevelCase(
        name, seed,
        f"{width} MHz PPDUs over noise of 14 dB at the antenna: 40 bytes at 40 dB SNR and "
        "+10 kHz; 40 bytes at 15 dB SNR, -45 kHz, 25 ppm and a second tap at -10 dB; "
        f"{long_psdu} bytes at 30 dB SNR, +30 kHz, 25 ppm and a tap at -6 dB"
        + (" with traveling pilots" if width == 2 else "") + "; 40 bytes at MCS 3, 22 dB SNR "
        "and -20 kHz",
        width, bursts, builds=("ap", "sta") if width < 8 else ("ap",), noise_db=14.0, quality=True)


# Lines from the first sample to the first STF, and the noise of the start cases. The tests play
# them at other levels with +play_levels, so the case carries no RSSI, and energy detect is kept
# idle because no one threshold lies 8 dB over every level of the noise.
START_LINES = {2: 1000, 4: 2000, 8: 4000}
START_NOISE_DB = 60.0


def start(width, seed, name):
    """One PPDU at 10 dB SNR whose STF starts a fixed time after the gain loop starts."""
    return LevelCase(
        name, seed,
        f"{width} MHz MCS 0 PPDU of 32 bytes at 10 dB SNR whose STF starts {START_LINES[width]} "
        f"samples after the first, over noise of {START_NOISE_DB:g} dB at the antenna",
        width, [Burst(10.0, 8e3, gap=START_LINES[width])],
        builds=("ap", "sta") if width < 8 else ("ap",), noise_db=START_NOISE_DB, vector=False,
        energy_threshold_db=127)


def case_list():
    return [ladder(2, 301, "levels_w2"), ladder(4, 302, "levels_w4"), ladder(8, 303, "levels_w8"),
            impaired(2, 311, "vector_w2"), impaired(4, 312, "vector_w4"),
            impaired(8, 313, "vector_w8"), start(2, 321, "start_w2"), start(4, 322, "start_w4"),
            start(8, 323, "start_w8")]


def link_of(burst, chains, offsets):
    """SNR after maximal-ratio combining of the chains, and the burst's channel."""
    combined = sum(10 ** ((burst.snr_db + offsets[c]) / 10) for c in range(chains))
    return quality.Link(10 * np.log10(combined), burst.second_tap_db, 1, burst.tap_phase, burst.ppm)


def build(case, table, chains=None):
    """Samples in file units, the noise-free signal of each chain and the expected PPDUs."""
    chains = chains or len(case.chain_offsets_db)
    rng = np.random.default_rng(case.seed)
    fs = case.width * 1e6
    noise_power = 10 ** (case.noise_db / 10)
    pieces = [[] for _ in range(chains)]
    expected = []
    position = 0
    for index, burst in enumerate(case.bursts):
        frame = gen_cases.own_frame(burst.length, 80 + index, 0x20 + index)
        ppdu = tx.Ppdu(width=case.width, mcs=burst.mcs, traveling=burst.traveling,
                       id=gen_cases.OWN_ID, psdu=frame, seed=0x51 + index)
        result = tx.transmit(ppdu, table)
        path = result.samples
        if burst.second_tap_db is not None:
            path = channel.two_tap(path, burst.second_tap_db, 1, burst.tap_phase)
        path = channel.sample_offset(path, burst.ppm)
        path = channel.frequency_offset(path, burst.cfo_hz, fs)
        start = position + burst.gap
        for chain in range(chains):
            level_db = case.noise_db + burst.snr_db + case.chain_offsets_db[chain]
            pieces[chain] += [np.zeros(burst.gap, complex), path * np.sqrt(10 ** (level_db / 10))]
        position = start + len(path)
        record = gen_cases.expected_ppdu(index, gen_cases.Item(ppdu, mpdus=[gen_cases.plain(frame)]),
                                         result, start, position)
        record.end = start + int(round(len(result.samples) * (1 + burst.ppm * 1e-6)))
        link = link_of(burst, chains, case.chain_offsets_db)
        if case.quality and QUALITY_RANGE_DB[0] <= link.snr_db <= QUALITY_RANGE_DB[1]:
            record.quality = quality.interface_expected(case.width, link, result.n_sym, False,
                                                        burst.traveling, False, table)
        record.burst = burst
        expected.append(record)
    clean = [np.concatenate(p + [np.zeros(case.tail, complex)]) for p in pieces]
    noisy = [c + channel.noise(rng, len(c), noise_power) for c in clean]
    for record in expected:
        if case.vector:
            record.vector = vector.expected(clean, [noise_power] * chains, record.start,
                                            case.width, record.burst.cfo_hz)
        del record.burst
    i_values = np.stack([np.round(FILE_UNITS_PER_LSB * x.real) for x in noisy], axis=1)
    q_values = np.stack([np.round(FILE_UNITS_PER_LSB * x.imag) for x in noisy], axis=1)
    if chains == 1:
        i_values, q_values = i_values[:, 0], q_values[:, 0]
    return i_values, q_values, expected


def describe(case):
    offsets = ", ".join(f"chain {c} {o:+g} dB" for c, o in enumerate(case.chain_offsets_db))
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_levels.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, "
             f"{len(case.chain_offsets_db)} chain" + ("s" if len(case.chain_offsets_db) > 1 else ""),
             f"impairments: AWGN of {case.noise_db:g} dB at the antenna on every chain over the "
             f"whole file, PPDU levels {offsets}, each PPDU's channel as the summary says"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    return lines


def config_case(case):
    return gen_cases.Case(case.name, case.seed, case.summary, width=case.width,
                          energy_threshold_db=case.energy_threshold_db)


def write_case(case, table, directory):
    i_values, q_values, expected = build(case, table)
    header = describe(case) + [
        "one line per sample: I Q of each chain, chain 0 first, in 1/16 ADC LSB at gain index 64"
        if np.ndim(i_values) > 1 else
        "one line per sample: I Q, in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop on",
        f"{len(i_values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, i_values, q_values)
    cases.write_writes(base + ".cfg", describe(case)[:2], gen_cases.config_writes(config_case(case)))
    cases.write_expected(base + ".exp", describe(case)[:2] + [
        "start and end count sample lines from 0, comment lines excluded",
        "end is the first sample line after the PPDU as computed from its SIG",
        "vector gives rxv_rssi in dB and rxv_cfo in Hz, each with its tolerance"], expected)
    return len(i_values), expected


def check_case(case, table, directory):
    """Decode a case with the floating-point receiver and hold it to its expected results."""
    base = os.path.join(directory, case.name)
    samples = cases.read_samples(base + ".smp") / FILE_UNITS_PER_LSB
    expected = cases.read_expected(base + ".exp")
    config = rx.RxConfig.from_writes(cases.read_config(base + ".cfg"))
    for build_name in case.builds:
        chains = samples if build_name == "ap" else samples[:, :1]
        config.max_mcs = rx.BUILD_MAX_MCS[build_name]
        found = rx.Receiver(config, table).receive(chains)
        assert len(found) == len(expected), f"{case.name} {build_name}: {len(found)} PPDUs"
        for want, got in zip(expected, found):
            where = f"{case.name} {build_name} PPDU {want.index}"
            assert abs(int(got.start) - want.start) <= 4, f"{where}: start {got.start}"
            assert got.reason == want.reason, f"{where}: reason {got.reason}"
            assert [m.data for m in got.mpdus] == [m.data for m in want.mpdus], f"{where}: MPDUs"
            line = f"  {where}: decoded"
            if want.vector is not None:
                error = got.cfo_hz - want.vector.cfo_hz
                assert abs(error) <= want.vector.cfo_tolerance_hz, f"{where}: model CFO off by {error:.0f} Hz"
                line = (f"  {where}: model CFO {got.cfo_hz:+.0f} Hz against {want.vector.cfo_hz:+.0f} "
                        f"+/- {want.vector.cfo_tolerance_hz:.0f}")
            if want.quality is not None and build_name == "ap":
                error = got.snr_db - want.quality.snr_db
                assert abs(error) <= want.quality.snr_tolerance_db, f"{where}: model SNR off by {error:.2f} dB"
                line += (f", SNR {got.snr_db:.2f} dB against {want.quality.snr_db:.2f} "
                         f"+/- {want.quality.snr_tolerance_db:.2f}")
            print(line)


def check_all(selected, table, directory):
    """Regenerate cases into a scratch folder, compare them and decode the committed ones."""
    gen_cases.check_cases(selected, table, directory, write_case,
                          lambda case, table, directory, _: check_case(case, table, directory))


def report(case, written):
    count, expected = written
    print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs")
    for record in expected:
        vector_line = record.vector.record() if record.vector else "no vector line"
        quality_line = record.quality.record() if record.quality else "no quality line"
        print(f"  PPDU {record.index} at line {record.start}: {vector_line}, {quality_line}")


def main():
    gen_cases.generator_main("Write the antenna level test cases", case_list(), write_case,
                             lambda case, table, directory, _: check_case(case, table, directory),
                             report)


if __name__ == "__main__":
    main()
