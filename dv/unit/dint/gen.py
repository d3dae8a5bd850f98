#!/usr/bin/env python3
"""Write tones of encoded PPDUs and the expected LLRs, code steps and bits for the chain bench."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from kdmodel import coding, phy  # noqa: E402

SEED = 5150
SIG_BITS = 48
SIG_1M_BITS = 36
SIG_1M_SYMBOLS = (2, 3, 10, 11, 12, 13)
BLOCK = 12
TAIL_BITS = 6
EQ_ONE = 4096
EQ_LIMIT = 32767
RATE_CODE = {(1, 2): 0, (2, 3): 1, (3, 4): 2, (5, 6): 3}
WIDTH_CODE = {2: 0, 4: 1, 8: 2, 1: 4}
MODULATION_CODE = {1: 0, 2: 1, 4: 2, 6: 3, 8: 4}
ROWS_PER_COLUMN = {2: 4, 4: 6, 8: 9, 1: 3}

# Demapper arithmetic: spacing per constellation and thresholds, Q3.12
SPACING = {1: 4096, 2: 2896, 4: 1295, 6: 632, 8: 314}
EDGE_16QAM = 2591
OUTER_64QAM, INNER_64QAM = 2528, 1264
OUTER_256QAM, MIDDLE_256QAM, INNER_256QAM = 2513, 1257, 628
WEIGHT_SHIFT = 7
WEIGHT_LIMIT = (1 << 19) - 1
LLR_SHIFT = 20
LLR_LIMIT = 31

# Streams per chain: (width MHz, MCS, PSDU bytes)
CHAINS = {
    "ap": [(2, 0, 12), (8, 9, 60), (4, 5, 40), (8, 3, 30), (2, 7, 50), (4, 2, 25), (8, 0, 9),
           (8, 6, 70), (8, 8, 45), (1, 10, 9), (1, 0, 14), (1, 1, 20), (1, 3, 25), (2, 1, 10),
           (1, 5, 30), (1, 7, 35), (1, 8, 40), (1, 10, 3)],
    "sta": [(2, 0, 12), (4, 7, 40), (2, 5, 30), (4, 3, 20), (2, 2, 25), (4, 1, 15), (1, 10, 6),
            (1, 2, 16), (4, 0, 8), (1, 4, 24), (1, 6, 30), (1, 7, 20), (1, 10, 2)],
}


def axis_metrics(level, bits_per_axis):
    """Piecewise-linear metrics of one axis, integer Q3.12."""
    magnitude = abs(level)
    if bits_per_axis == 1:
        return [level]
    if bits_per_axis == 2:
        return [level, EDGE_16QAM - magnitude]
    if bits_per_axis == 3:
        outer = magnitude - OUTER_64QAM
        return [level, -outer, INNER_64QAM - abs(outer)]
    outer = magnitude - OUTER_256QAM
    middle = abs(outer) - MIDDLE_256QAM
    return [level, -outer, -middle, INNER_256QAM - abs(middle)]


def demap(re, im, csi, bits):
    """Expected LLRs of one tone, written from the unit's documented arithmetic."""
    weight = (SPACING[bits] * csi) >> WEIGHT_SHIFT
    weight = min(weight, WEIGHT_LIMIT)
    if bits == 1:
        metrics = [re]
    elif bits == 2:
        metrics = [re, im]
    else:
        half = bits // 2
        metrics = axis_metrics(re, half) + axis_metrics(im, half)
    llrs = []
    for metric in metrics:
        value = (metric * weight + (1 << (LLR_SHIFT - 1))) >> LLR_SHIFT
        llrs.append(max(-LLR_LIMIT, min(LLR_LIMIT, value)))
    return llrs


def exact_maxlog(value, bits, csi):
    """Float max-log LLR, positive for bit 1, twice natural units."""
    points, labels = phy.constellation(bits)
    distance = np.abs(value - points) ** 2
    return [2 * csi * (distance[labels[:, b] == 0].min() - distance[labels[:, b] == 1].min())
            for b in range(bits)]


def column_order(n_columns, rows_per_column):
    return [c * rows_per_column + b for b in range(rows_per_column) for c in range(n_columns)]


