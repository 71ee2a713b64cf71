import numpy as np

from . import fp
from .desc import (IN_FP32, IN_INT8, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM,
                   OUT_BF16, OUT_FP32, OUT_INT32)

LANES = 64


def row_slot(row_len):
    if row_len <= 8:
        return 8
    if row_len <= 16:
        return 16
    if row_len <= 32:
        return 32
    return 0


def chunks(row_len):
    return (row_len + LANES - 1) // LANES


def partials(row_len):
    c = chunks(row_len)
    if row_slot(row_len) or c == 1:
        return 8
    if c <= 3:
        return 4
    if c <= 7:
        return 2
    return 1


def mean_factor(degree):
    """Degree reciprocal of the specification: M * 2^-(31+L), L = floor(log2 d)."""
    degree = int(degree)
    shift = degree.bit_length() - 1
    return (1 << (31 + shift)) // degree, 31 + shift


def weight_fixed(weight_bits, wfrac):
    """FP32 weight to signed 16-bit fixed point with wfrac fraction bits, RNE, saturating."""
    value = fp.decode32(weight_bits)
    if value[0] == "nan":
        return 0
    if value[0] == "inf":
        return -32768 if value[1] else 32767
    sign, mantissa, exponent = value
    exponent += wfrac
    if exponent >= 0:
        r = mantissa << exponent
    else:
        shift = -exponent
        r = mantissa >> shift
        rest = mantissa & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and (r & 1)):
            r += 1
    r = -r if sign else r
    return max(-32768, min(32767, r))


def wrap32(x):
    x = np.asarray(x, dtype=np.int64) & 0xFFFFFFFF
    return np.where(x >= 1 << 31, x - (1 << 32), x).astype(np.int64)


def _pair_tree(items, combine):
    level = list(items)
    while len(level) > 1:
        nxt = []
        for i in range(0, len(level), 2):
            a = level[i]
            b = level[i + 1] if i + 1 < len(level) else None
            if a is None:
                nxt.append(b)
            elif b is None:
                nxt.append(a)
            else:
                nxt.append(combine(a, b))
        level = nxt
    return level[0]


def ordered_reduce(rows, row_len, combine):
    """Reduce the d rows (d x row_len float32) of one node in the specification's order."""
    degree = rows.shape[0]
    slot = row_slot(row_len)
    if slot:
        k = LANES // slot
        groups = []
        for g in range(0, degree, k):
            members = [rows[j] for j in range(g, min(g + k, degree))]
            members += [None] * (k - len(members))
            groups.append(_pair_tree(members, combine))
    else:
        groups = [rows[j] for j in range(degree)]
    count = partials(row_len)
    acc = [None] * 8
    for g, group in enumerate(groups):
        q = g % count
        acc[q] = group if acc[q] is None else combine(acc[q], group)
    return _pair_tree(acc, combine)


GROUPINGS = ("own", "shared", "packed")


