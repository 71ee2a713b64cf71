import numpy as np

from abx_model import Descriptor, fp
from abx_model.desc import (IN_FP32, IN_INT8, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM, OUT_FP32,
                            OUT_INT32)

from . import graphs

_job_ids = iter(range(1, 1 << 16))


def make_job(env, indptr, row_len, indices=None, rows=None, op=OP_SUM, in_fmt=IN_FP32,
             out_fmt=OUT_FP32, codes=None, weights=None, special=0.0, place=None, **fields):
    """Place a job with random features (or the given codes) and return its descriptor."""
    indptr = np.asarray(indptr, np.int64)
    rows = rows or max(8, int(indptr[-1]) // 2 + 1)
    if indices is None:
        indices = env.rng.integers(0, rows, int(indptr[-1]))
    if codes is None:
        codes = graphs.random_features(rows, row_len, in_fmt, env.rng, special)
    if op == OP_WSUM and weights is None:
        w = (env.rng.standard_normal(len(indices)) * 2).astype(np.float32)
        weights = fp.bits32(w)
    fields.setdefault("job_id", next(_job_ids))
    fields.setdefault("bypass", 1)
    desc = Descriptor(op=op, in_fmt=in_fmt, out_fmt=out_fmt, row_len=row_len, **fields)
    return env.place(indptr, np.asarray(indices), codes, desc, weights, **(place or {}))


def degrees(values):
    return np.concatenate([[0], np.cumsum(values)]).astype(np.int64)


OPS = (OP_SUM, OP_WSUM, OP_MEAN, OP_MAX, OP_MIN)


def op_job(env, op, in_fmt, out_fmt, row_len, relu=0, special=0.1, nodes=16, **fields):
    indptr, indices = graphs.uniform(nodes, 3, 48, env.rng)
    if in_fmt == IN_INT8 and op == OP_WSUM:
        fields.setdefault("wfrac", 6)
    if in_fmt == IN_INT8 and out_fmt != OUT_INT32:
        fields.setdefault("int8_scale", int(fp.bits32(np.float32(0.0371))))
    return make_job(env, indptr, row_len, indices=indices, rows=48, op=op, in_fmt=in_fmt,
                    out_fmt=out_fmt, relu=relu, special=special, **fields)
