import cocotb

from fp_vectors import (CANONICAL_NAN, OperandSource, check_reference_rounding, degree_factor, round_exact,
                        scale_reference)
from pipe_driver import run_vectors

LATENCY = 7
LATE = ("factor_i", "factor_exp_i", "factor_sign_i", "factor_nan_i", "factor_inf_i", "factor_zero_i")


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def reference(vector):
    x = vector["x_i"]
    relu = vector["relu_i"]
    if vector["raw_i"]:
        return 0 if relu and x >> 31 else x
    if vector["integer_i"]:
        x_sign = x >> 31
        magnitude = (1 << 32) - x if x_sign else x
        x_exp = 0
        x_nan = x_inf = False
        x_zero = x == 0
    else:
        x_sign = x >> 31
        field = (x >> 23) & 0xFF
        fraction = x & 0x7FFFFF
        x_nan = field == 0xFF and fraction != 0
        x_inf = field == 0xFF and fraction == 0
        x_zero = (x & 0x7FFFFFFF) == 0
        magnitude = fraction | (0x800000 if field else 0)
        x_exp = max(field, 1) - 150
    f_nan, f_inf, f_zero = vector["factor_nan_i"], vector["factor_inf_i"], vector["factor_zero_i"]
    sign = x_sign ^ vector["factor_sign_i"]
    if x_nan or f_nan or (x_zero and f_inf) or (x_inf and f_zero):
        return CANONICAL_NAN
    if relu and sign:
        return 0
    if x_zero or f_zero:
        return sign << 31
    if x_inf or f_inf:
        return (sign << 31) | 0x7F800000
    exponent = x_exp + signed(vector["factor_exp_i"], 12)
    if vector["bf16_i"]:
        return round_exact(sign, magnitude * vector["factor_i"], exponent, 8) << 16
    return round_exact(sign, magnitude * vector["factor_i"], exponent, 24)


def mean_factor(degree):
    """M of the degree normalized to bit 31, times 1.0 normalized to bit 23."""
    factor, shift = degree_factor(degree)
    low = factor >> 31 == 0
    return (factor << (23 + low)), (-23 - shift - low) & 0xFFF


@cocotb.test()
async def scale_rounds_once(dut):
    check_reference_rounding()
    source = OperandSource(seed=81)
    rng = source.rng
    degrees = [1, 2, 3, 5, 7, 16, 17, 1000, 65535, (1 << 32) - 1, 1 << 31]
    plain = {"raw_i": 0, "integer_i": 0, "relu_i": 0, "factor_sign_i": 0, "factor_nan_i": 0, "factor_inf_i": 0,
             "factor_zero_i": 0}
    vectors = []
    # FP32 means, checked against the single-factor reference as well
    for _ in range(8000):
        degree = rng.choice(degrees) if rng.random() < 0.3 else rng.randrange(1, 1 << rng.randrange(1, 33))
        factor, factor_exp = mean_factor(degree)
        x = source.mixed() if rng.random() < 0.7 else source.special()
        vector = dict(plain, x_i=x, factor_i=factor, factor_exp_i=factor_exp, bf16_i=rng.getrandbits(1))
        assert reference(vector) == scale_reference(x, *degree_factor(degree), vector["bf16_i"])
        vectors.append(vector)
    # identity: the plain FP32 value, or its BF16 rounding
    for _ in range(2000):
        vectors.append(dict(plain, x_i=source.mixed(), factor_i=1 << 55, factor_exp_i=(-55) & 0xFFF,
                            bf16_i=rng.getrandbits(1)))
    # INT32 values times any normalized factor, with the classes of an FP32 scale
    for _ in range(12000):
        pick = rng.randrange(6)
        if pick == 0:
            x = rng.getrandbits(32)
        elif pick == 1:
            x = rng.choice([0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x00FFFFFF, 0x01000001])
        else:
            x = rng.randrange(-(1 << rng.randrange(1, 32)), 1 << rng.randrange(1, 32)) & 0xFFFFFFFF
        flag = rng.randrange(12)
        vectors.append({"x_i": x, "raw_i": int(rng.random() < 0.05), "integer_i": 1, "relu_i": int(rng.random() < 0.3),
                        "bf16_i": rng.getrandbits(1),
                        "factor_i": rng.randrange(1 << 54, 1 << 56) if rng.random() < 0.8
                        else rng.choice([1 << 54, 1 << 55, (1 << 56) - 1, ((1 << 24) - 1) << 32]),
                        "factor_exp_i": rng.randrange(-260, 90) & 0xFFF, "factor_sign_i": rng.getrandbits(1),
                        "factor_nan_i": int(flag == 0), "factor_inf_i": int(flag == 1),
                        "factor_zero_i": int(flag == 2)})
    # FP32 values with ReLU and signed factors
    for _ in range(4000):
        vectors.append(dict(plain, x_i=source.mixed(), integer_i=0, relu_i=rng.getrandbits(1),
                            bf16_i=rng.getrandbits(1), factor_i=rng.randrange(1 << 54, 1 << 56),
                            factor_exp_i=rng.randrange(-120, 40) & 0xFFF, factor_sign_i=rng.getrandbits(1)))
    checked = await run_vectors(dut, vectors, LATENCY, "result_o", reference, seed=82, late=LATE)
    dut._log.info("%d scaled values checked", checked)
