# Test case directories for the SystemVerilog testbench

import math
import os
from dataclasses import dataclass, field, replace

import numpy as np

from .contract import HEAD_DIM
from .image import MATRIX_INDEX, ImageOptions, build_image, layout
from .jobs import (ABORTED, AXI_DECERR, AXI_SLVERR, BAD_DESCRIPTOR, BAD_TOKEN, BAD_TRIT,
                   BATCH_MODES, BATCH_SAMPLED, FULL_BUILD, MODE_NAMES, OK, SAMPLED, SCORING,
                   SLOT_BYTES, STATUS_OFFSET,
                   Descriptor, JobResult, Status, Step, boundary_word, descriptor_faults,
                   kv_spills, run_job, scoring_windows, xorshift_words)
from .model import Trace, forward, load_model

LINE = 16
PAGE = 4096
WORD_MASK = 0xFFFFFFFF

# initial fill of buffers the engine writes or must leave alone
STATUS_FILL = 0xEE
LOGIT_FILL = 0x5A
TOKEN_FILL = 0xA5
KV_FILL = 0xC3
GUARD_FILL = 0x3C
SAVE_FILL = 0x69

RING_BASE = 0x1000
RING1_BASE = 0x8000
DATA_BASE = 0x10000

# registers
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_RING_BASE = 0x010
REG_RING_SIZE = 0x014
REG_RING_TAIL = 0x018
REG_RING_HEAD = 0x01C
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_ERR_CODE = 0x028
REG_ERR_DETAIL = 0x02C
REG_ERR_SLOT = 0x030
ID_VALUE = 0x534E5055
VERSION_VALUE = 0x00010002
ERR_VALID = 1 << 31
ERR_RING = 1 << 8
ERR_RING1 = 1 << 9
IRQ_DONE = 1
IRQ_ERROR = 2
CTRL_ENABLE = 1
CTRL_ABORT = 2
CTRL_LAYER_SWITCH = 8

# ring 1 has the ring registers of ring 0 this far up
RING1_OFFSET = 0x80

# a save area row holds 5 H beats
SAVE_ROW_BYTES_PER_HEAD = 80

# the interface bound for an abort when memory answers within 150 cycles
ABORT_BOUND = 2000
AXI_CODES = {"slverr": AXI_SLVERR, "decerr": AXI_DECERR}

# wait estimate: a memory round trip at the interface's 150 cycles and some
# jitter, the fill and drain of the array and its epilogue, the sum of
# squares, division and root of a norm row, the pipeline of a vector pass and
# the load of one table entry
MEMORY_WAIT = 200
MATMUL_FILL = 64
ROOT_CYCLES = 42
PASS_FILL = 16
TABLE_CYCLES = 4


