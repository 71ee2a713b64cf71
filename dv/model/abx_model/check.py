import ml_dtypes
import numpy as np
import scipy.sparse as sp

from . import fp

U32 = 2.0**-24


def csr(indptr, indices, columns, data=None):
    if data is None:
        data = np.ones(len(indices), np.float64)
    return sp.csr_matrix((np.asarray(data, np.float64), np.asarray(indices), np.asarray(indptr)),
                         shape=(len(indptr) - 1, columns))


def sum_bound(indptr, indices, features, out, weights=None, out_ulp=0.0):
    """SciPy float64 product against FP32 rows: |out - exact| <= (d-1) u sum|x| + output rounding.
    Returns the largest ratio of error to bound (at most 1 passes)."""
    rows = features.shape[0]
    a = csr(indptr, indices, rows, weights)
    x = features.astype(np.float64)
    exact = a @ x
    # absolute weights per edge, since abs() of the matrix would first add a
    # repeated neighbour's weights of opposite signs
    weight_abs = None if weights is None else np.abs(np.asarray(weights, np.float64))
    magnitude = csr(indptr, indices, rows, weight_abs) @ np.abs(x)
    degree = np.diff(indptr)[:, None].astype(np.float64)
    terms = degree if weights is not None else np.maximum(degree - 1, 0)
    bound = terms * U32 * (1 + U32) ** np.maximum(degree + 1, 1) * magnitude
    bound = bound + out_ulp * np.abs(exact) + 1e-45
    error = np.abs(out.astype(np.float64) - exact)
    return float(np.max(error / bound)) if error.size else 0.0


def reduceat_maxmin(indptr, features, use_max):
    """Max or min per node by NumPy reduceat with the specification's NaN and signed-zero
    rules applied on top; degree-0 nodes give +0."""
    x = np.asarray(features, np.float32)
    starts = np.asarray(indptr[:-1])
    degree = np.diff(indptr)
    rows = len(starts)
    out = np.zeros((rows, x.shape[1]), np.float32)
    live = degree > 0
    if not live.any() or x.shape[0] == 0:
        return out
    with np.errstate(all="ignore"):
        reduced = (np.maximum if use_max else np.minimum).reduceat(x, starts[live], axis=0)
    nan_any = np.logical_or.reduceat(np.isnan(x), starts[live], axis=0)
    negzero = (x == 0) & np.signbit(x)
    poszero = (x == 0) & ~np.signbit(x)
    neg_any = np.logical_or.reduceat(negzero, starts[live], axis=0)
    pos_any = np.logical_or.reduceat(poszero, starts[live], axis=0)
    zero = reduced == 0
    if use_max:
        reduced = np.where(zero & pos_any, np.float32(0.0), reduced)
    else:
        reduced = np.where(zero & neg_any, np.float32(-0.0), reduced)
    reduced = np.where(nan_any, fp.from_bits32(np.uint32(fp.CANON_NAN32)), reduced)
    out[live] = reduced
    return out


def bf16_reference(x):
    """ml-dtypes conversion FP32 to BF16 bits with the canonical NaN."""
    x = np.asarray(x, np.float32)
    with np.errstate(invalid="ignore"):
        bits = x.astype(ml_dtypes.bfloat16).view(np.uint16)
    return np.where(np.isnan(x), np.uint16(fp.CANON_NAN16), bits)


def bf16_to_fp32_reference(h):
    x = np.asarray(h, np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
    return fp.canon(x)


def int_sum_reference(indptr, indices, features_int8, weights16=None):
    """INT32 wrap-around sums by NumPy int32, independent of the summation order."""
    x = np.asarray(features_int8, np.int32)
    out = np.zeros((len(indptr) - 1, x.shape[1]), np.int32)
    with np.errstate(over="ignore"):
        for n in range(len(indptr) - 1):
            rows = x[indices[indptr[n]:indptr[n + 1]]]
            if weights16 is not None:
                rows = rows * np.asarray(weights16[indptr[n]:indptr[n + 1]], np.int32)[:, None]
            out[n] = rows.sum(axis=0, dtype=np.int32)
    return out
