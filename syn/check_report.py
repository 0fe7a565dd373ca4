#!/usr/bin/env python3
"""Fail unless the post-synthesis timing report is complete."""

import re
import sys

FIELDS = [
    "cells",
    "macros",
    "latches",
    "cell area um2",
    "macro area um2",
    "yosys check problems",
    "worst setup slack ps",
    "total negative slack ps",
    "failing endpoints",
    "worst rst_n slack ps",
]
NUMBER = r"-?\d+(\.\d+)?"


def main(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        return f"no report: {error}"

    for field in FIELDS:
        pattern = re.compile(rf"^{re.escape(field)}\s+({NUMBER})$")
        if not any(pattern.match(line) for line in lines):
            return f"{path}: missing or unparsed field '{field}'"

    # Path table
    try:
        start = next(i for i, line in enumerate(lines) if line.startswith("Ten worst endpoints"))
    except StopIteration:
        return f"{path}: missing the ten worst endpoints"
    rows = lines[start + 2:start + 12]
    row = re.compile(rf"^\d+\s+{NUMBER}\s+{NUMBER}\s+\S+ -> \S+$")
    if len(rows) != 10 or not all(row.match(line) for line in rows):
        return f"{path}: ten worst endpoints unparsed"

    # Unit table
    try:
        start = next(i for i, line in enumerate(lines) if line.startswith("Worst slack by unit"))
    except StopIteration:
        return f"{path}: missing the unit table"
    units = [line for line in lines[start + 2:] if line.strip()]
    unit = re.compile(rf"^\S+\s+{NUMBER}\s+\d+$")
    if not units or not all(unit.match(line) for line in units):
        return f"{path}: unit table unparsed"
    return None


if __name__ == "__main__":
    message = main(sys.argv[1]) if len(sys.argv) == 2 else "usage: check_report.py REPORT"
    if message:
        print(f"synth report check FAILED: {message}", file=sys.stderr)
        sys.exit(1)
    print(f"synth report check passed: {sys.argv[1]}")
