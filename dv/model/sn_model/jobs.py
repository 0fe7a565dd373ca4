# Descriptors and job loops as the host sees them

import struct
from dataclasses import dataclass, field, replace

from . import contract as c
from .image import MAXIMUM, Shape
from .model import Trace, forward, load_model

# modes
GREEDY = 0
SAMPLED = 1
SCORING = 2
BATCH_GREEDY = 3
BATCH_SAMPLED = 4
BATCH_MODES = (BATCH_GREEDY, BATCH_SAMPLED)
MODE_NAMES = {"greedy": GREEDY, "sampled": SAMPLED, "score": SCORING,
              "batch-greedy": BATCH_GREEDY, "batch-sampled": BATCH_SAMPLED}

# source of a batched job's fault, CODE bits 9:8
SOURCE_SHARED = 0
SOURCE_SEQ0 = 1
SOURCE_SEQ1 = 2

# completion codes
OK = 1
BAD_DESCRIPTOR = 2
BAD_TOKEN = 3
BAD_TRIT = 4
AXI_SLVERR = 5
AXI_DECERR = 6
ABORTED = 7

DESCRIPTOR_BYTES = 48
SLOT_BYTES = 64
STATUS_OFFSET = 48
SEED_BASE = 260500
WORD_MASK = 0xFFFFFFFF
SEQUENCE_BLOCK_BYTES = 32


@dataclass(frozen=True)
class Capacity:
    heads: int
    ffn: int
    context: int
    rope_rows: int


FULL_BUILD = Capacity(heads=16, ffn=1376, context=256, rope_rows=256)
CUT_BUILD = Capacity(heads=4, ffn=336, context=32, rope_rows=32)


@dataclass
class Descriptor:
    mode: int
    L: int
    H: int
    F: int
    V: int
    C: int
    P_ROPE: int
    P: int
    N: int
    image: int
    tokens: int
    logits: int
    kv: int = 0
    rand: int = 0
    kv_en: int = 0
    save: int = None        # bytes 40-43, the spare pattern when None
    reserved: int = None    # bytes 44-47 (SEQ1 of a batched job), the spare pattern when None

    @property
    def batched(self):
        return self.mode in BATCH_MODES

    @property
    def seq1(self):
        return (self.reserved or 0) & WORD_MASK

    @property
    def shape(self):
        return Shape(L=self.L, H=self.H, F=self.F, V=self.V, C=self.C, P_ROPE=self.P_ROPE)

    def pack(self, unused=0):
        """48 descriptor bytes. unused fills every bit the engine ignores."""
        spare = unused & WORD_MASK
        words = [
            (self.mode & 0xFF) | ((self.kv_en & 1) << 8) | (spare & ~0x1FF & WORD_MASK),
            (self.L & 0xFF) | ((self.H & 0xFF) << 8) | ((self.F & 0xFFFF) << 16),
            (self.V & 0xFFFF) | ((self.C & 0xFFFF) << 16),
            (self.P_ROPE & 0xFFFF) | (spare & 0xFFFF0000),
            (self.P & 0xFFFF) | ((self.N & 0xFFFF) << 16),
            self.image & WORD_MASK,
            self.tokens & WORD_MASK,
            self.logits & WORD_MASK,
            self.kv & WORD_MASK,
            self.rand & WORD_MASK,
            spare if self.save is None else self.save & WORD_MASK,
            spare if self.reserved is None else self.reserved & WORD_MASK,
        ]
        return struct.pack("<12I", *words)

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<12I", bytes(data[:DESCRIPTOR_BYTES]))
        return cls(
            mode=words[0] & 0xFF, kv_en=(words[0] >> 8) & 1,
            L=words[1] & 0xFF, H=(words[1] >> 8) & 0xFF, F=words[1] >> 16,
            V=words[2] & 0xFFFF, C=words[2] >> 16, P_ROPE=words[3] & 0xFFFF,
            P=words[4] & 0xFFFF, N=words[4] >> 16,
            image=words[5], tokens=words[6], logits=words[7], kv=words[8], rand=words[9],
            save=words[10], reserved=words[11])


def descriptor_faults(d, capacity=FULL_BUILD, block=None):
    """Names of the descriptor rules that d breaks, empty when it is valid.

    A batched job is also checked against its sequence block, when given.
    The block of a misaligned SEQ1 is never read, so it is not checked.
    """
    if d.mode == SCORING:
        counts = 2 <= d.P <= 65535
    else:
        counts = d.P >= 1 and d.N >= 1 and d.P + d.N <= 65535
    context = capacity.context // 2 if d.batched else capacity.context
    rules = {
        "mode": d.mode in (GREEDY, SAMPLED, SCORING) + BATCH_MODES,
        "L": 1 <= d.L <= MAXIMUM.L,
        "H": 1 <= d.H <= min(MAXIMUM.H, capacity.heads),
        "F": 16 <= d.F <= min(MAXIMUM.F, capacity.ffn) and d.F % 16 == 0,
        "V": 64 <= d.V <= MAXIMUM.V and d.V % 4 == 0,
        "C": 2 <= d.C <= min(MAXIMUM.C, context) and d.C % 2 == 0,
        "P_ROPE": d.C <= d.P_ROPE <= min(MAXIMUM.P_ROPE, capacity.rope_rows),
        "P_N": counts,
        "address": all(a % 16 == 0 for a in (d.image, d.tokens, d.logits, d.kv, d.rand)),
    }
    if d.batched:
        rules["SEQ1"] = d.seq1 % 16 == 0
        if block is not None and rules["SEQ1"]:
            rules["P_N1"] = block.P >= 1 and block.N >= 1 and block.P + block.N <= 65535
            rules["address1"] = all(a % 16 == 0 for a in
                                    (block.tokens, block.logits, block.kv, block.rand))
    return [name for name, passed in rules.items() if not passed]