def lane_groups(degrees, row_len, grouping="own"):
    """Lane groups of a run of nodes of short rows, each a list of k positions holding
    (node, edge) or None, node and edge counted from 0 within the run.

    own: a group holds rows of one node. shared: a node's last group of r < k rows sits
    in an aligned block of 2^ceil(log2 r) positions of a group that following nodes fill.
    packed: every row takes the next position whatever its node (max and min only)."""
    k = LANES // row_slot(row_len)
    groups = []
    fill = k
    for node, degree in enumerate(int(d) for d in degrees):
        if grouping == "packed":
            for edge in range(degree):
                if fill == k:
                    groups.append([None] * k)
                    fill = 0
                groups[-1][fill] = (node, edge)
                fill += 1
            continue
        whole, rest = divmod(degree, k)
        for g in range(whole):
            groups.append([(node, g * k + i) for i in range(k)])
            fill = k
        if not rest:
            continue
        block = 1 << (rest - 1).bit_length()
        offset = -(-fill // block) * block
        if grouping == "own" or offset + block > k:
            groups.append([None] * k)
            offset = 0
        for i in range(rest):
            groups[-1][offset + i] = (node, whole * k + i)
        fill = offset + block
    return groups


def _segmented_tree(cells, combine):
    """Pairing tree over the positions of one group that adds only rows of the same node;
    returns the (node, value) runs left at the root, in position order."""
    level = [[] if c is None else [c] for c in cells]
    while len(level) > 1:
        nxt = []
        for i in range(0, len(level), 2):
            left, right = level[i], level[i + 1]
            if left and right and left[-1][0] == right[0][0]:
                joined = (left[-1][0], combine(left[-1][1], right[0][1]))
                nxt.append(left[:-1] + [joined] + right[1:])
            else:
                nxt.append(left + right)
        level = nxt
    return level[0]


def grouped_reduce(node_rows, row_len, combine, grouping="own"):
    """Node results of a run of nodes of short rows, reduced through the lane groups of the
    given grouping; a node's partial accumulators take its own groups in order."""
    degrees = [len(rows) for rows in node_rows]
    values = [[] for _ in node_rows]
    for group in lane_groups(degrees, row_len, grouping):
        cells = [None if c is None else (c[0], node_rows[c[0]][c[1]]) for c in group]
        for node, value in _segmented_tree(cells, combine):
            values[node].append(value)
    count = partials(row_len)
    results = []
    for groups in values:
        if not groups:
            results.append(None)
            continue
        acc = [None] * 8
        for g, group in enumerate(groups):
            q = g % count
            acc[q] = group if acc[q] is None else combine(acc[q], group)
        results.append(_pair_tree(acc, combine))
    return results


def float_rows(raw, in_fmt):
    if in_fmt == IN_FP32:
        return fp.canon(fp.from_bits32(raw.astype(np.uint32)))
    return fp.bf16_to_fp32(raw.astype(np.uint32))


def reduce_node(raw, desc, weights=None):
    """Node accumulator: float32 lanes for FP32/BF16 input, int64 (INT32 values) for INT8.

    raw holds the d rows as element codes: FP32 bits, BF16 bits or INT8 values."""
    op = desc.op
    if desc.in_fmt == IN_INT8:
        values = raw.astype(np.int64)
        if op == OP_WSUM:
            w16 = np.array([weight_fixed(w, desc.wfrac) for w in weights], np.int64)
            return wrap32((values * w16[:, None]).sum(axis=0))
        if op in (OP_SUM, OP_MEAN):
            return wrap32(values.sum(axis=0))
        if op == OP_MAX:
            return values.max(axis=0)
        return values.min(axis=0)
    x = float_rows(raw, desc.in_fmt)
    if op == OP_WSUM:
        w = fp.from_bits32(np.asarray(weights, np.uint32))
        x = fp.mul(x, w[:, None])
    combine = {OP_MAX: fp.fmax, OP_MIN: fp.fmin}.get(op, fp.add)
    return ordered_reduce(x, desc.row_len, combine)


def reduce_nodes(node_raw, desc, node_weights=None, grouping="own"):
    """Accumulators of a run of nodes (None for degree 0). Short float rows go through the
    lane groups of the grouping; every other case reduces node by node."""
    if grouping not in GROUPINGS:
        raise ValueError(f"unknown grouping {grouping}")
    node_weights = node_weights or [None] * len(node_raw)
    if grouping == "own" or desc.in_fmt == IN_INT8 or not row_slot(desc.row_len):
        return [reduce_node(raw, desc, w) if len(raw) else None
                for raw, w in zip(node_raw, node_weights)]
    if grouping == "packed" and desc.op not in (OP_MAX, OP_MIN):
        raise ValueError("packed groups change the order of a sum")
    rows = []
    for raw, weights in zip(node_raw, node_weights):
        x = float_rows(np.asarray(raw), desc.in_fmt) if len(raw) else np.zeros((0, desc.row_len), np.float32)
        if desc.op == OP_WSUM and len(raw):
            x = fp.mul(x, fp.from_bits32(np.asarray(weights, np.uint32))[:, None])
        rows.append(x)
    combine = {OP_MAX: fp.fmax, OP_MIN: fp.fmin}.get(desc.op, fp.add)
    return grouped_reduce(rows, desc.row_len, combine, grouping)


def _relu_bits32(bits):
    bits = np.asarray(bits, np.uint32)
    negative = (bits & 0x80000000) != 0
    nan = (bits & 0x7FFFFFFF) > 0x7F800000
    return np.where(negative & ~nan, np.uint32(0), bits).astype(np.uint32)


def _exact_scaled(acc_values, desc, degree, from_int):
    """Output bits of an exactly scaled result (mean, INT8 scale), rounded once."""
    fmt = fp.FP32 if desc.out_fmt == OUT_FP32 else fp.BF16
    width = 32 if desc.out_fmt == OUT_FP32 else 16
    canon_nan = fp.CANON_NAN32 if width == 32 else fp.CANON_NAN16
    inf = 0x7F800000 if width == 32 else 0x7F80
    factor, shift = (1, 0)
    if desc.op == OP_MEAN:
        factor, shift = mean_factor(degree)
    scale = None
    if from_int:
        scale = fp.decode32(desc.int8_scale)
        if desc.op == OP_WSUM:
            shift += desc.wfrac
    out = np.zeros(len(acc_values), np.uint32)
    for i, a in enumerate(acc_values):
        if from_int:
            a = int(a)
            sign, mantissa, exponent = (1 if a < 0 else 0), abs(a), 0
            if scale[0] == "nan" or (scale[0] == "inf" and a == 0):
                out[i] = canon_nan
                continue
            if scale[0] == "inf":
                s = sign ^ scale[1]
                out[i] = 0 if (desc.relu and s) else (s << (width - 1)) | inf
                continue
            sign ^= scale[0]
            mantissa *= scale[1]
            exponent += scale[2]
        else:
            value = fp.decode32(int(a))
            if value[0] == "nan":
                out[i] = canon_nan
                continue
            if value[0] == "inf":
                s = value[1]
                out[i] = 0 if (desc.relu and s) else (s << (width - 1)) | inf
                continue
            sign, mantissa, exponent = value
        mantissa *= factor
        exponent -= shift
        if desc.relu and sign:
            out[i] = 0
            continue
        out[i] = fp.round_dyadic(sign, mantissa, exponent, fmt)
    return out


def output_row(acc, desc, degree):
    """Output element codes of one node: uint32 for FP32/INT32 output, uint16 for BF16."""
    r = desc.row_len
    if degree == 0:
        return np.zeros(r, np.uint16 if desc.out_fmt == OUT_BF16 else np.uint32)
    if desc.in_fmt == IN_INT8:
        acc = np.asarray(acc, np.int64)[:r]
        if desc.out_fmt == OUT_INT32:
            if desc.relu:
                acc = np.maximum(acc, 0)
            return (acc & 0xFFFFFFFF).astype(np.uint32)
        return _exact_scaled(acc, desc, degree, True).astype(
            np.uint32 if desc.out_fmt == OUT_FP32 else np.uint16)
    bits = fp.bits32(acc)[:r]
    if desc.op == OP_MEAN:
        out = _exact_scaled(bits, desc, degree, False)
        return out.astype(np.uint32 if desc.out_fmt == OUT_FP32 else np.uint16)
    if desc.relu:
        bits = _relu_bits32(bits)
    if desc.out_fmt == OUT_FP32:
        return bits.astype(np.uint32)
    return fp.fp32_to_bf16(fp.from_bits32(bits))


def row_bytes_of(codes, out_fmt):
    if out_fmt == OUT_BF16:
        return np.asarray(codes, np.uint16).astype("<u2").tobytes()
    return np.asarray(codes, np.uint32).astype("<u4").tobytes()
