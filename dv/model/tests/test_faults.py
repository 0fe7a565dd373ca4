import pytest

from sn_model.case import PAGE, CaseSpec, JobSpec, build_case
from sn_model.image import ImageOptions, Shape, layout
from sn_model.jobs import ABORTED, AXI_DECERR, AXI_SLVERR, OK

SMALL = Shape(L=2, H=1, F=48, V=68, C=8, P_ROPE=8)
ROWS_OF_BURSTS = Shape(L=1, H=1, F=48, V=192, C=8, P_ROPE=8)


def two_jobs(N=3):
    return [JobSpec(prompt_length=5, N=N, prompt_index=index) for index in range(2)]


def read_expect(folder):
    lines = {}
    for text in (folder / "expect.hex").read_text().splitlines():
        address, data, mask = text.split()
        lines[int(address, 16)] = (bytes.fromhex(data), bytes.fromhex(mask))
    return lines


def read_results(folder):
    jobs = {}
    for text in (folder / "results.txt").read_text().splitlines():
        if text.startswith("JOB"):
            words = text.split()
            jobs[int(words[1])] = [int(word) for word in words[11:15]]
    return jobs


def read_clean(folder):
    lines = {}
    for text in (folder / "clean.hex").read_text().splitlines():
        address, data = text.split()
        lines[int(address, 16)] = bytes.fromhex(data)
    return lines


def status_line(folder, slot):
    return read_expect(folder)[0x1000 + 64 * slot + 48]


