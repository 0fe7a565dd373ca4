#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).parent
TABLE = HERE / "mutants.tsv"
ENABLED = HERE / "enabled.txt"
WAIVERS = HERE / "waivers.tsv"
WORK = ROOT / "build" / "mutants"
TIME_LIMIT = 900
BUILD_JOBS = 2


def read_list(path):
    if not path.exists():
        return []
    return [line.split("#")[0].strip() for line in path.read_text().splitlines() if line.split("#")[0].strip()]


EQUIVALENT = HERE / "equivalent.txt"
MACROS = ["fakeram7_64x256", "fakeram7_256x256", "fakeram7_2048x39", "fakeram7_256x32"]


def prove_equivalent(row, copy):
    """Prove the mutated module equal to the original with eqy."""
    original = ROOT / row["file"]
    module = re.search(r"^module\s+(\w+)", original.read_text(), re.M).group(1)
    unit_dir = original.parent
    shared = [ROOT / "rtl/pkg/sn_pkg.sv", *sorted((ROOT / "rtl/if").glob("*.sv"))]
    shared += [ROOT / "rtl/common" / name for name in ("sn_fifo.sv", "sn_ram_sp.sv", "sn_ram_tp.sv")]
    shared += sorted((ROOT / "rtl/macro_models").glob("*.sv"))
    others = [path for path in sorted(unit_dir.glob("*.sv")) if not path.name.endswith("_chk.sv")]
    blackbox = " ".join(f"--blackboxed-module {name}" for name in MACROS)

    def read(source):
        files = [str(path) for path in shared]
        files += [str(source if path == original else path) for path in others]
        return (f"read_slang --top {module} --allow-toplevel-iface-ports {blackbox} "
                + " ".join(files) + f"\nprep -top {module}\n")

    config = copy / "equiv.eqy"
    config.write_text("[gold]\n" + read(original) + "\n[gate]\n" + read(copy / row["file"])
                      + "\n[strategy sat]\nuse sat\ndepth 10\n"
                      + "\n[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n")
    try:
        result = subprocess.run(["eqy", "-f", str(config)], cwd=copy, capture_output=True,
                                text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "equivalent" if result.returncode == 0 else "survived"


def run_one(row):
    copy = WORK / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    # Everything the Makefile reads, so a missing include shows up here
    for name in ("rtl", "dv", "syn", "Makefile"):
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / name)

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that moved is still the same line when its text is unique
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "gone"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    if row["id"] in set(read_list(EQUIVALENT)):
        outcome = prove_equivalent(row, copy)
        if outcome == "equivalent":
            shutil.rmtree(copy, ignore_errors=True)
        return row, outcome

    kind, name = row["test"].split(":", 1)
    if kind != "unit":
        return row, "no-runner"
    command = ["make", "--no-print-directory", "unit", f"UNIT={name}", "BUILD=build",
               f"JOBS={BUILD_JOBS}"]
    try:
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    output = result.stdout + result.stderr
    if f"unit {name}: PASS" in output:
        outcome = "survived"
    elif f"unit {name}: FAIL" in output:
        outcome = "killed"
    else:
        outcome = "build-error"
        (WORK / f"m{row['id']}.log").write_text(output)
    shutil.rmtree(copy, ignore_errors=True)
    return row, outcome


def main():
    global BUILD_JOBS
    parser = argparse.ArgumentParser()
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=BUILD_JOBS,
                        help="C++ compile jobs of each mutant's unit build")
    parser.add_argument("--id", action="append", default=[])
    args = parser.parse_args()
    BUILD_JOBS = args.build_jobs

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = set(read_list(ENABLED))
    waived = {line.split("\t")[0] for line in read_list(WAIVERS)}
    selected = [row for row in rows if row["test"] in enabled and (not args.id or row["id"] in args.id)]
    skipped = [row for row in rows if row["test"] not in enabled]
    if not selected:
        print("mutants: no table row belongs to an enabled test")
        return 1

    # One row of each test first, so that no two copies of a unit compile the
    # whole unit at once, and the later copies find its objects in ccache
    first = {}
    for row in selected:
        first.setdefault(row["test"], row)
    selected = list(first.values()) + [row for row in selected if row not in first.values()]

    WORK.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.workers) as pool:
        for row, outcome in pool.map(run_one, selected):
            results.append((row, outcome))
            print(f"mutant {row['id']:>3} {row['unit']:<5} {row['file']}:{row['line']} {outcome}")
            log = WORK / f"m{row['id']}.log"
            if outcome == "build-error" and log.exists():
                print("".join(log.read_text().splitlines(keepends=True)[-12:]), end="")

    killed = sum(1 for _, outcome in results if outcome in ("killed", "equivalent"))
    waived_survivors = [row for row, outcome in results if outcome == "survived" and row["id"] in waived]
    bad = [(row, outcome) for row, outcome in results
           if outcome not in ("killed", "equivalent") and row["id"] not in waived]
    print(f"mutants not run, their test not yet enabled: {len(skipped)}")
    print(f"mutants waived: {len(waived_survivors)}")
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
