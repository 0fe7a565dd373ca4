#!/usr/bin/env python3
"""Vectors for the sn_nrm testbench, computed from the contract's integer rules."""

import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sn_model.contract import ACT_MAX, ACT_MIN, R, S  # noqa: E402

VREG_X, VREG_H, VREG_A, VREG_F = 0, 1, 2, 3
CREG_CODEBUF, CREG_FCODES = 0, 1
OP_NORM, OP_A8 = 4, 5


def rmsnorm(x, w):
    u = 2 * sum(v * v for v in x) + 4295
    r = max(1, math.isqrt(u))
    return [S(R(4 * v * wi, r)) for v, wi in zip(x, w)], r


def a8(x):
    m = max(1, max(abs(v) for v in x))
    return [R(127 * v, m) for v in x], m


def words(values):
    return [values[i:i + 8] for i in range(0, len(values), 8)]


class Writer:
    def __init__(self):
        self.lines = []

    def add(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def shape(self, heads, f):
        self.add("J", heads, f)

    def pace(self, pct):
        self.add("P", pct)

    def weights(self, wsel, w):
        self.add("W", wsel, len(w), *w)

    def load(self, region, row, values):
        for k, word in enumerate(words(values)):
            self.add("M", region, row, k, *word)

    def expect_h(self, row, values):
        for k, word in enumerate(words(values)):
            self.add("H", row, k, *word)

    def expect_codes(self, region, slot, codes, m):
        for k, word in enumerate(words(codes)):
            self.add("C", region, slot, k, m, *word)

    def op(self, kind, row=0, count=1, slot=0, wsel=0, src=0, codes=0):
        self.add("O", kind, row, count, slot, wsel, src, codes)

    def flushed_op(self, cycles, kind, row=0, count=1, slot=0, wsel=0, src=0, codes=0):
        self.add("F", kind, row, count, slot, wsel, src, codes, cycles)


def random_row(rng, n, style):
    if style == "full":
        return [rng.randint(ACT_MIN, ACT_MAX) for _ in range(n)]
    if style == "small":
        return [rng.randint(-300, 300) for _ in range(n)]
    if style == "mixed":
        row = [rng.randint(-5000, 5000) for _ in range(n)]
        for _ in range(3):
            row[rng.randrange(n)] = rng.choice([ACT_MIN, ACT_MAX])
        return row
    raise ValueError(style)


def norm_case(out, rng, x_rows, heads, weights, row, count, slot, wsel, styles):
    d = 32 * heads
    rows = []
    for i in range(count):
        values = x_rows.get(row + i)
        if values is None:
            values = random_row(rng, d, styles[i % len(styles)])
        rows.append(values)
        out.load(VREG_X, row + i, values)
    for i, x in enumerate(rows):
        h, _ = rmsnorm(x, weights[wsel])
        out.expect_h(i % 2, h)
        codes, m = a8(h)
        out.expect_codes(CREG_CODEBUF, slot + i, codes, m)
    out.op(OP_NORM, row=row, count=count, slot=slot, wsel=wsel)


def a8_case(out, rng, heads, f, src, codes_region, slot, count, styles):
    n = f if src == VREG_F else 32 * heads
    for i in range(count):
        style = styles[i % len(styles)]
        x = [0] * n if style == "zero" else random_row(rng, n, style)
        out.load(src, slot + i, x)
        codes, m = a8(x)
        out.expect_codes(codes_region, slot + i, codes, m)
    out.op(OP_A8, count=count, slot=slot, src=src, codes=codes_region)


def int16(rng):
    return rng.randint(-32768, 32767)


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    build.mkdir(parents=True, exist_ok=True)
    rng = random.Random(20260)
    out = Writer()

    # D = 128, both weight sets
    heads = 4
    weights = [[int16(rng) for _ in range(128)], [int16(rng) for _ in range(128)]]
    out.shape(heads, 336)
    out.pace(100)
    out.weights(0, weights[0])
    out.weights(1, weights[1])
    norm_case(out, rng, {}, heads, weights, row=0, count=4, slot=0, wsel=0,
              styles=["full", "small", "mixed"])
    out.pace(40)
    norm_case(out, rng, {}, heads, weights, row=10, count=3, slot=5, wsel=1,
              styles=["mixed", "full"])
    a8_case(out, rng, heads, 336, VREG_A, CREG_CODEBUF, slot=2, count=3,
            styles=["full", "zero", "small"])
    out.pace(70)
    a8_case(out, rng, heads, 336, VREG_F, CREG_FCODES, slot=0, count=3,
            styles=["mixed", "full", "small"])

    # D = 512
    heads = 16
    weights = [[int16(rng) for _ in range(512)], [int16(rng) for _ in range(512)]]
    out.shape(heads, 1376)
    out.pace(100)
    out.weights(0, weights[0])
    out.weights(1, weights[1])
    norm_case(out, rng, {}, heads, weights, row=200, count=3, slot=61, wsel=1,
              styles=["full", "mixed", "small"])

    # u = 2^48 + 4295 gives r = 2^24, and weights with |w| = 4 mod 16 put
    # 4 X w / r on a half with an even floor, so a root of 2^24 - 1 would
    # round the other way
    low = [ACT_MIN] * 512
    extreme_w = [rng.choice([1, -1]) * (16 * rng.randint(0, 2047) + 4) for _ in range(512)]
    u = 2 * sum(v * v for v in low) + 4295
    assert u == (1 << 48) + 4295 and math.isqrt(u) == 1 << 24
    h_exact = [S(R(4 * v * w, 1 << 24)) for v, w in zip(low, extreme_w)]
    h_short = [S(R(4 * v * w, (1 << 24) - 1)) for v, w in zip(low, extreme_w)]
    assert all(a != b for a, b in zip(h_exact, h_short))
    weights[0] = extreme_w
    out.weights(0, extreme_w)
    zero = [0] * 512
    out.pace(55)
    norm_case(out, rng, {0: low, 1: zero}, heads, weights, row=0, count=2, slot=10, wsel=0,
              styles=["full"])

    a8_case(out, rng, heads, 1376, VREG_A, CREG_CODEBUF, slot=30, count=2,
            styles=["full", "zero"])
    a8_case(out, rng, heads, 1376, VREG_F, CREG_FCODES, slot=60, count=4,
            styles=["full", "mixed", "small", "zero"])
    out.pace(100)
    norm_case(out, rng, {}, heads, weights, row=5, count=5, slot=0, wsel=1,
              styles=["full", "small"])

    # A flush part way through leaves the unit idle, and the same rows then
    # give the same results
    out.pace(80)
    out.flushed_op(150, OP_NORM, row=5, count=5, slot=0, wsel=1)
    out.flushed_op(40, OP_A8, count=4, slot=60, src=VREG_F, codes=CREG_FCODES)
    norm_case(out, rng, {}, heads, weights, row=5, count=2, slot=0, wsel=1,
              styles=["mixed"])

    (build / "nrm_vectors.txt").write_text("\n".join(out.lines) + "\n")


if __name__ == "__main__":
    main()
