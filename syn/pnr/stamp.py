#!/usr/bin/env python3
"""Remove a unit's flow results of one size when its inputs have changed since they were made."""

import hashlib
import shutil
import sys
from pathlib import Path

FLOW_DIRS = ["RESULTS_DIR", "LOG_DIR", "REPORTS_DIR", "OBJECTS_DIR"]
FLOW_INPUTS = ["DESIGN_CONFIG", "SDC_FILE", "VERILOG_FILES", "VERILOG_INCLUDE_DIRS"]
HEADER_SUFFIXES = {".svh", ".vh"}
STAMP_NAME = "sn_stamp.txt"


def read_values(lines, names):
    values = {}
    for line in lines:
        name, colon, value = line.rstrip("\n").partition(":")
        if colon and name in names:
            values[name] = " ".join(value.split())
    missing = [name for name in names if name not in values]
    if missing:
        sys.exit(f"stamp: the flow printed no {' '.join(missing)}")
    return values


def input_files(values):
    sources = [Path(name) for name in values["VERILOG_FILES"].split()]
    folders = {path.parent for path in sources}
    folders.update(Path(name) for name in values["VERILOG_INCLUDE_DIRS"].split())
    headers = {path for folder in folders for path in folder.rglob("*")
               if path.suffix in HEADER_SUFFIXES}
    return [Path(values["DESIGN_CONFIG"]), Path(values["SDC_FILE"])] + sources + sorted(headers)


def make_stamp(values, names):
    lines = [f"{name}: {values[name]}" for name in names]
    for path in input_files(values):
        if not path.is_file():
            sys.exit(f"stamp: no input file {path}")
        lines.append(f"{path}: {hashlib.sha256(path.read_bytes()).hexdigest()}")
    return lines


def changes(old_lines, new_lines):
    old = dict(line.partition(": ")[::2] for line in old_lines)
    new = dict(line.partition(": ")[::2] for line in new_lines)
    keys = sorted(key for key in old.keys() | new.keys() if old.get(key) != new.get(key))
    return ", ".join(keys[:6]) + (f" and {len(keys) - 6} more" if len(keys) > 6 else "")


def main():
    design, size, *names = sys.argv[1:]
    names = sorted(set(names + FLOW_DIRS + FLOW_INPUTS))
    values = read_values(sys.stdin, names)
    stamp = make_stamp(values, names)

    # Only this unit and size
    dirs = [Path(values[name]) for name in FLOW_DIRS]
    for folder in dirs:
        if folder.parts[-2:] != (design, size):
            sys.exit(f"stamp: {folder} is not a folder of {design} at size {size}")

    stamp_file = dirs[0] / STAMP_NAME
    old = stamp_file.read_text().splitlines() if stamp_file.is_file() else None
    if old == stamp:
        return

    present = [folder for folder in dirs if folder.exists()]
    if present:
        reason = "no stamp" if old is None else "changed " + changes(old, stamp)
        print(f"{design} {size}: {reason}, so its flow results are removed")
        for folder in present:
            shutil.rmtree(folder)

    dirs[0].mkdir(parents=True)
    stamp_file.write_text("\n".join(stamp) + "\n")


if __name__ == "__main__":
    main()
