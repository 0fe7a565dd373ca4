#!/usr/bin/env python3
"""Write cos and sin tables for the sn_rope unit test: the usual RoPE angles
in Q15 for most rows, and the field limits on a few rows."""
import math
import random
import sys
from pathlib import Path

POSITIONS = 256
PAIRS = 16


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(31)
    cos_rows, sin_rows = [], []
    for p in range(POSITIONS):
        if p % 17 == 5:
            cos_rows.append([rng.choice([65535, -65536, 32768, -32768]) for _ in range(PAIRS)])
            sin_rows.append([rng.choice([65535, -65536, 1, -1]) for _ in range(PAIRS)])
            continue
        cos_row, sin_row = [], []
        for i in range(PAIRS):
            angle = p / (10000 ** (i / PAIRS))
            cos_row.append(round(math.cos(angle) * 32768))
            sin_row.append(round(math.sin(angle) * 32768))
        cos_rows.append(cos_row)
        sin_rows.append(sin_row)
    for name, rows in (("cos", cos_rows), ("sin", sin_rows)):
        text = "".join(f"{v & 0x1FFFF:05x}\n" for row in rows for v in row)
        (out / f"{name}.hex").write_text(text)


if __name__ == "__main__":
    main()
