# Forward pass over one window, following the contract's state schedule

from dataclasses import dataclass

import numpy as np

from . import contract as c
from .image import (ALPHA_BITS, MATRIX_INDEX, ROPE_BITS, SCALE_BITS, TABLE_BITS,
                    TABLE_ENTRIES, layout)

TRIT_VALUES = np.array([0, 1, -1, 0], dtype=np.int8)

# matrices in the order the engine first fetches them within a layer: the
# K/V phase, the attention phase, then the FFN phase
FETCH_ORDER = ("k", "v", "q", "o", "gate", "up", "down")


@dataclass
class Model:
    shape: object
    weights: list           # [L][7] int8 [out][in] in -1..1
    bad_rows: list          # (layer, matrix, row) holding code 3
    alpha: np.ndarray
    embedding: np.ndarray
    scale: np.ndarray
    norm: np.ndarray
    cos: np.ndarray
    sin: np.ndarray
    exp: np.ndarray
    sigmoid: np.ndarray

    def first_bad_trit(self):
        """Detail word of the first code 3 the engine fetches, or None.

        We assume rows ascend within a matrix. Gate and up panels are fetched
        as pairs, so code 3 in both gate and up of one layer has no defined
        order and no case should plant it.
        """
        if not self.bad_rows:
            return None
        rank = {MATRIX_INDEX[name]: position for position, name in enumerate(FETCH_ORDER)}
        layer, matrix, row = min(self.bad_rows, key=lambda entry: (entry[0], rank[entry[1]], entry[2]))
        return (layer << 24) | (matrix << 16) | row


def _field(image, offset, count, dtype):
    return np.frombuffer(image, dtype=dtype, count=count, offset=offset).astype(np.int64)


def _unsigned(words, bits):
    return words & ((1 << bits) - 1)


