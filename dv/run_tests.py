#!/usr/bin/env python3
"""Build and run the unit benches and the top-level tests."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VERILATOR = os.environ.get("VERILATOR", "verilator")
TEST_TIMEOUT_S = 900
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000"]
coverage = False
build_threads = {"top": 1, "unit": 1}
unit_make_flags = []
unit_opt_for = {}
# The top-level benches run far longer than they compile, so their C++ is built for speed
TOP_MAKE_FLAGS = ("OPT_FAST=-O2", "OPT_GLOBAL=-O2")
unit_verilator_args = []
build_only = False
top_builds = None
test_list = ROOT / "dv" / "tests" / "tests.txt"
MAKE_TEST_ONLY = "+make_test_only"
cases_dir = "dv/tests/cases"


def verilator_build(top, sources, build_dir, defines=(), extra=(), threads=1, make_flags=()):
    """Compile one bench; return (ok, log path)."""
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "build.log"
    command = [VERILATOR, "--binary", "--assert", "--timing", "-j", str(threads), "-Wno-fatal",
               "--top-module", top, "-Mdir", str(build_dir / "obj")]
    if make_flags:
        command += ["-MAKEFLAGS", " ".join(make_flags)]
    command += [f"+define+{name}" for name in defines]
    if coverage:
        command += COVERAGE_FLAGS
    command += list(extra) + list(sources)
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(command, log, cwd=ROOT):
    """Run one command under the wall-clock limit; a time-out fails."""
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=TEST_TIMEOUT_S)
            return result.returncode == 0
        except subprocess.TimeoutExpired:
            handle.write(f"\nwall-clock limit of {TEST_TIMEOUT_S} s reached\n")
            return False


def coverage_file(work):
    """Run argument that writes the coverage database into the test's own folder."""
    return [f"+verilator+coverage+file+{work / 'coverage.dat'}"] if coverage else []


def known_failures():
    """Read the failing tests listed in the known-issues list."""
    path = ROOT / "doc" / "known_issues.rst"
    names = set()
    if not path.exists():
        return names
    in_section = False
    for line in path.read_text().splitlines():
        if line.startswith("Failing tests"):
            in_section = True
        elif in_section and re.match(r"^[A-Z][A-Za-z ]+$", line):
            in_section = False
        match = re.match(r"^\s+\* - ``([\w./:-]+)``", line)
        if in_section and match:
            names.add(match.group(1))
    return names


def unit_tests(build):
    """Find the unit benches: a tb_<unit>.sv or a test*.py script in dv/unit/<unit>."""
    tests = []
    for unit_dir in sorted((ROOT / "dv" / "unit").iterdir()):
        unit = unit_dir.name
        bench = unit_dir / f"tb_{unit}.sv"
        if bench.exists():
            tests.append(("unit", f"unit/{unit}", unit_dir, build / "unit" / unit))
        elif sorted(unit_dir.glob("test*.py")):
            tests.append(("python", f"unit/{unit}", unit_dir, build / "unit" / unit))
    if (ROOT / "dv" / "model" / "test_model.py").exists():
        tests.append(("model", "model/self", ROOT / "dv" / "model", build / "model"))
    return tests


def failing_cases(work):
    """Names of the bench cases that a unit bench's logs report as failed."""
    names = set()
    for log in work.glob("*.log"):
        for line in log.read_text(errors="replace").splitlines():
            match = re.match(r"^check: (\w+): FAIL", line)
            if match:
                names.add(match.group(1))
    return names