@dataclass
class SequenceBlock:
    """The 32 bytes at SEQ1: sequence 1 of a batched job. Bytes 20-31 are ignored."""
    P: int
    N: int
    tokens: int
    logits: int
    kv: int = 0
    rand: int = 0
    reserved: bytes = bytes(12)

    def pack(self):
        head = struct.pack("<5I", (self.P & 0xFFFF) | ((self.N & 0xFFFF) << 16),
                           self.tokens & WORD_MASK, self.logits & WORD_MASK,
                           self.kv & WORD_MASK, self.rand & WORD_MASK)
        return head + bytes(self.reserved).ljust(12, b"\0")[:12]

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<5I", bytes(data[:20]))
        return cls(P=words[0] & 0xFFFF, N=words[0] >> 16, tokens=words[1], logits=words[2],
                   kv=words[3], rand=words[4], reserved=bytes(data[20:SEQUENCE_BLOCK_BYTES]))


def sequence_descriptors(d, block):
    """Each sequence of a batched job as the generation job it must equal.

    Both keep the job's model, C and KV_EN. Sequence 1 takes P, N and its
    buffers from the block.
    """
    mode = GREEDY if d.mode == BATCH_GREEDY else SAMPLED
    first = replace(d, mode=mode, save=None, reserved=None)
    second = replace(first, P=block.P, N=block.N, tokens=block.tokens, logits=block.logits,
                     kv=block.kv, rand=block.rand)
    return first, second


@dataclass
class Status:
    code: int
    generated: int = 0
    scored: int = 0
    detail: int = 0
    source: int = SOURCE_SHARED
    generated1: int = None      # sequence 1 of a batched job, GENERATED bits 31:16

    def pack(self):
        code = (self.code & 0xFF) | (self.source << 8)
        generated = self.generated
        if self.generated1 is not None:
            generated = (self.generated & 0xFFFF) | ((self.generated1 & 0xFFFF) << 16)
        return struct.pack("<4I", code, generated, self.scored, self.detail)


@dataclass
class Step:
    """One invocation: its window and, for generation, the choice."""
    start: int
    end: int
    head_rows: int = 1
    token: int = None
    word: int = None


@dataclass
class JobResult:
    status: Status
    logits: dict = field(default_factory=dict)   # row index in LOGITS -> V logits
    tokens: dict = field(default_factory=dict)   # sequence index -> token
    steps: list = field(default_factory=list)
    traces: list = field(default_factory=list)   # (invocation, Trace)


# random words

def xorshift_words(prompt_index, count):
    state = SEED_BASE + prompt_index
    words = []
    for _ in range(count):
        state = c.xorshift32(state)
        words.append(state)
    return words


