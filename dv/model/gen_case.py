#!/usr/bin/env python3
# Write one testbench case directory from the reference model

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from sn_model.batch import SequenceSpec  # noqa: E402
from sn_model.case import (ABORT_BOUND, DATA_BASE, RING1_BASE, RING_BASE, CaseSpec,  # noqa: E402
                           JobSpec, build_case)
from sn_model.image import (MATRIX_INDEX, MAXIMUM, REFERENCE, FixedRow, ImageOptions,  # noqa: E402
                            Shape)
from sn_model.jobs import CUT_BUILD, FULL_BUILD  # noqa: E402


def parse_shape(text):
    if text == "ref":
        return REFERENCE
    if text == "max":
        return MAXIMUM
    values = [int(v) for v in text.split(",")]
    if len(values) != 6:
        raise argparse.ArgumentTypeError("shape is ref, max or L,H,F,V,C,P_ROPE")
    return Shape(*values)


def parse_ints(text):
    return [int(v, 0) for v in text.split(",") if v]


def parse_modes(text):
    modes = text.split(",")
    for mode in modes:
        if mode not in ("greedy", "sampled", "score", "batch-greedy", "batch-sampled"):
            raise argparse.ArgumentTypeError(f"unknown mode {mode}")
    return modes


def parse_models(text):
    models = text.split(",")
    for model in models:
        if model not in ("shared", "own"):
            raise argparse.ArgumentTypeError(f"unknown model {model}")
    return models


def parse_bad_trit(text):
    layer, matrix, row, column = text.split(",")
    matrix = MATRIX_INDEX[matrix] if matrix in MATRIX_INDEX else int(matrix)
    return (int(layer), matrix, int(row), int(column))


def parse_row(text):
    values = [v for v in text.split(",") if v]
    fill = 0
    if values and values[-1].endswith("*"):
        fill = int(values.pop()[:-1], 0)
    return FixedRow(tuple(int(v, 0) for v in values), fill)


def parse_embed_row(text):
    token, scale, codes = text.split(":")
    return (int(token, 0), int(scale, 0), parse_row(codes))


def parse_norm_row(text):
    index, weights = text.split(":")
    return (None if index == "all" else int(index), parse_row(weights))


def parse_matrix_fill(text):
    place, trit = text.split("=")
    layer, matrix = place.split(",")
    matrix = MATRIX_INDEX[matrix] if matrix in MATRIX_INDEX else int(matrix)
    return (int(layer), matrix, int(trit))


def parse_pairs(items, key_type=str, job=None):
    """KEY=VALUE items. An item written JOB:KEY=VALUE applies to that job alone."""
    pairs = {}
    for item in items or []:
        if ":" in item:
            index, item = item.split(":", 1)
            if job is None or int(index) != job:
                continue
        key, value = item.split("=")
        pairs[key_type(key)] = int(value, 0)
    return pairs


