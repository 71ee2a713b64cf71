import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import Timer

from fp_vectors import CANONICAL_NAN_BF16, OperandSource, pack


def reference(bits):
    value = np.array([bits], dtype=np.uint32).view(np.float32).astype(ml_dtypes.bfloat16)
    result = int(value.view(np.uint16)[0])
    if (result & 0x7F80) == 0x7F80 and (result & 0x7F):
        return CANONICAL_NAN_BF16
    return result


def directed(source):
    vectors = [0x00000000, 0x80000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F7F7FFF, 0x7F7F8000, 0x7F7F8001,
               0x7F800000, 0xFF800000, 0x7F800001, 0xFF800001, 0x7FFFFFFF, 0x7F808000, 0x7FC00000,
               0x00000001, 0x007FFFFF, 0x007F8000, 0x007F7FFF, 0x00008000, 0x00018000, 0x3F808000,
               0x3F818000, 0x3F808001, 0xBF808000]
    # exact ties with even and odd kept bits, and one either side
    for _ in range(2000):
        upper = (source.rng.getrandbits(1) << 15) | (source.rng.randrange(0, 0xFF) << 7) | source.rng.getrandbits(7)
        for low in (0x8000, 0x7FFF, 0x8001):
            vectors.append((upper << 16) | low)
    return vectors


@cocotb.test()
async def fp32_narrows_to_nearest_even(dut):
    source = OperandSource(seed=71)
    vectors = directed(source)
    for _ in range(20000):
        vectors.append(source.mixed())
    for _ in range(2000):
        vectors.append(pack(source.sign(), 254, source.rng.getrandbits(23)))
    overflow = sum(1 for v in vectors if (v & 0x7F800000) != 0x7F800000 and reference(v) & 0x7FFF == 0x7F80)
    assert overflow > 0
    mismatches = 0
    for bits in vectors:
        dut.fp32_i.value = bits
        await Timer(1, unit="ns")
        got = int(dut.bf16_o.value)
        want = reference(bits)
        if got != want:
            mismatches += 1
            if mismatches <= 10:
                dut._log.error("%08x: got %04x, expected %04x", bits, got, want)
    dut._log.info("%d conversions checked, %d finite overflows", len(vectors), overflow)
    assert mismatches == 0, f"{mismatches} of {len(vectors)} differ"
