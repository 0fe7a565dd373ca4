#!/usr/bin/env python3
"""Formal runner: prove every task of dv/formal/*.sby, run the planted bugs, or both."""

import argparse
import csv
import ctypes
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from fnmatch import fnmatch
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = Path("dv/formal")
PLANTED_HEADER = ["id", "sby", "task", "file", "old", "new", "note"]
SBY = os.environ.get("SBY", "sby")
POLL = 0.5
PR_SET_CHILD_SUBREAPER = 36
HISTORY = "cpu_times.tsv"

# Rough CPU seconds of the longer jobs, used only to start the longest first.
# The figures of the last run in the output folder take precedence, and a job
# that is in neither counts as short.
UNKNOWN_COST = 20.0
TASK_COST = {
    "div_equiv bmc_out8": 550,
    "abort_loop logits_cover": 360,
    "abort_loop fill_cover": 350,
    "div_equiv prove_out20": 320,
    "div_equiv prove_out8": 300,
    "abort_loop spill_cover": 300,
    "div_equiv bmc_out20": 290,
    "abort_loop attend_cover": 200,
    "abort_loop matmul_cover": 160,
    "abort_loop matmul": 150,
    "sched_cmd ops_cover": 130,
    "abort_loop fill": 120,
    "abort_loop attend": 95,
    "abort drain": 85,
    "cmd_spill_bmc bmc": 85,
    "abort_loop spill": 60,
    "abort_loop logits": 55,
    "cmd_spill cover": 55,
    "abort fetch": 50,
    "dma_wr prove": 45,
}
PLANTED_COST = {
    "cmd_spill-1": 85,
    "abort-5": 75,
    "abort-4": 55,
    "dma_wr-4": 45,
    "dma_wr-5": 35,
    "abort-1": 30,
    "abort-3": 30,
}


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


def session_members(session):
    """Processes of a session that are still running or wait for us to reap them."""
    members = []
    for entry in Path("/proc").glob("[0-9]*"):
        try:
            fields = (entry / "stat").read_text().rpartition(")")[2].split()
        except OSError:
            continue
        if int(fields[3]) != session:
            continue
        # A zombie of another parent is not ours to wait for
        if fields[0] == "Z" and int(fields[1]) != os.getpid():
            continue
        members.append(int(entry.name))
    return members


class Reaper:
    """Reaps every child and charges its CPU time to the sby session it ran in.

    sby starts each engine in its own process group and leaves an engine it
    stops unreaped, so we become the subreaper of our descendants. Otherwise a
    killed task would leave its solvers running and their CPU time uncounted.
    """

    def __init__(self):
        self.condition = threading.Condition()
        self.exited = {}
        self.cpu = {}
        try:
            libc = ctypes.CDLL(None, use_errno=True)
            libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)
        except (OSError, AttributeError):
            pass
        threading.Thread(target=self.loop, daemon=True).start()

    def loop(self):
        while True:
            try:
                info = os.waitid(os.P_ALL, 0, os.WEXITED | os.WNOWAIT)
            except ChildProcessError:
                time.sleep(POLL)
                continue
            if info is None:
                continue

            # The session is read before the reap, while /proc still holds the zombie
            session = None
            try:
                fields = Path(f"/proc/{info.si_pid}/stat").read_text().rpartition(")")[2].split()
                session = int(fields[3])
            except (OSError, IndexError, ValueError):
                pass
            pid, status, usage = os.wait4(info.si_pid, 0)
            cpu = usage.ru_utime + usage.ru_stime
            with self.condition:
                self.exited[pid] = status
                if session is not None:
                    self.cpu[session] = self.cpu.get(session, 0.0) + cpu
                self.condition.notify_all()

    def wait(self, pid, deadline):
        """Exit status of pid, or None once the deadline has passed."""
        with self.condition:
            while pid not in self.exited:
                remaining = deadline - time.monotonic()
                if remaining <= 0:
                    return None
                self.condition.wait(min(remaining, POLL))
            return self.exited.pop(pid)

    def close(self, session):
        """Kills what is left of a session, waits for its reaps and returns its CPU seconds."""
        while True:
            members = session_members(session)
            if not members:
                break
            for pid in members:
                try:
                    os.kill(pid, signal.SIGKILL)
                except OSError:
                    pass
            with self.condition:
                self.condition.wait(POLL)
        with self.condition:
            self.exited.pop(session, None)
            return self.cpu.pop(session, 0.0)


def run_task(reaper, cwd, sby_file, task, prefix, limit):
    """Runs one task in its own session. Returns (status, has_trace, seconds, cpu, workdir)."""
    workdir = Path(f"{prefix}_{task}" if task else prefix)
    # Tasks of one file run at once, and with --prefix they would share one
    # status database, which a starting task clears under a running one
    command = [SBY, "-f", "-d", str(workdir), str(sby_file)]
    if task:
        command.append(task)
    log = Path(f"{workdir}.log")
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            out.write(f"cannot start {SBY}: {error}\n")
            return "ERROR", False, 0.0, 0.0, workdir
        wait_status = reaper.wait(process.pid, start + limit)
        timed_out = wait_status is None
        cpu = reaper.close(process.pid)
        process.returncode = -1 if timed_out else os.waitstatus_to_exitcode(wait_status)
    seconds = time.monotonic() - start
    status, has_trace = outcome(Path(cwd) / workdir, process.returncode, timed_out)
    return status, has_trace, seconds, cpu, workdir