def make_parser():
    parser = argparse.ArgumentParser(
        description="Write one testbench case directory.",
        epilog="CODES and WEIGHTS are comma separated. A last value written V* fills the rest "
               "of the row, which is zero otherwise.")
    parser.add_argument("name")
    parser.add_argument("--out", help="case directory, build/cases/NAME by default")
    parser.add_argument("--shape", type=parse_shape, default=REFERENCE)
    parser.add_argument("--mode", type=parse_modes, default=["greedy"],
                        help="greedy, sampled, score, batch-greedy or batch-sampled, or a comma "
                             "separated list giving job i the i-th")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--profile", choices=("normal", "stress"), default="normal")
    parser.add_argument("--prompt", type=parse_ints, help="token IDs, comma separated")
    parser.add_argument("--prompt-length", type=int, default=8)
    parser.add_argument("--gen", type=int, default=4, help="N, tokens to generate")
    parser.add_argument("--context", type=parse_ints, help="C of the descriptor, or a comma "
                        "separated list giving job i the i-th")
    parser.add_argument("--kv", action="store_true", help="set KV_EN")
    parser.add_argument("--words", action="append",
                        help="xorshift (default), zero, ones, boundary or a comma separated "
                             "list, repeatable to give job i the i-th source")
    parser.add_argument("--jobs", type=int, default=1, help="descriptors with prompt index 0..jobs-1")
    parser.add_argument("--ring-size", type=int)
    parser.add_argument("--doorbell", choices=("once", "each", "wrap"), default="once")
    parser.add_argument("--skew", type=lambda v: int(v, 0), default=0x70)
    parser.add_argument("--build", choices=("full", "cut"), default="full")
    parser.add_argument("--bad-trit", type=parse_bad_trit, help="layer,matrix,row,column")
    parser.add_argument("--bad-token", action="append",
                        help="index=value, repeatable, or JOB:index=value for one job")
    parser.add_argument("--override", action="append",
                        help="descriptor field=value, repeatable, or JOB:field=value for one job")
    parser.add_argument("--unused-bits", type=lambda v: int(v, 0), default=0)
    parser.add_argument("--container-junk", action="store_true")
    parser.add_argument("--embed-row", type=parse_embed_row, action="append", default=[],
                        help="TOKEN:SCALE:CODES, E8 codes of one token, repeatable")
    parser.add_argument("--norm-row", type=parse_norm_row, action="append", default=[],
                        help="NORM:WEIGHTS with NORM 0..2L or all, repeatable")
    parser.add_argument("--matrix-fill", type=parse_matrix_fill, action="append", default=[],
                        help="LAYER,MATRIX=TRIT, one trit in every weight of a matrix, repeatable")
    parser.add_argument("--reg-checks", action="store_true")
    parser.add_argument("--trace", type=parse_ints, default=[], help="invocations to trace")
    parser.add_argument("--axi-error", choices=("slverr", "decerr"),
                        help="bus error that ends job 0")
    parser.add_argument("--axi-error-on",
                        choices=("weight", "write", "token", "status", "tables", "tokens",
                                 "kv-write", "kv-read", "save", "restore", "rand", "embed",
                                 "norm", "e8", "block"),
                        default="weight",
                        help="first trit page of the image, a logits row write, a token write "
                             "or the status write of a job that otherwise ends OK. With two rings "
                             "or layer switching also the first EXP page (tables), the first "
                             "line of the prompt (tokens), of the K/V buffer (kv-write, kv-read) "
                             "or of the save area (save, restore). On a batched job 0 also "
                             "tables, tokens, kv-write, kv-read, the random words (rand), the E8 "
                             "row of a window token of one sequence (embed), a page of the "
                             "norm weights (norm) or of E8 read by the head alone (e8), and "
                             "the sequence block (block)")
    parser.add_argument("--axi-error-at", type=int, default=1,
                        help="logits row (scoring), or generation step, of a write error")
    parser.add_argument("--abort-after", type=int, help="cycles from the doorbell to ABORT of job 0")
    parser.add_argument("--abort-on", metavar="EVENT[:COUNT][:DELAY]",
                        help="ABORT job 0 DELAY cycles after its COUNT-th burst of an event: "
                             "weight, weight.LAYER.MATRIX, kv-spill, kv-fill, logits, or "
                             "attention.LAYER (reads of q, then DELAY cycles of a quiet bus)")
    parser.add_argument("--abort-meets-end", action="store_true",
                        help="the ABORT may meet the end of job 0, which then holds OK or "
                             "ABORTED and is checked as either")
    parser.add_argument("--abort-wait", type=int, default=ABORT_BOUND,
                        help="cycles allowed from ABORT to the interrupt")
    parser.add_argument("--image-at-edge", action="store_true",
                        help="end the image on a page boundary with DECERR above it")
    parser.add_argument("--ring-base", type=lambda v: int(v, 0), default=RING_BASE)
    parser.add_argument("--skip-slots", type=int, default=0,
                        help="zero descriptors ahead of the jobs, run by a doorbell of their own")
    parser.add_argument("--data-base", type=lambda v: int(v, 0), default=DATA_BASE,
                        help="4 KiB aligned address of the first buffer")
    parser.add_argument("--chain", action="store_true",
                        help="each job after the first reads the whole sequence of the one "
                             "before it and writes its logits over those of job 0")

    # second ring
    session = parser.add_argument_group(
        "two sessions", "Ring 1 gets jobs of its own with --ring1-jobs. Each ring's jobs have "
        "their own buffers, and each job is checked against the model running it alone.")
    session.add_argument("--ring1-jobs", type=int, default=0, help="descriptors on ring 1")
    session.add_argument("--ring1-mode", type=parse_modes, default=["greedy"],
                         help="modes of the ring 1 jobs, as --mode")
    session.add_argument("--ring1-prompt", type=parse_ints, help="token IDs of ring 1 prompts")
    session.add_argument("--ring1-prompt-length", type=int, default=8)
    session.add_argument("--ring1-gen", type=int, default=4, help="N of the ring 1 jobs")
    session.add_argument("--ring1-context", type=parse_ints, help="C of the ring 1 jobs, as --context")
    session.add_argument("--ring1-kv", action="store_true", help="set KV_EN on ring 1")
    session.add_argument("--ring1-words", action="append", help="random word sources, as --words")
    session.add_argument("--ring1-seed", type=int,
                         help="seed of the ring 1 prompts, and of its own model, --seed by default")
    session.add_argument("--ring1-bad-token", action="append", help="index=value, as --bad-token")
    session.add_argument("--ring1-override", action="append", help="field=value, as --override")
    session.add_argument("--ring1-model", type=parse_models,
                         help="shared (ring 0's image) or own (a model image of ring 1's own), "
                              "or a comma separated list giving ring 1 job i the i-th. Own by "
                              "default with --ring1-shape or --ring1-bad-trit, shared otherwise")
    session.add_argument("--ring1-shape", type=parse_shape,
                         help="shape of ring 1's own model, which then differs from ring 0's")
    session.add_argument("--ring1-bad-trit", type=parse_bad_trit,
                         help="code 3 in ring 1's own model, layer,matrix,row,column")
    session.add_argument("--ring1-base", type=lambda v: int(v, 0), default=RING1_BASE)
    session.add_argument("--ring1-size", type=int)
    session.add_argument("--layer-switch", type=parse_ints, default=[0, 1],
                         help="LAYER_SWITCH of ring 0 and ring 1, 0,1 by default")
    session.add_argument("--reserved0", choices=("spare", "junk", "unmapped"), default="spare",
                         help="bytes 40-47 of ring 0 jobs without layer switching: the "
                              "--unused-bits pattern, random junk, or a SAVE pointing at "
                              "unmapped memory that answers DECERR")
    session.add_argument("--ring1-doorbell", type=int, default=0,
                         help="cycles from ring 0's doorbell to ring 1's, 0 for the next APB "
                              "access and negative for ring 1 first")
    session.add_argument("--ring1-doorbell-on", metavar="[rN.]EVENT[:COUNT][:DELAY]",
                         help="write ring 1's doorbell after a bus event of the first job of "
                              "ring 0, or of ring N with rN. The events are those of --abort-on "
                              "and save, restore, tables (the COUNT-th table load), tokens and "
                              "token-write, or idle for the doorbell once ring 0 reads BUSY and "
                              "PENDING at 0, which times the same jobs one after the other")
    session.add_argument("--axi-error-ring", type=int, choices=(0, 1), default=0,
                         help="ring whose first job takes --axi-error")
    session.add_argument("--axi-error-skip", type=int, default=0,
                         help="bursts on the error line that pass before the error, so that a "
                              "table reload or a later restore takes it")
    session.add_argument("--abort-ring", choices=("0", "1", "both"), default="0",
                         help="ring whose first job --abort-after or --abort-on aborts, both in "
                              "one write pair. --abort-after then counts from the last doorbell, "
                              "and --abort-on takes the events of --ring1-doorbell-on")
    session.add_argument("--layer-switch-write", metavar="[rN.]EVENT[:COUNT][:DELAY]",
                         help="after a bus event, as --ring1-doorbell-on, write each ring's "
                              "CTRL with LAYER_SWITCH inverted and ENABLE kept. Each ring holds "
                              "one job, taken before the event, which keeps the value it sampled")

    # batched jobs
    batch = parser.add_argument_group(
        "batched jobs", "A batch-greedy or batch-sampled job runs sequence 0 from the options "
        "above and sequence 1 from these, each checked against the model running it alone. "
        "Options written JOB:VALUE apply to that job alone.")
    batch.add_argument("--seq1-prompt", type=parse_ints, help="token IDs of sequence 1")
    batch.add_argument("--seq1-prompt-length", type=int, default=8)
    batch.add_argument("--seq1-gen", type=int, default=4, help="N of sequence 1")
    batch.add_argument("--seq1-seed", type=int, help="seed of the sequence 1 prompts")
    batch.add_argument("--seq1-words", default="xorshift",
                       help="random word source of sequence 1, as --words")
    batch.add_argument("--seq1-same-prompt", action="store_true",
                       help="sequence 1 takes the prompt of sequence 0")
    batch.add_argument("--seq1-bad-token", action="append", help="index=value, as --bad-token")
    batch.add_argument("--seq1-override", action="append",
                       help="block field (P, N, tokens, logits, kv, rand) = value, as --override")
    batch.add_argument("--seq1-offset", type=lambda v: int(v, 0), default=0,
                       help="bytes added to SEQ1 in the descriptor, to misalign it")
    batch.add_argument("--seq1-block", action="store_true",
                       help="place a sequence block and point byte 44 at it in unbatched jobs too")
    batch.add_argument("--axi-error-seq", type=int, choices=(0, 1), default=0,
                       help="sequence of batched job 0 whose traffic takes --axi-error")
    add_sharing_options(session)
    return parser


