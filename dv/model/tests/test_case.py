import re

import numpy as np
import pytest

from sn_model.case import (LINE, RING_BASE, CaseSpec, JobSpec, PlacedJob, _estimate_cycles,
                           _ffn_block_rows, build_case)
from sn_model.image import REFERENCE, ImageOptions, Shape, build_image, layout
from sn_model.jobs import (BAD_TOKEN, BAD_TRIT, CUT_BUILD, FULL_BUILD, OK, SAMPLED, SLOT_BYTES,
                           Descriptor, Step, descriptor_faults, run_job)
from sn_model.model import Trace, forward, load_model

HEX_LINE = re.compile(r"^[0-9A-F]{8} [0-9A-F]{32}$")
EXPECT_LINE = re.compile(r"^[0-9A-F]{8} [0-9A-F]{32} [0-9A-F]{32}$")
APB_LINE = re.compile(r"^(# .*|WE? [0-9A-F]{3} [0-9A-F]{8}|R [0-9A-F]{3} [0-9A-F]{8} [0-9A-F]{8}"
                      r"|WAIT_IRQ \d+|WAIT_IDLE \d+|DELAY \d+)$")


class LineMemory:
    def __init__(self, path):
        self.lines = {}
        with open(path) as handle:
            for text in handle:
                assert HEX_LINE.match(text.strip()), text
                address, data = text.split()
                assert int(address, 16) % LINE == 0
                self.lines[int(address, 16)] = bytearray.fromhex(data)

    def read(self, address, length):
        out = bytearray()
        for byte in range(address, address + length):
            out.append(self.lines.get(byte - byte % LINE, bytes(LINE))[byte % LINE])
        return bytes(out)

    def write(self, address, payload):
        for offset, value in enumerate(payload):
            byte = address + offset
            line = self.lines.setdefault(byte - byte % LINE, bytearray(LINE))
            line[byte % LINE] = value


def replay(memory, slots, ring_base=RING_BASE):
    """Run every slot again from memory.hex alone and apply its writes."""
    for slot in range(slots):
        d = Descriptor.unpack(memory.read(ring_base + SLOT_BYTES * slot, 48))
        image = tokens = words = None
        if not descriptor_faults(d):
            image = memory.read(d.image, layout(d.shape).size)
            tokens = list(np.frombuffer(memory.read(d.tokens, 2 * d.P), dtype="<u2"))
            if d.mode == SAMPLED:
                words = list(np.frombuffer(memory.read(d.rand, 4 * d.N), dtype="<u4"))
        result = run_job(d, image, tokens, words=words)
        for row, values in result.logits.items():
            memory.write(d.logits + 4 * d.V * row, np.asarray(values, dtype="<i4").tobytes())
        for index, token in result.tokens.items():
            memory.write(d.tokens + 2 * index, int(token).to_bytes(2, "little"))
        memory.write(ring_base + SLOT_BYTES * slot + 48, result.status.pack())


def test_reference_case_files(tmp_path):
    jobs = [
        JobSpec(mode="greedy", prompt_length=30, N=5, kv_en=True),
        JobSpec(mode="sampled", prompt_length=5, N=3, words="boundary", prompt_index=1),
        JobSpec(mode="score", prompt_length=40, C=16),
        JobSpec(mode="greedy", overrides={"L": 0}),
        JobSpec(mode="greedy", prompt_length=9, N=2, bad_tokens={3: 192}),
    ]
    case = CaseSpec(name="round_trip", shape=REFERENCE, jobs=jobs, reg_checks=True,
                    unused_bits=0xFFFFFFFF, image=ImageOptions(seed=5, container_junk=True),
                    trace_steps=(0,))
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK, OK, 2, 3]

    memory = LineMemory(tmp_path / "memory.hex")
    initial = {address: bytes(data) for address, data in memory.lines.items()}
    replay(memory, len(jobs))

    untouched = 0
    with open(tmp_path / "expect.hex") as handle:
        for text in handle:
            assert EXPECT_LINE.match(text.strip()), text
            address, data, mask = text.split()
            address = int(address, 16)
            assert mask == "FF" * LINE
            assert memory.read(address, LINE).hex().upper() == data
            untouched += initial.get(address) == bytes.fromhex(data)
    assert untouched > 0

    with open(tmp_path / "apb.txt") as handle:
        program = handle.read().splitlines()
    assert all(APB_LINE.match(line) for line in program)
    assert "R 01C 00000005 0000FFFF" in program
    assert "R 028 80000002 800001FF" in program

    # without a fault, the counts are exact and clean.hex is the final memory
    results = [text.split() for text in (tmp_path / "results.txt").read_text().splitlines()
               if text.startswith("JOB")]
    assert [[int(word) for word in words[11:15]] for words in results] == [
        [5, 5, 0, 0], [3, 3, 0, 0], [0, 0, 39, 39], [0, 0, 0, 0], [0, 0, 0, 0]]
    with open(tmp_path / "clean.hex") as handle:
        for text in handle:
            address, data = text.split()
            assert memory.read(int(address, 16), LINE).hex().upper() == data

    meta = dict(line.split("=", 1) for line in (tmp_path / "meta.txt").read_text().splitlines())
    assert meta["codes"] == "1,1,1,2,3"
    assert (tmp_path / "trace.txt").stat().st_size > 0


