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
UNITS = ["u_tmx", "u_att", "u_spm", "u_head", "u_rnd", "u_nrm", "u_ffn", "u_rope",
         "u_wld", "u_dma", "u_cmd", "u_csr"]
NUMBER = r"-?\d+(?:\.\d+)?"


def section(lines, title):
    """Rows below the title and its column line, up to the next blank line."""
    try:
        start = next(i for i, line in enumerate(lines) if line.startswith(title))
    except StopIteration:
        return None
    rows = []
    for line in lines[start + 1:]:
        if not line.strip():
            break
        rows.append(line)
    return rows


def check(lines):
    values = {}
    for field in FIELDS:
        pattern = re.compile(rf"^{re.escape(field)}\s+({NUMBER})$")
        found = [pattern.match(line) for line in lines if pattern.match(line)]
        if len(found) != 1:
            return f"missing or unparsed field '{field}'"
        values[field] = float(found[0].group(1))

    # Path table
    rows = section(lines, "Ten worst endpoints")
    row = re.compile(rf"^\d+\s+{NUMBER}\s+{NUMBER}\s+\S+ -> \S+$")
    if rows is None or len(rows) != 11 or not all(row.match(line) for line in rows[1:]):
        return "ten worst endpoints missing or unparsed"

    # Slack by unit
    rows = section(lines, "Worst slack by unit")
    row = re.compile(rf"^\S+\s+{NUMBER}\s+\d+$")
    if not rows or len(rows) < 2 or not all(row.match(line) for line in rows[1:]):
        return "unit slack table missing or unparsed"

    # Cells by unit
    rows = section(lines, "Cells and area by unit")
    row = re.compile(rf"^(\S+)\s+(\d+)\s+(\d+)\s+(\d+)\s+({NUMBER})\s+({NUMBER})$")
    if not rows or len(rows) < 2:
        return "unit cell table missing"
    matches = [row.match(line) for line in rows[1:]]
    if not all(matches):
        return "unit cell table unparsed"
    names = [match.group(1) for match in matches]
    if lines[0].startswith("sn_top "):
        missing = [unit for unit in UNITS if unit not in names]
        if missing:
            return f"unit cell table lacks {' '.join(missing)}"
    if sum(int(match.group(2)) for match in matches) != values["cells"]:
        return "unit cell table does not add up to the cell count"
    if sum(int(match.group(4)) for match in matches) != values["macros"]:
        return "unit cell table does not add up to the macro count"

    # Flop arrays
    rows = section(lines, "Largest flop arrays")
    row = re.compile(rf"^\S+\s+\d+\s+{NUMBER}\s+\S+$")
    if not rows or len(rows) < 2 or not all(row.match(line) for line in rows[1:]):
        return "flop array table missing or unparsed"

    # Path details
    rows = section(lines, "Worst path per pair")
    head = re.compile(rf"^\d+  slack {NUMBER} ps  arrival {NUMBER} ps  levels \d+$")
    end = re.compile(r"^   (from|to)\s+rtl/\S+\.sv  \S+  \S+$")
    through = re.compile(r"^   through\s+\S+( \S+)*$")
    if not rows:
        return "path details missing"
    paths = 0
    index = 0
    while index < len(rows):
        if not head.match(rows[index]) or len(rows) < index + 3:
            return f"path details unparsed at '{rows[index]}'"
        start, finish = rows[index + 1], rows[index + 2]
        if not (end.match(start) and start.split()[0] == "from"
                and end.match(finish) and finish.split()[0] == "to"):
            return f"path ends unparsed after '{rows[index]}'"
        index += 3
        if index < len(rows) and rows[index].startswith("   through"):
            if not through.match(rows[index]):
                return f"path nets unparsed at '{rows[index]}'"
            index += 1
        paths += 1
    if paths == 0:
        return "no path details"
    return None


def main(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        return f"no report: {error}"
    message = check(lines)
    return f"{path}: {message}" if message else None


if __name__ == "__main__":
    message = main(sys.argv[1]) if len(sys.argv) == 2 else "usage: check_report.py REPORT"
    if message:
        print(f"synth report check FAILED: {message}", file=sys.stderr)
        sys.exit(1)
    print(f"synth report check passed: {sys.argv[1]}")
