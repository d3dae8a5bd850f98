#!/usr/bin/env python3
"""Write LTF1 tones for the channel estimator bench, own width and foreign width."""

import os
import sys

import numpy as np

# LTF of each FFT size for k = -edge..edge, 0 marking unused tones
LTF_1MHZ = [1, -1, 1, -1, -1, 1, -1, 1, 1, -1, 1, 1, 1, 0,
            -1, -1, -1, 1, -1, -1, -1, 1, -1, 1, 1, 1, -1]
LEFT = [1, 1, -1, -1, 1, 1, -1, 1, -1, 1, 1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1, 1, 1, 1]
RIGHT = [1, -1, -1, 1, 1, -1, 1, -1, 1, -1, -1, -1, -1, -1, 1, 1, -1, -1, 1, -1, 1, -1, 1, 1, 1, 1]
HT_LTF = [1, 1] + LEFT + [0] + RIGHT + [-1, -1]
# The 40 and 80 MHz sequences carry 1 at the centre of each 20 MHz part (tones -96, -32, 32, 96)
VHT40 = LEFT + [1] + RIGHT + [-1, -1, -1, 1, 0, 0, 0, -1, 1, 1, -1] + LEFT + [1] + RIGHT
HALF_80 = LEFT + [1] + RIGHT + [-1 if c == "1" else 1 for c in "11100101001"] + LEFT + [1] + RIGHT
VHT80 = HALF_80 + [-1 if c == "1" else 1 for c in "0101"] + [0, 0, 0] + \
    [-1 if c == "1" else 1 for c in "0110"] + HALF_80


def table(values):
    edge = len(values) // 2
    return {k: v for k, v in zip(range(-edge, edge + 1), values) if v != 0}


LTF = {32: table(LTF_1MHZ), 64: table(HT_LTF), 128: table(VHT40), 256: table(VHT80)}
SYM = {"LTF1A": 0, "LTF1B": 1, "LTF1C": 8, "LTF1D": 9}
AMPLITUDE = 1500.0
TWO_TAPS = ((0, 1.0), (1, 0.316 * np.exp(1j)))
FLAT = ((0, 1.0),)
# Noise of a faint chain, 0.25 LSB rms on each of I and Q, so that its tones are mostly 0 or 1
FAINT_NOISE = 2 * (0.25 / AMPLITUDE) ** 2


def rotation(n, k):
    """Tone rotation of IEEE 802.11ah, which the receiver sees as part of the channel."""
    if n == 128:
        return 1.0 if k < 0 else 1j
    if n == 256:
        return 1.0 if k < -64 else -1.0
    return 1.0

