#!/usr/bin/env python3
"""Write the gain loop's burst scenario into the build folder."""

import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from kdmodel import channel, mac, tables, tx  # noqa: E402

WIDTH = 2
LAG = 16
STF_SAMPLES = 10 * LAG
# Antenna power of a unit-power signal, dB over 1 LSB squared at gain index 64 (-15 dBFS per rail)
UNIT_DB = 10 * np.log10(2 * (2048 * 10 ** (-15 / 20)) ** 2)
# Freeze this many samples after the STF, about the detector's latency
FREEZE_DELAY = 24

# Noise level, noise samples before the burst, burst level and label
SCENARIO = [
    (UNIT_DB - 40, 6000, UNIT_DB, "40 dB over the noise after a long noise stretch"),
    (UNIT_DB - 40, 960, UNIT_DB, "second burst after a 960-sample gap"),
    (UNIT_DB - 40, 64, UNIT_DB - 25, "weak burst 64 samples after a strong one"),
    (UNIT_DB - 40, 96, UNIT_DB, "back-to-back, 96-sample gap"),
    (UNIT_DB - 40, 96, UNIT_DB - 10, "back-to-back, 96-sample gap, 30 dB over the noise"),
    (UNIT_DB - 20, 6000, UNIT_DB, "20 dB over noise at -35 dBFS"),
]
TAIL_SAMPLES = 1200


def burst(table, index):
    """One S1G_SHORT MCS 0 PPDU of unit power."""
    frame = mac.frame_with_length("02:00:00:00:00:01", "02:00:00:00:00:10", 40, index, 16 * index)
    ppdu = tx.Ppdu(width=WIDTH, mcs=0, id=0x05A, psdu=frame, seed=0x21 + index)
    return tx.transmit(ppdu, table)


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(31)
    table = tables.load()

    pieces = []
    freeze = []
    data = []
    bursts = []
    position = 0
    for index, (noise_db, gap, level_db, label) in enumerate(SCENARIO):
        noise_power = 10 ** (noise_db / 10)
        pieces.append(channel.noise(rng, gap, noise_power))
        freeze.append(np.zeros(gap, dtype=int))
        data.append(np.zeros(gap, dtype=int))
        position += gap

        # Place the burst in noise, freeze after its STF, data phase from its data
        result = burst(table, index)
        length = len(result.samples)
        signal = result.samples * 10 ** (level_db / 20) + channel.noise(rng, length, noise_power)
        pieces.append(signal)
        flags = np.zeros(length, dtype=int)
        flags[STF_SAMPLES + FREEZE_DELAY:] = 1
        freeze.append(flags)
        phase = np.zeros(length, dtype=int)
        phase[result.data_start:] = 1
        data.append(phase)
        bursts.append({"label": label, "start": position, "stf_end": position + STF_SAMPLES,
                       "data_start": position + result.data_start, "end": position + length,
                       "noise_db": noise_db, "level_db": level_db})
        position += length
        print(f"gen: burst {index} at sample {bursts[-1]['start']}, {length} samples, {label}")

    pieces.append(channel.noise(rng, TAIL_SAMPLES, 10 ** (SCENARIO[-1][0] / 10)))
    freeze.append(np.zeros(TAIL_SAMPLES, dtype=int))
    data.append(np.zeros(TAIL_SAMPLES, dtype=int))
    samples = np.concatenate(pieces)
    freeze = np.concatenate(freeze)
    data = np.concatenate(data)

    # Antenna samples in LSB at gain index 64, with the freeze and data-phase flags
    with open(build / "agc_bursts.txt", "w", encoding="ascii") as handle:
        handle.write(f"{len(samples)}\n")
        for value, frozen, phase in zip(samples, freeze, data):
            handle.write(f"{value.real:.4f} {value.imag:.4f} {frozen} {phase}\n")
    with open(build / "agc_bursts.json", "w", encoding="ascii") as handle:
        json.dump({"lag": LAG, "cycles_per_sample": 16, "bursts": bursts}, handle, indent=1)
    print(f"gen: {len(samples)} samples, {len(bursts)} bursts written to {build}")


if __name__ == "__main__":
    main()
