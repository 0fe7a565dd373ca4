#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL over the top-level list and the unit tests."""

import argparse
import glob
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "coverage")
THRESHOLD = 90.0
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", os.path.join(HERE, "coverage.vlt")]
UNIT_VFLAGS = ("--binary --timing --assert -Wno-lint -Wno-style -Wno-fatal "
               "--x-assign unique --x-initial unique -O2 -CFLAGS -O1")
SIM_ARGS = "+verilator+rand+reset+2 +verilator+seed+1"
SKIPPED_FOLDERS = ("rtl/if/", "rtl/pkg/", "rtl/macro_models/")
KNOWN_POINTS = {("line", "block"), ("line", "case"), ("line", "elsif"), ("line", "if"),
                ("line", "else"), ("branch", "if"), ("branch", "else"), ("branch", "cond_then"),
                ("branch", "cond_else")}


class Checks:
    def __init__(self):
        self.rows = []

    def add(self, name, passed, detail=""):
        self.rows.append((name, passed, detail))
        return passed


def relative(path):
    if not os.path.isabs(path):
        path = os.path.join(ROOT, path)
    return os.path.relpath(os.path.realpath(path), ROOT)


def design_files():
    found = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        name = relative(path)
        if name.endswith("_chk.sv") or name.startswith(SKIPPED_FOLDERS):
            continue
        found.append(name)
    return found


# Runs

def run_top(build, jobs, timeout, log):
    command = [sys.executable, os.path.join(ROOT, "dv", "tests", "run_top.py"),
               "--build-dir", os.path.join(build, "top"), "-j", str(jobs),
               "--timeout", str(timeout), "--vflags", " ".join(COVERAGE_FLAGS)]
    with open(os.path.join(build, "top.log"), "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(os.path.join(build, "top.log")) as handle:
        text = handle.read()
    for line in text.splitlines():
        if line.startswith(("FAIL", "XFAIL", "XPASS", "BUILD FAILED")):
            log("  " + line)
    found = re.search(r"^(\d+) passed, (\d+) failed$", text, re.M)
    summary = found.group(0) if found else "no summary line"
    return result.returncode == 0 and found is not None, summary


def run_unit(name, build, vflags, jobs, timeout):
    folder = os.path.join(build, "unit", name)
    os.makedirs(folder, exist_ok=True)
    source = os.path.join(ROOT, "dv", "unit", name)
    if os.path.exists(os.path.join(source, "gen.py")):
        result = subprocess.run([sys.executable, os.path.join(source, "gen.py"), folder],
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            return False, "gen.py failed"
    bind = os.path.join(folder, "watchdog_bind.sv")
    with open(bind, "w") as handle:
        handle.write(f"bind tb_{name} sn_tb_watchdog u_watchdog (.clk(clk));\n")

    command = ["verilator", *vflags, "-j", str(jobs), *COVERAGE_FLAGS, "--top-module", f"tb_{name}",
               "-Mdir", os.path.join(folder, "obj"), "-f", os.path.join("dv", "unit", name, "files.f"),
               os.path.join("dv", "unit", "sn_tb_watchdog.sv"), bind, "-o", "sim"]
    with open(os.path.join(folder, "build.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return False, "build failed"

    # The model writes coverage.dat into its working folder at the end of the run
    dat = os.path.join(folder, "coverage.dat")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        try:
            result = subprocess.run([os.path.join(folder, "obj", "sim"), *shlex.split(SIM_ARGS),
                                     "+vectors=."], cwd=folder, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            returncode = result.returncode
        except subprocess.TimeoutExpired:
            returncode = None
    with open(os.path.join(folder, "run.log"), errors="replace") as handle:
        text = handle.read()
    if returncode is None:
        return False, f"time-out after {timeout} s"
    if returncode != 0 or "TEST PASSED" not in text:
        return False, f"exit code {returncode}, no TEST PASSED"
    if not os.path.exists(dat):
        return False, "no coverage.dat"
    return True, "passed"


def listed_data(build, dats, checks):
    """The unit data and the data of the listed top-level tests.

    Data left by tests no longer listed must not count, and a partial run
    (run_top.py -k) must not pass for the whole list.
    """
    sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))
    import run_top
    tests = run_top.read_tests(run_top.TEST_LIST)
    cases = os.path.join(build, "top", "cases")
    listed = {os.path.join(cases, test["name"], "coverage.dat") for test in tests}
    missing = [test["name"] for test in tests if test["expect"] == "pass"
               and os.path.join(cases, test["name"], "coverage.dat") not in dats]
    top = [path for path in dats if path in listed]
    units = [path for path in dats if not path.startswith(cases + os.sep)]
    checks.add("coverage files of the top-level list", bool(tests) and not missing,
               f"{len(top)} of {len(tests)} tests" + (f", none from {missing[:5]}" if missing else ""))
    return top + units


def merge(build, dats):
    merged = os.path.join(build, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged, *dats], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        return None, (result.stderr or result.stdout).strip().splitlines()[-1:]
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotate"), merged],
                   cwd=ROOT, capture_output=True, text=True)
    return merged, []


# Coverage data

def read_points(path):
    """Points summed over instances and builds, keyed by file, line, column, type and comment."""
    points = {}
    bad = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            found = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not found:
                bad.append(number)
                continue
            fields = {}
            for item in found.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                bad.append(number)
                continue
            key = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""), fields["t"],
                   fields.get("o", ""))
            if key not in points:
                points[key] = {"count": 0, "lines": parse_span(fields.get("S", ""))}
            points[key]["count"] += int(found.group(2))
    return points, bad


