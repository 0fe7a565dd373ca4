from dataclasses import replace

import numpy as np
import pytest
from test_case import LineMemory

from sn_model.batch import SequenceSpec
from sn_model.case import (LINE, RING_BASE, CaseSpec, JobSpec, _busy_cycles, _tile_products,
                           build_case)
from sn_model.image import ImageOptions, Shape, build_image, layout
from sn_model.jobs import (AXI_DECERR, AXI_SLVERR, BAD_DESCRIPTOR, BAD_TOKEN, BAD_TRIT,
                           BATCH_GREEDY, BATCH_SAMPLED, CUT_BUILD, GREEDY, OK, SAMPLED,
                           SEQUENCE_BLOCK_BYTES, SLOT_BYTES, Descriptor, SequenceBlock, Status,
                           batch_steps, descriptor_faults, run_batch, run_job, xorshift_words)

SMALL = Shape(L=2, H=1, F=48, V=68, C=8, P_ROPE=8)


def batch_descriptor(shape, mode=BATCH_GREEDY, P=5, N=3, **changes):
    d = Descriptor(mode=mode, L=shape.L, H=shape.H, F=shape.F, V=shape.V, C=shape.C,
                   P_ROPE=shape.P_ROPE, P=P, N=N, image=0x10000, tokens=0x2000, logits=0x4000,
                   kv=0x8000, rand=0x9000, reserved=0xA000)
    return replace(d, **changes)


def block(P=7, N=4, **changes):
    return replace(SequenceBlock(P=P, N=N, tokens=0x3000, logits=0x5000, kv=0xC000,
                                 rand=0xD000, reserved=b"\xa5" * 12), **changes)


def alone(d, seq1, sequence):
    """A sequence of a batched job run as the single-sequence job it must equal."""
    mode = GREEDY if d.mode == BATCH_GREEDY else SAMPLED
    single = replace(d, mode=mode, reserved=None)
    if sequence == 1:
        single = replace(single, P=seq1.P, N=seq1.N, tokens=seq1.tokens, logits=seq1.logits,
                         kv=seq1.kv, rand=seq1.rand)
    return single


@pytest.fixture(scope="module")
def small_image():
    return build_image(SMALL, ImageOptions(seed=164))


def prompt(seed, length, V=68):
    return [int(t) for t in np.random.default_rng(seed).integers(0, V, length)]


def test_block_packs_its_fields():
    seq1 = block(P=0x1234, N=0xFEDC)
    data = seq1.pack()
    assert len(data) == SEQUENCE_BLOCK_BYTES
    assert data[:4] == bytes.fromhex("3412DCFE")
    assert SequenceBlock.unpack(data) == seq1


def test_status_halves_and_source():
    status = Status(BAD_TOKEN, generated=3, generated1=0x1FFFF, detail=9, source=2)
    words = np.frombuffer(status.pack(), dtype="<u4").tolist()
    assert words == [0x203, 0xFFFF0003, 0, 9]

    # modes 0 to 2 keep bits 31:8 of CODE and the whole GENERATED word
    assert np.frombuffer(Status(OK, generated=70000).pack(), dtype="<u4").tolist()[:2] == \
        [1, 70000]


@pytest.mark.parametrize("mode", [BATCH_GREEDY, BATCH_SAMPLED])
@pytest.mark.parametrize("kv_en", [0, 1])
def test_batch_equals_sequences_alone(small_image, mode, kv_en):
    d = batch_descriptor(SMALL, mode=mode, P=5, N=6, kv_en=kv_en)
    seq1 = block(P=11, N=3)
    prompts = (prompt(1, 5), prompt(2, 11))
    words = (xorshift_words(0, 6), xorshift_words(50, 3)) if mode == BATCH_SAMPLED else \
        (None, None)
    first, second = run_batch(d, seq1, small_image, prompts, words=words)
    assert first.status is second.status

    for number, (result, sequence, source) in enumerate(zip((first, second), prompts, words)):
        single = alone(d, seq1, number)
        own = run_job(single, small_image, sequence, words=source)
        assert own.tokens == result.tokens
        assert sorted(own.logits) == sorted(result.logits)
        for row in own.logits:
            assert np.array_equal(own.logits[row], result.logits[row])
        assert [(step.start, step.end) for step in own.steps] == \
            [(step.start, step.end) for step in result.steps]
    assert first.status == Status(OK, generated=len(first.tokens), generated1=len(second.tokens))


