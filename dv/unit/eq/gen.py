#!/usr/bin/env python3
"""Write FFT-domain tones of a known channel for the chest and eq bench."""

import copy
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from kdmodel import ldpc, phy, rx, tables  # noqa: E402

SYM = {"LTF1A": 0, "LTF1B": 1, "SIG1": 2, "SIG2": 3, "DLTF": 5, "SIGB": 6, "DATA": 7, "LTF1C": 8,
       "LTF1D": 9}
SIG_SYM_1MHZ = (2, 3, 10, 11, 12, 13)
FORMAT = {"short": 0, "long": 1, "1m": 2}

# Bench cases: width, chains, format, timing error in samples, data symbols, noise power of the
# training and SIG symbols, noise power of the data symbols (the same unless given), sampling offset
# in ppm (a fast receiver clock is positive), channel taps (delay in samples, gain), traveling
# pilots, smoothing (both the register and the SIG bit set), the SIG smoothing bit (the same as
# smoothing unless given), a faded SIG pilot (tone, channel gain on that tone, phase error of its
# value in the SIG symbols), the order of the pilots within each traveling-pilot pattern (ascending
# unless given) and a tone on one subcarrier (subcarrier, amplitude against a unit tone, frequency
# error in subcarrier spacings). The bench instantiates one harness per case in this order.
THREE_TAPS = ((0, 1.0), (2, 0.4 * np.exp(1j * 0.7)), (5, 0.2 * np.exp(-1j * 1.9)))
# Four-tap channels under which the fixed pilots read last are 10 to 20 dB stronger than those read
# first, so that the largest CSI exponent of a symbol comes with its last pilots
SELECTIVE_TAPS_4MHZ = ((0, 1.0), (7, 0.402 * np.exp(-1j * 0.174)), (9, 0.721 * np.exp(-1j * 2.199)),
                       (14, 0.881 * np.exp(-1j * 1.265)))
SELECTIVE_TAPS_8MHZ = ((0, 1.0), (3, 0.9 * np.exp(1j * 2.225)), (8, 0.943 * np.exp(1j * 1.425)),
                       (11, 0.548 * np.exp(-1j * 2.505)))
