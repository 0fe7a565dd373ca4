# Integer operators of the INT-C16 integer contract v1.1

import math

import numpy as np

# activation range, signed 20 bits
ACT_MIN = -(1 << 19)
ACT_MAX = (1 << 19) - 1

# fixed divisors and constants
CODE_MAX = 127
ALPHA_ONE = 1 << 18
LINEAR_DIVISOR = CODE_MAX * ALPHA_ONE
EMBED_DIVISOR = 4096
RMS_EPSILON = 4295
ROPE_ONE = 32768
SCORE_DIVISOR = 4096
INV_ROOT_HEAD = 46341
INV_ROOT_DIVISOR = 1 << 18
EXP_STEP = 64
TABLE_LAST = 1024
SIGMOID_ONE = 65536
FF_DIVISOR = 4096
HEAD_DIVISOR = 1 << 24

# shape constants
HEAD_DIM = 32
ROPE_PAIRS = 16
TOP_K = 40
EOS = 2

# Every array argument of the vectorized operators stays below this bound. We
# check it at run time because numpy wraps silently on int64 overflow.
ARRAY_BOUND = 1 << 62


def R(n, d):
    """Signed round to nearest, ties to even, on Python ints."""
    if d <= 0:
        raise ValueError("divisor must be positive")
    q, r = divmod(abs(n), d)
    if 2 * r > d or (2 * r == d and q & 1):
        q += 1
    return -q if n < 0 else q


def S(n):
    return min(max(n, ACT_MIN), ACT_MAX)


def R_array(n, d):
    """Vectorized R on int64 arrays, with d broadcast against n."""
    n = np.asarray(n, dtype=np.int64)
    d = np.asarray(d, dtype=np.int64)
    if n.size and int(np.abs(n).max()) >= ARRAY_BOUND:
        raise OverflowError("numerator outside the int64 range of R_array")
    if d.size and int(d.min()) <= 0:
        raise ValueError("divisor must be positive")

    q, r = np.divmod(np.abs(n), d)
    up = (2 * r > d) | ((2 * r == d) & ((q & 1) == 1))
    q = q + up
    return np.where(n < 0, -q, q)


def S_array(n):
    return np.clip(n, ACT_MIN, ACT_MAX)


def isqrt(u):
    # The 24-iteration restoring root equals floor(sqrt(u)) for every u below
    # 2^48, and the scaled RMS sum stays below 2^47 at every width.
    return math.isqrt(u)


# A8 quantization

def a8(x):
    """Per-row A8 of the last axis. Returns codes and maxima."""
    x = np.asarray(x, dtype=np.int64)
    m = np.maximum(1, np.abs(x).max(axis=-1))
    # |127 x| < 2^27
    q = R_array(CODE_MAX * x, m[..., None])
    return q, m


def dequantize(q, m):
    # |q m| <= 127 * 2^19
    return S_array(R_array(q * m[..., None], CODE_MAX))


# BitLinear

def bitlinear(q, m, weights, alpha):
    """q [rows, in] codes, m [rows] maxima, weights [out, in] in -1..1."""
    # |a| <= 1376 * 127 < 2^18
    a = np.asarray(q, dtype=np.int64) @ weights.astype(np.int64).T
    # |a m alpha| < 2^18 * 2^20 * 2^18 = 2^56
    return S_array(R_array(a * m[:, None] * int(alpha), LINEAR_DIVISOR))


# RMSNorm

def rms_sum(x):
    """RMS sum u of every row of x [rows, D], with the squares scaled by 256/D."""
    x = np.asarray(x, dtype=np.int64)
    heads = x.shape[1] // HEAD_DIM
    # sum of at most 512 squares is at most 2^47, and u stays below 2^47
    sums = (x * x).sum(axis=1)
    return [R(8 * int(total), heads) + RMS_EPSILON for total in sums]


def rmsnorm(x, weight):
    x = np.asarray(x, dtype=np.int64)
    r = np.array([max(1, isqrt(u)) for u in rms_sum(x)], dtype=np.int64)
    # |4 x w| <= 4 * 2^19 * 2^15 = 2^36
    return S_array(R_array(4 * x * weight[None, :], r[:, None]))


# RoPE

