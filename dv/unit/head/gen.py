#!/usr/bin/env python3
"""Vectors for the sn_head testbench, computed from the contract's integer rules."""

import random
import sys
from decimal import ROUND_HALF_EVEN, Decimal, getcontext
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sn_model.contract import R, S, argmax, sample, sample_weights, top_list, xorshift32  # noqa: E402

G_MAX = (1 << 18) - 1
M_MAX = 1 << 19
EXP_LAST = 1024
MASK32 = (1 << 32) - 1
XORSHIFT_SEED = 260500


def embed(e, g):
    return [S(R(v * g, 4096)) for v in e]


def logit(q, m, e, g):
    a = sum(x * y for x, y in zip(q, e))
    assert abs(a) <= 512 * 127 * 127
    b = R(a * m, 127)
    value = R(b * g, 1 << 24)
    assert -(1 << 31) <= value < (1 << 31)
    return value


def exp_entries():
    getcontext().prec = 40
    scale = Decimal(65536)
    return [int((scale * (Decimal(-j) / Decimal(64)).exp()).quantize(Decimal(1), ROUND_HALF_EVEN))
            for j in range(EXP_LAST + 1)]


EXP = exp_entries()


def xorshift_words(count):
    state = XORSHIFT_SEED
    words = []
    for _ in range(count):
        state = xorshift32(state)
        words.append(state)
    return words


