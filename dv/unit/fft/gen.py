#!/usr/bin/env python3
"""Write the FFT bench's windows into the build directory.

Each window is one header line and 2^size lines of samples:

    size exponent data_index gap event event_at event_length case
    re0 im0 re1 im1            (one line per sample, both chains)

gap is the number of idle cycles before the first sample. event is 0 (none),
1 (flush), 2 (reset) or 3 (enable low); event_at counts cycles from the first
sample, so a value of 2^size or more falls after the last sample, while the
tones leave. The expected status of every window goes to windows.txt.
"""

import sys
from pathlib import Path

import numpy as np

CHAINS = 2
WIN_MAX = (1 << 13) - 1
WIN_MIN = -(1 << 13)
TONE_MAX = (1 << 15) - 1
SEED = 20240611

EVENT_NONE, EVENT_FLUSH, EVENT_RESET, EVENT_DISABLE = range(4)


def reference(samples, size_log2, exponent):
    """Tones as the interface defines them, before rounding."""
    shifted = np.floor(samples.real / 2 ** exponent) + 1j * np.floor(samples.imag / 2 ** exponent)
    return np.fft.fft(shifted, axis=0) / 2 ** ((size_log2 + 1) // 2)


def smallest_exponent(samples, size_log2):
    """Smallest block exponent whose tones need no saturation."""
    for exponent in range(16):
        tones = reference(samples, size_log2, exponent)
        peak = max(np.abs(tones.real).max(), np.abs(tones.imag).max())
        if peak + 0.5 < TONE_MAX:
            return exponent
    return 15


def clip(values):
    return np.clip(np.round(values), WIN_MIN, WIN_MAX)


def gaussian(rng, points, rms):
    return clip(rng.normal(0, rms, (points, CHAINS))) + 1j * clip(rng.normal(0, rms, (points, CHAINS)))


def full_scale_tone(rng, points):
    """One complex tone per chain with peak parts at full scale."""
    columns = []
    for _ in range(CHAINS):
        frequency = rng.integers(0, points) + rng.choice([0.0, 0.37])
        phase = rng.uniform(0, 2 * np.pi)
        angle = 2 * np.pi * frequency * np.arange(points) / points + phase
        columns.append(clip(WIN_MAX * np.cos(angle)) + 1j * clip(WIN_MAX * np.sin(angle)))
    return np.stack(columns, axis=1)


def corner_tone(rng, points):
    """A tone whose parts sit at full scale, the only input that saturates 32 points."""
    columns = []
    for _ in range(CHAINS):
        angle = 2 * np.pi * rng.integers(1, points) * np.arange(points) / points
        columns.append(WIN_MAX * (np.where(np.cos(angle) >= 0, 1, -1)
                                  + 1j * np.where(np.sin(angle) >= 0, 1, -1)))
    return np.stack(columns, axis=1)


def full_scale_random(rng, points):
    shape = (points, CHAINS)
    return rng.integers(WIN_MIN, WIN_MAX + 1, shape) + 1j * rng.integers(WIN_MIN, WIN_MAX + 1, shape)


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    windows = []

    def add(case, samples, size_log2, exponent=None, gap=8, event=EVENT_NONE, event_at=0,
            event_length=0, status="complete"):
        if exponent is None:
            exponent = smallest_exponent(samples, size_log2)
        windows.append(dict(case=case, samples=samples, size=size_log2, exponent=exponent, gap=gap,
                            event=event, event_at=event_at, event_length=event_length,
                            status=status))

    # The 32-point windows come last, so that the windows of the other sizes stay as they were
    previous_drain = 0
    for size_log2 in (6, 7, 8, 5):
        points = 1 << size_log2
        drain = points + 24
        print(f"gen: {points}-point windows", flush=True)

        # The size changes only once the larger windows have drained
        lead = max(drain, previous_drain)
        previous_drain = drain

        # Gaussian at three levels, the first two windows of each back to back
        for level_db in (-12, -18, -24):
            rms = (WIN_MAX + 1) * 10 ** (level_db / 20)
            for index in range(4):
                first = level_db == -12 and index == 0
                add(f"gauss{level_db}", gaussian(rng, points, rms), size_log2,
                    gap=lead if first else (0 if index == 1 else drain))

        # Full-scale tones and full-scale random data, back to back
        for index in range(3):
            add("tone_full", full_scale_tone(rng, points), size_log2, gap=0 if index else drain)
        for index in range(3):
            add("random_full", full_scale_random(rng, points), size_log2, gap=0)

        # Saturation: a full-scale tone with no block shift. At 32 points a circular tone stays
        # below the tone limit, so the parts of the tone are held at full scale there.
        tone = corner_tone(rng, points) if size_log2 == 5 else full_scale_tone(rng, points)
        add("saturate", tone, size_log2, exponent=0, gap=drain)

        # A window that starts while the previous one still drains
        add("gauss-12", gaussian(rng, points, 2048), size_log2, gap=drain)
        add("gauss-12", gaussian(rng, points, 2048), size_log2, gap=points // 2 + 3)

        # Enable low while the tones leave
        add("gauss-12", gaussian(rng, points, 2048), size_log2, gap=drain, event=EVENT_DISABLE,
            event_at=points + 9, event_length=5)

        # Flush and reset in mid-window and while the tones leave, each followed by a window
        # in the first cycle after it
        for event in (EVENT_FLUSH, EVENT_RESET):
            add("abort", gaussian(rng, points, 2048), size_log2, gap=drain, event=event,
                event_at=points // 3, event_length=3, status="aborted")
            add("gauss-12", gaussian(rng, points, 2048), size_log2, gap=0)
            add("abort", gaussian(rng, points, 2048), size_log2, gap=drain, event=event,
                event_at=points + 20, event_length=3, status="cut")
            add("gauss-12", gaussian(rng, points, 2048), size_log2, gap=0)

    # Size growth after a run at a small size. A small window drains in fewer slots than the
    # delay of a stage that only a larger size uses, so that stage's line still holds items of
    # the small windows when the larger window turns it on.
    print("gen: size growth after running small", flush=True)
    for small_log2, large_log2 in ((5, 7), (5, 8), (6, 8)):
        small_points = 1 << small_log2
        small_drain = small_points + 24
        add("abort", gaussian(rng, small_points, 2048), small_log2, gap=previous_drain,
            event=EVENT_FLUSH, event_at=small_points // 3, event_length=1, status="aborted")
        for index in range(4):
            add("gauss-12", gaussian(rng, small_points, 2048), small_log2,
                gap=0 if index == 1 else small_drain)
        for index in range(2):
            add("grow", gaussian(rng, 1 << large_log2, 2048), large_log2,
                gap=small_drain if index == 0 else 0)
        previous_drain = (1 << large_log2) + 24

    with open(build / "fft_windows.txt", "w") as vectors, open(build / "windows.txt", "w") as table:
        for index, window in enumerate(windows):
            vectors.write(f"{window['size']} {window['exponent']} {index} {window['gap']} "
                          f"{window['event']} {window['event_at']} {window['event_length']}\n")
            for row in window["samples"]:
                vectors.write(" ".join(f"{int(value.real)} {int(value.imag)}" for value in row) + "\n")
            table.write(f"{index} {window['case']} {window['size']} {window['exponent']} "
                        f"{window['status']}\n")
        vectors.write("0 0 0 0 0 0 0\n")
    print(f"gen: {len(windows)} windows written to {build}", flush=True)


if __name__ == "__main__":
    main()
