#!/usr/bin/env python3
"""Build the top-level testbench and run the tests of top_tests.txt."""

import argparse
import concurrent.futures
import glob
import multiprocessing
import multiprocessing.forkserver
import os
import queue
import re
import resource
import shlex
import shutil
import subprocess
import sys
import threading
import time
import traceback

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.join(ROOT, "build", "top")
TEST_LIST = os.path.join(ROOT, "dv", "tests", "top_tests.txt")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
GEN_CASE = os.path.join(ROOT, "dv", "model", "gen_case.py")
JOBS = os.cpu_count() or 1
SEED = 1
EXTRA_VFLAGS = []
EXTRA_PLUSARGS = []
SOURCES = None
GEN_CPU = {}

# The model compiles at -O1 in place of Verilator's -Os, which takes almost
# twice the compile time and simulates no faster. The slow path stays at -O0.
COMPILE_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]

CONFIGS = {
    "full": ["-GC_CAP=256", "-GH_CAP=16", "-GF_CAP=1376", "-GP_ROPE_CAP=256"],
    "cut": ["-GC_CAP=32", "-GH_CAP=4", "-GF_CAP=336", "-GP_ROPE_CAP=32"],
    "stub": ["+define+TB_STUB"],
}


def run_child(command, cwd, handle, timeout=None):
    """Exit code (None after a time-out) and the user plus system seconds of the child."""
    process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    timed_out = expired.is_set() and process.returncode < 0
    return (None if timed_out else process.returncode), usage.ru_utime + usage.ru_stime


def rtl_files():
    listing = os.path.join(ROOT, "rtl", "sn_top.f")
    if os.path.exists(listing):
        files = []
        for name in ("sn_top.f", "sn_models.f", "sn_chk.f"):
            if os.path.exists(os.path.join(ROOT, "rtl", name)):
                files += ["-f", os.path.join(ROOT, "rtl", name)]
        return files
    ordered = [os.path.join(ROOT, "rtl", "pkg", "sn_pkg.sv")]
    for folder in ("if", "common", "macro_models"):
        ordered += sorted(glob.glob(os.path.join(ROOT, "rtl", folder, "*.sv")))
    rest = sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True))
    return ordered + [path for path in rest if path not in ordered]


