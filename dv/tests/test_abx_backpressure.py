import itertools

import cocotb
from cocotb.triggers import ClockCycles

from abx_tb import bring_up, graphs
from abx_tb.jobs import make_job
from abx_tb.memory import pauses

HOLD_CYCLES = 6_000


@cocotb.test()
async def test_output_stall_fills_reorder(dut):
    """Rows of 1,024 FP32 elements while the output port takes nothing for 6,000 cycles, so the
    writeback, reduction, unpack and reorder buffer back up in turn; every row must still match
    the model once the port runs again."""
    env = await bring_up(dut, budget=400_000)
    out = env.out_mem
    out.aw.set_pause_generator(itertools.repeat(True))
    out.w.set_pause_generator(itertools.repeat(True))

    indptr, indices = graphs.uniform(24, 8, 128, env.rng)
    spec = make_job(env, indptr, 1024, indices=indices, rows=128)
    job = env.post(0, spec)
    await env.doorbell(0)
    await ClockCycles(dut.clk, HOLD_CYCLES)
    env.check_errors()
    assert not out.log, "a write burst was taken while the port was held"

    out.aw.set_pause_generator(pauses(env.pause, env.seed * 7 + 3))
    out.w.set_pause_generator(pauses(env.pause, env.seed * 7 + 4))
    records = await env.wait_records(1)
    env.check_record(env.match(records[0]))
    env.check_rows(job)
    await env.drain()