def test_high_addresses(tmp_path):
    jobs = [JobSpec(mode="greedy", prompt_length=6, N=2, kv_en=True),
            JobSpec(mode="score", prompt_length=12, C=4, prompt_index=1)]
    case = CaseSpec(name="high", shape=Shape(1, 1, 48, 68, 8, 8), jobs=jobs,
                    ring_base=0xFFFFFF40, data_base=0x80000000)
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK]
    assert all(address >= 0x80000000 for job in placed for address in job.buffers.values())

    memory = LineMemory(tmp_path / "memory.hex")
    replay(memory, len(jobs), ring_base=0xFFFFFF40)
    with open(tmp_path / "expect.hex") as handle:
        lines = [text.split() for text in handle]
    assert {"FFFFFF70", "FFFFFFB0"} <= {address for address, _, _ in lines}
    for address, data, _ in lines:
        assert memory.read(int(address, 16), LINE).hex().upper() == data
    assert "W 010 FFFFFF40" in (tmp_path / "apb.txt").read_text().splitlines()


def test_skipped_slots(tmp_path):
    case = CaseSpec(name="skip", shape=Shape(1, 1, 48, 68, 8, 8), skip_slots=3,
                    jobs=[JobSpec(mode="greedy", prompt_length=4, N=1)])
    placed = build_case(case, tmp_path)
    assert placed[0].slot == 3
    expect = {text.split()[0]: text.split()[1] for text in open(tmp_path / "expect.hex")}
    for slot in range(3):
        assert expect[f"{RING_BASE + SLOT_BYTES * slot + 48:08X}"] == "02" + "00" * 15
    program = (tmp_path / "apb.txt").read_text().splitlines()
    assert program.index("W 018 00000003") < program.index("W 018 00000004")
    assert "R 01C 00000004 0000FFFF" in program


def test_chain_reads_the_sequence_before(tmp_path):
    jobs = [JobSpec(mode="greedy", prompt_length=4, N=3),
            JobSpec(mode="sampled", prompt_length=4, N=3, prompt_index=1),
            JobSpec(mode="greedy", prompt_length=4, N=3, prompt_index=2)]
    case = CaseSpec(name="chain", shape=Shape(2, 1, 48, 68, 8, 8), jobs=jobs, chain=True,
                    image=ImageOptions(seed=324))
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK, OK]
    assert [job.descriptor.P for job in placed] == [4, 7, 10]
    assert len({job.buffers["tokens"] for job in placed}) == 1
    assert len({job.buffers["logits"] for job in placed}) == 1

    # the slots run again from memory.hex alone, in ring order
    memory = LineMemory(tmp_path / "memory.hex")
    replay(memory, len(jobs))
    with open(tmp_path / "expect.hex") as handle:
        lines = [text.split() for text in handle]
    for address, data, _ in lines:
        assert memory.read(int(address, 16), LINE).hex().upper() == data
    last = placed[-1]
    rows = 4 * last.descriptor.V * 3
    assert memory.read(last.buffers["logits"], rows) == b"".join(
        np.asarray(last.result.logits[row], dtype="<i4").tobytes() for row in range(3))



