import pytest
from test_case import LineMemory, replay

from gen_case import parse_pairs
from sn_model.case import (LINE, PAGE, RING1_BASE, RING_BASE, SAVE_FILL, CaseSpec, JobSpec,
                           build_case)
from sn_model.image import ImageOptions, Shape, layout
from sn_model.jobs import (ABORTED, AXI_DECERR, AXI_SLVERR, BAD_DESCRIPTOR, BAD_TRIT, OK,
                           SLOT_BYTES, Descriptor)

SMALL = Shape(2, 1, 48, 68, 8, 8)
OTHER = Shape(1, 2, 32, 64, 4, 4)


def pair(name, ring0=2, ring1=2, **changes):
    jobs = [JobSpec(mode="greedy", prompt_length=5, N=2, prompt_index=index)
            for index in range(ring0)]
    jobs1 = [JobSpec(mode="sampled" if index % 2 else "greedy", prompt_length=4, N=3,
                     prompt_index=100 + index) for index in range(ring1)]
    options = dict(name=name, shape=SMALL, jobs=jobs, ring1_jobs=jobs1,
                   ring1_image=ImageOptions(seed=77))
    options.update(changes)
    return CaseSpec(**options)


def read_lines(path):
    return [text.split() for text in open(path) if text.strip() and not text.startswith("#")]


def results(folder):
    return [words for words in read_lines(folder / "results.txt") if words[0] == "JOB"]


def program(folder):
    return (folder / "apb.txt").read_text().splitlines()


def spans(job):
    buffers = [(job.buffers[name], job.sizes[name]) for name in ("tokens", "logits", "kv", "rand")]
    if job.layer_switch:
        buffers.append((job.buffers["save"], job.sizes["save"]))
    return [(start, start + size) for start, size in buffers if size]


def test_each_job_is_its_own_run_alone(tmp_path):
    case = pair("alone", ring1_models=("own", "shared"), layer_switch=(True, True))
    placed = build_case(case, tmp_path)
    assert [(job.ring, job.slot) for job in placed] == [(0, 0), (0, 1), (1, 0), (1, 1)]
    assert [job.result.status.code for job in placed] == [OK] * 4
    assert placed[2].image_base != placed[0].image_base == placed[3].image_base

    # no buffer of one ring overlaps one of the other
    for first in placed:
        for second in placed:
            if first.ring == second.ring:
                continue
            for start, end in spans(first):
                assert all(end <= other or other_end <= start for other, other_end in spans(second))

    # replaying each ring from memory.hex alone gives every expected line
    memory = LineMemory(tmp_path / "memory.hex")
    replay(memory, 2, ring_base=RING_BASE)
    replay(memory, 2, ring_base=RING1_BASE)
    for address, data, mask in read_lines(tmp_path / "expect.hex"):
        actual = memory.read(int(address, 16), LINE)
        masked = bytes(a & b for a, b in zip(actual, bytes.fromhex(mask)))
        assert masked.hex().upper() == data, address


def test_save_areas_and_results(tmp_path):
    case = pair("save", layer_switch=(True, True), unused_bits=0x5A5A5A5A)
    placed = build_case(case, tmp_path)
    memory = LineMemory(tmp_path / "memory.hex")
    expect = {int(words[0], 16) for words in read_lines(tmp_path / "expect.hex")}
    for job, words in zip(placed, results(tmp_path)):
        assert len(words) == 31 and int(words[15]) == job.ring and words[16] == "1"
        save, size = job.buffers["save"], job.sizes["save"]
        assert size == SMALL.C * 80 * SMALL.H == int(words[18]) and int(words[17], 16) == save
        assert save % LINE == 0

        # SAVE carries junk in its ignored bits, the area its fill and a checked guard line
        field = int.from_bytes(memory.read(job.ring_base + SLOT_BYTES * job.slot + 40, 4), "little")
        assert field == save | 0xA
        assert memory.read(save, LINE) == bytes([SAVE_FILL]) * LINE
        assert save + size in expect and save not in expect


def test_program_of_two_rings(tmp_path):
    case = pair("program", layer_switch=(False, True), ring1_doorbell=-300)
    build_case(case, tmp_path)
    lines = program(tmp_path)
    assert "R 004 00010002 FFFFFFFF" in lines
    assert lines.index("W 090 00008000") < lines.index("W 088 00000009")
    assert "R 008 00000001 0000000F" in lines and "R 088 00000009 0000000F" in lines

    # ring 1 first, then ring 0 after the delay, then both rings idle
    doorbell1 = lines.index("W 098 00000002")
    assert lines[doorbell1 + 1:doorbell1 + 4] == ["DELAY 300", "W 018 00000002",
                                                  lines[doorbell1 + 3]]
    assert lines[doorbell1 + 3].startswith("WAIT_IDLE ") and lines[doorbell1 + 3].endswith(" 00C 08C")

    # every interrupt bit alone through IRQ_ENABLE
    start = lines.index("R 020 00000005 0000000F")
    assert lines[start + 1:start + 9] == ["W 024 00000001", "IRQ 1", "W 024 00000002", "IRQ 0",
                                          "W 024 00000004", "IRQ 1", "W 024 00000008", "IRQ 0"]


