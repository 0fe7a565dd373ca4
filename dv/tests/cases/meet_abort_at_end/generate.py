#!/usr/bin/env python3
"""Write apb.txt and expect_patch.hex of meet_abort_at_end from a gen_case.py run of model.txt."""

import os
import sys

ROUNDS = 10
RING_BASE = 0x1000
SLOT_BYTES = 64
STATUS_OFFSET = 48
LINE = 16


def buffers(case):
    jobs = {}
    for text in open(os.path.join(case, "results.txt")):
        if not text.startswith("JOB"):
            continue
        words = text.split()
        slot, tokens, prompt, count = int(words[1]), int(words[3], 16), int(words[4]), int(words[5])
        logits, row_bytes, rows = int(words[6], 16), int(words[7]), int(words[8])
        jobs[slot] = [(tokens, tokens + 2 * (prompt + count)), (logits, logits + row_bytes * rows)]
    return jobs


def main():
    case, folder = sys.argv[1], os.path.dirname(os.path.abspath(__file__))
    jobs = buffers(case)

    # the second job of each round may be aborted or never taken
    spans = []
    for round_index in range(ROUNDS):
        slot = 2 * round_index + 1
        status = RING_BASE + SLOT_BYTES * slot + STATUS_OFFSET
        spans += [(status, status + LINE)] + jobs[slot]
    rows = ["# written by generate.py: every expected line of the second job of each round,",
            "# with its mask cleared"]
    for text in open(os.path.join(case, "expect.hex")):
        address = int(text.split()[0], 16)
        if any(start - LINE < address < end for start, end in spans):
            rows.append(f"{address:08X} {'0' * 32} {'0' * 32}")
    with open(os.path.join(folder, "expect_patch.hex"), "w") as handle:
        handle.write("\n".join(rows) + "\n")

    lines = ["# written by generate.py: ABORT swept across the end of a job, one round per",
             "# delay after its status write on AW. The job stays OK, and the next slot is",
             "# never taken or ends within the abort bound",
             "R 000 534E5055 FFFFFFFF"]
    for round_index in range(ROUNDS):
        base = RING_BASE + 2 * SLOT_BYTES * round_index
        lines += ["", f"# round {round_index}, slots {2 * round_index} and {2 * round_index + 1}",
                  f"W 010 {base:08X}", "W 014 00000003", "W 024 00000003", "W 008 00000001",
                  "W 018 00000002", f"WAIT_AW {base + STATUS_OFFSET:08X} 400000"]
        if round_index:
            lines.append(f"DELAY {round_index}")
        lines += ["W 008 00000002", "DELAY 2000",
                  "R 00C 00000000 00000001", "R 008 00000000 00000007",
                  "R 020 00000001 00000001", "R 01C 00000000 0000FFFC",
                  "R 028 00000000 7FFFFFF8", "RESET 4"]
    with open(os.path.join(folder, "apb.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
