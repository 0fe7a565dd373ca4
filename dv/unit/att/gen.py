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
    """The query at position last of sequence seq attends over that
    sequence's positions 0 to last, bank slots seq C onward."""
    heads, last = case["heads"], case["last"]
    base = case["seq"] * case["c"]
    slots = range(base, base + last + 1)
    out = []
    for h in range(heads):
        dims = range(h * HEAD_DIM, (h + 1) * HEAD_DIM)
        q = [case["q"][i] for i in dims]
        scores = [score_of(q, [case["kc"][s][i] for i in dims], case["km"][s][h]) for s in slots]
        top = max(scores)
        num = [0] * HEAD_DIM
        den = 0
        for n, s in enumerate(slots):
            j = rnd(top - scores[n], 64)
            w = 0 if j > 1024 else EXP[j]
            den += w
            for k, i in enumerate(dims):
                num[k] += w * sat(rnd(case["vc"][s][i] * case["vm"][s][h], 127))
        out.extend(sat(rnd(a, den)) for a in num)
    return out


def random_case(rng, heads, last, slot, clamp=False, backpressure=True):
    d = HEAD_DIM * H_CAP
    case = {"heads": heads, "last": last, "slot": slot, "backpressure": backpressure,
            "seq": 0, "c": C_CAP, "batched": False, "twin": -1}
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


def junk_slot(rng):
    """Bank content that would move every result if it were read."""
    d = HEAD_DIM * H_CAP
    return ([rng.choice([127, -127]) for _ in range(d)], [AMAX_MAX] * H_CAP)


def batched_case(rng, source, seq, c, twin=-1, slot=None, backpressure=None):
    """A query of a batched job at the same position and with the same Q, K
    and V as source, its K and V moved to the bank slots of sequence seq.
    Every other slot of both sequences holds junk."""
    case = dict(source)
    case.update(seq=seq, c=c, batched=True, twin=twin)
    if slot is not None:
        case["slot"] = slot
    if backpressure is not None:
        case["backpressure"] = backpressure
    base = seq * c
    assert case["last"] < c
    for name in ("kc", "vc", "km", "vm"):
        case[name] = []
    for s in range(2 * c):
        k_codes, k_max = junk_slot(rng)
        v_codes, v_max = junk_slot(rng)
        if base <= s <= base + case["last"]:
            p = s - base
            k_codes, k_max = source["kc"][p], source["km"][p]
            v_codes, v_max = source["vc"][p], source["vm"][p]
        case["kc"].append(k_codes)
        case["km"].append(k_max)
        case["vc"].append(v_codes)
        case["vm"].append(v_max)
    return case


def write_case(f, case):
    d = HEAD_DIM * H_CAP
    slots = len(case["kc"])
    row = case["seq"] * case["c"] + case["last"]
    f.write(f"{case['heads']} {row} {case['slot']} {int(case['backpressure'])} {case['seq']} "
            f"{case['c']} {int(case['batched'])} {slots} {case['twin']}\n")
    f.write(" ".join(str(v) for v in case["q"]) + "\n")
    for name in ("kc", "vc"):
        for s in range(slots):
            f.write(" ".join(str(v) for v in case[name][s]) + "\n")
    for name in ("km", "vm"):
        for s in range(slots):
            f.write(" ".join(str(v) for v in case[name][s]) + "\n")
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
    # Batched jobs. Cases of sequence 1 read from slot C on, with junk in
    # sequence 0's slots and past the query row. A case with a twin runs
    # without backpressure and must take exactly its twin's cycles.
    plain = len(cases)
    cases += [
        random_case(rng, 4, 40, 2, backpressure=False),
        random_case(rng, 16, 127, 4, backpressure=False),
        random_case(rng, 3, 0, 1, backpressure=False),
        random_case(rng, 2, 1, 14, backpressure=False),
    ]
    cases += [
        batched_case(rng, cases[plain], 1, 128, twin=plain),
        batched_case(rng, cases[plain + 1], 1, 128, twin=plain + 1),
        batched_case(rng, cases[plain + 2], 1, 2, twin=plain + 2),
        batched_case(rng, cases[plain + 3], 1, 2, twin=plain + 3),
        batched_case(rng, random_case(rng, 5, 50, 13), 1, 128),
        batched_case(rng, random_case(rng, 4, 15, 20), 1, 16),
        batched_case(rng, random_case(rng, 6, 0, 21), 1, 2),
        batched_case(rng, random_case(rng, 4, 1, 22, clamp=True), 1, 2),
        batched_case(rng, random_case(rng, 4, 63, 23), 0, 64),
        batched_case(rng, random_case(rng, 7, 0, 24), 0, 2),
        batched_case(rng, edge_case(rng, 25), 1, 8),
    ]
    with open(out_dir / "exp.txt", "w") as f:
        f.write(" ".join(str(v) for v in EXP) + "\n")
    with open(out_dir / "cases.txt", "w") as f:
        f.write(f"{len(cases)}\n")
        for case in cases:
            write_case(f, case)


if __name__ == "__main__":
    main()
