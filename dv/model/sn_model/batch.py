# Batched jobs in test cases: sequence 1, its block, faults and aborts

from dataclasses import dataclass, field

import numpy as np

from .case import (AXI_CODES, GUARD_FILL, KV_FILL, LINE, LOGIT_FILL, PAGE, TOKEN_FILL, WORD_MASK,
                   JobSpec, PlacedJob, _boundary_source, _first_trit_page, _kv_record,
                   _rows_are_bursts, _step_row_error, _store_words, _token_write_error, _words,
                   align)
from .image import layout
from .jobs import (ABORTED, BAD_DESCRIPTOR, BATCH_SAMPLED, GREEDY, OK, SAMPLED,
                   SEQUENCE_BLOCK_BYTES, SLOT_BYTES, SOURCE_SEQ0, Descriptor, JobResult,
                   SequenceBlock, Status, descriptor_faults, run_batch, run_job,
                   sequence_descriptors)

# bus errors on the traffic of one sequence, and on the traffic both share
SEQUENCE_FAULTS = ("tokens", "write", "token", "kv-write", "kv-read", "rand", "embed")
SHARED_FAULTS = ("weight", "tables", "norm", "e8", "block", "status")
BLOCK_FIELDS = ("P", "N", "tokens", "logits", "kv", "rand")


@dataclass
class SequenceSpec:
    """Sequence 1 of a batched job, or the block placed beside an unbatched one."""
    prompt: list = None
    prompt_length: int = 8
    N: int = 4
    words: object = "xorshift"
    prompt_index: int = 50
    seed: int = None                # prompt seed, the case's when None
    same_prompt: bool = False       # sequence 0's prompt
    bad_tokens: dict = field(default_factory=dict)
    overrides: dict = field(default_factory=dict)   # block fields to force
    offset: int = 0                 # added to SEQ1, to misalign it


def sequences(placed):
    """Every placed job, each batched one followed by its sequence 1."""
    every = []
    for job in placed:
        every.append(job)
        if job.sequence1 is not None:
            every.append(job.sequence1)
    return every


def check_case(case):
    """Refuse option mixes that the batched cases do not cover."""
    batched = [spec for spec in case.jobs + case.ring1_jobs if spec.sequence1 is not None]
    if not batched:
        return
    if case.chain:
        raise ValueError("a chain holds no batched job")
    if case.reserved0 != "spare" and any(spec.sequence1 is not None for spec in case.jobs):
        raise ValueError("bytes 44-47 of a batched job hold SEQ1, so ring 0 keeps them")
    aborted = case.abort_after is not None or case.abort_on is not None
    victim = bool(case.jobs) and case.jobs[0].sequence1 is not None and \
        case.jobs[0].mode.startswith("batch-")
    if case.sessions and (aborted or case.axi_error) and (
            victim or any(spec.sequence1 is not None for spec in case.ring1_jobs)):
        raise ValueError("faults and aborts of a batched job run on one ring")
    if case.axi_error and case.axi_error_on in SEQUENCE_FAULTS + ("norm", "e8") and not victim:
        raise ValueError(f"--axi-error-on {case.axi_error_on} needs a batched job 0")


# placement

def _junk(seed, index):
    return np.random.default_rng(seed * 7717 + index).integers(0, 256, 12, dtype=np.uint8).tobytes()


