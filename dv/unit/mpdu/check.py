#!/usr/bin/env python3
"""Compare the MPDUs and events that tb_mpdu recorded with the expected ones."""

import json
import sys
from pathlib import Path

EV_OVERFLOW, NO_EVENT = 5, 7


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
    if case["overflow"]:
        # A prefix of the MPDUs, in order, then nothing; the last one may be cut short
        if not got:
            return "nothing delivered before the overflow"
        total = sum(len(m["data"]) // 2 for m in got)
        if total > 4 * 1024:
            return f"{total} bytes delivered, more than the buffer holds"
        # Mid-MPDU the spare word closes the MPDU, so the buffer ends exactly full
        words = sum((len(m["data"]) // 2 + 3) // 4 for m in got)
        if case["overflow"] == "mid" and words != 1024:
            return f"{words} words delivered before a mid-MPDU overflow, expected 1024"
        for position, mpdu in enumerate(got):
            ref = want[position]
            complete = position < len(got) - 1 or case["overflow"] == "boundary"
            if complete:
                if mpdu["data"] != ref["data"] or mpdu["truncated"] or not mpdu["fcs_ok"]:
                    return f"MPDU {position} not delivered whole"
            else:
                if not ref["data"].startswith(mpdu["data"]) or not mpdu["truncated"] \
                        or mpdu["fcs_ok"] or len(mpdu["data"]) >= len(ref["data"]):
                    return f"MPDU {position} is not a truncated prefix"
            if mpdu["index"] != ref["index"]:
                return f"MPDU {position} index {mpdu['index']}"
        if case["overflow"] == "boundary" and len(got) >= len(want):
            return "no MPDU was lost to the overflow"
        if case["overflow"] == "mid" and not got[-1]["truncated"]:
            return "the last MPDU before the overflow is not truncated"
        return None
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
    for number, case in enumerate(cases):
        problem = check_case(number, case, beats[number], events[number])
        if problem:
            failures += 1
            print(f"check: FAIL {case['name']}: {problem}")
        else:
            print(f"check: {case['name']} ok")
    print(f"check: {len(cases) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
