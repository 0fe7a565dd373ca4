# Cases with two rings: placement, faults, aborts and the host program

import os

import numpy as np

from .case import (AXI_CODES, CTRL_ABORT, CTRL_ENABLE, CTRL_LAYER_SWITCH, ERR_RING,
                   ERR_RING1, ERR_VALID, ID_VALUE, IRQ_DONE, IRQ_ERROR, LINE, LOGIT_FILL,
                   MEMORY_WAIT, PAGE, REG_CTRL, REG_ERR_CODE, REG_ERR_DETAIL, REG_ERR_SLOT, REG_ID,
                   REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_RING_BASE, REG_RING_HEAD, REG_RING_SIZE,
                   REG_RING_TAIL, REG_STATUS, REG_VERSION, RING1_OFFSET, SAVE_ROW_BYTES_PER_HEAD,
                   TABLE_CYCLES, TOKEN_FILL, VERSION_VALUE, WORD_MASK, _abort_trigger,
                   _busy_cycles, _first_trit_page, _score_row_error, _step_row_error,
                   _token_write_error, _work, align)
from .image import layout
from .jobs import (ABORTED, BAD_DESCRIPTOR, OK, SCORING, SLOT_BYTES, STATUS_OFFSET, JobResult,
                   Status, Step, scoring_windows)

FAULT_KINDS = ("weight", "tables", "tokens", "write", "token", "kv-write", "kv-read", "save",
               "restore", "status")

# a bus fault on these regions hits reads of an image, so the image must be the job's own
IMAGE_FAULTS = ("weight", "tables")

RESERVED_KINDS = ("spare", "junk", "unmapped")

# candidate bases of an unmapped save span, tried in order
UNMAPPED_BASES = (0xC0000000, 0x40000000, 0xE0000000, 0x00400000)

OVERLAP_KINDS = ("tokens", "logits", "kv", "save")


def ring_register(register, ring):
    return register + RING1_OFFSET * ring


def ring_jobs(placed, ring):
    return [job for job in placed if job.ring == ring]


def aborted_rings(case):
    if case.abort_after is None and case.abort_on is None:
        return []
    return {"0": [0], "1": [1], "both": [0, 1]}[case.abort_ring]


def check_case(case, aborted):
    """Refuse option mixes that the two-ring program does not cover."""
    if case.skip_slots or case.doorbell != "once" or case.chain or case.abort_meets_end:
        raise ValueError("a case with two rings or layer switching takes one doorbell per ring, "
                         "no skipped slots, no chain and no ABORT that meets the end")
    if case.reserved0 not in RESERVED_KINDS:
        raise ValueError(f"unknown reserved bytes {case.reserved0}")
    if case.reserved0 != "spare" and case.layer_switch[0]:
        raise ValueError("ring 0 has junk or an unmapped SAVE only without layer switching")
    if case.abort_ring not in ("0", "1", "both"):
        raise ValueError("the aborted ring is 0, 1 or both")
    if case.ring1_doorbell_on is not None and not case.ring1_jobs:
        raise ValueError("a ring 1 doorbell needs ring 1 jobs")
    if case.layer_switch_write is not None and (
            len(case.jobs) != 1 or len(case.ring1_jobs) != 1 or aborted or case.axi_error):
        raise ValueError("a LAYER_SWITCH write in mid-job needs one job on each ring and no "
                         "fault or ABORT")
    models1 = [case.ring1_models[index % len(case.ring1_models)]
               for index in range(len(case.ring1_jobs))]
    if any(name not in ("shared", "own") for name in models1):
        raise ValueError("a ring 1 job runs the shared model or ring 1's own")
    if "own" in models1 and case.ring1_image is None:
        raise ValueError("ring 1's own model needs its image options")
    if "shared" in models1 and case.image.bad_trit is not None:
        raise ValueError("a bad trit in the image of ring 0 hits the ring 1 jobs that share it")
    if case.ring1_image is not None and case.ring1_image.bad_trit is not None and \
            models1.count("own") > 1:
        raise ValueError("a bad trit in ring 1's own model leaves no clean job after it, "
                         "give the later ring 1 jobs the shared model")
    if case.overlap or case.reader_ring is not None or case.reader_after:
        _check_sharing(case, aborted)
    rings = {0: case.jobs, 1: case.ring1_jobs}
    for ring in aborted_rings(case):
        if len(rings[ring]) < 2:
            raise ValueError(f"the aborted ring {ring} needs a second job to run after it")
    if case.axi_error:
        if case.axi_error_on not in FAULT_KINDS:
            raise ValueError(f"unknown fault place {case.axi_error_on}")
        if len(rings[case.fault_ring]) < 2:
            raise ValueError("the faulting ring needs a second job to run after the fault")
        victim_own = models1[0] == "own" if case.fault_ring else "shared" not in models1
        if case.axi_error_on in IMAGE_FAULTS and not victim_own:
            raise ValueError("a fault on image reads needs a model that only the faulting ring "
                             "runs")
        if aborted:
            raise ValueError("a case takes a bus error or an ABORT, not both")


