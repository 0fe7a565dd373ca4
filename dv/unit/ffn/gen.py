#!/usr/bin/env python3
"""Write the SIGMOID table for the sn_ffn unit test."""
import sys
from decimal import Decimal, getcontext
from pathlib import Path


def rne(value):
    floor = int(value.to_integral_value(rounding="ROUND_FLOOR"))
    rest = value - floor
    if rest > Decimal("0.5") or (rest == Decimal("0.5") and floor % 2 == 1):
        return floor + 1
    return floor


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    getcontext().prec = 40
    table = []
    for j in range(1025):
        value = Decimal(65536) / (1 + (Decimal(-j) / 64).exp())
        table.append(rne(value))
    assert table[0] == 32768 and max(table) < 1 << 17
    (out / "sigmoid.hex").write_text("".join(f"{v:05x}\n" for v in table))


if __name__ == "__main__":
    main()
