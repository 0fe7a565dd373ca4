import pytest
from test_case import LineMemory, replay

from sn_model.case import LINE, RING1_BASE, RING_BASE, CaseSpec, JobSpec, build_case
from sn_model.image import ImageOptions, Shape
from sn_model.jobs import OK, SLOT_BYTES, Descriptor

SMALL = Shape(2, 1, 48, 68, 8, 8)


def rings(name, ring0=("greedy", "greedy"), ring1=("greedy", "greedy"), **changes):
    jobs = [JobSpec(mode=mode, prompt_length=5, N=3, prompt_index=index)
            for index, mode in enumerate(ring0)]
    jobs1 = [JobSpec(mode=mode, prompt_length=4, N=3, prompt_index=100 + index)
             for index, mode in enumerate(ring1)]
    options = dict(name=name, shape=SMALL, jobs=jobs, ring1_jobs=jobs1,
                   ring1_image=ImageOptions(seed=77), layer_switch=(True, True))
    options.update(changes)
    return CaseSpec(**options)


def read_words(path):
    return [text.split() for text in open(path) if text.strip() and not text.startswith("#")]


def descriptor(memory, ring, slot):
    base = RING1_BASE if ring else RING_BASE
    return Descriptor.unpack(memory.read(base + SLOT_BYTES * slot, 48))


def free_file(folder):
    spans, loose = [], []
    for words in read_words(folder / "free.txt"):
        if words[0] == "FREE":
            spans.append((int(words[1], 16), int(words[2], 16)))
        else:
            loose.append((int(words[1]), int(words[2])))
    return spans, loose


def meta(folder):
    return dict(line.strip().split("=", 1) for line in open(folder / "meta.txt"))


def replayed(folder, slots0=2, slots1=2):
    memory = LineMemory(folder / "memory.hex")
    replay(memory, slots0, ring_base=RING_BASE)
    replay(memory, slots1, ring_base=RING1_BASE)
    return memory


def masked(data, mask):
    return bytes(a & b for a, b in zip(data, mask))


def check_against_replay(folder, memory):
    """Every expected byte outside the free spans equals a run of each ring from memory.hex."""
    for address, data, mask in read_words(folder / "expect.hex"):
        actual = memory.read(int(address, 16), LINE)
        assert masked(actual, bytes.fromhex(mask)).hex().upper() == data, address


@pytest.mark.parametrize("kind", ["tokens", "logits", "kv", "save"])
def test_first_jobs_share_a_buffer(tmp_path, kind):
    changes = {"ring1_models": ("own", "shared"), "overlap": (kind,)}
    if kind == "kv":
        changes["jobs"] = [JobSpec(prompt_length=3, N=4, kv_en=True, prompt_index=index)
                           for index in range(2)]
        changes["ring1_jobs"] = [JobSpec(prompt_length=4, N=3, kv_en=True, prompt_index=100 + i)
                                 for i in range(2)]
    if kind == "logits":
        changes["jobs"] = [JobSpec(mode="score", prompt_length=12, prompt_index=0),
                           JobSpec(prompt_length=5, N=3, prompt_index=1)]
    placed = build_case(rings(kind, **changes), tmp_path)
    assert [job.result.status.code for job in placed] == [OK] * 4
    memory = LineMemory(tmp_path / "memory.hex")
    first, second = descriptor(memory, 0, 0), descriptor(memory, 1, 0)
    field = {"tokens": "tokens", "logits": "logits", "kv": "kv", "save": "save"}[kind]
    assert getattr(first, field) & ~0xF == getattr(second, field) & ~0xF
    if kind == "tokens":
        assert first.P == second.P

    # no other buffer is shared, and the second jobs keep buffers of their own
    for name in ("tokens", "logits", "kv", "rand", "save"):
        if name != field:
            assert getattr(first, name) & ~0xF != getattr(second, name) & ~0xF, name
    later = [descriptor(memory, ring, 1) for ring in (0, 1)]
    assert later[0].tokens != later[1].tokens and later[0].logits != later[1].logits

    # the shared span is free, and so is each job that reads back what the other writes
    spans, loose = free_file(tmp_path)
    assert spans
    reads_back = kind != "logits"
    assert loose == ([(0, 0), (1, 0)] if reads_back else [])
    for words in read_words(tmp_path / "expect.hex"):
        address, mask = int(words[0], 16), bytes.fromhex(words[2])
        for offset, care in enumerate(mask):
            if care:
                assert not any(low <= address + offset <= high for low, high in spans), words
    for words in read_words(tmp_path / "kv_expect.hex"):
        assert not any(low <= int(words[0], 16) <= high for low, high in spans)

    # a job that reads back shared data may end on EOS at any step
    figures = meta(tmp_path)
    if reads_back:
        assert figures["busy_range"] == "1"
        assert int(figures["busy_cycles_min"]) < int(figures["busy_cycles_max"])
    else:
        assert "busy_range" not in figures and int(figures["busy_cycles"]) > 0

    # everything outside the free spans follows from memory.hex, ring 0 run first
    check_against_replay(tmp_path, replayed(tmp_path))


