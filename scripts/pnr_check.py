#!/usr/bin/env python3
"""Check one unit's layout: every net routed, no router DRC violation, and
no negative setup, hold, recovery or removal slack at either corner."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
ENDPOINT = re.compile(r"^(\S+).*?\s(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")


class CheckError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise CheckError(f"no {key} in {path}")
    return data[key]


def read_slacks(path):
    """Worst endpoint slack and the sum of the negative ones."""
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    tables = ([], [])
    table = 0
    for line in path.read_text().splitlines():
        if line.strip() == "failing endpoints":
            table = 1
            continue
        match = ENDPOINT.match(line.strip())
        if match:
            slack = float(match.group(4))
            if (slack < 0) != (match.group(5) == "VIOLATED"):
                raise CheckError(f"slack and verdict disagree in {path}: {line.strip()}")
            tables[table].append(slack)
    worst_slacks, failing = tables
    if not worst_slacks:
        raise CheckError(f"no endpoint in {path}")
    # the first table holds the worst endpoint of each path group, the
    # asynchronous group before the clock's
    worst = min(worst_slacks)
    if any(s >= 0 for s in failing):
        raise CheckError(f"a passing endpoint is listed as failing in {path}")
    if worst < 0 and not failing:
        raise CheckError(f"worst slack is negative but no failing endpoint is listed in {path}")
    return worst, sum(failing)


def check(run_dir, unit):
    reports = run_dir / "reports" / "asap7" / unit / "base"
    logs = run_dir / "logs" / "asap7" / unit / "base"
    failures = []
    figures = {}

    route_report = reports / "6_unit_route.rpt"
    if not route_report.is_file():
        raise CheckError(f"missing report {route_report}")
    route = dict(line.split() for line in route_report.read_text().splitlines() if line.strip())
    for key in ("routed_nets", "unrouted_nets"):
        if key not in route:
            raise CheckError(f"no {key} in {route_report}")
    figures["routed nets"] = int(route["routed_nets"])
    figures["unrouted nets"] = int(route["unrouted_nets"])
    if figures["routed nets"] == 0:
        failures.append("no routed net")
    if figures["unrouted nets"] != 0:
        failures.append(f"{figures['unrouted nets']} unrouted nets")

    route_metrics = logs / "5_2_route.json"
    figures["DRC violations"] = int(metric(read_json(route_metrics), "detailedroute__route__drc_errors", route_metrics))
    if figures["DRC violations"] != 0:
        failures.append(f"{figures['DRC violations']} DRC violations")

    finish_metrics = logs / "6_report.json"
    finish = read_json(finish_metrics)
    figures["cells"] = int(metric(finish, "finish__design__instance__count__stdcell", finish_metrics))
    figures["macros"] = int(metric(finish, "finish__design__instance__count__macros", finish_metrics))
    figures["cell area (um2)"] = float(metric(finish, "finish__design__instance__area", finish_metrics))
    figures["die area (um2)"] = float(metric(finish, "finish__design__die__area", finish_metrics))

    for corner in CORNERS:
        for kind in CHECKS:
            worst, total = read_slacks(reports / f"6_unit_{corner}_{kind}.rpt")
            figures[f"{corner} {kind} WNS (ps)"] = worst
            figures[f"{corner} {kind} TNS (ps)"] = total
            if worst < 0:
                failures.append(f"{corner} {kind} slack {worst} ps")

    return figures, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("unit")
    args = parser.parse_args()
    try:
        figures, failures = check(args.run_dir, args.unit)
    except (CheckError, ValueError, json.JSONDecodeError) as error:
        print(f"{args.unit}: FAIL: {error}")
        return 1
    for name, value in figures.items():
        print(f"{args.unit}: {name}: {value}")
    for failure in failures:
        print(f"{args.unit}: FAIL: {failure}")
    if failures:
        return 1
    print(f"{args.unit}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