def _signed(words, bits):
    value = words & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def load_model(image, shape):
    """Decode an image exactly as the engine reads it, container bits masked."""
    offsets = layout(shape)
    D, L, V, P = shape.D, shape.L, shape.V, shape.P_ROPE
    if len(image) < offsets.size:
        raise ValueError("image shorter than its layout")

    packed = np.frombuffer(image, dtype=np.uint8, count=L * shape.layer_trits // 4, offset=offsets.O_T)
    codes = np.stack([(packed >> shift) & 3 for shift in (0, 2, 4, 6)], axis=1).reshape(-1)

    weights = []
    bad_rows = []
    for layer in range(L):
        matrices = []
        for matrix in range(7):
            rows, columns = shape.matrix_dims(matrix)
            start = layer * shape.layer_trits + shape.matrix_offset(matrix)
            block = codes[start:start + rows * columns].reshape(rows, columns)
            for row in np.flatnonzero((block == 3).any(axis=1)):
                bad_rows.append((layer, matrix, int(row)))
            matrices.append(TRIT_VALUES[block])
        weights.append(matrices)

    return Model(
        shape=shape,
        weights=weights,
        bad_rows=bad_rows,
        alpha=_unsigned(_field(image, offsets.O_A, 7 * L, "<u4"), ALPHA_BITS).reshape(L, 7),
        embedding=_field(image, offsets.O_E, V * D, np.int8).reshape(V, D),
        scale=_unsigned(_field(image, offsets.O_G, V, "<u4"), SCALE_BITS),
        norm=_field(image, offsets.O_N, (2 * L + 1) * D, "<i2").reshape(2 * L + 1, D),
        cos=_signed(_field(image, offsets.O_C, 16 * P, "<u4"), ROPE_BITS).reshape(P, 16),
        sin=_signed(_field(image, offsets.O_S, 16 * P, "<u4"), ROPE_BITS).reshape(P, 16),
        exp=_unsigned(_field(image, offsets.O_X, TABLE_ENTRIES, "<u4"), TABLE_BITS),
        sigmoid=_unsigned(_field(image, offsets.O_Y, TABLE_ENTRIES, "<u4"), TABLE_BITS),
    )


class Trace:
    """Per-operator values of one invocation, one entry per (layer, name)."""

    def __init__(self):
        self.entries = []

    def add(self, layer, name, values):
        self.entries.append((layer, name, np.array(values, dtype=np.int64)))

    def write(self, handle, prefix):
        for layer, name, values in self.entries:
            rows = values if values.ndim > 1 else values[:, None]
            for row, line in enumerate(rows):
                text = " ".join(str(int(v)) for v in line.reshape(-1))
                handle.write(f"{prefix} {layer} {row} {name} {text}\n")


def _linear(model, layer, name, q, m):
    matrix = MATRIX_INDEX[name]
    return c.bitlinear(q, m, model.weights[layer][matrix], model.alpha[layer][matrix])


def _layer(model, layer, x, trace):
    shape = model.shape
    rows = x.shape[0]
    positions = np.arange(rows)

    # n1 of the old prefix, shared by K, V and Q
    h = c.rmsnorm(x, model.norm[2 * layer])
    q1, m1 = c.a8(h)

    # K/V of the whole prefix
    k = c.rope(_linear(model, layer, "k", q1, m1), positions, model.cos, model.sin)
    v = _linear(model, layer, "v", q1, m1)
    k_codes, k_max = c.a8(k.reshape(rows, shape.H, c.HEAD_DIM))
    v_codes, v_max = c.a8(v.reshape(rows, shape.H, c.HEAD_DIM))

    # query rows, independent of each other once K/V exist
    query = c.rope(_linear(model, layer, "q", q1, m1), positions, model.cos, model.sin)
    attended = c.attention(query, k_codes, k_max, v_codes, v_max, model.exp)
    qa, ma = c.a8(attended)
    x = c.residual(x, _linear(model, layer, "o", qa, ma))
    x_attention = x

    # FFN
    h2 = c.rmsnorm(x, model.norm[2 * layer + 1])
    q2, m2 = c.a8(h2)
    ff = c.silu_product(_linear(model, layer, "gate", q2, m2),
                        _linear(model, layer, "up", q2, m2), model.sigmoid)
    qf, mf = c.a8(ff)
    x = c.residual(x, _linear(model, layer, "down", qf, mf))

    if trace is not None:
        trace.add(layer, "n1_max", m1)
        trace.add(layer, "n1_codes", q1)
        trace.add(layer, "k_max", k_max)
        trace.add(layer, "k_codes", k_codes.reshape(rows, -1))
        trace.add(layer, "v_max", v_max)
        trace.add(layer, "v_codes", v_codes.reshape(rows, -1))
        trace.add(layer, "q_rope", query)
        trace.add(layer, "attention", attended)
        trace.add(layer, "x_attention", x_attention)
        trace.add(layer, "ff", ff)
        trace.add(layer, "x_ffn", x)
    return x


def forward(model, tokens, head_rows=None, trace=None):
    """Logits [len(head_rows), V] of one invocation on the window tokens.

    head_rows defaults to every row. Tokens must already be checked below V.
    """
    shape = model.shape
    rows = len(tokens)
    if not 1 <= rows <= shape.P_ROPE:
        raise ValueError("window longer than the RoPE table")
    if head_rows is None:
        head_rows = list(range(rows))

    x = c.embed(np.asarray(tokens, dtype=np.int64), model.embedding, model.scale)
    if trace is not None:
        trace.add("E", "x_embed", x)

    for layer in range(shape.L):
        x = _layer(model, layer, x, trace)

    # final norm and tied head
    final = c.rmsnorm(x[head_rows], model.norm[2 * shape.L])
    qf, mf = c.a8(final)
    logits = c.head(qf, mf, model.embedding, model.scale)
    if trace is not None:
        trace.add("F", "final_max", mf)
        trace.add("F", "final_codes", qf)
        trace.add("F", "logits", logits)
    return logits
