import cocotb

from fp_vectors import OperandSource, check_reference_rounding, degree_factor, scale_reference, to_bits, to_float
from pipe_driver import run_vectors

LATENCY = 5


def reference(vector):
    if vector["raw_i"]:
        return vector["x_i"]
    return scale_reference(vector["x_i"], vector["factor_i"], vector["shift_i"], vector["bf16_i"])


@cocotb.test()
async def scale_rounds_once(dut):
    check_reference_rounding()
    source = OperandSource(seed=81)
    rng = source.rng
    degrees = [1, 2, 3, 5, 7, 16, 17, 1000, 65535, (1 << 32) - 1, 1 << 31]
    vectors = []
    for _ in range(20000):
        degree = rng.choice(degrees) if rng.random() < 0.3 else rng.randrange(1, 1 << rng.randrange(1, 33))
        factor, shift = degree_factor(degree)
        x = source.mixed() if rng.random() < 0.7 else source.special()
        vectors.append({"x_i": x, "factor_i": factor, "shift_i": shift, "bf16_i": rng.getrandbits(1),
                        "raw_i": int(rng.random() < 0.05)})
    # identity factor: the plain FP32 value, or its BF16 rounding
    for _ in range(3000):
        vectors.append({"x_i": source.mixed(), "factor_i": 1 << 31, "shift_i": 31, "bf16_i": rng.getrandbits(1),
                        "raw_i": 0})
    identity = [v for v in vectors if v["factor_i"] == 1 << 31 and v["shift_i"] == 31 and not v["raw_i"]]
    for vector in identity[:200]:
        if not vector["bf16_i"]:
            value = int(to_bits(to_float(vector["x_i"])))
            expected = 0x7FC00000 if ((value >> 23) & 0xFF) == 0xFF and value & 0x7FFFFF else value
            assert reference(vector) == expected
    checked = await run_vectors(dut, vectors, LATENCY, "result_o", reference, seed=82)
    dut._log.info("%d scaled values checked", checked)
