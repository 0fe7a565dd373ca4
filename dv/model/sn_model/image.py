# Model image layout, offline tables and random test images

import decimal
import functools
from dataclasses import dataclass
from decimal import ROUND_HALF_EVEN, Decimal

import numpy as np

from .contract import HEAD_DIM, ROPE_PAIRS, TABLE_LAST

MAGIC = b"TC16I001"
MATRICES = ("q", "k", "v", "o", "gate", "up", "down")
MATRIX_INDEX = {name: index for index, name in enumerate(MATRICES)}
TABLE_ENTRIES = TABLE_LAST + 1

# container fields
ALPHA_BITS = 18
SCALE_BITS = 18
ROPE_BITS = 17
TABLE_BITS = 17

TABLE_DIGITS = 40
WORK_DIGITS = 60


@dataclass(frozen=True)
class Shape:
    L: int
    H: int
    F: int
    V: int
    C: int
    P_ROPE: int

    @property
    def D(self):
        return HEAD_DIM * self.H

    @property
    def image_fields(self):
        """The fields that fix the image layout (C does not)."""
        return (self.L, self.H, self.F, self.V, self.P_ROPE)

    @property
    def layer_trits(self):
        return 4 * self.D * self.D + 3 * self.D * self.F

    def matrix_dims(self, matrix):
        """(rows, columns) of a matrix stored [out][in]."""
        D, F = self.D, self.F
        return ((D, D), (D, D), (D, D), (D, D), (F, D), (F, D), (D, F))[matrix]

    def matrix_offset(self, matrix):
        D, F = self.D, self.F
        return (0, D * D, 2 * D * D, 3 * D * D, 4 * D * D, 4 * D * D + F * D,
                4 * D * D + 2 * F * D)[matrix]

    def trit_index(self, layer, matrix, row, column):
        rows, columns = self.matrix_dims(matrix)
        if not (0 <= row < rows and 0 <= column < columns):
            raise ValueError("trit outside its matrix")
        return (layer * self.layer_trits + self.matrix_offset(matrix)
                + row * columns + column)


REFERENCE = Shape(L=5, H=4, F=336, V=192, C=32, P_ROPE=32)
MAXIMUM = Shape(L=12, H=16, F=1376, V=8192, C=256, P_ROPE=256)


@dataclass(frozen=True)
class Layout:
    O_T: int
    O_A: int
    O_E: int
    O_G: int
    O_N: int
    O_C: int
    O_S: int
    O_X: int
    O_Y: int
    size: int


def layout(shape):
    D = shape.D
    o_t = len(MAGIC)
    o_a = o_t + shape.L * shape.layer_trits // 4
    o_e = o_a + 28 * shape.L
    o_g = o_e + shape.V * D
    o_n = o_g + 4 * shape.V
    o_c = o_n + 2 * D * (2 * shape.L + 1)
    o_s = o_c + 64 * shape.P_ROPE
    o_x = o_s + 64 * shape.P_ROPE
    o_y = o_x + 4 * TABLE_ENTRIES
    return Layout(o_t, o_a, o_e, o_g, o_n, o_c, o_s, o_x, o_y, o_y + 4 * TABLE_ENTRIES)


# offline tables

def _atan_inverse(x):
    x = Decimal(x)
    square = x * x
    power = 1 / x
    total = power
    limit = Decimal(10) ** -(WORK_DIGITS + 4)
    k = 1
    while True:
        power /= square
        term = power / (2 * k + 1)
        if term < limit:
            return total
        total += -term if k & 1 else term
        k += 1


def _pi():
    return 16 * _atan_inverse(5) - 4 * _atan_inverse(239)


def _sin_cos(angle, pi):
    two_pi = 2 * pi
    angle = angle % two_pi
    if angle > pi:
        angle -= two_pi

    sine = Decimal(0)
    cosine = Decimal(0)
    term = Decimal(1)
    limit = Decimal(10) ** -(WORK_DIGITS + 4)
    n = 0
    while abs(term) >= limit or n < 2:
        if n % 4 == 0:
            cosine += term
        elif n % 4 == 1:
            sine += term
        elif n % 4 == 2:
            cosine -= term
        else:
            sine -= term
        n += 1
        term = term * angle / n
    return sine, cosine


def rne(value):
    """Round a Decimal to the nearest integer, ties to even."""
    whole = value.to_integral_value(rounding=ROUND_HALF_EVEN)
    # An entry this close to a tie would need more digits to settle.
    distance = abs(abs(value - value.to_integral_value(rounding=decimal.ROUND_FLOOR)) - Decimal("0.5"))
    if 0 < distance < Decimal(10) ** -(TABLE_DIGITS - 10):
        raise ArithmeticError("table entry too close to a rounding tie")
    return int(whole)


