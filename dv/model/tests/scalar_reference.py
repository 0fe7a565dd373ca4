# Plain Python-int forward pass, one scalar at a time, to cross-check the model

import struct

from sn_model.contract import R, S

TRIT = (0, 1, -1, 0)


def _words(image, offset, count, code):
    size = struct.calcsize(code)
    return [struct.unpack_from(code, image, offset + size * i)[0] for i in range(count)]


def _low(word, bits):
    return word & ((1 << bits) - 1)


def _signed(word, bits):
    value = _low(word, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def decode(image, shape):
    L, D, F, V, P = shape.L, 32 * shape.H, shape.F, shape.V, shape.P_ROPE
    dims = [(D, D)] * 4 + [(F, D), (F, D), (D, F)]
    offset = 8
    trit_bytes = L * (4 * D * D + 3 * D * F) // 4

    index = 0
    weights = []
    for _layer in range(L):
        matrices = []
        for rows, columns in dims:
            matrix = []
            for _row in range(rows):
                line = []
                for _column in range(columns):
                    code = (image[offset + index // 4] >> (2 * (index % 4))) & 3
                    line.append(TRIT[code])
                    index += 1
                matrix.append(line)
            matrices.append(matrix)
        weights.append(matrices)

    o_a = offset + trit_bytes
    o_e = o_a + 28 * L
    o_g = o_e + V * D
    o_n = o_g + 4 * V
    o_c = o_n + 2 * D * (2 * L + 1)
    o_s = o_c + 64 * P
    o_x = o_s + 64 * P
    o_y = o_x + 4100
    alpha = [_low(w, 18) for w in _words(image, o_a, 7 * L, "<I")]
    embedding = _words(image, o_e, V * D, "<b")
    return {
        "weights": weights,
        "alpha": [alpha[7 * layer:7 * layer + 7] for layer in range(L)],
        "embedding": [embedding[D * v:D * v + D] for v in range(V)],
        "scale": [_low(w, 18) for w in _words(image, o_g, V, "<I")],
        "norm": [_words(image, o_n + 2 * D * n, D, "<h") for n in range(2 * L + 1)],
        "cos": [[_signed(w, 17) for w in _words(image, o_c + 64 * p, 16, "<I")] for p in range(P)],
        "sin": [[_signed(w, 17) for w in _words(image, o_s + 64 * p, 16, "<I")] for p in range(P)],
        "exp": [_low(w, 17) for w in _words(image, o_x, 1025, "<I")],
        "sigmoid": [_low(w, 17) for w in _words(image, o_y, 1025, "<I")],
    }


def a8(x):
    m = max(1, max(abs(v) for v in x))
    return [R(127 * v, m) for v in x], m


def bitlinear(codes, m, matrix, alpha):
    out = []
    for row in matrix:
        a = sum(q * w for q, w in zip(codes, row))
        out.append(S(R(a * m * alpha, 127 * 262144)))
    return out


def restoring_root(u):
    root = 0
    rest = u
    for bit in range(23, -1, -1):
        trial = (root << (bit + 1)) + (1 << (2 * bit))
        if rest >= trial:
            rest -= trial
            root |= 1 << bit
    return root


def rms_root(x):
    u = R(256 * sum(v * v for v in x), len(x)) + 4295
    return u, restoring_root(u)


def rmsnorm(x, weight):
    _, r = rms_root(x)
    return [S(R(4 * v * w, max(1, r))) for v, w in zip(x, weight)]


def rope(x, position, model):
    out = list(x)
    for head in range(len(x) // 32):
        for i in range(16):
            a = x[32 * head + i]
            b = x[32 * head + i + 16]
            c = model["cos"][position][i]
            s = model["sin"][position][i]
            out[32 * head + i] = S(R(a * c - b * s, 32768))
            out[32 * head + i + 16] = S(R(b * c + a * s, 32768))
    return out


def forward(image, shape, tokens):
    model = decode(image, shape)
    L, H, T = shape.L, shape.H, len(tokens)
    X = []
    for token in tokens:
        g = model["scale"][token]
        X.append([S(R(e * g, 4096)) for e in model["embedding"][token]])

    for layer in range(L):
        weights = model["weights"][layer]
        alpha = model["alpha"][layer]

        # whole prefix K/V from the old X
        keys = []
        values = []
        for p in range(T):
            codes, m = a8(rmsnorm(X[p], model["norm"][2 * layer]))
            k = rope(bitlinear(codes, m, weights[1], alpha[1]), p, model)
            v = bitlinear(codes, m, weights[2], alpha[2])
            keys.append([a8(k[32 * h:32 * h + 32]) for h in range(H)])
            values.append([a8(v[32 * h:32 * h + 32]) for h in range(H)])

        for p in range(T):
            codes, m = a8(rmsnorm(X[p], model["norm"][2 * layer]))
            q = rope(bitlinear(codes, m, weights[0], alpha[0]), p, model)
            attended = []
            for h in range(H):
                scores = []
                for position in range(p + 1):
                    kq, km = keys[position][h]
                    t = sum(q[32 * h + i] * S(R(kq[i] * km, 127)) for i in range(32))
                    scores.append(R(R(t, 4096) * 46341, 262144))
                top = max(scores)
                weights_exp = []
                for score in scores:
                    j = R(top - score, 64)
                    weights_exp.append(model["exp"][j] if j <= 1024 else 0)
                b = sum(weights_exp)
                for i in range(32):
                    a = sum(w * S(R(values[position][h][0][i] * values[position][h][1], 127))
                            for position, w in enumerate(weights_exp))
                    attended.append(S(R(a, b)))

            codes, m = a8(attended)
            o = bitlinear(codes, m, weights[3], alpha[3])
            X[p] = [S(old + new) for old, new in zip(X[p], o)]

            codes, m = a8(rmsnorm(X[p], model["norm"][2 * layer + 1]))
            gate = bitlinear(codes, m, weights[4], alpha[4])
            up = bitlinear(codes, m, weights[5], alpha[5])
            ff = []
            for gv, uv in zip(gate, up):
                j = min(1024, R(abs(gv), 64))
                s = model["sigmoid"][j] if gv >= 0 else 65536 - model["sigmoid"][j]
                ff.append(S(R(S(R(gv * s, 65536)) * uv, 4096)))
            codes, m = a8(ff)
            down = bitlinear(codes, m, weights[6], alpha[6])
            X[p] = [S(old + new) for old, new in zip(X[p], down)]

    logits = []
    for p in range(T):
        codes, m = a8(rmsnorm(X[p], model["norm"][2 * L]))
        row = []
        for token in range(shape.V):
            a = sum(q * e for q, e in zip(codes, model["embedding"][token]))
            row.append(R(R(a * m, 127) * model["scale"][token], 16777216))
        logits.append(row)
    return logits