def test_weight_read_error(tmp_path):
    case = CaseSpec(name="weight", shape=SMALL, jobs=two_jobs(), axi_error="slverr",
                    image=ImageOptions(seed=3))
    placed = build_case(case, tmp_path)
    image = placed[0].descriptor.image
    page = -(-(image + layout(SMALL).O_T) // PAGE) * PAGE
    assert (tmp_path / "errors.txt").read_text() == f"SLVERR {page:08X} {page + 15:08X} R 1\n"
    assert [job.result.status.code for job in placed] == [AXI_SLVERR, OK]
    assert placed[0].result.status.detail == page
    assert not placed[0].result.logits and not placed[0].result.tokens

    # the whole logits buffer of job 0 still holds its fill
    expect = read_expect(tmp_path)
    logits = placed[0].buffers["logits"]
    size = placed[0].sizes["logits"]
    for address in range(logits - logits % 16, logits + size, 16):
        data, mask = expect[address]
        assert mask == b"\xff" * 16 and set(data) == {0x5A}

    program = (tmp_path / "apb.txt").read_text().splitlines()
    assert "R 020 00000003 00000003" in program
    assert "R 028 80000005 800001FF" in program
    assert f"R 02C {page:08X} FFFFFFFF" in program


@pytest.mark.parametrize("shape,skew,exact", [(ROWS_OF_BURSTS, 0, True), (SMALL, 0x70, False)])
def test_logits_write_error(tmp_path, shape, skew, exact):
    case = CaseSpec(name="write", shape=shape, jobs=two_jobs(), axi_error="decerr",
                    axi_error_on="write", skew=skew, image=ImageOptions(seed=4))
    placed = build_case(case, tmp_path)
    d = placed[0].descriptor
    row = d.logits + 4 * d.V
    assert (tmp_path / "errors.txt").read_text() == f"DECERR {row:08X} {row + 15:08X} W 1\n"
    assert placed[0].result.status.code == AXI_DECERR
    assert list(placed[0].result.logits) == [0]

    data, mask = status_line(tmp_path, 0)
    assert mask[4:8] == bytes(4)
    assert mask[12:16] == (b"\xff" * 4 if exact else bytes(4))
    assert row not in read_expect(tmp_path)
    assert read_results(tmp_path)[0][-4:] == [1, 2, 0, 0]


def test_later_step_row_error(tmp_path):
    case = CaseSpec(name="step2", shape=SMALL, jobs=two_jobs(N=4), axi_error="slverr",
                    axi_error_on="write", axi_error_at=2, image=ImageOptions(seed=4))
    placed = build_case(case, tmp_path)
    if len(placed[0].clean.steps) < 3:
        pytest.skip("the fault-free run ends on EOS before step 2")
    d = placed[0].descriptor
    assert sorted(placed[0].result.logits) == [0, 1]
    assert sorted(placed[0].result.tokens) == [d.P, d.P + 1]
    assert read_results(tmp_path)[0] == [2, 3, 0, 0]


@pytest.mark.parametrize("shape,skew,exact", [(ROWS_OF_BURSTS, 0, True), (SMALL, 0x70, False)])
def test_score_row_error(tmp_path, shape, skew, exact):
    jobs = [JobSpec(mode="score", prompt_length=14, prompt_index=index) for index in range(2)]
    case = CaseSpec(name="score", shape=shape, jobs=jobs, axi_error="slverr",
                    axi_error_on="write", axi_error_at=5, skew=skew, image=ImageOptions(seed=6))
    placed = build_case(case, tmp_path)
    d = placed[0].descriptor
    row = d.logits + 4 * d.V * 5
    assert (tmp_path / "errors.txt").read_text() == f"SLVERR {row:08X} {row + 15:08X} W 1\n"
    assert [job.result.status.code for job in placed] == [AXI_SLVERR, OK]
    kept = 5 if exact else 4
    assert sorted(placed[0].result.logits) == list(range(kept))
    assert read_results(tmp_path) == {0: [0, 0, kept, 5], 1: [0, 0, 13, 13]}

    data, mask = status_line(tmp_path, 0)
    assert mask == (b"\xff" * 16 if exact else b"\xff" * 8 + bytes(8))
    if exact:
        assert data[8:16] == (5).to_bytes(4, "little") + row.to_bytes(4, "little")

    # every row of the fault-free run is in clean.hex, the failing one too
    clean = read_clean(tmp_path)
    values = placed[0].clean.logits[5]
    first = bytes(b for value in values[:4] for b in int(value).to_bytes(4, "little", signed=True))
    assert clean[row] == first
    assert row not in read_expect(tmp_path)


def test_token_write_error(tmp_path):
    jobs = [JobSpec(prompt_length=5, N=6, prompt_index=index) for index in range(2)]
    case = CaseSpec(name="token", shape=SMALL, jobs=jobs, axi_error="decerr",
                    axi_error_on="token", axi_error_at=3, image=ImageOptions(seed=5))
    placed = build_case(case, tmp_path)
    d = placed[0].descriptor
    if len(placed[0].clean.steps) < 4:
        pytest.skip("the fault-free run ends on EOS before step 3")
    token = d.tokens + 2 * (d.P + 3)
    assert token % 16 == 0
    assert (tmp_path / "errors.txt").read_text() == f"DECERR {token:08X} {token + 15:08X} W 1\n"
    status = placed[0].result.status
    assert (status.code, status.generated, status.detail) == (AXI_DECERR, 3, token)
    assert read_results(tmp_path)[0] == [3, 3, 0, 0]
    assert status_line(tmp_path, 0)[1] == b"\xff" * 16

    # a token sharing its line with the one before cannot take the error alone
    case.axi_error_at = 2
    with pytest.raises(ValueError, match="shares its line"):
        build_case(case, tmp_path / "shared")


def read_meta(folder):
    return dict(line.split("=", 1) for line in (folder / "meta.txt").read_text().splitlines())


def test_status_write_error(tmp_path):
    case = CaseSpec(name="status", shape=SMALL, jobs=two_jobs(), axi_error="decerr",
                    axi_error_on="status", image=ImageOptions(seed=7))
    placed = build_case(case, tmp_path)
    status = 0x1000 + 48
    assert (tmp_path / "errors.txt").read_text() == f"DECERR {status:08X} {status + 15:08X} W 1\n"
    assert [job.result.status.code for job in placed] == [OK, OK]
    assert status_line(tmp_path, 0) == (b"\xee" * 16, b"\xff" * 16)
    assert read_results(tmp_path)[0][:2] == [len(placed[0].clean.tokens)] * 2

    # both bits and the log read while job 1 runs, then both bits again at the end
    program = (tmp_path / "apb.txt").read_text().splitlines()
    first = program.index("WAIT_IRQ " + program[program.index("W 018 00000002") + 1].split()[1])
    assert program[first + 2:first + 7] == [
        "R 020 00000003 00000003", "R 028 80000101 800001FF", "R 02C 00000000 FFFFFFFF",
        "R 030 00000000 0000FFFF", "R 01C 00000001 0000FFFF"]
    assert program[first + 7].startswith("WAIT_IDLE")
    assert program[first + 8] == "R 020 00000003 00000003"

    # CNT_BUSY as without the error: at D = 32, F = 48 a row through a layer
    # counts 4 + 2 + 2 = 8 cycles, and every greedy step runs its whole window
    rows = sum(step.end - step.start for job in placed for step in job.clean.steps)
    assert read_meta(tmp_path)["busy_cycles"] == str(2 * 8 * rows)


def test_abort_status_write_error(tmp_path):
    case = CaseSpec(name="abort_status", shape=SMALL, jobs=two_jobs(), abort_after=500,
                    axi_error="slverr", axi_error_on="status")
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [ABORTED, OK]
    assert status_line(tmp_path, 0)[0][:4] == b"\xee" * 4
    program = (tmp_path / "apb.txt").read_text().splitlines()
    abort = program.index("W 008 00000002")
    assert program[abort + 3:abort + 9] == [
        "# aborted, disabled, error raised and logged", "R 008 00000000 00000007",
        "R 00C 00000000 00000003", "R 01C 00000001 0000FFFF", "R 020 00000002 00000003",
        "R 028 80000107 800001FF"]

    case.axi_error_on = "write"
    with pytest.raises(ValueError, match="status write"):
        build_case(case, tmp_path / "write")


def test_abort(tmp_path):
    case = CaseSpec(name="abort", shape=SMALL, jobs=two_jobs(), abort_after=500)
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [ABORTED, OK]
    data, mask = status_line(tmp_path, 0)
    assert data[:4] == bytes([ABORTED, 0, 0, 0])
    assert mask == b"\xff" * 4 + bytes(8) + b"\xff" * 4
    assert read_results(tmp_path)[0] == [0, len(placed[0].clean.tokens), 0, 0]

    # CNT_BUSY from job 1 alone up to both jobs run whole
    rows = [sum(step.end - step.start for step in job.clean.steps) for job in placed]
    meta = read_meta(tmp_path)
    assert "busy_cycles" not in meta
    assert (meta["busy_cycles_min"], meta["busy_cycles_max"]) == (str(16 * rows[1]),
                                                                 str(16 * sum(rows)))

    program = (tmp_path / "apb.txt").read_text().splitlines()
    abort = program.index("W 008 00000002")
    assert program[abort - 1] == "DELAY 500"
    assert program[abort + 1] == "WAIT_IRQ 2000"
    assert "R 008 00000000 00000007" in program
    assert program.index("W 018 00000002") > abort


def test_abort_on_bus_event(tmp_path):
    # L=2, D=32, F=48: 8,704 trits a layer, down at trit 7,168 with 1,536 trits
    case = CaseSpec(name="abort_on", shape=SMALL, jobs=two_jobs(), abort_on="weight.1.down:3:40")
    placed = build_case(case, tmp_path / "down")
    image = placed[0].descriptor.image
    start = image + 8 + (8704 + 7168) // 4
    end = start + 1536 // 4
    first = start + (-start) % 16
    last = end - end % 16 - 1
    assert [job.result.status.code for job in placed] == [ABORTED, OK]
    program = (tmp_path / "down" / "apb.txt").read_text().splitlines()
    abort = program.index("W 008 00000002")
    assert program[abort - 2].split()[:5] == ["WAIT_BURST", "AR", f"{first:08X}",
                                              f"{last:08X}", "3"]
    assert program[abort - 1] == "DELAY 40"
    assert program[abort + 1] == "WAIT_IRQ 2000"

    # records of 2D + 8H = 72 bytes take 80, for L C = 16 positions
    jobs = [JobSpec(prompt_length=5, N=3, kv_en=True, prompt_index=index) for index in range(2)]
    case = CaseSpec(name="abort_on", shape=SMALL, jobs=jobs, abort_on="kv-fill")
    placed = build_case(case, tmp_path / "fill")
    kv = placed[0].descriptor.kv
    program = (tmp_path / "fill" / "apb.txt").read_text().splitlines()
    abort = program.index("W 008 00000002")
    assert program[abort - 1].split()[:5] == ["WAIT_BURST", "AR", f"{kv:08X}",
                                              f"{kv + 16 * 80 - 1:08X}", "1"]

    case = CaseSpec(name="abort_on", shape=SMALL, jobs=two_jobs(), abort_on="attention.0:2")
    build_case(case, tmp_path / "attention")
    program = (tmp_path / "attention" / "apb.txt").read_text().splitlines()
    abort = program.index("W 008 00000002")
    assert program[abort - 2].split()[:2] == ["WAIT_BURST", "AR"]
    assert program[abort - 2].split()[4] == "2"
    assert program[abort - 1].split()[:2] == ["WAIT_QUIET", "500"]

    for event in ("kv-spill", "weight.2.q", "head"):
        with pytest.raises(ValueError):
            build_case(CaseSpec(name="bad", shape=SMALL, jobs=two_jobs(), abort_on=event),
                       tmp_path / "bad")
    with pytest.raises(ValueError, match="either"):
        build_case(CaseSpec(name="bad", shape=SMALL, jobs=two_jobs(), abort_after=10,
                            abort_on="logits"), tmp_path / "bad")


def test_image_at_edge(tmp_path):
    shape = Shape(L=4, H=1, F=48, V=68, C=8, P_ROPE=8)
    case = CaseSpec(name="edge", shape=shape, jobs=[JobSpec(prompt_length=4, N=2)],
                    image_at_edge=True)
    placed = build_case(case, tmp_path)
    end = placed[0].descriptor.image + layout(shape).size
    assert end % PAGE == 0
    errors = (tmp_path / "errors.txt").read_text().splitlines()
    assert errors[0] == f"DECERR {end:08X} {end + PAGE - 1:08X} R"