@functools.lru_cache(maxsize=None)
def _rope_rows(rows):
    with decimal.localcontext() as context:
        context.prec = WORK_DIGITS
        pi = _pi()
        log_base = Decimal(10000).ln()
        thetas = [(-Decimal(i) / ROPE_PAIRS * log_base).exp() for i in range(ROPE_PAIRS)]
        cos_rows = []
        sin_rows = []
        for p in range(rows):
            pairs = [_sin_cos(p * theta, pi) for theta in thetas]
            sin_rows.append([rne(32768 * s) for s, _ in pairs])
            cos_rows.append([rne(32768 * c) for _, c in pairs])
    return np.array(cos_rows, dtype=np.int64), np.array(sin_rows, dtype=np.int64)


def rope_tables(rows):
    """cos[rows][16], sin[rows][16] as signed Q15."""
    cos_rows, sin_rows = _rope_rows(rows)
    return cos_rows.copy(), sin_rows.copy()


@functools.lru_cache(maxsize=None)
def _nonlinear_tables():
    with decimal.localcontext() as context:
        context.prec = WORK_DIGITS
        exp_rows = []
        sigmoid_rows = []
        for j in range(TABLE_ENTRIES):
            decay = (Decimal(-j) / 64).exp()
            exp_rows.append(rne(65536 * decay))
            sigmoid_rows.append(rne(65536 / (1 + decay)))
    return np.array(exp_rows, dtype=np.int64), np.array(sigmoid_rows, dtype=np.int64)


def exp_table():
    return _nonlinear_tables()[0].copy()


def sigmoid_table():
    return _nonlinear_tables()[1].copy()


# image fields

@dataclass
class Fields:
    codes: np.ndarray       # every trit code, uint8 0..3, in image order
    alpha: np.ndarray       # [L][7]
    embedding: np.ndarray   # [V][D]
    scale: np.ndarray       # [V]
    norm: np.ndarray        # [2L+1][D]
    cos: np.ndarray         # [P_ROPE][16]
    sin: np.ndarray
    exp: np.ndarray         # [1025]
    sigmoid: np.ndarray


@dataclass
class ImageOptions:
    seed: int = 1
    profile: str = "normal"
    bad_trit: tuple = None          # (layer, matrix, row, column) given code 3
    container_junk: bool = False    # random bits above each container field
    embed_rows: tuple = ()          # (token, scale, FixedRow) placed over the random ones
    norm_rows: tuple = ()           # (norm index or None for all, FixedRow)
    matrix_fills: tuple = ()        # (layer, matrix, trit) for every weight of a matrix


@dataclass(frozen=True)
class FixedRow:
    """Leading values of a row, with fill in every position after them."""
    lead: tuple = ()
    fill: int = 0

    def expand(self, width):
        if len(self.lead) > width:
            raise ValueError(f"{len(self.lead)} values do not fit a row of {width}")
        return list(self.lead) + [self.fill] * (width - len(self.lead))


def _codes_normal(rng, count):
    return rng.integers(0, 3, count, dtype=np.uint8)


def _codes_stress(rng, shape, pattern):
    """Rows of one sign, many aligned with the activation sign pattern.

    A row that matches the signs of its input codes sums every code with the
    same sign, so its BitLinear output saturates.
    """
    codes = []
    for _layer in range(shape.L):
        for matrix in range(len(MATRICES)):
            rows, columns = shape.matrix_dims(matrix)
            signs = pattern if columns == shape.D else rng.choice([1, 2], columns)
            flipped = 3 - signs
            kind = rng.integers(0, 4, rows)[:, None]
            block = rng.integers(0, 3, (rows, columns))
            keep = rng.random((rows, columns)) < 0.97
            block = np.where((kind == 1) & keep, signs[None, :], block)
            block = np.where((kind == 2) & keep, flipped[None, :], block)
            block = np.where((kind == 3) & keep, 0, block)
            codes.append(block.reshape(-1).astype(np.uint8))
    return np.concatenate(codes)


