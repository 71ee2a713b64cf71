import numpy as np
import pytest

from abx_model import Descriptor, fp, output_row, reduce_node
from abx_model.check import int_sum_reference, reduceat_maxmin, sum_bound
from abx_model.desc import (IN_BF16, IN_FP32, IN_INT8, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM,
                            OUT_BF16, OUT_FP32, OUT_INT32)
from abx_model.reduce import ordered_reduce, partials, row_slot

rng = np.random.default_rng(11)


def f32(x):
    return np.float32(x)


def hand_add(*xs):
    out = np.float32(xs[0])
    for x in xs[1:]:
        out = np.float32(out + np.float32(x))
    return out


def cancelling_rows(d, r):
    # large magnitudes of mixed sign, so that any change of order changes the bits
    exps = rng.integers(-8, 24, (d, r))
    return (rng.standard_normal((d, r)) * np.exp2(exps)).astype(np.float32)


def test_short_row_group_tree():
    x = cancelling_rows(11, 8)
    got = ordered_reduce(x, 8, fp.add)
    a = [np.float32(x[j] + x[j + 1]) for j in range(0, 8, 2)]
    g0 = np.float32(np.float32(a[0] + a[1]) + np.float32(a[2] + a[3]))
    b = np.float32(x[8] + x[9])
    g1 = np.float32(b + x[10])
    assert np.array_equal(fp.bits32(got), fp.bits32(np.float32(g0 + g1)))


def test_short_row_partials():
    # R = 32: two rows per group, 8 partials, 20 edges make 10 groups
    x = cancelling_rows(20, 32)
    got = ordered_reduce(x, 32, fp.add)
    groups = [np.float32(x[2 * g] + x[2 * g + 1]) for g in range(10)]
    s = [groups[q] for q in range(8)]
    s[0] = np.float32(s[0] + groups[8])
    s[1] = np.float32(s[1] + groups[9])
    t = lambda a, b: np.float32(a + b)
    want = t(t(t(s[0], s[1]), t(s[2], s[3])), t(t(s[4], s[5]), t(s[6], s[7])))
    assert np.array_equal(fp.bits32(got), fp.bits32(want))


@pytest.mark.parametrize("r,p", [(33, 8), (64, 8), (65, 4), (192, 4), (193, 2), (448, 2),
                                 (449, 1), (1024, 1)])
def test_long_row_partials(r, p):
    assert partials(r) == p and row_slot(r) == 0
    d = 19
    x = cancelling_rows(d, r)
    got = ordered_reduce(x, r, fp.add)
    s = [None] * 8
    for j in range(d):
        q = j % p
        s[q] = x[j] if s[q] is None else np.float32(s[q] + x[j])

    def t(a, b):
        if a is None:
            return b
        if b is None:
            return a
        return np.float32(a + b)

    want = t(t(t(s[0], s[1]), t(s[2], s[3])), t(t(s[4], s[5]), t(s[6], s[7])))
    assert np.array_equal(fp.bits32(got), fp.bits32(want))


def test_partial_starts_from_first_group_so_negative_zero_survives():
    x = np.full((3, 64), -0.0, np.float32)
    assert np.all(fp.bits32(ordered_reduce(x, 64, fp.add)) == 0x80000000)


def random_graph(nodes, rows, max_degree):
    degree = rng.integers(0, max_degree + 1, nodes)
    indptr = np.concatenate([[0], np.cumsum(degree)])
    indices = rng.integers(0, rows, indptr[-1])
    return indptr, indices


def node_outputs(indptr, indices, codes, desc, weights=None):
    out = []
    for n in range(len(indptr) - 1):
        sl = slice(indptr[n], indptr[n + 1])
        d = indptr[n + 1] - indptr[n]
        acc = reduce_node(codes[indices[sl]], desc, None if weights is None else weights[sl]) if d else None
        out.append(output_row(acc, desc, d))
    return np.stack(out)


@pytest.mark.parametrize("r", [1, 7, 8, 9, 16, 33, 64, 65, 200, 1024])
@pytest.mark.parametrize("op", [OP_SUM, OP_WSUM, OP_MEAN])
def test_sums_within_scipy_bound(r, op):
    rows = 50
    indptr, indices = random_graph(30, rows, 40 if r < 200 else 12)
    feats = rng.standard_normal((rows, r)).astype(np.float32)
    weights = rng.standard_normal(len(indices)).astype(np.float32) if op == OP_WSUM else None
    desc = Descriptor(op=op, row_len=r)
    out = node_outputs(indptr, indices, fp.bits32(feats), desc,
                       None if weights is None else fp.bits32(weights)).view(np.float32)
    if op == OP_MEAN:
        degree = np.maximum(np.diff(indptr), 1)[:, None]
        out = out.astype(np.float64) * degree
    ratio = sum_bound(indptr, indices, feats, out, weights, out_ulp=2**-22 if op == OP_MEAN else 0)
    assert ratio <= 1.0


