#!/usr/bin/env python3
"""Compare the equalized beats and the status of the chest and eq bench with what gen.py sent."""

import json
import os
import sys

import numpy as np

# Quantization noise that the fixed-point formats may add to a unit tone, the FFT's own SQNR
FIXED_POINT_FLOOR_DB = -60.0
# Fixed-point error allowed against the floating-point rule: the noise scale and the data CSI
# that carries it, and for the SNR the base-2 logarithms and the Q6.2 rounding
SCALE_ROUNDING_DB = 0.2
SNR_ROUNDING_DB = 0.3
# Rounding of the CSI to Q10.6 has no bias, so on weak tones, where the other fixed-point errors
# are far below one LSB, the mean difference to the floating-point CSI stays within a quarter LSB
ROUNDING_TONE_LSB = 256
ROUNDING_TONES = 100
ROUNDING_BIAS_LSB = 0.25
# The common phase of a SIG symbol follows the model's rule on the same tones to within the
# fixed-point error of the equalized pilots and of the CORDIC, far below this
SIG_PHASE_LIMIT_DEG = 1.0
# Noise scale of the status log, read inside the equalizer, with 24 fraction bits
NOISE_SCALE_ONE = float(1 << 24)
CSI_ONE = 64.0
CSI_MAX = 65535
# The fitted slopes follow the model's rule to within the fixed-point error of the pilot angles
SFO_RULE_PPM = 2.0
# rxv_sfo saturates at the limits of Q8.8
SFO_LIMIT_PPM = 32767 / 256.0


def read_status(out_dir, name):
    status = {"offset": [], "format": [], "quality": [], "scale": []}
    path = os.path.join(out_dir, f"{name}.status")
    if not os.path.exists(path):
        return None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] not in status:
            raise ValueError(f"{path}: unparsed line '{line.strip()}'")
        status[fields[0]].append([int(value) for value in fields[1:]])
    return status


def fail(name, text):
    print(f"check: {name}: FAIL {text}")
    return 1


