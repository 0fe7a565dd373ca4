#!/usr/bin/env python3
"""Performance figures of make perf against their targets."""

import argparse
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BEAT = 16


class CannotCompute(Exception):
    pass


class Runs:
    """Metrics of the perf jobs as run_top.py left them in the case folders."""

    def __init__(self, build):
        self.cases = os.path.join(build, "cases")
        self.loaded = {}

    def metrics(self, job):
        if job in self.loaded:
            return self.loaded[job]
        path = os.path.join(self.cases, job, "sim.log")
        if not os.path.exists(path):
            raise CannotCompute(f"{job} has no simulation log")
        with open(path, errors="replace") as handle:
            text = handle.read()
        if not re.search(r"^TEST PASSED$", text, re.M):
            raise CannotCompute(f"{job} did not pass")
        found = re.findall(r"^METRIC (\w+)=(\d+)$", text, re.M)
        values = {name: int(value) for name, value in found}
        self.loaded[job] = values
        return values

    def get(self, job, name):
        values = self.metrics(job)
        if name not in values:
            raise CannotCompute(f"{job} gives no {name}")
        return values[name]

    def bytes(self, job):
        return self.get(job, "cnt_rd_bytes") + self.get(job, "cnt_wr_bytes")

    def switches(self, job):
        return self.get(job, "session_turns") - 1

    def save_bytes(self, job, ring):
        """Bytes of one save of the ring's first job: its window rows of 80 H bytes."""
        path = os.path.join(self.cases, job, "results.txt")
        if not os.path.exists(path):
            raise CannotCompute(f"{job} has no results.txt")
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if words[:1] != ["JOB"] or int(words[15]) != ring:
                    continue
                prompt, save_bytes, context = int(words[4]), int(words[18]), int(words[28])
                if not save_bytes:
                    raise CannotCompute(f"{job} has no save area on ring {ring}")
                return min(prompt, context) * (save_bytes // context)
        raise CannotCompute(f"{job} has no job on ring {ring}")


# figures

def busy_share(runs, job):
    busy, bitlinear = runs.get(job, "cnt_busy"), runs.get(job, "cnt_bitlinear")
    share = busy / bitlinear
    return share >= 0.70, f"{100 * share:.1f}%", "at least 70%", [
        f"{busy:,} of {bitlinear:,} BitLinear cycles ({job})"]


def token_ratio(runs, longer, shorter, cycles):
    """Cycles of the extra steps over their bytes at 16 per cycle."""
    step = runs.get(longer, cycles) - runs.get(shorter, cycles)
    moved = runs.bytes(longer) - runs.bytes(shorter)
    ratio = step / (moved / BEAT)
    return ratio <= 1.25, f"{ratio:.3f}", "at most 1.25", [
        f"{step:,} cycles for {moved:,} bytes ({longer} less {shorter})"]


def decode_switch(runs, pairs):
    """Extra cycles of the interleaved runs over the serial ones, differenced over gen."""
    (long_pair, long_serial), (short_pair, short_serial) = pairs
    extra_long = runs.get(long_pair, "cnt_cycles") - runs.get(long_serial, "cnt_cycles")
    extra_short = runs.get(short_pair, "cnt_cycles") - runs.get(short_serial, "cnt_cycles")
    switches_long = runs.switches(long_pair) - runs.switches(long_serial)
    switches_short = runs.switches(short_pair) - runs.switches(short_serial)
    switches = switches_long - switches_short
    if switches <= 0:
        raise CannotCompute(f"{long_pair} and {short_pair} give no difference in switches")
    cost = (extra_long - extra_short) / switches
    moved = (runs.bytes(long_pair) - runs.bytes(long_serial)
             - runs.bytes(short_pair) + runs.bytes(short_serial))
    return cost <= 1000, f"{cost:,.0f} cycles", "at most 1,000 cycles", [
        f"{extra_long:,} extra cycles over {switches_long} switches "
        f"({long_pair} less {long_serial})",
        f"{extra_short:,} extra cycles over {switches_short} switches "
        f"({short_pair} less {short_serial})",
        f"{extra_long - extra_short:,} cycles for {switches} switches, "
        f"{moved / switches:,.0f} extra bytes per switch"]


def prefill_switch(runs, pair, serial):
    """One park and resume of ring 0 in its prefill, against both jobs run alone."""
    cost = runs.get(pair, "cnt_cycles") - runs.get(serial, "cnt_cycles")
    if runs.switches(pair) - runs.switches(serial) != 1:
        raise CannotCompute(f"{pair} gives {runs.switches(pair)} switches and {serial} "
                      f"{runs.switches(serial)}, where one more is expected")
    save = runs.save_bytes(pair, 0)
    limit = 2 * save / BEAT + 1000
    written = runs.get(pair, "cnt_wr_bytes") - runs.get(serial, "cnt_wr_bytes")
    read = runs.get(pair, "cnt_rd_bytes") - runs.get(serial, "cnt_rd_bytes")
    details = [f"save and restore {save:,} bytes each, limit {2 * save:,}/16 + 1,000",
               f"counters: {written:,} more bytes written and {read:,} more read "
               f"({pair} less {serial})"]
    if written != save or read != save:
        details.append("the counter differences are not the save and restore bytes alone")
    return cost <= limit, f"{cost:,} cycles", f"at most {limit:,.0f} cycles", details


FIGURES = [
    ("prefill_busy", "array busy in BitLinear cycles, prefill at T = 256",
     lambda runs: busy_share(runs, "prefill_max_t256")),
    ("decode_w256", "cached decode token over its bytes at 16 per cycle, window of 256",
     lambda runs: token_ratio(runs, "decode_max_w256_gen2_kv", "decode_max_w256_gen1_kv",
                              "job_cycles")),
    ("decode_w9", "cached decode token over its bytes at 16 per cycle, window of 9",
     lambda runs: token_ratio(runs, "decode_max_gen2_kv", "decode_max_gen1_kv", "job_cycles")),
    ("switch_decode", "switch between two cached decode sessions with layer switching",
     lambda runs: decode_switch(runs, (("decode_switch_gen3", "decode_switch_gen3_serial"),
                                       ("decode_switch_gen2", "decode_switch_gen2_serial")))),
    ("switch_decode_steps", "switch between two cached decode sessions without layer switching",
     lambda runs: decode_switch(runs, (("decode_step_switch_gen3",
                                        "decode_step_switch_gen3_serial"),
                                       ("decode_step_switch_gen2",
                                        "decode_step_switch_gen2_serial")))),
    ("switch_prefill", "switch at a layer start of a T = 256 prefill",
     lambda runs: prefill_switch(runs, "prefill_switch_t256", "prefill_switch_t256_serial")),
    ("pair_decode", "pair of cached decode tokens over their bytes at 16 per cycle",
     lambda runs: token_ratio(runs, "decode_switch_gen3", "decode_switch_gen2", "cnt_cycles")),
    ("pair_prefill_busy", "array busy in BitLinear cycles, two interleaved prefills at T = 256",
     lambda runs: busy_share(runs, "prefill_pair_t256_busy")),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "perf"),
                        help="build folder of the perf run, build/perf by default")
    parser.add_argument("--figure", action="append", default=[],
                        help="report only this figure (repeatable), every figure by default")
    args = parser.parse_args()

    names = [name for name, _, _ in FIGURES]
    for name in args.figure:
        if name not in names:
            parser.error(f"unknown figure {name}, one of {', '.join(names)}")
    runs = Runs(os.path.abspath(args.build_dir))
    failed = 0
    for name, title, measure in FIGURES:
        if args.figure and name not in args.figure:
            continue
        try:
            passed, shown, target, details = measure(runs)
        except CannotCompute as reason:
            print(f"FAIL  {name}: {title}: cannot be computed, {reason}")
            failed += 1
            continue
        failed += not passed
        print(f"{'PASS' if passed else 'FAIL':5} {name}: {title}: {shown}, target {target}")
        for line in details:
            print(f"      {line}")
    print(f"{failed} figure{'s' if failed != 1 else ''} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
