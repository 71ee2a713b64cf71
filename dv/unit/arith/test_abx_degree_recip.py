import random

import cocotb

from fp_vectors import degree_factor
from pipe_driver import run_vectors

LATENCY = 13


@cocotb.test()
async def reciprocal_is_exact(dut):
    rng = random.Random(91)
    degrees = list(range(1, 3000))
    degrees += [(1 << k) + offset for k in range(32) for offset in (-2, -1, 0, 1, 2) if 0 < (1 << k) + offset < 1 << 32]
    degrees += [rng.randrange(1, 1 << rng.randrange(1, 33)) for _ in range(20000)]
    vectors = [{"degree_i": d} for d in degrees]
    factor = await run_vectors(dut, vectors, LATENCY, "factor_o", lambda v: degree_factor(v["degree_i"])[0], seed=92)
    dut._log.info("%d factors checked", factor)


@cocotb.test()
async def shift_is_log2(dut):
    rng = random.Random(93)
    vectors = [{"degree_i": rng.randrange(1, 1 << rng.randrange(1, 33))} for _ in range(2000)]
    await run_vectors(dut, vectors, LATENCY, "shift_o", lambda v: degree_factor(v["degree_i"])[1], seed=94)
