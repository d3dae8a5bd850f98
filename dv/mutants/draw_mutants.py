#!/usr/bin/env python3
"""Draw the mutant lines and write the mutant table.

The table is committed before any mutant runs. A later draw only adds rows.
"""

import argparse
import random
import tempfile
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = 20261220
UNITS = ["agc", "ring", "det", "sync", "fft", "chest", "eq", "demap", "dint", "vit", "sig",
         "mpdu", "ctl"]
NOTE = ("# Deliberate test bugs. run_mutants.py applies each row alone to a copy of the tree and "
        "runs its test; none is ever part of the design.")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest"

# Later draws, each with its own seed, units and rows per unit. A unit named in since takes only
# the lines that differ, ignoring white space, from the given commit (release 1.0 for kd_mpdu).
RELEASE_1_0 = "a4d602120fcdef99b7dda064300a1ec33292847c"
DRAWS = {
    "ldpc": dict(seed=20261221, units=["ldpc", "mpdu"], rows={"ldpc": 4, "mpdu": 4},
                 since={"mpdu": RELEASE_1_0}),
}
GENERATED = {"kd_ldpc_rom_pkg"}

# The bench that exercises each unit; the estimator and the demapper run inside others' benches
TESTS = {unit: f"unit/{unit}" for unit in UNITS}
TESTS.update({"chest": "unit/eq", "demap": "unit/dint", "ldpc": "unit/ldpc"})

# The decoder core has a bench of its own, shorter than the one of the whole decoder
CORE_LIST = ROOT / "rtl" / "ldpc" / "kd_ldpc_core.f"
CORE_TEST = "unit/ldpc_core"
CONTROL_NAMES = re.compile(r"(state|valid|ready|enable|flush|idle|last|first|count|grant|"
                           r"request|busy|full|empty|pending|done|start|stall)")
SKIP = re.compile(r"\s*(input|output|inout|logic|localparam|parameter|import|module|end|typedef|"
                  r"function|return|\.|`|\)|\(|//|case\b|default)")

# Fixed operator list, tried in this order on the expression part of a line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + ", " - "), (" - ", " + "),
    ("~", ""), ("!", ""), (" & ", " | "), (" | ", " & "), (" ^ ", " | "), (">>>", ">>"),
    ("<<<", ">>>"), (">>", "<<"), ("<<", ">>"),
]


def expression_start(code):
    """Index where the operators of a line may be changed (right of an assignment)."""
    match = re.match(r"\s*(assign\s+)?[\w\[\]\.:+\-\s']+?(<=|=)(?!=)", code)
    if match and not re.match(r"\s*(if|else|for|while)\b", code):
        return match.end()
    return 0


def test_of(unit, path):
    core = {line.strip() for line in CORE_LIST.read_text().splitlines() if line.strip()}
    return CORE_TEST if path in core else TESTS[unit]


def mutation_of(code):
    start = expression_start(code)
    for old, new in OPERATORS:
        position = code.find(old, start)
        if position >= 0:
            return code[:position] + new + code[position + len(old):]
    return None


def changed_lines(path, commit):
    """Line numbers that differ from the commit, white space ignored; None for a new file."""
    relative = str(path.relative_to(ROOT))
    known = subprocess.run(["git", "cat-file", "-e", f"{commit}:{relative}"], cwd=ROOT,
                           capture_output=True).returncode == 0
    if not known:
        return None
    result = subprocess.run(["git", "diff", "-w", "-U0", commit, "--", relative], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    changed = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        changed.update(range(start, start + length))
    return changed


def candidates(units=UNITS, since=None):
    since = since or {}
    rows = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.stem.endswith(("_check", "_bind")) or path.stem in GENERATED:
                continue
            changed = changed_lines(path, since[unit]) if unit in since else None
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//", 1)[0].rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                if changed is not None and number not in changed:
                    continue
                mutated = mutation_of(code)
                if mutated is None:
                    continue
                control = CONTROL_NAMES.search(code) or re.match(r"\s*(if|else if)\b", code)
                rows.append((unit, str(path.relative_to(ROOT)), number,
                             "control" if control else "datapath", code.strip(), mutated.strip()))
    return rows


def shuf(rows, count, salt, seed=SEED):
    """Pick count rows with shuf, fed a random source seeded from the draw's seed."""
    text = "".join(f"{index}\n" for index in range(len(rows)))
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed + salt).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input=text, capture_output=True, text=True, check=True)
    return [rows[int(index)] for index in result.stdout.split()]


def draw_named(name, pool):
    """Rows of a later draw: half control and half datapath in each unit, shuffled apart."""
    draw = DRAWS[name]
    picked = []
    for index, unit in enumerate(draw["units"]):
        rows = [row for row in pool if row[0] == unit]
        control = [row for row in rows if row[3] == "control"]
        datapath = [row for row in rows if row[3] == "datapath"]
        count = draw["rows"][unit]
        print(f"draw {name}: {unit} has {len(control)} control and {len(datapath)} datapath lines")
        picked += shuf(control, count // 2, 2 * index, draw["seed"])
        picked += shuf(datapath, count - count // 2, 2 * index + 1, draw["seed"])
    return picked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--draw", choices=sorted(DRAWS),
                        help="a later draw of its own seed and units, in place of the first one")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines of the draw and leave the table alone")
    args = parser.parse_args()
    text = TABLE.read_text().splitlines() if TABLE.exists() else []
    comments = [line for line in text if line.startswith("#")] or [NOTE]
    existing = [line for line in text if line.strip() and not line.startswith("#")][1:]
    taken = {(line.split("\t")[2], line.split("\t")[3]) for line in existing}
    if args.draw:
        draw = DRAWS[args.draw]
        found = candidates(draw["units"], draw["since"])
    else:
        found = candidates()
    pool = [row for row in found if (row[1], str(row[2])) not in taken]
    if args.list:
        for unit, path, number, kind, old, new in pool:
            print(f"{path}:{number} {kind}: {old}  ->  {new}")
        return
    if args.draw:
        picked = draw_named(args.draw, pool)
        comments.append(f"# Draw {args.draw}: seed {draw['seed']}, units {' '.join(draw['units'])}"
                        + "".join(f", {unit} lines changed since {commit[:7]}"
                                  for unit, commit in draw["since"].items()))
    else:
        control = [row for row in pool if row[3] == "control"]
        datapath = [row for row in pool if row[3] == "datapath"]
        salt = len(existing)
        picked = (shuf(control, args.count // 2, salt)
                  + shuf(datapath, args.count - args.count // 2, salt + 1))
    lines = comments + [HEADER] + existing
    # Number on from the highest row, because a row that left the table keeps its number
    number_next = max([int(line.split("\t")[0][1:]) for line in existing], default=0) + 1
    for unit, path, number, kind, old, new in picked:
        name = f"M{number_next:02d}"
        number_next += 1
        lines.append("\t".join([name, unit, path, str(number), kind, old, new, test_of(unit, path)]))
        print(f"{name} {path}:{number} {kind}: {old}  ->  {new}")
    TABLE.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
