#!/usr/bin/env python3
"""Compare the MPDUs and events that tb_mpdu recorded with the expected ones."""

import json
import sys
from pathlib import Path

NO_EVENT = 7


def packets(beats):
    """Group recorded beats into MPDUs; an unterminated tail is returned as such."""
    out = []
    data = bytearray()
    status = None
    for tdata, tkeep, tlast, tuser in beats:
        keep = [(tkeep >> i) & 1 for i in range(4)]
        word = tdata.to_bytes(4, "little")
        data += bytes(b for b, k in zip(word, keep) if k)
        if status is None:
            status = tuser & 0x7FF
        elif (tuser & 0x3FF) != (status & 0x3FF):
            return out, "beats of two MPDUs in one packet"
        if not tlast and tuser >> 12:
            return out, "status bits on a beat that is not last"
        if tlast:
            out.append(dict(data=data.hex(), seq=tuser & 0xF, index=(tuser >> 4) & 0x3F,
                            aggregated=(tuser >> 10) & 1, resync=(tuser >> 11) & 1,
                            fcs_ok=(tuser >> 12) & 1, truncated=(tuser >> 13) & 1))
            data = bytearray()
            status = None
    if status is not None:
        return out, "packet without a last beat"
    return out, None


def check_case(number, case, beats, events):
    tag = number % 16
    got, problem = packets(beats)
    if problem:
        return problem
    expected_event = case["event"]
    codes = [code for code, _ in events]
    if expected_event == NO_EVENT:
        if codes:
            return f"unexpected events {codes}"
    elif codes != [expected_event]:
        return f"events {codes}, expected [{expected_event}]"
    if any(event_tag != tag for _, event_tag in events):
        return "event tag"
    for mpdu in got:
        if mpdu["seq"] != tag or mpdu["aggregated"] != case["aggregation"]:
            return "sequence number or aggregated flag"
    want = case["mpdus"]
    if len(got) != len(want):
        return f"{len(got)} MPDUs, expected {len(want)}"
    for position, (mpdu, ref) in enumerate(zip(got, want)):
        for key in ("data", "index", "resync", "fcs_ok", "truncated"):
            if mpdu[key] != ref[key]:
                return f"MPDU {position} {key}: got {mpdu[key]!r:.40}, expected {ref[key]!r:.40}"
    return None


def main():
    build = Path(sys.argv[1])
    cases = json.loads((build / "mpdu_expected.json").read_text())
    beats = {n: [] for n in range(len(cases))}
    events = {n: [] for n in range(len(cases))}
    for line in (build / "mpdu_out.txt").read_text().splitlines():
        parts = line.split()
        if parts[0] == "beat":
            beats[int(parts[1])].append((int(parts[2], 16), int(parts[3], 16), int(parts[4]),
                                         int(parts[5], 16)))
        elif parts[0] == "event":
            events[int(parts[1])].append((int(parts[2]), int(parts[3])))
        else:
            print(f"check: unparsed line {line!r}")
            return 1
    failures = 0
    # Beats and events of a PPDU that is still finishing when the next case runs belong to it
    for number in range(1, len(cases)):
        for tag in sorted({beat[3] & 0xF for beat in beats[number]} - {number % 16}):
            owner = max(n for n in range(number) if n % 16 == tag)
            beats[owner] += [beat for beat in beats[number] if beat[3] & 0xF == tag]
        beats[number] = [beat for beat in beats[number] if beat[3] & 0xF == number % 16]
        for tag in sorted({event[1] for event in events[number]} - {number % 16}):
            owner = max(n for n in range(number) if n % 16 == tag)
            events[owner] += [event for event in events[number] if event[1] == tag]
        events[number] = [event for event in events[number] if event[1] == number % 16]
    for number, case in enumerate(cases):
        problem = check_case(number, case, beats[number], events[number])
        if problem:
            failures += 1
            print(f"check: {case['name']}: FAIL {problem}")
        else:
            print(f"check: {case['name']}: ok")
    print(f"check: {len(cases) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