def _check_sharing(case, aborted):
    if not case.jobs or not case.ring1_jobs:
        raise ValueError("buffers shared between the rings need jobs on both rings")
    if aborted or case.axi_error or case.layer_switch_write is not None:
        raise ValueError("shared buffers go without faults, ABORT or LAYER_SWITCH writes")
    if case.overlap and case.reader_ring is not None:
        raise ValueError("a case lays buffers over each other or lets one ring read the other's "
                         "tokens, not both")
    if any(kind not in OVERLAP_KINDS for kind in case.overlap):
        raise ValueError(f"overlaps are of {', '.join(OVERLAP_KINDS)}")
    if case.reader_after and case.reader_ring is None:
        raise ValueError("a reader that waits for the writer needs --reader-ring")
    if case.reader_ring not in (None, 0, 1):
        raise ValueError("the reader is ring 0 or ring 1")
    if case.reader_after and (case.ring1_doorbell or case.ring1_doorbell_on is not None):
        raise ValueError("the reader's doorbell waits for the writer's completion, so the "
                         "doorbell options do not apply")


def _overlaps(memory, start, size):
    return any(base < start + size and start < base + len(data)
               for base, data in memory.regions.items())


def place_reserved(case, placed, memory):
    """Bytes 40-47 of ring 0 jobs without layer switching. Returns errors.txt lines.

    Junk is drawn until its save span misses every region. An unmapped SAVE
    gets DECERR on reads and writes of its whole span, so any touch shows as a
    bus error as well as in the testbench's own check.
    """
    errors = []
    if case.reserved0 == "spare":
        return errors
    rng = np.random.default_rng(case.image.seed * 7919 + 17)
    for job in ring_jobs(placed, 0):
        d = job.descriptor
        size = d.C * SAVE_ROW_BYTES_PER_HEAD * job.model.shape.H
        d.reserved = int(rng.integers(0, 1 << 32))
        if case.reserved0 == "junk":
            while True:
                save = int(rng.integers(0, 1 << 32))
                start = save & ~0xF
                if start + size <= 1 << 32 and not _overlaps(memory, start, size):
                    break
            d.save = save
            continue
        # each job gets a span of its own past the spans of the jobs before it
        step = align(size, PAGE) + PAGE
        offset = step * (len(errors) // 2)
        for candidate in UNMAPPED_BASES:
            base = candidate + offset
            if base + size <= 1 << 32 and not _overlaps(memory, base, size):
                break
        else:
            raise ValueError("no unmapped span for SAVE")
        d.save = base | 0x7
        errors += [f"DECERR {base:08X} {base + size - 1:08X} R",
                   f"DECERR {base:08X} {base + size - 1:08X} W"]
    return errors


# buffers shared between the rings

def _share(job, spans, loose):
    """Spans of a job whose data the other ring may change, and whether its results follow."""
    job.free_spans = getattr(job, "free_spans", []) + spans
    job.shared_loose = getattr(job, "shared_loose", False) or loose


def _sequence(writer, reader, memory, allocator):
    """The reader's prompt is the writer's whole sequence, in one token buffer.

    The tokens the writer will write start as valid IDs rather than the fill,
    so a reader taken early reads tokens below V whichever bytes it sees.
    """
    w, r = writer.descriptor, reader.descriptor
    if w.mode == SCORING:
        raise ValueError("the writer is a generation job")
    if r.V < w.V:
        raise ValueError("the reader's V must hold every token of the writer")
    length = w.P + w.N
    count = r.N if r.mode != SCORING else 0
    prompt = memory.read(w.tokens, 2 * w.P)
    base = allocator.take(2 * (length + count) + LINE, TOKEN_FILL)
    filler = b"".join(prompt[2 * (k % w.P):2 * (k % w.P) + 2] for k in range(w.N))
    memory.write(base, prompt + filler)
    w.tokens = r.tokens = base
    writer.buffers["tokens"] = reader.buffers["tokens"] = base
    r.P = length
    reader.sizes.update(prompt=length, tokens=2 * (length + count), room=2 * (length + count))
    if r.mode == SCORING:
        rows = length - 1
        r.logits = reader.buffers["logits"] = allocator.take(4 * r.V * rows, LOGIT_FILL)
        reader.sizes["logits"] = 4 * r.V * rows


def _lay_over(kind, first, second):
    """Point a buffer of the second job at the same buffer of the first."""
    a, b = first.descriptor, second.descriptor
    if kind == "tokens":
        if SCORING in (a.mode, b.mode) or a.V != b.V or b.N > a.N:
            raise ValueError("shared tokens need two generation jobs of one V, the second "
                             "with N at most that of the first")
        b.tokens, b.P = a.tokens, a.P
        second.buffers["tokens"] = a.tokens
        second.sizes.update(prompt=a.P, tokens=2 * (a.P + b.N), room=2 * (a.P + b.N))
        spans = [(a.tokens + 2 * a.P, 2 * b.N)]
        loose = True
    elif kind == "logits":
        if not 0 < second.sizes["logits"] <= first.sizes["logits"]:
            raise ValueError("shared logits need the second job's rows to fit the first's buffer")
        b.logits = second.buffers["logits"] = a.logits
        spans = [(a.logits, second.sizes["logits"])]
        loose = False
    elif kind == "kv":
        if not 0 < second.sizes["kv"] <= first.sizes["kv"]:
            raise ValueError("shared K/V records need KV_EN on both jobs and the second buffer "
                             "no larger than the first")
        b.kv = second.buffers["kv"] = a.kv
        spans = [(a.kv, first.sizes["kv"])]
        loose = True
    else:
        if not first.layer_switch or not second.layer_switch or \
                first.sizes["save"] != second.sizes["save"]:
            raise ValueError("shared save areas need layer switching on both rings and one size")
        b.save = first.buffers["save"] | (b.save & 0xF)
        second.buffers["save"] = first.buffers["save"]
        spans = [(first.buffers["save"], first.sizes["save"])]
        loose = True
    for job in (first, second):
        _share(job, spans, loose)


def share_buffers(case, placed, memory, allocator):
    if case.reader_ring is not None:
        reader = ring_jobs(placed, case.reader_ring)[0]
        writer = ring_jobs(placed, 1 - case.reader_ring)[0]
        _sequence(writer, reader, memory, allocator)
        reader.reads_from = writer
        _share(reader, [], not case.reader_after)
    for kind in case.overlap:
        _lay_over(kind, ring_jobs(placed, 0)[0], ring_jobs(placed, 1)[0])


def run_order(case, placed):
    """Ring order, except that a reader runs after the job whose tokens it reads."""
    readers = [job for job in placed if getattr(job, "reads_from", None) is not None]
    order = [job for job in placed if job not in readers]
    for reader in readers:
        order.insert(order.index(reader.reads_from) + 1, reader)
    return order


def _free_steps(job):
    """Fewest and most invocations of a job whose data the other ring may change.

    Its tokens can differ from the model's, so generation may end on EOS at
    any step. Scoring runs every window whatever the data.
    """
    d = job.descriptor
    if d.mode == SCORING:
        steps = [Step(start=start, end=end, head_rows=end - start - first)
                 for start, end, first in scoring_windows(d.P, d.C)]
        return steps, steps
    steps = [Step(start=d.P + k - min(d.P + k, d.C), end=d.P + k) for k in range(d.N)]
    return steps[:1], steps


def _loosen(job):
    """Code and SCORED exact, GENERATED in its range, tokens and logits left free."""
    d = job.descriptor
    clean = job.result
    job.loose += [(d.logits, job.sizes["logits"]),
                  (d.tokens + 2 * d.P, job.sizes["tokens"] - 2 * d.P)]
    if d.mode == SCORING:
        job.bounds = ((0, 0), (clean.status.scored, clean.status.scored))
    else:
        job.status_mask = (WORD_MASK, 0, WORD_MASK, WORD_MASK)
        job.bounds = ((1, d.N), (0, 0))
    if clean.status.code != OK:
        raise ValueError("a job whose data the other ring changes must still end OK in the model")


def _shared_results(placed):
    for job in placed:
        if getattr(job, "shared_loose", False):
            _loosen(job)
            job.work = _free_steps(job)[1]
        job.loose += getattr(job, "free_spans", [])


def busy_meta(meta, placed):
    """CNT_BUSY bounds once a job faults or its data depends on the other ring.

    A faulting job adds at most the invocations it started, and a job whose
    tokens the other ring may change runs between one step and all of them.
    The testbench then takes the range as it is, where an aborted job that
    ended OK after all would count whole.
    """
    faults = [job for job in placed
              if job.result.status.code not in (OK, BAD_DESCRIPTOR, ABORTED)]
    shared = [job for job in placed if getattr(job, "shared_loose", False)]
    if not faults and not shared:
        return
    low = high = 0
    for job in placed:
        code = job.result.status.code
        if job in shared:
            fewest, most = _free_steps(job)
            low += _busy_cycles(job, fewest)
            high += _busy_cycles(job, most)
        elif code == OK:
            low += _busy_cycles(job)
            high += _busy_cycles(job)
        elif code == ABORTED:
            high += _busy_cycles(job, job.clean.steps)
        elif code != BAD_DESCRIPTOR:
            high += _busy_cycles(job, job.work)
    meta.pop("busy_cycles", None)
    meta.update(busy_cycles_min=low, busy_cycles_max=high, busy_range=1)


def write_free(case, placed, out_dir):
    """free.txt for the testbench, and no K/V line rule inside a free span.

    FREE gives bytes whose content the other ring may change, LOOSE a job
    whose tokens, logits and K/V records may differ from its run alone.
    """
    path = os.path.join(out_dir, "free.txt")
    spans = {span for job in placed for span in getattr(job, "free_spans", [])}
    loose = [job for job in placed if getattr(job, "shared_loose", False)]
    spans |= {(job.buffers["kv"], job.sizes["kv"]) for job in loose if job.sizes["kv"]}
    if not spans and not loose:
        if os.path.exists(path):
            os.remove(path)
        return
    lines = ["# FREE first last, LOOSE ring slot"]
    lines += [f"FREE {start:08X} {start + size - 1:08X}" for start, size in sorted(spans) if size]
    lines += [f"LOOSE {job.ring} {job.slot}" for job in loose]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    kv_path = os.path.join(out_dir, "kv_expect.hex")
    kept = []
    for text in open(kv_path).read().splitlines():
        words = text.split()
        if words and not text.startswith("#"):
            address = int(words[0], 16)
            if any(start <= address < start + size for start, size in spans):
                continue
        kept.append(text)
    with open(kv_path, "w") as handle:
        handle.write("\n".join(kept) + "\n")


# faults and aborts

def _loose(job, code, detail, detail_known=True):
    """A fault whose step the bus timing decides: code and detail exact, counts in a range."""
    clean = job.result
    d = job.descriptor
    job.work = list(clean.steps)
    job.result = JobResult(status=Status(code, detail=detail if detail_known else 0))
    job.loose += [(d.logits, job.sizes["logits"]),
                  (d.tokens + 2 * d.P, job.sizes["tokens"] - 2 * d.P)]
    job.status_mask = (WORD_MASK, 0, 0, WORD_MASK if detail_known else 0)
    job.bounds = ((0, clean.status.generated), (0, clean.status.scored))


def _first_step(job, code, address):
    """A fault in the first step before any write: only the code and the address."""
    job.work = job.result.steps[:1]
    job.result = JobResult(status=Status(code, detail=address))


def _error_line(kind, first, last, direction, skip):
    line = f"{kind.upper()} {first:08X} {last:08X} {direction} 1"
    return line + (f" {skip}" if skip else "")


def _inject_fault(case, victim):
    """One bus error on the victim's own traffic. Returns the errors.txt lines.

    Each error covers one line that only the victim's job touches, answers
    one burst and then expires, so the next job of the ring reads and writes
    the same places cleanly. Bursts never cross 4 KiB, so the burst that
    touches a page boundary or the first line of a buffer starts there, and
    DETAIL is that address. With --axi-error-skip the error waits for a later
    burst on the same line (a table reload or a later restore), and the counts
    are left to the bus.
    """
    code = AXI_CODES[case.axi_error]
    d = victim.descriptor
    skip = case.axi_error_skip
    place = case.axi_error_on
    if victim.result.status.code != OK:
        raise ValueError("the job that takes the bus error must otherwise end OK")
    sections = layout(victim.model.shape)

    if place == "status":
        address = victim.ring_base + SLOT_BYTES * victim.slot + STATUS_OFFSET
        victim.status_failed = True
        return [_error_line(case.axi_error, address, address + LINE - 1, "W", 0)]
    if place == "write":
        row_error = _score_row_error if d.mode == SCORING else _step_row_error
        address = row_error(victim, code, case.axi_error_at)
        return [_error_line(case.axi_error, address, address + LINE - 1, "W", 0)]
    if place == "token":
        address = _token_write_error(victim, code, case.axi_error_at)
        return [_error_line(case.axi_error, address, address + LINE - 1, "W", 0)]

    if place == "weight":
        address, direction = _first_trit_page(victim.image_base, victim.model.shape), "R"
    elif place == "tables":
        address, direction = align(victim.image_base + sections.O_X, PAGE), "R"
    elif place == "tokens":
        if d.mode != SCORING and d.P > d.C:
            raise ValueError("a token read error needs a prompt that starts the first window")
        address, direction = d.tokens, "R"
    elif place in ("kv-write", "kv-read"):
        if not victim.sizes["kv"] or d.P >= d.C or len(victim.result.steps) < 2:
            raise ValueError("a K/V fault needs --kv, a prompt shorter than C and two steps")
        address, direction = d.kv, "W" if place == "kv-write" else "R"
    else:
        if not victim.layer_switch:
            raise ValueError("a save or restore fault needs layer switching on the ring")
        address, direction = victim.buffers["save"], "W" if place == "save" else "R"

    # the first step reads the image and the prompt before it writes anything
    if skip == 0 and place in ("weight", "tables", "tokens", "kv-write"):
        _first_step(victim, code, address)
    else:
        _loose(victim, code, address)
    return [_error_line(case.axi_error, address, address + LINE - 1, direction, skip)]


def _abort(job):
    """An aborted job: its code, a zero detail and its prompt, the rest in a range."""
    clean = job.result
    d = job.descriptor
    job.work = []
    job.result = JobResult(status=Status(ABORTED))
    job.loose += [(d.logits, job.sizes["logits"]),
                  (d.tokens + 2 * d.P, job.sizes["tokens"] - 2 * d.P)]
    job.status_mask = (WORD_MASK, 0, 0, WORD_MASK)
    job.bounds = ((0, clean.status.generated), (0, clean.status.scored))


def inject_session_faults(case, placed):
    _shared_results(placed)
    errors = []
    if case.axi_error:
        errors += _inject_fault(case, ring_jobs(placed, case.fault_ring)[0])
    for ring in aborted_rings(case):
        _abort(ring_jobs(placed, ring)[0])
    for job in placed:
        if job.work is None:
            job.work = _work(job)
    return errors


def switch_cycles(case, placed):
    """Extra wait for switches: tables, save and restore at every turn.

    A job with layer switching has a turn per layer and the head of each step,
    one without a turn per step. Each turn may cost a table reload and the
    save and restore of its window rows, each behind a memory round trip.
    """
    if not case.ring1_jobs:
        return 0
    total = 0
    for job in placed:
        shape = job.model.shape
        tables = 2 * 1025 + 2 * 16 * shape.P_ROPE + 7 * shape.L
        for step in job.work or []:
            rows = step.end - step.start
            turns = shape.L + 1 if job.layer_switch else 1
            per_turn = TABLE_CYCLES * tables + 4 * MEMORY_WAIT + 2 * rows * 5 * shape.H + 1000
            total += turns * per_turn
    return total


# host program

def _event_lines(text, placed, cycles):
    """apb.txt lines that wait for a bus event of the first job of a ring.

    [rN.]EVENT[:COUNT][:DELAY] takes the events of --abort-on and adds save
    (write bursts on the save area), restore (read bursts on it), tables (the
    COUNT-th read of the line that starts EXP, one per table load), tokens
    (reads of the token buffer) and token-write. These wait for bursts that
    touch the region, not for bursts that start in it. idle waits until the
    ring reads BUSY and PENDING at 0, which runs the two rings one after the
    other.
    """
    ring = 0
    if text.startswith("r") and "." in text and text[1].isdigit():
        ring, text = int(text[1]), text.split(".", 1)[1]
    jobs = ring_jobs(placed, ring)
    if not jobs:
        raise ValueError(f"an event of ring {ring}, which has no jobs")
    job = jobs[0]
    fields = text.split(":")
    name = fields[0]
    count = int(fields[1]) if len(fields) > 1 and fields[1] else 1
    delay = int(fields[2]) if len(fields) > 2 else 0
    d = job.descriptor
    if name == "idle":
        lines = [f"WAIT_IDLE {cycles} {ring_register(REG_STATUS, ring):03X}"]
        return lines + ([f"DELAY {delay}"] if delay else [])
    if name not in ("save", "restore", "tables", "tokens", "token-write"):
        holder = type("Trigger", (), {"abort_on": text})
        return _abort_trigger(holder, job, cycles)

    if name in ("save", "restore"):
        if not job.layer_switch:
            raise ValueError(f"{name} needs layer switching on ring {ring}")
        channel = "AW" if name == "save" else "AR"
        first, last = job.buffers["save"], job.buffers["save"] + job.sizes["save"] - 1
    elif name == "tables":
        exp = align(job.image_base + layout(job.model.shape).O_X, LINE)
        channel, first, last = "AR", exp, exp + LINE - 1
    elif name == "tokens":
        channel, first, last = "AR", d.tokens, d.tokens + 2 * d.P - 1
    else:
        channel, first, last = "AW", d.tokens + 2 * d.P, d.tokens + job.sizes["tokens"] - 1
    if count < 1:
        raise ValueError("the burst count starts at 1")
    lines = [f"WAIT_TOUCH {channel} {first:08X} {last:08X} {count} {cycles}"]
    if delay:
        lines.append(f"DELAY {delay}")
    return lines


def _irq_bits(jobs):
    bits = 0
    for job in jobs:
        code = job.result.status.code
        shift = 2 * job.ring
        if code == OK:
            bits |= IRQ_DONE << shift
        if code != OK or job.status_failed:
            bits |= IRQ_ERROR << shift
    return bits


class _Program:
    def __init__(self, case):
        self.lines = [f"# case {case.name}"]

    def write(self, address, value, error=False):
        self.lines.append(f"{'WE' if error else 'W'} {address:03X} {value:08X}")

    def read(self, address, value, mask):
        self.lines.append(f"R {address:03X} {value:08X} {mask:08X}")

    def comment(self, text):
        self.lines.append(f"# {text}")

    def irq_checks(self, jobs):
        """IRQ_STATUS of every ring, irq through each enable bit alone, then clear."""
        bits = _irq_bits(jobs)
        self.read(REG_IRQ_STATUS, bits, 0xF)
        for bit in range(4):
            self.write(REG_IRQ_ENABLE, 1 << bit)
            self.lines.append(f"IRQ {(bits >> bit) & 1}")
        self.write(REG_IRQ_ENABLE, 0xF)
        self.write(REG_IRQ_STATUS, 0xF)
        self.read(REG_IRQ_STATUS, 0, 0xF)

    def error_log(self, jobs):
        """The first error of a phase. With errors on both rings only VALID is fixed."""
        failed = [job for job in jobs if job.result.status.code != OK or job.status_failed]
        rings = {job.ring for job in failed}
        if len(rings) == 1:
            job = failed[0]
            status = job.result.status
            detail_mask = job.status_mask[3]
            value = ERR_VALID | status.code | (ERR_RING if job.status_failed else 0)
            value |= ERR_RING1 if job.ring else 0
            self.read(REG_ERR_CODE, value, 0x800003FF)
            self.read(REG_ERR_DETAIL, status.detail & detail_mask, detail_mask)
            self.read(REG_ERR_SLOT, job.slot, 0xFFFF)
        elif rings:
            self.comment("errors on both rings, either may be the first")
            self.read(REG_ERR_CODE, ERR_VALID, ERR_VALID)
        if rings:
            self.write(REG_ERR_CODE, ERR_VALID)
        self.read(REG_ERR_CODE, 0, ERR_VALID)


def pair_program(case, placed, ring_size, ring1_size, cycles):
    program = _Program(case)
    write, read = program.write, program.read
    rings = [0, 1] if case.ring1_jobs else [0]
    jobs = {ring: ring_jobs(placed, ring) for ring in rings}
    sizes = {0: ring_size, 1: ring1_size}
    bases = {0: case.ring_base, 1: case.ring1_base}
    control = {ring: CTRL_LAYER_SWITCH if case.layer_switch[ring] else 0 for ring in rings}
    stopped = aborted_rings(case)
    status_registers = " ".join(f"{ring_register(REG_STATUS, ring):03X}" for ring in rings)

    # identity and both rings
    read(REG_ID, ID_VALUE, 0xFFFFFFFF)
    read(REG_VERSION, VERSION_VALUE, 0xFFFFFFFF)
    for ring in rings:
        write(ring_register(REG_RING_BASE, ring), bases[ring])
        write(ring_register(REG_RING_SIZE, ring), sizes[ring])
        read(ring_register(REG_RING_BASE, ring), bases[ring], 0xFFFFFFFF)
        read(ring_register(REG_RING_HEAD, ring), 0, 0xFFFF)
    write(REG_IRQ_ENABLE, 0xF)
    for ring in rings:
        write(ring_register(REG_CTRL, ring), control[ring] | CTRL_ENABLE)
        read(ring_register(REG_CTRL, ring), control[ring] | CTRL_ENABLE, 0xF)

    # doorbells, ring 1 after a delay or a bus event of ring 0
    posted = {ring: 1 if ring in stopped else len(jobs[ring]) for ring in rings}
    order = [1, 0] if case.ring1_doorbell < 0 else [0, 1]
    if case.reader_after:
        order = [1 - case.reader_ring, case.reader_ring]
    order = [ring for ring in order if ring in rings]
    write(ring_register(REG_RING_TAIL, order[0]), posted[order[0]] % sizes[order[0]])
    if len(order) == 2:
        if case.reader_after:
            # the head moves past the writer's slot on its completion edge
            program.lines.append(f"WAIT_RNE {ring_register(REG_RING_HEAD, order[0]):03X} "
                                 f"{jobs[order[0]][0].slot:08X} 0000FFFF {cycles}")
        elif case.ring1_doorbell_on is not None:
            program.lines += _event_lines(case.ring1_doorbell_on, placed, cycles)
        elif case.ring1_doorbell:
            program.lines.append(f"DELAY {abs(case.ring1_doorbell)}")
        write(ring_register(REG_RING_TAIL, order[1]), posted[order[1]] % sizes[order[1]])

    # The running jobs keep the LAYER_SWITCH sampled with their slots, so the
    # testbench still checks them with the values of the case.
    if case.layer_switch_write is not None:
        program.lines += _event_lines(case.layer_switch_write, placed, cycles)
        for ring in rings:
            flipped = (control[ring] ^ CTRL_LAYER_SWITCH) | CTRL_ENABLE
            write(ring_register(REG_CTRL, ring), flipped)
            read(ring_register(REG_CTRL, ring), flipped, 0xF)

    # ABORT in one write or a write pair, BUSY low within the bound on each ring
    if stopped:
        if case.abort_on is not None:
            program.lines += _event_lines(case.abort_on, placed, cycles)
        elif case.abort_after:
            program.lines.append(f"DELAY {case.abort_after}")
        for ring in stopped:
            write(ring_register(REG_CTRL, ring), control[ring] | CTRL_ABORT)
        program.lines.append(f"WAIT_ABORT {case.abort_wait}")
        for ring in stopped:
            read(ring_register(REG_CTRL, ring), control[ring], 0xF)

    program.lines.append(f"WAIT_IDLE {cycles} {status_registers}")
    first = [job for job in placed if job.ring not in stopped or job is jobs[job.ring][0]]
    for ring in rings:
        read(ring_register(REG_RING_HEAD, ring), posted[ring] % sizes[ring], 0xFFFF)
    program.irq_checks(first)
    program.error_log(first)

    # the rest of an aborted ring after enabling it again
    if stopped:
        program.comment("the remaining jobs of the aborted rings")
        rest = [job for job in placed if job.ring in stopped and job is not jobs[job.ring][0]]
        for ring in stopped:
            write(ring_register(REG_CTRL, ring), control[ring] | CTRL_ENABLE)
            write(ring_register(REG_RING_TAIL, ring), len(jobs[ring]) % sizes[ring])
        program.lines.append(f"WAIT_IDLE {cycles} {status_registers}")
        for ring in stopped:
            read(ring_register(REG_RING_HEAD, ring), len(jobs[ring]) % sizes[ring], 0xFFFF)
        program.irq_checks(rest)
        program.error_log(rest)

    for ring in rings:
        read(ring_register(REG_STATUS, ring), 0, 0x3)
    return program.lines