def rope(x, positions, cos_table, sin_table):
    """Rotate pairs (i, i+16) of every head of x [rows, D] at the given positions."""
    x = np.asarray(x, dtype=np.int64)
    rows, width = x.shape
    heads = x.reshape(rows, width // HEAD_DIM, HEAD_DIM)
    a = heads[:, :, :ROPE_PAIRS]
    b = heads[:, :, ROPE_PAIRS:]
    c = cos_table[positions][:, None, :]
    s = sin_table[positions][:, None, :]

    # |a c| + |b s| <= 2 * 2^19 * 2^16 = 2^36
    new_a = S_array(R_array(a * c - b * s, ROPE_ONE))
    new_b = S_array(R_array(b * c + a * s, ROPE_ONE))
    return np.concatenate([new_a, new_b], axis=2).reshape(rows, width)


# attention

def exp_weights(delta, exp_table):
    """EXP weight of nonnegative score deltas, zero past the table."""
    j = R_array(delta, EXP_STEP)
    return np.where(j <= TABLE_LAST, exp_table[np.minimum(j, TABLE_LAST)], 0)


def attention(q, k_codes, k_max, v_codes, v_max, exp_table):
    """Causal attention of every row over rows 0..p.

    q [T, D] after RoPE, k_codes and v_codes [T, H, 32], maxima [T, H].
    Row p attends to window positions 0..p.
    """
    rows = q.shape[0]
    heads = k_codes.shape[1]
    k = dequantize(k_codes, k_max)
    v = dequantize(v_codes, v_max)
    qh = np.asarray(q, dtype=np.int64).reshape(rows, heads, HEAD_DIM)

    # scores [H, T query, T key], |t| <= 32 * 2^38 = 2^43
    t = np.einsum("phi,khi->hpk", qh, k)
    # |R(t, 4096) * 46341| < 2^32 * 2^16
    score = R_array(R_array(t, SCORE_DIVISOR) * INV_ROOT_HEAD, INV_ROOT_DIVISOR)

    causal = np.tril(np.ones((rows, rows), dtype=bool))[None, :, :]
    top = np.where(causal, score, np.iinfo(np.int64).min).max(axis=2)
    delta = np.where(causal, top[:, :, None] - score, 0)
    weight = np.where(causal, exp_weights(delta, exp_table), 0)

    # b <= 256 * 2^17, |a| <= 256 * 2^17 * 2^19 = 2^44 (2^43 with EXP[0] = 65536)
    b = weight.sum(axis=2)
    a = np.einsum("hpk,khi->phi", weight, v)
    if int(b.min()) <= 0:
        raise ValueError("softmax denominator is zero, EXP table has no weight")
    out = S_array(R_array(a, b.T[:, :, None]))
    return out.reshape(rows, heads * HEAD_DIM)


# FFN

def silu_product(gate, up, sigmoid_table):
    gate = np.asarray(gate, dtype=np.int64)
    j = np.minimum(TABLE_LAST, R_array(np.abs(gate), EXP_STEP))
    s = np.where(gate >= 0, sigmoid_table[j], SIGMOID_ONE - sigmoid_table[j])
    # |gate s| <= 2^19 * 2^17, |silu up| <= 2^38
    silu = S_array(R_array(gate * s, SIGMOID_ONE))
    return S_array(R_array(silu * up, FF_DIVISOR))


def residual(old, branch):
    return S_array(np.asarray(old, dtype=np.int64) + branch)


# embedding and tied head

def embed(tokens, embedding, scale):
    e = embedding[tokens]
    g = scale[tokens]
    # |e g| <= 127 * 2^18
    return S_array(R_array(e * g[:, None], EMBED_DIVISOR))


def head(q, m, embedding, scale):
    """Logits [rows, V] from final codes q [rows, D] and maxima m [rows]."""
    # |a| <= 512 * 127^2 < 2^23
    a = np.asarray(q, dtype=np.int64) @ embedding.astype(np.int64).T
    # |a m| < 2^43, |b g| < 2^37 * 2^18
    b = R_array(a * m[:, None], CODE_MAX)
    return R_array(b * scale[None, :], HEAD_DIVISOR)


# selection

def argmax(logits):
    best = 0
    for token, value in enumerate(logits):
        if value > logits[best]:
            best = token
    return best


def top_list(logits):
    order = sorted(range(len(logits)), key=lambda token: (-int(logits[token]), token))
    return order[:TOP_K]


def sample_weights(logits, exp_table):
    """Top-40 tokens and their EXP weights, in selection order."""
    tokens = top_list(logits)
    top = int(logits[tokens[0]])
    weights = []
    for token in tokens:
        delta = R(5 * (top - int(logits[token])), 4)
        j = R(delta, EXP_STEP)
        weights.append(int(exp_table[j]) if j <= TABLE_LAST else 0)
    return tokens, weights


def sample(logits, word, exp_table):
    tokens, weights = sample_weights(logits, exp_table)
    total = sum(weights)
    target = (int(word) * total) >> 32
    running = 0
    for token, weight in zip(tokens, weights):
        running += weight
        if running > target:
            return token
    raise ValueError("no token selected, total weight is zero")


def xorshift32(state):
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state