def boundary_word(logits, exp_table, choice):
    """A word whose target equals a cumulative sum of the top-40 weights.

    choice picks which boundary, modulo the boundaries available. The token
    selected is the next one with a nonzero weight.
    """
    _tokens, weights = c.sample_weights(logits, exp_table)
    total = sum(weights)
    sums = []
    running = 0
    for weight in weights:
        running += weight
        if 0 < running < total and running not in sums:
            sums.append(running)
    if not sums:
        return 0
    target = sums[choice % len(sums)]
    return -(-(target << 32) // total)


# job loops

def _invoke(model, window, head_rows, result, trace_steps):
    invocation = len(result.steps)
    trace = Trace() if invocation in trace_steps else None
    logits = forward(model, window, head_rows=head_rows, trace=trace)
    if trace is not None:
        result.traces.append((invocation, trace))
    return logits


def _generate(d, model, sequence, words, result, trace_steps):
    sequence = list(sequence[:d.P])

    # only the first window of prompt tokens is ever read
    for index in range(d.P - min(d.P, d.C), d.P):
        if sequence[index] >= d.V:
            result.status = Status(BAD_TOKEN, detail=index)
            return
    bad_trit = model.first_bad_trit()
    if bad_trit is not None:
        result.status = Status(BAD_TRIT, detail=bad_trit)
        return

    for k in range(d.N):
        n = d.P + k
        T = min(n, d.C)
        row = _invoke(model, sequence[n - T:n], [T - 1], result, trace_steps)[0]
        result.logits[k] = row

        word = None
        if d.mode == GREEDY:
            token = c.argmax(row)
        else:
            word = words(k, row) if callable(words) else words[k]
            token = c.sample(row, word, model.exp)

        sequence.append(token)
        result.tokens[n] = token
        result.steps.append(Step(start=n - T, end=n, token=token, word=word))
        if token == c.EOS:
            break
    result.status = Status(OK, generated=len(result.tokens))


def scoring_windows(P, C):
    """(start, new_end, first scored row) of every scoring window."""
    windows = []
    end = 0
    while end < P - 1:
        new_end = min(P - 1, end + (C if end == 0 else C // 2))
        start = max(0, new_end - C)
        windows.append((start, new_end, end - start))
        end = new_end
    return windows


def _score(d, model, sequence, result, trace_steps):
    for number, (start, new_end, first_row) in enumerate(scoring_windows(d.P, d.C)):
        # Token P-1 is only a target and is never read.
        for index in range(start, new_end):
            if sequence[index] >= d.V:
                result.status = Status(BAD_TOKEN, scored=len(result.logits), detail=index)
                return
        if number == 0:
            bad_trit = model.first_bad_trit()
            if bad_trit is not None:
                result.status = Status(BAD_TRIT, detail=bad_trit)
                return

        rows = list(range(first_row, new_end - start))
        logits = _invoke(model, sequence[start:new_end], rows, result, trace_steps)
        for row, values in zip(rows, logits):
            result.logits[start + row] = values
        result.steps.append(Step(start=start, end=new_end, head_rows=len(rows)))
    result.status = Status(OK, scored=len(result.logits))


def kv_spills(d, steps):
    """Window positions that each generation step writes to the K/V cache of every layer.

    Only a window that has not reached C is spilled, because a full or slid
    window is never read back. The first step spills its whole prefill and a
    cached decode spills its last row.
    """
    if not d.kv_en or d.mode == SCORING:
        return [[] for _ in steps]
    spills = []
    for k, step in enumerate(steps):
        n = step.end
        if n >= d.C:
            spills.append([])
        elif k == 0:
            spills.append(list(range(n - step.start)))
        else:
            spills.append([n - 1 - step.start])
    return spills


def run_job(descriptor, image, sequence, words=None, capacity=FULL_BUILD,
            model=None, trace_steps=()):
    """Run one descriptor as the engine would.

    sequence holds at least P token IDs (uint16) from TOKENS. words gives the
    random word of each sampled step, as a list or as words(step, logits).
    """
    d = Descriptor.unpack(descriptor.pack())
    result = JobResult(status=Status(BAD_DESCRIPTOR))
    if d.batched:
        raise ValueError("a batched job runs with its sequence block, through run_batch")
    if descriptor_faults(d, capacity):
        return result

    if model is None or model.shape.image_fields != d.shape.image_fields:
        model = load_model(image, d.shape)
    if d.mode == SCORING:
        _score(d, model, sequence, result, set(trace_steps))
    else:
        _generate(d, model, sequence, words, result, set(trace_steps))
    return result



# batched jobs

def _first_bad_token(d, sequence):
    for index in range(d.P - min(d.P, d.C), d.P):
        if sequence[index] >= d.V:
            return index
    return None


def run_batch(descriptor, block, image, sequences, words=(None, None), capacity=FULL_BUILD,
              model=None):
    """Run a batched job as its two sequences would run alone, under one status.

    block is the sequence block at SEQ1 (None when SEQ1 is not aligned) and
    sequences holds each sequence's tokens from its TOKENS. Returns one
    JobResult per sequence, both holding the job's Status, whose generated
    and generated1 count each sequence's tokens. The window tokens of
    sequence 0 are read before those of sequence 1, so a bad token in both
    is reported in sequence 0.
    """
    d = Descriptor.unpack(descriptor.pack())
    if not d.batched:
        raise ValueError("run_batch takes a batched descriptor")

    def shared(status):
        return JobResult(status=status), JobResult(status=status)

    if descriptor_faults(d, capacity, block):
        return shared(Status(BAD_DESCRIPTOR, generated1=0))
    alone = sequence_descriptors(d, block)
    for number, (single, sequence) in enumerate(zip(alone, sequences)):
        bad = _first_bad_token(single, sequence)
        if bad is not None:
            return shared(Status(BAD_TOKEN, detail=bad, source=SOURCE_SEQ0 + number,
                                 generated1=0))

    if model is None or model.shape.image_fields != d.shape.image_fields:
        model = load_model(image, d.shape)
    bad_trit = model.first_bad_trit()
    if bad_trit is not None:
        return shared(Status(BAD_TRIT, detail=bad_trit, generated1=0))

    results = tuple(run_job(single, image, sequence, words=source, capacity=capacity, model=model)
                    for single, sequence, source in zip(alone, sequences, words))
    status = Status(OK, generated=results[0].status.generated,
                    generated1=results[1].status.generated)
    for result in results:
        result.status = status
    return results


def batch_steps(results):
    """Sequences that run in each step of a batched job, as (step, live sequences)."""
    count = max(len(result.steps) for result in results)
    return [(k, [s for s, result in enumerate(results) if k < len(result.steps)])
            for k in range(count)]
