import math

import numpy as np
import pytest

import gen_case
from sn_model.contract import embed
from sn_model.image import (MAXIMUM, REFERENCE, FixedRow, ImageOptions, Shape, build_image,
                            exp_table, layout, rope_tables, sigmoid_table)
from sn_model.model import Trace, forward, load_model


def test_reference_layout():
    offsets = layout(REFERENCE)
    assert (offsets.O_T, offsets.O_A, offsets.O_E, offsets.O_G, offsets.O_N) == \
        (8, 243208, 243348, 267924, 268692)
    assert (offsets.O_C, offsets.O_S, offsets.O_X, offsets.O_Y) == (271508, 273556, 275604, 279704)
    assert offsets.size == 283804
    assert len(build_image(REFERENCE)) == 283804
    assert [REFERENCE.matrix_offset(m) for m in range(7)] == \
        [0, 16384, 32768, 49152, 65536, 108544, 151552]
    assert REFERENCE.layer_trits == 194560


@pytest.mark.parametrize("shape", [REFERENCE, MAXIMUM, Shape(1, 1, 16, 64, 2, 2),
                                   Shape(3, 5, 48, 68, 10, 13)])
def test_sections_on_word_boundaries(shape):
    offsets = layout(shape)
    for value in (offsets.O_A, offsets.O_E, offsets.O_G, offsets.O_N, offsets.O_C,
                  offsets.O_S, offsets.O_X, offsets.O_Y, offsets.size):
        assert value % 4 == 0


def test_table_anchors():
    exp = exp_table()
    sigmoid = sigmoid_table()
    assert exp[0] == 65536 and exp[1] == 64520 and exp[1024] == 0
    assert sigmoid[0] == 32768 and sigmoid[1024] == 65536
    assert exp.max() < 1 << 17 and sigmoid.max() < 1 << 17
    for j in range(0, 1025, 7):
        assert abs(exp[j] - 65536 * math.exp(-j / 64)) <= 0.5 + 1e-6
        assert abs(sigmoid[j] - 65536 / (1 + math.exp(-j / 64))) <= 0.5 + 1e-6


def test_rope_tables():
    cos, sin = rope_tables(256)
    assert (cos[0] == 32768).all() and (sin[0] == 0).all()
    assert cos[1, 0] == round(32768 * math.cos(1)) and sin[1, 0] == round(32768 * math.sin(1))
    for p in (3, 100, 255):
        for i in (0, 5, 15):
            theta = 10000 ** (-i / 16)
            assert abs(cos[p, i] - 32768 * math.cos(p * theta)) <= 0.5 + 1e-6
            assert abs(sin[p, i] - 32768 * math.sin(p * theta)) <= 0.5 + 1e-6


def test_planted_trit_is_found():
    shape = Shape(2, 1, 32, 64, 4, 4)
    image = build_image(shape, ImageOptions(seed=4, bad_trit=(1, 4, 17, 3)))
    assert load_model(image, shape).first_bad_trit() == (1 << 24) | (4 << 16) | 17
    assert load_model(build_image(shape), shape).first_bad_trit() is None


def test_container_bits_ignored():
    shape = Shape(2, 2, 32, 64, 8, 8)
    plain = build_image(shape, ImageOptions(seed=9))
    junk = build_image(shape, ImageOptions(seed=9, container_junk=True))
    assert plain != junk
    tokens = [5, 9, 63, 0, 2, 2]
    assert np.array_equal(forward(load_model(plain, shape), tokens),
                          forward(load_model(junk, shape), tokens))


def test_stress_profile_reaches_corners():
    image = build_image(REFERENCE, ImageOptions(seed=3, profile="stress"))
    trace = Trace()
    logits = forward(load_model(image, REFERENCE), list(range(0, 64, 2)), trace=trace)
    values = {}
    for _layer, name, array in trace.entries:
        values.setdefault(name, []).append(array.reshape(-1))
    x = np.concatenate(values["x_attention"] + values["x_ffn"])
    assert (x == 524287).any() and (x == -524288).any()

    # K and V dequantization then needs the clamp
    assert (np.concatenate(values["k_max"]) == 524288).any()
    assert (np.concatenate(values["v_max"]) == 524288).any()

    # odd rows copy the even ones, so the best logit always appears twice
    assert all((row == row.max()).sum() >= 2 for row in logits)


def test_fixed_rows_reach_the_model():
    shape = Shape(2, 5, 48, 68, 4, 4)
    options = ImageOptions(
        seed=3, profile="stress",
        embed_rows=(gen_case.parse_embed_row("3:132104:127*"),
                    gen_case.parse_embed_row("7:4096:6,1,1"),
                    gen_case.parse_embed_row("8:165680:-127")),
        norm_rows=(gen_case.parse_norm_row("all:100*"),
                   gen_case.parse_norm_row("0:1,2,-32768*")),
        matrix_fills=(gen_case.parse_matrix_fill("1,o=-1"), gen_case.parse_matrix_fill("0,6=1")))
    model = load_model(build_image(shape, options), shape)

    x = embed(np.array([3, 7, 8]), model.embedding, model.scale)
    assert x[0].tolist() == [4096] * 160
    assert x[1].tolist() == [6, 1, 1] + [0] * 157
    assert x[2].tolist() == [-5137] + [0] * 159
    assert model.norm[0].tolist() == [1, 2] + [-32768] * 158
    for index in range(1, 5):
        assert model.norm[index].tolist() == [100] * 160

    assert (model.weights[1][3] == -1).all() and model.weights[1][3].shape == (160, 160)
    assert (model.weights[0][6] == 1).all() and model.weights[0][6].shape == (160, 48)
    assert not (model.weights[0][3] == -1).all() and model.first_bad_trit() is None


def test_fixed_rows_out_of_range():
    shape = Shape(1, 1, 16, 64, 2, 2)
    assert gen_case.parse_row("5,-3,0x10*") == FixedRow((5, -3), 16)
    for options in (ImageOptions(embed_rows=((64, 4096, FixedRow()),)),
                    ImageOptions(embed_rows=((0, 1 << 18, FixedRow()),)),
                    ImageOptions(embed_rows=((0, 4096, FixedRow((), -128)),)),
                    ImageOptions(embed_rows=((0, 4096, FixedRow((1,) * 33)),)),
                    ImageOptions(norm_rows=((3, FixedRow()),)),
                    ImageOptions(norm_rows=((0, FixedRow((), 32768)),)),
                    ImageOptions(matrix_fills=((1, 3, 1),)),
                    ImageOptions(matrix_fills=((0, 3, 2),))):
        with pytest.raises(ValueError):
            build_image(shape, options)
