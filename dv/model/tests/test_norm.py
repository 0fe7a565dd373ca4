# RMSNorm directed rows, on the model and on the scalar reference

import math
from fractions import Fraction

import numpy as np
import pytest

import scalar_reference
from sn_model import contract as c

WIDTHS = [32, 96, 128, 160, 512]


def nearest(n, d):
    x = Fraction(n, d)
    low = math.floor(x)
    if x - low > Fraction(1, 2) or (x - low == Fraction(1, 2) and low % 2):
        return low + 1
    return low


def outputs(x, weight, r):
    return [min(max(nearest(4 * v * w, r), -524288), 524287) for v, w in zip(x, weight)]


def row(width, *lead):
    return list(lead) + [0] * (width - len(lead))


def check(x, weight, u, r, wrong_r=None):
    assert c.rms_sum(np.array([x])) == [u]
    assert c.isqrt(u) == r
    assert scalar_reference.rms_root(x) == (u, r)

    expected = outputs(x, weight, r)
    assert list(c.rmsnorm(np.array([x]), np.array(weight))[0]) == expected
    assert scalar_reference.rmsnorm(x, weight) == expected

    # the row must tell the right root from the one a misplaced rounding gives
    if wrong_r is not None:
        assert outputs(x, weight, wrong_r) != expected
    return expected


@pytest.mark.parametrize("width", WIDTHS)
def test_constant_row_every_width(width):
    out = check([4096] * width, [16384] * width, (1 << 32) + 4295, 65536)
    assert out == [4096] * width


@pytest.mark.parametrize("width", WIDTHS)
def test_zero_row(width):
    weight = [32767, -32768] * (width // 2)
    assert check([0] * width, weight, 4295, 65) == [0] * width


def test_sum_rounded_before_epsilon():
    # H = 5: 8 * 38 / 5 = 60.8 goes up, a floor would give 4355
    check(row(160, 6, 1, 1), [16384] * 160, 4356, 66, wrong_r=65)


def test_tie_even_quotient():
    # H = 16: 968 / 16 = 60.5 stays at 60, rounding after the 4295 would give 4356
    check(row(512, 11), [16384] * 512, 4355, 65, wrong_r=66)


def test_tie_odd_quotient():
    # H = 16: 8 * 387 / 16 = 193.5 goes to 194, a truncation would give 4488
    check(row(512, 19, 5, 1), [16384] * 512, 4489, 67, wrong_r=66)


def test_largest_sum_negative():
    weight = [4, 12, 2, 6, 10, 14, -4, -32768, 32767] + [16] * 503
    u = (1 << 46) + 4295
    assert u < 1 << 47
    out = check([-524288] * 512, weight, u, 1 << 23)
    assert out[:9] == [-1, -3, 0, -2, -2, -4, 1, 8192, -8192]


def test_largest_sum_positive():
    weight = [4, 12, 2, 6, 10, 14, -4, -32768, 32767] + [16] * 503
    out = check([524287] * 512, weight, 8388592 ** 2 + 4295, 8388592)
    assert out[:9] == [1, 3, 0, 2, 2, 4, -1, -8192, 8192]


@pytest.mark.parametrize("sign", [1, -1])
def test_largest_output(sign):
    # 26388769 / 2 ties to 13194384. r = 3632 is below |X| = 5137, so the output
    # passes the contract's bound of 131,072
    out = check(row(512, sign * 5137), [-32768] * 512, 13198679, 3632)
    assert out[0] == -sign * 185385
    assert out[1:] == [0] * 511


def test_restoring_root_edges():
    values = {0, 1, 2, 3, 4295, (1 << 47) - 1, (1 << 48) - 1}
    for k in [65, 66, 3632, 8388592, 1 << 23, (1 << 24) - 1]:
        values.update({k * k - 1, k * k, k * k + 1})
    for u in sorted(values):
        assert scalar_reference.restoring_root(u) == math.isqrt(u) == c.isqrt(u), u


@pytest.mark.parametrize("width", WIDTHS)
def test_both_forms_of_the_sum(width):
    rng = np.random.default_rng(width)
    x = rng.integers(-524288, 524288, (20, width))
    x[0] = 524287
    x[1] = -524288
    sums = c.rms_sum(x)
    for line, u in zip(x.tolist(), sums):
        assert u == scalar_reference.rms_root(line)[0] < 1 << 47
        if width == 128:
            assert u == 2 * sum(v * v for v in line) + 4295