def test_kv_lines_cover_the_buffer(tmp_path):
    shape = Shape(2, 1, 48, 68, 8, 8)
    jobs = [JobSpec(mode="greedy", prompt_length=3, N=7, kv_en=True),
            JobSpec(mode="greedy", prompt_length=9, N=2, kv_en=True, prompt_index=1)]
    placed = build_case(CaseSpec(name="kv", shape=shape, jobs=jobs), tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK]
    memory = LineMemory(tmp_path / "memory.hex")
    lines = {}
    kinds = {}
    for text in open(tmp_path / "kv_expect.hex"):
        if text.startswith("#"):
            continue
        address, data, mask, kind = text.split()
        lines[int(address, 16)] = (bytes.fromhex(data), bytes.fromhex(mask))
        kinds[int(address, 16)] = kind
    for job in placed:
        base = job.buffers["kv"]
        assert sorted(a for a in lines if base <= a < base + job.sizes["kv"]) == \
            list(range(base, base + job.sizes["kv"], LINE))

    # The first job spills positions 0 to 6 over its steps, and one pass over
    # the first seven tokens gives every record. Position 7 is never spilled.
    meta = dict(line.split("=", 1) for line in (tmp_path / "meta.txt").read_text().splitlines())
    image = memory.read(int(meta["image_base"], 16), int(meta["image_bytes"]))
    first = placed[0]
    sequence = [int(t) for t in np.frombuffer(memory.read(first.buffers["tokens"], 6), "<u2")]
    sequence += [first.result.tokens[3 + k] for k in range(4)]
    trace = Trace()
    forward(load_model(image, shape), sequence, head_rows=[6], trace=trace)
    values = {(layer, name): rows for layer, name, rows in trace.entries}
    record = 80  # 72 bytes padded to a line
    for layer in range(2):
        for position in range(8):
            address = first.buffers["kv"] + (layer * 8 + position) * record
            expected = memory.read(address, record)
            mask = b"\xff" * record
            if position < 7:
                expected = b"".join([
                    values[layer, "k_codes"][position].astype(np.int8).tobytes(),
                    values[layer, "v_codes"][position].astype(np.int8).tobytes(),
                    values[layer, "k_max"][position].astype("<u4").tobytes(),
                    values[layer, "v_max"][position].astype("<u4").tobytes()]) + bytes(8)
                mask = b"\xff" * 72 + bytes(8)
            for offset in range(0, record, LINE):
                assert lines[address + offset] == (expected[offset:offset + LINE],
                                                   mask[offset:offset + LINE])
                assert kinds[address + offset] == ("=" if position < 7 else "-")

    # the second job starts with a full window, so it spills nothing
    second = placed[1]
    for address in range(second.buffers["kv"], second.buffers["kv"] + second.sizes["kv"], LINE):
        assert lines[address] == (memory.read(address, LINE), b"\xff" * LINE)
        assert kinds[address] == "-"


def _kv_expect(path):
    lines = {}
    for text in open(path):
        if not text.startswith("#"):
            address, data, mask, kind = text.split()
            lines[int(address, 16)] = (bytes.fromhex(data), bytes.fromhex(mask), kind)
    return lines


@pytest.mark.parametrize("fault, spilled", [
    ({"bad_trit": (2, 2, 3, 1)}, 2),       # v of layer 2: layers 0 and 1
    ({"bad_trit": (1, 0, 0, 0)}, 2),       # q of layer 1: layers 0 and 1
    ({"bad_trit": (0, 1, 0, 0)}, 0),       # k of layer 0: none
    ({"bad_trit": (2, 6, 31, 47)}, 3),     # down of the last layer: all
    ({"bad_token": 4}, 0),                 # found in the embed, before layer 0
])
def test_kv_lines_after_a_fault(tmp_path, fault, spilled):
    shape = Shape(3, 1, 48, 68, 8, 8)
    bad_tokens = {fault["bad_token"]: 68} if "bad_token" in fault else {}
    case = CaseSpec(name="kv_fault", shape=shape,
                    image=ImageOptions(seed=5, bad_trit=fault.get("bad_trit")),
                    jobs=[JobSpec(mode="greedy", prompt_length=6, N=3, kv_en=True,
                                  bad_tokens=bad_tokens)])
    job = build_case(case, tmp_path)[0]
    assert job.result.status.code == (BAD_TRIT if "bad_trit" in fault else BAD_TOKEN)
    lines = _kv_expect(tmp_path / "kv_expect.hex")
    memory = LineMemory(tmp_path / "memory.hex")

    # records from a fault-free image over the six prompt tokens
    image = build_image(shape, ImageOptions(seed=5))
    prompt = np.frombuffer(memory.read(job.buffers["tokens"], 12), "<u2").tolist()
    trace = Trace()
    if spilled:
        forward(load_model(image, shape), prompt, head_rows=[5], trace=trace)
    values = {(layer, name): rows for layer, name, rows in trace.entries}

    record = 80
    for layer in range(3):
        for position in range(8):
            address = job.buffers["kv"] + (layer * 8 + position) * record
            if layer < spilled and position < 6:
                expected = b"".join([
                    values[layer, "k_codes"][position].astype(np.int8).tobytes(),
                    values[layer, "v_codes"][position].astype(np.int8).tobytes(),
                    values[layer, "k_max"][position].astype("<u4").tobytes(),
                    values[layer, "v_max"][position].astype("<u4").tobytes()]) + bytes(8)
                mask = b"\xff" * 72 + bytes(8)
                kind = "?"
            else:
                expected = memory.read(address, record)
                mask = b"\xff" * record
                kind = "-"
            for offset in range(0, record, LINE):
                assert lines[address + offset] == (expected[offset:offset + LINE],
                                                   mask[offset:offset + LINE], kind)


