#!/usr/bin/env python3
"""Vectors for the weight loader and ternary array testbench."""

import os
import random
import sys

import numpy as np

D_MAX = 512
SLOTS = 64
SLICES = 43
TABLE_ENTRIES = 1025

OP_TBL_JOB, OP_TBL_NORM, OP_MATMUL = 1, 2, 6
Q, K, V, O, GATE, UP, DOWN = range(7)
TBL_EXP, TBL_SIGMOID, TBL_COS, TBL_SIN, TBL_ALPHA, TBL_NORM = range(6)
CODE_BAD_TRIT = 4

rng = random.Random(20240611)
nrng = np.random.default_rng(20240611)


class Image:
    """One model image laid out as in the interface specification."""

    def __init__(self, base, d, f, layers, p_rope, vocab, bad=None):
        self.base, self.d, self.f, self.layers, self.p_rope = base, d, f, layers, p_rope
        shapes = [(d, d)] * 4 + [(f, d), (f, d), (d, f)]
        self.trits = []
        for _ in range(layers):
            self.trits.append([nrng.integers(0, 3, size=shape, dtype=np.int64) for shape in shapes])
        if bad is not None:
            layer, matrix, row, col = bad
            self.trits[layer][matrix][row][col] = 3

        self.layer_bytes = (4 * d * d + 3 * d * f) // 4
        self.o_t = 8
        self.o_a = self.o_t + layers * self.layer_bytes
        self.o_e = self.o_a + 28 * layers
        self.o_g = self.o_e + vocab * d
        self.o_n = self.o_g + 4 * vocab
        self.o_c = self.o_n + 2 * d * (2 * layers + 1)
        self.o_s = self.o_c + 64 * p_rope
        self.o_x = self.o_s + 64 * p_rope
        self.o_y = self.o_x + 4100
        self.size = self.o_y + 4100

        self.alpha = [rng.getrandbits(32) for _ in range(7 * layers)]
        self.norm = [[rng.randrange(-32768, 32768) for _ in range(d)] for _ in range(2 * layers + 1)]
        self.cos = [rng.getrandbits(32) for _ in range(16 * p_rope)]
        self.sin = [rng.getrandbits(32) for _ in range(16 * p_rope)]
        self.exp = [rng.getrandbits(32) for _ in range(TABLE_ENTRIES)]
        self.sig = [rng.getrandbits(32) for _ in range(TABLE_ENTRIES)]

    def matrix_offset(self, m):
        d, f = self.d, self.f
        return [0, d * d, 2 * d * d, 3 * d * d, 4 * d * d, 4 * d * d + f * d, 4 * d * d + 2 * f * d][m]

    def blob(self):
        out = bytearray(rng.getrandbits(8) for _ in range(8))
        for layer in range(self.layers):
            flat = np.concatenate([mat.reshape(-1) for mat in self.trits[layer]]).reshape(-1, 4)
            packed = flat[:, 0] | flat[:, 1] << 2 | flat[:, 2] << 4 | flat[:, 3] << 6
            out += packed.astype(np.uint8).tobytes()
        for word in self.alpha:
            out += word.to_bytes(4, "little")
        # Embedding and scales are all ones, so a stray weight fetch there
        # shows up as a code 3 fault
        out += b"\xff" * (self.o_n - self.o_e)
        for vec in self.norm:
            for value in vec:
                out += (value & 0xFFFF).to_bytes(2, "little")
        for table in (self.cos, self.sin, self.exp, self.sig):
            for word in table:
                out += word.to_bytes(4, "little")
        assert len(out) == self.size
        return out

    def ranges(self):
        """Byte ranges a single read may cover."""
        spans = []
        for layer in range(self.layers):
            layer_base = self.base + self.o_t + layer * self.layer_bytes
            offsets = [self.matrix_offset(m) // 4 for m in range(7)] + [self.layer_bytes]
            for m in range(7):
                spans.append((layer_base + offsets[m], layer_base + offsets[m + 1]))
        spans.append((self.base + self.o_a, self.base + self.o_e))
        for n in range(2 * self.layers + 1):
            start = self.base + self.o_n + 2 * self.d * n
            spans.append((start, start + 2 * self.d))
        for start, end in ((self.o_c, self.o_s), (self.o_s, self.o_x), (self.o_x, self.o_y),
                           (self.o_y, self.size)):
            spans.append((self.base + start, self.base + end))
        return spans


class Codes:
    """A8 codes and maxima of the two code regions."""

    def __init__(self, widths):
        self.widths = widths
        self.codes = []
        self.amax = []
        for width in widths:
            region = []
            for _ in range(SLOTS):
                row = [rng.randrange(-127, 128) for _ in range(width)]
                if rng.random() < 0.1:
                    row = [rng.choice((-127, 127)) for _ in range(width)]
                # Words past the row hold stale bytes that must not count
                row += [rng.randrange(-128, 128) for _ in range(SLICES * 32 - width)]
                region.append(row)
            self.codes.append(region)
            self.amax.append([rng.randrange(1, 1 << 19) for _ in range(SLOTS)])

    def write(self, path_codes, path_amax):
        with open(path_codes, "w") as fh:
            for region in self.codes:
                for row in region:
                    for s in range(SLICES):
                        chunk = row[32 * s:32 * s + 32]
                        fh.write("".join(f"{c & 0xFF:02x}" for c in reversed(chunk)) + "\n")
        with open(path_amax, "w") as fh:
            for region in self.amax:
                for value in region:
                    fh.write(f"{value:05x}\n")


def signed_matrix(trits):
    return np.where(trits == 1, 1, np.where(trits == 2, -1, 0))


def matmul_beats(img, codes, layer, matrix, row, count, slot, region, seq=0, split=0, row1=0):
    """Epilogue beats of one matmul in drain order. With a split, block rows
    from split on are X rows row1 onward of sequence 1."""
    d, f = img.d, img.f

    def x_row(i):
        return row + i if split == 0 or i < split else row1 + i - split

    def seq_of(i):
        return seq if split == 0 or i < split else 1

    width = f if matrix == DOWN else d
    vec = np.array([c[:width] for c in codes.codes[region][slot:slot + count]], dtype=np.int64)
    amax = codes.amax[region]
    beats = []
    if matrix == GATE:
        gate = vec @ signed_matrix(img.trits[layer][GATE]).T
        up = vec @ signed_matrix(img.trits[layer][UP]).T
        starts = list(range(0, f, 32))
        for p, first in enumerate(starts):
            rows = min(32, f - first)
            for i in range(count):
                for g in range(rows // 8):
                    for sums, tag in ((gate, GATE), (up, UP)):
                        vals = [int(v) for v in sums[i, first + 8 * g:first + 8 * g + 8]]
                        last = p == len(starts) - 1 and i == count - 1 and g == rows // 8 - 1 and tag == UP
                        beats.append((vals, x_row(i), slot + i, first + 8 * g, tag, layer, amax[slot + i],
                                      last, seq_of(i)))
    else:
        sums = vec @ signed_matrix(img.trits[layer][matrix]).T
        starts = list(range(0, d, 64))
        for p, first in enumerate(starts):
            rows = min(64, d - first)
            for i in range(count):
                for g in range(rows // 8):
                    vals = [int(v) for v in sums[i, first + 8 * g:first + 8 * g + 8]]
                    last = p == len(starts) - 1 and i == count - 1 and g == rows // 8 - 1
                    beats.append((vals, x_row(i), slot + i, first + 8 * g, matrix, layer, amax[slot + i],
                                  last, seq_of(i)))
    return beats


def table_writes(img, kind, norm_sel=0, wsel=0):
    if kind == OP_TBL_NORM:
        return [(TBL_NORM, D_MAX * wsel + i, v & 0xFFFFFFFF) for i, v in enumerate(img.norm[norm_sel])]
    out = []
    for tid, table in ((TBL_EXP, img.exp), (TBL_SIGMOID, img.sig), (TBL_COS, img.cos),
                       (TBL_SIN, img.sin), (TBL_ALPHA, img.alpha)):
        out += [(tid, i, v) for i, v in enumerate(table)]
    return out


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out_dir, exist_ok=True)

    # Groups: shape, latency mode, epilogue stall rate, operations
    groups = [
        dict(d=128, f=336, layers=2, p_rope=32, latency=0, stall=30, bad=None, ops=[
            ("tbl", OP_TBL_JOB, 0, 0),
            ("tbl", OP_TBL_NORM, 3, 1),
            ("mm", 0, Q, 64), ("mm", 1, K, 3), ("mm", 0, V, 31), ("mm", 1, O, 63),
            ("mm", 0, GATE, 64), ("mm", 1, DOWN, 1), ("mm", 1, GATE, 3), ("mm", 0, DOWN, 64),
            ("mm", 1, Q, 1), ("tbl", OP_TBL_NORM, 4, 0), ("mm", 1, DOWN, 31),
        ]),
        dict(d=96, f=80, layers=2, p_rope=16, latency=1, stall=10, bad=(1, UP, 41, 17), ops=[
            ("tbl", OP_TBL_NORM, 4, 0),
            ("mm", 0, Q, 31), ("mm", 0, K, 64), ("mm", 1, O, 1), ("mm", 0, GATE, 63),
            ("mm", 1, V, 3), ("mm", 1, DOWN, 64), ("mm", 0, DOWN, 3), ("mm", 0, GATE, 1),
            ("fault", 1, GATE, 31),
            ("mm", 0, Q, 3), ("mm", 1, DOWN, 63),
        ]),
        dict(d=32, f=16, layers=3, p_rope=8, latency=2, stall=50, bad=None, ops=[
            ("tbl", OP_TBL_JOB, 0, 0),
            ("mm", 0, Q, 64), ("mm", 1, K, 1), ("mm", 2, V, 3), ("mm", 2, O, 31),
            ("mm", 1, GATE, 64), ("mm", 2, GATE, 3), ("mm", 0, DOWN, 63), ("mm", 2, DOWN, 64),
            ("tbl", OP_TBL_NORM, 6, 1), ("mm", 2, DOWN, 1),
        ]),
        # Rows of 10 and 11 words end just past a line, so two lines of one
        # bank close in a beat
        dict(d=160, f=176, layers=1, p_rope=8, latency=2, stall=20, bad=None, ops=[
            ("mm", 0, Q, 63), ("mm", 0, K, 1), ("mm", 0, GATE, 31), ("mm", 0, DOWN, 64),
            ("mm", 0, O, 3), ("mm", 0, GATE, 64), ("mm", 0, V, 64), ("mm", 0, DOWN, 1),
        ]),
        # Maximum shape with the memory at 150 cycles and no epilogue stalls,
        # blocks as in the KV, attention and FFN phases
        dict(d=512, f=1376, layers=1, p_rope=16, latency=0, stall=0, bad=None, ops=[
            ("mm", 0, K, 64), ("mm", 0, V, 64), ("mm", 0, Q, 32), ("mm", 0, O, 32),
            ("mm", 0, GATE, 64), ("mm", 0, DOWN, 64),
        ]),
        # Batched job at C = 128: blocks of two slot ranges with splits of 1,
        # count - 1 and in between, and single ranges of either sequence
        dict(d=128, f=336, layers=2, p_rope=32, latency=2, stall=30, bad=None, c=128, ops=[
            ("mm2", 0, Q, 32, 1), ("mm2", 1, K, 64, 63), ("mm2", 0, V, 64, 20),
            ("mm2", 1, O, 32, 31), ("mm1", 0, Q, 5, 1), ("mm2", 0, GATE, 64, 32),
            ("mm2", 1, DOWN, 9, 4), ("mm1", 1, K, 1, 0), ("mm2", 1, GATE, 2, 1),
            ("mm1", 0, DOWN, 3, 1), ("mm2", 0, V, 2, 1), ("mm2", 1, Q, 64, 1),
        ]),
        # Batched job at C = 2: both sequences of a prefill, a decode of each
        # and a prefill of one row beside a prefill of two
        dict(d=64, f=96, layers=1, p_rope=8, latency=1, stall=20, bad=None, c=2, ops=[
            ("mmx", 0, Q, 4, 0, 2, 0, 2, 0), ("mmx", 0, K, 2, 0, 1, 1, 3, 5),
            ("mmx", 0, GATE, 3, 0, 1, 0, 2, 1), ("mmx", 0, DOWN, 4, 0, 2, 0, 2, 60),
            ("mmx", 0, O, 1, 1, 0, 3, 0, 7), ("mmx", 0, V, 3, 0, 2, 0, 3, 0),
            ("mmx", 0, GATE, 2, 1, 0, 2, 0, 62),
        ]),
    ]

    mem = bytearray(b"\xff" * 0x1000)
    spans = []
    script = []
    epi = []
    tbl = []
    for gi, g in enumerate(groups):
        base = (len(mem) + 0xFFF) & ~0xFFF
        mem += b"\xff" * (base - len(mem))
        img = Image(base, g["d"], g["f"], g["layers"], g["p_rope"], 64, g["bad"])
        mem += img.blob()
        mem += b"\xff" * 256
        spans += img.ranges()
        codes = Codes([g["d"], g["f"]])
        codes.write(os.path.join(out_dir, f"codes{gi}.hex"), os.path.join(out_dir, f"amax{gi}.hex"))
        c = g.get("c", 0)
        script.append("G %d %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x" % (
            gi, g["d"], g["f"], g["layers"], g["p_rope"], base + img.o_t, img.layer_bytes,
            base + img.o_a, base + img.o_n, base + img.o_c, base + img.o_s, base + img.o_x,
            base + img.o_y, g["latency"], g["stall"], c if c else 256, int(c != 0)))
        for op in g["ops"]:
            if op[0] == "tbl":
                _, kind, norm_sel, wsel = op
                writes = table_writes(img, kind, norm_sel, wsel)
                script.append("O %x 0 0 0 1 0 0 %x %x 0 %x 0 0 0" % (kind, norm_sel, wsel, len(writes)))
                tbl += writes
                continue
            layer, matrix, count = op[1:4]
            seq, split, row1 = 0, 0, 0
            if op[0] == "mm2":
                split = op[4]
                row = rng.randrange(0, c - split + 1)
                row1 = rng.randrange(c, 2 * c - (count - split) + 1)
                slot = rng.randrange(0, SLOTS - count + 1)
            elif op[0] == "mm1":
                seq = op[4]
                row = rng.randrange(seq * c, seq * c + c - count + 1)
                slot = rng.randrange(0, SLOTS - count + 1)
            elif op[0] == "mmx":
                seq, split, row, row1, slot = op[4:]
            else:
                row = rng.randrange(0, 256 - count + 1)
                slot = rng.randrange(0, SLOTS - count + 1)
            region = 1 if matrix == DOWN else 0
            if op[0] == "fault":
                script.append("W")
                script.append("O %x %x %x %x %x %x %x 0 0 0 0 0 0 0" % (OP_MATMUL, layer, matrix, row, count, slot, region))
                bl, bm, br, _ = g["bad"]
                script.append("X %x %x" % (CODE_BAD_TRIT, bl << 24 | bm << 16 | br))
                continue
            beats = matmul_beats(img, codes, layer, matrix, row, count, slot, region, seq, split, row1)
            script.append("O %x %x %x %x %x %x %x 0 0 %x 0 %x %x %x" % (
                OP_MATMUL, layer, matrix, row, count, slot, region, len(beats), seq, split, row1))
            epi += beats
        script.append("W")
    script.append("Q")

    mem += b"\xff" * ((-len(mem)) % 4)
    with open(os.path.join(out_dir, "mem.hex"), "w") as fh:
        for i in range(0, len(mem), 4):
            fh.write("%08x\n" % int.from_bytes(mem[i:i + 4], "little"))
    with open(os.path.join(out_dir, "ranges.hex"), "w") as fh:
        for start, end in spans:
            fh.write("%08x %08x\n" % (start, end))
    with open(os.path.join(out_dir, "script.txt"), "w") as fh:
        fh.write("\n".join(script) + "\n")
    with open(os.path.join(out_dir, "epi.hex"), "w") as fh:
        for vals, row, slot, col, matrix, layer, amax, last, seq in epi:
            lanes = "".join(f"{v & 0xFFFFF:05x}" for v in reversed(vals))
            fh.write(f"{lanes} {row:x} {slot:x} {col:x} {matrix:x} {layer:x} {amax:x} {int(last)} {seq:x}\n")
    with open(os.path.join(out_dir, "tbl.hex"), "w") as fh:
        for tid, index, data in tbl:
            fh.write(f"{tid:x} {index:x} {data:08x}\n")
    with open(os.path.join(out_dir, "sizes.txt"), "w") as fh:
        fh.write(f"{len(mem) // 4} {len(spans)} {len(epi)} {len(tbl)}\n")
    print(f"gen: {len(mem)} bytes, {len(spans)} ranges, {len(epi)} beats, {len(tbl)} table writes")


if __name__ == "__main__":
    main()
