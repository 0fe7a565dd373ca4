#!/usr/bin/env python3
"""Vectors for the sn_nrm testbench, with expected values from the model."""

import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sn_model import contract  # noqa: E402
from sn_model.contract import ACT_MAX, ACT_MIN  # noqa: E402

VREG_X, VREG_H, VREG_A, VREG_F = 0, 1, 2, 3
CREG_CODEBUF, CREG_FCODES = 0, 1
OP_NORM, OP_A8 = 4, 5


def rmsnorm(x, w):
    """Output, RMS sum u and root r of one row."""
    rows = np.array([x], dtype=np.int64)
    h = contract.rmsnorm(rows, np.array(w, dtype=np.int64))[0]
    u = int(contract.rms_sum(rows)[0])
    return [int(v) for v in h], u, max(1, contract.isqrt(u))


def a8(x):
    codes, m = contract.a8(np.array([x], dtype=np.int64))
    return [int(v) for v in codes[0]], int(m[0])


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

    def expect_root(self, u, r):
        self.add("U", u, r)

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
    results = []
    for i, x in enumerate(rows):
        h, u, r = rmsnorm(x, weights[wsel])
        out.expect_h(i % 2, h)
        out.expect_root(u, r)
        codes, m = a8(h)
        out.expect_codes(CREG_CODEBUF, slot + i, codes, m)
        results.append((h, u, r))
    out.op(OP_NORM, row=row, count=count, slot=slot, wsel=wsel)
    return results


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


def tie_row(rng, n, residue):
    """Random row whose sum of squares is residue (1 or 3) mod 4.

    Odd squares are 1 mod 8 and even squares 0 mod 4, so the sum mod 4 is
    the count of odd values mod 4.
    """
    x = random_row(rng, n, "full")
    while sum(v & 1 for v in x) % 4 != residue:
        i = rng.randrange(n)
        x[i] += 1 if x[i] < ACT_MAX else -1
    assert sum(v * v for v in x) % 4 == residue
    return x


def every_width(out, rng):
    """Random rows at H = 1 to 16, and a constant row at five widths."""
    styles = [["full", "mixed"], ["small", "full"], ["mixed", "small"]]
    for heads in range(1, 17):
        d = 32 * heads
        weights = [[16384] * d, [int16(rng) for _ in range(d)]]
        out.shape(heads, 336)
        out.pace(100 if heads % 2 else 60)
        out.weights(0, weights[0])
        out.weights(1, weights[1])
        if heads in (1, 3, 4, 5, 16):
            (h, u, r), = norm_case(out, rng, {0: [4096] * d}, heads, weights, row=0, count=1,
                                   slot=0, wsel=0, styles=["full"])
            assert set(h) == {4096} and u == (1 << 32) + 4295 and r == 65536
        norm_case(out, rng, {}, heads, weights, row=heads, count=2, slot=2 * heads, wsel=1,
                  styles=styles[heads % 3])


def directed(out, rng):
    """Rows that fix where R and 4295 sit, the ties at H = 16 and the largest output."""
    heads = 5
    d = 32 * heads
    weights = [[16384] * d, [int16(rng) for _ in range(d)]]
    out.shape(heads, 336)
    out.pace(100)
    out.weights(0, weights[0])
    x = [6, 1, 1] + [0] * (d - 3)
    (_, u, r), = norm_case(out, rng, {0: x}, heads, weights, row=0, count=1, slot=0, wsel=0,
                           styles=["full"])
    assert (u, r) == (4356, 66)

    # At H = 16 the sums 121 and 387 are ties, 60.5 kept at 60 and 193.5
    # rounded to 194, and the two random rows are ties of each kind
    heads = 16
    d = 32 * heads
    weights = [[16384] * d, [int16(rng) for _ in range(d)]]
    weights[1][0] = -32768
    out.shape(heads, 1376)
    out.pace(75)
    out.weights(0, weights[0])
    out.weights(1, weights[1])
    rows = {
        0: [0] * d,
        1: [11] + [0] * (d - 1),
        2: [19, 5, 1] + [0] * (d - 3),
        3: tie_row(rng, d, 1),
        4: tie_row(rng, d, 3),
    }
    results = norm_case(out, rng, rows, heads, weights, row=0, count=5, slot=20, wsel=0,
                        styles=["full"])
    assert [(u, r) for _, u, r in results[:3]] == [(4295, 65), (4355, 65), (4489, 67)]

    # The largest output, X = 5137 against w = -32768 with r = 3632
    rows = {8: [5137] + [0] * (d - 1), 9: [-5137] + [0] * (d - 1)}
    results = norm_case(out, rng, rows, heads, weights, row=8, count=2, slot=40, wsel=1,
                        styles=["full"])
    assert [(h[0], r) for h, _, r in results] == [(-185385, 3632), (185385, 3632)]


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

    # Rows of -524288 give the largest u = 2^46 + 4295 and r = 2^23. With
    # |w| = 2 mod 8 every 4 X w / r is a tie with an even floor, so a root one
    # short would round each output the other way.
    low = [ACT_MIN] * 512
    high = [ACT_MAX] * 512
    zero = [0] * 512
    extreme_w = [rng.choice([1, -1]) * (8 * rng.randint(0, 4095) + 2) for _ in range(512)]
    h_low, u_low, r_low = rmsnorm(low, extreme_w)
    assert u_low == (1 << 46) + 4295 and r_low == 1 << 23
    h_short = [contract.S(contract.R(4 * v * w, r_low - 1)) for v, w in zip(low, extreme_w)]
    assert all(a != b for a, b in zip(h_low, h_short))
    weights[0] = extreme_w
    out.weights(0, extreme_w)
    out.pace(55)
    norm_case(out, rng, {0: low, 1: high, 2: zero}, heads, weights, row=0, count=3, slot=10,
              wsel=0, styles=["full"])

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

    every_width(out, rng)
    directed(out, rng)

    (build / "nrm_vectors.txt").write_text("\n".join(out.lines) + "\n")


if __name__ == "__main__":
    main()
