#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
PROVE = ROOT / "dv" / "mutants" / "equivalence" / "prove.py"
CPU_SECONDS = {}

# Compile the benches without optimization, because most run for seconds and compile for
# minutes. The LDPC benches simulate for minutes at -O0 and for seconds at -O1, which outweighs
# their longer compile.
OPTIMIZATION = {"unit/ldpc": "-O1", "unit/ldpc_core": "-O1"}
CPU_LOCK = threading.Lock()


def read_list(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def code(line):
    return line.split("//", 1)[0].strip()


def relocate(rows):
    """Follow each row's line to its new number after an edit, to the nearest line of the same text."""
    moved = 0
    for row in rows:
        path, number, old = ROOT / row[2], int(row[3]), row[5]
        if not path.exists():
            continue
        lines = path.read_text().splitlines()
        if number <= len(lines) and code(lines[number - 1]) == old:
            continue
        found = [index + 1 for index, line in enumerate(lines) if code(line) == old]
        if found:
            nearest = min(found, key=lambda candidate: abs(candidate - number))
            print(f"mutants: {row[0]} moved from line {number} to {nearest}")
            row[3] = str(nearest)
            moved += 1
        else:
            print(f"mutants: {row[0]} line {number} is gone")
    return moved


def copy_tree(copy):
    """Copy the parts of the tree that the tests read."""
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / item, copy / item, ignore=shutil.ignore_patterns("build", "__pycache__"))


def optimization(test):
    return OPTIMIZATION.get(test, "-O0")


def run_tests(copy, tests, jobs):
    """Run the named tests, all of one optimization, in a copy; return the runner's output."""
    # Compile each C++ file apart, so that a mutant recompiles only the files that it changes
    level = optimization(tests[0])
    command = [sys.executable, str(copy / "dv" / "run_tests.py"), "--build", str(copy / "build"),
               "--jobs", str(jobs), f"--unit-opt={level}", "--unit-output-groups=0",
               "--only", "^(" + "|".join(tests) + ")$"]
    # Wait on the runner itself, so that its CPU time and its children's can be read
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as process:
        output = process.stdout.read()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    (copy / ("run.log" if level == "-O0" else f"run{level}.log")).write_text(output)
    cpu = usage.ru_utime + usage.ru_stime
    with CPU_LOCK:
        CPU_SECONDS[copy.name] = CPU_SECONDS.get(copy.name, 0) + cpu
    return subprocess.CompletedProcess(command, process.returncode, output, "")


