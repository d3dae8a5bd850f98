#!/usr/bin/env python3
"""Compare the bench's decoded bits with the model and the transmitted bits."""

import sys
from pathlib import Path

# Low-noise-margin streams: the decoder traces back 96 to 144 steps where the model
# keeps whole-stream survivors, so its bit error rate may exceed the model's by this much
RELATIVE_TOLERANCE = 0.25
ABSOLUTE_TOLERANCE = 0.002


def load_reference(path):
    streams = {}
    for line in path.read_text().splitlines():
        index, name, exact, rate, snr, expected, truth = line.split()
        streams[int(index)] = dict(name=name, exact=exact == "1", rate=int(rate),
                                   snr=float(snr), expected=expected, truth=truth)
    return streams


def errors(first, second):
    return sum(1 for a, b in zip(first, second) if a != b)


def main():
    build = Path(sys.argv[1])
    reference = load_reference(build / "vit_reference.txt")
    failures = 0
    for layers in (1, 2):
        path = build / f"vit_out_l{layers}.txt"
        if not path.exists():
            print(f"check: {path} missing")
            return 1
        low_hardware = low_model = low_bits = 0
        for line in path.read_text().splitlines():
            fields = line.split()
            index, aborted, count = int(fields[0]), int(fields[1]), int(fields[2])
            bits = fields[3] if len(fields) > 3 else ""
            stream = reference[index]
            if aborted:
                continue
            hardware = errors(bits, stream["truth"])
            model = errors(stream["expected"], stream["truth"])
            differ = errors(bits, stream["expected"])
            print(f"check L{layers}: {stream['name']:24s} rate {stream['rate']} "
                  f"Eb/N0 {stream['snr']:4.1f} dB  {len(bits):5d} bits  "
                  f"errors hardware {hardware:4d} model {model:4d}  differ {differ}")
            if stream["exact"]:
                if differ or len(bits) != len(stream["expected"]):
                    failures += 1
            else:
                low_hardware += hardware
                low_model += model
                low_bits += len(bits)
        if low_bits:
            hardware_rate = low_hardware / low_bits
            model_rate = low_model / low_bits
            limit = model_rate * (1 + RELATIVE_TOLERANCE) + ABSOLUTE_TOLERANCE
            verdict = "ok" if hardware_rate <= limit else "FAIL"
            print(f"check L{layers}: low-margin BER hardware {hardware_rate:.5f} model "
                  f"{model_rate:.5f} limit {limit:.5f} {verdict}")
            if verdict != "ok":
                failures += 1
    print(f"check: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
