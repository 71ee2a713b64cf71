from fractions import Fraction

import cocotb
import numpy as np

from fp_vectors import OperandSource, canonical, check_reference_rounding, is_nan_bits, to_bits, to_float
from cocotb.triggers import FallingEdge, RisingEdge
from pipe_driver import reset, run_vectors

LATENCY = 4
RANDOM_VECTORS = 20000


def reference(vector):
    with np.errstate(all="ignore"):
        result = to_float(vector["a_i"]) + to_float(vector["b_i"])
    return canonical(int(to_bits(result)))


def classify(vectors):
    counts = {"tie": 0, "subnormal_result": 0, "subnormal_input": 0, "overflow": 0, "zero_from_cancel": 0,
              "nan": 0, "inf_minus_inf": 0, "neg_zero_sum": 0}
    for vector in vectors:
        a, b = vector["a_i"], vector["b_i"]
        result = reference(vector)
        finite = all(((x >> 23) & 0xFF) != 0xFF for x in (a, b))
        if is_nan_bits(result):
            counts["nan"] += 1
        if finite and (((a >> 23) & 0xFF) == 0 or ((b >> 23) & 0xFF) == 0):
            counts["subnormal_input"] += 1
        if finite and ((result >> 23) & 0xFF) == 0 and (result & 0x7FFFFF):
            counts["subnormal_result"] += 1
        if finite and (result & 0x7FFFFFFF) == 0x7F800000:
            counts["overflow"] += 1
        if finite and result == 0 and (a & 0x7FFFFFFF):
            counts["zero_from_cancel"] += 1
        if result == 0x80000000:
            counts["neg_zero_sum"] += 1
        if (a & 0x7FFFFFFF) == 0x7F800000 and (b ^ a) == 0x80000000:
            counts["inf_minus_inf"] += 1
        if finite:
            exact = Fraction(float(to_float(a))) + Fraction(float(to_float(b)))
            rounded = Fraction(float(to_float(result))) if (result & 0x7FFFFFFF) < 0x7F800000 else None
            if rounded is not None and exact != rounded:
                exponent = max(((result >> 23) & 0xFF), 1)
                half_ulp = Fraction(2) ** (exponent - 127 - 24)
                if abs(exact - rounded) == half_ulp:
                    counts["tie"] += 1
    return counts


def directed():
    values = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
              0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
              0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FA5A5A5, 0xFFFFFFFF, 0x33800000,
              0x33C00000, 0xB3800000, 0x4B800000, 0x4B7FFFFF]
    return [{"a_i": a, "b_i": b} for a in values for b in values]


@cocotb.test()
async def add_matches_numpy(dut):
    check_reference_rounding()
    source = OperandSource(seed=11)
    vectors = directed()
    for _ in range(RANDOM_VECTORS):
        a, b = source.add_pair()
        vectors.append({"a_i": a, "b_i": b})
    dut.pass_i.value = 0
    counts = classify(vectors)
    dut._log.info("operand classes: %s", counts)
    for name, count in counts.items():
        assert count > 0, f"no vector of class {name}"
    checked = await run_vectors(dut, vectors, LATENCY, "sum_o", reference, seed=12)
    dut._log.info("%d sums checked", checked)


@cocotb.test()
async def add_back_to_back(dut):
    source = OperandSource(seed=21)
    vectors = [{"a_i": source.any_bits(), "b_i": source.any_bits()} for _ in range(2000)]
    dut.pass_i.value = 0
    await run_vectors(dut, vectors, LATENCY, "sum_o", reference, seed=22, bubble_rate=0.0)


@cocotb.test()
async def pass_value_takes_output(dut):
    """A passed value appears at the output one cycle later, in place of the sum."""
    source = OperandSource(seed=31)
    dut.pass_i.value = 0
    dut.pass_value_i.value = 0
    await reset(dut)
    expected = None
    for cycle in range(500):
        if expected is not None:
            assert int(dut.sum_o.value) == expected, f"cycle {cycle}: {int(dut.sum_o.value):#x}"
        passing = source.any_bits() & 1
        value = source.any_bits()
        dut.pass_i.value = passing
        dut.pass_value_i.value = value
        dut.valid_i.value = 0
        dut.a_i.value = source.any_bits()
        dut.b_i.value = source.any_bits()
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        expected = value if passing else None