def place_sequence(case, memory, allocator, job, seed, index, ring):
    """Buffers, prompt and block of sequence 1, and SEQ1 in the job's descriptor.

    A batched job gets a second PlacedJob for sequence 1, which the case
    checks like any job. An unbatched job with a block only carries SEQ1 at
    byte 44, which its mode must leave unread.
    """
    spec = job.spec.sequence1
    d = job.descriptor
    shape = job.model.shape
    if spec.same_prompt:
        prompt = list(np.frombuffer(memory.read(d.tokens, 2 * job.sizes["prompt"]), dtype="<u2"))
    elif spec.prompt is not None:
        prompt = list(spec.prompt)
    else:
        rng = np.random.default_rng((seed if spec.seed is None else spec.seed) * 1000 + 500
                                    + index + 100 * ring)
        prompt = rng.integers(0, shape.V, spec.prompt_length).tolist()
    prompt = [int(token) for token in prompt]
    for position, value in spec.bad_tokens.items():
        prompt[position] = value

    P, N = len(prompt), spec.N
    token_bytes = 2 * (P + N)
    tokens = allocator.take(token_bytes + LINE, TOKEN_FILL)
    memory.write(tokens, b"".join(token.to_bytes(2, "little") for token in prompt))
    logit_bytes = 4 * shape.V * N
    logits = allocator.take(logit_bytes, LOGIT_FILL)
    kv_bytes = shape.L * d.C * _kv_record(shape) if d.kv_en else 0
    kv = allocator.take(kv_bytes, KV_FILL) if kv_bytes else allocator.take(0, GUARD_FILL)
    sampled = d.mode == BATCH_SAMPLED or job.spec.mode == "batch-sampled"
    rand_bytes = 4 * N if sampled else 0
    rand = allocator.take(rand_bytes, 0) if rand_bytes else allocator.take(0, GUARD_FILL)

    block = SequenceBlock(P=P, N=N, tokens=tokens, logits=logits, kv=kv, rand=rand,
                          reserved=_junk(seed, index + 100 * ring))
    for name, value in spec.overrides.items():
        if name not in BLOCK_FIELDS:
            raise ValueError(f"no block field {name}")
        setattr(block, name, value)
    address = allocator.take(SEQUENCE_BLOCK_BYTES, 0)
    memory.write(address, block.pack())
    d.reserved = (address + spec.offset) & WORD_MASK
    job.block = block
    job.buffers["block"] = address

    sizes = {"prompt": P, "tokens": token_bytes, "logits": logit_bytes, "kv": kv_bytes,
             "rand": rand_bytes, "save": job.sizes["save"], "room": token_bytes}
    buffers = {"tokens": tokens, "logits": logits, "kv": kv, "rand": rand}
    if "save" in job.buffers:
        buffers["save"] = job.buffers["save"]
    if job.spec.mode not in ("batch-greedy", "batch-sampled"):
        job.unread = [(tokens, token_bytes + LINE), (logits, logit_bytes),
                      (address, SEQUENCE_BLOCK_BYTES)]
        return

    # the single-sequence job that sequence 1 must equal
    single = Descriptor(mode=SAMPLED if sampled else GREEDY, kv_en=d.kv_en, L=d.L, H=d.H, F=d.F,
                        V=d.V, C=d.C, P_ROPE=d.P_ROPE, P=block.P, N=block.N, image=d.image,
                        tokens=block.tokens, logits=block.logits, kv=block.kv, rand=block.rand)
    second = JobSpec(mode="sampled" if sampled else "greedy", prompt=prompt, N=N,
                     kv_en=job.spec.kv_en, words=spec.words, prompt_index=spec.prompt_index)
    job.sequence = 0
    job.sequence1 = PlacedJob(spec=second, descriptor=single, slot=job.slot, buffers=buffers,
                              sizes=sizes, ring=ring, layer_switch=job.layer_switch,
                              image_base=job.image_base, model=job.model, sequence=1)


def sync(placed):
    """Sequence 1 shares the slot, status block and ring checks of its job."""
    for job in placed:
        second = job.sequence1
        if second is None:
            continue
        second.ring_base = job.ring_base
        second.forbidden = job.forbidden
        second.status_failed = job.status_failed
        second.fetch_failed = job.fetch_failed
        second.status_mask = job.status_mask


# running

def _sampled(job):
    return job.descriptor.mode == BATCH_SAMPLED


