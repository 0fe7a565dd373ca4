import math

from test_rings_shared import meta, rings

from sn_model.case import JobSpec, build_case
from sn_model.jobs import ABORTED, AXI_SLVERR, BAD_DESCRIPTOR, BAD_TOKEN, OK, SCORING


def row_cycles(d):
    """Counters section of the interface specification: one row through one layer."""
    D = 32 * d.H
    return 4 * math.ceil(D / 64) * d.H + math.ceil(d.F / 32) * d.H + \
        math.ceil(D / 64) * math.ceil(d.F / 32)


def rows_run(d, steps):
    """Window rows of the first `steps` invocations, a cached decode running one row."""
    if d.mode == SCORING:
        rows, end = [], 0
        while end < d.P - 1:
            new_end = min(d.P - 1, end + (d.C if end == 0 else d.C // 2))
            rows.append(new_end - max(0, new_end - d.C))
            end = new_end
        return sum(rows[:steps])
    total = 0
    for k in range(steps):
        n = d.P + k
        total += 1 if d.kv_en and k > 0 and n <= d.C else min(n, d.C)
    return total


def job_count(job, steps):
    d = job.descriptor
    return rows_run(d, steps) * d.L * row_cycles(d)


def test_exact_count_of_both_rings(tmp_path):
    jobs1 = [JobSpec(mode="score", prompt_length=14, prompt_index=100),
             JobSpec(prompt_length=4, N=3, kv_en=True, prompt_index=101)]
    placed = build_case(rings("exact", ring1_jobs=jobs1), tmp_path)
    assert all(job.result.status.code == OK for job in placed)
    expected = sum(job_count(job, len(job.result.steps)) for job in placed)
    assert meta(tmp_path)["busy_cycles"] == str(expected)


def test_fault_gives_at_most_its_invocations(tmp_path):
    # a token read error in ring 1's first step: the other jobs in full, the victim's first step
    case = rings("tokens", axi_error="slverr", axi_error_on="tokens", fault_ring=1)
    placed = build_case(case, tmp_path)
    assert [job.result.status.code for job in placed] == [OK, OK, AXI_SLVERR, OK]
    others = sum(job_count(job, len(job.result.steps)) for job in placed if job is not placed[2])
    figures = meta(tmp_path)
    assert figures["busy_range"] == "1" and "busy_cycles" not in figures
    assert int(figures["busy_cycles_min"]) == others
    assert int(figures["busy_cycles_max"]) == others + job_count(placed[2], 1)

    # a bad token in the second prompt token stops ring 1's job in its first step
    jobs1 = [JobSpec(prompt_length=4, N=3, prompt_index=100, bad_tokens={1: 500}),
             JobSpec(prompt_length=4, N=3, prompt_index=101)]
    placed = build_case(rings("bad_token", ring1_jobs=jobs1), tmp_path / "token")
    assert placed[2].result.status.code == BAD_TOKEN
    figures = meta(tmp_path / "token")
    assert int(figures["busy_cycles_max"]) - int(figures["busy_cycles_min"]) == \
        job_count(placed[2], 1)


def test_abort_and_bad_descriptor_keep_their_meaning(tmp_path):
    placed = build_case(rings("abort", abort_ring="1", abort_after=300), tmp_path)
    assert placed[2].result.status.code == ABORTED
    figures = meta(tmp_path)
    assert "busy_range" not in figures
    assert int(figures["busy_cycles_max"]) - int(figures["busy_cycles_min"]) == \
        job_count(placed[2], placed[2].descriptor.N)

    jobs1 = [JobSpec(prompt_length=4, N=3, prompt_index=100, overrides={"mode": 255}),
             JobSpec(prompt_length=4, N=3, prompt_index=101)]
    placed = build_case(rings("bad", ring1_jobs=jobs1), tmp_path / "bad")
    assert placed[2].result.status.code == BAD_DESCRIPTOR
    assert int(meta(tmp_path / "bad")["busy_cycles"]) == \
        sum(job_count(job, len(job.result.steps)) for job in placed if job is not placed[2])