def test_one_ring_case_is_unchanged(tmp_path):
    case = CaseSpec(name="one", shape=SMALL, jobs=[JobSpec(prompt_length=4, N=2)])
    build_case(case, tmp_path)
    lines = program(tmp_path)
    assert not any(line.split()[1].startswith("0") and line.split()[1][1] in "89"
                   for line in lines if line.split()[0] in ("R", "W"))
    assert "W 008 00000001" in lines
    words = results(tmp_path)[0]
    assert words[15:17] == ["0", "0"] and int(words[17], 16) == 0 and int(words[18]) == 8 * 80


@pytest.mark.parametrize("kind", ["junk", "unmapped"])
def test_reserved_bytes_of_ring0(tmp_path, kind):
    case = pair(kind, reserved0=kind)
    placed = build_case(case, tmp_path)
    memory = LineMemory(tmp_path / "memory.hex")
    errors = (tmp_path / "errors.txt").read_text().splitlines() if kind == "unmapped" else []
    for job, words in zip(placed[:2], results(tmp_path)):
        slot = RING_BASE + SLOT_BYTES * job.slot
        save = int.from_bytes(memory.read(slot + 40, 4), "little") & ~0xF
        size = SMALL.C * 80 * SMALL.H

        # the span misses every buffer, and the testbench gets all of it
        assert all(end <= save or save + size <= start
                   for other in placed for start, end in spans(other))
        assert (int(words[17], 16), int(words[18])) == (save, size)
        if kind == "unmapped":
            assert f"DECERR {save:08X} {save + size - 1:08X} R" in errors
            assert f"DECERR {save:08X} {save + size - 1:08X} W" in errors

    with pytest.raises(ValueError):
        build_case(pair("switching", reserved0=kind, layer_switch=(True, True)), tmp_path / "x")


def test_faults_of_one_session(tmp_path):
    # the first EXP page of ring 1's own image, then the same line at a reload
    case = pair("tables", ring1_models=("own",), axi_error="decerr", axi_error_on="tables",
                fault_ring=1, layer_switch=(True, True))
    placed = build_case(case, tmp_path)
    victim = placed[2]
    page = victim.image_base + layout(SMALL).O_X
    page += -page % PAGE
    assert victim.result.status.code == AXI_DECERR and victim.result.status.detail == page
    assert (tmp_path / "errors.txt").read_text().split() == ["DECERR", f"{page:08X}",
                                                             f"{page + 15:08X}", "R", "1"]
    assert [job.result.status.code for job in placed if job is not victim] == [OK] * 3

    skipped = pair("reload", ring1_models=("own",), axi_error="slverr", axi_error_on="tables",
                   fault_ring=1, axi_error_skip=1, layer_switch=(True, True))
    victim = build_case(skipped, tmp_path / "reload")[2]
    assert (tmp_path / "reload" / "errors.txt").read_text().split()[-2:] == ["1", "1"]
    assert victim.status_mask == (0xFFFFFFFF, 0, 0, 0xFFFFFFFF)
    assert victim.bounds == ((0, victim.clean.status.generated), (0, 0))

    # save and restore errors hit the first line of the save area
    for place, direction in (("save", "W"), ("restore", "R")):
        case = pair(place, axi_error="slverr", axi_error_on=place, layer_switch=(True, True))
        victim = build_case(case, tmp_path / place)[0]
        assert victim.result.status.code == AXI_SLVERR
        assert victim.result.status.detail == victim.buffers["save"]
        assert (tmp_path / place / "errors.txt").read_text().split()[3] == direction


def test_faults_need_the_faulting_session_alone(tmp_path):
    # a weight fault on an image that both rings run
    with pytest.raises(ValueError):
        build_case(pair("shared", ring1_models=("shared",), axi_error="slverr"), tmp_path / "a")
    # a bad trit in ring 0's image, which ring 1 runs too
    with pytest.raises(ValueError):
        build_case(pair("trit", ring1_models=("shared",),
                        image=ImageOptions(bad_trit=(0, 1, 2, 3))), tmp_path / "b")
    # a fault needs a next job on its ring
    with pytest.raises(ValueError):
        build_case(pair("single", ring1=1, axi_error="slverr", axi_error_on="tokens",
                        fault_ring=1), tmp_path / "c")

    case = pair("bad_trit", ring1_models=("own", "shared"),
                ring1_image=ImageOptions(seed=77, bad_trit=(1, 5, 20, 7)))
    placed = build_case(case, tmp_path / "d")
    assert [job.result.status.code for job in placed] == [OK, OK, BAD_TRIT, OK]
    assert placed[2].result.status.detail == (1 << 24) | (5 << 16) | 20