def test_drop_out_on_eos(small_image):
    # With seed 164, sequence 0 writes EOS in step 2 and the other goes on to N
    d = batch_descriptor(SMALL, P=5, N=6)
    seq1 = block(P=5, N=6)
    prompts = ([18, 25, 11, 62, 3], prompt(3, 5))
    first, second = run_batch(d, seq1, small_image, prompts)
    assert [first.tokens[k] for k in sorted(first.tokens)][-1] == 2
    assert len(first.steps) == 3 and len(second.steps) == 6
    assert batch_steps((first, second)) == [(0, [0, 1]), (1, [0, 1]), (2, [0, 1]), (3, [1]),
                                           (4, [1]), (5, [1])]
    assert first.status.pack()[4:8] == bytes.fromhex("03000600")


def test_bad_token_names_its_sequence(small_image):
    d = batch_descriptor(SMALL, P=5, N=2)
    seq1 = block(P=12, N=2)
    good = (prompt(4, 5), prompt(5, 12))

    # only the window of sequence 1 is read, the last C = 8 of its 12 tokens
    early = list(good[1])
    early[3] = 68
    assert run_batch(d, seq1, small_image, (good[0], early))[0].status.code == OK

    for bad0, bad1, expected in ((2, None, (1, 2)), (None, 6, (2, 6)), (4, 9, (1, 4))):
        prompts = [list(good[0]), list(good[1])]
        if bad0 is not None:
            prompts[0][bad0] = 68
        if bad1 is not None:
            prompts[1][bad1] = 0xFFFF
        first, second = run_batch(d, seq1, small_image, prompts)
        assert first.status == Status(BAD_TOKEN, detail=expected[1], source=expected[0],
                                      generated1=0)
        assert not first.logits and not second.logits and not second.tokens
        assert first.status.pack()[:4] == bytes([3, expected[0], 0, 0])


def test_bad_trit_is_shared():
    image = build_image(SMALL, ImageOptions(seed=3, bad_trit=(1, 4, 7, 2)))
    d = batch_descriptor(SMALL, P=5, N=2)
    first, second = run_batch(d, block(), image, (prompt(6, 5), prompt(7, 7)))
    assert first.status == Status(BAD_TRIT, detail=(1 << 24) | (4 << 16) | 7, generated1=0)
    assert first.status.source == 0 and not second.tokens


def test_batch_descriptor_rules():
    d = batch_descriptor(SMALL, C=128, P_ROPE=128)
    assert descriptor_faults(d, block=block()) == []
    assert descriptor_faults(replace(d, C=130, P_ROPE=130), block=block()) == ["C"]
    assert descriptor_faults(replace(d, C=16, P_ROPE=16), CUT_BUILD, block()) == []
    assert descriptor_faults(replace(d, C=18, P_ROPE=18), CUT_BUILD, block()) == ["C"]
    # modes 0 to 2 keep the whole context capacity
    assert descriptor_faults(replace(d, mode=GREEDY, C=256, P_ROPE=256)) == []

    for changes in ({"P": 1}, {"N": 1}, {"P": 65534, "N": 1}, {"P": 1, "N": 65534}):
        assert descriptor_faults(d, block=block(**changes)) == []
    for changes in ({"P": 0}, {"N": 0}, {"P": 65535, "N": 1}):
        assert descriptor_faults(d, block=block(**changes)) == ["P_N1"]
    for name, offset in (("tokens", 2), ("logits", 4), ("kv", 1), ("rand", 8)):
        seq1 = block()
        setattr(seq1, name, getattr(seq1, name) + offset)
        assert descriptor_faults(d, block=seq1) == ["address1"]

    # a misaligned SEQ1 is rejected before its block is read
    assert descriptor_faults(replace(d, reserved=0xA008), block=block(P=0)) == ["SEQ1"]
    for mode in (5, 255):
        assert descriptor_faults(replace(d, mode=mode), block=block()) == ["mode"]

    result = run_batch(replace(d, reserved=0xA004), None, b"", ([], []))
    assert result[0].status == Status(BAD_DESCRIPTOR, generated1=0)
    with pytest.raises(ValueError):
        run_job(d, b"", [])


