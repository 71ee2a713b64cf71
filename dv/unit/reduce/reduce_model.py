"""Independent NumPy model of the reduction order and output packing."""
import ml_dtypes
import numpy as np

from fp_vectors import degree_factor, round_exact, scale_reference

CANONICAL_NAN = 0x7FC00000
CANONICAL_NAN_BF16 = 0x7FC0

OP_SUM, OP_WSUM, OP_MEAN, OP_MAX, OP_MIN = range(5)
IN_FP32, IN_BF16, IN_INT8 = range(3)
OUT_FP32, OUT_BF16, OUT_INT32 = range(3)


def as_float(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def as_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def is_nan(bits):
    bits = np.asarray(bits, dtype=np.uint32)
    return ((bits >> 23) & 0xFF == 0xFF) & (bits & 0x7FFFFF != 0)


def canonical(bits):
    bits = np.asarray(bits, dtype=np.uint32)
    return np.where(is_nan(bits), np.uint32(CANONICAL_NAN), bits).astype(np.uint32)


def row_shape(row_len):
    chunks = -(-row_len // 64)
    if row_len <= 32:
        slot = 8 if row_len <= 8 else 16 if row_len <= 16 else 32
        return chunks, slot, 64 // slot, 8
    partials = 8 if chunks == 1 else 4 if chunks <= 3 else 2 if chunks <= 7 else 1
    return chunks, 0, 1, partials


def combine(op, integer, a, b):
    """One lanewise step on uint32 bit patterns; None is an absent operand."""
    if a is None:
        return b
    if b is None:
        return a
    if integer:
        x = a.view(np.int32)
        y = b.view(np.int32)
        if op == OP_MAX:
            return np.maximum(x, y).view(np.uint32)
        if op == OP_MIN:
            return np.minimum(x, y).view(np.uint32)
        with np.errstate(over="ignore"):
            return (x + y).view(np.uint32)
    fa, fb = as_float(a), as_float(b)
    with np.errstate(all="ignore"):
        if op in (OP_MAX, OP_MIN):
            picked = np.maximum(fa, fb) if op == OP_MAX else np.minimum(fa, fb)
            result = as_bits(picked)
            both_zero = ((a & 0x7FFFFFFF) == 0) & ((b & 0x7FFFFFFF) == 0)
            signed_zero = (a & b) if op == OP_MAX else (a | b)
            result = np.where(both_zero, signed_zero, result)
            result = np.where(is_nan(a) | is_nan(b), np.uint32(CANONICAL_NAN), result)
            return result.astype(np.uint32)
        return canonical(as_bits(fa + fb))


def decode_fp32(bits):
    """(sign, significand, exponent) of a finite binary32 value, significand * 2^exponent."""
    field = (bits >> 23) & 0xFF
    significand = (bits & 0x7FFFFF) | (0x800000 if field else 0)
    return bits >> 31, significand, max(field, 1) - 150


def weight_fixed(bits, wfrac):
    """FP32 weight to a signed 16-bit fixed-point value with wfrac fraction bits, RNE, saturated."""
    field = (bits >> 23) & 0xFF
    if field == 0xFF:
        if bits & 0x7FFFFF:
            return 0
        return -32768 if bits >> 31 else 32767
    sign, significand, exponent = decode_fp32(bits)
    exponent += wfrac
    if exponent >= 0:
        magnitude = significand << exponent
    else:
        magnitude, rest = divmod(significand, 1 << -exponent)
        half = 1 << (-exponent - 1)
        if rest > half or (rest == half and magnitude & 1):
            magnitude += 1
    value = -magnitude if sign else magnitude
    return max(-32768, min(32767, value))


def wrap32(value):
    return int(value) & 0xFFFFFFFF


def reduce_node(job, rows, weights):
    """Node result bits (R lanes) in the specified summation order."""
    op = job["op"]
    integer = job["in_fmt"] == IN_INT8
    row_len = job["row_len"]
    _, slot, per_group, partials = row_shape(row_len)
    if op == OP_WSUM and integer:
        # exact modulo 2^32, so the order does not matter
        total = [0] * row_len
        for row, weight in zip(rows, weights):
            w16 = weight_fixed(int(weight), job["wfrac"])
            lanes = np.asarray(row, dtype=np.uint32).view(np.int32)
            assert all(-128 <= int(v) < 128 for v in lanes), "INT8 lanes arrive sign-extended"
            total = [t + int(v) * w16 for t, v in zip(total, lanes)]
        return np.array([wrap32(t) for t in total], dtype=np.uint32)
    if op == OP_WSUM:
        with np.errstate(all="ignore"):
            rows = [canonical(as_bits(as_float(r) * np.float32(as_float(np.uint32(w)))))
                    for r, w in zip(rows, weights)]
    if slot:
        groups = []
        for start in range(0, len(rows), per_group):
            level = list(rows[start:start + per_group]) + [None] * (per_group - len(rows[start:start + per_group]))
            while len(level) > 1:
                level = [combine(op, integer, level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
            groups.append(level[0])
    else:
        groups = list(rows)
    partial = [None] * 8
    for index, group in enumerate(groups):
        q = index % partials
        partial[q] = group if partial[q] is None else combine(op, integer, partial[q], group)
    c = lambda a, b: combine(op, integer, a, b)
    return c(c(c(partial[0], partial[1]), c(partial[2], partial[3])),
             c(c(partial[4], partial[5]), c(partial[6], partial[7])))


def int8_scaled(job, value, degree):
    """V = A * int8_scale (* 2^-wfrac) (* M * 2^-(31+L)), ReLU, then one rounding; binary32 bits."""
    narrow = job["out_fmt"] == OUT_BF16
    scale = job["int8_scale"]
    a = value - (1 << 32) if value >> 31 else value
    scale_field = (scale >> 23) & 0xFF
    scale_sign = scale >> 31
    sign = int(a < 0) ^ scale_sign
    if scale_field == 0xFF and scale & 0x7FFFFF:
        return CANONICAL_NAN
    if scale_field == 0xFF:
        if a == 0:
            return CANONICAL_NAN
        return 0 if job["relu"] and sign else (sign << 31) | 0x7F800000
    if job["relu"] and sign:
        return 0
    _, significand, exponent = decode_fp32(scale)
    numerator = abs(a) * significand
    if job["op"] == OP_WSUM:
        exponent -= job["wfrac"]
    if job["op"] == OP_MEAN:
        factor, shift = degree_factor(degree)
        numerator *= factor
        exponent -= shift
    if numerator == 0:
        return sign << 31
    rounded = round_exact(sign, numerator, exponent, 8 if narrow else 24)
    return rounded << 16 if narrow else rounded


def output_bytes(job, result, degree):
    """Bytes of one output row after ReLU, the mean scaling and the output conversion."""
    result = np.asarray(result, dtype=np.uint32)
    integer = job["in_fmt"] == IN_INT8
    if integer and job["out_fmt"] != OUT_INT32:
        scaled = [int8_scaled(job, int(value), degree) for value in result]
        if job["out_fmt"] == OUT_BF16:
            return np.array([value >> 16 for value in scaled], dtype="<u2").tobytes()
        return np.array(scaled, dtype="<u4").tobytes()
    if job["relu"]:
        if integer:
            result = np.where(result.view(np.int32) < 0, np.uint32(0), result)
        else:
            result = np.where((result >> 31 == 1) & ~is_nan(result), np.uint32(0), result)
    if job["op"] == OP_MEAN:
        factor, shift = degree_factor(degree)
        narrow = job["out_fmt"] == OUT_BF16
        scaled = [scale_reference(int(value), factor, shift, narrow) for value in result]
        if narrow:
            return np.array([value >> 16 for value in scaled], dtype="<u2").tobytes()
        return np.array(scaled, dtype="<u4").tobytes()
    if job["out_fmt"] == OUT_BF16:
        narrowed = as_float(result).astype(ml_dtypes.bfloat16).view(np.uint16)
        nan = is_nan(result)
        narrowed = np.where(nan, np.uint16(CANONICAL_NAN_BF16), narrowed).astype("<u2")
        return narrowed.tobytes()
    if not integer:
        result = canonical(result)
    return result.astype("<u4").tobytes()


def output_elem_bytes(job):
    return 2 if job["out_fmt"] == OUT_BF16 else 4
