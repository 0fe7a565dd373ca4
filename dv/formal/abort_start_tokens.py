#!/usr/bin/env python3
"""Checks that the start state of the fill abort proof holds for every first token but EOS."""

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SBY = ROOT / "dv/formal/abort_loop.sby"
HARNESS = ROOT / "dv/formal/abort_start.sv"
HELD = "if (prefix) done_data[HEAD][0] = 1'b1;"
PACKAGE = (ROOT / "rtl/pkg/sn_pkg.sv").read_text()
TOKEN_BITS = int(re.search(r"localparam int TOKEN_W = (\d+);", PACKAGE).group(1))
EOS = int(re.search(r"localparam int EOS_TOKEN = (\d+);", PACKAGE).group(1))
YOSYS = os.environ.get("YOSYS", "yosys")
INIT = re.compile(r"attribute \\init \d+'([01x]+)\n(?:  attribute [^\n]*\n)*  wire (?:width \d+ )?(?:\w+ )*(\S+)")


def sby_script():
    """The read line and the commands of the fill proof in abort_loop.sby, up to its simulation."""
    text = SBY.read_text()
    groups = re.search(r"^fill proof (.*)$", text, re.M).group(1).split()
    read = None
    steps = []
    for line in text[text.index("[script]") + 8:text.index("[files]")].splitlines():
        prefix, _, command = line.partition(": ")
        if not line or line.startswith("#"):
            continue
        if " " in prefix or not command:
            steps.append(line)
        elif prefix in groups and command.startswith("read_slang"):
            read = command
        elif prefix in groups:
            steps.append(command)
            if command.startswith("sim "):
                break
    return read, steps


def files():
    text = SBY.read_text()
    return {Path(line).name: ROOT / line for line in text[text.index("[files]") + 7:].split()}


def start_state(out, bit, value):
    """Simulates the first steps with one token bit held and returns the written initial values."""
    harness = HARNESS.read_text()
    if HELD not in harness:
        raise SystemExit(f"{HARNESS.name} no longer holds the token bit as expected")
    copy = out / f"abort_start_{bit}.sv"
    copy.write_text(harness.replace(HELD, f"if (prefix) done_data[HEAD][{bit}] = 1'b{value};"))
    read, steps = sby_script()
    paths = files()
    words = [str(copy) if word == "abort_start.sv" else str(paths.get(word, word)) for word in read.split()]
    state = out / f"state_{bit}.il"
    script = out / f"state_{bit}.ys"
    script.write_text("\n".join([" ".join(words), *steps, f"write_rtlil {state}"]) + "\n")
    try:
        result = subprocess.run([YOSYS, "-q", "-s", str(script)], capture_output=True, text=True)
    except OSError as error:
        raise SystemExit(f"cannot start {YOSYS}: {error}")
    if result.returncode != 0:
        raise SystemExit(f"yosys failed for bit {bit}:\n{result.stdout}{result.stderr}")
    return {name: bits for bits, name in INIT.findall(state.read_text())}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/formal/abort_start_tokens")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # One simulation per token bit, each holding it to a value EOS does not have
    holds = [(bit, 0 if (EOS >> bit) & 1 else 1) for bit in range(TOKEN_BITS)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        states = list(pool.map(lambda hold: start_state(out, *hold), holds))

    if any(not state for state in states):
        raise SystemExit("a simulation wrote no initial values")
    freed = set(re.findall(r"w:(\S+)", re.search(r"^start: select -set token (.*)$", SBY.read_text(), re.M).group(1)))
    patterns = [re.compile(re.escape(name).replace(r"\?", ".")) for name in freed]
    failed = 0
    for (bit, value), state in zip(holds[1:], states[1:]):
        names = set(states[0]) | set(state)
        differ = sorted(name for name in names if states[0].get(name) != state.get(name))
        outside = [name for name in differ if not any(p.fullmatch(name.lstrip("\\")) for p in patterns)]
        print(f"token bit {bit} held at {value}: {len(differ)} registers differ from bit 0 held at 1, "
              f"{len(outside)} of them not freed")
        for name in outside:
            print(f"  {name}")
        failed += bool(outside)
    print("abort_start_tokens:", "FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
