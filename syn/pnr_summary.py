#!/usr/bin/env python3
"""Check and print the sign-off figures of one OpenROAD-flow-scripts run."""

import json
import re
import sys
from pathlib import Path


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def read_metrics(path):
    if not path.exists():
        fail(f"{path} is missing, so the flow stopped before it")
    return json.loads(path.read_text())


def figure(metrics, key, path):
    if key not in metrics:
        fail(f"{path} has no {key}")
    return metrics[key]


def unrouted_nets(def_path):
    """Count nets of two or more pins that carry no routed wire."""
    if not def_path.exists():
        fail(f"{def_path} is missing")
    text = def_path.read_text()
    match = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.M | re.S)
    if not match:
        fail(f"{def_path} has no NETS section")
    checked = 0
    unrouted = []
    for net in match.group(1).split(";"):
        net = net.strip()
        if not net.startswith("-"):
            continue
        name = net.split()[1]
        pins = re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+")[0])
        if len(pins) < 2:
            continue
        checked += 1
        if "ROUTED" not in net:
            unrouted.append(name)
    return checked, unrouted


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_summary.py RUN_DIR")
    run = Path(sys.argv[1])
    logs = sorted(run.glob("logs/*/*/*"))
    if len(logs) != 1:
        fail(f"expected one flow run under {run}/logs, found {len(logs)}")
    logs = logs[0]
    results = run / "results" / logs.relative_to(run / "logs")

    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    if not (results / "6_final.gds").exists():
        fail(f"{results}/6_final.gds is missing")

    drc = figure(route, "detailedroute__route__drc_errors", route_path)
    antenna = figure(route, "detailedroute__antenna__violating__nets", route_path)
    setup = figure(finish, "finish__timing__setup__ws", finish_path)
    hold = figure(finish, "finish__timing__hold__ws", finish_path)
    setup_tns = figure(finish, "finish__timing__setup__tns", finish_path)
    hold_tns = figure(finish, "finish__timing__hold__tns", finish_path)
    cells = figure(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = figure(finish, "finish__design__instance__count__macros", finish_path)
    die = figure(finish, "finish__design__die__area", finish_path)
    checked, unrouted = unrouted_nets(results / "6_final.def")

    print(f"pnr: {logs.parent.name}")
    print(f"  standard cells        {cells}, fill excluded")
    print(f"  macros                {macros}")
    print(f"  die area              {die:.1f} um2")
    print(f"  unrouted nets         {len(unrouted)} of {checked}")
    print(f"  router DRC errors     {drc}")
    print(f"  antenna nets          {antenna}")
    print(f"  worst setup slack     {setup:.1f} ps (total {setup_tns:.1f}), both corners")
    print(f"  worst hold slack      {hold:.1f} ps (total {hold_tns:.1f}), both corners")

    problems = []
    if unrouted:
        problems.append(f"{len(unrouted)} nets unrouted, such as {unrouted[0]}")
    if drc:
        problems.append(f"{drc} router DRC errors")
    if setup < 0:
        problems.append("negative setup slack")
    if hold < 0:
        problems.append("negative hold slack")
    if problems:
        fail("; ".join(problems))
    print("pnr: routed, DRC clean and timed without negative slack")


if __name__ == "__main__":
    main()