def batched_case(name, **changes):
    options = dict(
        name=name, shape=SMALL, image=ImageOptions(seed=164),
        jobs=[JobSpec(mode="batch-greedy", prompt_length=5, N=6, kv_en=True,
                      sequence1=SequenceSpec(prompt_length=7, N=3)),
              JobSpec(mode="batch-sampled", prompt_length=9, N=2, prompt_index=1,
                      sequence1=SequenceSpec(prompt_length=3, N=4, words="ones",
                                             prompt_index=51))])
    options.update(changes)
    return CaseSpec(**options)


def read_lines(path):
    return [text.split() for text in open(path) if text.strip() and not text.startswith("#")]


def replay_batched(memory, slots, ring_base=RING_BASE):
    """Each sequence of each slot from memory.hex alone, as the job it must equal."""
    for slot in range(slots):
        d = Descriptor.unpack(memory.read(ring_base + SLOT_BYTES * slot, 48))
        seq1 = SequenceBlock.unpack(memory.read(d.seq1, SEQUENCE_BLOCK_BYTES))
        image = memory.read(d.image, layout(d.shape).size)
        counts = []
        for number in (0, 1):
            single = alone(d, seq1, number)
            tokens = list(np.frombuffer(memory.read(single.tokens, 2 * single.P), dtype="<u2"))
            words = None
            if single.mode == SAMPLED:
                words = list(np.frombuffer(memory.read(single.rand, 4 * single.N), dtype="<u4"))
            result = run_job(single, image, tokens, words=words)
            for row, values in result.logits.items():
                memory.write(single.logits + 4 * d.V * row,
                             np.asarray(values, dtype="<i4").tobytes())
            for index, token in result.tokens.items():
                memory.write(single.tokens + 2 * index, int(token).to_bytes(2, "little"))
            counts.append(result.status.generated)
        status = Status(OK, generated=counts[0], generated1=counts[1])
        memory.write(ring_base + SLOT_BYTES * slot + 48, status.pack())


def test_batched_case_replays(tmp_path):
    placed = build_case(batched_case("replay"), tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK]

    # every expected line follows from memory.hex and the model run per sequence
    memory = LineMemory(tmp_path / "memory.hex")
    replay_batched(memory, 2)
    for address, data, mask in read_lines(tmp_path / "expect.hex"):
        actual = memory.read(int(address, 16), LINE)
        masked = bytes(a & b for a, b in zip(actual, bytes.fromhex(mask)))
        assert masked.hex().upper() == data, address

    # one JOB line per sequence, with its own count and sequence 1's steps on sequence 0
    jobs = [words for words in read_lines(tmp_path / "results.txt") if words[0] == "JOB"]
    assert len(jobs) == 4 and all(len(words) == 33 for words in jobs)
    first, second = placed[0], placed[0].sequence1
    assert jobs[0][31:] == ["0", str(len(second.result.steps))] and jobs[1][31:] == ["1", "0"]
    assert int(jobs[1][3], 16) == second.buffers["tokens"] == placed[0].block.tokens
    assert jobs[1][11:13] == [str(len(second.result.tokens))] * 2

    # CNT_BUSY counts every row of both sequences
    meta = dict(line.split("=", 1) for line in (tmp_path / "meta.txt").read_text().splitlines())
    rows = 0
    for job in (placed[0], placed[0].sequence1, placed[1], placed[1].sequence1):
        d = job.descriptor
        for k, step in enumerate(job.result.steps):
            cached = d.kv_en and k > 0 and step.end <= d.C
            rows += 1 if cached else step.end - step.start
    assert int(meta["busy_cycles"]) == rows * SMALL.L * _tile_products(SMALL)
    assert int(meta["busy_cycles"]) == sum(_busy_cycles(job) for job in
                                           (first, second, placed[1], placed[1].sequence1))

    # the random words of both sequences are in memory, ones for sequence 1
    d1 = placed[1].sequence1.descriptor
    assert memory.read(d1.rand, 16) == b"\xff" * 16
    first_word = xorshift_words(1, 1)[0].to_bytes(4, "little")
    assert memory.read(placed[1].descriptor.rand, 4) == first_word

    # both K/V buffers are listed, each with its own records
    kv = (tmp_path / "kv_expect.hex").read_text()
    for job in (first, second):
        assert f"K/V buffer {job.buffers['kv']:08X}" in kv