# Cases: FFT size, chains, what is played (own LTF, or the other width's PPDU placed 16 tones up
# or down), timing error in samples, SNR per tone in dB, seed
CASES = (
    {"name": "w1_mrc", "n": 32, "chains": 2, "play": "own", "error": 2.2, "snr": 25.0, "seed": 1},
    {"name": "w1_single", "n": 32, "chains": 1, "play": "own", "error": -1.3, "snr": 20.0,
     "seed": 2},
    {"name": "w1_early", "n": 32, "chains": 2, "play": "own", "error": -5.2, "snr": 25.0,
     "seed": 3},
    {"name": "w1_early_12", "n": 32, "chains": 2, "play": "own", "error": -12.2, "snr": 25.0,
     "seed": 13},
    {"name": "w1_smoothing", "n": 32, "chains": 2, "play": "own", "error": 1.2, "snr": 25.0,
     "seed": 14, "smoothing": True},
    {"name": "sta_w1_single", "n": 32, "chains": 1, "play": "own", "error": -2.3, "snr": 22.0,
     "seed": 15},
    {"name": "w1_low_snr", "n": 32, "chains": 1, "play": "own", "error": 0.8, "snr": 3.0,
     "seed": 4},
    {"name": "w1_low_snr_mrc", "n": 32, "chains": 2, "play": "own", "error": -0.6, "snr": 0.0,
     "seed": 5},
    {"name": "w1_gets_2mhz_up", "n": 32, "chains": 1, "play": "other", "shift": 16, "error": 0.4,
     "snr": 25.0, "seed": 6},
    {"name": "w1_gets_2mhz_down", "n": 32, "chains": 2, "play": "other", "shift": -16,
     "error": 1.1, "snr": 12.0, "seed": 7},
    {"name": "w2_gets_1mhz_up", "n": 64, "chains": 1, "play": "other", "shift": 16, "error": -0.7,
     "snr": 25.0, "seed": 8},
    {"name": "w2_gets_1mhz_down", "n": 64, "chains": 2, "play": "other", "shift": -16,
     "error": 2.2, "snr": 12.0, "seed": 9},
    {"name": "w2_low_snr", "n": 64, "chains": 1, "play": "own", "error": 1.5, "snr": 3.0,
     "seed": 10},
    {"name": "w4_low_snr", "n": 128, "chains": 1, "play": "own", "error": -2.1, "snr": 3.0,
     "seed": 11},
    {"name": "w8_low_snr_mrc", "n": 256, "chains": 2, "play": "own", "error": 3.3, "snr": 0.0,
     "seed": 12},
    {"name": "w2_smoothing", "n": 64, "chains": 2, "play": "own", "error": 0.6, "snr": 30.0,
     "seed": 16, "smoothing": True, "taps": FLAT},
    {"name": "w4_smoothing", "n": 128, "chains": 2, "play": "own", "error": -1.4, "snr": 30.0,
     "seed": 17, "smoothing": True, "taps": FLAT},
    {"name": "w8_smoothing", "n": 256, "chains": 2, "play": "own", "error": 0.3, "snr": 30.0,
     "seed": 18, "smoothing": True, "taps": FLAT},
    {"name": "w8_smoothing_two_taps", "n": 256, "chains": 1, "play": "own", "error": 2.4,
     "snr": 30.0, "seed": 19, "smoothing": True},
    {"name": "w2_silent_chain0", "n": 64, "chains": 2, "play": "own", "error": 1.2, "snr": 20.0,
     "seed": 20, "silent": 0},
    {"name": "w2_silent_chain1", "n": 64, "chains": 2, "play": "own", "error": -0.8, "snr": 20.0,
     "seed": 21, "silent": 1},
    {"name": "w8_silent_chain1", "n": 256, "chains": 2, "play": "own", "error": 2.1, "snr": 15.0,
     "seed": 22, "silent": 1},
    {"name": "w1_silent_chain0", "n": 32, "chains": 2, "play": "own", "error": -0.4, "snr": 20.0,
     "seed": 23, "silent": 0},
    {"name": "w2_faint_chain0", "n": 64, "chains": 2, "play": "own", "error": 0.9, "snr": 20.0,
     "seed": 24, "faint": 0},
    {"name": "w4_noiseless_chain1", "n": 128, "chains": 2, "play": "own", "error": -1.7,
     "snr": 20.0, "seed": 25, "noiseless": 1},
)


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def transmitted(case, rng):
    """Tone values that reach the receiver's bins for the training symbols."""
    n = case["n"]
    if case["play"] == "own":
        return {k: v * rotation(n, k) for k, v in LTF[n].items()}
    shift = case["shift"]
    other = LTF[64] if n == 32 else LTF[32]
    tones = {}
    for k in range(-n // 2, n // 2):
        if k - shift in other if n == 64 else k + shift in other:
            tones[k] = other[k - shift] if n == 64 else other[k + shift]
    return tones


def emit(lines, case, responses, tones, sym, delay, rng, noise):
    n = case["n"]
    log2 = n.bit_length() - 1
    spectrum = np.zeros((n, 2), dtype=complex)
    for position in range(n):
        b = bit_reverse(position, log2)
        k = b if b < n // 2 else b - n
        fields = [sym, 0, b, int(position == 0), int(position == n - 1), 0, log2]
        for chain in range(2):
            value = 0j
            if chain < case["chains"]:
                if k in tones and case.get("faint") != chain:
                    value = responses[chain][k] * tones[k] * np.exp(2j * np.pi * k * delay / n)
                level = noise
                if case.get("faint") == chain:
                    level = FAINT_NOISE
                if case.get("noiseless") == chain:
                    level = 0.0
                value += np.sqrt(level / 2) * (rng.standard_normal() + 1j * rng.standard_normal())
                if case.get("silent") == chain:
                    value = 0j
            value *= AMPLITUDE
            re = int(np.clip(np.round(value.real), -32768, 32767))
            im = int(np.clip(np.round(value.imag), -32768, 32767))
            fields += [re, im]
            spectrum[b, chain] = complex(re, im)
        lines.append(" ".join(str(f) for f in fields))
    return spectrum


def smooth(n, estimate):
    """The (1, 2, 1) / 4 filter with the T_cp/4 window slope taken off around it. A neighbour
    that is unused or across a change of the tone rotation counts as the centre tone."""
    turn = {k: np.exp(2j * np.pi * k / 16) for k in estimate}
    level = {k: estimate[k] * turn[k] for k in estimate}
    out = {}
    for k in estimate:
        left, right = level[k], level[k]
        if k - 1 in level and rotation(n, k - 1) == rotation(n, k):
            left = level[k - 1]
        if k + 1 in level and rotation(n, k + 1) == rotation(n, k):
            right = level[k + 1]
        out[k] = (left + 2 * level[k] + right) / 4 / turn[k]
    return out


def build(case, out_dir):
    rng = np.random.default_rng(case["seed"])
    n = case["n"]
    chains = case["chains"]
    responses = []
    for chain in range(2):
        gain = (1.0, 0.6)[chain] * np.exp(1j * rng.uniform(-np.pi, np.pi))
        taps = case.get("taps", TWO_TAPS)
        responses.append({k: gain * sum(g * np.exp(-2j * np.pi * k * d / n) for d, g in taps)
                          for k in range(-n // 2, n // 2)})
    noise = 10 ** (-case["snr"] / 10)
    tones = transmitted(case, rng)
    ltf_delay = -n / 8 + case["error"]
    lines = []
    first, second = (emit(lines, case, responses, tones, SYM[s], ltf_delay, rng, noise)
                     for s in ("LTF1A", "LTF1B"))

    # Offset from the adjacent-tone correlation of the A/B average, as the estimator finds it
    ltf = LTF[n]
    used = sorted(ltf)
    average = {k: 0.5 * (first[k % n] + second[k % n]) * ltf[k] for k in used}
    correlation = sum(np.sum(average[k + 1] * np.conj(average[k]))
                      for k in used if k % 2 == 0 and k + 1 in average)
    offset = -int(np.round(np.angle(correlation) * n / (2 * np.pi) + n / 8))
    if n == 32 and offset < -8:
        offset += 32
    shift = n / 16 + offset
    estimate = {k: average[k] * np.exp(2j * np.pi * k * shift / n) for k in used}

    # At 1 MHz LTF1C and LTF1D follow with the offset applied, and a foreign 2 MHz PPDU has its
    # SIG there instead
    if n == 32:
        later_delay = -n / 16 + case["error"] + offset
        if case["play"] == "own":
            late = [tones, tones]
        else:
            late = [{k: rng.choice((-1.0, 1.0)) for k in tones} for _ in range(2)]
        third, fourth = (emit(lines, case, responses, values, SYM[s], later_delay, rng, noise)
                         for values, s in zip(late, ("LTF1C", "LTF1D")))
        estimate = {k: 0.5 * (estimate[k] + 0.5 * (third[k % n] + fourth[k % n]) * ltf[k])
                    for k in used}

    # Noise variance of each chain from the difference energy of the symbol pairs
    pairs = [(first, second)] + ([(third, fourth)] if n == 32 else [])
    difference = [sum(abs(a[k % n, chain] - b[k % n, chain]) ** 2 for a, b in pairs for k in used)
                  for chain in range(2)]
    variance = [d / (2 * len(pairs) * len(used)) for d in difference]

    smoothing = case.get("smoothing", False)
    if smoothing:
        estimate = smooth(n, estimate)
    foreign = case["play"] != "own"
    with open(os.path.join(out_dir, f"{case['name']}.tones"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, f"{case['name']}.config"), "w") as handle:
        # A noisy correlation can round either way near a half sample
        tolerance = 0 if case["snr"] >= 20 else 1
        handle.write(f"{chains} {offset} {int(foreign)} {len(lines)} {n} {tolerance} "
                     f"{int(smoothing)}\n")
    with open(os.path.join(out_dir, f"{case['name']}.noise"), "w") as handle:
        handle.write(" ".join(f"{v:.6g}" for v in variance) + "\n")
    with open(os.path.join(out_dir, f"{case['name']}.estimate"), "w") as handle:
        for k in used:
            values = " ".join(f"{v.real:.3f} {v.imag:.3f}" for v in estimate[k][:2])
            handle.write(f"{k % n} {values}\n")
    print(f"gen: {case['name']}: {len(lines)} tones, offset {offset}, "
          f"{'foreign' if foreign else 'own'} width")


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    for case in CASES:
        build(case, out_dir)
    with open(os.path.join(out_dir, "chest_cases.list"), "w") as handle:
        handle.write("\n".join(case["name"] for case in CASES) + "\n")


if __name__ == "__main__":
    main()
