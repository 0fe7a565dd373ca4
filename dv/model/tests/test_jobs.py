from dataclasses import replace

import numpy as np
import pytest

import scalar_reference
from sn_model import contract as c
from sn_model.image import (MATRIX_INDEX, REFERENCE, ImageOptions, Shape, build_image, pack_image,
                            random_fields)
from sn_model.jobs import (BAD_DESCRIPTOR, BAD_TOKEN, BAD_TRIT, CUT_BUILD, GREEDY, OK, SAMPLED,
                           SCORING, Descriptor, Status, Step, boundary_word, descriptor_faults,
                           kv_spills, run_job, scoring_windows, xorshift_words)
from sn_model.model import forward, load_model

SMALL = Shape(L=2, H=2, F=32, V=64, C=8, P_ROPE=8)


def descriptor(shape, mode=GREEDY, P=4, N=3, **changes):
    d = Descriptor(mode=mode, L=shape.L, H=shape.H, F=shape.F, V=shape.V, C=shape.C,
                   P_ROPE=shape.P_ROPE, P=P, N=N, image=0x10000, tokens=0x2000,
                   logits=0x4000, kv=0x8000, rand=0x9000)
    return replace(d, **changes)


@pytest.fixture(scope="module")
def reference_image():
    return build_image(REFERENCE, ImageOptions(seed=11))


@pytest.mark.parametrize("C", [2, 4, 6, 16, 32, 256])
def test_scoring_scores_every_target_once(C):
    for P in list(range(2, 3 * C + 6)) + [1000]:
        targets = []
        for number, (start, new_end, first_row) in enumerate(scoring_windows(P, C)):
            assert new_end - start <= C
            if number == 0:
                assert (start, new_end) == (0, min(C, P - 1))
            targets += [start + row + 1 for row in range(first_row, new_end - start)]
        assert targets == list(range(1, P))


@pytest.mark.parametrize("profile,seed", [("normal", 3), ("stress", 4), ("stress", 5)])
def test_model_matches_scalar_reference(profile, seed):
    shape = Shape(L=2, H=2, F=48, V=64, C=6, P_ROPE=7)
    image = build_image(shape, ImageOptions(seed=seed, profile=profile, container_junk=True))
    tokens = [int(t) for t in np.random.default_rng(seed).integers(0, 64, 6)]
    expected = scalar_reference.forward(image, shape, tokens)
    assert forward(load_model(image, shape), tokens).tolist() == expected


@pytest.mark.parametrize("profile", ["normal", "stress"])
def test_reference_shape_matches_scalar_reference(profile):
    image = build_image(REFERENCE, ImageOptions(seed=7, profile=profile))
    tokens = [100, 101, 7, 2, 191, 0, 64, 65]
    expected = scalar_reference.forward(image, REFERENCE, tokens)
    assert forward(load_model(image, REFERENCE), tokens).tolist() == expected


def test_greedy_job_slides_past_context(reference_image):
    prompt = [int(t) for t in np.random.default_rng(1).integers(3, 192, 30)]
    d = descriptor(REFERENCE, P=30, N=6)
    result = run_job(d, reference_image, prompt)
    model = load_model(reference_image, REFERENCE)

    sequence = list(prompt)
    for k, step in enumerate(result.steps):
        n = 30 + k
        T = min(n, 32)
        assert (step.start, step.end) == (n - T, n)
        full = forward(model, sequence[n - T:n])
        assert np.array_equal(full[T - 1], result.logits[k])
        assert step.token == c.argmax(full[T - 1]) == int(np.argmax(full[T - 1]))
        assert result.tokens[n] == step.token
        sequence.append(step.token)

    assert result.status.code == OK
    assert result.status.generated == len(result.tokens)
    if c.EOS not in result.tokens.values():
        assert len(result.steps) == 6 and result.steps[-1].start > 0

    # the cache enable changes nothing the host can see
    cached = run_job(replace(d, kv_en=1), reference_image, prompt)
    assert cached.tokens == result.tokens


