#!/usr/bin/env python3
"""Vectors for the sn_head_sample testbench, computed from the contract's selection rule."""

import random
import sys
from decimal import ROUND_HALF_EVEN, Decimal, localcontext
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sn_model.contract import TOP_K, R, xorshift32  # noqa: E402

EXP_LIMIT = 1024
MASK32 = (1 << 32) - 1
LOGIT_MIN = -(1 << 31)
LOGIT_MAX = (1 << 31) - 1
SEED = 260500


def exp_table():
    table = []
    with localcontext() as ctx:
        ctx.prec = 40
        for j in range(EXP_LIMIT + 1):
            value = Decimal(65536) * (Decimal(-j) / Decimal(64)).exp()
            table.append(int(value.quantize(Decimal(1), rounding=ROUND_HALF_EVEN)))
    return table


EXP = exp_table()

# Distinct nonzero entries up to j = 1024, so a wrong index or a missed cut
# changes the total
RAMP = [65536 - 60 * j for j in range(EXP_LIMIT + 1)]


def weights(logits, table=EXP):
    top = sorted(((v, i) for i, v in enumerate(logits)), key=lambda e: (-e[0], e[1]))[:TOP_K]
    peak = top[0][0]
    result = []
    for value, ident in top:
        j = R(R(5 * (peak - value), 4), 64)
        result.append((ident, 0 if j > EXP_LIMIT else table[j]))
    return result


def running(entries):
    sums = []
    acc = 0
    for _, w in entries:
        acc += w
        sums.append(acc)
    return sums


def select(entries, word):
    sums = running(entries)
    total = sums[-1]
    target = (word * total) >> 32
    for (ident, _), s in zip(entries, sums):
        if s > target:
            return total, target, ident
    raise ValueError("no entry above the target")


