#!/usr/bin/env python3
"""Line and branch coverage of the RTL."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET_PERCENT = 90.0
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")

# Covergroups of the top-level testbench, dv/tb/tb_cover.sv (the modes have one group per build),
# and of the cover module bound into the LDPC decoder, rtl/ldpc/kd_ldpc_cover.sv
COVERGROUPS = ("cg_ap_modes", "cg_sta_modes", "cg_ends", "cg_subframes", "cg_stalls", "cg_writes",
               "cg_read_back", "cg_reads", "cg_resets", "cg_overflows", "cg_pilots",
               "cg_ldpc_codes", "cg_ldpc_layouts", "cg_ldpc_banks", "cg_ldpc_writes",
               "cg_ldpc_write_backs", "cg_ldpc_outcomes")

# Unit benches compiled at -O1: the LDPC benches, the detector and gain benches with their long
# sample streams, and the equalizer bench with its 684-symbol 1 MHz case
OPTIMIZED_UNITS = ("agc", "det", "eq", "ldpc", "ldpc_core", "sync")

# Verilator 5.052 places the counter of an arm after its return, so such an arm never counts
RETURN_ARM = re.compile(r"\breturn\b")


class CoverageError(Exception):
    """A step that could not run."""


def measured(path):
    """True for a synthesizable RTL file: rtl/, without the checkers, cover modules and binds."""
    return (path.startswith("rtl/") and path.endswith(".sv")
            and not path.endswith(("_check.sv", "_cover.sv", "_bind.sv")))


def unit_of(path):
    return path.split("/")[1]


def expected_databases(run_dir):
    """One database per unit bench and per line of the top-level test list."""
    databases = {}
    for unit_dir in sorted((ROOT / "dv" / "unit").iterdir()):
        if (unit_dir / f"tb_{unit_dir.name}.sv").exists():
            databases[f"unit/{unit_dir.name}"] = run_dir / "unit" / unit_dir.name / "coverage.dat"
    for line in (ROOT / "dv" / "tests" / "tests.txt").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        # Tests tagged for make test alone do not run in the coverage build
        if line and "+make_test_only" not in line.split()[3:]:
            name = line.split()[0]
            databases[f"top/{name}"] = run_dir / "top" / name / "coverage.dat"
    return databases


def run_tests(run_dir, jobs):
    """Run the test runner with coverage; return its status and the tests it saw fail."""
    # Compile the unit benches without optimization, because most run for seconds, and those
    # whose simulation outweighs the longer compile at -O1
    command = [sys.executable, "dv/run_tests.py", "--coverage", "--build", str(run_dir),
               "--jobs", str(jobs), "--unit-opt=-O0"]
    command += [f"--unit-opt-for={unit}=-O1" for unit in OPTIMIZED_UNITS]
    print("coverage: " + " ".join(command[1:]), flush=True)
    failed = {}
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as process:
        for line in process.stdout:
            print(line, end="", flush=True)
            match = re.match(r"^([\w/.-]+): (FAIL.*)$", line.strip())
            if match:
                failed[match.group(1)] = match.group(2)
    return process.returncode, failed


def tool(arguments, log):
    """Run verilator_coverage; a nonzero status stops the flow."""
    command = [VERILATOR_COVERAGE] + [str(argument) for argument in arguments]
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        raise CoverageError(f"{' '.join(command[:2])} failed, see {log}")
    return log.read_text()


def parse_point(key):
    """Fields of one coverage point key."""
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_database(path):
    """Points of a coverage database as (key, fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = parse_point(match.group(1))
        for name in ("f", "l", "page"):
            if name not in fields:
                raise CoverageError(f"{path}:{number}: point without field {name}")
        points.append((match.group(1), fields, int(match.group(2))))
    return points


def bins_by_test(databases):
    """Tests that hit each covergroup bin, from each test's own database."""
    tests = defaultdict(list)
    for name, database in databases.items():
        if not database.exists():
            continue
        for line in database.read_text(errors="replace").splitlines():
            if "v_covergroup" not in line:
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise CoverageError(f"{database}: unparsed line")
            if int(match.group(2)) > 0:
                tests[parse_point(match.group(1)).get("h", "")].append(name)
    return tests


def read_exclusions():
    """Excluded lines as {(file, line): entry}; a stale or unreasoned entry stops the flow."""
    excluded = {}
    if not EXCLUSIONS.exists():
        raise CoverageError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        if len(parts) != 3 or not parts[1] or not parts[2]:
            raise CoverageError(f"{where}: expected '<file>:<line>[-<line>] | <text of the first line> | <reason>'")
        location, text, reason = parts
        match = re.fullmatch(r"(rtl/[\w/]+\.sv):(\d+)(?:-(\d+))?", location)
        if not match or not measured(match.group(1)):
            raise CoverageError(f"{where}: {location} is not a line of the measured RTL")
        source = ROOT / match.group(1)
        lines = source.read_text().splitlines() if source.exists() else []
        first = int(match.group(2))
        last = int(match.group(3) or first)
        if last < first or last > len(lines) or text not in lines[first - 1]:
            raise CoverageError(f"{where}: line {first} of {match.group(1)} no longer reads '{text}'")
        for line_number in range(first, last + 1):
            excluded[(match.group(1), line_number)] = location
    return excluded


def kind_of(fields):
    """line, branch or user, from the page of the point."""
    page = fields["page"].split("/", 1)[0]
    return {"v_line": "line", "v_branch": "branch", "v_user": "user", "v_covergroup": "user"}.get(page)


def source_lines(fields):
    """Source lines that a point spans, from its S field or else its own line."""
    lines = []
    for span in fields.get("S", fields["l"]).split(","):
        first, _, last = span.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def combine(points, excluded):
    """Sum each measured point over benches, builds and instances; drop excluded lines."""
    combined = {}
    cover = {}
    used = set()
    others = defaultdict(int)
    for _, fields, count in points:
        kind = kind_of(fields)
        if kind is None:
            others[fields["page"].split("/", 1)[0]] += 1
            continue
        if kind == "user":
            name = fields.get("h", fields["page"])
            cover[name] = cover.get(name, 0) + count
            continue
        path = fields["f"]
        if not measured(path):
            continue
        line = int(fields["l"])
        if (path, line) in excluded:
            used.add(excluded[(path, line)])
            continue
        identity = (path, line, fields.get("n", ""), fields.get("o", ""), kind)
        if identity not in combined:
            combined[identity] = [dict(fields, h=fields["page"].split("/", 1)[-1]), 0]
        combined[identity][1] += count
    if others:
        raise CoverageError("points of unexpected kinds: " + ", ".join(sorted(others)))
    return combined, cover, used


def figures_of(combined):
    """Reached and total lines and branch arms per unit, and what was never reached."""
    line_hits = defaultdict(bool)
    figures = defaultdict(lambda: [0, 0])
    missed_branches = defaultdict(list)
    for (path, line, _, comment, kind), (fields, count) in combined.items():
        if kind == "line":
            for number in source_lines(fields):
                line_hits[(path, number)] |= count > 0
        else:
            figures[(unit_of(path), "branch")][0] += count > 0
            figures[(unit_of(path), "branch")][1] += 1
            if count == 0:
                missed_branches[path].append(f"{line} {comment}")
    missed_lines = defaultdict(list)
    for (path, number), hit in sorted(line_hits.items()):
        figures[(unit_of(path), "line")][0] += hit
        figures[(unit_of(path), "line")][1] += 1
        if not hit:
            missed_lines[path].append(number)
    return figures, missed_lines, missed_branches


def opens_return(source, number):
    """True when the line, or the block that it opens, starts with a return."""
    text = source[number - 1].strip()
    if text.endswith("begin") and number < len(source):
        text += " " + source[number].strip()
    return bool(RETURN_ARM.search(text))


def spans(numbers):
    """Sorted line numbers as ranges such as 12-19."""
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return [f"{first}-{last}" if last > first else f"{first}" for first, last in ranges]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the databases of an earlier run")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    run_dir = build / "run"
    started = time.time()

    # Check the tools
    for name in (VERILATOR, VERILATOR_COVERAGE):
        if shutil.which(name) is None:
            raise CoverageError(f"{name} is not on PATH")
    excluded = read_exclusions()
    print(f"coverage: {len(set(excluded.values()))} exclusions over {len(excluded)} lines", flush=True)

    # Build and run every bench with coverage
    failed = {}
    status = 0
    databases = expected_databases(run_dir)
    if not args.report_only:
        for database in databases.values():
            database.unlink(missing_ok=True)
        status, failed = run_tests(run_dir, args.jobs)
        print(f"coverage: tests took {time.time() - started:.0f} s", flush=True)

    # Collect one database per bench
    found = []
    missing = []
    for name, database in databases.items():
        if database.exists():
            found.append(database)
            continue
        print(f"coverage: no database from {name} ({failed.get(name, 'not run')})", flush=True)
        if "known issue" not in failed.get(name, ""):
            missing.append(name)
    if not found:
        raise CoverageError("no coverage database was written")

    # Merge and keep the measured RTL
    merged = build / "merged.dat"
    print(f"coverage: merging {len(found)} databases into {merged}", flush=True)
    tool(["--write", merged] + found, build / "merge.log")
    points = read_database(merged)
    combined, cover, used = combine(points, excluded)
    for location in sorted(set(excluded.values()) - used):
        print(f"coverage: exclusion {location} matches no point", flush=True)
    rtl = build / "rtl.dat"
    with open(rtl, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in combined.values():
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")
    figures, missed_lines, missed_branches = figures_of(combined)

    # List the RTL files that hold no point, such as packages and interfaces
    with_points = {fields["f"] for fields, _ in combined.values()} | {path for path, _ in excluded}
    sources = [str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.sv")]
    without = sorted(path for path in sources if measured(path) and path not in with_points)
    print(f"coverage: {len(without)} RTL files hold no line or branch point: {' '.join(without)}",
          flush=True)

    # Annotate the sources
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    summary = tool(["--annotate", annotated, "--annotate-min", "1", rtl], build / "annotate.log")
    print(f"coverage: annotated sources in {annotated}", flush=True)
    tool_figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", summary, re.MULTILINE)
        if not match:
            raise CoverageError(f"no {kind} figure in the summary of verilator_coverage, see {build / 'annotate.log'}")
        tool_figures[kind] = float(match.group(1))
        print(f"coverage: verilator_coverage counts {kind} points {match.group(2)}/{match.group(3)} "
              f"({match.group(1)}%)", flush=True)

    # Write what was never reached, per file, with the source text
    return_arms = [0, 0]
    with open(build / "holes.txt", "w") as handle:
        for path in sorted(set(missed_lines) | set(missed_branches)):
            source = (ROOT / path).read_text().splitlines()
            handle.write(f"{path}: lines {' '.join(spans(missed_lines[path])) or 'none'}\n")
            for number in missed_lines[path]:
                text = source[number - 1].strip()
                return_arms[0] += opens_return(source, number)
                handle.write(f"  {number:5} line {text}\n")
            for item in missed_branches[path]:
                number, comment = item.split()
                text = source[int(number) - 1].strip()
                return_arms[1] += opens_return(source, int(number))
                handle.write(f"  {number:>5} {comment:<9} {text}\n")
    print(f"coverage: lines and branches never reached in {build / 'holes.txt'}", flush=True)
    print(f"coverage: {return_arms[0]} of the missed lines and {return_arms[1]} of the missed branches "
          "open on a return, which this Verilator never counts as reached", flush=True)

    # Report per unit and in total
    units = sorted({unit for unit, kind in figures})
    totals = {"line": [0, 0], "branch": [0, 0]}
    print(f"\n{'unit':<8} {'lines':>16} {'branches':>16}")
    for unit in units:
        row = f"{unit:<8}"
        for kind in ("line", "branch"):
            hit, total = figures.get((unit, kind), (0, 0))
            totals[kind][0] += hit
            totals[kind][1] += total
            row += f" {hit:>5}/{total:<5} {percent(hit, total):5.1f}%"
        print(row)
    row = f"{'total':<8}"
    for kind in ("line", "branch"):
        row += f" {totals[kind][0]:>5}/{totals[kind][1]:<5} {percent(*totals[kind]):5.1f}%"
    print(row)
    groups = defaultdict(lambda: [0, 0])
    for name, count in cover.items():
        groups[name.split(".", 1)[0]][0] += count > 0
        groups[name.split(".", 1)[0]][1] += 1
    print(f"\n{'covergroup':<16} {'bins':>10}")
    for group, (hit, total) in sorted(groups.items()):
        print(f"{group:<16} {hit:>4}/{total:<5}")
    cover_hit = sum(count > 0 for count in cover.values())
    cover_total = len(cover)
    print(f"cover points: {cover_hit}/{cover_total}\n")
    unhit = sorted(name for name, count in cover.items() if count == 0)
    hit_by = bins_by_test(databases)
    with open(build / "cover.txt", "w") as handle:
        for name, count in sorted(cover.items()):
            handle.write(f"{count:10} {name} {' '.join(sorted(hit_by.get(name, [])))}\n")
    for name in unhit:
        print(f"coverage: bin never hit: {name}")
    print(f"coverage: hit count and tests of every bin in {build / 'cover.txt'}", flush=True)

    # Judge against the requirement
    problems = []
    for kind in ("line", "branch"):
        if percent(*totals[kind]) < TARGET_PERCENT:
            problems.append(f"{kind} coverage {percent(*totals[kind]):.1f}% is under {TARGET_PERCENT:.0f}%")
        if tool_figures[kind] < TARGET_PERCENT:
            problems.append(f"verilator_coverage counts {tool_figures[kind]:.1f}% of the {kind} points, "
                            f"under {TARGET_PERCENT:.0f}%")
    for group in COVERGROUPS:
        if group not in groups:
            problems.append(f"covergroup {group} is missing from the databases")
    if cover_total == 0:
        problems.append("the database holds no cover point, so the test plan's cover points are unmeasured")
    elif cover_hit < cover_total:
        problems.append(f"{cover_total - cover_hit} cover bins were never hit, listed above")
    if missing:
        problems.append(f"{len(missing)} benches wrote no database: {' '.join(missing)}")
    if status != 0:
        problems.append(f"the test runner exited with {status}")
    print(f"coverage: {time.time() - started:.0f} s in all", flush=True)
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    if not problems:
        print("coverage: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
