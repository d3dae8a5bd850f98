#!/usr/bin/env python3
"""Floating-point study of the width check's score, own and foreign widths."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
from gen import LTF  # noqa: E402

TWO_TAPS = ((0, 1.0), (1, 10 ** (-10 / 20)))


def arrays(n):
    """The LTF of an FFT size by bin, and the used-tone mask."""
    values = np.zeros(n)
    for k, v in LTF[n].items():
        values[k % n] = v
    return values, values != 0


def score(rng, n, play, snr_db, chains, shift=16):
    """One draw of the adjacent-tone coherence that kd_chest computes on the A/B average."""
    k = np.arange(n)
    k = np.where(k >= n // 2, k - n, k)
    sequence, used = arrays(n)
    phase = rng.uniform(0, 2 * np.pi, (chains, 1))
    common = np.exp(1j * rng.uniform(0, 2 * np.pi, (chains, 1)))
    power = sum(abs(g) ** 2 for _, g in TWO_TAPS)
    channel = common * sum(g * np.exp(1j * phase * (d > 0)) * np.exp(-2j * np.pi * k * d / n)
                           for d, g in TWO_TAPS) / np.sqrt(power)
    if play == "own":
        sent = sequence * np.sqrt(n / used.sum())
    elif n == 32:
        other, _ = arrays(64)
        sent = np.array([other[(t + shift) % 64] if abs(t + shift) <= 28 else 0 for t in k])
        sent = sent * np.sqrt(64 / 56)
    else:
        other, _ = arrays(32)
        sent = np.array([other[(t - shift) % 32] if abs(t - shift) <= 13 else 0 for t in k])
        sent = sent * np.sqrt(32 / 26) * np.sqrt(0.5)
    received = channel * sent * np.exp(-2j * np.pi * k * (n / 8) / n)
    snr = 10 ** (snr_db / 10)

    def noise():
        return (rng.standard_normal((chains, n)) + 1j * rng.standard_normal((chains, n))) \
            / np.sqrt(2 * snr)

    average = ((received + noise()) + (received + noise())) / 2 * sequence
    average[:, ~used] = 0

    # Timing offset from the pairs (2m, 2m + 1), and the walk's rotation by it
    even = np.arange(0, n, 2)
    pairs = used[even] & used[even + 1]
    correlation = np.sum(average[:, even[pairs] + 1] * np.conj(average[:, even[pairs]]))
    offset = -int(np.round(np.angle(correlation) * n / (2 * np.pi) + n / 8))
    rotated = average * np.exp(2j * np.pi * (n / 16 + offset) / n * np.arange(n))

    # Coherence of each tone with its left neighbour turned by pi/8, over the energy
    right = np.arange(1, n)
    both = used[right] & used[right - 1]
    left = rotated[:, right[both] - 1] * np.exp(-1j * np.pi / 8)
    centre = rotated[:, right[both]]
    pair = np.sum(centre * np.conj(left)).real
    energy = np.sum(np.abs(rotated[:, used]) ** 2)
    return pair / energy


def pattern_coherence(n_receiver, shift, pairs_only):
    """Adjacent-tone coherence of the product of the receiver's LTF and a foreign one, flat
    channel and no noise, over every adjacent pair or over the pairs (2m, 2m + 1) only."""
    own = LTF[n_receiver]
    other = LTF[64] if n_receiver == 32 else LTF[32]
    product = {k: v * other[k + shift] for k, v in own.items() if k + shift in other}
    total = sum(product[k] * product[k + 1] for k in product
                if k + 1 in product and (not pairs_only or k % 2 == 0))
    count = sum(1 for k in product if k + 1 in product and (not pairs_only or k % 2 == 0))
    return abs(total) / count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draws", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=2)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    for n, width in ((32, "1 MHz"), (64, "2 MHz")):
        for shift in (16, -16):
            shift_other = shift if n == 32 else -shift
            print(f"score_study: {width} receiver, foreign LTF {shift:+d} tones: coherence "
                  f"{pattern_coherence(n, shift_other, False):.2f} over every adjacent pair, "
                  f"{pattern_coherence(n, shift_other, True):.2f} over the pairs (2m, 2m + 1)")
    print("score_study: two-tap channel, A/B average, threshold 3/8")
    for n, width in ((32, "1 MHz"), (64, "2 MHz")):
        for chains in (1, 2):
            for snr in (1.0, 3.0):
                draws = [score(rng, n, "own", snr, chains) for _ in range(args.draws)]
                print(f"score_study: own {width}, {chains} chain(s), {snr:.0f} dB: lowest "
                      f"{min(draws):.3f}, median {np.median(draws):.3f}", flush=True)
        for chains in (1, 2):
            for snr in (0.0, 10.0, 40.0):
                draws = [score(rng, n, "other", snr, chains, shift)
                         for shift in (16, -16) for _ in range(args.draws // 4)]
                print(f"score_study: foreign PPDU at a {width} receiver, {chains} chain(s), "
                      f"{snr:.0f} dB: highest {max(draws):.3f}, median {np.median(draws):.3f}",
                      flush=True)


if __name__ == "__main__":
    main()
