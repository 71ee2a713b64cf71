import cocotb
import numpy as np

from fp_vectors import OperandSource, canonical, check_reference_rounding, is_nan_bits, to_bits, to_float
from pipe_driver import run_vectors

LATENCY = 4
RANDOM_VECTORS = 20000


def reference(vector):
    with np.errstate(all="ignore"):
        result = to_float(vector["a_i"]) * to_float(vector["b_i"])
    return canonical(int(to_bits(result)))


def classify(vectors):
    counts = {"tie": 0, "subnormal_result": 0, "subnormal_input": 0, "overflow": 0, "underflow_to_zero": 0,
              "nan": 0, "inf_times_zero": 0}
    for vector in vectors:
        a, b = vector["a_i"], vector["b_i"]
        result = reference(vector)
        finite = all(((x >> 23) & 0xFF) != 0xFF for x in (a, b))
        nonzero = all(x & 0x7FFFFFFF for x in (a, b))
        if is_nan_bits(result):
            counts["nan"] += 1
        if {a & 0x7FFFFFFF, b & 0x7FFFFFFF} == {0x7F800000, 0}:
            counts["inf_times_zero"] += 1
        if not finite or not nonzero:
            continue
        if ((a >> 23) & 0xFF) == 0 or ((b >> 23) & 0xFF) == 0:
            counts["subnormal_input"] += 1
        if ((result >> 23) & 0xFF) == 0 and (result & 0x7FFFFF):
            counts["subnormal_result"] += 1
        if (result & 0x7FFFFFFF) == 0:
            counts["underflow_to_zero"] += 1
        if (result & 0x7FFFFFFF) == 0x7F800000:
            counts["overflow"] += 1
        # the exact product fits a float64, so a tie shows as a half-ulp remainder
        exact = float(to_float(a)) * float(to_float(b))
        if result & 0x7FFFFFFF < 0x7F800000 and exact != 0:
            exponent = max(((result >> 23) & 0xFF), 1)
            half_ulp = 2.0 ** (exponent - 127 - 24)
            if abs(abs(exact) - abs(float(to_float(result)))) == half_ulp:
                counts["tie"] += 1
    return counts


def directed():
    values = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x3F800000,
              0xBF800000, 0x3F000000, 0x34000000, 0x4B000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
              0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF812345, 0x3F800001, 0x3FFFFFFF,
              0x5F800000, 0x1F800000, 0x00400000]
    return [{"a_i": a, "b_i": b} for a in values for b in values]


@cocotb.test()
async def mul_matches_numpy(dut):
    check_reference_rounding()
    source = OperandSource(seed=31)
    vectors = directed()
    for _ in range(RANDOM_VECTORS):
        a, b = source.mul_pair()
        vectors.append({"a_i": a, "b_i": b})
    counts = classify(vectors)
    dut._log.info("operand classes: %s", counts)
    for name, count in counts.items():
        assert count > 0, f"no vector of class {name}"
    checked = await run_vectors(dut, vectors, LATENCY, "product_o", reference, seed=32)
    dut._log.info("%d products checked", checked)


@cocotb.test()
async def mul_back_to_back(dut):
    source = OperandSource(seed=41)
    vectors = [{"a_i": source.any_bits(), "b_i": source.any_bits()} for _ in range(2000)]
    await run_vectors(dut, vectors, LATENCY, "product_o", reference, seed=42, bubble_rate=0.0)
