import random

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import Timer

from fp_vectors import canonical, to_bits


def reference(bits):
    value = np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
    return canonical(int(to_bits(value)[0]))


@cocotb.test()
async def bf16_widens_exactly(dut):
    rng = random.Random(61)
    # every encoding once, then random repeats
    vectors = list(range(1 << 16)) + [rng.getrandbits(16) for _ in range(20000)]
    mismatches = 0
    for bits in vectors:
        dut.bf16_i.value = bits
        await Timer(1, unit="ns")
        got = int(dut.fp32_o.value)
        want = reference(bits)
        if got != want:
            mismatches += 1
            if mismatches <= 10:
                dut._log.error("%04x: got %08x, expected %08x", bits, got, want)
    assert mismatches == 0, f"{mismatches} of {len(vectors)} differ"
