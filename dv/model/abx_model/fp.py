import numpy as np

CANON_NAN32 = 0x7FC00000
CANON_NAN16 = 0x7FC0

FP32 = (24, -126, 127, 8)
BF16 = (8, -126, 127, 8)


def bits32(x):
    return np.asarray(x, dtype=np.float32).view(np.uint32)


def from_bits32(b):
    return np.asarray(b, dtype=np.uint32).view(np.float32)


def canon(x):
    x = np.asarray(x, dtype=np.float32)
    return np.where(np.isnan(x), from_bits32(np.full(x.shape, CANON_NAN32, np.uint32)), x)


def add(a, b):
    with np.errstate(all="ignore"):
        return canon(np.float32(a) + np.float32(b))


def mul(a, b):
    with np.errstate(all="ignore"):
        return canon(np.float32(a) * np.float32(b))


def order_key(x):
    # signed integer key in which -0 sorts below +0; NaN lanes are handled by the caller
    b = bits32(x).astype(np.int64)
    magnitude = b & 0x7FFFFFFF
    return np.where(b & 0x80000000, -magnitude - 1, magnitude)


def _pick(a, b, take_a):
    a = np.asarray(a, dtype=np.float32)
    b = np.asarray(b, dtype=np.float32)
    nan = np.isnan(a) | np.isnan(b)
    r = np.where(take_a, a, b)
    return np.where(nan, from_bits32(np.full(r.shape, CANON_NAN32, np.uint32)), r)


def fmax(a, b):
    return _pick(a, b, order_key(a) >= order_key(b))


def fmin(a, b):
    return _pick(a, b, order_key(a) <= order_key(b))


def bf16_to_fp32(h):
    b = np.asarray(h, dtype=np.uint32) << 16
    return canon(from_bits32(b))


def fp32_to_bf16(x):
    # round to nearest even on the upper half, overflow to infinity by carry
    b = bits32(canon(x)).astype(np.uint64)
    nan = np.isnan(np.asarray(x, dtype=np.float32))
    rounded = (b + 0x7FFF + ((b >> 16) & 1)) >> 16
    return np.where(nan, CANON_NAN16, rounded).astype(np.uint16)


def decode32(bits):
    """FP32 bits to (sign, mantissa, exponent) with value (-1)^sign * mantissa * 2^exponent,
    or ('inf', sign) / ('nan',) for the special values."""
    bits = int(bits)
    sign = bits >> 31
    e = (bits >> 23) & 0xFF
    f = bits & 0x7FFFFF
    if e == 0xFF:
        return ("nan",) if f else ("inf", sign)
    if e == 0:
        return (sign, f, -149)
    return (sign, f | (1 << 23), e - 150)


def round_dyadic(sign, mantissa, exponent, fmt):
    """Round (-1)^sign * mantissa * 2^exponent (mantissa >= 0) to FP32 or BF16 bits, RNE,
    subnormals kept, overflow to infinity."""
    p, emin, emax, ebits = fmt
    width = p + ebits
    if mantissa == 0:
        return sign << (width - 1)
    top = exponent + mantissa.bit_length() - 1
    quantum = max(top, emin) - p + 1
    shift = quantum - exponent
    if shift <= 0:
        r = mantissa << -shift
    else:
        r = mantissa >> shift
        rest = mantissa & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and (r & 1)):
            r += 1
    if r >= (1 << p):
        r >>= 1
        quantum += 1
    if r < (1 << (p - 1)):
        return (sign << (width - 1)) | r
    top = quantum + p - 1
    if top > emax:
        return (sign << (width - 1)) | (((1 << ebits) - 1) << (p - 1))
    biased = top + (1 << (ebits - 1)) - 1
    return (sign << (width - 1)) | (biased << (p - 1)) | (r - (1 << (p - 1)))


def check_float_environment():
    """The FP32 adds of the model rely on NumPy rounding to nearest even with subnormals."""
    tiny = from_bits32(np.array([1], np.uint32))[0]
    with np.errstate(all="ignore"):
        if bits32(tiny + tiny) != 2:
            raise RuntimeError("float32 adds flush subnormals on this machine")
        one = np.float32(1.0)
        ulp_half = np.float32(2.0**-24)
        if bits32(one + ulp_half) != 0x3F800000:
            raise RuntimeError("float32 tie does not round to even")
        if bits32(np.float32(1.0 + 2.0**-23) + ulp_half) != 0x3F800002:
            raise RuntimeError("float32 tie does not round to even")
        small = from_bits32(np.array([0x00800000], np.uint32))[0]
        if bits32(small - from_bits32(np.array([0x00000001], np.uint32))[0]) != 0x007FFFFF:
            raise RuntimeError("float32 subtraction into subnormals is not exact")