def test_abort_meets_end(tmp_path):
    jobs = [JobSpec(mode="greedy", prompt_length=4, N=2, prompt_index=index)
            for index in range(2)]
    case = CaseSpec(name="meets_end", shape=Shape(1, 1, 48, 68, 8, 8), jobs=jobs,
                    abort_after=15778, abort_meets_end=True)
    placed = build_case(case, tmp_path)
    victim = placed[0]
    assert victim.clean.status.code == OK
    program = (tmp_path / "apb.txt").read_text().splitlines()
    status = RING_BASE + 48

    # one branch of reads for each code the status block may hold
    start = program.index(f"OUTCOME {status:08X} 7 1")
    assert program[start - 3:start - 1] == ["WAIT_IRQ 2000", "WAIT_IDLE 2000"]
    assert "?7 R 020 00000002 00000003" in program
    assert "?7 R 028 80000007 800001FF" in program
    assert "?1 R 020 00000001 00000003" in program
    assert "?1 R 028 00000000 80000000" in program

    # the error log at the end holds the abort, or nothing
    assert program[-6:] == ["?7 R 028 80000007 800001FF", "?7 R 02C 00000000 FFFFFFFF",
                            "?7 R 030 00000000 0000FFFF", "?7 W 028 80000000",
                            "?7 R 028 00000000 80000000", "?1 R 028 00000000 80000000"]

    # the code and the counts are left to the program and the testbench
    expect = {text.split()[0]: text.split()[1:] for text in open(tmp_path / "expect.hex")}
    assert expect[f"{status:08X}"][1] == "00" * 12 + "FF" * 4
    results = [text.split() for text in (tmp_path / "results.txt").read_text().splitlines()
               if text.startswith("JOB")]
    assert [int(word) for word in results[0][11:15]] == [0, 2, 0, 0]
    meta = dict(line.split("=", 1) for line in (tmp_path / "meta.txt").read_text().splitlines())
    assert int(meta["busy_cycles_max"]) > int(meta["busy_cycles_min"])

    # only a job that would end OK can meet its end
    faulty = CaseSpec(name="meets_end_fault", shape=Shape(1, 1, 48, 68, 8, 8),
                      jobs=[JobSpec(mode="greedy", prompt_length=4, N=2, bad_tokens={1: 68}),
                            JobSpec(mode="greedy", prompt_length=4, N=2, prompt_index=1)],
                      abort_after=100, abort_meets_end=True)
    with pytest.raises(ValueError):
        build_case(faulty, tmp_path / "fault")


def test_wait_estimate_counts_layers_and_ffn_blocks():
    assert _ffn_block_rows(FULL_BUILD) == 64
    assert _ffn_block_rows(CUT_BUILD) == 9

    def estimate(shape, capacity):
        d = Descriptor(mode=0, L=shape.L, H=shape.H, F=shape.F, V=shape.V, C=shape.C,
                       P_ROPE=shape.P_ROPE, P=20, N=1, image=0, tokens=0, logits=0)
        job = PlacedJob(spec=JobSpec(), descriptor=d, slot=0, buffers={}, sizes={},
                        work=[Step(start=0, end=20)])
        return _estimate_cycles(job, shape, capacity)

    # every layer adds its waits and vector passes, and 9-row FFN blocks add more
    shallow, deep = Shape(2, 1, 144, 356, 20, 24), Shape(11, 1, 144, 356, 20, 24)
    assert estimate(deep, FULL_BUILD) - estimate(shallow, FULL_BUILD) > 9 * 20 * 300
    assert estimate(deep, CUT_BUILD) > estimate(deep, FULL_BUILD)