CASES = (
    {"name": "w2_short", "width": 2, "chains": 1, "fmt": "short", "error": 2.4, "n_data": 6,
     "noise": 1e-4, "seed": 1},
    {"name": "w8_long_mrc", "width": 8, "chains": 2, "fmt": "long", "error": -3.3, "n_data": 4,
     "noise": 1e-4, "seed": 2},
    {"name": "w2_multipath", "width": 2, "chains": 1, "fmt": "short", "error": 1.2, "n_data": 6,
     "noise": 1e-4, "seed": 3, "taps": ((0, 1.0), (1, 0.7))},
    {"name": "w4_short_mrc", "width": 4, "chains": 2, "fmt": "short", "error": -1.7, "n_data": 5,
     "noise": 1e-2, "seed": 4},
    {"name": "w2_traveling", "width": 2, "chains": 1, "fmt": "short", "error": 0.6, "n_data": 16,
     "noise": 1e-2, "seed": 5, "traveling": True},
    {"name": "w2_flush", "width": 2, "chains": 1, "fmt": "short", "error": 2.4, "n_data": 6,
     "noise": 1e-4, "seed": 6},
    {"name": "w2_enable_hold", "width": 2, "chains": 1, "fmt": "short", "error": 2.4, "n_data": 6,
     "noise": 1e-4, "seed": 7},
    {"name": "w2_reset", "width": 2, "chains": 1, "fmt": "short", "error": 2.4, "n_data": 6,
     "noise": 1e-4, "seed": 8},
    {"name": "sta_w4_short", "width": 4, "chains": 1, "fmt": "short", "error": 1.3, "n_data": 5,
     "noise": 1e-3, "seed": 9},
    {"name": "w2_data_noise", "width": 2, "chains": 1, "fmt": "short", "error": -0.8, "n_data": 12,
     "noise": 2.5e-4, "data_noise": 1e-3, "sfo_ppm": 25.0, "seed": 10, "smoothing": True},
    {"name": "w8_flush_rotate", "width": 8, "chains": 2, "fmt": "short", "error": 1.1, "n_data": 3,
     "noise": 1e-4, "seed": 11},
    {"name": "w8_low_snr", "width": 8, "chains": 1, "fmt": "short", "error": 0.4, "n_data": 12,
     "noise": 8e-2, "seed": 12},
    {"name": "w8_traveling_low_snr", "width": 8, "chains": 1, "fmt": "short", "error": -1.6,
     "n_data": 12, "noise": 8e-2, "seed": 13, "traveling": True},
    {"name": "w2_traveling_clean", "width": 2, "chains": 1, "fmt": "short", "error": 1.4,
     "n_data": 16, "noise": 8e-5, "seed": 14, "traveling": True},
    {"name": "w2_clean", "width": 2, "chains": 1, "fmt": "short", "error": -2.7, "n_data": 16,
     "noise": 8e-6, "seed": 15},
    {"name": "w2_traveling_sig_smoothing", "width": 2, "chains": 1, "fmt": "short", "error": 0.9,
     "n_data": 16, "noise": 1e-2, "seed": 16, "traveling": True, "sig_smoothing": True},
    {"name": "w2_faded_sig_pilot", "width": 2, "chains": 1, "fmt": "short", "error": 0.7,
     "n_data": 6, "noise": 1e-4, "seed": 17, "faded_pilot": (7, 0.4, 3.0)},
    {"name": "w1_clean", "width": 1, "chains": 1, "fmt": "1m", "error": 1.3, "n_data": 16,
     "noise": 8e-6, "seed": 18, "sfo_ppm": 0.0},
    {"name": "w1_sfo_mrc", "width": 1, "chains": 2, "fmt": "1m", "error": -2.2, "n_data": 40,
     "noise": 1e-3, "seed": 19, "sfo_ppm": 25.0, "drift": 0.2},
    {"name": "w1_traveling", "width": 1, "chains": 1, "fmt": "1m", "error": 0.4, "n_data": 30,
     "noise": 1e-3, "seed": 20, "traveling": True},
    {"name": "w1_long", "width": 1, "chains": 1, "fmt": "1m", "error": 0.9, "n_data": 684,
     "noise": 1e-3, "seed": 21, "traveling": True, "sfo_ppm": -25.0},
    {"name": "w1_ldpc", "width": 1, "chains": 1, "fmt": "1m", "error": -0.6, "n_data": 12,
     "noise": 1e-3, "seed": 22, "ldpc": True},
    {"name": "w2_traveling_descending", "width": 2, "chains": 1, "fmt": "short", "error": 0.8,
     "n_data": 3, "noise": 1e-3, "seed": 23, "traveling": True, "pilot_order": "descending"},
    {"name": "w4_traveling_wrapped", "width": 4, "chains": 1, "fmt": "short", "error": -1.1,
     "n_data": 3, "noise": 1e-3, "seed": 24, "traveling": True, "pilot_order": "wrapped"},
    {"name": "w8_traveling_wrapped", "width": 8, "chains": 1, "fmt": "short", "error": 1.7,
     "n_data": 3, "noise": 1e-3, "seed": 25, "traveling": True, "pilot_order": "wrapped"},
    {"name": "w1_traveling_descending", "width": 1, "chains": 1, "fmt": "1m", "error": 0.3,
     "n_data": 3, "noise": 1e-3, "seed": 26, "traveling": True, "pilot_order": "descending"},
    {"name": "w8_pilot_tone", "width": 8, "chains": 1, "fmt": "short", "error": 0.6, "n_data": 4,
     "noise": 5e-6, "seed": 27, "tone": (75, 0.4, 0.05)},
    {"name": "w2_traveling_pilot_tone", "width": 2, "chains": 1, "fmt": "short", "error": -1.2,
     "n_data": 8, "noise": 1e-5, "seed": 28, "traveling": True, "tone": (-28, 0.4, 0.0)},
    {"name": "w1_pilot_tone", "width": 1, "chains": 1, "fmt": "1m", "error": 0.5, "n_data": 6,
     "noise": 3e-6, "seed": 29, "tone": (7, 0.25, 0.0)},
    {"name": "w4_selective", "width": 4, "chains": 1, "fmt": "short", "error": -0.5, "n_data": 12,
     "noise": 1e-3, "seed": 27, "taps": SELECTIVE_TAPS_4MHZ},
    {"name": "w8_selective", "width": 8, "chains": 1, "fmt": "short", "error": 0.9, "n_data": 12,
     "noise": 1e-3, "seed": 28, "taps": SELECTIVE_TAPS_8MHZ},
)
# Data symbols of the cases that the mutant runs shorten. The 684-symbol PPDU sets the length of
# the whole bench, and top/w1_long_mcs10 plays it too.
MUTANT_DATA_SYMBOLS = {"w1_long": 40}
SFO_PPM = -50.0
PHASE_DRIFT = 0.05
# Degrees of freedom of the 1 MHz noise rule, in complex units
DOF_STEP_1MHZ = 11 / 8
DOF_PRIOR_1MHZ = 4 * DOF_STEP_1MHZ
TABLES = tables.load()

