#!/usr/bin/env python3
"""Draw random top-level tests, in the format of top_tests.txt, from one seed."""

import argparse
import math
import random
import sys

FULL = {"H": 16, "F": 1376, "C": 256, "P_ROPE": 256}
CUT = {"H": 4, "F": 336, "C": 32, "P_ROPE": 32}
MAX_L = 12
MAX_V = 8192

# Rough cycles of one job, to keep each test to a few minutes of simulation.
# It is not a bound and the testbench watchdog does not use it. Soak runs
# take two to four times the sum below, so it is scaled by 3.
BUDGET = 5_000_000

# share of tests that put jobs on both rings, and of the others that run batched jobs
RINGS_SHARE = 0.25
BATCH_SHARE = 0.2


def window_steps(mode, P, N, C, kv):
    """(rows run, window length, logit rows) of every invocation."""
    steps = []
    if mode == "score":
        end, last = 0, P - 1
        while end < last:
            new_end = min(last, end + (C if end == 0 else C // 2))
            start = max(0, new_end - C)
            steps.append((new_end - start, new_end - start, new_end - end))
            end = new_end
        return steps
    for k in range(N):
        n = P + k
        T = min(n, C)
        rows = 1 if kv and k > 0 and n <= C else T
        steps.append((rows, T, 1))
    return steps


def job_cycles(shape, mode, P, N, C, kv):
    L, H, F, V = shape["L"], shape["H"], shape["F"], shape["V"]
    D = 32 * H
    layer_lines = (4 * D * D + 3 * D * F) / 64
    tiles = 4 * math.ceil(D / 64) * H + math.ceil(F / 32) * H + math.ceil(D / 64) * math.ceil(F / 32)
    total = 0
    for rows, T, head_rows in window_steps(mode, P, N, C, kv):
        total += math.ceil(rows / 32) * L * layer_lines
        total += rows * L * tiles
        total += 2 * L * rows * T * math.ceil(H / 4)
        total += head_rows * V * D / 16
        total += 3000
    return 3 * total


def descriptor_ok(shape, caps, modes, P, N, contexts):
    """The descriptor checks of the interface specification, so that no soak job is rejected."""
    rules = [1 <= shape["L"] <= MAX_L, 1 <= shape["H"] <= caps["H"],
             16 <= shape["F"] <= caps["F"] and shape["F"] % 16 == 0,
             64 <= shape["V"] <= MAX_V and shape["V"] % 4 == 0]
    for C in contexts:
        rules += [2 <= C <= caps["C"] and C % 2 == 0, C <= shape["P_ROPE"] <= caps["P_ROPE"]]
    for mode in modes:
        rules.append(2 <= P <= 65535 if mode == "score" else P >= 1 and N >= 1 and P + N <= 65535)
    return all(rules)


def draw_multiple(rng, step, low, high, odd_share):
    """A multiple of step in [low, high], an odd multiple at odd_share when one exists."""
    first, last = -(-low // step), high // step
    value = rng.randint(first, last)
    if rng.random() < odd_share:
        odd = [v for v in (value, value - 1, value + 1) if first <= v <= last and v % 2]
        if odd:
            value = odd[0]
    return value * step


# Each class bounds H, L, F, V and C so that its jobs fit the budget. The
# wide class is cut to the build's heads, so in the cut build it gives H = 4.
CLASSES = (
    # share, H, L, F, V, C
    (0.30, (1, 3), (1, 4), 688, 2048, 64),
    (0.10, (1, 2), (1, 2), 1376, 8192, 64),
    (0.10, (1, 2), (5, 12), 336, 512, 32),
    (0.20, (4, 8), (1, 3), 688, 1024, 64),
    (0.15, (9, 16), (1, 2), 336, 512, 32),
    (0.15, (1, 2), (1, 2), 336, 512, 256),
)


def draw_shape(rng, caps):
    pick = rng.random()
    for share, heads, layers, f_top, v_top, c_top in CLASSES:
        pick -= share
        if pick < 0:
            break
    H = rng.randint(min(heads[0], caps["H"]), min(heads[1], caps["H"]))
    L = rng.randint(*layers)
    F = draw_multiple(rng, 16, 16, min(f_top, caps["F"]), 0.6)
    V = draw_multiple(rng, 4, 64, v_top, 0.6)
    C = draw_multiple(rng, 2, 2, min(c_top, caps["C"]), 0.0)
    P_ROPE = C if rng.random() < 0.5 else rng.randint(C, min(caps["P_ROPE"], 2 * C))
    return {"L": L, "H": H, "F": F, "V": V, "C": C, "P_ROPE": P_ROPE}


def draw_prompt(rng, mode, C):
    """Prompt length and tokens to generate, sliding the window or not."""
    slide = rng.random() < 0.5
    if mode == "score":
        P = rng.randint(C + 2, 2 * C + C // 2 + 2) if slide else rng.randint(2, C + 1)
        return P, 0
    N = rng.randint(1, 6)
    if slide and rng.random() < 0.2:
        P = rng.randint(C + 5, 65535 - N) if rng.random() < 0.3 else rng.randint(C + 5, 4 * C + 8)
    elif slide:
        P = rng.randint(max(1, C - N + 1), C + 4)
    else:
        if C - N < 1:
            N = max(1, C - 1)
        P = rng.randint(1, max(1, C - N))
    return P, N


def draw_bus(rng):
    args = []
    if rng.random() < 0.5:
        args.append(f"+bp_pct={rng.randint(5, 50)}")
    if rng.random() < 0.3:
        args.append(f"+w_bp_pct={rng.randint(0, 60)}")
    if rng.random() < 0.4:
        args.append(f"+r_gap_pct={rng.randint(5, 50)}")
    if rng.random() < 0.5:
        args.append(f"+rd_lat={rng.choice((1, 2, 5, 20, 60, 150))}")
    if rng.random() < 0.4:
        args.append(f"+lat_jitter={rng.randint(1, 40)}")
    if rng.random() < 0.4:
        args.append(f"+b_delay={rng.randint(0, 150)}")
    if rng.random() < 0.15:
        args.append(f"+aw_hold={rng.randint(1, 20)}")
    if rng.random() < 0.3:
        args.append("+random_ids")
    return args


def draw_test(rng, name):
    cut = rng.random() < 0.2
    caps = CUT if cut else FULL
    for _ in range(1000):
        shape = draw_shape(rng, caps)
        kind = rng.choice(("greedy", "greedy", "sampled", "score", "score", "kv", "kv", "ring"))
        jobs = rng.randint(2, 3) if kind == "ring" else 1
        kv = kind == "kv" or (kind == "ring" and rng.random() < 0.5)
        if kind in ("greedy", "sampled", "score"):
            modes = [kind]
        elif kind == "kv":
            modes = [rng.choice(("greedy", "greedy", "sampled"))]
        else:
            modes = [rng.choice(("greedy", "sampled", "score")) for _ in range(jobs)]
        contexts = [shape["C"]]
        if kind == "ring" and rng.random() < 0.6:
            contexts = [draw_multiple(rng, 2, 2, shape["P_ROPE"], 0.0) for _ in range(jobs)]

        # every job of a ring shares the prompt length and N
        P, N = draw_prompt(rng, modes[0], min(contexts))
        if "score" in modes and P < 2:
            P = 2
        if N == 0 and any(mode != "score" for mode in modes):
            N = rng.randint(1, 6)
        cycles = 0
        for index in range(jobs):
            mode = modes[index % len(modes)]
            cycles += job_cycles(shape, mode, P, 0 if mode == "score" else N,
                                 contexts[index % len(contexts)], kv)
        if cycles <= BUDGET:
            break
    else:
        sys.exit("no draw fits the cycle budget")

    if not descriptor_ok(shape, caps, modes, P, N, contexts):
        sys.exit(f"{name}: the draw breaks a descriptor check")

    fields = ",".join(str(shape[key]) for key in ("L", "H", "F", "V", "C", "P_ROPE"))
    case = [f"--shape {fields}", f"--seed {rng.randint(1, 999999)}", f"--mode {','.join(modes)}",
            f"--prompt-length {P}"]
    if "score" not in modes or len(modes) > 1:
        case.append(f"--gen {N}")
    if cut:
        case.append("--build cut")
    if kv:
        case.append("--kv")
    if kind == "score" and rng.random() < 0.2:
        case.append("--kv")
    if contexts != [shape["C"]]:
        case.append(f"--context {','.join(map(str, contexts))}")
    if jobs > 1:
        case.append(f"--jobs {jobs}")
        doorbell = rng.choice(("once", "each", "wrap"))
        case.append(f"--doorbell {doorbell}")
        if doorbell == "wrap":
            case.append(f"--ring-size {jobs}")
        elif rng.random() < 0.3:
            case.append(f"--ring-size {jobs + rng.randint(1, 5)}")
    if "sampled" in modes:
        for _ in range(jobs):
            case.append(f"--words {rng.choice(('xorshift', 'xorshift', 'zero', 'ones', 'boundary'))}")
    if rng.random() < 0.15:
        case.append("--profile stress")
    if rng.random() < 0.15:
        case.append("--container-junk")
    if rng.random() < 0.15:
        case.append(f"--unused-bits {rng.getrandbits(32):#010x}")
    if rng.random() < 0.3:
        case.append(f"--skew {16 * rng.randint(0, 255):#x}")
    if rng.random() < 0.15:
        case.append(f"--data-base {rng.choice((0x100000, 0x40000000, 0x80000000, 0xC0000000)):#x}")
        if rng.random() < 0.5:
            case.append(f"--ring-base {0x3000 + 64 * rng.randint(0, 60):#x}")

    plusargs = draw_bus(rng)
    if rng.random() < 0.08:
        plusargs.append(f"+reset_at={rng.randint(300, 4000)}")
    plusargs.append("+counter_check")
    config = "cut" if cut else "full"
    return f"{name} | {config} | {' '.join(case)} | {' '.join(plusargs)} | pass"


def switch_cycles(shape, mode, P, N, C, kv, layer_switch, tables):
    """Rough cycles of the turns of one job, each taken as a switch of its own."""
    H, L = shape["H"], shape["L"]
    total = 0
    for rows, _, _ in window_steps(mode, P, N, C, kv):
        turns = L + 1 if layer_switch else 1
        saved = rows if layer_switch else 0
        total += turns * (2 * 5 * H * saved + tables + 600)
    return 3 * total


def table_beats(shape):
    return (28 * shape["L"] + 128 * shape["P_ROPE"] + 8200) // 16


def draw_ring_jobs(rng, shape):
    """Modes, prompt length, N and KV_EN of the jobs of one ring."""
    jobs = 2 if rng.random() < 0.25 else 1
    modes = [rng.choice(("greedy", "greedy", "sampled", "score", "score")) for _ in range(jobs)]
    P, N = draw_prompt(rng, modes[0], shape["C"])
    if "score" in modes and P < 2:
        P = 2
    if N == 0:
        N = rng.randint(1, 6)
    kv = any(mode != "score" for mode in modes) and rng.random() < 0.4
    return modes, P, N, kv


def ring1_doorbell(rng, modes0, cycles0):
    """When ring 1's doorbell is written, against ring 0's first job."""
    pick = rng.random()
    if pick < 0.25:
        return "--ring1-doorbell 0"
    if pick < 0.4:
        return f"--ring1-doorbell {-rng.randint(1, 2000)}"
    if pick < 0.7:
        return f"--ring1-doorbell {rng.randint(1, max(2, cycles0 // 3))}"
    events = ["tables", "tokens", "logits",
              f"weight:{rng.randint(1, 4)}:{rng.randint(0, 200)}"]
    if modes0[0] != "score":
        events.append("token-write")
    return f"--ring1-doorbell-on {rng.choice(events)}"


def draw_two_rings(rng, name):
    """Jobs on both rings, each ring with its own modes, prompt and LAYER_SWITCH."""
    cut = rng.random() < 0.2
    caps = CUT if cut else FULL
    for _ in range(1000):
        shape0 = draw_shape(rng, caps)
        own = rng.random() < 0.4
        shape1 = draw_shape(rng, caps) if own else shape0
        switch = [rng.randint(0, 1), rng.randint(0, 1)]
        rings = [draw_ring_jobs(rng, shape0), draw_ring_jobs(rng, shape1)]
        tables = table_beats(shape1) + table_beats(shape0) if own else 0
        cycles = [0, 0]
        for ring, (shape, (modes, P, N, kv)) in enumerate(zip((shape0, shape1), rings)):
            for mode in modes:
                count = 0 if mode == "score" else N
                cycles[ring] += job_cycles(shape, mode, P, count, shape["C"], kv)
                cycles[ring] += switch_cycles(shape, mode, P, count, shape["C"], kv,
                                              switch[ring], tables)
        if sum(cycles) <= BUDGET:
            break
    else:
        sys.exit("no two-ring draw fits the cycle budget")

    for shape, (modes, P, N, _) in zip((shape0, shape1), rings):
        if not descriptor_ok(shape, caps, modes, P, N, [shape["C"]]):
            sys.exit(f"{name}: the draw breaks a descriptor check")

    (modes0, P0, N0, kv0), (modes1, P1, N1, kv1) = rings
    fields = ",".join(str(shape0[key]) for key in ("L", "H", "F", "V", "C", "P_ROPE"))
    case = [f"--shape {fields}", f"--seed {rng.randint(1, 999999)}",
            f"--mode {','.join(modes0)}", f"--prompt-length {P0}"]
    if modes0 != ["score"] * len(modes0):
        case.append(f"--gen {N0}")
    if len(modes0) > 1:
        case.append(f"--jobs {len(modes0)}")
    if kv0:
        case.append("--kv")
    case += [f"--ring1-jobs {len(modes1)}", f"--ring1-mode {','.join(modes1)}",
             f"--ring1-prompt-length {P1}", f"--ring1-seed {rng.randint(1, 999999)}"]
    if modes1 != ["score"] * len(modes1):
        case.append(f"--ring1-gen {N1}")
    if kv1:
        case.append("--ring1-kv")
    if own:
        fields = ",".join(str(shape1[key]) for key in ("L", "H", "F", "V", "C", "P_ROPE"))
        case.append(f"--ring1-shape {fields}")
    if cut:
        case.append("--build cut")
    case.append(f"--layer-switch {switch[0]},{switch[1]}")
    case.append(ring1_doorbell(rng, modes0, cycles[0]))
    if not switch[0] and rng.random() < 0.3:
        case.append(f"--reserved0 {rng.choice(('junk', 'unmapped'))}")
    sources = ("xorshift", "xorshift", "zero", "ones", "boundary")
    for option, modes in (("--words", modes0), ("--ring1-words", modes1)):
        if "sampled" in modes:
            case += [f"{option} {rng.choice(sources)}" for _ in modes]
    if len(modes1) > 1 and rng.random() < 0.3:
        case.append(f"--ring1-size {len(modes1) + rng.randint(1, 5)}")
    if rng.random() < 0.15:
        case.append("--profile stress")
    if rng.random() < 0.15:
        case.append("--container-junk")
    if rng.random() < 0.15:
        case.append(f"--unused-bits {rng.getrandbits(32):#010x}")
    if rng.random() < 0.3:
        case.append(f"--skew {16 * rng.randint(0, 255):#x}")
    if rng.random() < 0.15:
        case.append(f"--data-base {rng.choice((0x100000, 0x40000000, 0x80000000, 0xC0000000)):#x}")

    # The cycle model of +counter_check follows ring 0 alone, so these draws
    # check CNT_BUSY and CNT_BITLINEAR with +busy_check.
    plusargs = draw_bus(rng)
    if rng.random() < 0.08:
        plusargs.append(f"+reset_at={rng.randint(300, 4000)}")
    plusargs.append("+busy_check")
    config = "cut" if cut else "full"
    return f"{name} | {config} | {' '.join(case)} | {' '.join(plusargs)} | pass"


def draw_batched(rng, name):
    """Batched jobs, on ring 0 or on ring 1 beside a single-sequence job of ring 0.

    C is cut to half the build's capacity, and each sequence draws its own P
    and N, sliding or not.
    """
    cut = rng.random() < 0.2
    caps = CUT if cut else FULL
    half = dict(caps, C=caps["C"] // 2)
    for _ in range(1000):
        shape = draw_shape(rng, half)
        mode = rng.choice(("batch-greedy", "batch-greedy", "batch-sampled"))
        jobs = 2 if rng.random() < 0.25 else 1
        kv = rng.random() < 0.5
        P0, N0 = draw_prompt(rng, "greedy", shape["C"])
        P1, N1 = draw_prompt(rng, "greedy", shape["C"])
        single = mode.replace("batch-", "")
        cycles = jobs * (job_cycles(shape, single, P0, N0, shape["C"], kv)
                         + job_cycles(shape, single, P1, N1, shape["C"], kv))
        if cycles <= BUDGET:
            break
    else:
        sys.exit("no batched draw fits the cycle budget")

    if not descriptor_ok(shape, half, [single], P0, N0, [shape["C"]]) or \
            not descriptor_ok(shape, half, [single], P1, N1, [shape["C"]]):
        sys.exit(f"{name}: the draw breaks a descriptor check")

    fields = ",".join(str(shape[key]) for key in ("L", "H", "F", "V", "C", "P_ROPE"))
    case = [f"--shape {fields}", f"--seed {rng.randint(1, 999999)}"]
    sequence = [f"--seq1-gen {N1}"]
    if rng.random() < 0.1 and P1 == P0:
        sequence.append("--seq1-same-prompt")
    else:
        sequence += [f"--seq1-prompt-length {P1}", f"--seq1-seed {rng.randint(1, 999999)}"]
    sources = ("xorshift", "xorshift", "zero", "ones", "boundary")
    if rng.random() < 0.2:
        # ring 1 runs the batched jobs beside one greedy job of ring 0
        case += [f"--prompt-length {P0}", f"--gen {N0}", f"--ring1-jobs {jobs}",
                 f"--ring1-mode {mode}", f"--ring1-prompt-length {P0}", f"--ring1-gen {N0}",
                 f"--layer-switch {rng.randint(0, 1)},{rng.randint(0, 1)}"]
        if kv:
            case.append("--ring1-kv")
        if mode == "batch-sampled":
            case += [f"--ring1-words {rng.choice(sources)}" for _ in range(jobs)]
    else:
        case += [f"--mode {mode}", f"--prompt-length {P0}", f"--gen {N0}"]
        if jobs > 1:
            case.append(f"--jobs {jobs}")
        if kv:
            case.append("--kv")
        if mode == "batch-sampled":
            case += [f"--words {rng.choice(sources)}" for _ in range(jobs)]
    case += sequence
    if mode == "batch-sampled":
        case.append(f"--seq1-words {rng.choice(sources)}")
    if cut:
        case.append("--build cut")
    if rng.random() < 0.15:
        case.append("--profile stress")
    if rng.random() < 0.15:
        case.append("--container-junk")
    if rng.random() < 0.3:
        case.append(f"--skew {16 * rng.randint(0, 255):#x}")
    if rng.random() < 0.15:
        case.append(f"--data-base {rng.choice((0x100000, 0x40000000, 0x80000000, 0xC0000000)):#x}")

    # The cycle model of +counter_check follows single-sequence jobs, so these
    # draws check CNT_BUSY and CNT_BITLINEAR with +busy_check.
    plusargs = draw_bus(rng)
    if rng.random() < 0.08:
        plusargs.append(f"+reset_at={rng.randint(300, 4000)}")
    plusargs.append("+busy_check")
    config = "cut" if cut else "full"
    return f"{name} | {config} | {' '.join(case)} | {' '.join(plusargs)} | pass"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--out", help="test list to write, standard output by default")
    parser.add_argument("--rings-share", type=float, default=RINGS_SHARE,
                        help=f"share of tests with jobs on both rings, {RINGS_SHARE} by default")
    args = parser.parse_args()

    # The two-ring and batched draws come from generators of their own, so
    # that every other test keeps the arguments it had under the same seed.
    rng = random.Random(args.seed)
    rings_rng = random.Random(f"two rings {args.seed}")
    batch_rng = random.Random(f"batched {args.seed}")
    lines = [f"# make soak, seed {args.seed}, {args.count} tests"]
    for index in range(args.count):
        name = f"soak_s{args.seed}_{index:03d}"
        line = draw_test(rng, name)
        batched = batch_rng.random() < BATCH_SHARE
        if rings_rng.random() < args.rings_share:
            line = draw_two_rings(rings_rng, name)
        elif batched:
            line = draw_batched(batch_rng, name)
        lines.append(line)
    text = "\n".join(lines) + "\n"
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