def test_aborts_of_each_ring(tmp_path):
    case = pair("both", abort_ring="both", abort_on="r1.save:1:200", layer_switch=(True, True))
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [ABORTED, OK, ABORTED, OK]
    lines = program(tmp_path)
    save = placed[2].buffers["save"]
    start = lines.index(f"WAIT_TOUCH AW {save:08X} {save + placed[2].sizes['save'] - 1:08X} 1 "
                        + lines[lines.index("W 098 00000001") + 1].split()[-1])
    assert lines[start + 1:start + 5] == ["DELAY 200", "W 008 0000000A", "W 088 0000000A",
                                          "WAIT_ABORT 2000"]
    assert "R 008 00000008 0000000F" in lines and "R 088 00000008 0000000F" in lines

    # the rest of each ring after enabling it again, with its own checks
    again = [number for number, line in enumerate(lines) if line == "W 008 00000009"]
    assert len(again) == 2 and again[1] > start and lines.index("W 018 00000002") > start
    assert "R 020 0000000A 0000000F" in lines and "R 020 00000005 0000000F" in lines

    # a table load of ring 1 as the event, and the expected status of the victim
    case = pair("tables", ring1_models=("own",), abort_ring="1", abort_on="r1.tables:2:0",
                layer_switch=(True, True))
    placed = build_case(case, tmp_path / "tables")
    line = placed[2].image_base + layout(SMALL).O_X
    line += -line % LINE
    assert f"WAIT_TOUCH AR {line:08X} {line + 15:08X} 2" in " ".join(program(tmp_path / "tables"))
    assert placed[2].status_mask == (0xFFFFFFFF, 0, 0, 0xFFFFFFFF)


def test_doorbell_on_an_event_and_bad_descriptor(tmp_path):
    jobs1 = [JobSpec(prompt_length=4, N=2, prompt_index=100, overrides={"mode": 5}),
             JobSpec(prompt_length=4, N=2, prompt_index=101)]
    case = pair("event", ring1_jobs=jobs1, ring1_doorbell_on="weight.1.down:1:250",
                layer_switch=(True, True))
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK, BAD_DESCRIPTOR, OK]
    lines = program(tmp_path)
    start = lines.index("W 018 00000002")
    assert lines[start + 1].startswith("WAIT_BURST AR ") and lines[start + 2] == "DELAY 250"
    assert lines[start + 3] == "W 098 00000002"

    # the ring 1 error log holds the bad descriptor with its ring bit
    assert "R 028 80000202 800003FF" in lines
    assert Descriptor.unpack(LineMemory(tmp_path / "memory.hex").read(RING1_BASE, 48)).mode == 5


def test_doorbell_after_ring0_idle(tmp_path):
    case = pair("idle", ring1_doorbell_on="idle", layer_switch=(True, True))
    placed = build_case(case, tmp_path)
    alone = build_case(pair("alone", layer_switch=(True, True)), tmp_path / "alone")
    assert [job.buffers for job in placed] == [job.buffers for job in alone]
    lines = program(tmp_path)
    start = lines.index("W 018 00000002")
    assert lines[start + 1].startswith("WAIT_IDLE ") and lines[start + 1].endswith(" 00C")
    assert lines[start + 2] == "W 098 00000002"


def test_per_job_pairs():
    items = ["mode=3", "1:P=9", "0:N=2"]
    assert parse_pairs(items, job=0) == {"mode": 3, "N": 2}
    assert parse_pairs(items, job=1) == {"mode": 3, "P": 9}
    assert parse_pairs(["2=70"], int) == {2: 70}


def test_options_refused_without_sessions(tmp_path):
    one = [JobSpec(prompt_length=4, N=2), JobSpec(prompt_length=4, N=2, prompt_index=1)]
    for changes in ({"axi_error": "slverr", "axi_error_on": "tables"},
                    {"ring1_doorbell": 10}, {"abort_after": 10, "abort_ring": "1"}):
        with pytest.raises(ValueError):
            build_case(CaseSpec(name="refused", shape=OTHER, jobs=one, **changes), tmp_path)


def test_layer_switch_write_after_an_event(tmp_path):
    case = pair("flip", ring0=1, ring1=1, layer_switch=(False, True),
                layer_switch_write="token-write:1:0")
    placed = build_case(case, tmp_path)
    assert [job.layer_switch for job in placed] == [False, True]
    lines = program(tmp_path)
    start = lines.index("W 098 00000001")
    assert lines[start + 1].startswith("WAIT_TOUCH AW ")
    assert lines[start + 2:start + 6] == ["W 008 00000009", "R 008 00000009 0000000F",
                                          "W 088 00000001", "R 088 00000001 0000000F"]
    with pytest.raises(ValueError):
        build_case(pair("flip_two", layer_switch_write="token-write"), tmp_path / "two")
