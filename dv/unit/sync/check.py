#!/usr/bin/env python3
"""Hold the synchronizer bench's FFT output to NumPy and summarize the CFO errors.

Every complete window is rebuilt from the stream that gen.py wrote: the samples
from the window's expected first index on, derotated by the CFO that the bench
recorded, shifted by the window's exponent and transformed by NumPy. The tones
that left kd_fft must match it within TONE_SQNR_DB.
"""

import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

CHAINS = 2
INDEX_MOD = 1 << 24
TONE_SQNR_DB = 40.0
RATES = {0: 2e6, 1: 4e6, 2: 8e6, 4: 1e6}


def read_cases(build):
    """Base, width and stream of every case."""
    cases = {}
    for line in open(build / "cases.txt"):
        fields = line.split()
        if fields and fields[0] == "case":
            data = np.loadtxt(build / fields[7], dtype=int, ndmin=2)
            stream = data[:, 0::2] + 1j * data[:, 1::2]
            cases[fields[1]] = {"bw": int(fields[2]), "base": int(fields[3]), "stream": stream}
    return cases


def read_cfo(build):
    cfo = {}
    for line in open(build / "sync_cfo.txt"):
        name, ppdu, reported, true, bound = line.split()
        cfo[(name, int(ppdu))] = (int(reported), int(true), int(bound))
    return cfo


def expected_tones(case, first, stf_end, cfo, exponent, points):
    index = (first + np.arange(points)) % INDEX_MOD
    position = (index - case["base"]) % INDEX_MOD
    distance = (index - stf_end) % INDEX_MOD
    phase = (-(cfo * distance)) % INDEX_MOD
    rotated = case["stream"][position, :] * np.exp(2j * np.pi * phase / INDEX_MOD)[:, None]
    shifted = np.floor(rotated.real / 2 ** exponent) + 1j * np.floor(rotated.imag / 2 ** exponent)
    size_log2 = points.bit_length() - 1
    return np.fft.fft(shifted, axis=0) / 2 ** ((size_log2 + 1) // 2)


def main():
    build = Path(sys.argv[1])
    cases = read_cases(build)
    cfo = read_cfo(build)
    stf_ends = {}
    for line in open(build / "cases.txt"):
        fields = line.split()
        if fields and fields[0] == "case":
            name, ppdu = fields[1], 0
        elif fields and fields[0] == "ppdu":
            stf_ends[(name, ppdu)] = int(fields[2])
            ppdu += 1

    tones = defaultdict(list)
    for line in open(build / "sync_tones.txt"):
        fields = line.split()
        key = (fields[0], int(fields[1]), int(fields[2]), int(fields[3]))
        tones[key].append([int(value) for value in fields[4:]])

    failures = 0
    checked = 0
    worst = defaultdict(lambda: 1e9)
    for line in open(build / "sync_windows.txt"):
        name, ppdu, sym, index, first, exponent, points, _ = line.split()
        ppdu, sym, index, first = int(ppdu), int(sym), int(index), int(first)
        exponent, points = int(exponent), int(points)
        rows = tones[(name, ppdu, sym, index)]
        if len(rows) != points:
            print(f"check: FAIL {name} PPDU {ppdu} symbol {sym}/{index}: {len(rows)} tones")
            failures += 1
            continue
        rows = np.array(rows)
        if np.any(rows[:, 1] != exponent):
            print(f"check: FAIL {name} PPDU {ppdu} symbol {sym}/{index}: exponent not echoed")
            failures += 1
        if sorted(rows[:, 0]) != list(range(points)):
            print(f"check: FAIL {name} PPDU {ppdu} symbol {sym}/{index}: bins not a permutation")
            failures += 1
            continue
        reference = expected_tones(cases[name], first, stf_ends[(name, ppdu)], cfo[(name, ppdu)][0],
                                   exponent, points)
        measured = np.zeros((points, CHAINS), dtype=complex)
        measured[rows[:, 0], :] = rows[:, 2::2] + 1j * rows[:, 3::2]
        noise = np.sum(np.abs(measured - reference) ** 2)
        sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(noise, 1e-12))
        worst[name] = min(worst[name], sqnr)
        checked += 1
        if sqnr < TONE_SQNR_DB:
            print(f"check: FAIL {name} PPDU {ppdu} symbol {sym}/{index}: SQNR {sqnr:.1f} dB")
            failures += 1
    for name in sorted(worst):
        print(f"check: {name}: lowest tone SQNR {worst[name]:.1f} dB (limit {TONE_SQNR_DB} dB)")

    # CFO errors in Hz
    for (name, ppdu), (reported, true, bound) in sorted(cfo.items()):
        rate = RATES[cases[name]["bw"]]
        error_hz = (reported - true) / INDEX_MOD * rate
        bound_hz = bound / INDEX_MOD * rate
        status = "ok" if abs(reported - true) <= bound else "FAIL"
        if status == "FAIL":
            failures += 1
        print(f"check: {name} PPDU {ppdu}: CFO error {error_hz:+.0f} Hz, bound {bound_hz:.0f} Hz "
              f"{status}")

    print(f"check: {checked} windows against NumPy, {failures} failures")
    if checked == 0 or failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
