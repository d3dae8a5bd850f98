#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
KILLERS = ROOT / "dv" / "mutants" / "killers.tsv"
PROVE = ROOT / "dv" / "mutants" / "equivalence" / "prove.py"
TEST_TIMEOUT_S = 1800
CPU_SECONDS = {}
CPU_LOCK = threading.Lock()

# Compile the benches without optimization, because most run for seconds and compile for
# minutes. The LDPC, detector, gain and synchronizer benches simulate for minutes at -O0 and far
# faster at -O1, which outweighs their longer compile. The equalizer bench stays at -O0, because
# its mutant case set is short and it compiles several times slower at -O1.
OPTIMIZATION = {test: "-O1" for test in ("unit/agc", "unit/det", "unit/ldpc", "unit/ldpc_core",
                                         "unit/sync")}

# Generator arguments of the shorter case set that mutant runs play on a bench. The full list is
# the bench's own cases, as make test plays them.
MUTANT_CASES = {"unit/eq": ["--mutant"]}

# Bench cases that the known-issues list names as failing, left out of every mutant run
KNOWN_FAILURES = run_tests.known_failures()

# A line of a bench or its checker that reports a failed check, an assertion or a $fatal
FAILURE = re.compile(r"\bFAIL\b|%Error|%Fatal")

KILLERS_HEADER = """\
# Killing run of every killed row of mutants.tsv, written by run_mutants.py --write-killers.
# run_mutants.py runs the row's test on the named cases first (mutant: the bench's mutant case
# set, full: its own cases) and stops it at its first failure line. A row that this run does not
# kill, or that has no line here, runs its test on the full list. The last column is the first
# failure that the writing run saw.
id\ttest\tcases\tfirst failure
"""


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


