#!/usr/bin/env python3
"""Fail unless a unit is fully routed, clean and meets timing at every corner."""

import json
import re
import sys

CORNERS = ["WC", "BC"]
NUMBER = r"-?\d+(\.\d+)?"
DRC_METRIC = "detailedroute__route__drc_errors"


def field(lines, name):
    pattern = re.compile(rf"^{re.escape(name)}\s+(\S+)$")
    for line in lines:
        match = pattern.match(line)
        if match:
            return match.group(1)
    raise ValueError(f"missing field '{name}'")


def number(lines, name):
    value = field(lines, name)
    if not re.fullmatch(NUMBER, value):
        raise ValueError(f"field '{name}' is not a number: {value}")
    return float(value)


def check(report_path, route_metrics_path):
    with open(report_path) as report:
        lines = report.read().splitlines()
    with open(route_metrics_path) as metrics_file:
        metrics = json.load(metrics_file)

    problems = []

    # Routing
    if DRC_METRIC not in metrics:
        raise ValueError(f"{route_metrics_path}: no {DRC_METRIC}")
    drc = metrics[DRC_METRIC]
    if not isinstance(drc, int) or drc != 0:
        problems.append(f"router DRC violations: {drc}")
    if number(lines, "signal nets") <= 0:
        problems.append("no signal nets")
    unrouted = number(lines, "unrouted nets")
    if unrouted != 0:
        problems.append(f"unrouted nets: {unrouted:.0f}")
    if field(lines, "design is routed") != "1":
        problems.append("design_is_routed reports open nets")
    untapped = number(lines, "rows without a tap")
    if untapped != 0:
        problems.append(f"rows without a tap cell: {untapped:.0f}")

    # Timing
    for corner in CORNERS:
        for check_name in ("setup", "hold"):
            slack = number(lines, f"{corner} {check_name} slack ps")
            number(lines, f"{corner} {check_name} failing endpoints")
            if slack < 0:
                problems.append(f"{corner} {check_name} slack {slack} ps")

    return drc, problems


def main(argv):
    if len(argv) != 3:
        print("usage: check_pnr.py REPORT ROUTE_METRICS_JSON")
        return 2
    try:
        drc, problems = check(argv[1], argv[2])
    except (OSError, ValueError, json.JSONDecodeError) as error:
        print(f"pnr check: {error}")
        return 1
    with open(argv[1]) as report:
        print(report.read(), end="")
    print(f"{'router DRC violations':<28} {drc}")
    if problems:
        for problem in problems:
            print(f"FAIL {problem}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
