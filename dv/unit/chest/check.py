#!/usr/bin/env python3
"""Hold the estimator's weights against the generator's four- or two-symbol average."""

import os
import sys

import numpy as np

# Combined gain sum_c(w_c H_c) must be 1 within this error power, relative to 1, on average
# and on the worst tone
LIMIT_DB = -30.0
WORST_LIMIT_DB = -15.0
# CSI against sum_c(|H_c|^2 / sigma_c^2), median and worst tone, and the packed maximum
CSI_MEDIAN_DB = 0.5
CSI_WORST_DB = 1.5
CSI_MAX = 65535
CSI_TOP = 2.0 ** 27 / 64


def read_estimate(path):
    estimate = {}
    for line in open(path):
        fields = line.split()
        values = [float(v) for v in fields[1:]]
        estimate[int(fields[0])] = np.array([complex(values[0], values[1]),
                                             complex(values[2], values[3])])
    return estimate


def read_weights(path):
    lines = open(path).read().split("\n")
    exponent, offset = (int(v) for v in lines[0].split())
    weights = {}
    for line in lines[1:]:
        if not line.strip():
            continue
        b, w0r, w0i, w1r, w1i, shift, csi = (int(v) for v in line.split())
        scale = 2.0 ** -(15 + shift + exponent)
        weights[b] = (np.array([complex(w0r, w0i), complex(w1r, w1i)]) * scale, csi)
    return weights, offset


def csi_value(word):
    """Q10.6 CSI from its 12-bit mantissa and 4-bit exponent."""
    return (word & 0xFFF) * 2.0 ** (word >> 12) / 64


def expected_csi(estimate, variance, chains):
    total = 0.0
    for chain in range(chains):
        power = abs(estimate[chain]) ** 2
        if variance[chain] > 0:
            total += power / variance[chain]
        elif power > 0:
            return np.inf
    return total


def check_csi(name, estimate, weights, variance, chains):
    """Compare the CSI of every used tone, and require the packed maximum where it overflows."""
    ratios = []
    failed = 0
    for b in estimate:
        expected = expected_csi(estimate[b], variance, chains)
        word = weights[b][1]
        if expected >= CSI_TOP:
            failed += word != CSI_MAX
            continue
        if expected < 1.0:
            continue
        ratios.append(10 * np.log10(max(csi_value(word), 1e-3) / expected))
    if failed:
        print(f"check: {name}: FAIL CSI below its maximum on {failed} tones past it")
        return False
    if not ratios:
        print(f"check: {name}: CSI at its maximum on every tone")
        return True
    median = float(np.median(ratios))
    worst = float(np.max(np.abs(ratios)))
    ok = abs(median) <= CSI_MEDIAN_DB and worst <= CSI_WORST_DB
    print(f"check: {name}: {'pass' if ok else 'FAIL'} CSI median {median:+.2f} dB, worst "
          f"{worst:.2f} dB (limits {CSI_MEDIAN_DB} and {CSI_WORST_DB} dB) over {len(ratios)} tones")
    return ok


def main():
    build = sys.argv[1]
    names = open(os.path.join(build, "chest_cases.list")).read().split()
    failed = 0
    for name in names:
        config = [int(v) for v in open(os.path.join(build, f"{name}.config")).read().split()]
        chains, expected_offset, foreign, _, n_fft = config[:5]
        if foreign:
            print(f"check: {name}: foreign width, weights not compared")
            continue
        path = os.path.join(build, f"{name}.weights")
        if not os.path.exists(path):
            print(f"check: {name}: FAIL no weights dumped")
            failed += 1
            continue
        estimate = read_estimate(os.path.join(build, f"{name}.estimate"))
        weights, offset = read_weights(path)

        # Turn the two-symbol estimate to the offset that the estimator found. At 1 MHz the
        # generator placed LTF1C and LTF1D with its own offset, so there a difference stays in.
        if n_fft != 32 and offset != expected_offset:
            print(f"check: {name}: offset {offset} against {expected_offset}, estimate turned")
            for b in estimate:
                k = b if b < n_fft // 2 else b - n_fft
                estimate[b] = estimate[b] * np.exp(2j * np.pi * k * (offset - expected_offset)
                                                   / n_fft)
        errors = [abs(np.sum(weights[b][0][:chains] * estimate[b][:chains]) - 1.0) ** 2
                  for b in estimate]
        error_db = 10 * np.log10(np.mean(errors))
        worst_db = 10 * np.log10(max(max(errors), 1e-12))
        ok = error_db <= LIMIT_DB and worst_db <= WORST_LIMIT_DB
        print(f"check: {name}: {'pass' if ok else 'FAIL'} combined gain error {error_db:.1f} dB, "
              f"worst tone {worst_db:.1f} dB (limits {LIMIT_DB:.0f} and {WORST_LIMIT_DB:.0f} dB) "
              f"over {len(errors)} tones")
        variance = [float(v) for v in open(os.path.join(build, f"{name}.noise")).read().split()]
        ok = check_csi(name, estimate, weights, variance, chains) and ok
        failed += not ok
    print(f"check: {len(names) - failed} of {len(names)} cases passed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