def align(value, step):
    return -(-value // step) * step


@dataclass
class JobSpec:
    mode: str = "greedy"
    prompt: list = None             # token IDs, drawn at random when None
    prompt_length: int = 8
    N: int = 4
    C: int = None                   # the shape's C when None
    kv_en: bool = False
    words: object = "xorshift"      # xorshift, zero, ones, boundary or a list
    prompt_index: int = 0
    bad_tokens: dict = field(default_factory=dict)   # sequence index -> value
    overrides: dict = field(default_factory=dict)    # descriptor fields to force
    sequence1: object = None        # SequenceSpec of a batched job, or of a block beside it


@dataclass
class CaseSpec:
    name: str
    shape: object
    jobs: list
    image: ImageOptions = field(default_factory=ImageOptions)
    capacity: object = FULL_BUILD
    ring_size: int = None           # jobs + 1 when None
    doorbell: str = "once"          # once, each or wrap
    skew: int = 0x70                # buffer start past a 4 KiB boundary
    unused_bits: int = 0            # pattern for descriptor bits the engine ignores
    reg_checks: bool = False
    trace_steps: tuple = ()
    axi_error: str = None           # slverr or decerr on job 0
    axi_error_on: str = "weight"    # weight read, logits row, token or status write
    axi_error_at: int = 1           # logits row, or step of the token, for a write error
    abort_after: int = None         # cycles from the doorbell to ABORT of job 0
    abort_on: str = None            # bus event of job 0 that triggers its ABORT
    abort_wait: int = ABORT_BOUND
    abort_meets_end: bool = False   # job 0 may end OK or ABORTED
    image_at_edge: bool = False     # image ends on a page boundary, DECERR after it
    ring_base: int = RING_BASE
    data_base: int = DATA_BASE      # first buffer, the image unless it sits at an edge
    skip_slots: int = 0             # zero descriptors ahead of the jobs, run first
    chain: bool = False             # later jobs extend the sequence of job 0 in its buffers

    # second ring and layer switching
    ring1_jobs: list = field(default_factory=list)
    ring1_image: object = None      # ImageOptions of ring 1's own model
    ring1_shape: object = None      # shape of ring 1's own model, ring 0's shape when None
    ring1_models: tuple = ("shared",)   # shared or own, job i of ring 1 takes the i-th
    ring1_seed: int = None          # prompt seed of ring 1, the image seed when None
    ring1_base: int = RING1_BASE
    ring1_size: int = None          # jobs + 1 when None
    layer_switch: tuple = (False, True)
    reserved0: str = "spare"        # bytes 40-47 of ring 0 jobs without layer switching
    ring1_doorbell: int = 0         # cycles from ring 0's doorbell, negative for ring 1 first
    ring1_doorbell_on: str = None   # or a bus event of ring 0's first job
    fault_ring: int = 0             # ring whose first job takes axi_error
    axi_error_skip: int = 0         # bursts on the error line that pass before it fails
    abort_ring: str = "0"           # 0, 1 or both
    layer_switch_write: str = None  # bus event after which both LAYER_SWITCH bits flip
    axi_error_seq: int = 0          # sequence of batched job 0 whose traffic takes axi_error
    overlap: tuple = ()             # buffers of ring 1's first job laid over ring 0's first job
    reader_ring: int = None         # ring whose first job reads the other first job's sequence
    reader_after: bool = False      # its slot is taken once that job has completed

    @property
    def sessions(self):
        """True when the case needs the two-ring host program."""
        return bool(self.ring1_jobs) or bool(self.layer_switch[0]) or self.reserved0 != "spare"


class Memory:
    """Sparse memory made of 16-byte aligned regions."""

    def __init__(self):
        self.regions = {}

    def add(self, base, size, fill=0):
        if base % LINE or size % LINE:
            raise ValueError("regions are whole 16-byte lines")
        for other, data in self.regions.items():
            if base < other + len(data) and other < base + size:
                raise ValueError("regions overlap")
        self.regions[base] = bytearray([fill]) * size

    def _locate(self, address, length):
        for base, data in self.regions.items():
            if base <= address and address + length <= base + len(data):
                return data, address - base
        raise ValueError(f"access at {address:#x} outside every region")

    def write(self, address, payload):
        data, offset = self._locate(address, len(payload))
        data[offset:offset + len(payload)] = payload

    def read(self, address, length):
        data, offset = self._locate(address, length)
        return bytes(data[offset:offset + length])

    def copy(self):
        other = Memory()
        other.regions = {base: bytearray(data) for base, data in self.regions.items()}
        return other

    def top(self):
        return max(base + len(data) for base, data in self.regions.items())

    def write_hex(self, path):
        with open(path, "w") as handle:
            for base in sorted(self.regions):
                lines = np.frombuffer(self.regions[base], dtype=np.uint8).reshape(-1, LINE)
                for index in np.flatnonzero(lines.any(axis=1)):
                    handle.write(f"{base + LINE * int(index):08X} {lines[index].tobytes().hex().upper()}\n")


class Allocator:
    def __init__(self, memory, start, skew):
        self.memory = memory
        self.cursor = start
        self.skew = skew

    def take(self, size, fill=0):
        """Buffer of size bytes and a guard line after it. Returns its base."""
        base = align(self.cursor, PAGE) + self.skew
        body = align(max(size, 1), LINE)
        self.memory.add(base, body, fill)
        self.memory.add(base + body, LINE, GUARD_FILL)
        self.cursor = base + body + LINE
        return base


@dataclass
class PlacedJob:
    spec: JobSpec
    descriptor: Descriptor
    slot: int
    buffers: dict           # allocated base of tokens, logits, kv and rand
    sizes: dict             # bytes of each buffer the job may use
    result: object = None
    work: list = None       # invocations that bound the job's run time
    loose: list = field(default_factory=list)      # (address, bytes) left unchecked
    status_mask: tuple = (WORD_MASK,) * 4         # per status word
    clean: object = None    # result of the same job without an injected fault
    bounds: tuple = None    # (lowest, highest) GENERATED, then the same for SCORED
    ring_base: int = RING_BASE
    status_failed: bool = False     # the status write is answered with an error
    ring: int = 0
    layer_switch: bool = False
    image_base: int = 0
    model: object = None
    forbidden: tuple = (0, 0)       # save span a job without layer switching must not touch
    sequence: int = None            # 0 or 1 in a batched job
    sequence1: object = None        # PlacedJob of sequence 1, on sequence 0 of a batched job
    block: object = None            # SequenceBlock at SEQ1
    unread: list = field(default_factory=list)     # (address, bytes) of a block's unused buffers
    fetch_failed: bool = False      # the descriptor or block read is answered with an error


def _prompt(spec, shape, seed, index):
    if spec.prompt is not None:
        prompt = list(spec.prompt)
    else:
        rng = np.random.default_rng(seed * 1000 + index)
        prompt = [int(t) for t in rng.integers(0, shape.V, spec.prompt_length)]
    for position, value in spec.bad_tokens.items():
        prompt[position] = value
    return prompt


def _kv_record(shape):
    return align(2 * shape.D + 8 * shape.H, LINE)


def _place(case, memory, allocator, models, ring=0, seed=None):
    """Buffers and descriptors of one ring's jobs. models gives each job's (image base, model)."""
    placed = []
    specs = case.ring1_jobs if ring else case.jobs
    seed = case.image.seed if seed is None else seed
    switching = bool(case.layer_switch[ring])
    if case.chain and any(spec.mode == "score" or spec.kv_en for spec in case.jobs):
        raise ValueError("a chain holds generation jobs without the K/V cache")
    for index, spec in enumerate(specs):
        image_base, model = models[index]
        shape = model.shape
        mode = MODE_NAMES[spec.mode]
        C = spec.C or shape.C
        N = spec.N if mode != SCORING else 0
        if case.chain and index:
            # the sequence job 0 starts, grown by every job before this one
            first, previous = placed[0], placed[-1].descriptor
            P = previous.P + previous.N
            rows = N
            token_bytes = 2 * (P + N)
            logit_bytes = 4 * shape.V * rows
            tokens, logits = first.buffers["tokens"], first.buffers["logits"]
            room = token_bytes
            if token_bytes > first.sizes["room"] or logit_bytes > first.sizes["logits"]:
                raise ValueError("a chained job outgrows the buffers of job 0")
        else:
            prompt = _prompt(spec, shape, seed, index + 100 * ring)
            P = len(prompt)
            rows = N if mode != SCORING else max(P - 1, 0)
            token_bytes = 2 * (P + N)
            room = 2 * (P + sum(other.N for other in case.jobs)) if case.chain else token_bytes
            tokens = allocator.take(room + LINE, TOKEN_FILL)
            memory.write(tokens, b"".join(int(t).to_bytes(2, "little") for t in prompt))

            logit_bytes = 4 * shape.V * rows
            logits = allocator.take(logit_bytes, LOGIT_FILL)

        kv_bytes = shape.L * C * _kv_record(shape) if spec.kv_en else 0
        kv = allocator.take(kv_bytes, KV_FILL) if kv_bytes else allocator.take(0, GUARD_FILL)

        rand_bytes = 4 * N if mode in (SAMPLED, BATCH_SAMPLED) else 0
        rand = allocator.take(rand_bytes, 0) if rand_bytes else allocator.take(0, GUARD_FILL)

        # The save area is private to the engine, so only its guard line is checked.
        # Bits 3:0 of SAVE are ignored and get the spare pattern. A batched job
        # saves the rows of both sequences.
        saved_rows = 2 * C if mode in BATCH_MODES else C
        save_bytes = saved_rows * SAVE_ROW_BYTES_PER_HEAD * shape.H if switching else 0
        save = allocator.take(save_bytes, SAVE_FILL) if switching else 0

        descriptor = Descriptor(mode=mode, kv_en=int(spec.kv_en), L=shape.L, H=shape.H,
                                F=shape.F, V=shape.V, C=C, P_ROPE=shape.P_ROPE, P=P, N=N,
                                image=image_base, tokens=tokens, logits=logits, kv=kv,
                                rand=rand,
                                save=save | (case.unused_bits & 0xF) if switching else None)
        for name, value in spec.overrides.items():
            setattr(descriptor, name, value)
        placed.append(PlacedJob(
            spec=spec, descriptor=descriptor,
            slot=index if ring else case.skip_slots + index,
            buffers={"tokens": tokens, "logits": logits, "kv": kv, "rand": rand,
                     **({"save": save} if switching else {})},
            sizes={"prompt": P, "tokens": token_bytes, "logits": logit_bytes,
                   "kv": kv_bytes, "rand": rand_bytes, "save": save_bytes,
                   "room": room},
            ring=ring, layer_switch=switching, image_base=image_base, model=model))
        if spec.sequence1 is not None:
            from .batch import place_sequence
            place_sequence(case, memory, allocator, placed[-1], seed, index, ring)
    return placed


def _words(spec, count):
    if isinstance(spec.words, (list, tuple)):
        return [int(w) & 0xFFFFFFFF for w in spec.words] + [0] * max(0, count - len(spec.words))
    if spec.words == "xorshift":
        return xorshift_words(spec.prompt_index, count)
    if spec.words == "zero":
        return [0] * count
    if spec.words == "ones":
        return [0xFFFFFFFF] * count
    raise ValueError(f"unknown word source {spec.words}")


def _boundary_source(exp_table):
    return lambda step, logits: boundary_word(logits, exp_table, step)


def _store_words(memory, job, words):
    count = job.sizes["rand"] // 4
    if count:
        memory.write(job.buffers["rand"], b"".join(w.to_bytes(4, "little") for w in words[:count]))


def _run(job, memory, image, model, capacity, trace_steps, source=None):
    """Run one job. Its tokens come from source, the memory as earlier jobs left it."""
    source = memory if source is None else source
    d = Descriptor.unpack(job.descriptor.pack())
    sequence = []
    if not descriptor_faults(d, capacity):
        if 2 * d.P > job.sizes["tokens"] or d.tokens != job.buffers["tokens"]:
            raise ValueError("a valid descriptor must read only its own token buffer")
        if d.mode == SAMPLED and job.sizes["rand"] < 4 * d.N:
            raise ValueError("a sampled job needs its own random words")
        raw = source.read(d.tokens, 2 * d.P)
        sequence = [int(t) for t in np.frombuffer(raw, dtype="<u2")]

    words = None
    boundary = d.mode == SAMPLED and job.spec.words == "boundary"
    if boundary:
        words = _boundary_source(model.exp)
    elif d.mode == SAMPLED:
        words = _words(job.spec, d.N)
        _store_words(memory, job, words)

    result = run_job(d, image, sequence, words=words, capacity=capacity,
                     model=model, trace_steps=trace_steps)

    # boundary words exist only once the logits of their step are known
    if boundary:
        chosen = [step.word for step in result.steps]
        _store_words(memory, job, chosen + [0] * (d.N - len(chosen)))
    return result


def _apply(job, final):
    d = Descriptor.unpack(job.descriptor.pack())
    result = job.result
    for row, values in result.logits.items():
        final.write(d.logits + 4 * d.V * row, np.asarray(values, dtype="<i4").tobytes())
    for index, token in result.tokens.items():
        final.write(d.tokens + 2 * index, int(token).to_bytes(2, "little"))

    # the memory model drops a write answered with an error, so the fill stays
    if not job.status_failed:
        final.write(job.ring_base + SLOT_BYTES * job.slot + STATUS_OFFSET, result.status.pack())


def _write_results(out_dir, placed, clean, capacity):
    """results.txt and clean.hex, for the testbench's own check of the status counts.

    clean.hex holds the token and logits buffers as the fault-free run leaves
    them. Every job has a JOB line with its buffers and the range that its
    GENERATED and SCORED must fall in. The fields after those place the job's
    ring, save area, random words and image, for the bus checks of sessions.
    A job without layer switching gives the span at its SAVE field that it
    must never touch, cut short where mapped memory begins.
    """
    lines = ["# slot mode tokens prompt count logits row_bytes rows kv kv_bytes "
             "generated_low generated_high scored_low scored_high "
             "ring layer_switch save save_bytes rand rand_bytes image image_bytes "
             "trit_offset layer_bytes layers embed_offset embed_bytes context norm_offset norm_bytes"]
    spans = []
    for job in placed:
        d = job.descriptor
        base = job.buffers
        prompt = job.sizes["prompt"]
        count = job.sizes["tokens"] // 2 - prompt
        row_bytes = 4 * d.V
        rows = job.sizes["logits"] // row_bytes if row_bytes else 0

        # a rejected descriptor may give a V that does not fit its buffer, so
        # the whole buffer counts as one row
        if descriptor_faults(Descriptor.unpack(d.pack()), capacity):
            row_bytes = align(job.sizes["logits"], LINE)
            rows = 1 if row_bytes else 0
        status = job.result.status
        bounds = job.bounds or ((status.generated, status.generated),
                                (status.scored, status.scored))
        (generated_low, generated_high), (scored_low, scored_high) = bounds
        lines.append(f"JOB {job.slot} {d.mode & 0xFF} {base['tokens']:08X} {prompt} {count} "
                     f"{base['logits']:08X} {row_bytes} {rows} {base['kv']:08X} "
                     f"{job.sizes['kv']} {generated_low} {generated_high} "
                     f"{scored_low} {scored_high} {_session_fields(job)}{_batch_fields(job)}")
        spans += _line_span(base["tokens"], base["tokens"] + 2 * (prompt + count))
        spans += _line_span(base["logits"], base["logits"] + row_bytes * rows)

    with open(os.path.join(out_dir, "results.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, "clean.hex"), "w") as handle:
        for address in sorted(set(spans)):
            handle.write(f"{address:08X} {clean.read(address, LINE).hex().upper()}\n")


def _batch_fields(job):
    from .batch import result_fields
    return result_fields(job)


def _session_fields(job):
    shape = job.model.shape
    sections = layout(shape)
    if job.layer_switch:
        save, save_bytes = job.buffers["save"], job.sizes["save"]
    else:
        save, save_bytes = job.forbidden
    return (f"{job.ring} {int(job.layer_switch)} {save:08X} {save_bytes} "
            f"{job.buffers['rand']:08X} {job.sizes['rand']} {job.image_base:08X} {sections.size} "
            f"{sections.O_T} {shape.layer_trits // 4} {shape.L} {sections.O_E} "
            f"{shape.V * shape.D} {job.descriptor.C & 0xFFFF} {sections.O_N} {2 * shape.D}")


def _forbidden_span(memory, job):
    """Bytes at the SAVE field of a job without layer switching, up to mapped memory.

    The job must never touch them. A SAVE of zero or junk can point into the
    ring or a buffer, where the span stops, because those bytes are touched
    for other reasons.
    """
    field_address = job.ring_base + SLOT_BYTES * job.slot + 40
    start = int.from_bytes(memory.read(field_address, 4), "little") & ~0xF
    shape = job.model.shape
    C = job.descriptor.C if 2 <= job.descriptor.C <= 256 else shape.C
    rows = 2 * C if job.descriptor.batched else C
    end = min(start + rows * SAVE_ROW_BYTES_PER_HEAD * shape.H, 1 << 32)
    for base, data in memory.regions.items():
        if base < end and start < base + len(data):
            end = max(start, base)
    return start, end - start


def _line_span(start, end):
    """Line addresses that cover bytes start..end-1."""
    return list(range(start - start % LINE, align(end, LINE), LINE))


def _expect_lines(job):
    base = job.buffers
    size = job.sizes
    result = job.result
    vocabulary = job.descriptor.V
    lines = [job.ring_base + SLOT_BYTES * job.slot + STATUS_OFFSET]

    # logit rows written, then the line after them
    written = 4 * vocabulary * len(result.logits)
    lines += _line_span(base["logits"], base["logits"] + written + LINE)

    # prompt and written tokens with their neighbours, then the line after
    last = max([size["prompt"]] + [index + 1 for index in result.tokens])
    lines += _line_span(base["tokens"], base["tokens"] + 2 * last + LINE)

    # after a fault found before any row is complete, or an abort, the whole
    # buffers: what the job may not have written still holds its fill
    if result.status.code in (BAD_TRIT, AXI_SLVERR, AXI_DECERR, ABORTED):
        lines += _line_span(base["logits"], base["logits"] + size["logits"] + LINE)
        lines += _line_span(base["tokens"], base["tokens"] + size["tokens"] + LINE)

    # the save area only by its guard line, since its content is the engine's own
    if size.get("save"):
        lines.append(base["save"] + size["save"])

    # K/V only up to its end, random words never
    if size["kv"]:
        lines.append(base["kv"] + align(size["kv"], LINE))
    else:
        lines += _line_span(base["kv"], base["kv"] + 2 * LINE)
    lines += _line_span(base["rand"], base["rand"] + align(max(size["rand"], 1), LINE) + LINE)
    return lines


def _kv_record_bytes(model, window, positions):
    """Record of each given window position after one invocation, padding excluded."""
    trace = Trace()
    forward(model, window, head_rows=[len(window) - 1], trace=trace)
    values = {(layer, name): rows for layer, name, rows in trace.entries}
    records = {}
    for layer in range(model.shape.L):
        for position in positions:
            records[layer, position] = b"".join([
                values[layer, "k_codes"][position].astype(np.int8).tobytes(),
                values[layer, "v_codes"][position].astype(np.int8).tobytes(),
                values[layer, "k_max"][position].astype("<u4").tobytes(),
                values[layer, "v_max"][position].astype("<u4").tobytes()])
    return records


def _kv_fault_layers(status, L):
    """Layers whose first-step spill may come before BAD_TOKEN or BAD_TRIT.

    The first step embeds every window row before layer 0, so a bad token
    stops the job before any spill. A bad trit stops it when its panel is
    fetched. K and V of its own layer cannot be stored by then, but any later
    matrix of that layer may be fetched after the layer's spill.
    """
    if status.code == BAD_TOKEN:
        return range(0)
    layer = (status.detail >> 24) & 0xF
    matrix = (status.detail >> 16) & 0x7
    own = matrix not in (MATRIX_INDEX["k"], MATRIX_INDEX["v"])
    return range(min(L, layer + own))


def _kv_lines(job, model, prompt, memory, capacity):
    """Every line of the job's K/V buffer as (address, data, mask, kind), with step comments.

    Kind "=" must hold the data under the mask when the job ends. Kind "?"
    may instead keep its fill, for records of steps that a fault or an abort
    may not have reached. Kind "-" is a line that no step writes, which must
    keep its fill and never see a write. Every record is written at most
    once, since a position is spilled by one step only. Padding after the
    maxima is masked.
    """
    d = job.descriptor
    base = job.buffers["kv"]
    size = job.sizes["kv"]
    lines = {address: (memory.read(address, LINE), b"\xff" * LINE, "-")
             for address in range(base, base + align(size, LINE), LINE)}
    notes = []
    if descriptor_faults(Descriptor.unpack(d.pack()), capacity) or d.mode == SCORING:
        return lines, notes

    status = job.result.status
    clean = job.clean if job.clean is not None else job.result
    done = len(job.result.steps) if status.code != OK else len(clean.steps)
    steps = clean.steps
    layers = range(model.shape.L)

    # a bad token or trit is found in the first step, so only its spill counts
    if status.code in (BAD_TOKEN, BAD_TRIT):
        steps = [Step(start=max(0, d.P - d.C), end=d.P)]
        layers = _kv_fault_layers(status, model.shape.L)
        done = 0
        spilled = f"layers 0..{layers[-1]} may have" if layers else "no layer has"
        notes.append(f"code {status.code} detail {status.detail:#x}: {spilled} spilled "
                     f"the first step")
        if not layers:
            return lines, notes

    sequence = list(prompt) + [clean.tokens[d.P + k] for k in range(len(steps))
                               if d.P + k in clean.tokens]
    record = _kv_record(model.shape)
    for k, (step, positions) in enumerate(zip(steps, kv_spills(d, steps))):
        if not positions:
            continue
        kind = "=" if k < done else "?"
        notes.append(f"step {k} window {step.start}..{step.end - 1} writes positions "
                     f"{positions[0]}..{positions[-1]} of layers 0..{layers[-1]}"
                     + ("" if kind == "=" else ", or may not"))
        records = _kv_record_bytes(model, sequence[step.start:step.end], positions)
        for layer in layers:
            for position in positions:
                data = records[layer, position]
                mask = b"\xff" * len(data) + bytes(record - len(data))
                data += bytes(record - len(data))
                address = d.kv + (layer * d.C + position) * record
                for offset in range(0, record, LINE):
                    lines[address + offset] = (data[offset:offset + LINE],
                                               mask[offset:offset + LINE], kind)
    return lines, notes


def _ffn_block_rows(capacity):
    """Rows of an FFN block: the F store lies over the K/V code arrays of the build.

    Six 20-bit values go to a 128-bit word, which gives 64 rows at full size
    and 9 in the cut build.
    """
    bank_bits = capacity.context * 2 * HEAD_DIM * capacity.heads * 8
    slot_bits = 128 * -(-capacity.ffn // 6)
    return min(64, bank_bits // slot_bits)


def _layer_overhead(shape, T, ffn_rows, kv):
    """Cycles of one layer of a T-row invocation beyond the weight stream and the array.

    Every matmul of a block waits for its first panel, the FFN blocks of a
    small bank fetch the FFN weights again, and each row goes through three
    norms, two A8 passes and its attention one after the other.
    """
    D, F, H = shape.D, shape.F, shape.H
    words, ffn_words = -(-D // 8), -(-F // 8)
    kv_blocks, att_blocks = -(-T // 64), -(-T // 32)
    ffn_blocks = -(-T // ffn_rows)

    # two norm tables, then a panel wait for each matmul of each block
    cycles = 2 * (MEMORY_WAIT + D)
    cycles += 2 * (kv_blocks + att_blocks + ffn_blocks) * (MEMORY_WAIT + MATMUL_FILL)

    # the FFN weights again for FFN blocks beyond the 32-row blocks
    extra_ffn = max(0, ffn_blocks - att_blocks)
    cycles += extra_ffn * (3 * D * F // 4) / LINE

    # norm and A8 passes, then the scores and weighted sums of each row
    norm = 4 * words + ROOT_CYCLES + PASS_FILL
    a8 = 2 * words + PASS_FILL
    ffn_a8 = 2 * ffn_words + PASS_FILL
    attend = 2 * -(-H // 4) * T + words + PASS_FILL
    cycles += T * (3 * norm + a8 + ffn_a8 + attend)

    # the spill or fill of the window's records
    if kv:
        cycles += 2 * (MEMORY_WAIT + T * _kv_record(shape) / LINE)
    return cycles


def _step_overhead(shape, T, head_rows):
    """Cycles of one invocation outside its layers.

    Each window row is embedded on its own read, the final norm loads its
    table, and each head row streams the vocabulary. The token write and
    the wait for every write response close the step.
    """
    D, V = shape.D, shape.V
    cycles = T * (MEMORY_WAIT + D / LINE + PASS_FILL)
    cycles += MEMORY_WAIT + D + head_rows * (4 * -(-D // 8) + ROOT_CYCLES + PASS_FILL)
    cycles += head_rows * (MEMORY_WAIT + V * (-(-D // LINE) + 1) + 4 * V / LINE)
    return cycles + 2 * MEMORY_WAIT


def _estimate_cycles(job, shape, capacity):
    """Generous wait for the testbench, not a performance target.

    The weight stream, the array, attention and the head give the first
    terms, four times over. The waits and vector passes of every layer and
    step come on top, because a deep narrow job spends most of its time in
    them. Those terms already take a full memory round trip for each wait.
    """
    d = job.descriptor
    kv = bool(d.kv_en) and d.mode != SCORING
    ffn_rows = _ffn_block_rows(capacity)
    weight_bytes = shape.L * shape.layer_trits // 4

    # descriptor, status and the job's EXP, SIGMOID, cos, sin and alpha tables
    tables = 2 * 1025 + 2 * 16 * shape.P_ROPE + 7 * shape.L
    cycles = 20000 + 4 * MEMORY_WAIT + TABLE_CYCLES * tables
    for step in job.work:
        T = step.end - step.start
        reads = math.ceil(T / 32) * weight_bytes / LINE
        macs = T * shape.L * shape.layer_trits / 2048
        attention = 2 * shape.L * T * T * math.ceil(shape.H / 4)
        head = step.head_rows * shape.V * shape.D / LINE
        overhead = shape.L * _layer_overhead(shape, T, ffn_rows, kv)
        overhead += _step_overhead(shape, T, step.head_rows)
        cycles += 4 * (reads + macs + attention + head) + overhead + 20000
    return int(cycles)


def _tile_products(shape):
    """Array cycles of one row through one layer: 64x32 tiles of each matrix.

    A panel holds up to 64 output rows, or 32 gate rows with the same 32 up
    rows, and a tile covers 32 inputs of the panel.
    """
    slices = shape.D // 32
    panels = -(-shape.D // 64)
    pairs = -(-shape.F // 32)
    return 4 * panels * slices + pairs * slices + panels * pairs


def _busy_cycles(job, steps=None):
    """CNT_BUSY of an OK job: one cycle per tile and window row it runs.

    A cached decode runs its last row alone, any other invocation every row
    of its window. Other steps than the job's own give the count of a job
    that would run them, such as the fault-free run of an aborted job.
    """
    d = job.descriptor
    shape = d.shape
    total = 0
    for k, step in enumerate(job.result.steps if steps is None else steps):
        n = step.end
        cached = d.kv_en and d.mode != SCORING and k > 0 and n <= d.C
        rows = 1 if cached else step.end - step.start
        total += rows * shape.L * _tile_products(shape)
    return total


def _next_step(job):
    """The invocation a faulting job was running, as the model numbers them."""
    d = job.descriptor
    done = len(job.result.steps)
    if d.mode == SCORING:
        windows = scoring_windows(d.P, d.C)
        if done >= len(windows):
            return None
        start, end, first_row = windows[done]
        return Step(start=start, end=end, head_rows=end - start - first_row)
    n = d.P + done
    return Step(start=n - min(n, d.C), end=n)


def _work(job):
    """Invocations run up to the end of the job, the faulting one included.

    A fault cuts its invocation short, so we count it whole and the wait
    bounds grow with a fault at a later layer or step.
    """
    steps = list(job.result.steps)
    if job.result.status.code not in (OK, ABORTED) and job.sizes["prompt"]:
        following = _next_step(job)
        if following is not None and not descriptor_faults(job.descriptor):
            steps.append(following)
    return steps


def _first_trit_page(image_base, shape):
    """First 4 KiB boundary inside the trit section of the image."""
    sections = layout(shape)
    address = align(image_base + sections.O_T, PAGE)
    if address + LINE > image_base + sections.O_A:
        raise ValueError("the trit section holds no 4 KiB boundary, use a larger shape")
    return address


def _inject_axi_error(case, placed, image_base, model_shape):
    """Turn job 0 into the victim of one bus error. Returns the errors.txt lines.

    A weight read error hits the first burst touching a page boundary of the
    trit section. Bursts never cross 4 KiB, so that burst starts exactly there.
    A write error hits the first burst of a logits row, or the write of the
    token of a generation step. A status write error leaves the job's own
    result as it is, code OK included.
    """
    code = AXI_CODES[case.axi_error]
    job = placed[0]
    if job.result.status.code != OK:
        raise ValueError("the job that takes the bus error must otherwise end OK")

    if case.axi_error_on == "weight":
        address = _first_trit_page(image_base, model_shape)
        job.work = job.result.steps[:1]
        job.result = JobResult(status=Status(code, detail=address))
        direction = "R"
    elif case.axi_error_on == "token":
        address = _token_write_error(job, code, case.axi_error_at)
        direction = "W"
    elif case.axi_error_on == "status":
        address = job.ring_base + SLOT_BYTES * job.slot + STATUS_OFFSET
        job.status_failed = True
        direction = "W"
    elif job.descriptor.mode == SCORING:
        address = _score_row_error(job, code, case.axi_error_at)
        direction = "W"
    else:
        address = _step_row_error(job, code, case.axi_error_at)
        direction = "W"
    return [f"{case.axi_error.upper()} {address:08X} {address + LINE - 1:08X} {direction} 1"]


def _rows_are_bursts(d):
    """Rows of whole 16-beat bursts in a buffer on a 256-byte boundary.

    Every plausible burst split then starts a burst at each row, so the
    burst that takes the error starts at the row and holds nothing else.
    """
    return (4 * d.V) % (16 * LINE) == 0 and d.logits % (16 * LINE) == 0


def _step_row_error(job, code, step):
    """Logits row of generation step `step` fails. Its token may still be written."""
    normal = job.result
    d = job.descriptor
    if not 1 <= step < len(normal.steps):
        raise ValueError(f"a row write error needs step {step} in job 0, "
                         f"which has {len(normal.steps)}")
    row_bytes = 4 * d.V
    address = d.logits + row_bytes * step
    first_token = d.P
    job.work = normal.steps[:step + 1]
    job.result = JobResult(
        status=Status(code, generated=step, detail=address),
        logits={row: normal.logits[row] for row in range(step)},
        tokens={index: normal.tokens[index] for index in range(first_token, first_token + step)},
        steps=normal.steps[:step])

    # The failing row is cut short and the token of its step may or may not
    # be written before the error response arrives, so GENERATED is step or
    # step + 1. Later steps need a whole invocation and are never reached.
    job.loose += [(address, row_bytes), (d.tokens + 2 * (first_token + step), 2)]
    job.bounds = ((step, step + 1), (0, 0))
    detail_mask = WORD_MASK if _rows_are_bursts(d) else 0
    job.status_mask = (WORD_MASK, 0, WORD_MASK, detail_mask)
    return address


def _score_row_error(job, code, row):
    """Row `row` of a scoring job fails. SCORED counts the rows before it."""
    normal = job.result
    d = job.descriptor
    if not 1 <= row < len(normal.logits):
        raise ValueError(f"a row write error needs row {row} in job 0, "
                         f"which has {len(normal.logits)}")
    row_bytes = 4 * d.V
    address = d.logits + row_bytes * row
    done = [step for step in normal.steps if step.end - step.head_rows <= row]
    job.work = done

    # A burst that starts below the row also fails the row before it.
    exact = _rows_are_bursts(d)
    kept = row if exact else row - 1
    job.result = JobResult(
        status=Status(code, scored=row, detail=address),
        logits={index: normal.logits[index] for index in range(kept)},
        steps=[step for step in normal.steps if step.end <= kept])
    first_loose = d.logits + row_bytes * kept
    job.loose.append((first_loose, d.logits + job.sizes["logits"] - first_loose))
    job.bounds = ((0, 0), (kept, row))
    mask = WORD_MASK if exact else 0
    job.status_mask = (WORD_MASK, WORD_MASK, mask, mask)
    return address


def _token_write_error(job, code, step):
    """The token write of generation step `step` fails, so GENERATED is step."""
    normal = job.result
    d = job.descriptor
    if d.mode == SCORING:
        raise ValueError("a scoring job writes no tokens")
    if not 0 <= step < len(normal.steps):
        raise ValueError(f"a token write error needs step {step} in job 0, "
                         f"which has {len(normal.steps)}")

    # The error hits the first write burst touching the line, which must be
    # the write of this token and not of an earlier one in the same line.
    index = d.P + step
    address = d.tokens + 2 * index
    if step > 0 and address % LINE:
        raise ValueError(f"token {index} shares its line with token {index - 1}, "
                         f"choose a step that starts a line")
    address -= address % LINE

    job.work = normal.steps[:step + 1]
    job.result = JobResult(
        status=Status(code, generated=step, detail=address),
        logits={row: normal.logits[row] for row in range(step)},
        tokens={position: normal.tokens[position] for position in range(d.P, index)},
        steps=normal.steps[:step])

    # Row `step` may still be queued behind the failing token. Later steps
    # need a whole invocation and are never reached.
    job.loose += [(d.logits + 4 * d.V * step, 4 * d.V), (d.tokens + 2 * index, 2)]
    job.bounds = ((step, step), (0, 0))
    return address


def _inject_abort(placed, meets_end=False):
    """Job 0 is aborted part way. Only its code, its detail and its prompt are known.

    An ABORT that meets the job's own end may leave the job OK. The program
    then reads the code from the status block and checks the registers of
    that outcome, and the testbench holds an OK job to its whole result.
    """
    job = placed[0]
    d = job.descriptor
    clean = job.result.status
    if meets_end and clean.code != OK:
        raise ValueError("an ABORT that meets the end needs a job that otherwise ends OK")
    job.work = []
    job.result = JobResult(status=Status(ABORTED))
    job.loose += [(d.logits, job.sizes["logits"]),
                  (d.tokens + 2 * d.P, job.sizes["tokens"] - 2 * d.P)]
    job.status_mask = (0 if meets_end else WORD_MASK, 0, 0, WORD_MASK)
    job.bounds = ((0, clean.generated), (0, clean.scored))


def _status_checks(read, job):
    status = job.result.status
    detail_mask = job.status_mask[3]
    ring = ERR_RING if job.status_failed or job.fetch_failed else 0
    read(REG_ERR_CODE, ERR_VALID | ring | status.code, 0x800001FF)
    read(REG_ERR_DETAIL, status.detail & detail_mask, detail_mask)
    read(REG_ERR_SLOT, job.slot, 0xFFFF)


# quiet cycles that mark attention when no delay is given
ATTENTION_QUIET = 500


def _matrix_range(job, layer, name):
    """Burst addresses inside one weight matrix of job 0.

    Matrices start 8 bytes past a line, so the lines at both ends are shared
    with the neighbours. We leave them out, because a burst that starts in
    such a line can belong to the matrix before.
    """
    d = job.descriptor
    shape = d.shape
    if name not in MATRIX_INDEX or not 0 <= layer < shape.L:
        raise ValueError(f"no matrix {name} in layer {layer}")
    matrix = MATRIX_INDEX[name]
    rows, columns = shape.matrix_dims(matrix)
    start = d.image + layout(shape).O_T + shape.trit_index(layer, matrix, 0, 0) // 4
    end = start + rows * columns // 4
    return align(start, LINE), end - end % LINE - 1


def _abort_trigger(case, job, cycles):
    """apb.txt lines that wait for the bus event of --abort-on.

    EVENT[:COUNT][:DELAY] names the COUNT-th burst of job 0 in a region, then
    DELAY cycles. weight is every trit of the image and weight.L.M one matrix.
    attention.L waits for the COUNT-th read of the q matrix of layer L, then
    for DELAY cycles with no handshake on any channel, since attention itself
    moves nothing over the bus.
    """
    text = case.abort_on
    if text.startswith("s1.") and job.sequence1 is not None:
        job, text = job.sequence1, text[3:]
    fields = text.split(":")
    if len(fields) > 3 or not fields[0]:
        raise ValueError("--abort-on takes [s1.]EVENT[:COUNT][:DELAY]")
    event = fields[0].split(".")
    count = int(fields[1]) if len(fields) > 1 and fields[1] else 1
    delay = int(fields[2]) if len(fields) > 2 else None
    d = job.descriptor
    sections = layout(d.shape)
    if event[0] == "weight" and len(event) == 1:
        first = d.image + sections.O_T
        channel, first, last = "AR", first - first % LINE, d.image + sections.O_A - 1
    elif event[0] == "weight" and len(event) == 3:
        channel, (first, last) = "AR", _matrix_range(job, int(event[1]), event[2])
    elif event[0] == "attention" and len(event) == 2:
        channel, (first, last) = "AR", _matrix_range(job, int(event[1]), "q")
    elif event[0] in ("kv-spill", "kv-fill") and len(event) == 1:
        if not job.sizes["kv"]:
            raise ValueError(f"{event[0]} needs --kv")
        channel = "AW" if event[0] == "kv-spill" else "AR"
        first, last = d.kv, d.kv + job.sizes["kv"] - 1
    elif event[0] == "logits" and len(event) == 1:
        channel, first, last = "AW", d.logits, d.logits + job.sizes["logits"] - 1
    else:
        raise ValueError(f"unknown abort event {fields[0]}")
    if count < 1:
        raise ValueError("the burst count starts at 1")

    lines = [f"WAIT_BURST {channel} {first:08X} {last:08X} {count} {cycles}"]
    if event[0] == "attention":
        lines.append(f"WAIT_QUIET {ATTENTION_QUIET if delay is None else delay} {cycles}")
    elif delay:
        lines.append(f"DELAY {delay}")
    return lines


def _abort_program(case, placed, ring_size, cycles, lines, read, write):
    """Abort job 0 a fixed time after its doorbell or after a bus event, then run the rest."""
    victim = placed[0]
    write(REG_RING_TAIL, 1)
    if case.abort_on is not None:
        lines += _abort_trigger(case, victim, cycles)
    else:
        lines.append(f"DELAY {case.abort_after}")
    write(REG_CTRL, CTRL_ABORT)
    lines.append(f"WAIT_IRQ {case.abort_wait}")
    lines.append(f"WAIT_IDLE {case.abort_wait}")

    if case.abort_meets_end:
        status = case.ring_base + SLOT_BYTES * victim.slot + STATUS_OFFSET
        lines.append("# ABORT met the end of the job, which holds ABORTED or its own OK")
        lines.append(f"OUTCOME {status:08X} {ABORTED} {OK}")
        read(REG_CTRL, 0, 0x7)
        read(REG_STATUS, 0, 0x3)
        read(REG_RING_HEAD, 1, 0xFFFF)
        with _guard(lines, ABORTED):
            read(REG_IRQ_STATUS, IRQ_ERROR, 0x3)
            _status_checks(read, victim)
        with _guard(lines, OK):
            read(REG_IRQ_STATUS, IRQ_DONE, 0x3)
            read(REG_ERR_CODE, 0, ERR_VALID)
    else:
        lines.append("# aborted, disabled, error raised and logged")
        read(REG_CTRL, 0, 0x7)
        read(REG_STATUS, 0, 0x3)
        read(REG_RING_HEAD, 1, 0xFFFF)
        read(REG_IRQ_STATUS, IRQ_ERROR, 0x3)
        _status_checks(read, victim)
    write(REG_IRQ_STATUS, 0x3)
    read(REG_IRQ_STATUS, 0, 0x3)

    lines.append("# the remaining jobs after enabling again")
    rest = placed[1:]
    write(REG_CTRL, CTRL_ENABLE)
    write(REG_RING_TAIL, len(placed) % ring_size)
    lines.append(f"WAIT_IRQ {cycles}")
    lines.append(f"WAIT_IDLE {cycles}")
    codes = [job.result.status.code for job in rest]
    irq = (IRQ_DONE if OK in codes else 0) | (IRQ_ERROR if any(code != OK for code in codes) else 0)
    read(REG_IRQ_STATUS, irq, 0x3)
    write(REG_IRQ_STATUS, 0x3)
    read(REG_IRQ_STATUS, 0, 0x3)


class _guard:
    """Lines written inside run only when OUTCOME found this code."""

    def __init__(self, lines, code):
        self.lines = lines
        self.code = code

    def __enter__(self):
        self.start = len(self.lines)

    def __exit__(self, *exception):
        self.lines[self.start:] = [f"?{self.code} {line}" for line in self.lines[self.start:]]


def _error_log_checks(read, write, placed):
    failed = [job for job in placed if job.result.status.code != OK or job.status_failed]
    if failed:
        _status_checks(read, failed[0])
        write(REG_ERR_CODE, ERR_VALID)
    read(REG_ERR_CODE, 0, ERR_VALID)


def _apb_program(case, placed, ring_base, ring_size, cycles):
    lines = [f"# case {case.name}"]

    def write(address, value, error=False):
        lines.append(f"{'WE' if error else 'W'} {address:03X} {value:08X}")

    def read(address, value, mask):
        lines.append(f"R {address:03X} {value:08X} {mask:08X}")

    # identity and ring setup
    read(REG_ID, ID_VALUE, 0xFFFFFFFF)
    read(REG_VERSION, VERSION_VALUE, 0xFFFFFFFF)
    write(REG_RING_BASE, ring_base)
    write(REG_RING_SIZE, ring_size)
    read(REG_RING_BASE, ring_base, 0xFFFFFFFF)
    read(REG_RING_HEAD, 0, 0xFFFF)
    write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR)
    write(REG_CTRL, 1)

    if case.reg_checks:
        lines.append("# register rules while enabled")
        write(REG_RING_BASE, ring_base + 0x40, error=True)
        write(REG_RING_SIZE, ring_size + 1, error=True)
        write(REG_RING_TAIL, ring_size, error=True)
        write(REG_STATUS, 0xFFFFFFFF)
        write(REG_RING_HEAD, 0x5)
        read(REG_RING_BASE, ring_base, 0xFFFFFFFF)
        read(REG_RING_SIZE, ring_size, 0xFFFF)
        read(REG_RING_HEAD, 0, 0xFFFF)
        read(REG_STATUS, 0, 0x3)

    # zero descriptors ahead of the jobs, each one BAD_DESCRIPTOR
    skip = case.skip_slots
    if skip:
        write(REG_RING_TAIL, skip)
        lines.append(f"WAIT_IRQ {cycles}")
        lines.append(f"WAIT_IDLE {cycles}")
        read(REG_RING_HEAD, skip, 0xFFFF)
        read(REG_IRQ_STATUS, IRQ_ERROR, 0x3)
        read(REG_ERR_CODE, ERR_VALID | BAD_DESCRIPTOR, 0x800001FF)
        read(REG_ERR_DETAIL, 0, WORD_MASK)
        read(REG_ERR_SLOT, 0, 0xFFFF)
        write(REG_ERR_CODE, ERR_VALID)
        write(REG_IRQ_STATUS, 0x3)

    # doorbells, each batch checked and cleared before the next
    count = len(placed)
    if case.abort_after is not None or case.abort_on is not None:
        _abort_program(case, placed, ring_size, cycles, lines, read, write)
        batches = []
    elif case.doorbell == "wrap":
        batches = [list(range(count - 1)), [count - 1]]
    else:
        batches = [list(range(count))]
    for batch in batches:
        if case.doorbell == "each":
            for index in batch:
                write(REG_RING_TAIL, (index + 1) % ring_size)
                lines.append("DELAY 200")
        else:
            write(REG_RING_TAIL, (skip + batch[-1] + 1) % ring_size)
        lines.append(f"WAIT_IRQ {cycles}")

        # A failed status write of an OK job sets both bits. We read them
        # while the next job runs, which takes far longer than the reads.
        first = placed[batch[0]]
        following = placed[batch[1]] if len(batch) > 1 else None
        if first.status_failed and (following is None or
                                    not descriptor_faults(following.descriptor, case.capacity)):
            lines.append(f"# slot {first.slot} completed, its status write failed")
            read(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR, 0x3)
            _status_checks(read, first)
            read(REG_RING_HEAD, (first.slot + 1) % ring_size, 0xFFFF)
        lines.append(f"WAIT_IDLE {cycles}")

        codes = [placed[index].result.status.code for index in batch]
        ring_errors = any(placed[index].status_failed for index in batch)
        irq = (IRQ_DONE if OK in codes else 0) | \
            (IRQ_ERROR if ring_errors or any(code != OK for code in codes) else 0)
        read(REG_IRQ_STATUS, irq, 0x3)
        write(REG_IRQ_STATUS, 0x3)
        read(REG_IRQ_STATUS, 0, 0x3)

    read(REG_RING_HEAD, (skip + count) % ring_size, 0xFFFF)
    read(REG_STATUS, 0, 0x3)

    # the error log keeps the first error of the program
    if not case.abort_meets_end:
        _error_log_checks(read, write, placed)
        return lines
    with _guard(lines, ABORTED):
        _error_log_checks(read, write, placed)
    with _guard(lines, OK):
        _error_log_checks(read, write, [replace(placed[0], result=placed[0].clean)] + placed[1:])
    return lines


def build_case(case, out_dir):
    """Write memory.hex, expect.hex, apb.txt, meta.txt and an optional trace."""
    shape = case.shape
    count = len(case.jobs)
    ring_size = case.ring_size or case.skip_slots + count + 1
    aborted = case.abort_after is not None or case.abort_on is not None
    if case.abort_after is not None and case.abort_on is not None:
        raise ValueError("an abort goes either after a time or on a bus event")
    if case.skip_slots and (case.doorbell != "once" or aborted):
        raise ValueError("zero descriptors ahead of the jobs need a single doorbell and no abort")
    if case.doorbell not in ("once", "each", "wrap"):
        raise ValueError(f"unknown doorbell {case.doorbell}")
    if case.doorbell == "wrap" and (ring_size != count or count < 2):
        raise ValueError("a wrap case uses a ring of exactly as many slots as jobs")
    if case.doorbell != "wrap" and ring_size <= case.skip_slots + count:
        raise ValueError("the ring needs a free slot beyond the jobs")
    if aborted and not case.sessions and (count < 2 or case.doorbell != "once"):
        raise ValueError("an abort case needs two jobs or more and a single doorbell")
    if aborted and case.axi_error and case.axi_error_on != "status":
        raise ValueError("an abort goes only with a bus error on the status write")
    places = ("weight", "write", "token", "status")
    if case.jobs and case.jobs[0].sequence1 is not None:
        from .batch import SEQUENCE_FAULTS, SHARED_FAULTS
        places = SEQUENCE_FAULTS + SHARED_FAULTS
    if not case.sessions and (case.axi_error_on not in places
                              or case.axi_error_skip or case.fault_ring or case.abort_ring != "0"
                              or case.ring1_doorbell or case.ring1_doorbell_on):
        raise ValueError("these fault, abort and doorbell options need two rings or "
                         "layer switching")
    if case.chain and (aborted or case.axi_error or case.skip_slots):
        raise ValueError("a chain runs without faults, aborts or skipped slots")
    if case.abort_meets_end and (not aborted or case.axi_error):
        raise ValueError("an ABORT that meets the end needs --abort-after or --abort-on "
                         "and no bus error")
    if case.sessions:
        from .sessions import check_case
        check_case(case, aborted)
    from .batch import check_case as check_batches, sequences, sync
    check_batches(case)

    memory = Memory()
    if case.ring_base % SLOT_BYTES or case.data_base % PAGE:
        raise ValueError("the ring base is 64-byte aligned and the data base 4 KiB aligned")
    memory.add(case.ring_base, SLOT_BYTES * ring_size, 0)
    ring1_size = case.ring1_size or len(case.ring1_jobs) + 1
    if case.ring1_jobs:
        if case.ring1_base % SLOT_BYTES or ring1_size <= len(case.ring1_jobs):
            raise ValueError("ring 1 needs a 64-byte aligned base and a free slot beyond its jobs")
        memory.add(case.ring1_base, SLOT_BYTES * ring1_size, 0)
    allocator = Allocator(memory, case.data_base, case.skew)
    errors = []

    image = build_image(shape, case.image)
    if case.image_at_edge:
        # image ends on a page boundary, and the page above it answers DECERR
        edge = align(case.data_base + len(image), PAGE)
        image_base = edge - align(len(image), LINE)
        memory.add(image_base, align(len(image), LINE))
        allocator.cursor = edge + PAGE
        errors += [f"DECERR {edge:08X} {edge + PAGE - 1:08X} R",
                   f"DECERR {edge:08X} {edge + PAGE - 1:08X} W"]
    else:
        image_base = allocator.take(len(image))
    memory.write(image_base, image)
    model = load_model(image, shape)
    images = {"shared": (image_base, image, model)}

    # a ring 1 job runs ring 0's model, or a model of its own
    models1 = [case.ring1_models[index % len(case.ring1_models)]
               for index in range(len(case.ring1_jobs))]
    if "own" in models1:
        shape1 = case.ring1_shape or shape
        image1 = build_image(shape1, case.ring1_image)
        base1 = allocator.take(len(image1))
        memory.write(base1, image1)
        images["own"] = (base1, image1, load_model(image1, shape1))

    placed = _place(case, memory, allocator, [(image_base, model)] * len(case.jobs))
    if case.ring1_jobs:
        seed1 = case.image.seed if case.ring1_seed is None else case.ring1_seed
        placed += _place(case, memory, allocator,
                         [(images[name][0], images[name][2]) for name in models1],
                         ring=1, seed=seed1)
    images_by_base = {base: (base, data, loaded) for base, data, loaded in images.values()}
    if case.sessions:
        from .sessions import place_reserved, share_buffers
        errors += place_reserved(case, placed, memory)
        share_buffers(case, placed, memory, allocator)
    for job in placed:
        job.ring_base = case.ring1_base if job.ring else case.ring_base
        slot = job.ring_base + SLOT_BYTES * job.slot
        memory.write(slot, job.descriptor.pack(case.unused_bits))
        memory.write(slot + STATUS_OFFSET, bytes([STATUS_FILL]) * LINE)
    for job in placed:
        if not job.layer_switch:
            job.forbidden = _forbidden_span(memory, job)
    sync(placed)

    # jobs run in ring order, each on the memory the ones before it left
    running = memory.copy()
    order = placed
    if case.sessions:
        from .sessions import run_order
        order = run_order(case, placed)
    for job in order:
        _, own_image, own_model = images_by_base[job.image_base]
        if job.sequence1 is not None:
            from .batch import run_placed
            job.result, job.sequence1.result = run_placed(job, memory, own_image, own_model,
                                                          case.capacity, running)
            job.sequence1.clean = job.sequence1.result
            _apply(job.sequence1, running)
        else:
            job.result = _run(job, memory, own_image, own_model, case.capacity,
                              case.trace_steps, running)
        job.clean = job.result
        _apply(job, running)

    batched_victim = bool(placed) and placed[0].block is not None
    if case.sessions:
        from .sessions import inject_session_faults
        errors += inject_session_faults(case, placed)
    elif batched_victim and (case.axi_error or aborted):
        from .batch import inject
        errors += inject(case, placed, memory)
    else:
        if case.axi_error:
            errors += _inject_axi_error(case, placed, image_base, shape)
        if aborted:
            _inject_abort(placed, case.abort_meets_end)
    sync(placed)
    every = sequences(placed)
    for job in every:
        if job.work is None:
            job.work = _work(job)

    final = memory.copy()
    for job in every:
        _apply(job, final)
    skipped = [case.ring_base + SLOT_BYTES * slot + STATUS_OFFSET for slot in range(case.skip_slots)]
    for address in skipped:
        final.write(address, Status(BAD_DESCRIPTOR).pack())
    clean = memory.copy()
    for job in every:
        _apply(replace(job, result=job.clean), clean)

    # byte masks of the expect lines
    care = memory.copy()
    for data in care.regions.values():
        data[:] = b"\xff" * len(data)
    for job in every:
        for address, length in job.loose:
            if length > 0:
                care.write(address, bytes(length))
        status = job.ring_base + SLOT_BYTES * job.slot + STATUS_OFFSET
        care.write(status, b"".join(mask.to_bytes(4, "little") for mask in job.status_mask))

    os.makedirs(out_dir, exist_ok=True)
    memory.write_hex(os.path.join(out_dir, "memory.hex"))

    checked = list(skipped)
    from .batch import block_lines
    for job in every:
        checked += _expect_lines(job) + block_lines(job)
    with open(os.path.join(out_dir, "expect.hex"), "w") as handle:
        for address in sorted(set(checked)):
            mask = care.read(address, LINE)
            if not any(mask):
                continue
            data = bytes(a & b for a, b in zip(final.read(address, LINE), mask))
            handle.write(f"{address:08X} {data.hex().upper()} {mask.hex().upper()}\n")

    if errors:
        with open(os.path.join(out_dir, "errors.txt"), "w") as handle:
            handle.write("\n".join(errors) + "\n")
    elif os.path.exists(os.path.join(out_dir, "errors.txt")):
        os.remove(os.path.join(out_dir, "errors.txt"))

    _write_results(out_dir, every, clean, case.capacity)

    path = os.path.join(out_dir, "kv_expect.hex")
    with open(path, "w") as handle:
        handle.write("# address data mask kind, '=' exact, '?' exact or the fill, "
                     "'-' the fill and never written\n")
        for job in every:
            if not job.sizes["kv"]:
                continue
            d = job.descriptor
            prompt = []
            if not descriptor_faults(d, case.capacity):
                prompt = np.frombuffer(memory.read(d.tokens, 2 * d.P), dtype="<u2").tolist()
            lines, notes = _kv_lines(job, job.model, prompt, memory, case.capacity)
            handle.write(f"# job {job.slot} of ring {job.ring}, K/V buffer "
                         f"{job.buffers['kv']:08X}\n")
            for note in notes:
                handle.write(f"# {note}\n")
            for address in sorted(lines):
                data, mask, kind = lines[address]
                data = bytes(a & b for a, b in zip(data, mask))
                handle.write(f"{address:08X} {data.hex().upper()} {mask.hex().upper()} {kind}\n")

    cycles = (sum(_estimate_cycles(job, job.model.shape, case.capacity) for job in every)
              + 400 * case.skip_slots)
    if case.sessions:
        from .sessions import pair_program, switch_cycles
        cycles += switch_cycles(case, every)
        program = pair_program(case, placed, ring_size, ring1_size, cycles)
    else:
        program = _apb_program(case, placed, case.ring_base, ring_size, cycles)
    with open(os.path.join(out_dir, "apb.txt"), "w") as handle:
        handle.write("\n".join(program) + "\n")

    meta = {
        "name": case.name,
        "shape": f"L={shape.L} H={shape.H} D={shape.D} F={shape.F} V={shape.V} "
                 f"C={shape.C} P_ROPE={shape.P_ROPE}",
        "profile": case.image.profile,
        "seed": case.image.seed,
        "jobs": count,
        "ring1_jobs": len(case.ring1_jobs),
        "layer_switch": ",".join(str(int(bit)) for bit in case.layer_switch),
        "modes": ",".join(job.spec.mode for job in placed),
        "codes": ",".join(str(job.result.status.code) for job in placed),
        "steps": ",".join(str(len(job.result.steps)) for job in placed),
        "image_base": f"{image_base:08X}",
        "image_bytes": len(image),
        "memory_top": f"{memory.top():08X}",
        "cycles_bound": cycles + (0 if not aborted
                                  else (case.abort_after or 0) + case.abort_wait),
    }
    # An aborted job adds at most the count of the invocations it started,
    # which are some of those of its fault-free run.
    codes = [job.result.status.code for job in placed]
    exact = sum(_busy_cycles(job) for job in every if job.result.status.code == OK)
    if all(code in (OK, BAD_DESCRIPTOR) for code in codes):
        meta["busy_cycles"] = exact
    elif all(code in (OK, BAD_DESCRIPTOR, ABORTED) for code in codes):
        meta["busy_cycles_min"] = exact
        meta["busy_cycles_max"] = exact + sum(_busy_cycles(job, job.clean.steps) for job in every
                                              if job.result.status.code == ABORTED)
    elif any(job.sequence1 is not None for job in placed):
        # a bus fault or a bad token or trit cuts its job short, which then
        # adds at most the invocations it may have started
        cut = [job for job in every if job.result.status.code not in (OK, BAD_DESCRIPTOR)]
        meta["busy_cycles_min"] = exact
        meta["busy_cycles_max"] = exact + sum(_busy_cycles(job, job.work) for job in cut)
    if case.sessions:
        from .sessions import busy_meta, write_free
        busy_meta(meta, placed)
        write_free(case, placed, out_dir)
    with open(os.path.join(out_dir, "meta.txt"), "w") as handle:
        for key, value in meta.items():
            handle.write(f"{key}={value}\n")

    if case.trace_steps:
        with open(os.path.join(out_dir, "trace.txt"), "w") as handle:
            handle.write("# job invocation layer row name values\n")
            for job in placed:
                for invocation, trace in job.result.traces:
                    trace.write(handle, f"{job.slot} {invocation}")
    return placed