def test_sampled_job_words(reference_image):
    prompt = [5, 17, 99, 1]
    d = descriptor(REFERENCE, mode=SAMPLED, P=4, N=5)
    words = xorshift_words(3, 5)
    result = run_job(d, reference_image, prompt, words=words)
    model = load_model(reference_image, REFERENCE)
    for k, step in enumerate(result.steps):
        assert step.word == words[k]
        assert step.token == c.sample(result.logits[k], words[k], model.exp)

    # a word on a cumulative boundary selects the token after it
    def source(step, logits):
        return boundary_word(logits, model.exp, 0)

    result = run_job(d, reference_image, prompt, words=source)
    for k, step in enumerate(result.steps):
        tokens, weights = c.sample_weights(result.logits[k], model.exp)
        if 0 < weights[0] < sum(weights):
            assert (step.word * sum(weights)) >> 32 == weights[0]
            assert step.token == tokens[1]


def test_scoring_job_rows(reference_image):
    sequence = [int(t) for t in np.random.default_rng(2).integers(0, 192, 70)]
    d = descriptor(REFERENCE, mode=SCORING, P=70, N=0, C=16)
    result = run_job(d, reference_image, sequence)
    assert result.status == Status(OK, scored=69)
    assert sorted(result.logits) == list(range(69))

    model = load_model(reference_image, REFERENCE)
    window = forward(model, sequence[24:40])
    # target 40 is predicted by row 15 of the window starting at 24
    assert np.array_equal(result.logits[39], window[15])


BAD_FIELDS = [
    ("mode", {"mode": 5}), ("mode", {"mode": 255}), ("L", {"L": 0}), ("L", {"L": 13}),
    ("H", {"H": 0}), ("H", {"H": 17}),
    ("F", {"F": 0}), ("F", {"F": 24}), ("F", {"F": 1392}), ("V", {"V": 60}), ("V", {"V": 66}),
    ("V", {"V": 8196}), ("C", {"C": 0}), ("C", {"C": 7}), ("C,P_ROPE", {"C": 258, "P_ROPE": 256}),
    ("P_ROPE", {"P_ROPE": 7}), ("P_ROPE", {"P_ROPE": 257}), ("P_N", {"P": 0}), ("P_N", {"N": 0}),
    ("P_N", {"P": 65535, "N": 1}), ("P_N", {"mode": SCORING, "P": 1}),
    ("address", {"image": 0x10008}), ("address", {"tokens": 0x2002}),
    ("address", {"logits": 0x4004}), ("address", {"kv": 0x8001}), ("address", {"rand": 0x9008}),
]


@pytest.mark.parametrize("rule,changes", BAD_FIELDS)
def test_descriptor_rules(rule, changes):
    d = descriptor(SMALL, **changes)
    assert descriptor_faults(Descriptor.unpack(d.pack())) == rule.split(",")
    result = run_job(d, b"", [])
    assert result.status == Status(BAD_DESCRIPTOR)
    assert not result.logits and not result.tokens


def test_descriptor_edges_and_unused_bits():
    edges = [{"L": 12, "H": 16, "F": 1376, "V": 8192, "C": 256, "P_ROPE": 256},
             {"L": 1, "H": 1, "F": 16, "V": 64, "C": 2, "P_ROPE": 2},
             {"P": 65534, "N": 1}, {"mode": SCORING, "P": 2, "N": 0}]
    for changes in edges:
        assert descriptor_faults(descriptor(SMALL, **changes)) == []

    # unused bits change no field, and bytes 40-47 carry the pattern unless SAVE is set
    d = descriptor(SMALL, kv_en=1)
    packed = d.pack(unused=0xFFFFFFFF)
    assert replace(Descriptor.unpack(packed), save=None, reserved=None) == d
    assert packed[40:48] == b"\xff" * 8
    d.save = 0x12345678
    assert d.pack(unused=0xFFFFFFFF)[40:48] == bytes.fromhex("78563412ffffffff")
    assert Descriptor.unpack(d.pack()).save == 0x12345678

    # the cut build rejects what the full build takes
    for changes in ({"H": 5}, {"F": 352}, {"C": 34, "P_ROPE": 34}, {"P_ROPE": 33}):
        assert descriptor_faults(descriptor(SMALL, **changes), CUT_BUILD)
        assert not descriptor_faults(descriptor(SMALL, **changes))


