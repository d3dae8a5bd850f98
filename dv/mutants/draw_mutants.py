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

# The bench that exercises each unit; the estimator and the demapper run inside others' benches
TESTS = {unit: f"unit/{unit}" for unit in UNITS}
TESTS.update({"chest": "unit/eq", "demap": "unit/dint"})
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


def mutation_of(code):
    start = expression_start(code)
    for old, new in OPERATORS:
        position = code.find(old, start)
        if position >= 0:
            return code[:position] + new + code[position + len(old):]
    return None


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.stem.endswith(("_check", "_bind")):
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//", 1)[0].rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                mutated = mutation_of(code)
                if mutated is None:
                    continue
                control = CONTROL_NAMES.search(code) or re.match(r"\s*(if|else if)\b", code)
                rows.append((unit, str(path.relative_to(ROOT)), number,
                             "control" if control else "datapath", code.strip(), mutated.strip()))
    return rows


def shuf(rows, count, salt):
    """Pick count rows with shuf, fed a random source seeded from the fixed seed."""
    text = "".join(f"{index}\n" for index in range(len(rows)))
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(SEED + salt).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input=text, capture_output=True, text=True, check=True)
    return [rows[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    args = parser.parse_args()
    text = TABLE.read_text().splitlines() if TABLE.exists() else []
    comments = [line for line in text if line.startswith("#")] or [NOTE]
    existing = [line for line in text if line.strip() and not line.startswith("#")][1:]
    taken = {(line.split("\t")[2], line.split("\t")[3]) for line in existing}
    pool = [row for row in candidates() if (row[1], str(row[2])) not in taken]
    control = [row for row in pool if row[3] == "control"]
    datapath = [row for row in pool if row[3] == "datapath"]
    salt = len(existing)
    picked = shuf(control, args.count // 2, salt) + shuf(datapath, args.count - args.count // 2, salt + 1)
    lines = comments + [HEADER] + existing
    for unit, path, number, kind, old, new in picked:
        name = f"M{len(lines) - len(comments):02d}"
        lines.append("\t".join([name, unit, path, str(number), kind, old, new, TESTS[unit]]))
        print(f"{name} {path}:{number} {kind}: {old}  ->  {new}")
    TABLE.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
