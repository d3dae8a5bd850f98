#!/usr/bin/env python3
"""Hold the estimator's weights against the generator's four- or two-symbol average."""

import os
import sys

import numpy as np

# Combined gain sum_c(w_c H_c) must be 1 within this error power, relative to 1
LIMIT_DB = -30.0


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
        b, w0r, w0i, w1r, w1i, shift, _ = (int(v) for v in line.split())
        scale = 2.0 ** -(15 + shift + exponent)
        weights[b] = np.array([complex(w0r, w0i), complex(w1r, w1i)]) * scale
    return weights, offset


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
        errors = [abs(np.sum(weights[b][:chains] * estimate[b][:chains]) - 1.0) ** 2
                  for b in estimate]
        error_db = 10 * np.log10(np.mean(errors))
        verdict = "pass" if error_db <= LIMIT_DB else "FAIL"
        print(f"check: {name}: {verdict} combined gain error {error_db:.1f} dB "
              f"(limit {LIMIT_DB:.0f} dB) over {len(errors)} tones")
        failed += verdict != "pass"
    print(f"check: {len(names) - failed} of {len(names)} cases passed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