def random_fields(shape, options):
    rng = np.random.default_rng(options.seed)
    D, L, V = shape.D, shape.L, shape.V
    cos, sin = rope_tables(shape.P_ROPE)

    if options.profile == "normal":
        codes = _codes_normal(rng, L * shape.layer_trits)
        alpha = rng.integers(1 << 16, 1 << 18, (L, 7))
        embedding = rng.integers(-127, 128, (V, D))
        scale = rng.integers(0, 1 << 18, V)
        norm = rng.integers(-(1 << 13), 1 << 13, (2 * L + 1, D))
    elif options.profile == "stress":
        # codes 1 and 2 of the pattern give the sign of every embedding column
        pattern = rng.choice([1, 2], D)
        sign = np.where(pattern == 1, 1, -1)
        codes = _codes_stress(rng, shape, pattern)
        alpha = np.where(rng.random((L, 7)) < 0.7, (1 << 18) - 1,
                         rng.integers(0, 1 << 18, (L, 7)))
        norm = np.where(rng.random((2 * L + 1, D)) < 0.7,
                        rng.integers(1 << 14, 1 << 15, (2 * L + 1, D)),
                        rng.integers(-32768, 32768, (2 * L + 1, D)))
        magnitude = np.where(rng.random((V, D)) < 0.5, 127, rng.integers(0, 128, (V, D)))
        embedding = sign[None, :] * magnitude
        scale = np.where(rng.random(V) < 0.5, (1 << 18) - 1, rng.integers(0, 1 << 18, V))
        # Odd rows repeat the row below, so the head always has equal logits.
        embedding[1::2] = embedding[0::2]
        scale[1::2] = scale[0::2]
    else:
        raise ValueError(f"unknown profile {options.profile}")

    # fixed rows over the random draw
    for token, row_scale, row in options.embed_rows:
        if not 0 <= token < V:
            raise ValueError(f"token {token} outside the vocabulary")
        if not 0 <= row_scale < 1 << SCALE_BITS:
            raise ValueError(f"scale {row_scale} outside 18 bits")
        row_codes = row.expand(D)
        if min(row_codes) < -127 or max(row_codes) > 127:
            raise ValueError("E8 codes lie in -127..127")
        embedding[token] = row_codes
        scale[token] = row_scale

    for layer, matrix, trit in options.matrix_fills:
        if trit not in (-1, 0, 1) or not 0 <= layer < L:
            raise ValueError("a matrix fill takes a layer of the image and a trit")
        start = shape.trit_index(layer, matrix, 0, 0)
        rows, columns = shape.matrix_dims(matrix)
        codes[start:start + rows * columns] = {0: 0, 1: 1, -1: 2}[trit]

    for index, row in options.norm_rows:
        weights = row.expand(D)
        if min(weights) < -32768 or max(weights) > 32767:
            raise ValueError("norm weights are signed 16 bits")
        if index is None:
            norm[:] = weights
        elif 0 <= index <= 2 * L:
            norm[index] = weights
        else:
            raise ValueError(f"norm {index} outside 0..{2 * L}")

    if options.bad_trit is not None:
        codes[shape.trit_index(*options.bad_trit)] = 3

    return Fields(codes=codes, alpha=alpha, embedding=embedding, scale=scale,
                  norm=norm, cos=cos, sin=sin, exp=exp_table(), sigmoid=sigmoid_table())


# packing

def _container(values, bits, rng):
    words = np.asarray(values, dtype=np.int64) & ((1 << bits) - 1)
    if rng is not None:
        junk = rng.integers(0, 1 << (32 - bits), words.shape, dtype=np.int64) << bits
        words = words | junk
    return words.astype("<u4").tobytes()


def pack_image(shape, fields, junk_seed=None):
    rng = None if junk_seed is None else np.random.default_rng(junk_seed)
    grouped = fields.codes.reshape(-1, 4).astype(np.uint8)
    trits = grouped[:, 0] | (grouped[:, 1] << 2) | (grouped[:, 2] << 4) | (grouped[:, 3] << 6)

    parts = [
        MAGIC,
        trits.astype(np.uint8).tobytes(),
        _container(fields.alpha, ALPHA_BITS, rng),
        np.asarray(fields.embedding, dtype=np.int8).tobytes(),
        _container(fields.scale, SCALE_BITS, rng),
        np.asarray(fields.norm, dtype="<i2").tobytes(),
        _container(fields.cos, ROPE_BITS, rng),
        _container(fields.sin, ROPE_BITS, rng),
        _container(fields.exp, TABLE_BITS, rng),
        _container(fields.sigmoid, TABLE_BITS, rng),
    ]
    image = b"".join(parts)
    if len(image) != layout(shape).size:
        raise AssertionError("packed image size differs from the layout")
    return image


def build_image(shape, options=None):
    options = options or ImageOptions()
    fields = random_fields(shape, options)
    junk_seed = options.seed + 1 if options.container_junk else None
    return pack_image(shape, fields, junk_seed)