AMPLITUDE = 1500.0
CSI_ONE = 64.0
CSI_MAX = 65535 / CSI_ONE
QPSK = np.array([1 + 1j, -1 + 1j, 1 - 1j, -1 - 1j]) / np.sqrt(2)


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def channel(rng, plan, chains, taps, faded=None):
    out = []
    for chain in range(chains):
        gain = (1.0, 0.6)[chain] * np.exp(1j * rng.uniform(-np.pi, np.pi))
        response = {}
        for k in plan.used:
            response[k] = gain * sum(g * np.exp(-2j * np.pi * k * d / plan.n_fft) for d, g in taps)
        if faded:
            response[faded[0]] *= faded[1]
        out.append(response)
    return out


def sig_tones_1mhz(plan, rng, index):
    bits = rng.integers(0, 2, 24)
    values = 2.0 * bits - 1.0
    data = [k for k in plan.used if k not in plan.pilots]
    tones = dict(zip(data, values))
    tones.update(zip(plan.pilots, phy.sig_1mhz_pilots(index)))
    return tones, bits


def sig_tones(plan, rng, rotation, faded=None):
    bits = rng.integers(0, 2, 48)
    values = (2.0 * bits - 1.0) * rotation
    tones = {}
    for offset in plan.sig_offsets:
        for k, v in zip(phy.SIG_DATA_TONES, values):
            tones[offset + k] = v
        for k, v in zip(phy.SIG_PILOTS, phy.SIG_PILOT_VALUES):
            tones[offset + k] = v
    if faded:
        tones[faded[0]] *= np.exp(1j * faded[2])
    return tones, bits


def reorder(pattern, order, m):
    """Pilots of pattern m in the order of a case. Pilot k keeps row k, so its value goes with it.
    A wrapped pattern turns each half of the band, as the standard's tables do where a pilot
    wraps within its own segment."""
    if order == "descending":
        return tuple(sorted(pattern, reverse=True))
    if order == "wrapped":
        half = len(pattern) // 2
        turn = 1 + m % (half - 1) if half > 1 else 0
        lower = list(pattern[:half])
        upper = list(pattern[half:])
        return tuple(lower[turn:] + lower[:turn] + upper[turn:] + upper[:turn])
    return tuple(pattern)


def case_tables(case):
    """The boot table with the traveling-pilot patterns in the order of the case."""
    order = case.get("pilot_order", "ascending")
    out = copy.copy(TABLES)
    out.tp_patterns = {}
    for width_code, patterns in TABLES.tp_patterns.items():
        out.tp_patterns[width_code] = [reorder(pattern, order, m)
                                       for m, pattern in enumerate(patterns)]
    return out


