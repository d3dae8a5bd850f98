#!/usr/bin/env python3
"""Judge the gain loop on the OFDM bursts: settling, level and detectability."""

import json
import sys
from pathlib import Path

import numpy as np

TARGET_DB = 51.0
LISTEN_HEADROOM_DB = 20.0
LEVEL_TOLERANCE_DB = 3.0
RF_DELAY_CYCLES = 32
SETTLE_PERIODS = 4
# Detector reset values: threshold 0x80 (0.5), power rise 3 dB
DETECT_THRESHOLD = 0.5
RISE_DB = 3.0


def db(value):
    return 10 * np.log10(max(value, 1e-12))


def main():
    build = Path(sys.argv[1])
    setup = json.loads((build / "agc_bursts.json").read_text())
    log = np.loadtxt(build / "agc_codes.txt", dtype=np.int64, ndmin=2)
    codes = log[:, 0] + 1j * log[:, 1]
    gain = log[:, 2]
    lag = setup["lag"]
    delay = RF_DELAY_CYCLES // setup["cycles_per_sample"]
    changes = np.flatnonzero(np.diff(gain)) + 1
    passed = 0
    failed = 0

    def check(condition, text):
        nonlocal passed, failed
        if condition:
            passed += 1
            print(f"check:   pass  {text}")
        else:
            failed += 1
            print(f"check:   FAIL  {text}")

    for index, item in enumerate(setup["bursts"]):
        start = item["start"]
        stf_end = item["stf_end"]
        print(f"check: burst {index}, {item['label']}")

        # Settle within the first four STF periods, counting the RF delay
        inside = changes[(changes >= start) & (changes < stf_end)]
        last = int(inside[-1]) + delay - start if len(inside) else 0
        check(last <= SETTLE_PERIODS * lag,
              f"{len(inside)} gain steps in the STF, the last effective {last} samples after its "
              f"start, limit {SETTLE_PERIODS * lag}")

        # Detector view at the STF's last sample: normalized correlation and power rise
        window = codes[stf_end - 9 * lag:stf_end]
        lagged = codes[stf_end - 10 * lag:stf_end - lag]
        power = np.sum(np.abs(window) ** 2)
        metric = np.abs(np.sum(window * np.conj(lagged))) / power
        early = codes[start - 4 * lag:start - lag]
        rise = db(power / (9 * lag)) - db(np.sum(np.abs(early) ** 2) / (3 * lag))
        check(metric >= DETECT_THRESHOLD and rise >= RISE_DB,
              f"detector metric {metric:.2f} (threshold {DETECT_THRESHOLD}), rise {rise:.1f} dB "
              f"(needs {RISE_DB})")

        # Level of the last six STF periods
        level = db(np.mean(np.abs(codes[stf_end - 6 * lag:stf_end]) ** 2))
        listen = TARGET_DB - LISTEN_HEADROOM_DB
        if item["level_db"] - item["noise_db"] > LISTEN_HEADROOM_DB + LEVEL_TOLERANCE_DB:
            low = TARGET_DB - LEVEL_TOLERANCE_DB
        else:
            low = listen - LEVEL_TOLERANCE_DB
        check(low <= level <= TARGET_DB + LEVEL_TOLERANCE_DB,
              f"STF level {level:.1f} dB, range {low:.0f} to {TARGET_DB + LEVEL_TOLERANCE_DB:.0f}")

        # Hold the gain from the freeze to the end of the burst
        frozen = changes[(changes >= stf_end + 24 + 1) & (changes <= item["end"])]
        check(len(frozen) == 0, f"{len(frozen)} gain steps while frozen")

    # Leave the noise between the listen level and the target, never raised to the target
    tail = codes[-400:]
    level = db(np.mean(np.abs(tail) ** 2))
    low = TARGET_DB - LISTEN_HEADROOM_DB - LEVEL_TOLERANCE_DB
    high = TARGET_DB - LEVEL_TOLERANCE_DB
    check(low <= level <= high, f"noise at {level:.1f} dB in listen, range {low:.0f} to {high:.0f}")

    print(f"check: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