def check(out_dir, name):
    limits = json.load(open(os.path.join(out_dir, f"{name}.limits")))
    expected = [line.split() for line in open(os.path.join(out_dir, f"{name}.expected"))]
    out_path = os.path.join(out_dir, f"{name}.out")
    if not os.path.exists(out_path):
        return fail(name, "no output file")
    got = [line.split() for line in open(out_path)]
    status = read_status(out_dir, name)
    if status is None:
        return fail(name, "no status file")
    failures = 0
    if len(got) != len(expected):
        return fail(name, f"{len(got)} beats, expected {len(expected)}")

    # Noise scale of each data symbol as logged
    noise_scales = {}
    for index, value in status["scale"]:
        noise_scales.setdefault(index, []).append(value / NOISE_SCALE_ONE)

    # Walk the beats: SIG decisions, data EVM, and the noise that the data CSI implies
    sig_errors = 0
    error_power = []
    noise_alone = []
    last_symbol = max(int(have[6]) for want, have in zip(expected, got) if want[0] == "data")
    noise_ratio = []
    sig_csi_ratio = []
    sig_csi_zero = 0
    sig_phase = {}
    csi_difference = []
    csi_rule = []
    for want, have in zip(expected, got):
        re = int(have[0]) / 4096.0
        im = int(have[1]) / 4096.0
        csi = int(have[2]) / CSI_ONE
        sig_mode = int(have[3])
        if want[0] == "sig":
            if sig_mode != 1:
                failures += fail(name, "SIG beat without sig_mode")
            if np.sign(re) != np.sign(float(want[1])) or abs(im) > abs(re):
                sig_errors += 1
            if len(want) > 5:
                model = complex(float(want[4]), float(want[5]))
                symbol = int(have[5])
                sig_phase[symbol] = sig_phase.get(symbol, 0j) + complex(re, im) * np.conj(model)
            if csi == 0:
                sig_csi_zero += 1
            else:
                sig_csi_ratio.append(10 * np.log10(csi / float(want[3])))
            continue
        if sig_mode != 0:
            failures += fail(name, "data beat with sig_mode")
        target = complex(float(want[1]), float(want[2]))
        error_power.append(abs(complex(re, im) - target) ** 2)
        symbol_scales = noise_scales.get(int(have[6]), [])
        symbol_scale = symbol_scales[-1] if symbol_scales else 0.0
        if 0 < float(want[5]) < ROUNDING_TONE_LSB:
            csi_difference.append(int(have[2]) - float(want[5]) * symbol_scale)
        noise_alone.append(1.0 / float(want[3]))
        if int(have[6]) == last_symbol:
            if csi > 0:
                noise_ratio.append(10 * np.log10(csi / float(want[4])))
            expected_csi = min(float(want[5]) * symbol_scale, CSI_MAX)
            if csi > 0 and expected_csi > 0:
                csi_rule.append(10 * np.log10(int(have[2]) / expected_csi))
    evm = 10 * np.log10(np.mean(error_power)) if error_power else 0.0
    floor = 10 * np.log10(np.mean(noise_alone)) if noise_alone else 0.0
    model = limits["model_evm_db"]
    # Quantization noise can at most add its RMS amplitude to the RMS error
    evm_limit = 20 * np.log10(10 ** (model / 20) + 10 ** (FIXED_POINT_FLOOR_DB / 20))
    print(f"check: {name}: {len(got)} beats, SIG bit errors {sig_errors}, data EVM {evm:.2f} dB "
          f"against {model:.2f} dB from the model's equalizer (limit {evm_limit:.2f} dB, the "
          f"added noise alone gives {floor:.2f} dB)")
    if sig_errors:
        failures += fail(name, "SIG decisions")

    # Common phase of each SIG symbol against the model's, the angle of the weighted pilot sum
    if len(sig_phase) != limits["sig_symbols"]:
        failures += fail(name, f"SIG phase compared on {len(sig_phase)} SIG symbols, expected "
                         f"{limits['sig_symbols']}")
    for symbol, product in sorted(sig_phase.items()):
        difference = float(np.degrees(np.angle(product)))
        print(f"check: {name}: SIG symbol {symbol} common phase against the model's rule "
              f"{difference:+.3f} degrees (limit +/-{SIG_PHASE_LIMIT_DEG:.1f})")
        if abs(difference) > SIG_PHASE_LIMIT_DEG:
            failures += fail(name, f"SIG symbol {symbol} common phase")

    # SIG copies combine to the saturated sum of their CSI. A tone raises the LTF noise, so a case
    # with a tone checks only that no SIG beat has a CSI of 0.
    tone = limits["tone"]
    sig_tolerance = limits["csi_tolerance_db"]
    if sig_csi_zero:
        failures += fail(name, f"{sig_csi_zero} SIG beats with CSI 0")
    if sig_csi_ratio:
        sig_ratio = float(np.median(sig_csi_ratio))
        print(f"check: {name}: SIG CSI against the combined copies {sig_ratio:+.2f} dB "
              f"(limit +/-{sig_tolerance:.2f} dB)")
        if abs(sig_ratio) > sig_tolerance and not tone:
            failures += fail(name, "SIG CSI does not match the combined copies")
    if evm > evm_limit:
        failures += fail(name, f"EVM above the model's with the fixed-point floor")

    # The quantization floor adds to the noise that the pilots measure
    floor_share = 10 * np.log10(1 + 10 ** ((limits["snr_db"] + FIXED_POINT_FLOOR_DB) / 10))

    # The CSI of a data beat is the estimator's CSI times the noise scale of its symbol
    if not csi_rule:
        failures += fail(name, "no data beat with a CSI on the last symbol")
    else:
        rule_ratio = float(np.median(csi_rule))
        rule_limit = SCALE_ROUNDING_DB + floor_share
        print(f"check: {name}: data CSI against the model's CSI times the noise scale "
              f"{rule_ratio:+.2f} dB (limit +/-{rule_limit:.2f} dB)")
        if abs(rule_ratio) > rule_limit:
            failures += fail(name, "data CSI is not the CSI times the noise scale")

    # Rounding of the CSI on weak tones
    if len(csi_difference) >= ROUNDING_TONES:
        bias = float(np.mean(csi_difference))
        print(f"check: {name}: CSI against the floating-point CSI on {len(csi_difference)} tones "
              f"below {ROUNDING_TONE_LSB} LSB, mean {bias:+.3f} LSB "
              f"(limit +/-{ROUNDING_BIAS_LSB} LSB)")
        if abs(bias) > ROUNDING_BIAS_LSB:
            failures += fail(name, "CSI rounding")
    else:
        print(f"check: {name}: CSI rounding not checked, {len(csi_difference)} tones below "
              f"{ROUNDING_TONE_LSB} LSB and {ROUNDING_TONES} needed")

    # Timing offset and format, once each
    offsets = [value[0] for value in status["offset"]]
    print(f"check: {name}: timing offset {offsets}, expected {limits['offset']}")
    if offsets != [limits["offset"]]:
        failures += fail(name, "timing offset")
    formats = [value[0] for value in status["format"]]
    print(f"check: {name}: format {formats}, expected {limits['format']}")
    if formats != [limits["format"]]:
        failures += fail(name, "format")

    # A tone on a pilot raises the noise that the pilots measure above the added noise, so those
    # cases are held to the floating-point rule alone
    if tone:
        print(f"check: {name}: SIG CSI, data CSI, SNR and SFO not compared with the added noise "
              f"and the channel, because the tone adds to the noise that the LTF and the pilots "
              f"measure")

    # Weight on the last data symbol: the CSI must match the tone's inverse noise, saturated
    tolerance = limits["noise_tolerance_db"]
    if not noise_ratio:
        failures += fail(name, "no data beat with a CSI on the last symbol")
    elif not tone:
        ratio = float(np.median(noise_ratio))
        print(f"check: {name}: data CSI against the tone's inverse noise, saturated, "
              f"{ratio:+.2f} dB (limit +/-{tolerance:.2f} dB)")
        if abs(ratio) > tolerance:
            failures += fail(name, "data CSI does not match the added noise")

    # Noise scale of the last data symbol against the rule
    scales = [value[1] for value in status["scale"] if value[0] == last_symbol]
    if len(scales) != 1:
        failures += fail(name, f"{len(scales)} noise scales logged for the last data symbol, "
                         f"expected 1")
    else:
        noise_scale = scales[0] / NOISE_SCALE_ONE
        scale_limit = SCALE_ROUNDING_DB + floor_share
        if noise_scale <= 0:
            failures += fail(name, f"noise scale {noise_scale} on the last data symbol")
        else:
            scale_error = 10 * np.log10(noise_scale / limits["reference_scale"])
            print(f"check: {name}: noise scale {noise_scale:.6f} against the floating-point rule "
                  f"{scale_error:+.2f} dB (limit +/-{scale_limit:.2f} dB)")
            if abs(scale_error) > scale_limit:
                failures += fail(name, "scale does not follow the rule")

    # SNR and SFO at the end of the data
    if len(status["quality"]) != 1:
        failures += fail(name, f"{len(status['quality'])} quality reports, expected 1")
    else:
        snr = status["quality"][0][0] / 4.0
        sfo = status["quality"][0][1] / 256.0
        print(f"check: {name}: SNR {snr:.2f} dB, expected {limits['snr_db']:.2f} "
              f"(limit +/-{tolerance:.2f} dB), floating-point rule {limits['reference_snr_db']:.2f} dB "
              f"(limit +/-{SNR_ROUNDING_DB + floor_share:.2f} dB)")
        if abs(snr - limits["snr_db"]) > tolerance and not tone:
            failures += fail(name, "SNR")
        if abs(snr - limits["reference_snr_db"]) > SNR_ROUNDING_DB + floor_share:
            failures += fail(name, "SNR does not follow the rule")
        sfo_tolerance = limits["sfo_tolerance_ppm"]
        print(f"check: {name}: SFO {sfo:.2f} ppm, expected {limits['sfo_ppm']:.2f} "
              f"(limit +/-{sfo_tolerance:.2f} ppm)")
        if abs(sfo - limits["sfo_ppm"]) > sfo_tolerance and not tone:
            failures += fail(name, "SFO")
        sfo_rule = float(np.clip(limits["reference_sfo_ppm"], -SFO_LIMIT_PPM, SFO_LIMIT_PPM))
        print(f"check: {name}: SFO against the floating-point rule {sfo - sfo_rule:+.2f} ppm "
              f"(limit +/-{SFO_RULE_PPM:.1f} ppm)")
        if abs(sfo - sfo_rule) > SFO_RULE_PPM:
            failures += fail(name, "SFO does not follow the rule")
    return failures


def main():
    out_dir = sys.argv[1]
    names = [line.strip() for line in open(os.path.join(out_dir, "eq_cases.list")) if line.strip()]
    failed = 0
    for name in names:
        try:
            failures = check(out_dir, name)
        except (OSError, ValueError, IndexError) as error:
            failures = fail(name, f"unreadable result ({error})")
        failed += 1 if failures else 0
    print(f"check: {len(names) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