def sequence_specs(args, modes, count, first_index):
    """Sequence 1 of each batched job, or the block beside every job with --seq1-block."""
    words = args.seq1_words
    source = words if words in ("xorshift", "zero", "ones", "boundary") else parse_ints(words)
    specs = []
    for index in range(count):
        batched = modes[index % len(modes)].startswith("batch-")
        if not batched and not args.seq1_block:
            specs.append(None)
            continue
        specs.append(SequenceSpec(
            prompt=args.seq1_prompt, prompt_length=args.seq1_prompt_length, N=args.seq1_gen,
            words=source, prompt_index=first_index + index, seed=args.seq1_seed,
            same_prompt=args.seq1_same_prompt,
            bad_tokens=parse_pairs(args.seq1_bad_token, int, index),
            overrides=parse_pairs(args.seq1_override, job=index), offset=args.seq1_offset))
    return specs



def add_sharing_options(group):
    group.add_argument("--overlap", type=parse_overlap, default=(),
                       help="buffers of ring 1's first job laid over those of ring 0's first job: "
                            "tokens, logits, kv or save, comma separated. The data there is left "
                            "free, and so are the results of jobs that read it back")
    group.add_argument("--reader-ring", type=int, choices=(0, 1),
                       help="the first job of this ring takes as its prompt the whole sequence "
                            "of the other ring's first job, in that job's token buffer")
    group.add_argument("--reader-after", action="store_true",
                       help="ring the reader's doorbell once the writer's head has moved on, so "
                            "its results are checked. Otherwise only its completion is")


