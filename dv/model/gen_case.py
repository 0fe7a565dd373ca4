#!/usr/bin/env python3
# Write one testbench case directory from the reference model

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from sn_model.case import (ABORT_BOUND, DATA_BASE, RING_BASE, CaseSpec, JobSpec,  # noqa: E402
                           build_case)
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
        if mode not in ("greedy", "sampled", "score"):
            raise argparse.ArgumentTypeError(f"unknown mode {mode}")
    return modes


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


def parse_pairs(items, key_type=str):
    pairs = {}
    for item in items or []:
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
                        help="greedy, sampled or score, or a comma separated list giving job i "
                             "the i-th")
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
    parser.add_argument("--bad-token", action="append", help="index=value, repeatable")
    parser.add_argument("--override", action="append", help="descriptor field=value, repeatable")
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
    parser.add_argument("--axi-error-on", choices=("weight", "write", "token", "status"),
                        default="weight",
                        help="first trit page of the image, a logits row write, a token write "
                             "or the status write of a job that otherwise ends OK")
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
    return parser


def main():
    args = make_parser().parse_args()

    sources = [text if text in ("xorshift", "zero", "ones", "boundary") else parse_ints(text)
               for text in args.words or ["xorshift"]]

    contexts = args.context or [None]
    jobs = [JobSpec(mode=args.mode[index % len(args.mode)], prompt=args.prompt,
                    prompt_length=args.prompt_length, N=args.gen,
                    C=contexts[index % len(contexts)], kv_en=args.kv,
                    words=sources[index % len(sources)], prompt_index=index,
                    bad_tokens=parse_pairs(args.bad_token, int), overrides=parse_pairs(args.override))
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
        chain=args.chain)

    out = args.out or os.path.join("build", "cases", args.name)
    start = time.time()
    placed = build_case(case, out)
    for job in placed:
        status = job.result.status
        print(f"slot {job.slot} {job.spec.mode}: code {status.code} generated {status.generated} "
              f"scored {status.scored} detail {status.detail:#x}")
    print(f"{out} written in {time.time() - start:.1f} s")


if __name__ == "__main__":
    main()