def run_placed(job, memory, image, model, capacity, source):
    """Run a job with a block from memory as it stands: (sequence 0, sequence 1) results.

    The block and the prompts come from source, the memory the jobs before
    left. Random words go to memory, the initial image.
    """
    d = Descriptor.unpack(job.descriptor.pack())
    second = job.sequence1
    if not d.batched:
        result = run_job(d, image, [], capacity=capacity, model=model)
        if result.status.code != BAD_DESCRIPTOR:
            raise ValueError("a job with a sequence 1 keeps a batched mode or is rejected")
        return result, JobResult(status=result.status)

    block = None
    if d.seq1 % 16 == 0:
        block = SequenceBlock.unpack(source.read(d.seq1, SEQUENCE_BLOCK_BYTES))
    prompts = ([], [])
    if not descriptor_faults(d, capacity, block):
        prompts = []
        for single, placed in zip(sequence_descriptors(d, block), (job, second)):
            if 2 * single.P > placed.sizes["tokens"] or single.tokens != placed.buffers["tokens"]:
                raise ValueError("a valid batched job reads only its own token buffers")
            if _sampled(job) and placed.sizes["rand"] < 4 * single.N:
                raise ValueError("a sampled sequence needs its own random words")
            raw = source.read(single.tokens, 2 * single.P)
            prompts.append([int(t) for t in np.frombuffer(raw, dtype="<u2")])

    words = [None, None]
    for number, placed in enumerate((job, second)):
        if not _sampled(job):
            continue
        count = placed.sizes["rand"] // 4
        if placed.spec.words == "boundary":
            words[number] = _boundary_source(model.exp)
        else:
            words[number] = _words(placed.spec, count)
            _store_words(memory, placed, words[number])

    results = run_batch(d, block, image, prompts, words=words, capacity=capacity, model=model)

    # boundary words exist only once the logits of their step are known
    for number, placed in enumerate((job, second)):
        if _sampled(job) and placed.spec.words == "boundary":
            chosen = [step.word for step in results[number].steps]
            count = placed.sizes["rand"] // 4
            _store_words(memory, placed, chosen + [0] * (count - len(chosen)))
        generated = len(results[number].tokens)
        placed.bounds = ((generated, generated), (0, 0))
    return results


def busy_cycles(job, busy):
    """CNT_BUSY bounds of a job cut short by a bus fault: the invocations it may have started."""
    return sum(busy(placed, placed.work) for placed in (job, job.sequence1))


# faults and aborts of job 0

def _share(job, status):
    for placed in (job, job.sequence1):
        placed.result.status = status


def _status(code, source, detail, results):
    return Status(code, generated=len(results[0].tokens), generated1=len(results[1].tokens),
                  detail=detail, source=source)


def _truncate(placed, steps, loose_step=None):
    """The first `steps` steps of a sequence's clean run, and one more step left loose."""
    clean = placed.result
    d = placed.descriptor
    kept = clean.steps[:steps]
    placed.work = clean.steps[:steps + 1]
    placed.result = JobResult(
        status=clean.status,
        logits={row: clean.logits[row] for row in range(len(kept))},
        tokens={d.P + k: clean.tokens[d.P + k] for k in range(len(kept))},
        steps=kept)
    if loose_step is not None:
        placed.loose += [(d.logits + 4 * d.V * loose_step, 4 * d.V),
                         (d.tokens + 2 * (d.P + loose_step), 2)]


def _half_masks(low, high):
    """GENERATED word mask: a half is checked where its count is fixed."""
    mask = 0
    if low[0] == high[0]:
        mask |= 0xFFFF
    if low[1] == high[1]:
        mask |= 0xFFFF0000
    return mask


def _finish(job, code, source, detail, detail_known=True):
    pair = (job, job.sequence1)
    status = _status(code, source, detail, [placed.result for placed in pair])
    _share(job, status)
    low = [placed.bounds[0][0] if placed.bounds else len(placed.result.tokens) for placed in pair]
    high = [placed.bounds[0][1] if placed.bounds else len(placed.result.tokens) for placed in pair]
    for placed, first, last in zip(pair, low, high):
        placed.bounds = ((first, last), (0, 0))
    job.status_mask = (WORD_MASK, _half_masks(low, high), WORD_MASK,
                       WORD_MASK if detail_known else 0)


def _first_step(job, loose_rows=False):
    """A fault in the first step, before any token: only the code and the address."""
    for placed in (job, job.sequence1):
        clean = placed.result
        placed.work = clean.steps[:1]
        placed.result = JobResult(status=clean.status)
        placed.bounds = ((0, 0), (0, 0))
        if loose_rows:
            d = placed.descriptor
            placed.loose.append((d.logits, 4 * d.V))


def _page_inside(start, end, what):
    """First 4 KiB boundary with a whole line after it in start..end-1."""
    address = align(start, PAGE)
    if address + LINE > end:
        raise ValueError(f"the {what} hold no 4 KiB boundary, move the image with --skew")
    return address