def parse_span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, checks):
    exclusions = {}
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or not fields[2].strip():
                problems.append(f"line {number}: no reason")
                continue
            name, span, _ = fields
            if not re.fullmatch(r"\d+(-\d+)?", span) or not os.path.exists(os.path.join(ROOT, name)):
                problems.append(f"line {number}: bad file or line range")
                continue
            exclusions.setdefault(name, set()).update(parse_span(span))
    checks.add("exclusions file", not problems, "; ".join(problems) or
               f"{sum(len(lines) for lines in exclusions.values())} lines excluded")
    return exclusions


def read_cover_list(path):
    entries = []
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                problems.append(number)
                continue
            entries.append(fields)
    return entries, problems


def tally(points, files, exclusions):
    """Per file: executable lines, lines hit, branch points, branch points hit, uncovered lines."""
    table = {name: {"lines": {}, "branches": 0, "branches_hit": 0, "missed_branches": []}
             for name in files}
    for (name, line, _column, kind, comment), point in points.items():
        if name not in table or kind not in ("line", "branch"):
            continue
        excluded = exclusions.get(name, set())
        entry = table[name]
        for covered in point["lines"] - excluded:
            entry["lines"][covered] = entry["lines"].get(covered, False) or point["count"] > 0
        if is_branch(kind, comment) and line not in excluded:
            entry["branches"] += 1
            if point["count"] > 0:
                entry["branches_hit"] += 1
            else:
                entry["missed_branches"].append((line, comment))
    return table


