#!/usr/bin/env python3
"""Formal runner: prove every task of dv/formal/*.sby, or run the planted bugs."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = Path("dv/formal")
PLANTED_HEADER = ["id", "sby", "task", "file", "old", "new", "note"]
SBY = os.environ.get("SBY", "sby")


def sby_tasks(path):
    """Task names of one .sby file, or [""] when it has no [tasks] section."""
    tasks = []
    section = None
    for line in path.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        header = re.fullmatch(r"\[(\w+)\]", text)
        if header:
            section = header.group(1)
            continue
        if section == "tasks" and text:
            name = text.split()[0]
            if name != "--":
                tasks.append(name.rstrip(":"))
    return tasks or [""]


def outcome(workdir, returncode, timed_out):
    """PASS, FAIL, UNKNOWN, ERROR or TIMEOUT, and whether a counterexample was written."""
    if timed_out:
        return "TIMEOUT", False
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    traces = [p for p in workdir.glob("engine_*/trace*") if p.suffix in (".vcd", ".yw", ".aiw")]
    if status == "PASS" and returncode != 0:
        status = "ERROR"
    return status, bool(traces)


def run_task(cwd, sby_file, task, prefix, limit):
    """Runs one task in its own process group and returns (status, has_trace, seconds, workdir)."""
    workdir = Path(f"{prefix}_{task}" if task else prefix)
    # Tasks of one file run at once, and with --prefix they would share one
    # status database, which a starting task clears under a running one
    command = [SBY, "-f", "-d", str(workdir), str(sby_file)]
    if task:
        command.append(task)
    log = Path(f"{workdir}.log")
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    timed_out = False
    with open(log, "w") as out:
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            out.write(f"cannot start {SBY}: {error}\n")
            return "ERROR", False, 0.0, workdir
        try:
            returncode = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # The engines are children of sby, so the whole group goes
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
            returncode = process.wait()
    seconds = time.monotonic() - start
    status, has_trace = outcome(Path(cwd) / workdir, returncode, timed_out)
    return status, has_trace, seconds, workdir


def prove(args):
    out = Path(args.out).resolve()
    jobs = []
    folder = FORMAL / args.folder
    for sby_file in sorted((ROOT / folder).glob("*.sby")):
        for task in sby_tasks(sby_file):
            jobs.append((sby_file.stem, task))
    if not jobs:
        print("formal: no .sby files found")
        return 1

    def one(job):
        name, task = job
        return job, run_task(ROOT, folder / f"{name}.sby", task, out / name, args.time_limit)

    failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(one, job) for job in jobs]
        for future in as_completed(futures):
            (name, task), (status, _, seconds, workdir) = future.result()
            label = f"{name} {task}".strip()
            print(f"{label:40s} {status:8s} {seconds:7.1f} s", flush=True)
            if status != "PASS":
                failed += 1
                print(f"  see {workdir}.log", flush=True)
    print(f"formal prove: {len(jobs) - failed} of {len(jobs)} tasks PASS")
    return 1 if failed else 0


def read_planted(path):
    with open(path, newline="") as handle:
        reader = csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        rows = [row for row in reader if row and not row[0].startswith("#")]
    if not rows or rows[0] != PLANTED_HEADER:
        raise SystemExit(f"{path}: header must be {' '.join(PLANTED_HEADER)}")
    table = []
    for row in rows[1:]:
        if len(row) != len(PLANTED_HEADER):
            raise SystemExit(f"{path}: row {row[0]} has {len(row)} fields")
        table.append(dict(zip(PLANTED_HEADER, row)))
    ids = [row["id"] for row in table]
    if len(ids) != len(set(ids)):
        raise SystemExit(f"{path}: duplicate ids")
    return table


def plant(scratch, row):
    """Copies rtl/ and dv/ into scratch and swaps the row's line. Returns an error or None."""
    if scratch.exists():
        shutil.rmtree(scratch)
    scratch.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, scratch / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    sby_file = scratch / FORMAL / f"{row['sby']}.sby"
    if not sby_file.exists():
        return f"no {FORMAL}/{row['sby']}.sby"
    if row["task"] not in sby_tasks(sby_file):
        return f"no task {row['task']} in {row['sby']}.sby"
    target = scratch / row["file"]
    if not target.is_file():
        return f"no file {row['file']}"
    lines = target.read_text().splitlines(keepends=True)
    matches = [n for n, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) != 1:
        return f"old text occurs {len(matches)} times in {row['file']}"
    line = lines[matches[0]]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[matches[0]] = indent + row["new"] + ending
    target.write_text("".join(lines))
    return None


def planted(args):
    out = Path(args.out).resolve()
    table = read_planted(ROOT / FORMAL / "planted.tsv")
    if not table:
        print("formal planted: the table has no rows")
        return 1

    def one(row):
        scratch = out / "planted" / row["id"]
        error = plant(scratch, row)
        if error:
            return row, ("ERROR", False, 0.0, None), error
        result = run_task(scratch, FORMAL / f"{row['sby']}.sby", row["task"],
                          scratch / "out" / row["sby"], args.time_limit)
        return row, result, None

    failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(one, row) for row in table]
        for future in as_completed(futures):
            row, (status, has_trace, seconds, workdir), error = future.result()
            caught = status == "FAIL" and has_trace
            verdict = "caught" if caught else "MISSED"
            label = f"{row['id']} {row['sby']} {row['task']}"
            print(f"{label:40s} {status:8s} {verdict:7s} {seconds:7.1f} s", flush=True)
            if error:
                print(f"  {error}", flush=True)
            elif not caught:
                print(f"  see {workdir}.log", flush=True)
            if not caught:
                failed += 1
            elif not args.keep:
                shutil.rmtree(out / "planted" / row["id"] / "rtl", ignore_errors=True)
                shutil.rmtree(out / "planted" / row["id"] / "dv", ignore_errors=True)
    print(f"formal planted: {len(table) - failed} of {len(table)} rows caught")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["prove", "planted"])
    parser.add_argument("--out", default="build/formal", help="output folder")
    parser.add_argument("--jobs", type=int, default=4, help="tasks run at once")
    parser.add_argument("--time-limit", type=float, default=600.0,
                        help="seconds per task before it counts as failed")
    parser.add_argument("--keep", action="store_true", help="keep the copies of caught rows")
    parser.add_argument("--folder", default=".",
                        help="folder of the .sby files to prove, below dv/formal")
    args = parser.parse_args()
    return prove(args) if args.mode == "prove" else planted(args)


if __name__ == "__main__":
    sys.exit(main())