def boundary_words(logits, rank=None):
    """Words whose target equals a running sum exactly, and the word below."""
    order, weights = sample_weights(logits, EXP)
    total = sum(weights)
    sums = [sum(weights[:i + 1]) for i in range(len(weights))]
    if rank is None:
        rank = next(i for i in range(1, len(weights) - 1)
                    if weights[i + 1] != 0 and sums[i] > sums[i - 1] + 1)
    assert weights[rank + 1] != 0 and sums[rank] > sums[rank - 1] + 1
    word = -((-sums[rank] << 32) // total)
    assert word <= MASK32 and (word * total) >> 32 == sums[rank]
    assert ((word - 1) * total) >> 32 == sums[rank] - 1
    assert sample(logits, word, EXP) == order[rank + 1]
    assert sample(logits, word - 1, EXP) == order[rank]
    return [word, word - 1]


class Case:
    def __init__(self, out, build, name, rng, heads, vocab, emb_base, logit_base, logit_base1=None):
        self.out = out
        self.build = build
        self.name = name
        self.rng = rng
        self.heads = heads
        self.d = 32 * heads
        self.vocab = vocab
        self.emb_base = emb_base
        self.scale_base = emb_base + vocab * self.d
        self.logit_base = logit_base
        self.logit_base1 = logit_base1
        self.e8 = [[rng.randint(-127, 127) for _ in range(self.d)] for _ in range(vocab)]
        self.g = [rng.randint(0, G_MAX) for _ in range(vocab)]

    def write_image(self):
        words = []
        raw = bytearray()
        for row in self.e8:
            raw += bytes(v & 0xFF for v in row)
        raw += b"".join(g.to_bytes(4, "little") for g in self.g)
        assert self.emb_base % 4 == 0
        for i in range(0, len(raw), 4):
            words.append(int.from_bytes(raw[i:i + 4], "little"))
        lines = [f"@{self.emb_base // 4:x}"] + [f"{w:08x}" for w in words]
        # Stale values under the logits so that a missing write shows
        for base in (self.logit_base, self.logit_base1):
            if base is not None:
                lines.append(f"@{base // 4:x}")
                lines += ["deadbeef"] * self.vocab
        path = self.build / f"head_mem_{self.name}.hex"
        path.write_text("\n".join(lines) + "\n")
        self.out.append(f"J {self.heads} {self.vocab} {self.emb_base:x} {self.scale_base:x}")
        self.out.append(f"L {path.name}")

    def embed(self, row, token):
        x = embed(self.e8[token], self.g[token])
        for k in range(0, self.d, 8):
            self.out.append(f"X {row} {k // 8} " + " ".join(str(v) for v in x[k:k + 8]))
        self.out.append(f"E {row} {token}")

    def head(self, slot, q, m):
        for s in range(self.d // 32):
            self.out.append(f"S {slot} {s} {m} " + " ".join(str(v) for v in q[32 * s:32 * s + 32]))
        logits = [logit(q, m, self.e8[v], self.g[v]) for v in range(self.vocab)]
        best = max(range(self.vocab), key=lambda v: (logits[v], -v))
        self.out.extend(f"G {v}" for v in logits)
        self.out.append(f"A {best}")
        self.out.append(f"H {slot} {self.logit_base:x}")
        return logits, best

    def sampled_heads(self, slot, q, m, words):
        logits = [logit(q, m, self.e8[v], self.g[v]) for v in range(self.vocab)]
        for word in words:
            for s in range(self.d // 32):
                self.out.append(f"S {slot} {s} {m} " +
                                " ".join(str(v) for v in q[32 * s:32 * s + 32]))
            self.out.extend(f"G {v}" for v in logits)
            self.out.append(f"R {word}")
            self.out.append(f"C {sample(logits, word, EXP)}")
            self.out.append(f"H {slot} {self.logit_base:x}")
        return logits


    def logits(self, q, m):
        return [logit(q, m, self.e8[v], self.g[v]) for v in range(self.vocab)]

    def reload(self):
        """Stale values under both logit rows again, so that a missing write shows."""
        self.out.append(f"L head_mem_{self.name}.hex")

    def slot_codes(self, slot, q, m):
        for s in range(self.d // 32):
            self.out.append(f"S {slot} {s} {m} " + " ".join(str(v) for v in q[32 * s:32 * s + 32]))

    def pair(self, slot, rows, words=None):
        """Two rows from one E8 pass, code slots slot and slot + 1."""
        self.reload()
        tokens = []
        for r, (q, m) in enumerate(rows):
            self.slot_codes(slot + r, q, m)
            logits = self.logits(q, m)
            suffix = "1" if r else ""
            self.out.extend(f"G{suffix} {v}" for v in logits)
            if words is None:
                tokens.append(argmax(logits))
                self.out.append(f"A{suffix} {tokens[-1]}")
            else:
                tokens.append(sample(logits, words[r], EXP))
                self.out.append(f"R{suffix} {words[r]}")
                self.out.append(f"C{suffix} {tokens[-1]}")
        self.out.append(f"H2 {slot} {self.logit_base:x} {self.logit_base1:x}")
        return tokens

    def single(self, slot, q, m, seq, count, word=None):
        """One row of sequence seq, with an op count other than two."""
        self.reload()
        self.slot_codes(slot, q, m)
        logits = self.logits(q, m)
        base = self.logit_base1 if seq else self.logit_base
        self.out.append(f"Q {seq} {count}")
        self.out.extend(f"G {v}" for v in logits)
        if word is None:
            self.out.append(f"A {argmax(logits)}")
        else:
            self.out.append(f"R {word}")
            self.out.append(f"C {sample(logits, word, EXP)}")
        self.out.append(f"H {slot} {base:x}")
        self.out.append("Q 0 0")


def random_codes(rng, d):
    return [rng.randint(-127, 127) for _ in range(d)]


def spread_scale(case, q, lo, hi):
    """Smallest m that gives between lo and hi nonzero top-40 weights."""
    m = 1
    while m <= M_MAX:
        logits = [logit(q, m, case.e8[v], case.g[v]) for v in range(case.vocab)]
        nonzero = sum(1 for w in sample_weights(logits, EXP)[1] if w)
        if lo <= nonzero <= hi:
            return m
        m = m * 5 // 4 + 1
    raise AssertionError("no scale spreads the top 40")


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    build.mkdir(parents=True, exist_ok=True)
    rng = random.Random(4242)
    out = []

    # D = 128, V = 192, with a tie at the top
    case = Case(out, build, "small", rng, heads=4, vocab=192, emb_base=0x1004,
                logit_base=0x40000)
    q = random_codes(rng, case.d)
    m = rng.randint(1, M_MAX)
    logits = [logit(q, m, case.e8[v], case.g[v]) for v in range(case.vocab)]
    top = max(range(case.vocab), key=lambda v: (logits[v], -v))
    twin = case.vocab - 1 if top < case.vocab - 1 else 0
    case.e8[twin] = list(case.e8[top])
    case.g[twin] = case.g[top]
    case.e8[5] = [127, -127] * (case.d // 2)
    case.g[5] = G_MAX
    case.write_image()
    out.append("P 100 30")
    case.embed(3, 0)
    case.embed(0, 5)
    out.append("P 45 60")
    case.embed(255, 191)
    logits, best = case.head(7, q, m)
    assert best == min(top, twin) and logits[top] == logits[twin]

    # Flushes part way through, then the same operations again
    out.append(f"F 8 0 7 {case.logit_base:x} 400")
    out.append("F 3 9 0 0 40")
    out.append(f"L head_mem_{case.name}.hex")
    case.head(7, q, m)
    case.embed(9, 0)

    # D = 32, V = 64, rows of two beats
    case = Case(out, build, "narrow", rng, heads=1, vocab=64, emb_base=0x2008,
                logit_base=0x40000)
    case.write_image()
    out.append("P 70 150")
    case.embed(17, 63)
    case.head(0, random_codes(rng, case.d), rng.randint(1, 3000))
    out.append("P 100 150")
    case.head(1, random_codes(rng, case.d), 1)

    # D = 512, V = 192, the head dot at 512 * 127^2 and the largest m and g
    case = Case(out, build, "peak", rng, heads=16, vocab=192, emb_base=0x100c,
                logit_base=0x40000)
    case.e8[7] = [127] * case.d
    case.g[7] = G_MAX
    case.e8[100] = [-127] * case.d
    case.g[100] = G_MAX
    case.write_image()
    out.append("P 100 150")
    case.embed(1, 7)
    case.embed(2, 100)
    logits, best = case.head(63, [127] * case.d, M_MAX)
    assert best == 7 and logits[7] == R(R(512 * 127 * 127 * M_MAX, 127) * G_MAX, 1 << 24)
    out.append("P 60 150")
    case.head(62, random_codes(rng, case.d), rng.randint(1, M_MAX))

    # D = 512, V = 8192, full rate at 150 cycles of latency
    case = Case(out, build, "large", rng, heads=16, vocab=8192, emb_base=0x10004,
                logit_base=0x500000)
    case.write_image()
    out.append("P 100 150")
    case.embed(200, 8191)
    case.head(20, random_codes(rng, case.d), rng.randint(1, M_MAX))

    # Sampled rows. The EXP table reaches the unit only through table writes.
    out.append(f"T {len(EXP)} " + " ".join(str(v) for v in EXP))
    words = [0, MASK32] + xorshift_words(6)

    # V = 192 with a tie inside the top 40
    case = Case(out, build, "sampled", rng, heads=4, vocab=192, emb_base=0x1010,
                logit_base=0x40000)
    q = random_codes(rng, case.d)
    m = spread_scale(case, q, 15, 32)
    order = top_list([logit(q, m, case.e8[v], case.g[v]) for v in range(case.vocab)])
    case.e8[190] = list(case.e8[order[7]])
    case.g[190] = case.g[order[7]]
    case.write_image()
    out.append("M 1")
    out.append("P 80 40")
    logits = [logit(q, m, case.e8[v], case.g[v]) for v in range(case.vocab)]
    order = top_list(logits)
    assert 190 in order and logits[190] == logits[order[7]]
    # The second boundary falls between the tied pair, so the lower ID must come first
    rank = order.index(190) - 1
    assert top_list(logits)[rank] < 190
    case.sampled_heads(3, q, m, words + boundary_words(logits) + boundary_words(logits, rank))

    # A flush part way through a sampled row, then greedy and sampled again
    out.append(f"F 8 0 3 {case.logit_base:x} 600")
    out.append(f"L head_mem_{case.name}.hex")
    case.sampled_heads(3, q, m, words[2:3])
    out.append("M 0")
    case.head(3, q, m)
    out.append("M 1")
    case.embed(4, 190)

    # V = 8192, with most of the top 40 above ID 255
    case = Case(out, build, "sampled_wide", rng, heads=2, vocab=8192, emb_base=0x20010,
                logit_base=0x300000)
    q = random_codes(rng, case.d)
    m = spread_scale(case, q, 10, 38)
    case.write_image()
    out.append("P 100 60")
    logits = [logit(q, m, case.e8[v], case.g[v]) for v in range(case.vocab)]
    assert sum(1 for v in top_list(logits) if v > 255) >= 30
    case.sampled_heads(5, q, m, words[:4] + boundary_words(logits))
    out.append("M 0")

    pair_cases(out, build, words)

    (build / "head_vectors.txt").write_text("\n".join(out) + "\n")


def pair_cases(out, build, words):
    """Two rows on one E8 pass, and single rows of either sequence."""
    rng = random.Random(5151)

    # D = 128, V = 192, batched greedy. The second row's maximum has a twin,
    # and its logits row starts 16 bytes short of a 4 KiB page.
    case = Case(out, build, "pair", rng, heads=4, vocab=192, emb_base=0x1020,
                logit_base=0x40000, logit_base1=0x48ff0)
    first = (random_codes(rng, case.d), rng.randint(1, M_MAX))
    second = (random_codes(rng, case.d), rng.randint(1, M_MAX))
    logits = case.logits(*second)
    top = argmax(logits)
    twin = case.vocab - 1 if top < case.vocab - 1 else 0
    case.e8[twin] = list(case.e8[top])
    case.g[twin] = case.g[top]
    case.write_image()
    out.append("M 3")
    out.append("P 100 30")
    tokens = case.pair(10, [first, second])
    logits = case.logits(*second)
    assert tokens[1] == min(top, twin) and logits[top] == logits[twin]

    # Equal rows in the last two slots
    same = (random_codes(rng, case.d), rng.randint(1, M_MAX))
    tokens = case.pair(62, [same, same])
    assert tokens[0] == tokens[1]

    # Stalls on every channel
    out.append("P 45 60")
    case.pair(0, [(random_codes(rng, case.d), rng.randint(1, M_MAX)),
                  (random_codes(rng, case.d), rng.randint(1, 3000))])

    # One row of sequence 1 alone, then single rows with counts 1 and 3
    out.append("P 100 30")
    case.single(4, random_codes(rng, case.d), rng.randint(1, M_MAX), seq=1, count=1)
    case.single(5, random_codes(rng, case.d), rng.randint(1, M_MAX), seq=0, count=3)
    case.single(6, random_codes(rng, case.d), rng.randint(1, M_MAX), seq=1, count=0)

    # Embedding rows of sequence 1
    out.append("Q 1 0")
    case.embed(40, 17)
    out.append("Q 0 0")
    case.embed(41, 17)

    # A flush part way through a pair, then the pair again
    out.append(f"F2 10 {case.logit_base:x} {case.logit_base1:x} 300")
    case.pair(10, [first, second])

    # D = 32, V = 100: rows of 25 beats, so each row ends on a request of one beat
    case = Case(out, build, "pair_narrow", rng, heads=1, vocab=100, emb_base=0x2040,
                logit_base=0x40010, logit_base1=0x40200)
    case.write_image()
    out.append("P 70 150")
    case.pair(20, [(random_codes(rng, case.d), rng.randint(1, 3000)),
                   (random_codes(rng, case.d), rng.randint(1, 3000))])
    out.append("P 100 150")
    case.pair(21, [(random_codes(rng, case.d), rng.randint(1, M_MAX)),
                   (random_codes(rng, case.d), 1)])
    # Writes so slow that both logit queues fill and hold the dot pipelines
    out.append("P 8 20")
    case.pair(22, [(random_codes(rng, case.d), rng.randint(1, M_MAX)),
                   (random_codes(rng, case.d), rng.randint(1, M_MAX))])

    # D = 32, V = 8192 at full rate, one row and then a pair on the same codes,
    # so that the log shows what the second row costs
    case = Case(out, build, "pair_rate", rng, heads=1, vocab=8192, emb_base=0x10040,
                logit_base=0x500000, logit_base1=0x600000)
    case.write_image()
    first = (random_codes(rng, case.d), rng.randint(1, M_MAX))
    case.single(30, *first, seq=0, count=0)
    case.pair(30, [first, (random_codes(rng, case.d), rng.randint(1, M_MAX))])

    # Batched sampling, V = 192. Each row gets its own word, including the
    # words 0 and 2^32-1 both ways round and words on a running sum.
    case = Case(out, build, "pair_sampled", rng, heads=4, vocab=192, emb_base=0x1040,
                logit_base=0x40000, logit_base1=0x50040)
    first = random_codes(rng, case.d)
    second = random_codes(rng, case.d)
    first = (first, spread_scale(case, first, 15, 32))
    second = (second, spread_scale(case, second, 8, 38))
    case.write_image()
    out.append("M 4")
    out.append("P 80 40")
    edges = boundary_words(case.logits(*first)) + boundary_words(case.logits(*second))
    for pair_words in [(words[2], words[3]), (0, MASK32), (MASK32, 0), (edges[0], edges[3]),
                       (edges[1], edges[2])]:
        case.pair(3, [first, second], pair_words)

    # Equal rows with different words, and with the same word
    low, high = boundary_words(case.logits(*first))
    tokens = case.pair(8, [first, first], (low, high))
    assert tokens[0] != tokens[1]
    case.pair(8, [first, first], (high, high))

    # A single sampled row of sequence 1, then greedy and sampled pairs again
    case.single(12, *second, seq=1, count=1, word=words[4])
    out.append("M 3")
    case.pair(3, [first, second])
    out.append("M 4")
    out.append(f"F2 3 {case.logit_base:x} {case.logit_base1:x} 500")
    case.pair(3, [second, first], (words[5], words[6]))

    # V = 8192 with D = 64, both rows sampled at full rate
    case = Case(out, build, "pair_wide", rng, heads=2, vocab=8192, emb_base=0x20040,
                logit_base=0x300000, logit_base1=0x340000)
    first = random_codes(rng, case.d)
    second = random_codes(rng, case.d)
    first = (first, spread_scale(case, first, 10, 38))
    second = (second, spread_scale(case, second, 10, 38))
    case.write_image()
    out.append("P 100 60")
    case.pair(40, [first, second], (words[7], boundary_words(case.logits(*second))[0]))
    out.append("M 0")


if __name__ == "__main__":
    main()