def parse_overlap(text):
    kinds = tuple(kind for kind in text.split(",") if kind)
    for kind in kinds:
        if kind not in ("tokens", "logits", "kv", "save"):
            raise argparse.ArgumentTypeError(f"unknown overlap {kind}")
    return kinds


def main():
    args = make_parser().parse_args()

    sources = [text if text in ("xorshift", "zero", "ones", "boundary") else parse_ints(text)
               for text in args.words or ["xorshift"]]

    contexts = args.context or [None]
    contexts1 = args.ring1_context or [None]
    sources1 = [text if text in ("xorshift", "zero", "ones", "boundary") else parse_ints(text)
                for text in args.ring1_words or ["xorshift"]]
    sequences1 = sequence_specs(args, args.ring1_mode, args.ring1_jobs, 150)
    ring1_jobs = [JobSpec(mode=args.ring1_mode[index % len(args.ring1_mode)],
                          prompt=args.ring1_prompt, prompt_length=args.ring1_prompt_length,
                          N=args.ring1_gen, C=contexts1[index % len(contexts1)],
                          kv_en=args.ring1_kv, words=sources1[index % len(sources1)],
                          prompt_index=100 + index,
                          bad_tokens=parse_pairs(args.ring1_bad_token, int, index),
                          overrides=parse_pairs(args.ring1_override, job=index),
                          sequence1=sequences1[index])
                  for index in range(args.ring1_jobs)]
    ring1_seed = args.seed if args.ring1_seed is None else args.ring1_seed
    models1 = args.ring1_model
    if models1 is None:
        own = args.ring1_shape is not None or args.ring1_bad_trit is not None
        models1 = ["own" if own else "shared"]
    ring1_image = ImageOptions(seed=ring1_seed + 1000, profile=args.profile,
                               bad_trit=args.ring1_bad_trit, container_junk=args.container_junk)
    if len(args.layer_switch) != 2 or any(bit not in (0, 1) for bit in args.layer_switch):
        sys.exit("--layer-switch takes two bits, ring 0 and ring 1")
    sequences0 = sequence_specs(args, args.mode, args.jobs, 50)
    jobs = [JobSpec(mode=args.mode[index % len(args.mode)], prompt=args.prompt,
                    prompt_length=args.prompt_length, N=args.gen,
                    C=contexts[index % len(contexts)], kv_en=args.kv,
                    words=sources[index % len(sources)], prompt_index=index,
                    bad_tokens=parse_pairs(args.bad_token, int, index),
                    overrides=parse_pairs(args.override, job=index),
                    sequence1=sequences0[index])
            for index in range(args.jobs)]
    case = CaseSpec(
        name=args.name, shape=args.shape, jobs=jobs,
        image=ImageOptions(seed=args.seed, profile=args.profile, bad_trit=args.bad_trit,
                           container_junk=args.container_junk,
                           embed_rows=tuple(args.embed_row), norm_rows=tuple(args.norm_row),
                           matrix_fills=tuple(args.matrix_fill)),
        capacity=FULL_BUILD if args.build == "full" else CUT_BUILD,
        ring_size=args.ring_size, doorbell=args.doorbell, skew=args.skew,
        unused_bits=args.unused_bits, reg_checks=args.reg_checks,
        trace_steps=tuple(args.trace), axi_error=args.axi_error,
        axi_error_on=args.axi_error_on, axi_error_at=args.axi_error_at,
        abort_after=args.abort_after, abort_on=args.abort_on,
        abort_wait=args.abort_wait, abort_meets_end=args.abort_meets_end,
        image_at_edge=args.image_at_edge,
        ring_base=args.ring_base, data_base=args.data_base, skip_slots=args.skip_slots,
        chain=args.chain, ring1_jobs=ring1_jobs, ring1_image=ring1_image,
        ring1_models=tuple(models1),
        ring1_shape=args.ring1_shape, ring1_seed=ring1_seed, ring1_base=args.ring1_base,
        ring1_size=args.ring1_size, layer_switch=tuple(bool(bit) for bit in args.layer_switch),
        reserved0=args.reserved0, ring1_doorbell=args.ring1_doorbell,
        ring1_doorbell_on=args.ring1_doorbell_on, fault_ring=args.axi_error_ring,
        axi_error_skip=args.axi_error_skip, abort_ring=args.abort_ring,
        layer_switch_write=args.layer_switch_write, axi_error_seq=args.axi_error_seq,
        overlap=args.overlap, reader_ring=args.reader_ring, reader_after=args.reader_after)

    out = args.out or os.path.join("build", "cases", args.name)
    start = time.time()
    placed = build_case(case, out)
    for job in placed:
        status = job.result.status
        generated = status.generated if status.generated1 is None else \
            f"{status.generated},{status.generated1}"
        print(f"ring {job.ring} slot {job.slot} {job.spec.mode}: code {status.code} "
              f"source {status.source} generated {generated} scored {status.scored} "
              f"detail {status.detail:#x}")
    print(f"{out} written in {time.time() - start:.1f} s")


if __name__ == "__main__":
    main()