@pytest.mark.parametrize("op", [OP_MAX, OP_MIN])
@pytest.mark.parametrize("fmt", [IN_FP32, IN_BF16])
def test_maxmin_against_reduceat(op, fmt):
    rows, r = 40, 16
    indptr, indices = random_graph(60, rows, 9)
    pool = np.array([0x00000000, 0x80000000, 0x7FC00000, 0xFFC00005, 0x7F800001, 0x3F800000,
                     0xBF800000, 0x7F800000, 0xFF800000], np.uint32)
    bits = rng.choice(pool, (rows, r)).astype(np.uint32)
    bits[rng.random((rows, r)) < 0.4] = 0
    bits = np.where(rng.random((rows, r)) < 0.3, 0x80000000, bits).astype(np.uint32)
    if fmt == IN_BF16:
        codes = (bits >> 16).astype(np.uint32)
        values = fp.bf16_to_fp32(codes)
    else:
        codes = bits
        values = fp.from_bits32(bits)
    desc = Descriptor(op=op, in_fmt=fmt, row_len=r)
    got = node_outputs(indptr, indices, codes, desc)
    gathered = values[indices]
    want = fp.bits32(reduceat_maxmin(indptr, gathered, op == OP_MAX))
    assert np.array_equal(got, want)


@pytest.mark.parametrize("op", [OP_SUM, OP_WSUM, OP_MAX, OP_MIN])
def test_int8_exact(op):
    rows, r = 30, 24
    indptr, indices = random_graph(40, rows, 30)
    feats = rng.integers(-128, 128, (rows, r))
    weights = rng.standard_normal(len(indices)).astype(np.float32) * 40
    desc = Descriptor(op=op, in_fmt=IN_INT8, out_fmt=OUT_INT32, row_len=r, wfrac=4 if op == OP_WSUM else 0)
    got = node_outputs(indptr, indices, feats, desc, fp.bits32(weights)).astype(np.uint32)
    if op in (OP_SUM, OP_WSUM):
        w16 = None
        if op == OP_WSUM:
            w16 = np.clip(np.round(weights.astype(np.float64) * 16), -32768, 32767).astype(np.int32)
        want = int_sum_reference(indptr, indices, feats, w16).view(np.uint32)
    else:
        want = np.zeros((len(indptr) - 1, r), np.int32)
        for n in range(len(indptr) - 1):
            if indptr[n + 1] > indptr[n]:
                g = feats[indices[indptr[n]:indptr[n + 1]]]
                want[n] = g.max(axis=0) if op == OP_MAX else g.min(axis=0)
        want = want.view(np.uint32)
    assert np.array_equal(got, want)


def test_int8_wraps_like_int32():
    feats = np.full((1, 4), 127)
    desc = Descriptor(op=OP_WSUM, in_fmt=IN_INT8, out_fmt=OUT_INT32, row_len=4, wfrac=0)
    w = fp.bits32(np.float32(32767.0))
    acc = reduce_node(np.repeat(feats, 600, axis=0), desc, [w] * 600)
    want = (127 * 32767 * 600 + 2**31) % 2**32 - 2**31
    assert int(acc[0]) == want


def test_int8_scaled_output_within_one_ulp_of_float64():
    rows, r = 20, 64
    indptr, indices = random_graph(25, rows, 20)
    feats = rng.integers(-128, 128, (rows, r))
    scale = np.float32(0.0123)
    for op in (OP_SUM, OP_MEAN):
        desc = Descriptor(op=op, in_fmt=IN_INT8, out_fmt=OUT_FP32, row_len=r,
                          int8_scale=int(fp.bits32(scale)))
        got = node_outputs(indptr, indices, feats, desc).view(np.float32).astype(np.float64)
        for n in range(len(indptr) - 1):
            d = indptr[n + 1] - indptr[n]
            if not d:
                assert not got[n].any()
                continue
            exact = feats[indices[indptr[n]:indptr[n + 1]]].sum(axis=0) * float(scale)
            if op == OP_MEAN:
                exact = exact / d
            ulp = np.spacing(np.abs(exact).astype(np.float32)).astype(np.float64)
            assert np.all(np.abs(got[n] - exact) <= ulp)


def test_degree_zero_and_relu_and_bf16_output():
    desc = Descriptor(op=OP_SUM, row_len=4, out_fmt=OUT_BF16, relu=1)
    assert list(output_row(None, desc, 0)) == [0, 0, 0, 0]
    x = fp.from_bits32(np.array([0x80000000, 0xBF800000, 0xFFC00005, 0x3F808000], np.uint32))
    acc = reduce_node(fp.bits32(x)[None, :], desc)
    assert list(output_row(acc, desc, 1)) == [0, 0, 0x7FC0, 0x3F80]
    desc = desc.copy(out_fmt=OUT_FP32)
    assert list(output_row(acc, desc, 1)) == [0, 0, fp.CANON_NAN32, 0x3F808000]
    desc = desc.copy(op=OP_MEAN, relu=0)
    assert list(output_row(acc, desc, 1)) == [0x80000000, 0xBF800000, fp.CANON_NAN32, 0x3F808000]


def test_sum_bound_repeated_neighbour_weights_of_both_signs():
    x = np.array([[-0.16526], [11.677345]], np.float32)
    w = np.array([-1.9042, -3.1847, 3.5071], np.float32)
    indptr = np.array([0, 3])
    indices = np.array([0, 1, 1])
    total = np.float32(0)
    for edge, column in enumerate(indices):
        product = np.float32(w[edge] * x[column, 0])
        total = product if edge == 0 else np.float32(total + product)
    out = np.array([[total]], np.float32)
    assert sum_bound(indptr, indices, x, out, w) <= 1.0
    assert sum_bound(indptr, indices, x, out + np.float32(0.01), w) > 1.0
