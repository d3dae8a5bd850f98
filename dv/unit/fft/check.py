#!/usr/bin/env python3
"""Hold the FFT bench's tones to NumPy: SQNR per size and case, saturation.

The reference is DFT(x >> exponent) / 2^ceil(size/2) in floating point, so the
rounding to 16 bits counts as noise. Windows written by gen.py are read back
from the build directory together with the tones of the access-point FFT
(fft_tones.txt, two chains, up to 256 points) and of the station FFT
(fft_tones_sta.txt, one chain, up to 128 points).
"""

import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

CONFIGS = (("access point", "fft_tones.txt", 2, 8), ("station", "fft_tones_sta.txt", 1, 7))
SQNR_TARGET_DB = 60.0
TONE_MAX = (1 << 15) - 1
TONE_MIN = -(1 << 15)
CUT_TOLERANCE = 2


def read_windows(build):
    """Samples of every window, from the bench's input file."""
    windows = []
    with open(build / "fft_windows.txt") as handle:
        while True:
            header = [int(value) for value in handle.readline().split()]
            if not header or header[0] == 0:
                break
            size_log2, exponent = header[0], header[1]
            rows = [[int(value) for value in handle.readline().split()] for _ in range(1 << size_log2)]
            data = np.array(rows)
            samples = data[:, 0::2] + 1j * data[:, 1::2]
            windows.append((size_log2, exponent, samples))
    return windows


def read_status(build):
    status = {}
    for line in open(build / "windows.txt"):
        index, case, _, _, state = line.split()
        status[int(index)] = (case, state)
    return status


def read_tones(path):
    tones = defaultdict(list)
    for line in open(path):
        fields = [int(value) for value in line.split()]
        tones[fields[0]].append(fields)
    return tones


def reference(samples, size_log2, exponent):
    shifted = np.floor(samples.real / 2 ** exponent) + 1j * np.floor(samples.imag / 2 ** exponent)
    return np.fft.fft(shifted, axis=0) / 2 ** ((size_log2 + 1) // 2)


def check_config(windows, status, tones, chains, size_max):
    """SQNR groups and failures of one configuration."""
    signal = defaultdict(float)
    noise = defaultdict(float)
    failures = []
    for index, (size_log2, exponent, samples) in enumerate(windows):
        case, state = status[index]
        if size_log2 > size_max or state == "aborted":
            continue
        samples = samples[:, :chains]
        expected = reference(samples, size_log2, exponent)
        rounded = np.clip(np.round(expected.real), TONE_MIN, TONE_MAX) + \
            1j * np.clip(np.round(expected.imag), TONE_MIN, TONE_MAX)
        rows = np.array(tones.get(index, []), dtype=np.int64).reshape(-1, 4 + 2 * chains)
        bins = rows[:, 2]
        measured = rows[:, 4::2] + 1j * rows[:, 5::2]
        if state == "cut":
            error = np.abs(measured - rounded[bins]).max(initial=0)
            if error > CUT_TOLERANCE:
                failures.append(f"window {index}: cut window's tones off by {error:.1f}")
            continue
        if case == "saturate":
            clipped = (np.abs(expected.real) > TONE_MAX) | (np.abs(expected.imag) > TONE_MAX)
            error = np.abs(measured - rounded[bins]).max()
            print(f"check: window {index} ({1 << size_log2} points): {clipped.sum()} saturated tones, "
                  f"largest error {error:.1f} LSB")
            if not clipped.any() or error > CUT_TOLERANCE:
                failures.append(f"window {index}: saturation not as the reference")
            continue
        key = (1 << size_log2, case)
        signal[key] += float(np.sum(np.abs(expected[bins]) ** 2))
        noise[key] += float(np.sum(np.abs(measured - expected[bins]) ** 2))

    print(f"check: {'points':>6} {'case':<12} {'SQNR dB':>8}")
    for key in sorted(signal):
        sqnr = 10 * np.log10(signal[key] / max(noise[key], 1e-30))
        verdict = "ok" if sqnr >= SQNR_TARGET_DB else "FAIL"
        print(f"check: {key[0]:>6} {key[1]:<12} {sqnr:8.2f} {verdict}")
        if sqnr < SQNR_TARGET_DB:
            failures.append(f"{key[0]} points, {key[1]}: SQNR {sqnr:.2f} dB")
    return len(signal), failures


def main():
    build = Path(sys.argv[1])
    windows = read_windows(build)
    status = read_status(build)
    groups = 0
    failures = []
    for name, file_name, chains, size_max in CONFIGS:
        tones = read_tones(build / file_name)
        print(f"check: {name} FFT, {chains} chains, up to {1 << size_max} points: {len(windows)} "
              f"windows, {sum(len(t) for t in tones.values())} tones", flush=True)
        config_groups, config_failures = check_config(windows, status, tones, chains, size_max)
        groups += config_groups
        failures += [f"{name}: {failure}" for failure in config_failures]

    for failure in failures:
        print(f"check: FAIL {failure}")
    print(f"check: {groups - sum('SQNR' in f for f in failures)} SQNR groups passed, "
          f"{len(failures)} failures")
    return 1 if failures or groups == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
