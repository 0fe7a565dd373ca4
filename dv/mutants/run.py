#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).parent
TABLE = HERE / "mutants.tsv"
ENABLED = HERE / "enabled.txt"
WAIVERS = HERE / "waivers.tsv"
EQUIVALENT = HERE / "equivalent.txt"
TOP_TESTS = ROOT / "dv" / "tests" / "top_tests.txt"
WORK = ROOT / "build" / "mutants"
BUILD_LIMIT = 3600
TIME_LIMIT = 900
BUILD_JOBS = 2
COVERAGE = True
TICK = os.sysconf("SC_CLK_TCK")
MACROS = ["fakeram7_64x256", "fakeram7_256x256", "fakeram7_2048x39", "fakeram7_256x32"]

# Outcomes that count for the design; every other one is a runner error
GOOD = ("killed", "equivalent")


def read_list(path):
    if not path.exists():
        return []
    return [line.split("#")[0].strip() for line in path.read_text().splitlines() if line.split("#")[0].strip()]


def reaped_cpu(pid):
    """User plus system seconds of the children that a running process has reaped."""
    fields = Path(f"/proc/{pid}/stat").read_text().rsplit(")", 1)[1].split()
    return (int(fields[13]) + int(fields[14])) / TICK


def run_phased(command, cwd, log, started, run_limit, on_built=None):
    """Run a build followed by a simulation, each against its own limit.

    The build has BUILD_LIMIT seconds until started() holds, and the
    simulation run_limit seconds from then. Returns the exit code, or
    "build-timeout" or "timeout", with the CPU seconds of the build and of
    the whole command.
    """
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        begin = time.monotonic()
        run_start = None
        build_cpu = None
        status = None
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            now = time.monotonic()
            if run_start is None and started():
                run_start = now
                build_cpu = reaped_cpu(process.pid)
                if on_built:
                    on_built()
            if run_start is None and now - begin > BUILD_LIMIT:
                status = "build-timeout"
            elif run_start is not None and now - run_start > run_limit:
                status = "timeout"
            if status:
                os.killpg(process.pid, signal.SIGKILL)
                _, wait_status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.5)
        process.returncode = os.waitstatus_to_exitcode(wait_status)
    total_cpu = usage.ru_utime + usage.ru_stime
    if build_cpu is None:
        build_cpu = total_cpu
    return (status or process.returncode), build_cpu, total_cpu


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
    # eqy runs one yosys per partition, about 2,200 for sn_head_fetch, so the
    # row gets the same jobs as a build. A partition merge would cut that, but
    # yosys crashed partitioning the merged module.
    log = copy / "eqy.log"
    status, _, cpu = run_phased(["eqy", "-j", str(BUILD_JOBS), "-f", str(config)], copy, log,
                                lambda: True, TIME_LIMIT)
    text = log.read_text(errors="replace")
    if status == 0:
        return "equivalent", 0.0, cpu
    if status == "timeout":
        return "timeout", 0.0, cpu
    if re.search(r"Failed to prove equivalence|Could not prove equivalence", text):
        return "survived", 0.0, cpu
    return "eqy-error", 0.0, cpu


def top_test_line(name):
    for line in TOP_TESTS.read_text().splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) == 5 and fields[0] == name and not line.lstrip().startswith("#"):
            return line, fields
    return None, None


def run_unit(name, copy, log, on_built):
    unit_dir = copy / "build" / ("cov/unit" if COVERAGE else "unit") / name
    command = ["make", "--no-print-directory", "unit", f"UNIT={name}", "BUILD=build",
               f"JOBS={BUILD_JOBS}"]
    if COVERAGE:
        command.append("COVERAGE=1")
    # make unit builds and then runs in one recipe, so the simulation's clock
    # starts when the first seed opens its log
    status, build_cpu, cpu = run_phased(command, copy, log, (unit_dir / "run.log").exists, TIME_LIMIT,
                                          on_built)
    output = log.read_text(errors="replace")
    if status in ("build-timeout", "timeout"):
        return status, build_cpu, cpu, ""
    if f"unit {name}: PASS" in output:
        return "survived", build_cpu, cpu, ""
    if f"unit {name}: FAIL" in output:
        failed = [line for line in output.splitlines() if "%Error" in line or "%Fatal" in line]
        return "killed", build_cpu, cpu, failed[0].strip() if failed else ""
    return "build-error", build_cpu, cpu, ""


def run_top(name, copy, log, on_built):
    line, fields = top_test_line(name)
    if line is None or fields[4] != "pass":
        return "no-test", 0.0, 0.0, ""
    listing = copy / "mutant_tests.txt"
    listing.write_text(line + "\n")
    build_dir = copy / "build" / "top"
    # No coverage flags here. run_top.py names the testbench by its absolute
    # path, so a copy misses the objects of CI's top-level builds anyway, and
    # the plain build takes about 230 s of CPU against 490 s with coverage.
    command = [sys.executable, "dv/tests/run_top.py", "--tests", str(listing), "--build-dir",
               str(build_dir), "-j", str(BUILD_JOBS), "--timeout", str(TIME_LIMIT)]
    # run_top.py stops the simulation at TIME_LIMIT itself, and the margin
    # here only covers its report
    status, build_cpu, cpu = run_phased(command, copy, log,
                                        (build_dir / "cases" / name / "sim.log").exists,
                                        TIME_LIMIT + 120, on_built)
    output = log.read_text(errors="replace")
    if status in ("build-timeout", "timeout"):
        return status, build_cpu, cpu, ""
    if re.search(rf"^PASS\s+{re.escape(name)} ", output, re.M):
        return "survived", build_cpu, cpu, ""
    found = re.search(rf"^FAIL\s+{re.escape(name)}(?: \(.*?\))?: (.*)$", output, re.M)
    if not found:
        return "build-error", build_cpu, cpu, ""
    reason = found.group(1)
    if "wall-clock limit" in reason:
        return "timeout", build_cpu, cpu, reason
    if "build failed" in reason:
        return "build-error", build_cpu, cpu, reason
    if "case generation" in reason:
        return "case-error", build_cpu, cpu, reason
    return "killed", build_cpu, cpu, reason


