import random

import numpy as np

CANONICAL_NAN = 0x7FC00000
CANONICAL_NAN_BF16 = 0x7FC0
SIGN = 0x80000000


def to_float(bits):
    return np.array(bits, dtype=np.uint32).view(np.float32)


def to_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def is_nan_bits(bits):
    return ((bits >> 23) & 0xFF) == 0xFF and (bits & 0x7FFFFF) != 0


def canonical(bits):
    return CANONICAL_NAN if is_nan_bits(bits) else bits


def pack(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | mantissa


def check_reference_rounding():
    """Fail early if the host rounds float32 with flush to zero or not to nearest even."""
    tiny = to_float([0x00000001, 0x00800000, 0x3F800000, 0x00800000])
    other = to_float([0x00000001, 0x80000001, 0x33800000, 0x3F000000])
    with np.errstate(all="ignore"):
        sums = to_bits(tiny[:3] + other[:3])
        product = to_bits(tiny[3:] * other[3:])
    assert int(sums[0]) == 0x00000002, "subnormal sum flushed"
    assert int(sums[1]) == 0x007FFFFF, "subnormal difference flushed"
    assert int(sums[2]) == 0x3F800000, "1 + half ulp did not tie to even"
    assert int(product[0]) == 0x00400000, "subnormal product flushed"


class OperandSource:
    """Random binary32 operands drawn from the classes a float unit must get right."""

    def __init__(self, seed):
        self.rng = random.Random(seed)

    def sign(self):
        return self.rng.getrandbits(1)

    def zero(self):
        return pack(self.sign(), 0, 0)

    def subnormal(self):
        choice = self.rng.randrange(4)
        mantissa = {0: 1, 1: 0x7FFFFF, 2: 0x400000}.get(choice, self.rng.randrange(1, 1 << 23))
        return pack(self.sign(), 0, mantissa)

    def infinity(self):
        return pack(self.sign(), 0xFF, 0)

    def nan(self):
        if self.rng.getrandbits(1):
            mantissa = 0x400000 | self.rng.getrandbits(22)
        else:
            mantissa = self.rng.randrange(1, 1 << 22)
        return pack(self.sign(), 0xFF, mantissa)

    def normal(self, low=1, high=254):
        return pack(self.sign(), self.rng.randrange(low, high + 1), self.rng.getrandbits(23))

    def any_bits(self):
        return self.rng.getrandbits(32)

    def special(self):
        pick = self.rng.randrange(10)
        if pick < 2:
            return self.zero()
        if pick < 5:
            return self.subnormal()
        if pick < 6:
            return self.infinity()
        if pick < 7:
            return self.nan()
        if pick < 8:
            return self.normal(1, 3)
        if pick < 9:
            return self.normal(250, 254)
        return pack(self.sign(), self.rng.randrange(1, 255), self.rng.choice([0, 0x7FFFFF, 1]))

    def mixed(self):
        pick = self.rng.randrange(8)
        if pick < 3:
            return self.any_bits()
        if pick < 5:
            return self.normal(100, 154)
        return self.special()

    def add_pair(self):
        """Operand pairs for addition, with cancellation, ties and overflow."""
        pick = self.rng.randrange(12)
        if pick < 4:
            return self.mixed(), self.mixed()
        a = self.normal(1, 254)
        exponent = (a >> 23) & 0xFF
        if pick == 4:
            # near cancellation
            delta = self.rng.randrange(-3, 4)
            b = (a ^ SIGN) + delta if 0 <= (a & 0x7FFFFFFF) + delta < 0x7F800000 else a ^ SIGN
            return a, b & 0xFFFFFFFF
        if pick == 5:
            return a, a ^ SIGN
        if pick == 6 and exponent > 24:
            # exactly half an ulp of a, or one and a half
            if self.rng.getrandbits(1):
                return a, pack(self.sign(), exponent - 24, 0)
            return a, pack(self.sign(), exponent - 23, 0x400000)
        if pick == 7:
            # nearby exponents
            low = max(1, exponent - 30)
            high = min(254, exponent + 30)
            return a, self.normal(low, high)
        if pick == 8:
            return self.normal(252, 254), self.normal(252, 254)
        if pick == 9:
            return self.normal(1, 26), self.normal(1, 26)
        if pick == 10:
            return self.subnormal(), self.subnormal()
        return self.special(), self.special()

    def mul_pair(self):
        """Operand pairs for multiplication, with ties, underflow and overflow."""
        pick = self.rng.randrange(12)
        if pick < 4:
            return self.mixed(), self.mixed()
        if pick == 4:
            # short odd significands give exact halfway products often
            first = self.rng.randrange(1 << 11, 1 << 13) | 1
            second = self.rng.randrange(1 << 11, 1 << 13) | 1
            return self.short_significand(first), self.short_significand(second)
        if pick == 5:
            # result near the subnormal range
            exponent = self.rng.randrange(1, 127)
            return self.normal(exponent, exponent), self.normal(max(1, 127 - exponent - 26), max(1, 128 - exponent))
        if pick == 6:
            return self.subnormal(), self.normal(100, 254)
        if pick == 7:
            return self.normal(190, 254), self.normal(100, 254)
        if pick == 8:
            return self.subnormal(), self.subnormal()
        if pick == 9:
            return self.normal(1, 254), pack(self.sign(), self.rng.randrange(100, 155), 0)
        if pick == 10:
            return self.special(), self.mixed()
        return self.special(), self.special()

    def short_significand(self, integer):
        width = integer.bit_length()
        mantissa = (integer << (24 - width)) & 0x7FFFFF
        return pack(self.sign(), self.rng.randrange(60, 190), mantissa)


def degree_factor(degree):
    """M = floor(2^(31+L) / d) and the shift 31 + L, with L = floor(log2 d)."""
    log2 = degree.bit_length() - 1
    return (1 << (31 + log2)) // degree, 31 + log2


def round_exact(sign, numerator, exponent, precision):
    """Round sign * numerator * 2^exponent to a binary32-range format of the given precision (24 or 8)."""
    mantissa_bits = precision - 1
    top_field = (0xFF << mantissa_bits)
    if numerator == 0:
        return sign << (8 + mantissa_bits)
    top = numerator.bit_length() - 1
    biased = top + exponent + 127
    lsb = max(biased, 1) - 127 - mantissa_bits
    drop = lsb - exponent
    if drop > 0:
        kept, rest = divmod(numerator, 1 << drop)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
    else:
        kept = numerator << -drop
    if kept >> precision:
        kept >>= 1
        lsb += 1
    field = lsb + 127 + mantissa_bits if kept >> mantissa_bits else 0
    if field >= 255:
        return (sign << (8 + mantissa_bits)) | top_field
    return (sign << (8 + mantissa_bits)) | (field << mantissa_bits) | (kept & ((1 << mantissa_bits) - 1))


def scale_reference(x, factor, shift, bf16):
    """x * factor * 2^-shift rounded once, as binary32 bits (a BF16 result sits in the upper half)."""
    sign = x >> 31
    exponent = (x >> 23) & 0xFF
    fraction = x & 0x7FFFFF
    if exponent == 0xFF:
        return CANONICAL_NAN if fraction else (sign << 31) | 0x7F800000
    significand = fraction | (0x800000 if exponent else 0)
    scale = max(exponent, 1) - 150 - shift
    if bf16:
        return round_exact(sign, significand * factor, scale, 8) << 16
    return round_exact(sign, significand * factor, scale, 24)