def _embedding_page(job, memory):
    """A page boundary in E8 whose row no window token of either sequence embeds.

    The embedding reads of OP_EMBED are sequence traffic, so the line must be
    one that only the head's E8 stream reads in the first step.
    """
    d = job.descriptor
    sections = layout(d.shape)
    start, end = d.image + sections.O_E, d.image + sections.O_G
    windows = set().union(*_windows(job, memory))
    address = align(start, PAGE)
    while address + LINE <= end:
        first = (address - start) // d.shape.D
        last = (address + LINE - 1 - start) // d.shape.D
        if not windows & set(range(first, last + 1)):
            return address
        address += PAGE
    raise ValueError("every page boundary of E8 falls in a window token's row")


def _windows(job, memory):
    """Window tokens of each sequence in the first step."""
    windows = []
    for placed in (job, job.sequence1):
        single = placed.descriptor
        first = max(0, single.P - single.C)
        raw = memory.read(single.tokens + 2 * first, 2 * (single.P - first))
        windows.append(set(np.frombuffer(raw, dtype="<u2").tolist()))
    return windows


def _embedding_row(job, number, memory):
    """(line, burst address) of an E8 row that only sequence `number` embeds.

    The line lies inside the row of a window token of that sequence alone,
    and the row does not cross a page, so the one burst that reads it starts
    at the row's first line.
    """
    d = job.descriptor
    start = d.image + layout(d.shape).O_E
    windows = _windows(job, memory)
    for token in sorted(windows[number] - windows[1 - number]):
        row = start + token * d.shape.D
        end = row + d.shape.D
        line = align(row, LINE)
        if line + LINE <= end and row // PAGE == (end - 1) // PAGE:
            return line, row - row % LINE
    raise ValueError(f"no window token of sequence {number} alone has a row to fault")


def _abort(job, meets_end):
    for placed in (job, job.sequence1):
        clean = placed.result
        d = placed.descriptor
        placed.work = []
        placed.loose += [(d.logits, placed.sizes["logits"]),
                         (d.tokens + 2 * d.P, placed.sizes["tokens"] - 2 * d.P)]
        placed.bounds = ((0, len(clean.tokens)), (0, 0))
        placed.result = JobResult(status=clean.status)
    _share(job, Status(ABORTED, generated1=0))
    job.status_mask = (0 if meets_end else WORD_MASK, 0, 0, WORD_MASK)


def _live(placed, step):
    return step < len(placed.result.steps)