def run_base(tests, build, jobs):
    """Run each mutant's test on the unmutated tree; return the tests that failed there."""
    copy = build / "base"
    copy_tree(copy)

    # Run the tests of each optimization side by side, sharing the jobs
    groups = {}
    for test in tests:
        groups.setdefault(optimization(test), []).append(test)
    shares = {level: min(len(group), max(1, jobs // len(groups)))
              for level, group in groups.items() if level != "-O0"}
    if "-O0" in groups:
        shares["-O0"] = max(1, jobs - sum(shares.values()))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(groups)) as pool:
        results = list(pool.map(lambda level: run_tests(copy, groups[level], shares[level]),
                                groups))
    output = "".join(result.stdout for result in results)
    failed = set()
    for test in tests:
        if f"{test}: PASS" not in output:
            failed.add(test)
    return failed


def run_one(row, build):
    name = row[0]
    copy = build / name
    try:
        return judge(row, copy)
    finally:
        # Drop the copy's sources and compiled benches, keeping its logs, to bound the disk use
        for item in ("rtl", "dv", "doc"):
            shutil.rmtree(copy / item, ignore_errors=True)
        for obj in copy.glob("build/**/obj"):
            shutil.rmtree(obj, ignore_errors=True)


def judge(row, copy):
    _, _, path, number, _, old, new, test = row
    copy_tree(copy)
    target = copy / path
    lines = target.read_text().splitlines()
    index = int(number) - 1
    if index >= len(lines) or code(lines[index]) != old:
        return "line gone"
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("\n".join(lines) + "\n")
    result = run_tests(copy, [test], 1)
    if "BUILD FAILED" in result.stdout:
        return "does not build"
    if "no test was found" in result.stdout:
        return "test missing"
    logs = list(copy.glob("build/unit/*/*.log")) + list(copy.glob("build/top/*/*.log"))
    if any("wall-clock limit" in log.read_text(errors="replace") for log in logs):
        return "wall-clock time-out"
    if f"{test}: FAIL" in result.stdout:
        return "killed"
    if f"{test}: PASS" in result.stdout:
        return "survived"
    return f"runner error, see {copy / 'run.log'}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--all", action="store_true")
    group.add_argument("--only", nargs="+", metavar="ID", help="the named rows")
    group.add_argument("--relocate", action="store_true",
                       help="rewrite the line numbers of rows whose line has moved")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    if not TABLE.exists():
        print("mutants: no table")
        return 1
    text = TABLE.read_text().splitlines()
    lines = [line for line in text if line.strip() and not line.startswith("#")]
    rows = [line.split("\t") for line in lines[1:]]
    if args.relocate:
        if relocate(rows):
            numbers = {row[0]: row[3] for row in rows}
            out = []
            for line in text:
                fields = line.split("\t")
                if fields[0] in numbers:
                    fields[3] = numbers[fields[0]]
                out.append("\t".join(fields))
            TABLE.write_text("\n".join(out) + "\n")
        return 0
    waivers = read_list(WAIVERS)
    equivalent = read_list(EQUIVALENT)
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    print(f"mutants: {len(rows)} to run, {args.jobs} at a time", flush=True)

    # Share the unchanged C++ of the builds through the compiler cache
    os.environ.setdefault("CCACHE_BASEDIR", str(build))
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
    if os.environ.get("OBJCACHE"):
        print(f"mutants: compiling through {os.environ['OBJCACHE']}", flush=True)
    else:
        print("mutants: no compiler cache, so every mutant compiles in full", flush=True)

    # Run each test unmutated first, which also fills the cache
    tests = sorted({row[7] for row in rows})
    print(f"mutants: running {' '.join(tests)} on the unmutated tree", flush=True)
    base_failed = run_base(tests, build, args.jobs)
    print(f"mutants: unmutated run took {CPU_SECONDS.get('base', 0):.0f} CPU s", flush=True)
    for test in sorted(base_failed):
        print(f"mutants: {test} fails on the unmutated tree, see {build / 'base'}/run*.log",
              flush=True)

    # Apply each mutant alone to its own copy
    bad = 0
    judged = [row for row in rows if row[7] not in base_failed]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, build): row[0] for row in judged}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            print(f"mutants: {name} {future.result()} in {CPU_SECONDS.get(name, 0):.0f} CPU s",
                  flush=True)
        found = {futures[future]: future.result() for future in futures}
    outcomes = [found.get(row[0], "not judged, its test fails unmutated") for row in rows]
    for row, outcome in zip(rows, outcomes):
        if outcome == "survived" and row[0] in equivalent:
            harness = equivalent[row[0]].split()[0]
            proof = subprocess.run([sys.executable, str(PROVE), harness, "--build",
                                    str(build / "equivalence")], capture_output=True, text=True)
            if proof.returncode == 0:
                outcome = f"survived, proven equivalent by {harness}"
            else:
                outcome = f"survived, equivalence proof {harness} failed"
                bad += 1
        elif outcome == "survived" and row[0] in waivers:
            outcome = f"survived, waived: {waivers[row[0]]}"
        elif outcome != "killed":
            bad += 1
        print(f"mutants: {row[0]} {row[2]}:{row[3]} by {row[7]}: {outcome}", flush=True)
    print(f"mutants: {len(rows) - bad} killed or waived, {bad} not, "
          f"{sum(CPU_SECONDS.values()):.0f} CPU s in the runs")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
