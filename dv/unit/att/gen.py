#!/usr/bin/env python3
"""Attention vectors for tb_att, computed from the integer contract with Python ints."""

import random
import sys
from decimal import Decimal, getcontext
from pathlib import Path

C_CAP = 256
H_CAP = 16
HEAD_DIM = 32
ACT_MIN = -524288
ACT_MAX = 524287
AMAX_MAX = 524288


def rnd(n, d):
    """R(n, d): signed round to nearest, ties to even."""
    q, r = divmod(abs(n), d)
    if 2 * r > d or (2 * r == d and q % 2 == 1):
        q += 1
    return q if n >= 0 else -q


def sat(n):
    return max(ACT_MIN, min(ACT_MAX, n))


def exp_table():
    getcontext().prec = 40
    table = []
    for j in range(1025):
        value = Decimal(65536) * (Decimal(-j) / Decimal(64)).exp()
        table.append(int(value.to_integral_value(rounding="ROUND_HALF_EVEN")))
    return table


# The true EXP[1024] rounds to zero, which would hide the j = 1024 and 1025
# boundary. We load a table with a large last entry instead; sn_att does not
# depend on the table contents.
EXP = exp_table()
EXP[1024] = 40000


def score_of(q, codes, amax):
    t = sum(qi * sat(rnd(c * amax, 127)) for qi, c in zip(q, codes))
    return rnd(rnd(t, 4096) * 46341, 262144)


def attend(case):
    heads, last = case["heads"], case["last"]
    out = []
    for h in range(heads):
        dims = range(h * HEAD_DIM, (h + 1) * HEAD_DIM)
        q = [case["q"][i] for i in dims]
        scores = [
            score_of(q, [case["kc"][p][i] for i in dims], case["km"][p][h]) for p in range(last + 1)
        ]
        top = max(scores)
        num = [0] * HEAD_DIM
        den = 0
        for p in range(last + 1):
            j = rnd(top - scores[p], 64)
            w = 0 if j > 1024 else EXP[j]
            den += w
            for k, i in enumerate(dims):
                num[k] += w * sat(rnd(case["vc"][p][i] * case["vm"][p][h], 127))
        out.extend(sat(rnd(a, den)) for a in num)
    return out


def random_case(rng, heads, last, slot, clamp=False, backpressure=True):
    d = HEAD_DIM * H_CAP
    case = {"heads": heads, "last": last, "slot": slot, "backpressure": backpressure}
    case["q"] = [rng.randint(-40000, 40000) for _ in range(d)]
    # Each head gets its own range of maxima
    scale = [rng.choice([300, 4000, 60000, AMAX_MAX]) for _ in range(H_CAP)]

    def codes():
        if clamp:
            return [rng.choice([127, -127, rng.randint(-127, 127)]) for _ in range(d)]
        return [rng.randint(-127, 127) for _ in range(d)]

    def maxima():
        if clamp:
            return [AMAX_MAX if rng.random() < 0.7 else rng.randint(1, AMAX_MAX) for _ in range(H_CAP)]
        return [rng.randint(1, scale[h]) for h in range(H_CAP)]

    positions = last + 1
    case["kc"] = [codes() for _ in range(positions)]
    case["km"] = [maxima() for _ in range(positions)]
    case["vc"] = [codes() for _ in range(positions)]
    case["vm"] = [maxima() for _ in range(positions)]
    return case


def step(top, m):
    return rnd(top - rnd(m * 46341, 262144), 64)


def edge_case(rng, slot):
    """Scores whose distance from the maximum rounds to j = 1024 and 1025."""
    heads, last = 4, 7
    case = random_case(rng, heads, last, slot)
    d = HEAD_DIM * H_CAP
    case["q"] = [0] * d
    case["kc"] = [[0] * d for _ in range(last + 1)]
    for h in range(heads):
        # Only dimension 0 of the head is live, with Q = 1.0 and code 127,
        # so the score is R(m 46341, 2^18) for the position's maximum m.
        case["q"][h * HEAD_DIM] = 4096
        for p in range(last + 1):
            case["kc"][p][h * HEAD_DIM] = 127
        top_m = 400000 + 1000 * h
        top = rnd(top_m * 46341, 262144)
        wanted = {1: 1024, 2: 1025, 3: 1024, 4: 1025}
        for p in range(last + 1):
            if p == 0:
                case["km"][p][h] = top_m
                continue
            if p in wanted:
                # First maximum below the top that reaches j, or for p = 3
                # and 4 the last one that still gives it
                m = top_m
                while step(top, m) < wanted[p]:
                    m -= 1
                while p in (3, 4) and step(top, m - 1) == wanted[p]:
                    m -= 1
                assert step(top, m) == wanted[p]
                case["km"][p][h] = m
            else:
                case["km"][p][h] = rng.randint(top_m - 300000, top_m)
    # Large V everywhere, so a weight of EXP[1024] = 7 moves the outputs
    for p in range(last + 1):
        case["vc"][p] = [rng.choice([127, -127, rng.randint(-127, 127)]) for _ in range(d)]
        case["vm"][p] = [rng.randint(AMAX_MAX - 1000, AMAX_MAX) for _ in range(H_CAP)]
    return case


def write_case(f, case):
    d = HEAD_DIM * H_CAP
    positions = case["last"] + 1
    f.write(f"{case['heads']} {case['last']} {case['slot']} {int(case['backpressure'])}\n")
    f.write(" ".join(str(v) for v in case["q"]) + "\n")
    for name in ("kc", "vc"):
        for p in range(positions):
            f.write(" ".join(str(v) for v in case[name][p]) + "\n")
    for name in ("km", "vm"):
        for p in range(positions):
            f.write(" ".join(str(v) for v in case[name][p]) + "\n")
    out = attend(case)
    f.write(" ".join(str(v) for v in out) + "\n")
    assert len(case["q"]) == d


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(1234)
    cases = [
        random_case(rng, 4, 20, 3),
        random_case(rng, 3, 13, 31),
        random_case(rng, 16, 6, 0),
        random_case(rng, 4, 0, 5),
        random_case(rng, 7, 0, 6),
        random_case(rng, 4, C_CAP - 1, 7),
        edge_case(rng, 8),
        random_case(rng, 4, 9, 9, clamp=True),
        random_case(rng, 5, 17, 10, clamp=True),
        random_case(rng, 1, 3, 11),
        random_case(rng, 16, C_CAP - 1, 12, backpressure=False),
    ]
    with open(out_dir / "exp.txt", "w") as f:
        f.write(" ".join(str(v) for v in EXP) + "\n")
    with open(out_dir / "cases.txt", "w") as f:
        f.write(f"{len(cases)}\n")
        for case in cases:
            write_case(f, case)


if __name__ == "__main__":
    main()
