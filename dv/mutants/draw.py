#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to mutants.tsv."""
import argparse
import csv
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

UNIT_TEST = {
    "csr": "unit:csr",
    "cmd": "unit:cmd",
    "dma": "unit:dma",
    "wld": "unit:mm",
    "tmx": "unit:mm",
    "rnd": "unit:rnd",
    "rope": "unit:rope",
    "ffn": "unit:ffn",
    "nrm": "unit:nrm",
    "head": "unit:head",
    "att": "unit:att",
    "spm": "unit:spm",
}

# Fault operators, tried in this order on each drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (" ~", " "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|done|last|busy|flush|fault|enable|ptr|credit|open|start|sel|pending|"
    r"first|finish|written|_we\b|\.en\b|load|send|take|issue|grant|req|rsp|mapped|halt|wait|rst_n"
)
SKIP_START = re.compile(
    r"^\s*(//|module|endmodule|input|output|inout|logic|localparam|parameter|import|typedef|"
    r"bind|end|begin|case|default|assert|assume|cover|a_|\)|\(|function|endfunction|genvar|for\b|"
    r"if\s*\(.*\)\s*begin\s*:|else\s*begin\s*:)"
)


HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(revision):
    """Lines of the working tree's RTL that were added or changed since revision."""
    result = subprocess.run(
        ["git", "diff", "-U0", "--no-color", "--no-ext-diff", revision, "--", "rtl"],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    lines = set()
    path = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif path and (hunk := HUNK.match(text)):
            first = int(hunk.group(1))
            length = 1 if hunk.group(2) is None else int(hunk.group(2))
            lines.update((path, number) for number in range(first, first + length))
    return lines


def candidates():
    rows = []
    for unit in sorted(UNIT_TEST):
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_chk.sv"):
                continue
            rel = path.relative_to(ROOT).as_posix()
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP_START.match(text):
                    continue
                for old, new in OPERATORS:
                    if old in text:
                        control = unit in ("cmd", "csr", "dma") or bool(CONTROL_WORDS.search(text))
                        rows.append((unit, "control" if control else "data", rel, number, text, old, new))
                        break
    return rows


def shuffled(lines, count, seed):
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / f"random-{seed}"
        source.write_bytes((f"sarria-{seed}-" * 200000).encode())
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(lines) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines added or changed since this commit")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], int(row["line"])) for row in existing}

    pool = [row for row in candidates() if (row[2], row[3]) not in taken]
    if args.since:
        changed = changed_lines(args.since)
        pool = [row for row in pool if (row[2], row[3]) in changed]
    keyed = {f"{row[2]}:{row[3]}": row for row in pool}
    picked = []
    # An odd count gives control lines the extra row
    shares = {"control": args.count - args.count // 2, "data": args.count // 2}
    for kind in ("control", "data"):
        keys = [key for key, row in keyed.items() if row[1] == kind]
        if shares[kind]:
            picked += shuffled(sorted(keys), shares[kind], f"{args.seed}-{kind}")

    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    new_rows = []
    for key in picked:
        unit, kind, rel, number, text, old, new = keyed[key]
        new_rows.append(
            {
                "id": str(next_id),
                "unit": unit,
                "kind": kind,
                "file": rel,
                "line": str(number),
                "old": text.strip(),
                "new": text.replace(old, new, 1).strip(),
                "test": UNIT_TEST[unit],
            }
        )
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing + new_rows)
    print(f"{len(new_rows)} rows added, {len(existing) + len(new_rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