def read_killers():
    """Killing runs by row: (test, cases, first failure)."""
    killers = {}
    if not KILLERS.exists():
        return killers
    for number, line in enumerate(KILLERS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or fields[2] not in ("mutant", "full"):
            raise SystemExit(f"mutants: {KILLERS.name}:{number}: unparsed line")
        killers[fields[0]] = tuple(fields[1:])
    return killers


def write_killers(killers, order):
    rank = {name: index for index, name in enumerate(order)}
    with open(KILLERS, "w") as handle:
        handle.write(KILLERS_HEADER)
        for name in sorted(killers, key=lambda name: (rank.get(name, len(rank)), name)):
            handle.write("\t".join((name,) + killers[name]) + "\n")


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


def known_cases(test):
    """Cases of a unit bench that the known-issues list names as failing."""
    return sorted(name.split(":", 1)[1] for name in KNOWN_FAILURES if name.startswith(f"{test}:"))


def case_set(test, cases):
    """The case set that a test plays: a bench without a mutant set plays its full list."""
    return cases if test in MUTANT_CASES else "full"


def account(name, usage):
    with CPU_LOCK:
        CPU_SECONDS[name] = CPU_SECONDS.get(name, 0) + usage.ru_utime + usage.ru_stime


def spawn(name, command, log, cwd, stop):
    """Run one command under the wall-clock limit with its output in log.

    Returns its exit status, None after a time-out, and the first line that reports a failure.
    With stop set, the command is ended at that line, because the test has failed whatever
    follows."""
    timed_out = threading.Event()
    with open(log, "w") as handle, subprocess.Popen(
            command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
            errors="replace") as process:

        # Signal the pid itself, because Popen.kill() may reap a child that has just exited,
        # and wait4 below must be the one that reaps it to read its CPU time
        def end():
            try:
                os.kill(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        def expire():
            timed_out.set()
            end()

        timer = threading.Timer(TEST_TIMEOUT_S, expire)
        timer.start()
        first = None
        for line in process.stdout:
            handle.write(line)
            if first is None and FAILURE.search(line):
                first = line.strip()
                if stop:
                    handle.write("mutants: stopped at the first failure\n")
                    end()
                    break
        timer.cancel()
        timer.join()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        if timed_out.is_set() and not (stop and first):
            handle.write(f"\nwall-clock limit of {TEST_TIMEOUT_S} s reached\n")
    account(name, usage)
    if timed_out.is_set() and not (stop and first):
        return None, first
    return process.returncode, first


def runner_command(copy, test, build_only):
    command = [sys.executable, str(copy / "dv" / "run_tests.py"), "--build", str(copy / "build"),
               "--jobs", "1", f"--unit-opt={optimization(test)}", "--unit-output-groups=0",
               "--only", f"^{test}$"]
    return command + (["--build-only"] if build_only else [])


def bench_of(copy, test):
    """Folder of a unit bench that this runner can run itself, or None."""
    unit = test.split("/", 1)[1] if test.startswith("unit/") else ""
    folder = copy / "dv" / "unit" / unit
    return folder if unit and (folder / f"tb_{unit}.sv").exists() else None


def build(name, copy, test):
    """Compile the test's bench once; True when it built."""
    if bench_of(copy, test) is None:
        return True
    log = copy / "build.log"
    status, _ = spawn(name, runner_command(copy, test, True), log, ROOT, False)
    return status == 0 and f"{test}: PASS" in log.read_text(errors="replace")


def verdict(status, first, stop):
    """Outcome of one step: pass, fail, time-out or inconsistent, with the failure seen."""
    if status is None:
        return "time-out", first
    if first is not None and (stop or status != 0):
        return "fail", first
    if first is not None:
        return "inconsistent", f"exit status 0 after: {first}"
    if status != 0:
        return "fail", f"exit status {status}"
    return "pass", None


def run_test(name, copy, test, cases, stop):
    """Run the test on a case set, mutant or full; return its outcome and failure line.

    A unit bench built by build() is run here step by step, so that it can stop at its first
    failure and play either case set. Any other test goes through the test runner."""
    bench = bench_of(copy, test)
    if bench is None:
        log = copy / "run.log"
        status, _ = spawn(name, runner_command(copy, test, False), log, ROOT, False)
        output = log.read_text(errors="replace")
        logs = list(copy.glob("build/**/*.log"))
        if any("wall-clock limit" in path.read_text(errors="replace") for path in logs):
            return "time-out", None
        if "BUILD FAILED" in output:
            return "build failed", None
        if f"{test}: FAIL" in output:
            return "fail", f"{test}: FAIL, see {log}"
        if f"{test}: PASS" in output and status == 0:
            return "pass", None
        return "runner error", f"see {log}"
    unit = bench.name
    binary = copy / "build" / "unit" / unit / "obj" / f"Vtb_{unit}"
    work = copy / "build" / "unit" / f"{unit}-{cases}"
    work.mkdir(parents=True, exist_ok=True)
    arguments = MUTANT_CASES.get(test, []) if cases == "mutant" else []
    # Leave out the bench's listed failing cases, because a mutant is judged against a run
    # that passes unmutated
    for case in known_cases(test):
        arguments = arguments + ["--skip", case]
    steps = []
    if (bench / "gen.py").exists():
        steps.append(("gen", [sys.executable, "-u", str(bench / "gen.py"), str(work)] + arguments))
    steps.append(("run", ["stdbuf", "-oL", str(binary), f"+build={work}"]))
    if (bench / "check.py").exists():
        steps.append(("check", [sys.executable, "-u", str(bench / "check.py"), str(work)]))
    for step, command in steps:
        status, first = spawn(name, command, work / f"{step}.log", copy, stop and step != "gen")
        outcome, line = verdict(status, first, stop)
        if step == "gen" and outcome != "pass":
            return "runner error", f"gen.py did not finish, see {work / 'gen.log'}"
        if outcome != "pass":
            return outcome, line
    return "pass", None


class Base:
    """Unmutated runs of each test, shared by its mutants."""

    def __init__(self, build_dir, tests):
        self.copy = build_dir / "base"
        self.done = {test: threading.Event() for test in tests}
        self.failed = {}
        self.full = {}
        self.full_lock = threading.Lock()
        copy_tree(self.copy)

    def run(self, test):
        """Build the test and run its mutant case set to the end; it must pass with no failure."""
        name = f"base {test}"
        try:
            if not build(name, self.copy, test):
                self.failed[test] = "does not build"
            else:
                outcome, line = run_test(name, self.copy, test, case_set(test, "mutant"), False)
                if outcome != "pass":
                    self.failed[test] = f"{outcome}{': ' + line if line else ''}"
            print(f"mutants: {test} unmutated: {self.failed.get(test, 'passed')} in "
                  f"{CPU_SECONDS.get(name, 0):.0f} CPU s", flush=True)
        finally:
            self.done[test].set()

    def passes_full(self, test):
        """Run the full list unmutated once, for a kill on the full list; True when it passes."""
        if MUTANT_CASES.get(test) is None or bench_of(self.copy, test) is None:
            return test not in self.failed
        with self.full_lock:
            if test not in self.full:
                print(f"mutants: running {test} on its full list on the unmutated tree", flush=True)
                outcome, line = run_test(f"base {test}", self.copy, test, "full", False)
                self.full[test] = outcome == "pass"
                if outcome != "pass":
                    print(f"mutants: {test} fails its full list unmutated: {outcome} {line or ''}",
                          flush=True)
        return self.full[test]


def judge(row, copy, base, killer, proven, learn):
    """Outcome of one row and the killing run to record: (outcome, killer or None)."""
    name, _, path, number, _, old, new, test = row
    copy_tree(copy)
    target = copy / path
    lines = target.read_text().splitlines()
    index = int(number) - 1
    if index >= len(lines) or code(lines[index]) != old:
        return "line gone", None
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("\n".join(lines) + "\n")
    base.done[test].wait()
    if test in base.failed:
        return "not judged, its test fails unmutated", None
    if not build(name, copy, test):
        return "does not build", None

    # Killing run first, then the full list. A row with a proof and no killer plays the mutant
    # case set only, because the proof covers every input that a longer run could add.
    if proven and not (killer and killer[0] == test and not learn):
        plans = ["mutant"]
    elif learn:
        plans = ["mutant", "full"]
    elif killer and killer[0] == test:
        plans = [killer[1], "full"]
    else:
        plans = ["full"]
    if bench_of(copy, test) is None:
        plans = ["full"]
    plans = list(dict.fromkeys(case_set(test, cases) for cases in plans))
    for cases in plans:
        outcome, line = run_test(name, copy, test, cases, not learn)
        if outcome == "fail":
            if cases == "full" and not base.passes_full(test):
                return "not judged, its full list fails unmutated", None
            played = "full list" if cases == "full" else "mutant cases"
            return f"killed on the {played}: {line}", (test, cases, line[:160].replace("\t", " "))
        if outcome != "pass":
            return f"{outcome}{', ' + line if line else ''}, see {copy}", None
        if cases != plans[-1]:
            print(f"mutants: {name} survived its {cases} cases, running the full list", flush=True)
    return "survived", None


def run_one(row, build_dir, base, killer, proven, learn):
    name = row[0]
    copy = build_dir / name
    try:
        return judge(row, copy, base, killer, proven, learn)
    finally:
        # Drop the copy's sources and compiled benches, keeping its logs, to bound the disk use
        for item in ("rtl", "dv", "doc"):
            shutil.rmtree(copy / item, ignore_errors=True)
        for obj in copy.glob("build/**/obj"):
            shutil.rmtree(obj, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--write-killers", action="store_true",
                        help="run every row on the mutant case set and then the full list to the "
                             "end, and record the killing runs in killers.tsv")
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--all", action="store_true")
    group.add_argument("--only", nargs="+", metavar="ID", help="the named rows")
    group.add_argument("--relocate", action="store_true",
                       help="rewrite the line numbers of rows whose line has moved")
    args = parser.parse_args()
    build_dir = (ROOT / args.build).resolve()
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
    order = [row[0] for row in rows]
    waivers = read_list(WAIVERS)
    equivalent = read_list(EQUIVALENT)
    killers = read_killers()
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    print(f"mutants: {len(rows)} to run, {args.jobs} at a time, "
          f"{sum(row[0] in killers for row in rows)} with a killing run in {KILLERS.name}",
          flush=True)

    # Share the unchanged C++ of the builds through the compiler cache
    os.environ.setdefault("CCACHE_BASEDIR", str(build_dir))
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
    if os.environ.get("OBJCACHE"):
        print(f"mutants: compiling through {os.environ['OBJCACHE']}", flush=True)
    else:
        print("mutants: no compiler cache, so every mutant compiles in full", flush=True)
    if shutil.which("stdbuf") is None:
        print("mutants: stdbuf is missing")
        return 1

    # Run each test unmutated first, which also fills the cache. A mutant waits only for the
    # unmutated run of its own test. The unmutated runs are queued first, so that no mutant
    # waits in a worker while its test's run is still queued.
    tests = sorted({row[7] for row in rows}, key=lambda test: (test not in MUTANT_CASES, test))
    print(f"mutants: running {' '.join(tests)} on the unmutated tree", flush=True)
    base = Base(build_dir, tests)
    queue = sorted(rows, key=lambda row: (row[0] in killers or row[0] in equivalent, order.index(row[0])))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_futures = [pool.submit(base.run, test) for test in tests]
        futures = {pool.submit(run_one, row, build_dir, base, killers.get(row[0]),
                               row[0] in equivalent, args.write_killers): row[0] for row in queue}
        for future in base_futures:
            future.result()
        unmutated = sum(seconds for name, seconds in CPU_SECONDS.items() if name.startswith("base "))
        print(f"mutants: unmutated runs took {unmutated:.0f} CPU s", flush=True)
        for test, reason in sorted(base.failed.items()):
            print(f"mutants: {test} fails on the unmutated tree ({reason}), see {build_dir / 'base'}",
                  flush=True)
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            outcome, _ = future.result()
            print(f"mutants: {name} {outcome} in {CPU_SECONDS.get(name, 0):.0f} CPU s", flush=True)
        found = {futures[future]: future.result() for future in futures}

    # Judge the survivors by their proof or waiver
    bad = 0
    stale = []
    for row in rows:
        name = row[0]
        outcome, killing = found[name]
        if killing is not None:
            if args.write_killers:
                killers[name] = killing
            elif killers.get(name, ("", "", ""))[:2] != killing[:2]:
                stale.append(name)
        elif args.write_killers:
            killers.pop(name, None)
        if outcome == "survived" and name in equivalent:
            harness = equivalent[name].split()[0]
            proof = subprocess.run([sys.executable, str(PROVE), harness, "--build",
                                    str(build_dir / "equivalence")], capture_output=True, text=True)
            if proof.returncode == 0:
                outcome = f"survived, proven equivalent by {harness}"
            else:
                outcome = f"survived, equivalence proof {harness} failed"
                bad += 1
        elif outcome == "survived" and name in waivers:
            outcome = f"survived, waived: {waivers[name]}"
        elif not outcome.startswith("killed"):
            bad += 1
        print(f"mutants: {name} {row[2]}:{row[3]} by {row[7]}: {outcome}", flush=True)
    if args.write_killers:
        write_killers(killers, order)
        print(f"mutants: wrote {len(killers)} killing runs to {KILLERS.relative_to(ROOT)}")
    elif stale:
        print(f"mutants: {' '.join(stale)} were killed by another run than {KILLERS.name} records; "
              "run with --write-killers to record it")
    print(f"mutants: {len(rows) - bad} killed or waived, {bad} not, "
          f"{sum(CPU_SECONDS.values()):.0f} CPU s in the runs")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