def build(config, log):
    folder = os.path.join(BUILD, config)
    os.makedirs(folder, exist_ok=True)
    if config == "stub":
        sources = []
    else:
        sources = ["-f", SOURCES] if SOURCES else rtl_files()
    bench = sorted(glob.glob(os.path.join(ROOT, "dv", "tb", "*.sv")))
    sources += sorted(bench, key=lambda path: not path.endswith("_pkg.sv"))

    # Verilator runs in ROOT and writes the source names into the C++, so names
    # relative to ROOT let a copy of the tree (a mutant) reuse ccache objects
    sources = [os.path.relpath(part, ROOT) if part.startswith(ROOT + os.sep) else part
               for part in sources]
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-lint", "-Wno-style",
               "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique", "-O2", "--timescale", "1ns/1ps",
               *COMPILE_FLAGS, "-j", str(JOBS), "--top-module", "tb_top", "-Mdir", os.path.join(folder, "obj"),
               "-o", os.path.join(folder, "sim"), "-I" + os.path.join("rtl", "pkg"),
               *CONFIGS[config], *EXTRA_VFLAGS, *sources]
    start = time.time()
    with open(os.path.join(folder, "build.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        returncode, cpu = run_child(command, ROOT, handle)
    log(f"built {config} ({time.time() - start:.0f} s, {cpu:.0f} s CPU)")
    if returncode != 0:
        log(f"BUILD FAILED {config}: see {os.path.relpath(folder, ROOT)}/build.log")
        with open(os.path.join(folder, "build.log")) as handle:
            errors = [line.rstrip() for line in handle if line.startswith("%Error")]
        for line in errors[:10]:
            log("  " + line)
        return False
    return True


def read_tests(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 5 or fields[1] not in CONFIGS:
                sys.exit(f"{os.path.basename(path)} line {number}: expected name | config | "
                         f"case | plusargs | expect")
            name, config, case, plusargs, expect = fields
            tests.append({"name": name, "config": config, "case": case,
                          "plusargs": plusargs, "expect": expect})
    return tests


# Each case is generated in a process forked from a server that has already
# imported gen_case.py and the model, which saves numpy's import per case
GENERATOR = multiprocessing.get_context("forkserver")
GENERATOR_LOCK = threading.Lock()


def generate_in_child(argv, log_path, sender):
    descriptor = os.open(log_path, os.O_WRONLY | os.O_CREAT | os.O_TRUNC, 0o644)
    os.dup2(descriptor, 1)
    os.dup2(descriptor, 2)
    os.close(descriptor)
    os.chdir(ROOT)
    sys.argv = argv

    # Exit status as the interpreter gives it for a script
    status = 0
    try:
        import gen_case
        gen_case.main()
    except SystemExit as stop:
        if isinstance(stop.code, int):
            status = stop.code
        elif stop.code is not None:
            print(stop.code, file=sys.stderr)
            status = 1
    except BaseException:
        traceback.print_exc()
        status = 1
    sys.stdout.flush()
    sys.stderr.flush()
    usage = resource.getrusage(resource.RUSAGE_SELF)
    sender.send((status, usage.ru_utime + usage.ru_stime))
    os._exit(status)


def generate(name, arguments, folder):
    argv = [GEN_CASE, name, "--out", folder, *arguments]
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "gen.log")
    receiver, sender = GENERATOR.Pipe(duplex=False)
    process = GENERATOR.Process(target=generate_in_child, args=(argv, log_path, sender))
    try:
        with GENERATOR_LOCK:
            process.start()
    except Exception as error:
        receiver.close()
        return f"case generation failed: cannot start the generator ({error!r})"
    finally:
        sender.close()
    try:
        returncode, cpu = receiver.recv()
    except EOFError:
        returncode, cpu = None, 0.0
    receiver.close()

    # Process.start polls the other children, so a join beside it could lose
    # the exit status that both read from the server
    with GENERATOR_LOCK:
        process.join()
        if returncode is None:
            returncode = process.exitcode
        process.close()
    text = ""
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            text = handle.read()
    GEN_CPU[name] = cpu
    if returncode != 0:
        lines = text.strip().splitlines()
        return "case generation failed: " + (lines[-1] if lines else "no output")
    if not os.path.exists(os.path.join(folder, "results.txt")):
        return "case generation wrote no results.txt"
    return None


def patch_expect(path, patch):
    """Rows of the patch replace the rows at the same address, or are added."""
    rows = open(path).read().splitlines()
    index = {row.split()[0]: number for number, row in enumerate(rows) if row.strip()}
    for row in open(patch).read().splitlines():
        if not row.strip() or row.startswith("#"):
            continue
        address = row.split()[0]
        if address in index:
            rows[index[address]] = row
        else:
            rows.append(row)
    with open(path, "w") as handle:
        handle.write("\n".join(rows) + "\n")


def make_case(test, folder):
    """A case is generated by the model, or written as @dir and taken from dv/tests/cases.

    A case folder with a model.txt holds a host program written by hand and
    the gen_case.py arguments of its memory image, which is built here.
    """
    if not test["case"].startswith("@"):
        return folder, generate(test["name"], shlex.split(test["case"]), folder)
    source = os.path.join(CASES, test["case"][1:])
    model = os.path.join(source, "model.txt")
    if not os.path.exists(model):
        return source, None

    arguments = shlex.split(open(model).read(), comments=True)
    error = generate(test["name"], arguments, folder)
    if error:
        return folder, error
    # Only the image and the expected memory come from the model
    for name in ("apb.txt", "meta.txt", "errors.txt", "results.txt", "clean.hex", "kv_expect.hex"):
        if os.path.exists(os.path.join(folder, name)):
            os.remove(os.path.join(folder, name))
    for name in os.listdir(source):
        if name not in ("model.txt", "expect_patch.hex"):
            shutil.copy(os.path.join(source, name), os.path.join(folder, name))
    patch = os.path.join(source, "expect_patch.hex")
    if os.path.exists(patch):
        patch_expect(os.path.join(folder, "expect.hex"), patch)
    return folder, None


def read_meta(path):
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return dict(line.strip().split("=", 1) for line in handle if "=" in line)


def run_test(test, timeout):
    start = time.time()
    folder = os.path.join(BUILD, "cases", test["name"])
    case_dir, error = make_case(test, folder)
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "sim.log")
    outcome = {"test": test, "folder": folder, "log": log_path, "metrics": {}, "cpu": 0.0}
    if error:
        outcome.update(passed=False, reason=error, seconds=time.time() - start)
        return outcome

    plusargs = test["plusargs"].replace("{case}", case_dir)
    meta = read_meta(os.path.join(case_dir, "meta.txt"))
    if "max_cycles" not in plusargs and meta.get("cycles_bound", "").isdigit():
        plusargs += f" +max_cycles={3 * int(meta['cycles_bound']) + 100000}"
    command = [os.path.join(BUILD, test["config"], "sim"), "+verilator+rand+reset+2",
               f"+verilator+seed+{SEED}", f"+seed={SEED}", f"+case={case_dir}",
               *shlex.split(plusargs), *EXTRA_PLUSARGS]
    with open(log_path, "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        returncode, cpu = run_child(command, folder, handle, timeout)
    outcome["cpu"] = cpu + GEN_CPU.get(test["name"], 0.0)
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    for name, value in re.findall(r"^METRIC (\w+)=(\S+)", text, re.M):
        outcome["metrics"][name] = value

    passed = returncode == 0 and re.search(r"^TEST PASSED$", text, re.M) is not None
    if passed:
        reason = ""
    elif returncode is None:
        reason = f"wall-clock limit of {timeout} s"
    else:
        found = re.search(r"^TEST FAILED: (.*)$", text, re.M)
        reason = found.group(1) if found else f"exit code {returncode}, no verdict"
    if not passed:
        lines = text.splitlines()
        for marker in ("%Error", "[axi_chk]", "[apb_chk]", "[tb] mismatch"):
            hints = [line.strip() for line in lines if marker in line and "$stop" not in line]
            if hints:
                reason += " | " + hints[0]
                break
    outcome.update(passed=passed, reason=reason, seconds=time.time() - start)
    return outcome


def main():
    global BUILD, JOBS, SEED, SOURCES
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", dest="select", action="append", default=[],
                        help="run only tests whose name contains this (repeatable, any match)")
    parser.add_argument("--list", action="store_true", help="list the selected tests")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("-j", dest="workers", type=int, default=JOBS)
    parser.add_argument("--tests", "--list-file", dest="test_list", default=TEST_LIST,
                        help="test list, dv/tests/top_tests.txt by default")
    parser.add_argument("--build-dir", help="build and case folder, build/top by default")
    parser.add_argument("--vflags", default="", help="extra Verilator flags for every build")
    parser.add_argument("--sources", help="file list in place of the design, model and checker lists")
    parser.add_argument("--plusargs", default="", help="extra plusargs for every test")
    parser.add_argument("--seed", type=int, default=SEED,
                        help="+verilator+seed and +seed of every test, 1 by default")
    args = parser.parse_args()
    sys.path.insert(0, os.path.dirname(GEN_CASE))
    GENERATOR.set_forkserver_preload(["__main__", "gen_case"])

    # a private build folder keeps parallel runs from rebuilding each other's models
    if args.build_dir:
        BUILD = os.path.abspath(args.build_dir)
    JOBS = args.workers
    SEED = args.seed
    if args.sources:
        SOURCES = os.path.abspath(args.sources)
    EXTRA_VFLAGS.extend(shlex.split(args.vflags))
    EXTRA_PLUSARGS.extend(shlex.split(args.plusargs))

    tests = [test for test in read_tests(args.test_list)
             if not args.select or any(part in test["name"] for part in args.select)]
    if args.list:
        for test in tests:
            print(f"{test['name']:28} {test['config']:5} {test['expect']}")
        return 0

    printing = threading.Lock()

    def log(message):
        with printing:
            print(message, flush=True)

    # Builds run one at a time, the one with the most tests first, and the
    # tests of a build start as soon as it is done. We keep to one build at a
    # time so that the compile memory stays as it was.
    counts = {"passed": 0, "failed": 0, "xfailed": 0, "xpassed": 0}
    configs = sorted({test["config"] for test in tests},
                     key=lambda config: (-sum(test["config"] == config for test in tests), config))
    events = queue.Queue()

    def build_config(config):
        try:
            built = build(config, log)
        except Exception as error:
            log(f"BUILD FAILED {config}: {error!r}")
            built = False
        events.put(("built", config, built))

    def report(outcome):
        test = outcome["test"]
        expected = test["expect"] == "pass"
        where = os.path.relpath(outcome["folder"], ROOT)
        found = outcome["metrics"]
        metrics = " ".join(f"{key}={value}" for key, value in found.items()
                           if key in ("job_cycles", "bytes_read", "bytes_written",
                                      "cnt_bitlinear", "cnt_busy", "abort_cycles",
                                      "abort_cycles_worst", "abort_ring0_cycles",
                                      "abort_ring1_cycles", "session_turns", "cycles"))
        if int(found.get("cnt_bitlinear", 0)):
            fraction = int(found.get("cnt_busy", 0)) / int(found["cnt_bitlinear"])
            metrics += f" busy_fraction={fraction:.3f}"
        if outcome["passed"]:
            label = "PASS" if expected else "XPASS"
            counts["passed" if expected else "xpassed"] += 1
            log(f"{label:6} {test['name']} ({outcome['seconds']:.0f} s, {outcome['cpu']:.0f} s CPU) "
                f"{metrics}")
        else:
            label = "FAIL" if expected else "XFAIL"
            counts["failed" if expected else "xfailed"] += 1
            log(f"{label:6} {test['name']} ({outcome['seconds']:.0f} s, {outcome['cpu']:.0f} s CPU): "
                f"{outcome['reason']}")
            log(f"       case {where}, log {os.path.relpath(outcome['log'], ROOT)}")

    pending = len(configs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.workers) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=1) as builders:
        for config in configs:
            builders.submit(build_config, config)
        while pending:
            event = events.get()
            pending -= 1
            if event[0] == "test":
                report(event[1].result())
                continue
            _, config, built = event
            for test in tests:
                if test["config"] != config:
                    continue
                if not built:
                    counts["failed" if test["expect"] == "pass" else "xfailed"] += 1
                    log(f"FAIL   {test['name']}: {config} build failed")
                    continue
                pending += 1
                future = pool.submit(run_test, test, args.timeout)
                future.add_done_callback(lambda done: events.put(("test", done)))

    if counts["xfailed"] or counts["xpassed"]:
        print(f"known issues: {counts['xfailed']} xfailed, {counts['xpassed']} xpassed")

    # The case server is stopped and reaped here, so that its CPU time and that
    # of the cases it forked count towards ours, as a child's would
    server = getattr(multiprocessing.forkserver, "_forkserver", None)
    if hasattr(server, "_stop"):
        server._stop()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU of builds, cases and simulations: {usage.ru_utime + usage.ru_stime:.0f} s")
    print(f"{counts['passed'] + counts['xpassed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
