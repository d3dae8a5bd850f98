"""Line writes of the LDPC core's fill port against the codeword layout."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from kdmodel import ldpc_fixed  # noqa: E402

LENGTHS = (648, 1296, 1944)
RATES = ((1, 2), (2, 3), (3, 4), (5, 6))
LANES = 81
ABORT_NONE = 0
PACE_FIXED = 10

LLR = "LLR"
CONSTANT = "constant"
REPETITION = "repetition"

# Header fields of a stimulus case, after its name
FIELDS = ("tag", "bw", "rate", "cap0", "cap1", "cap2", "cap3", "length", "n_cw",
          "shorten_base", "shorten_extra", "puncture_base", "puncture_extra", "repeat_base",
          "repeat_extra", "n_pld", "n_avbits", "pace", "abort", "abort_at", "abort_wait", "abort_bits",
          "enable_drops")


def read_stimulus(path):
    """Cases of the stimulus file: name, header fields and LLRs."""
    tokens = path.read_text().split()
    total = int(tokens[0])
    position = 1
    cases = []
    for _ in range(total):
        name = tokens[position]
        header = dict(zip(FIELDS, (int(value) for value in
                                   tokens[position + 1:position + 1 + len(FIELDS)])))
        position += 1 + len(FIELDS)
        count = header["n_avbits"]
        llrs = np.array([int(value) for value in tokens[position:position + count]],
                        dtype=np.int64)
        position += count
        cases.append(dict(name=name, header=header, llrs=llrs))
    return cases


def read_log(path):
    """Places of every code's block columns and the events of each case."""
    places = {}
    events = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        if key == "place":
            code, column, group, row = (int(value) for value in fields[1:5])
            places.setdefault(code, {})[(group, row)] = column
        elif key == "case":
            current = fields[1]
            events[current] = []
        elif current is None:
            raise ValueError(f"{path}:{number}: event before the first case")
        elif key == "write":
            cycle, bank, group, row = (int(value) for value in fields[1:5])
            lanes = {}
            for item in fields[5:]:
                lane, value = item.split(":")
                lanes[int(lane)] = int(value)
            events[current].append(("write", cycle, bank, group, row, lanes))
        elif key in ("beat", "start"):
            events[current].append((key, int(fields[1]), int(fields[2])))
        elif key in ("done", "flush", "reset"):
            events[current].append((key, int(fields[1])))
        else:
            raise ValueError(f"{path}:{number}: unparsed line {line!r}")
    return places, events


class Codeword:
    """Expected posteriors of one codeword, first pass and after repetition."""

    def __init__(self, code, params, index, llrs, bank):
        self.z = code.z
        self.bank = bank
        self.first = np.zeros(code.length, dtype=np.int64)
        shorten = params.shorten(index)
        puncture = params.puncture(index)
        sent = ldpc_fixed.transmitted_positions(code, params, index)
        repeat = params.repeat(index)
        self.constant = np.zeros(code.length, dtype=bool)
        self.constant[code.k - shorten:code.k] = True
        self.constant[code.length - puncture:] = True
        self.first[code.k - shorten:code.k] = ldpc_fixed.POSTERIOR_LIMIT
        self.first[sent] = -llrs[:len(sent)]
        self.final = ldpc_fixed.assemble(code, params, index, llrs)
        self.repeated = np.zeros(code.length, dtype=bool)
        self.repeated[sent[:repeat]] = True
        self.written = np.zeros(code.length, dtype=bool)
        self.added = np.zeros(code.length, dtype=bool)
        self.kinds = {LLR: [], CONSTANT: [], REPETITION: []}
        self.complete = None

    def is_complete(self):
        return self.written.all() and (self.added == self.repeated).all()

    def take(self, cycle, column, lanes):
        """Classify one write; return its kind and the problems found."""
        positions = np.array([column * self.z + lane for lane in lanes], dtype=np.int64)
        values = np.array(list(lanes.values()), dtype=np.int64)
        if self.constant[positions].all() and not self.written[positions].any():
            kind, expected = CONSTANT, self.first[positions]
            self.written[positions] = True
        elif not self.constant[positions].any() and not self.written[positions].any():
            kind, expected = LLR, self.first[positions]
            self.written[positions] = True
        elif (self.repeated[positions].all() and self.written[positions].all()
              and not self.added[positions].any()):
            kind, expected = REPETITION, self.final[positions]
            self.added[positions] = True
        else:
            return None, [f"write at cycle {cycle} to column {column} lanes "
                          f"{min(lanes)}-{max(lanes)} is neither a constant, LLR nor "
                          f"repetition line of the layout"]
        self.kinds[kind].append(cycle)
        problems = []
        if (values != expected).any():
            wrong = int(np.flatnonzero(values != expected)[0])
            problems.append(f"{kind} line at cycle {cycle}, column {column}: position "
                            f"{int(positions[wrong])} written {int(values[wrong])}, model "
                            f"{int(expected[wrong])}")
        if self.is_complete():
            self.complete = cycle
        return kind, problems