def combine(llrs):
    """Add the masked copy to the first block and halve the sum, rounding away from zero."""
    llrs = np.asarray(llrs, dtype=np.int64)
    sign = 1 - 2 * phy.REPETITION_MASK.astype(np.int64)
    total = llrs[:BLOCK] + sign * llrs[BLOCK:]
    return (total + (total > 0)) >> 1


def quantize(value):
    return int(max(-EQ_LIMIT, min(EQ_LIMIT, round(value * EQ_ONE))))


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.tones = []
        self.llrs = []
        self.steps = []
        self.bits = []
        self.exact_error = []
        self.symbols = 0

    def symbol(self, interleaved, bits, order, sig, tag, data_index, rate_code, symbol_type,
               narrow=False, repeat=None):
        points, labels = phy.constellation(bits)
        weights = 1 << np.arange(bits - 1, -1, -1)
        n_tones = len(interleaved) // bits
        self.symbols += 1
        per_tone = np.zeros((n_tones, bits), dtype=np.int64)
        for position, tone in enumerate(order):
            label = interleaved[tone * bits:(tone + 1) * bits]
            point = points[int(label @ weights)]
            noise = 0.01 * (self.rng.standard_normal() + 1j * self.rng.standard_normal())
            value = point + noise
            re, im = quantize(value.real), quantize(value.imag)
            csi = int(self.rng.integers(40, 5000))
            last = int(position == len(order) - 1)
            self.tones.append(f"{re} {im} {csi} {MODULATION_CODE[bits]} {int(sig)} {last} "
                              f"{symbol_type} {data_index} {tag} {WIDTH_CODE[1] if narrow else 0}")
            llrs = demap(re, im, csi, bits)
            if repeat is None:
                self.llrs.append(f"{bits} " + " ".join(str(v) for v in llrs))
            reference = exact_maxlog(complex(re, im) / EQ_ONE, bits, csi / 64)
            for got, want in zip(llrs, reference):
                if abs(want) < LLR_LIMIT:
                    self.exact_error.append(abs(got - want))
            per_tone[tone] = llrs

        # The demapper sends one combined LLR per tone of the second copy
        if repeat is not None:
            code_order = per_tone.reshape(-1)[repeat]
            self.llrs += [f"1 {value}" for value in combine(code_order)]
        return per_tone.reshape(-1)

    def stream(self, code_llrs, rate, n_steps):
        mask = coding.puncture_mask(rate, n_steps)
        full = np.zeros(2 * n_steps, dtype=np.int64)
        full[mask] = code_llrs[: int(mask.sum())]
        for step in range(n_steps):
            self.steps.append(f"{full[2 * step]} {full[2 * step + 1]}")


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    for chain, cases in CHAINS.items():
        writer = Writer(rng)
        contexts = []
        for number, (width, mcs, n_bytes) in enumerate(cases):
            tag = number % 15 + 1

            if width == 1:
                # SIG: 36 bits terminated, six MCS 10 symbols of the 8 by 3 interleaver
                sig_info = rng.integers(0, 2, SIG_1M_BITS - TAIL_BITS, dtype=np.uint8)
                sig_bits = np.concatenate([sig_info, np.zeros(TAIL_BITS, np.uint8)])
                sig_coded = coding.conv_encode(sig_bits)
                sig_order = column_order(8, 3)
                sig_map = phy.interleave_map(2 * BLOCK, 1, 8)
                sig_code_llrs = []
                for symbol, symbol_type in enumerate(SIG_1M_SYMBOLS):
                    block = phy.repeat_block(sig_coded[BLOCK * symbol:BLOCK * (symbol + 1)])
                    interleaved = np.zeros(2 * BLOCK, dtype=np.uint8)
                    interleaved[sig_map] = block
                    tone_llrs = writer.symbol(interleaved, 1, sig_order, True, tag, 0, 0,
                                              symbol_type, narrow=True, repeat=sig_map)
                    sig_code_llrs.append(combine(tone_llrs[sig_map]))
                writer.stream(np.concatenate(sig_code_llrs), (1, 2), SIG_1M_BITS)
            else:
                # SIG: 48 bits terminated, two BPSK symbols of the 16 by 3 interleaver
                sig_info = rng.integers(0, 2, SIG_BITS - TAIL_BITS, dtype=np.uint8)
                sig_bits = np.concatenate([sig_info, np.zeros(TAIL_BITS, np.uint8)])
                sig_coded = coding.conv_encode(sig_bits)
                sig_order = column_order(16, 3)
                sig_code_llrs = []
                for symbol in range(2):
                    block = sig_coded[48 * symbol:48 * (symbol + 1)]
                    interleaved = np.zeros(48, dtype=np.uint8)
                    interleaved[phy.sig_interleave_map()] = block
                    tone_llrs = writer.symbol(interleaved, 1, sig_order, True, tag, 0, 0,
                                              2 + symbol)
                    sig_code_llrs.append(tone_llrs[phy.sig_interleave_map()])
                writer.stream(np.concatenate(sig_code_llrs), (1, 2), SIG_BITS)
            writer.bits.append("".join(str(b) for b in sig_bits))

            # Data: SERVICE and PSDU bits, tail, pad to whole symbols
            bits_per_tone, n_cbps, n_dbps, rate = phy.mcs_params(width, mcs)
            n_data_bits = 8 + 8 * n_bytes
            n_sym = -(-(n_data_bits + TAIL_BITS) // n_dbps)
            info = rng.integers(0, 2, n_data_bits, dtype=np.uint8)
            pad = n_sym * n_dbps - n_data_bits - TAIL_BITS
            data = np.concatenate([info, np.zeros(TAIL_BITS, np.uint8),
                                   rng.integers(0, 2, pad, dtype=np.uint8)])
            coded = coding.puncture(coding.conv_encode(data), rate)
            plan = phy.PLANS[width]
            copies = phy.repetition(width, mcs)
            n_air = n_cbps * copies
            interleave = phy.interleave_map(n_air, bits_per_tone, plan.n_columns)
            order = column_order(plan.n_columns, ROWS_PER_COLUMN[width])
            code_llrs = []
            for symbol in range(n_sym):
                block = coded[n_cbps * symbol:n_cbps * (symbol + 1)]
                if copies == 2:
                    block = phy.repeat_block(block)
                interleaved = np.zeros(n_air, dtype=np.uint8)
                interleaved[interleave] = block
                tone_llrs = writer.symbol(interleaved, bits_per_tone, order, False, tag, symbol,
                                          RATE_CODE[rate], 7, narrow=width == 1,
                                          repeat=interleave if copies == 2 else None)
                if copies == 2:
                    code_llrs.append(combine(tone_llrs[interleave]))
                else:
                    code_llrs.append(tone_llrs[interleave])
            writer.stream(np.concatenate(code_llrs), rate, n_sym * n_dbps)
            writer.bits.append("".join(str(b) for b in info))
            contexts.append(f"{tag} {WIDTH_CODE[width]} {RATE_CODE[rate]} "
                            f"{MODULATION_CODE[bits_per_tone]} {n_data_bits} "
                            f"{2 * 48 + n_sym * len(order)} {mcs}")

        (build / f"{chain}_tones.txt").write_text(
            f"{len(cases)}\n" + "\n".join(contexts) + "\n" + f"{len(writer.tones)}\n" +
            "\n".join(writer.tones) + "\n")
        (build / f"{chain}_llrs.txt").write_text(
            f"{len(writer.llrs)}\n" + "\n".join(writer.llrs) + "\n")
        (build / f"{chain}_steps.txt").write_text(
            f"{len(writer.steps)} {writer.symbols}\n" + "\n".join(writer.steps) + "\n")
        (build / f"{chain}_bits.txt").write_text(
            f"{len(writer.bits)}\n" + "\n".join(writer.bits) + "\n")
        errors = np.array(writer.exact_error)
        print(f"gen {chain}: {len(cases)} PPDUs, {len(writer.tones)} tones, "
              f"{len(writer.llrs)} demapper beats, "
              f"{len(writer.steps)} code steps; fixed-point LLR minus exact max-log where "
              f"unsaturated: mean {errors.mean():.2f}, max {errors.max():.1f}")


if __name__ == "__main__":
    main()