def data_tones(plan, rng, n, traveling, patterns):
    pilots = patterns.pilots(phy.TABLE_INDEX[plan.width], n) if traveling else plan.pilots
    data = [k for k in plan.used if k not in pilots]
    values = QPSK[rng.integers(0, 4, len(data))]
    tones = dict(zip(data, values))
    tones.update(zip(pilots, phy.pilot_values(plan, n, traveling)))
    return tones, values, data, pilots


def smooth(plan, channel):
    """The estimator's (1, 2, 1) / 4 filter, with the T_cp/4 window slope taken off around it."""
    n_fft = plan.n_fft
    used = list(plan.used)
    row = {k: i for i, k in enumerate(used)}
    level = channel * np.exp(2j * np.pi * np.array(used) * (n_fft / 16) / n_fft)[:, None]
    out = np.empty_like(level)
    for i, k in enumerate(used):
        left = level[row[k - 1]] if k - 1 in row else level[i]
        right = level[row[k + 1]] if k + 1 in row else level[i]
        out[i] = (left + 2 * level[i] + right) / 4
    return out * np.exp(-2j * np.pi * np.array(used) * (n_fft / 16) / n_fft)[:, None]


def estimate(case, plan, training, shift):
    """The estimator's chain weights, unsmoothed channel and LTF noise on the same tones. At
    1 MHz the A/B average is turned by the offset and averaged with LTF1C and LTF1D, and the
    noise is the difference energy of both pairs over 4 U."""
    receiver = rx.Receiver(rx.RxConfig(width=case["width"]), TABLES)
    n_fft = plan.n_fft
    used = np.array(plan.used)
    ltf_values = np.array([plan.ltf[k] for k in plan.used])[:, None]
    spectra = [spectrum[used % n_fft] for spectrum in training]
    first, second = spectra[:2]
    channel = 0.5 * (first + second) / ltf_values
    channel = channel * np.exp(2j * np.pi * used * shift / n_fft)[:, None]
    if len(spectra) == 4:
        third, fourth = spectra[2:]
        difference = (np.sum(np.abs(first - second) ** 2, axis=0)
                      + np.sum(np.abs(third - fourth) ** 2, axis=0))
        difference = np.where(difference > 0, difference, 1.0)
        receiver.chain_weight = difference.min() / difference
        quiet = difference.min() / (4 * len(used))
        channel = 0.5 * (channel + 0.5 * (third + fourth) / ltf_values)
    else:
        receiver.chain_weight = receiver._chain_weights(first, second)
        quiet = np.min(np.sum(np.abs(first - second) ** 2, axis=0)) / (2 * len(used))
    return receiver, channel, quiet