def inject(case, placed, memory):
    """Abort or bus error on batched job 0. Returns the errors.txt lines."""
    job = placed[0]
    pair = (job, job.sequence1)
    if job.sequence1 is None:
        # an unbatched job never reads its block, so the error is never taken
        if case.axi_error_on != "block" or case.abort_after is not None or \
                case.abort_on is not None:
            raise ValueError("a block beside an unbatched job takes only a bus error on the block")
        address = job.buffers["block"]
        return [f"{case.axi_error.upper()} {address:08X} {address + LINE - 1:08X} R 1"]
    if case.abort_after is not None or case.abort_on is not None:
        if job.result.status.code != OK:
            raise ValueError("the aborted batched job must otherwise end OK")
        _abort(job, case.abort_meets_end)
        return []

    code = AXI_CODES[case.axi_error]
    place = case.axi_error_on
    number = case.axi_error_seq
    d = job.descriptor
    target, other = pair[number], pair[1 - number]
    single = target.descriptor
    step = case.axi_error_at
    sections = layout(d.shape)

    # the block read fails only when the job reads it, as a fetch error
    if place == "block":
        address = job.buffers["block"]
        if d.batched and d.seq1 % 16 == 0:
            for placed_job in pair:
                placed_job.work = []
                placed_job.result = JobResult(status=placed_job.result.status)
                placed_job.clean = placed_job.result
                placed_job.bounds = ((0, 0), (0, 0))
            slot = job.ring_base + SLOT_BYTES * job.slot
            _share(job, Status(code, detail=slot, generated1=0))
            job.fetch_failed = True
        return [f"{case.axi_error.upper()} {address:08X} {address + LINE - 1:08X} R 1"]

    if job.result.status.code != OK:
        raise ValueError("the batched job that takes the bus error must otherwise end OK")
    direction = "R"
    source = 0
    if place == "status":
        address = job.ring_base + SLOT_BYTES * job.slot + 48
        job.status_failed = True
        return [f"{case.axi_error.upper()} {address:08X} {address + LINE - 1:08X} W 1"]

    if place in SEQUENCE_FAULTS:
        source = SOURCE_SEQ0 + number
    if place == "weight":
        address = _first_trit_page(d.image, d.shape)
        _first_step(job)
    elif place == "tables":
        address = align(d.image + sections.O_X, PAGE)
        _first_step(job)
    elif place == "norm":
        address = _page_inside(d.image + sections.O_N, d.image + sections.O_C, "norm weights")
        _first_step(job)
    elif place == "e8":
        address = _embedding_page(job, memory)
        _first_step(job, loose_rows=True)
    elif place == "embed":
        line, address = _embedding_row(job, number, memory)
        _first_step(job)
        _finish(job, code, source, address)
        return [f"{case.axi_error.upper()} {line:08X} {line + LINE - 1:08X} R 1"]
    elif place == "tokens":
        if single.P > single.C:
            raise ValueError("a token read error needs a prompt that starts the first window")
        address = single.tokens
        _first_step(job)
    elif place == "kv-write":
        if not target.sizes["kv"] or single.P >= single.C:
            raise ValueError("a K/V write error needs --kv and a prompt shorter than C")
        address, direction = single.kv, "W"
        _first_step(job)
    elif place == "kv-read":
        if not target.sizes["kv"] or single.P + 1 > single.C or not _live(target, 1):
            raise ValueError("a K/V read error needs --kv and a cached decode in step 1")
        address = single.kv
        for placed_job in pair:
            _truncate(placed_job, 0, loose_step=0)
            placed_job.bounds = ((0, 1), (0, 0))
    elif place == "rand":
        if not _sampled(job):
            raise ValueError("a random word error needs batch-sampled")
        address = single.rand
        for placed_job in pair:
            _truncate(placed_job, 0, loose_step=0)
            placed_job.bounds = ((0, 0), (0, 0))
        # sequence 0 samples and writes its token first
        if number == 1:
            job.bounds = ((0, 1), (0, 0))
    elif place == "write":
        live = _live(other, step)
        address = _step_row_error(target, code, step)
        direction = "W"
        if live:
            _truncate(other, step, loose_step=step)
            other.bounds = ((step, step + 1), (0, 0))
    elif place == "token":
        live = _live(other, step)
        address = _token_write_error(target, code, step)
        direction = "W"
        if live and number == 0:
            _truncate(other, step, loose_step=step)
            other.bounds = ((step, step + 1), (0, 0))
        elif live:
            # sequence 0 wrote its token of the step first, so it completes
            _truncate(other, step + 1)
            other.loose.append((other.descriptor.logits + 4 * d.V * step, 4 * d.V))
            other.bounds = ((step + 1, step + 1), (0, 0))
    else:
        raise ValueError(f"no batched fault on {place}")

    detail_known = not (place == "write" and not _rows_are_bursts(single))
    _finish(job, code, source, address, detail_known)
    return [f"{case.axi_error.upper()} {address:08X} {address + LINE - 1:08X} {direction} 1"]


def block_lines(job):
    """Expect lines of a job's block and its guard, and of the buffers an unbatched job leaves."""
    if job.block is None:
        return []
    address = job.buffers["block"]
    lines = list(range(address, address + SEQUENCE_BLOCK_BYTES + LINE, LINE))
    for start, size in job.unread:
        lines += list(range(start, start + align(size, LINE) + LINE, LINE))
    return lines


def result_fields(job):
    """Fields a JOB line of results.txt adds for a sequence of a batched job.

    Sequence 0 also gives the steps of sequence 1, because its token write
    ends a step only once sequence 1 has stopped.
    """
    if job.sequence is None:
        return ""
    if job.sequence == 0:
        return f" 0 {len(job.sequence1.clean.steps)}"
    return " 1 0"