class Job:
    """One proof task or one planted row, with its cost estimate for the schedule."""

    def __init__(self, kind, name, task, row=None):
        self.kind = kind
        self.name = name
        self.task = task
        self.row = row

    @property
    def key(self):
        if self.kind == "planted":
            return f"planted {self.row['id']} {self.task}"
        return f"{self.name} {self.task}".strip()


def expected_cost(job, history):
    """CPU seconds expected for a job: the last run if known, else the table, else short."""
    if job.key in history:
        return history[job.key]
    if job.kind == "planted":
        return PLANTED_COST.get(job.row["id"], UNKNOWN_COST)
    return TASK_COST.get(job.key, UNKNOWN_COST)


def read_history(out):
    history = {}
    path = out / HISTORY
    if path.exists():
        for line in path.read_text().splitlines():
            key, _, seconds = line.rpartition("\t")
            try:
                history[key] = float(seconds)
            except ValueError:
                continue
    return history


def write_history(out, history):
    lines = [f"{key}\t{seconds:.1f}" for key, seconds in sorted(history.items())]
    (out / HISTORY).write_text("".join(line + "\n" for line in lines))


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


def prove_jobs():
    jobs = []
    for sby_file in sorted((ROOT / FORMAL).glob("*.sby")):
        for task in sby_tasks(sby_file):
            jobs.append(Job("prove", sby_file.stem, task))
    return jobs


def planted_jobs():
    table = read_planted(ROOT / FORMAL / "planted.tsv")
    return [Job("planted", row["sby"], row["task"], row) for row in table]


def run_job(reaper, job, args, out):
    """Runs one job and returns its run_task result and a setup error or None."""
    if job.kind == "prove":
        sby_file = FORMAL / f"{job.name}.sby"
        return run_task(reaper, ROOT, sby_file, job.task, out / job.name, args.time_limit), None
    scratch = out / "planted" / job.row["id"]
    error = plant(scratch, job.row)
    if error:
        return ("ERROR", False, 0.0, 0.0, None), error
    result = run_task(reaper, scratch, FORMAL / f"{job.name}.sby", job.task,
                      scratch / "out" / job.name, args.time_limit)
    return result, None


def report(job, result, error, args, out):
    """Prints one finished job and returns whether it met its goal."""
    status, has_trace, seconds, cpu, workdir = result
    times = f"{seconds:7.1f} s {cpu:7.1f} s CPU"
    if job.kind == "prove":
        print(f"{job.key:40s} {status:8s} {times}", flush=True)
        if status != "PASS":
            print(f"  see {workdir}.log", flush=True)
        return status == "PASS"

    # A planted row must fail its task with a counterexample
    caught = status == "FAIL" and has_trace
    verdict = "caught" if caught else "MISSED"
    label = f"{job.row['id']} {job.name} {job.task}"
    print(f"{label:40s} {status:8s} {verdict:7s} {times}", flush=True)
    if error:
        print(f"  {error}", flush=True)
    elif not caught:
        print(f"  see {workdir}.log", flush=True)
    elif not args.keep:
        shutil.rmtree(out / "planted" / job.row["id"] / "rtl", ignore_errors=True)
        shutil.rmtree(out / "planted" / job.row["id"] / "dv", ignore_errors=True)
    return caught


def run_jobs(jobs, args):
    """Runs every job in one pool, the longest expected first."""
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    history = read_history(out)
    jobs = sorted(jobs, key=lambda job: expected_cost(job, history), reverse=True)
    reaper = Reaper()
    start = time.monotonic()
    total_cpu = 0.0
    failed = {"prove": 0, "planted": 0}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_job, reaper, job, args, out): job for job in jobs}
        for future in as_completed(futures):
            job = futures[future]
            result, error = future.result()
            total_cpu += result[3]
            if not error:
                history[job.key] = result[3]
            if not report(job, result, error, args, out):
                failed[job.kind] += 1
    write_history(out, history)

    counts = {kind: sum(job.kind == kind for job in jobs) for kind in failed}
    if counts["prove"]:
        print(f"formal prove: {counts['prove'] - failed['prove']} of {counts['prove']} tasks PASS")
    if counts["planted"]:
        print(f"formal planted: {counts['planted'] - failed['planted']} of {counts['planted']} "
              "rows caught")
    print(f"formal: {len(jobs)} jobs, {time.monotonic() - start:.0f} s wall, "
          f"{total_cpu:.0f} s CPU")
    return 1 if any(failed.values()) else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["prove", "planted", "all"],
                        help="the proof tasks, the planted rows, or both in one pool")
    parser.add_argument("--out", default="build/formal", help="output folder")
    parser.add_argument("--jobs", type=int, default=4, help="tasks run at once")
    parser.add_argument("--time-limit", type=float, default=600.0,
                        help="seconds per task before it counts as failed")
    parser.add_argument("--keep", action="store_true", help="keep the copies of caught rows")
    parser.add_argument("--only", nargs="+", metavar="PATTERN",
                        help="run only the jobs whose name matches a pattern, "
                             "for example 'abort fetch' or 'planted dma_rd-*'")
    args = parser.parse_args()

    jobs = []
    if args.mode in ("prove", "all"):
        jobs += prove_jobs()
        if not jobs:
            print("formal: no .sby files found")
            return 1
    if args.mode in ("planted", "all"):
        planted = planted_jobs()
        if not planted:
            print("formal planted: the table has no rows")
            return 1
        jobs += planted
    if args.only:
        jobs = [job for job in jobs if any(fnmatch(job.key, pattern) for pattern in args.only)]
        if not jobs:
            print("formal: no job matches --only")
            return 1
    return run_jobs(jobs, args)


if __name__ == "__main__":
    sys.exit(main())