def reference(case, plan, training, shift, symbols, patterns):
    """The model's floating-point equalizer on the same quantized tones: its EVM, and the noise
    scale and SNR that the rule of doc/eq.rst gives on its pilots."""
    receiver, channel, quiet = estimate(case, plan, training, shift)
    smoothing = case.get("smoothing", False)
    if smoothing:
        channel = smooth(plan, channel)
    traveling = case.get("traveling", False)
    amplitude = 1.5 if traveling else 1.0
    narrow = plan.width == 1
    share = 0.25 if narrow else 0.5
    excess_per_dof = (amplitude ** 2 - 1) * share * (6.0 / 16.0 if smoothing else 1.0)
    width_code = phy.TABLE_INDEX[plan.width]
    q = np.zeros(2)
    slopes = []
    errors = []
    csi = []
    # At 1 MHz the LTF noise enters as four symbols of 11/8 degrees of freedom each
    energy = DOF_PRIOR_1MHZ if narrow else 0.0
    dof = DOF_PRIOR_1MHZ if narrow else 0
    for index, (spectrum, values) in enumerate(symbols):
        pilots = np.array(patterns.pilots(width_code, index) if traveling else plan.pilots)
        reference_values = phy.pilot_values(plan, index, traveling)
        observed, weights = receiver._combine(spectrum, pilots, channel)
        phases = np.angle(observed / reference_values * np.exp(-1j * (q[0] + q[1] * pilots)))
        design = np.stack((np.ones(len(pilots)), pilots), axis=1) * np.sqrt(weights)[:, None]
        fit = np.linalg.lstsq(design, phases * np.sqrt(weights), rcond=None)[0]
        # The sampling offset takes the unfiltered slope at 1 MHz
        slopes.append(q[1] + fit[1])
        if narrow:
            common = np.sum(phases * weights) / np.sum(weights)
            centroid = np.sum(pilots * weights) / np.sum(weights)
            fit = np.array([common - fit[1] * rx.SLOPE_LOOP_GAIN * centroid,
                            fit[1] * rx.SLOPE_LOOP_GAIN])
        q = q + fit
        pilot_set = set(pilots.tolist())
        data = np.array([k for k in plan.used if k not in pilot_set])
        equalized, data_weights = receiver._combine(spectrum, data, channel)
        errors.append(np.abs(equalized * np.exp(-1j * (q[0] + q[1] * data)) - values) ** 2)
        csi.append(data_weights / quiet)

        # Pilot error against the new polynomial, split into radial and arc parts
        turned = observed / np.sign(reference_values) * np.exp(-1j * (q[0] + q[1] * pilots))
        angle = np.clip(np.angle(turned), -np.pi / 4, np.pi / 4)
        radial = np.abs(turned) - amplitude
        arc = np.abs(turned) * angle
        energy += np.sum((radial ** 2 + arc ** 2) * weights / quiet)
        dof += DOF_STEP_1MHZ if narrow else len(pilots) - 1
    net = max(energy - excess_per_dof * (dof - (DOF_PRIOR_1MHZ if narrow else 0)), energy / 8)
    scale = dof / net
    ppm_per_radian = 1e6 * plan.n_fft / (2 * np.pi * (plan.n_fft + plan.n_fft // 4))
    drift = (slopes[0] - slopes[-1]) / (len(slopes) - 1) if len(slopes) > 1 else 0.0
    return {
        "reference_sfo_ppm": drift * ppm_per_radian,
        "model_evm_db": 10 * np.log10(np.mean(np.concatenate(errors))),
        "reference_scale": scale,
        "reference_snr_db": 10 * np.log10(np.mean(np.concatenate(csi)) * scale),
    }, csi


def sig_reference(case, plan, training, shift, spectra):
    """The model's SIG equalizer on the same quantized tones, with the unsmoothed estimate that
    the SIG symbols see. Its common phase is the angle of the CSI-weighted pilot sum."""
    receiver, channel, _ = estimate(case, plan, training, shift)
    out = []
    for index, (spectrum, turned) in enumerate(spectra):
        if plan.width == 1:
            data = [k for k in plan.used if k not in plan.pilots]
            values, _ = receiver._combine(spectrum, data, channel)
            pilots, pilot_weights = receiver._combine(spectrum, list(plan.pilots), channel)
            pilot_sum = np.sum(pilots * pilot_weights * phy.sig_1mhz_pilots(index))
            out.append(values * np.exp(-1j * np.angle(pilot_sum)))
        else:
            values, _ = receiver._sig_equalize(spectrum, channel, index)
            out.append(values * (-1j if turned else 1.0))
    return out


def limits(case, plan, responses, pilot_sets, slope_step, noise, equalized_noise):
    """Expected SFO and SNR with tolerances of four estimator standard deviations."""
    n_fft = plan.n_fft
    n_data = case["n_data"]
    gain = np.array([sum(abs(r[k]) ** 2 for r in responses) for k in plan.used])
    snr = np.mean(gain) / equalized_noise

    # Slope noise of one symbol from the pilot phase noise, first and last symbol differenced
    amplitude = 1.5 if case.get("traveling", False) else 1.0
    phase_variance = 1.0 / (2.0 * snr * amplitude ** 2)
    spread = np.mean([np.sum((np.array(p) - np.mean(p)) ** 2) for p in pilot_sets])
    slope_sigma = np.sqrt(phase_variance / spread) * np.sqrt(2.0) / max(n_data - 1, 1)
    ppm_per_radian = 1e6 * n_fft / (2 * np.pi * (n_fft + n_fft // 4))
    sfo_sigma = slope_sigma * ppm_per_radian

    # Relative spread of the pilot noise estimate, in units of the tone noise. The fit leaves
    # pilots - 1 complex degrees of freedom per symbol. The estimate error repeats on every visit
    # of a tone, so that part averages over the distinct pilot tones only. The traveling-pilot
    # correction is taken off with the LTF noise, known to 1/sqrt(used tones).
    if plan.width == 1:
        pilot_dof = n_data * DOF_STEP_1MHZ + DOF_PRIOR_1MHZ
    else:
        pilot_dof = n_data * (len(pilot_sets[0]) - 1)
    distinct = len(set(k for pilots in pilot_sets for k in pilots))
    share = (equalized_noise - case.get("data_noise", noise)) / equalized_noise
    excess = (amplitude ** 2 - 1) * share
    gross = 1.0 + excess
    variance = (gross ** 2 / pilot_dof + (amplitude ** 2 * share) ** 2 / distinct
                + excess ** 2 / len(plan.used))
    noise_sigma = 10 * np.log10(1.0 + np.sqrt(variance))
    csi_sigma = 10 * np.log10(1.0 + np.sqrt(1.0 / len(plan.used)))
    return {
        "sfo_ppm": -slope_step * ppm_per_radian,
        "sfo_tolerance_ppm": 4 * sfo_sigma + 2.0,
        "snr_db": 10 * np.log10(snr),
        "noise_tolerance_db": 4 * noise_sigma + 0.5,
        "csi_tolerance_db": 4 * csi_sigma + 0.5,
        "format": FORMAT[case["fmt"]],
        "sig_symbols": 6 if plan.width == 1 else 2,
        "tone": case.get("tone") is not None,
    }


def emit(lines, plan, chains, responses, tones, sym, index, delay, phase, slope, rng, noise, scale,
         interferer=None):
    n_fft = plan.n_fft
    log2 = n_fft.bit_length() - 1
    spectrum = np.zeros((n_fft, chains), dtype=complex)
    for position in range(n_fft):
        b = bit_reverse(position, log2)
        k = b if b < n_fft // 2 else b - n_fft
        fields = [sym, index, b, int(position == 0), int(position == n_fft - 1), 0, log2]
        for chain in range(chains):
            value = 0j
            if k in tones:
                value = (responses[chain][k] * tones[k] * plan.rotation(k)
                         * np.exp(2j * np.pi * k * delay / n_fft)
                         * np.exp(1j * (phase + slope * k)))
            if interferer is not None and k == interferer[0]:
                value += interferer[1]
            value += np.sqrt(noise / 2) * (rng.standard_normal() + 1j * rng.standard_normal())
            value *= scale
            fields += [int(np.clip(np.round(value.real), -32768, 32767)),
                       int(np.clip(np.round(value.imag), -32768, 32767))]
            spectrum[b, chain] = complex(fields[-2], fields[-1])
        for chain in range(chains, 2):
            fields += [0, 0]
        lines.append(" ".join(str(f) for f in fields))
    return spectrum


def build(case, out_dir):
    rng = np.random.default_rng(case["seed"])
    plan = phy.PLANS[case["width"]]
    chains = case["chains"]
    n_fft = plan.n_fft
    faded = case.get("faded_pilot")
    responses = channel(rng, plan, chains, case.get("taps", THREE_TAPS), faded)
    traveling = case.get("traveling", False)
    patterns = case_tables(case)
    error = case["error"]
    ltf_delay = -n_fft / 8 + error
    noise = case["noise"]
    data_noise = case.get("data_noise", noise)
    ppm = case.get("sfo_ppm", SFO_PPM)
    slope_step = -2 * np.pi * ppm * 1e-6 * (n_fft + n_fft // 4) / n_fft
    pilot_sets = []
    symbols = []
    lines = []

    # Add the tone to every symbol with its phase at the symbol's first sample. The two LTF1
    # windows follow each other without a guard interval, every later symbol has one of N/4.
    tone = case.get("tone")

    def send(*arguments):
        interferer = None
        if tone:
            count = len(lines) // n_fft
            start = count * n_fft + max(count - 1, 0) * (n_fft // 4)
            turn = (tone[0] + tone[2]) * start / n_fft
            interferer = (tone[0], tone[1] * np.exp(2j * np.pi * turn))
        return emit(*arguments, interferer=interferer)

    # An equalized tone also carries the noise of the estimate: two LTF symbols averaged (four at
    # 1 MHz), and the (1, 2, 1) / 4 filter keeps 6/16 of that when smoothing is on
    narrow = case["width"] == 1
    estimate_share = (0.25 if narrow else 0.5) * (6.0 / 16.0 if case.get("smoothing", False)
                                                  else 1.0)
    equalized_noise = data_noise + estimate_share * noise
    expected = []
    ltf = dict(plan.ltf)
    training = [send(lines, plan, chains, responses, ltf, SYM[sym], 0, ltf_delay, 0, 0, rng, noise,
                     AMPLITUDE) for sym in ("LTF1A", "LTF1B")]

    # Shift that the estimator finds from the adjacent-tone correlation of the noisy LTF, which
    # moves the later windows
    used = np.array(plan.used)
    estimate = 0.5 * (training[0][used % n_fft] + training[1][used % n_fft])
    estimate = estimate / np.array([plan.ltf[k] for k in plan.used])[:, None]
    row = {k: i for i, k in enumerate(plan.used)}
    correlation = sum(np.sum(estimate[row[k + 1]] * np.conj(estimate[row[k]]))
                      for k in plan.used if k % 2 == 0 and k + 1 in row)
    offset = -int(np.round(np.angle(correlation) * n_fft / (2 * np.pi) + n_fft / 8))
    if narrow and offset < -8:
        offset += 32
    later_delay = -n_fft / 16 + error + offset
    shift = later_delay - ltf_delay
    if narrow:
        training += [send(lines, plan, chains, responses, ltf, SYM[sym], 0, later_delay, 0, 0, rng,
                          noise, AMPLITUDE) for sym in ("LTF1C", "LTF1D")]
    rotations = (1j, 1j) if case["fmt"] == "short" else (1j, 1.0)
    phase = 0.0
    slope = 0.0
    # The CSI is the combined channel power over the LTF noise. The copies of a SIG tone combine
    # to the sum of their CSI, each copy and the sum saturated.
    sig_csi = []
    if narrow:
        for k in plan.used:
            if k not in plan.pilots:
                sig_csi.append(min(sum(abs(r[k]) ** 2 for r in responses) / noise, CSI_MAX))
    else:
        for k in phy.SIG_DATA_TONES:
            copies = [min(sum(abs(r[offset + k]) ** 2 for r in responses) / noise, CSI_MAX)
                      for offset in plan.sig_offsets]
            sig_csi.append(min(sum(copies), CSI_MAX))
    sig_spectra = []
    if narrow:
        rotations = (1.0,) * 6
    for index, rotation in enumerate(rotations):
        if narrow:
            tones, bits = sig_tones_1mhz(plan, rng, index)
            sym = SIG_SYM_1MHZ[index]
        else:
            tones, bits = sig_tones(plan, rng, rotation, faded)
            sym = SYM["SIG1"] + index
        phase += 0.03
        sig_spectra.append((send(lines, plan, chains, responses, tones, sym, 0, later_delay, phase,
                                 0.0, rng, noise, AMPLITUDE), rotation == 1j))
        expected.append(("sig", list(zip([2.0 * b - 1.0 for b in bits], sig_csi))))
    sig_values = iter(sig_reference(case, plan, training, shift, sig_spectra))
    if case["fmt"] == "long":
        training = [send(lines, plan, chains, responses, ltf, SYM[sym], 0, later_delay, phase, 0,
                         rng, noise, AMPLITUDE) for sym in ("DLTF", "SIGB")]
        shift = 0.0
        phase = 0.0
    for n in range(case["n_data"]):
        tones, values, data, pilots = data_tones(plan, rng, n, traveling, patterns)
        pilot_sets.append(list(pilots))
        phase += case.get("drift", PHASE_DRIFT)
        slope += slope_step
        symbols.append((send(lines, plan, chains, responses, tones, SYM["DATA"], n, later_delay, phase,
                             slope, rng, data_noise, AMPLITUDE), values))
        power = [sum(abs(r[k]) ** 2 for r in responses) for k in data]
        snr = [p / equalized_noise for p in power]
        # The beat's CSI: the tone's inverse noise, saturated
        weight = [min(p / equalized_noise, CSI_MAX) for p in power]
        expected.append(("data", list(zip(values, snr, weight))))
    with open(os.path.join(out_dir, f"{case['name']}.tones"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    results, tone_csi = reference(case, plan, training, shift, symbols, patterns)

    # Expected beats in interleaver column order, data beats with the reference CSI in Q10.6 LSB
    rows = []
    data_index = 0
    for kind, values in expected:
        if kind == "sig":
            columns = 8 if narrow else 16
            order = [3 * c + b for b in range(3) for c in range(columns)]
            model = next(sig_values)
            for t in order:
                value, csi = values[t]
                rows.append(f"sig {value:.6f} 0 {csi:.3f} {model[t].real:.6f} "
                            f"{model[t].imag:.6f}")
        else:
            rho = {1: 3, 2: 4, 4: 6, 8: 9}[case["width"]]
            columns = plan.n_columns
            order = [rho * c + b for b in range(rho) for c in range(columns)]
            if case.get("ldpc", False):
                # LDPC tone mapper: point k on data tone D_TM (k mod (N_SD / D_TM)) + k D_TM / N_SD
                order = list(ldpc.tone_map(plan.n_data, ldpc.D_TM[plan.width]))
            for t in order:
                value, snr, weight = values[t]
                csi = tone_csi[data_index][t] * CSI_ONE
                rows.append(f"data {value.real:.6f} {value.imag:.6f} {snr:.3f} {weight:.3f} "
                            f"{csi:.3f}")
            data_index += 1
    with open(os.path.join(out_dir, f"{case['name']}.expected"), "w") as handle:
        handle.write("\n".join(rows) + "\n")
    smoothing = case.get("smoothing", False)
    sig_smoothing = case.get("sig_smoothing", smoothing)
    with open(os.path.join(out_dir, f"{case['name']}.config"), "w") as handle:
        handle.write(f"{chains} {offset} {case['n_data']} {FORMAT[case['fmt']]} "
                     f"{len(lines)} {int(traveling)} {int(smoothing)} {int(sig_smoothing)} "
                     f"{int(case.get('ldpc', False))}\n")
    with open(os.path.join(out_dir, f"{case['name']}.patterns"), "w") as handle:
        for width_code in range(4):
            listed = patterns.tp_patterns[width_code]
            handle.write(f"{width_code} {len(listed)}\n")
            for pattern in listed:
                padded = list(pattern) + [0] * (8 - len(pattern))
                handle.write(" ".join(str(k) for k in padded) + "\n")
    with open(os.path.join(out_dir, f"{case['name']}.limits"), "w") as handle:
        json.dump(dict(limits(case, plan, responses, pilot_sets, slope_step, noise,
                              equalized_noise),
                       offset=offset, **results), handle)
    print(f"gen: {case['name']}: {len(lines)} tones, {len(rows)} expected beats, offset {offset}")


def main():
    out_dir = sys.argv[1]
    mutant = "--mutant" in sys.argv[2:]
    os.makedirs(out_dir, exist_ok=True)
    for case in CASES:
        if mutant and case["name"] in MUTANT_DATA_SYMBOLS:
            case = dict(case, n_data=MUTANT_DATA_SYMBOLS[case["name"]])
        build(case, out_dir)
    with open(os.path.join(out_dir, "eq_cases.list"), "w") as handle:
        handle.write("\n".join(case["name"] for case in CASES) + "\n")


if __name__ == "__main__":
    main()