def optimization_flags(level):
    """Make variables that set the C++ optimization of a bench build."""
    return [f"{name}={level}" for name in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")]


def run_unit(kind, name, unit_dir, work):
    """Build and run one unit bench with its optional generator and checker."""
    work.mkdir(parents=True, exist_ok=True)
    if build_only and kind != "unit":
        return True
    if kind == "python":
        script = sorted(unit_dir.glob("test*.py"))[0]
        return run([sys.executable, str(script), str(work)], work / "run.log")
    if kind == "model":
        return run([sys.executable, str(unit_dir / "test_model.py")], work / "run.log")
    generator = unit_dir / "gen.py"
    if generator.exists() and not build_only:
        if not run([sys.executable, str(generator), str(work)], work / "gen.log"):
            return False
    unit = unit_dir.name
    # Name the sources relative to the root, so that copies of the tree compile to the same C++
    bench = unit_dir.relative_to(ROOT)
    sources = ["-f", "rtl/kd_rx_ap.f", "-f", "rtl/kd_check.f", str(bench / f"tb_{unit}.sv")]
    if (unit_dir / f"tb_{unit}.f").exists():
        sources += ["-f", str(bench / f"tb_{unit}.f")]
    ok, _ = verilator_build(f"tb_{unit}", sources, work, extra=unit_verilator_args,
                            threads=build_threads["unit"],
                            make_flags=unit_opt_for.get(unit, unit_make_flags))
    if not ok:
        print(f"{name}: BUILD FAILED, see {work / 'build.log'}", flush=True)
        return False
    if build_only:
        return True
    if not run([str(work / "obj" / f"Vtb_{unit}"), f"+build={work}"] + coverage_file(work), work / "run.log"):
        return False
    checker = unit_dir / "check.py"
    if checker.exists():
        return run([sys.executable, str(checker), str(work)], work / "check.log")
    return True


def top_tests():
    """Read the top-level test list."""
    path = test_list
    tests = []
    if not path.exists():
        return tests
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()

        # The coverage run, which is the one CI makes, leaves out the tests that make test alone runs
        if coverage and MAKE_TEST_ONLY in fields[3:]:
            continue
        tests.append((fields[0], fields[1], fields[2],
                      [argument for argument in fields[3:] if argument != MAKE_TEST_ONLY]))
    return tests


def cycle_limit(plusargs):
    """The test's cycle watchdog, which grows with its length."""
    for argument in plusargs:
        if argument.startswith("+max_cycles="):
            return int(argument.split("=", 1)[1])
    return 0


def build_top(build, variant):
    if top_builds is not None:
        # Take the bench that an earlier run compiled, which must exist with the same coverage
        bench = top_builds / f"top_{variant}"
        classes = bench / "obj" / "Vtb_top_classes.mk"
        matches = classes.exists() and (f"VM_COVERAGE = {int(coverage)}" in classes.read_text())
        return matches and (bench / "obj" / "Vtb_top").exists(), bench / "build.log"
    defines = ["KD_BUILD_STA"] if variant == "sta" else []
    sources = ["-f", f"rtl/kd_rx_{variant}.f", "-f", "rtl/kd_check.f", "-f", "dv/tb/tb.f"]
    return verilator_build("tb_top", sources, build / f"top_{variant}", defines,
                           threads=build_threads["top"], make_flags=TOP_MAKE_FLAGS)


def timed(function, *arguments):
    """Run one job and give its result with its wall time in seconds."""
    started = time.time()
    return function(*arguments), time.time() - started


def run_top(build, name, variant, stem, plusargs):
    work = build / "top" / name
    work.mkdir(parents=True, exist_ok=True)
    binary = (top_builds or build) / f"top_{variant}" / "obj" / "Vtb_top"
    command = [str(binary), f"+test={name}", f"+case={cases_dir}/{stem}",
               "+tables=dv/tables/kd_tables.txt", f"+out={work}"] + plusargs + coverage_file(work)
    if not run(command, work / "run.log"):
        return False
    pcap = work / f"{name}.pcap"
    if pcap.exists() and (ROOT / "dv" / "tb" / "pcap_check.py").exists():
        return run([sys.executable, "dv/tb/pcap_check.py", str(pcap), f"{cases_dir}/{stem}.exp"],
                   work / "pcap.log")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage")
    parser.add_argument("--unit-opt", help="C++ optimization of the unit bench builds, such as -O0")
    parser.add_argument("--unit-opt-for", action="append", default=[], metavar="UNIT=OPT",
                        help="C++ optimization of one unit bench in place of --unit-opt, such as "
                             "ldpc=-O1")
    parser.add_argument("--unit-output-groups", type=int,
                        help="C++ files of each unit bench build compiled together, 0 for each "
                             "file apart, so that a compiler cache can reuse the unchanged ones")
    parser.add_argument("--tests", help="top-level test list in place of dv/tests/tests.txt")
    parser.add_argument("--cases", help="folder of the cases that the test list names")
    parser.add_argument("--build-only", action="store_true",
                        help="compile the benches without running them")
    parser.add_argument("--top-builds", help="folder of the top-level benches of an earlier run "
                        "with the same options, such as build/coverage/run, used in place of "
                        "compiling them")
    args = parser.parse_args()
    global coverage, test_list, cases_dir, build_only, top_builds
    coverage = args.coverage
    build_only = args.build_only
    if args.top_builds:
        top_builds = Path(args.top_builds).resolve()
    if args.unit_opt:
        unit_make_flags.extend(optimization_flags(args.unit_opt))
    for setting in args.unit_opt_for:
        unit, _, level = setting.partition("=")
        unit_opt_for[unit] = optimization_flags(level)
    if args.unit_output_groups is not None:
        unit_verilator_args.extend(["--output-groups", str(args.unit_output_groups)])
    if args.tests:
        test_list = Path(args.tests).resolve()
        if not test_list.exists():
            print(f"no test list {test_list}")
            return 1
    if args.cases:
        cases_dir = str(Path(args.cases).resolve())
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    pattern = re.compile(args.only) if args.only else None
    known = known_failures()
    results = {}
    times = {}
    started = time.time()

    units = [test for test in unit_tests(build) if not pattern or pattern.search(test[1])]
    tops = [test for test in top_tests() if not pattern or pattern.search(f"top/{test[0]}")]

    # Queue the longest tests first, judged by their cycle limits, so that none starts last
    tops.sort(key=lambda test: -cycle_limit(test[3]))
    variants = sorted({test[1] for test in tops})

    # Give each top-level build half of the jobs, because every top-level test waits on it
    build_threads["top"] = max(1, args.jobs // 2)
    build_threads["unit"] = 1 if tops or len(units) > 1 else args.jobs

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the top-level builds and the unit benches together
        pending = {pool.submit(timed, build_top, build, variant): ("build", variant)
                   for variant in variants}
        pending.update({pool.submit(timed, run_unit, *test): ("unit", test[1]) for test in units})

        # Report each result as it comes, and queue the tests of each build that is done
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, name = pending.pop(future)
                if kind == "build":
                    (ok, log), seconds = future.result()
                    times[f"build/{name}"] = seconds
                    state = f"ok in {seconds:.0f} s" if ok else f"BUILD FAILED, see {log}"
                    print(f"build top {name}: {state}", flush=True)
                    if build_only:
                        results[f"build/{name}"] = ok
                        continue
                    for test, variant, stem, plusargs in tops:
                        if variant != name:
                            continue
                        if ok:
                            job = pool.submit(timed, run_top, build, test, variant, stem, plusargs)
                            pending[job] = ("top", f"top/{test}")
                        else:
                            results[f"top/{test}"] = False
                    continue
                results[name], times[name] = future.result()
                if not results[name] and kind == "unit":
                    # A bench whose only failures are listed cases counts as a known issue
                    cases = failing_cases(build / "unit" / name.split("/", 1)[1])
                    if cases and all(f"{name}:{case}" in known for case in cases):
                        known.add(name)
                        print(f"{name}: failing cases {' '.join(sorted(cases))}", flush=True)
                state = "PASS" if results[name] else ("FAIL (known issue)" if name in known else "FAIL")
                print(f"{name}: {state} in {times[name]:.0f} s", flush=True)

    passed = sorted(name for name, ok in results.items() if ok)
    known_failed = sorted(name for name, ok in results.items() if not ok and name in known)
    failed = sorted(name for name, ok in results.items() if not ok and name not in known)
    for name in sorted(set(passed) & known):
        print(f"{name}: passes but is still listed in doc/known_issues.rst")
    # Keep the wall time of every build and test, longest first
    with open(build / "times.txt", "w") as handle:
        for name, seconds in sorted(times.items(), key=lambda item: -item[1]):
            handle.write(f"{seconds:8.1f} {name}\n")
    print(f"logs in {build}, {time.time() - started:.0f} s, times of each job in {build / 'times.txt'}")
    if known_failed:
        print(f"known issues, failing as listed: {' '.join(known_failed)}")
    if failed:
        print(f"unexpected failures: {' '.join(failed)}")
    if not results:
        print("no test was found")
        return 1
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
