import cocotb
import numpy as np

from fp_vectors import CANONICAL_NAN, OperandSource, is_nan_bits, to_bits, to_float
from pipe_driver import run_vectors

LATENCY = 1
RANDOM_VECTORS = 20000


def reference(vector):
    """np.maximum or np.minimum with -0 below +0 and a canonical NaN on any NaN input."""
    a, b = vector["a_i"], vector["b_i"]
    if is_nan_bits(a) or is_nan_bits(b):
        return CANONICAL_NAN
    if (a & 0x7FFFFFFF) == 0 and (b & 0x7FFFFFFF) == 0:
        if vector["min_i"]:
            return a | b
        return a & b
    pick = np.minimum if vector["min_i"] else np.maximum
    return int(to_bits(pick(to_float(a), to_float(b))))


def directed():
    values = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x3F800000, 0xBF800000, 0x7F7FFFFF,
              0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF]
    return [{"a_i": a, "b_i": b, "min_i": m} for a in values for b in values for m in (0, 1)]


@cocotb.test()
async def maxmin_matches_numpy(dut):
    source = OperandSource(seed=51)
    vectors = directed()
    for _ in range(RANDOM_VECTORS):
        if source.rng.random() < 0.2:
            a = source.mixed()
            b = a ^ 0x80000000 if source.rng.getrandbits(1) else a
        else:
            a, b = source.mixed(), source.mixed()
        vectors.append({"a_i": a, "b_i": b, "min_i": source.rng.getrandbits(1)})
    signed_zero_pairs = sum(1 for v in vectors if (v["a_i"] | v["b_i"]) & 0x7FFFFFFF == 0 and v["a_i"] != v["b_i"])
    nan_pairs = sum(1 for v in vectors if is_nan_bits(v["a_i"]) or is_nan_bits(v["b_i"]))
    assert signed_zero_pairs > 0 and nan_pairs > 0
    checked = await run_vectors(dut, vectors, LATENCY, "result_o", reference, seed=52)
    dut._log.info("%d results checked, %d with +0 and -0, %d with a NaN", checked, signed_zero_pairs, nan_pairs)
