#!/usr/bin/env python3
"""Write the Viterbi bench's code streams and the reference model's decisions."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from kdmodel import coding  # noqa: E402

SEED = 20240611
LLR_GAIN = 8.0
LLR_LIMIT = 31
SIG_STEPS = 48
SIG_1M_STEPS = 36
SIG_1M = 2
TAIL_STEPS = 6
RATES = {0: (1, 2), 1: (2, 3), 2: (3, 4), 3: (5, 6)}

# Noise levels as Eb/N0 in dB: exact streams must match bit for bit
SNR_HIGH = 8.0
SNR_MID = 3.0
SNR_LOW = 1.0

# Abort kinds
ABORT_NONE = 0
ABORT_FLUSH = 1
ABORT_RESET = 2

# Pacing: 0 full rate, 1 random counts, gaps and enable drops
PACE_FULL = 0
PACE_RANDOM = 1


def make_stream(rng, sig, n_data_bits, n_end, pad, rate_code, snr_db):
    """Encode random bits and return (info bits, depunctured LLR pairs, punctured LLRs)."""
    n_info = n_end - TAIL_STEPS
    info = rng.integers(0, 2, n_info, dtype=np.uint8)
    tail = np.zeros(TAIL_STEPS, dtype=np.uint8)
    extra = rng.integers(0, 2, pad, dtype=np.uint8)
    bits = np.concatenate([info, tail, extra])
    coded = coding.conv_encode(bits)
    rate = RATES[rate_code]
    mask = coding.puncture_mask(rate, len(bits))
    kept = coded[mask]
    rate_value = rate[0] / rate[1]
    ebn0 = 10.0 ** (snr_db / 10.0)
    sigma = np.sqrt(1.0 / (2.0 * rate_value * ebn0))
    received = (2.0 * kept - 1.0) + sigma * rng.standard_normal(len(kept))
    soft = np.clip(np.round(received * LLR_GAIN), -LLR_LIMIT, LLR_LIMIT).astype(np.int64)
    pairs = np.zeros(2 * len(bits), dtype=np.int64)
    pairs[mask] = soft
    return info, pairs.reshape(-1, 2), soft, mask


def expected_decisions(soft, mask, rate_code, n_end):
    """Model decisions over the terminated part, model sign convention is inverted."""
    kept_in_end = int(mask[: 2 * n_end].sum())
    model_llrs = -soft[:kept_in_end]
    return coding.viterbi_decisions(model_llrs, rate=RATES[rate_code], n_bits=n_end,
                                    terminated=True)


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    streams = []

    def add(name, sig, n_data_bits, rate_code, snr_db, exact, pad=0, n_end=None,
            pace=PACE_RANDOM, abort=ABORT_NONE, abort_at=0):
        if sig:
            n_end = SIG_1M_STEPS if sig == SIG_1M else SIG_STEPS
            n_out = n_end
        else:
            if n_end is None:
                n_end = n_data_bits + TAIL_STEPS
            n_out = n_end - TAIL_STEPS
        info, pairs, soft, mask = make_stream(rng, sig, n_out, n_end, pad, rate_code, snr_db)
        decided = expected_decisions(soft, mask, rate_code, n_end)
        streams.append(dict(name=name, sig=sig, n_out=n_out, n_end=n_end, pairs=pairs,
                            expected=decided[:n_out], truth=info[:n_out] if not sig
                            else np.concatenate([info, np.zeros(TAIL_STEPS, np.uint8)]),
                            exact=exact, pace=pace, abort=abort, abort_at=abort_at,
                            rate=rate_code, snr=snr_db))

    # Directed and random streams
    add("sig_high", True, 0, 0, SNR_HIGH, True, pace=PACE_FULL)
    add("data_r12_high", False, 8 + 8 * 40, 0, SNR_HIGH, True, pad=37)
    add("sig_mid", True, 0, 0, SNR_MID, True)
    add("data_r23_mid_odd", False, 0, 1, SNR_MID, True, n_end=585, pad=0)
    add("data_r34_mid_odd", False, 0, 2, SNR_MID, True, n_end=1053, pad=0)
    add("data_r56_full_rate", False, 8 + 8 * 390, 3, SNR_HIGH, True, pad=70, pace=PACE_FULL)
    add("data_short", False, 16, 0, SNR_HIGH, True, pad=9)
    add("data_flush_abort", False, 8 + 8 * 100, 0, SNR_HIGH, True, abort=ABORT_FLUSH,
        abort_at=500)
    add("sig_after_flush", True, 0, 0, SNR_HIGH, True)
    add("data_reset_abort", False, 8 + 8 * 100, 2, SNR_HIGH, True, abort=ABORT_RESET,
        abort_at=420)
    add("data_after_reset", False, 8 + 8 * 30, 2, SNR_HIGH, True, pad=5, pace=PACE_FULL)
    add("data_r12_low", False, 8 + 8 * 250, 0, SNR_LOW, False, pad=11)
    add("data_r56_low", False, 8 + 8 * 250, 3, SNR_LOW + 2.5, False, pad=11)
    add("data_r34_low", False, 8 + 8 * 250, 2, SNR_LOW + 1.5, False, pad=11)

    # Sweep end alignments at full rate for the final flush time
    for offset in range(0, 96, 7):
        add(f"flush_sweep_{offset}", False, 0, 3, SNR_HIGH, True, n_end=400 + offset,
            pad=12, pace=PACE_FULL)
    for count in range(3):
        add(f"sig_full_rate_{count}", True, 0, 0, SNR_HIGH, True, pace=PACE_FULL)

    # 36-bit SIG of 1 MHz, six symbols of six steps, then the 48-bit SIG and data after it
    add("sig_1m_high", SIG_1M, 0, 0, SNR_HIGH, True, pace=PACE_FULL)
    add("sig_1m_mid", SIG_1M, 0, 0, SNR_MID, True)
    add("sig_after_1m", True, 0, 0, SNR_HIGH, True)
    add("sig_1m_low", SIG_1M, 0, 0, SNR_LOW, False)
    add("data_after_1m", False, 8 + 8 * 20, 0, SNR_HIGH, True, pad=3)
    add("sig_1m_full_rate", SIG_1M, 0, 0, SNR_MID, True, pace=PACE_FULL)

    with open(build / "vit_streams.txt", "w") as handle:
        handle.write(f"{len(streams)}\n")
        for index, stream in enumerate(streams):
            tag = (index % 15) + 1
            pairs = stream["pairs"]
            handle.write(f"{index} {int(stream['sig'])} {tag} {stream['n_out']} "
                         f"{stream['n_end']} {len(pairs)} {stream['pace']} {stream['abort']} "
                         f"{stream['abort_at']} {int(stream['exact'])}\n")
            for a, b in pairs:
                handle.write(f"{a} {b}\n")
            bits = "".join(str(int(bit)) for bit in stream["expected"])
            handle.write(f"{bits}\n")

    with open(build / "vit_reference.txt", "w") as handle:
        for index, stream in enumerate(streams):
            handle.write(f"{index} {stream['name']} {int(stream['exact'])} {stream['rate']} "
                         f"{stream['snr']} "
                         f"{''.join(str(int(b)) for b in stream['expected'])} "
                         f"{''.join(str(int(b)) for b in stream['truth'])}\n")

    print(f"gen: wrote {len(streams)} streams to {build / 'vit_streams.txt'}")


if __name__ == "__main__":
    main()