def run_one(row, on_built):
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
            return "gone", 0.0, 0.0, ""
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    if row["id"] in set(read_list(EQUIVALENT)):
        outcome, build_cpu, cpu = prove_equivalent(row, copy)
        result = (outcome, build_cpu, cpu, "")
    else:
        kind, name = row["test"].split(":", 1)
        log = WORK / f"m{row['id']}.log"
        if kind == "unit":
            result = run_unit(name, copy, log, on_built)
        elif kind == "top":
            result = run_top(name, copy, log, on_built)
        else:
            result = ("no-runner", 0.0, 0.0, "")
    if result[0] in GOOD or result[0] == "survived":
        shutil.rmtree(copy, ignore_errors=True)
    return result


class Schedule:
    """Rows in order, where the later rows of a test wait for its first build.

    The copies of one test share all but a few object files, so a later row
    started while the first one still compiles would compile the test again.
    Rows proved by eqy build nothing and go in their turn.
    """

    def __init__(self, rows, proved):
        self.pending = list(rows)
        self.proved = proved
        self.started = set()
        self.built = set()
        self.lock = threading.Condition()

    def take(self):
        with self.lock:
            while self.pending:
                for row in self.pending:
                    test = row["test"]
                    if row["id"] in self.proved or test not in self.started or test in self.built:
                        self.pending.remove(row)
                        if row["id"] not in self.proved:
                            self.started.add(test)
                        return row
                self.lock.wait()
            return None

    def mark_built(self, row):
        if row["id"] in self.proved:
            return
        with self.lock:
            self.built.add(row["test"])
            self.lock.notify_all()


def main():
    global BUILD_JOBS, COVERAGE, WORK
    parser = argparse.ArgumentParser()
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=BUILD_JOBS,
                        help="C++ compile jobs of each mutant's build")
    parser.add_argument("--plain", action="store_true",
                        help="build unit rows without the coverage flags of CI's unit builds")
    parser.add_argument("--id", action="append", default=[])
    parser.add_argument("--work", type=Path, default=WORK,
                        help="folder of the mutated copies and their logs")
    args = parser.parse_args()
    BUILD_JOBS = args.build_jobs
    WORK = args.work.resolve()
    COVERAGE = not args.plain

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = set(read_list(ENABLED))
    waived = {line.split("\t")[0] for line in read_list(WAIVERS)}
    selected = [row for row in rows if row["test"] in enabled and (not args.id or row["id"] in args.id)]
    skipped = [row for row in rows if row["test"] not in enabled]
    if not selected:
        print("mutants: no table row belongs to an enabled test")
        return 1

    # Top-level rows first, because their full build is the longest, then
    # one row of each unit test, then the rest
    proved = set(read_list(EQUIVALENT))
    first = {}
    for row in sorted(selected, key=lambda row: not row["test"].startswith("top:")):
        if row["id"] not in proved:
            first.setdefault(row["test"], row)
    order = list(first.values()) + [row for row in selected if row not in first.values()]

    WORK.mkdir(parents=True, exist_ok=True)
    schedule = Schedule(order, proved)
    results = []
    report = threading.Lock()

    def worker():
        while (row := schedule.take()) is not None:
            try:
                outcome, build_cpu, cpu, reason = run_one(row, lambda: schedule.mark_built(row))
            except Exception as error:
                outcome, build_cpu, cpu, reason = "runner-error", 0.0, 0.0, repr(error)
            # A failed build releases the test's later rows too
            schedule.mark_built(row)
            with report:
                results.append((row, outcome, build_cpu, cpu))
                print(f"mutant {row['id']:>3} {row['unit']:<5} {row['file']}:{row['line']} {outcome} "
                      f"(build {build_cpu:.0f} s CPU, run {cpu - build_cpu:.0f} s CPU)"
                      + (f": {reason}" if reason else ""), flush=True)
                log = WORK / f"m{row['id']}.log"
                if outcome not in GOOD and outcome != "survived" and log.exists():
                    print("".join(log.read_text(errors="replace").splitlines(keepends=True)[-12:]),
                          end="", flush=True)

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.workers))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    killed = sum(1 for _, outcome, _, _ in results if outcome in GOOD)
    waived_survivors = [row for row, outcome, _, _ in results if outcome == "survived" and row["id"] in waived]
    bad = [(row, outcome) for row, outcome, _, _ in results
           if outcome not in GOOD and not (outcome == "survived" and row["id"] in waived)]
    build_total = sum(build_cpu for _, _, build_cpu, _ in results)
    total = sum(cpu for _, _, _, cpu in results)
    print(f"mutants not run, their test not in enabled.txt: {len(skipped)}")
    print(f"mutants waived: {len(waived_survivors)}")
    print(f"CPU of the rows: {total:.0f} s, of which builds {build_total:.0f} s")
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