def boundary_words(entries, count, rng):
    """Words whose target equals a running sum, and the word just below each."""
    sums = running(entries)
    total = sums[-1]
    words = []
    ranks = [k for k in range(TOP_K - 1) if 0 < sums[k] < total]
    for k in rng.sample(ranks, min(count, len(ranks))):
        word = -(-(sums[k] << 32) // total)
        assert (word * total) >> 32 == sums[k]
        words.append(word)
        words.append(word - 1)
    return words


# Logit rows
def row_ties(rng, v):
    return [rng.randint(-3, 3) * 1500 for _ in range(v)]


def row_q12(rng, v):
    return [rng.randint(-12 * 4096, 12 * 4096) for _ in range(v)]


def row_wide(rng, v):
    return [rng.randint(-400000, 400000) for _ in range(v)]


def row_extreme(rng, v):
    values = [rng.randint(LOGIT_MIN, LOGIT_MAX) for _ in range(v)]
    values[rng.randrange(v)] = LOGIT_MAX
    values[rng.randrange(v)] = LOGIT_MIN
    return values


def row_flat(rng, v):
    return [rng.choice([7777, 7777, 7777, -50000]) for _ in range(v)]


def j_of(d):
    return R(R(5 * d, 4), 64)


# Distances where a rounding tie decides j, and distances at the j = 1024 cut
TIE_QUARTER = [d for d in range(1, 45000) if (5 * d) % 4 == 2 and R((5 * d) // 4, 64) != j_of(d)]
TIE_STEP = [d for d in range(1, 45000) if R(5 * d, 4) % 64 == 32]
CUT = [d for d in range(52300, 52700) if 1022 <= j_of(d) <= 1026]
CUT_EDGES = sorted({min(d for d in CUT if j_of(d) == j) for j in range(1022, 1027)}
                   | {max(d for d in CUT if j_of(d) == j) for j in range(1022, 1027)})


def place(rng, v, dists):
    """A row with the given distances below its peak and the rest far below."""
    peak = rng.randint(-100000, 100000)
    values = [peak] + [peak - d for d in dists]
    values += [peak - rng.randint(1 << 20, 1 << 24) for _ in range(v - len(values))]
    rng.shuffle(values)
    return values


def row_ties_rounding(rng, v):
    dists = rng.sample(TIE_QUARTER, 13) + rng.sample(TIE_STEP, 13)
    dists += [rng.randint(1, 300) for _ in range(13)]
    return place(rng, v, dists)


def row_cut(rng, v):
    dists = CUT_EDGES + rng.sample(CUT, 39 - len(CUT_EDGES))
    return place(rng, v, dists)


def row_high_ids(rng, v):
    values = [rng.randint(-200000, 0) for _ in range(v)]
    for k in range(60):
        ident = rng.randrange(256, v)
        values[ident] = rng.choice([40000, 40000, 39990, 35000, rng.randint(0, 40000)])
    return values


class Writer:
    def __init__(self, table):
        self.table = table
        self.rows = []

    def add(self, logits, word, abort):
        total, target, choice = select(weights(logits, self.table), word)
        gap = random.choice([0, 0, 10, 50])
        self.rows.append((len(logits), word, total, target, choice, abort, gap, logits))


def write(out, name, table, rows):
    with open(out / f"exp_{name}.txt", "w") as f:
        f.write("\n".join(str(e) for e in table) + "\n")
    with open(out / f"rows_{name}.txt", "w") as f:
        f.write(f"{len(rows)}\n")
        for v, word, total, target, choice, abort, gap, logits in rows:
            f.write(f"{v} {word} {total} {target} {choice} {abort} {gap}\n")
            f.write(" ".join(str(x) for x in logits) + "\n")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    random.seed(SEED + 1)
    state = SEED

    makers = [row_ties, row_q12, row_wide, row_extreme, row_flat, row_ties_rounding, row_cut]
    logit_rows = []
    for maker in makers:
        for v in (64, 192):
            logit_rows.append(maker(rng, v))
    logit_rows.append(row_high_ids(rng, 8192))
    logit_rows.append(row_ties(rng, 8192))
    logit_rows.append(row_q12(rng, 8192))
    logit_rows.append(row_high_ids(rng, 512))

    # Contract table
    w = Writer(EXP)
    for logits in logit_rows:
        state = xorshift32(state)
        words = [0, MASK32, state] + boundary_words(weights(logits), 2, rng)
        for word in words:
            w.add(logits, word, -1)

    # Flushes in the stream and during the walk
    for v, abort in ((64, 20), (192, 192), (64, 64)):
        state = xorshift32(state)
        w.add(row_q12(rng, v), state, abort)
    write(out, "contract", EXP, w.rows)

    # Ramp table on the rows that reach the cut
    w = Writer(RAMP)
    for logits in logit_rows[4:14] + logit_rows[-1:]:
        state = xorshift32(state)
        words = [0, MASK32, state] + boundary_words(weights(logits, RAMP), 2, rng)
        for word in words:
            w.add(logits, word, -1)
    write(out, "ramp", RAMP, w.rows)

    write_pairs(out, logit_rows)


def pair_row(first, second, words, abort, gap):
    results = [select(weights(logits), word) for logits, word in zip((first, second), words)]
    return (len(first), words, results, abort, gap, first, second)


def write_pairs(out, logit_rows):
    """Two rows streamed together, each with its own list, word and choice."""
    rng = random.Random(SEED + 2)
    state = SEED + 3
    rows = []
    for v in (64, 192, 8192):
        same_v = [r for r in logit_rows if len(r) == v]
        for _ in range(2):
            first, second = rng.sample(same_v, 2) if len(same_v) > 1 else (same_v[0], row_q12(rng, v))
            state = xorshift32(state)
            word0 = state
            state = xorshift32(state)
            rows.append(pair_row(first, second, (word0, state), -1, rng.choice([0, 10, 50])))
        # Both rows at the boundary words, each way round
        first, second = same_v[0], row_ties(rng, v)
        rows.append(pair_row(first, second, (0, MASK32), -1, 0))
        rows.append(pair_row(first, second, (MASK32, 0), -1, 0))

    # Equal rows, with different and with equal words
    for logits in (logit_rows[0], logit_rows[11], logit_rows[-3]):
        sums = boundary_words(weights(logits), 1, rng)
        rows.append(pair_row(logits, logits, (sums[0], sums[1]), -1, 10))
        rows.append(pair_row(logits, logits, (sums[0], sums[0]), -1, 0))

    # Words on a running sum of the second row only
    for logits in logit_rows[9:13]:
        second = row_ties_rounding(rng, len(logits))
        word = boundary_words(weights(second), 1, rng)[0]
        rows.append(pair_row(logits, second, (0, word), -1, 0))
        rows.append(pair_row(logits, second, (word, word - 1), -1, 0))

    # Flushes in the stream, in the first row's walk and late in the second's
    for abort in (30, 192, 193):
        state = xorshift32(state)
        rows.append(pair_row(row_q12(rng, 192), row_wide(rng, 192), (state, state ^ MASK32), abort,
                             10))

    with open(out / "rows_pair.txt", "w") as f:
        f.write(f"{len(rows)}\n")
        for v, words, results, abort, gap, first, second in rows:
            fields = [v, *words]
            for total, target, choice in results:
                fields += [total, target, choice]
            f.write(" ".join(str(x) for x in fields + [abort, gap]) + "\n")
            f.write(" ".join(str(x) for x in first) + "\n")
            f.write(" ".join(str(x) for x in second) + "\n")


if __name__ == "__main__":
    main()
