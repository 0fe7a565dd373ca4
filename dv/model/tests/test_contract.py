import math
from fractions import Fraction

import numpy as np
import pytest

from sn_model import contract as c
from sn_model.image import exp_table

DIVISORS = [127, 127 << 18, 4096, 32768, 65536, 64, 1 << 24, 4, 1, 2, 3, 65, 524288, 4295]


def brute_round(n, d):
    """Nearest integer to n/d, ties to the even one."""
    x = Fraction(n, d)
    low = math.floor(x)
    rest = x - low
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low % 2):
        return low + 1
    return low


def numerators(d):
    values = set()
    for q in range(-5, 6):
        for r in {0, 1, d // 2 - 1, d // 2, d // 2 + 1, (d + 1) // 2, d - 1}:
            if 0 <= r < d:
                values.add(q * d + r)
    return sorted(values)


@pytest.mark.parametrize("d", DIVISORS)
def test_round_every_sign_and_tie(d):
    values = numerators(d)
    for n in values:
        assert c.R(n, d) == brute_round(n, d), (n, d)
        assert c.R(-n, d) == -c.R(n, d)
    assert list(c.R_array(values, d)) == [c.R(n, d) for n in values]


def test_round_ties_at_half():
    # 2r = d with q even stays, with q odd goes up, on both signs
    assert c.R(2, 4) == 0 and c.R(6, 4) == 2 and c.R(-2, 4) == 0 and c.R(-6, 4) == -2
    assert c.R(32, 64) == 0 and c.R(96, 64) == 2 and c.R(-96, 64) == -2
    assert c.R(127 * 131072, 127 << 18) == 0
    assert c.R(3 * 127 * 131072, 127 << 18) == 2
    assert c.R(-(1 << 23), 1 << 24) == 0 and c.R(-(3 << 23), 1 << 24) == -2


def test_round_array_large_and_variable():
    rng = np.random.default_rng(5)
    n = rng.integers(-(1 << 56), 1 << 56, 2000)
    d = rng.integers(1, 1 << 26, 2000)
    assert list(c.R_array(n, d)) == [brute_round(int(a), int(b)) for a, b in zip(n, d)]
    with pytest.raises(OverflowError):
        c.R_array([1 << 62], 3)


def test_saturation_bounds():
    assert c.S(524287) == 524287 and c.S(524288) == 524287
    assert c.S(-524288) == -524288 and c.S(-524289) == -524288
    assert list(c.S_array([1 << 40, -(1 << 40), 5])) == [524287, -524288, 5]
    assert list(c.residual([524287, -524288, 100], [1, -1, -200])) == [524287, -524288, -100]


def test_a8_zero_vector_and_extremes():
    q, m = c.a8(np.zeros((1, 32), dtype=np.int64))
    assert m[0] == 1 and not q.any()

    x = np.array([[-524288, 524287, 2, -3] + [0] * 28])
    q, m = c.a8(x)
    assert m[0] == 524288
    assert list(q[0, :4]) == [-127, 127, 0, 0]
    assert list(c.dequantize(q, m)[0, :2]) == [-524288, 524287]


def test_bitlinear_scale():
    q = np.array([[127, -127, 5, 0]])
    weights = np.array([[1, -1, 1, 0], [0, 0, -1, 1]], dtype=np.int8)
    out = c.bitlinear(q, np.array([1000]), weights, 1 << 18)
    assert list(out[0]) == [c.S(c.R(259 * 1000 * (1 << 18), 127 << 18)),
                            c.S(c.R(-5 * 1000 * (1 << 18), 127 << 18))]


def test_exp_weight_limit():
    table = exp_table()
    table[1024] = 7
    delta = np.array([0, 64 * 1024, 64 * 1024 + 32, 64 * 1024 + 33, 64 * 1025])
    # 1024.5 ties to 1024, anything above goes to 1025 and weighs nothing
    assert list(c.exp_weights(delta, table)) == [65536, 7, 7, 0, 0]


def test_silu_symmetry():
    table = np.arange(1025) + 32768
    out = c.silu_product(np.array([64, -64, 0]), np.array([4096, 4096, 4096]), table)
    assert list(out) == [c.R(64 * 32769, 65536), c.R(-64 * (65536 - 32769), 65536), 0]


def test_head_has_no_saturation():
    q = np.full((1, 512), 127)
    embedding = np.full((2, 512), 127)
    scale = np.array([(1 << 18) - 1, 1])
    logits = c.head(q, np.array([524288]), embedding, scale)
    a = 512 * 127 * 127
    assert logits[0, 0] == c.R(c.R(a * 524288, 127) * ((1 << 18) - 1), 1 << 24)
    assert logits[0, 0] > 524287


def test_argmax_lowest_id_on_ties():
    assert c.argmax([3, 7, 7, -1]) == 1
    assert c.argmax([-5, -5]) == 0


def test_sampling_words():
    table = exp_table()
    logits = [0] * 60
    logits[10] = 400
    logits[3] = 400
    logits[50] = 300
    tokens, weights = c.sample_weights(logits, table)
    assert tokens[:3] == [3, 10, 50]
    assert tokens[3:6] == [0, 1, 2]
    assert weights[0] == weights[1] == 65536
    assert weights[2] == table[c.R(c.R(500, 4), 64)]
    assert c.sample(logits, 0, table) == 3

    # the last word lands on the last token with any weight
    last = max(i for i, w in enumerate(weights) if w)
    assert c.sample(logits, 0xFFFFFFFF, table) == tokens[last]

    # a target equal to a running sum picks the next token
    total = sum(weights)
    word = -(-(65536 << 32) // total)
    assert (word * total) >> 32 == 65536
    assert c.sample(logits, word, table) == 10
    assert c.sample(logits, word - 1, table) == 3


def test_xorshift_from_seed():
    state = 260500
    words = []
    for _ in range(4):
        state = c.xorshift32(state)
        words.append(state)
    assert words == [2568587148, 2497854584, 3200773134, 730314765]