def test_block_beside_unbatched_job(tmp_path):
    case = CaseSpec(name="scoring", shape=SMALL, image=ImageOptions(seed=2),
                    jobs=[JobSpec(mode="score", prompt_length=12, sequence1=SequenceSpec())])
    placed = build_case(case, tmp_path)
    job = placed[0]
    assert job.sequence1 is None and job.result.status == Status(OK, scored=11)
    assert job.descriptor.reserved == job.buffers["block"]
    expect = {int(words[0], 16) for words in read_lines(tmp_path / "expect.hex")}
    assert job.buffers["block"] in expect
    assert all(len(words) == 31 for words in read_lines(tmp_path / "results.txt")
               if words[0] == "JOB")


def status_words(folder, slot=0):
    memory = {int(words[0], 16): (words[1], words[2])
              for words in read_lines(folder / "expect.hex")}
    data, mask = memory[RING_BASE + SLOT_BYTES * slot + 48]
    return (np.frombuffer(bytes.fromhex(data), dtype="<u4").tolist(),
            np.frombuffer(bytes.fromhex(mask), dtype="<u4").tolist())


def job_bounds(folder):
    return [tuple(int(word) for word in words[11:13])
            for words in read_lines(folder / "results.txt") if words[0] == "JOB"]


@pytest.mark.parametrize("place,sequence,code,source", [
    ("tokens", 1, AXI_SLVERR, 2), ("kv-write", 0, AXI_DECERR, 1), ("weight", 0, AXI_SLVERR, 0),
    ("tables", 1, AXI_DECERR, 0), ("norm", 0, AXI_DECERR, 0), ("embed", 1, AXI_SLVERR, 2)])
def test_first_step_faults(tmp_path, place, sequence, code, source):
    case = batched_case(place, axi_error="slverr" if code == AXI_SLVERR else "decerr",
                        axi_error_on=place, axi_error_seq=sequence, skew=0x500)
    placed = build_case(case, tmp_path)
    job = placed[0]
    (word, generated, _, detail), mask = status_words(tmp_path)
    assert word == code | source << 8 and mask[0] == 0xFFFFFFFF
    assert generated == 0 and mask[1] == 0xFFFFFFFF and mask[3] == 0xFFFFFFFF
    assert job_bounds(tmp_path)[:2] == [(0, 0), (0, 0)]
    assert placed[1].result.status.code == OK
    errors = (tmp_path / "errors.txt").read_text().split()
    assert int(errors[1], 16) == detail
    if place in ("tokens", "kv-write"):
        target = (job, job.sequence1)[sequence]
        assert detail == target.buffers[place.split("-")[0]]
    meta = dict(line.split("=", 1) for line in (tmp_path / "meta.txt").read_text().splitlines())
    assert int(meta["busy_cycles_min"]) < int(meta["busy_cycles_max"])