def test_shared_buffers_refused(tmp_path):
    with pytest.raises(ValueError):
        build_case(rings("score", ring1=("score", "greedy"), overlap=("tokens",)), tmp_path / "a")
    with pytest.raises(ValueError):
        build_case(rings("no_kv", overlap=("kv",)), tmp_path / "b")
    with pytest.raises(ValueError):
        build_case(rings("no_switch", overlap=("save",), layer_switch=(False, True)),
                   tmp_path / "c")
    with pytest.raises(ValueError):
        build_case(rings("both", overlap=("logits",), reader_ring=1), tmp_path / "d")
    with pytest.raises(ValueError):
        build_case(rings("abort", overlap=("logits",), abort_after=100), tmp_path / "e")
    with pytest.raises(ValueError):
        build_case(rings("wide", ring1_models=("own", "shared"),
                         ring1_shape=Shape(2, 1, 48, 72, 8, 8), overlap=("tokens",)),
                   tmp_path / "f")


@pytest.mark.parametrize("reader", [0, 1])
def test_reader_after_the_writer(tmp_path, reader):
    ring1 = ("score", "greedy") if reader else ("greedy", "score")
    case = rings("after", ring1=ring1, reader_ring=reader, reader_after=True)
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [OK] * 4
    memory = LineMemory(tmp_path / "memory.hex")
    read, wrote = descriptor(memory, reader, 0), descriptor(memory, 1 - reader, 0)
    assert read.tokens == wrote.tokens and read.P == wrote.P + wrote.N
    assert not (tmp_path / "free.txt").exists()

    # the reader's doorbell waits for the writer's head to move past slot 0
    lines = (tmp_path / "apb.txt").read_text().splitlines()
    head = 0x09C if reader == 0 else 0x01C
    tail = 0x018 if reader == 0 else 0x098
    wait = next(number for number, line in enumerate(lines) if line.startswith("WAIT_RNE"))
    assert lines[wait].startswith(f"WAIT_RNE {head:03X} 00000000 0000FFFF ")
    assert lines[wait + 1] == f"W {tail:03X} 00000002"

    # the writer's ring first, then the reader's, from memory.hex alone
    memory = LineMemory(tmp_path / "memory.hex")
    for ring in (1 - reader, reader):
        replay(memory, 2, ring_base=RING1_BASE if ring else RING_BASE)
    check_against_replay(tmp_path, memory)


def test_reader_during_the_writer(tmp_path):
    case = rings("during", reader_ring=1, ring1_doorbell_on="token-write:1:0")
    placed = build_case(case, tmp_path)
    reader, writer = placed[2], placed[0]
    _, loose = free_file(tmp_path)
    assert loose == [(1, 0)]
    assert reader.status_mask == (0xFFFFFFFF, 0, 0xFFFFFFFF, 0xFFFFFFFF)
    assert reader.bounds == ((1, reader.descriptor.N), (0, 0))

    # whatever the reader sees of the writer's tokens is below V, so it must end OK
    memory = LineMemory(tmp_path / "memory.hex")
    d = writer.descriptor
    first = memory.read(d.tokens + 2 * d.P, 2 * d.N)
    assert all(int.from_bytes(first[i:i + 2], "little") < d.V for i in range(0, len(first), 2))
    words = [line.split() for line in (tmp_path / "expect.hex").read_text().splitlines()]
    status = RING1_BASE + 48
    assert any(int(w[0], 16) == status and w[1].startswith("01000000") for w in words)
    assert int(meta(tmp_path)["busy_cycles_min"]) < int(meta(tmp_path)["busy_cycles_max"])


def test_ring1_rung_first_on_its_own_event(tmp_path):
    case = rings("first", ring1_doorbell=-1, ring1_doorbell_on="r1.weight.0.up:1:0",
                 layer_switch=(False, True))
    placed = build_case(case, tmp_path)
    lines = (tmp_path / "apb.txt").read_text().splitlines()
    start = lines.index("W 098 00000002")
    assert lines[start + 1].startswith("WAIT_BURST AR ") and lines[start + 2] == "W 018 00000002"
    image = placed[2].image_base
    assert int(lines[start + 1].split()[2], 16) > image