def is_branch(kind, comment):
    return kind == "branch" or (kind == "line" and comment != "block")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def spans(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


# Report

def report(build, merged, checks, out):
    points, bad = read_points(merged)
    unknown = sorted({(kind, comment) for (_, _, _, kind, comment) in points
                      if kind in ("line", "branch") and (kind, comment) not in KNOWN_POINTS})
    detail = f"{len(points)} points"
    if bad:
        detail = f"unparsed lines {bad[:5]}"
    elif unknown:
        detail = f"unknown point kinds {unknown}"
    checks.add("merged data parsed", not bad and not unknown and bool(points), detail)
    exclusions = read_exclusions(os.path.join(HERE, "exclusions.txt"), checks)
    files = design_files()
    table = tally(points, files, exclusions)

    out("")
    out("A branch is one arm point of Verilator's line coverage: the 'if' and 'else' arms of")
    out("every if statement (an implicit else included, and 'elsif' for an if whose else holds")
    out("another if), every case item including default, and both arms of every ?: operator")
    out("(cond_then, cond_else). Only the 'block' points are not branches. A line is covered")
    out("when at least one line or branch point spanning it was hit. Counts are summed over")
    out("every instance, build and test.")
    out("")
    out(f"{'file':36} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    line_total = line_hit = branch_total = branch_hit = 0
    scored = []
    for name in files:
        entry = table[name]
        lines = len(entry["lines"])
        hit = sum(entry["lines"].values())
        line_total += lines
        line_hit += hit
        branch_total += entry["branches"]
        branch_hit += entry["branches_hit"]
        if not lines and not entry["branches"]:
            out(f"{name:36} {'no points':>13}")
            continue
        line_pct = percent(hit, lines)
        branch_pct = percent(entry["branches_hit"], entry["branches"])
        scored.append((min(line_pct, branch_pct), name))
        out(f"{name:36} {hit:>6}/{lines:<6} {line_pct:>7.1f} "
            f"{entry['branches_hit']:>6}/{entry['branches']:<6} {branch_pct:>8.1f}")
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    out(f"{'total':36} {line_hit:>6}/{line_total:<6} {line_pct:>7.1f} "
        f"{branch_hit:>6}/{branch_total:<6} {branch_pct:>8.1f}")

    out("")
    out("Uncovered lines and branches of the ten lowest files")
    for _, name in sorted(scored)[:10]:
        entry = table[name]
        missed = [line for line, covered in entry["lines"].items() if not covered]
        arms = ", ".join(f"{line} {comment}" for line, comment in sorted(entry["missed_branches"]))
        out(f"  {name}")
        out(f"    lines {spans(missed) or 'none'}")
        out(f"    branches {arms or 'none'}")

    checks.add("line total", bool(line_total) and line_pct >= THRESHOLD,
               f"{line_pct:.1f}% of {line_total} lines, needs {THRESHOLD:.0f}%")
    checks.add("branch total", bool(branch_total) and branch_pct >= THRESHOLD,
               f"{branch_pct:.1f}% of {branch_total} branches, needs {THRESHOLD:.0f}%")

    # Cover points of the test plan
    entries, problems = read_cover_list(os.path.join(HERE, "cover_points.txt"))
    checks.add("cover point list parsed", not problems and bool(entries),
               f"bad lines {problems}" if problems else f"{len(entries)} cover points")
    user = {}
    for (name, _line, _column, kind, comment), point in points.items():
        if kind == "user":
            user[(name, comment)] = user.get((name, comment), 0) + point["count"]
    for name, label, _ in entries:
        count = user.get((name, label))
        if count is None:
            checks.add(f"cover {label}", False, f"not found in {name}")
        else:
            checks.add(f"cover {label}", count > 0, f"{count} hits")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "cov"))
    parser.add_argument("-j", dest="jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--unit-vflags", default=UNIT_VFLAGS,
                        help="Verilator flags of the unit recipe, without -j")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the coverage files of an earlier run")
    args = parser.parse_args()

    build = os.path.abspath(args.build_dir)
    os.makedirs(build, exist_ok=True)
    start = time.time()
    checks = Checks()
    lines = []

    def out(text):
        print(text, flush=True)
        lines.append(text)

    # Stale coverage files would count towards this run
    top_dats = os.path.join(build, "top", "cases", "*", "coverage.dat")
    unit_dats = os.path.join(build, "unit", "*", "coverage.dat")
    units = sorted(os.path.basename(os.path.dirname(path))
                   for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*", "files.f")))
    if not args.report_only:
        for path in glob.glob(top_dats) + glob.glob(unit_dats):
            os.remove(path)

        out("top-level list")
        passed, summary = run_top(build, args.jobs, args.timeout, out)
        checks.add("top-level list", passed, summary)
        out(f"  {summary} ({time.time() - start:.0f} s)")

        out("unit tests")
        vflags = shlex.split(args.unit_vflags)
        for index, part in enumerate(vflags):
            if part == "-j" and index + 1 < len(vflags):
                del vflags[index:index + 2]
                break
        # One unit at a time with every job on its C++ compile, because the spm
        # model alone takes most of the build time
        for name in units:
            passed, detail = run_unit(name, build, vflags, args.jobs, args.timeout)
            checks.add(f"unit {name}", passed, detail)
            out(f"  {name}: {detail} ({time.time() - start:.0f} s)")
        out(f"  ({time.time() - start:.0f} s)")

    dats = sorted(glob.glob(top_dats)) + sorted(glob.glob(unit_dats))
    missing = [name for name in units if not os.path.exists(os.path.join(build, "unit", name,
                                                                           "coverage.dat"))]
    checks.add("coverage files", bool(glob.glob(top_dats)) and not missing,
               f"{len(dats)} files" + (f", none from units {missing}" if missing else ""))
    if args.report_only:
        dats = listed_data(build, dats, checks)
    merged, errors = merge(build, dats) if dats else (None, ["no coverage files"])
    if merged:
        report(build, merged, checks, out)
    else:
        checks.add("merge", False, " ".join(errors))

    out("")
    out("Checks")
    for name, passed, detail in checks.rows:
        out(f"  {'PASS' if passed else 'FAIL'}  {name}: {detail}")
    failed = sum(1 for _, passed, _ in checks.rows if not passed)
    out(f"wall time {time.time() - start:.0f} s")
    out(f"{len(checks.rows) - failed} passed, {failed} failed")
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