def check_case(case, expected, events, places):
    """Problems and notes of one case's line writes, starts and ends."""
    header = case["header"]
    length = LENGTHS[header["length"]]
    rate = RATES[header["rate"]]
    code = ldpc_fixed.code(length, rate)
    params = ldpc_fixed.Params(**{name: header[name] for name in
                                  ldpc_fixed.Params.__dataclass_fields__
                                  if name != "length"}, length=length)
    aborted = header["abort"] != ABORT_NONE
    chaos = header["enable_drops"] != 0
    flags = expected["header"]
    require_busy = len(flags) > 4 and int(flags[4]) != 0
    prompt = len(flags) > 5 and int(flags[5]) != 0
    columns = places.get(4 * header["length"] + header["rate"], {})
    problems = []
    if len(columns) != 24 or sorted(columns.values()) != list(range(24)):
        return [f"place table of code {length} {rate[0]}/{rate[1]} does not hold each "
                f"block column once"], ""

    # Cycle of the beat that carries the last LLR of each codeword
    ends = np.cumsum(ldpc_fixed.codeword_llr_counts(code, params))
    last_beat = [None] * params.n_cw
    taken = 0
    for event in events:
        if event[0] == "beat":
            taken += event[2]
            for index, end in enumerate(ends):
                if last_beat[index] is None and taken >= end:
                    last_beat[index] = event[1]

    # Assign writes to codewords, the banks alternating from the first write
    words = []
    kinds_by_cycle = {}
    starts = []
    dones = []
    abort_cycle = abort_kind = None
    for event in events:
        if event[0] == "start":
            starts.append(event[1:])
        elif event[0] == "done":
            dones.append(event[1])
        elif event[0] in ("flush", "reset") and abort_cycle is None:
            abort_kind, abort_cycle = event
        if event[0] != "write":
            continue
        _, cycle, bank, group, row, lanes = event
        if abort_cycle is not None and cycle > abort_cycle + 1:
            problems.append(f"write at cycle {cycle} after the {abort_kind} at {abort_cycle}")
            continue
        if not words:
            words = [None] * params.n_cw
            first_bank = bank
        index = next((index for index in range(params.n_cw)
                      if (first_bank + index) % 2 == bank
                      and (words[index] is None or words[index].complete is None)), None)
        if index is None:
            problems.append(f"write at cycle {cycle} to bank {bank} with every codeword of "
                            f"that bank complete")
            continue
        if words[index] is None:
            start = int(ends[index - 1]) if index else 0
            words[index] = Codeword(code, params, index, case["llrs"][start:int(ends[index])],
                                    bank)
        if (group, row) not in columns:
            problems.append(f"write at cycle {cycle} to group {group} line {row}, which holds "
                            f"no block column of the code")
            continue
        if not lanes or max(lanes) >= code.z:
            problems.append(f"write at cycle {cycle} with lanes {sorted(lanes)[:3]}... against "
                            f"Z {code.z}")
            continue
        kind, found = words[index].take(cycle, columns[(group, row)], lanes)
        problems += found
        if kind:
            kinds_by_cycle.setdefault(cycle, set()).add(kind)

    # Completeness and the order of constant lines against the last LLR or repetition line
    complete = [word for word in words if word is not None and word.complete is not None]
    if not aborted and len(complete) != params.n_cw:
        problems.append(f"{len(complete)} of {params.n_cw} codewords written in full")
    late = []
    for index, word in enumerate(words):
        if word is None or word.complete is None:
            continue
        last_data = max(word.kinds[LLR] + word.kinds[REPETITION])
        if word.kinds[CONSTANT] and max(word.kinds[CONSTANT]) > last_data:
            problems.append(f"codeword {index}: constant line at cycle "
                            f"{max(word.kinds[CONSTANT])} after its last LLR or repetition "
                            f"line at cycle {last_data}")
        if last_beat[index] is not None:
            late.append(word.complete - last_beat[index])

    # Starts: one per complete codeword, on its bank and after it is complete
    delays = []
    for index, word in enumerate(complete):
        if index >= len(starts):
            if not aborted:
                problems.append(f"codeword {index} never started")
            continue
        cycle, bank = starts[index]
        if bank != word.bank:
            problems.append(f"codeword {index} filled bank {word.bank}, started on {bank}")
        # The core takes a bank from the cycle after start, so the last line may come with it
        if cycle < word.complete:
            problems.append(f"codeword {index} started at cycle {cycle}, before it was written in full at "
                            f"{word.complete}")
        if chaos or last_beat[index] is None:
            continue
        free = index == 0 or (index - 1 < len(dones) and dones[index - 1] < last_beat[index])
        if free:
            delays.append(cycle - last_beat[index])

        # Check the start with the last beat where the demapper's pace leaves the port free
        if prompt and cycle != last_beat[index]:
            problems.append(f"codeword {index} started at cycle {cycle}, "
                            f"{cycle - last_beat[index]} cycles after the beat with its last "
                            f"LLR, not in its cycle")
    if not aborted and len(starts) != params.n_cw:
        problems.append(f"{len(starts)} starts for {params.n_cw} codewords")

    # Port busy with all three kinds in consecutive cycles
    busy = [cycle for cycle in kinds_by_cycle
            if all(cycle + step in kinds_by_cycle for step in range(3))
            and set().union(*(kinds_by_cycle[cycle + step] for step in range(3)))
            == {LLR, CONSTANT, REPETITION}]
    if require_busy and not busy:
        problems.append("no LLR, constant and repetition lines in three consecutive cycles")

    counts = {kind: sum(len(word.kinds[kind]) for word in words if word is not None)
              for kind in (LLR, CONSTANT, REPETITION)}
    note = (f"{counts[LLR]} LLR, {counts[CONSTANT]} constant, {counts[REPETITION]} repetition "
            f"lines")
    if late:
        note += f", complete {min(late)} to {max(late)} cycles after the last beat"
    if delays:
        note += f", started {min(delays)} to {max(delays)} cycles after it"
    if busy:
        note += f", all three kinds from cycle {busy[0]}"
    return problems, note