def test_e8_fault_misses_every_window_row(tmp_path):
    case = batched_case("e8", shape=Shape(2, 1, 48, 1000, 8, 8), axi_error="decerr",
                        axi_error_on="e8")
    placed = build_case(case, tmp_path)
    (word, generated, _, detail), _ = status_words(tmp_path)
    assert (word, generated) == (AXI_DECERR, 0) and detail % 4096 == 0
    d = placed[0].descriptor
    token = (detail - d.image - layout(d.shape).O_E) // d.shape.D
    memory = LineMemory(tmp_path / "memory.hex")
    for job in (placed[0], placed[0].sequence1):
        single = job.descriptor
        prompt = np.frombuffer(memory.read(single.tokens, 2 * single.P), dtype="<u2").tolist()
        assert token not in prompt[max(0, single.P - single.C):]
        # the head may have written part of each first row before the error
        assert (single.logits, 4 * d.V) in job.loose


def test_write_faults_keep_each_half(tmp_path):
    # the token of sequence 1 in step 1 fails, so sequence 0 wrote its own first
    case = batched_case("token", axi_error="slverr", axi_error_on="token", axi_error_seq=1,
                        axi_error_at=1, jobs=[
                            JobSpec(mode="batch-greedy", prompt_length=5, N=4,
                                    sequence1=SequenceSpec(prompt_length=7, N=3)),
                            JobSpec(mode="batch-greedy", prompt_length=4, N=2, prompt_index=1,
                                    sequence1=SequenceSpec(prompt_length=4, N=2))])
    placed = build_case(case, tmp_path)
    (word, generated, _, _), mask = status_words(tmp_path)
    assert word == AXI_SLVERR | 2 << 8 and generated == 2 | 1 << 16
    assert mask[1] == 0xFFFFFFFF
    assert job_bounds(tmp_path)[:2] == [(2, 2), (1, 1)]

    # a logits row of sequence 0 fails in step 2, and either token of the step may follow
    case = replace(case, name="write", axi_error_on="write", axi_error_seq=0, axi_error_at=2)
    placed = build_case(case, tmp_path / "write")
    (word, generated, _, _), mask = status_words(tmp_path / "write")
    assert word == AXI_SLVERR | 1 << 8 and mask[1] == 0
    assert job_bounds(tmp_path / "write")[:2] == [(2, 3), (2, 3)]
    assert placed[1].result.status.code == OK


def test_fetch_error_on_the_block(tmp_path):
    case = batched_case("block", axi_error="decerr", axi_error_on="block")
    placed = build_case(case, tmp_path)
    (word, generated, scored, detail), _ = status_words(tmp_path)
    assert (word, generated, scored, detail) == (AXI_DECERR, 0, 0, RING_BASE)
    program = (tmp_path / "apb.txt").read_text().splitlines()
    assert "R 028 80000106 800001FF" in program
    assert placed[0].fetch_failed and not (tmp_path / "kv_expect.hex").read_text().count(" =\n")

    # with SEQ1 misaligned the block is never read, and the error never taken
    misaligned = replace(case.jobs[0], sequence1=SequenceSpec(prompt_length=7, N=3, offset=8))
    build_case(replace(case, name="misaligned", jobs=[misaligned, case.jobs[1]]),
               tmp_path / "misaligned")
    (word, generated, scored, detail), _ = status_words(tmp_path / "misaligned")
    assert (word, detail) == (BAD_DESCRIPTOR, 0)


def test_abort_leaves_both_halves_open(tmp_path):
    placed = build_case(batched_case("abort", abort_on="s1.logits:2"), tmp_path)
    (word, _, _, _), mask = status_words(tmp_path)
    assert word == 7 and mask[1] == 0
    clean = [len(job.clean.tokens) for job in (placed[0], placed[0].sequence1)]
    assert job_bounds(tmp_path)[:2] == [(0, clean[0]), (0, clean[1])]
    program = (tmp_path / "apb.txt").read_text()
    logits1 = placed[0].sequence1.buffers["logits"]
    assert f"WAIT_BURST AW {logits1:08X}" in program
