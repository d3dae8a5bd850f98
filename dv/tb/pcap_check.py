#!/usr/bin/env python3
"""Compare the MPDUs captured from the receiver with the expected-result file."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

RADIOTAP_FLAG_BAD_FCS = 0x40
FIELDS = ["frame.len", "radiotap.length", "radiotap.flags.badfcs", "wlan.fc.type_subtype",
          "wlan.fcs.status"]


def read_expected(path):
    """Return the MPDUs of the expected-result file in air order."""
    mpdus = []
    first = 0
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if words and words[0] == "ppdu":
            first = len(mpdus)
        if words and words[0] == "ldpc":
            # Codewords that may fail leave wrong bits in the MPDUs of their PPDU
            if len(words) != 9:
                raise ValueError(f"{path}:{number}: unparsed ldpc line")
            for mpdu in mpdus[first:]:
                mpdu["may_fail"] = int(words[6]) > 0
        if not words or words[0] != "mpdu":
            continue
        if len(words) != 11:
            raise ValueError(f"{path}:{number}: unparsed mpdu line")
        data = bytes.fromhex(words[10])
        mpdus.append({"length": len(data), "fcs": words[7] == "1", "truncated": words[9] == "1",
                      "control": data[0] if data else None, "may_fail": False})
    return mpdus


def read_plan(path, mpdus):
    """Expand the testbench's list of delivered MPDUs, one '<index> <length> <truncated>' a line.

    A plan that says 'full' stands for every MPDU of the case, once and in order. An MPDU
    flagged truncated may be shorter than the case's, or longer where the receiver decoded
    symbols after the carrier fell, and its FCS is not good. Index -1 is an MPDU that the
    testbench paired with no expected one and has failed already, so only its length and the
    agreement of its bad-FCS flag with the dissector are compared.
    """
    frames = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if words == ["full"]:
            return list(mpdus)
        if len(words) != 3 or words[2] not in ("0", "1"):
            raise ValueError(f"{path}:{number}: unparsed line")
        index, length, truncated = int(words[0]), int(words[1]), words[2] == "1"
        if index == -1:
            frames.append({"length": length, "fcs": False, "truncated": truncated,
                           "control": None, "may_fail": True})
            continue
        if not 0 <= index < len(mpdus) or (length > mpdus[index]["length"] and not truncated):
            raise ValueError(f"{path}:{number}: MPDU {index} of {length} bytes is not in the case")
        frame = dict(mpdus[index])
        if truncated or length < frame["length"]:
            frame.update(length=length, truncated=True, fcs=False)
        frames.append(frame)
    return frames


def type_subtype(control):
    """The dissector's type and subtype code for protocol version 0 frames."""
    if control is None or control & 0x03:
        return None
    return ((control >> 2) & 0x03) << 4 | (control >> 4)


def dissect(pcap):
    """Run the dissector over the capture and return one field list per frame."""
    command = ["tshark", "-r", str(pcap), "-o", "wlan.check_checksum:TRUE", "-T", "fields",
               "-E", "separator=\t"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark exited with {result.returncode}: {result.stderr.strip()}")
    return [line.split("\t") for line in result.stdout.splitlines() if line.strip()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap")
    parser.add_argument("expected")
    args = parser.parse_args()

    if shutil.which("tshark") is None:
        print("pcap_check: tshark not found")
        return 2
    try:
        mpdus = read_expected(args.expected)
        plan = Path(args.pcap + ".plan")
        frames = read_plan(plan, mpdus) if plan.exists() else mpdus
        rows = dissect(args.pcap)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"pcap_check: {error}")
        return 2
    source = plan.name if plan.exists() else Path(args.expected).name
    print(f"pcap_check: {len(rows)} frames in {Path(args.pcap).name}, {len(frames)} expected from {source}")

    errors = 0
    if len(rows) != len(frames):
        print(f"pcap_check: ERROR frame count {len(rows)}, expected {len(frames)}")
        errors += 1
    for number, (row, frame) in enumerate(zip(rows, frames), 1):
        if len(row) != len(FIELDS):
            print(f"pcap_check: ERROR frame {number}: unparsed dissector output {row}")
            errors += 1
            continue
        try:
            length = int(row[0]) - int(row[1])
        except ValueError:
            print(f"pcap_check: ERROR frame {number}: no frame or radiotap length in {row}")
            errors += 1
            continue
        problems = []
        if length != frame["length"] and not (frame["truncated"] and 0 < length < frame["length"]):
            problems.append(f"length {length}, expected {frame['length']}")
        fcs_good = row[4] == "1"
        marked_bad = row[2] in ("1", "True")
        wrong_bits = frame["may_fail"] and not fcs_good
        wanted = type_subtype(frame["control"])
        if (wanted is not None and row[3] and not frame["truncated"] and not wrong_bits
                and int(row[3], 0) != wanted):
            problems.append(f"type/subtype {row[3]}, expected 0x{wanted:04x}")
        if frame["may_fail"] and not frame["truncated"]:
            # A bad FCS is allowed here, but the receiver's flag must agree with the dissector
            if marked_bad == fcs_good:
                problems.append("radiotap bad-FCS flag disagrees with the dissector's FCS status")
        else:
            if not frame["truncated"] and fcs_good != frame["fcs"]:
                problems.append(f"FCS status {row[4] or 'none'}, expected "
                                f"{'good' if frame['fcs'] else 'bad'}")
            if marked_bad == frame["fcs"] and not frame["truncated"]:
                problems.append("radiotap bad-FCS flag disagrees with the expected FCS")
        state = "ok" if not problems else "ERROR " + ", ".join(problems)
        print(f"pcap_check: frame {number}: {length} bytes, type/subtype {row[3] or '-'}, "
              f"FCS status {row[4] or '-'}: {state}")
        errors += bool(problems)

    print(f"pcap_check: {'pass' if errors == 0 else f'{errors} mismatches'}")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