def test_bad_token_in_generation():
    image = build_image(SMALL)
    prompt = [70, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12]
    # only the last C = 8 prompt tokens are read
    assert run_job(descriptor(SMALL, P=11, N=2), image, prompt).status.code == OK

    prompt[5] = 64
    prompt[8] = 0xFFFF
    result = run_job(descriptor(SMALL, P=11, N=2), image, prompt)
    assert result.status == Status(BAD_TOKEN, detail=5)
    assert not result.logits and not result.tokens


def test_bad_token_in_scoring():
    image = build_image(SMALL)
    sequence = [int(t) for t in np.random.default_rng(3).integers(0, 64, 30)]
    sequence[29] = 500
    # the last token is only a target
    assert run_job(descriptor(SMALL, mode=SCORING, P=30), image, sequence).status.code == OK

    sequence[13] = 64
    result = run_job(descriptor(SMALL, mode=SCORING, P=30), image, sequence)
    # windows 0..8, 4..12 and 8..16: the third reads token 13
    assert result.status == Status(BAD_TOKEN, scored=12, detail=13)
    assert sorted(result.logits) == list(range(12))


def test_bad_trit_in_first_panel():
    image = build_image(SMALL, ImageOptions(seed=2, bad_trit=(0, MATRIX_INDEX["k"], 5, 9)))
    result = run_job(descriptor(SMALL, P=3, N=2), image, [1, 2, 3])
    assert result.status == Status(BAD_TRIT, detail=(1 << 16) | 5)
    assert not result.logits and not result.tokens

    result = run_job(descriptor(SMALL, mode=SCORING, P=20), image, list(range(20)))
    assert result.status == Status(BAD_TRIT, detail=(1 << 16) | 5)


def test_eos_ends_generation():
    # Only tokens 2 and 5 have a scale, so every other logit is zero. Row 2 of
    # E8 is then set so that logit 2 equals |logit 5|, and the tie goes to 2.
    fields = random_fields(SMALL, ImageOptions(seed=6))
    fields.scale[:] = 0
    fields.scale[[2, 5]] = 200000
    fields.embedding[2] = fields.embedding[5]
    first = run_job(descriptor(SMALL, P=3, N=4), pack_image(SMALL, fields), [5, 5, 5])
    if first.logits[0][5] < 0:
        fields.embedding[2] = -fields.embedding[5]

    result = run_job(descriptor(SMALL, P=3, N=4), pack_image(SMALL, fields), [5, 5, 5])
    assert result.logits[0][2] > 0
    assert result.tokens == {3: 2}
    assert result.status == Status(OK, generated=1)


@pytest.mark.parametrize("C", [2, 3, 8, 16])
def test_kv_spills_cover_the_unslid_prefix_once(C):
    for P in range(1, 2 * C + 2):
        for N in range(1, 2 * C + 2):
            d = descriptor(SMALL, P=P, N=N, C=C, kv_en=1)
            steps = [Step(start=max(0, P + k - C), end=P + k) for k in range(N)]
            spills = kv_spills(d, steps)
            written = [p for positions in spills for p in positions]
            last = P + N - 1
            assert sorted(written) == (list(range(min(last, C - 1))) if P < C else [])
            assert len(set(written)) == len(written)
            for step, positions in zip(steps, spills):
                assert step.start == 0 or not positions
            assert kv_spills(replace(d, kv_en=0), steps) == [[]] * N
            assert kv_spills(replace(d, mode=SCORING), steps) == [[]] * N
