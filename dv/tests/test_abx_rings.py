import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from abx_tb import TestFailure, bring_up, graphs
from abx_tb.env import (REG_CPL_CONS, REG_CPL_PROD, REG_ID, REG_IRQ_ENABLE,
                        REG_IRQ_STATUS, REG_RING, REG_STATUS, RING_HEAD)
from abx_tb.jobs import degrees, make_job


def small_job(env, nodes=12, row_len=16, **fields):
    indptr, indices = graphs.uniform(nodes, 4, 64, env.rng)
    return make_job(env, indptr, row_len, indices=indices, rows=64, **fields)


def check_ring_order(records):
    last = {}
    for rec in records:
        if rec.ring in last and rec.ring_index != (last[rec.ring] + 1) % (1 << 5):
            raise TestFailure(f"ring {rec.ring} completed index {rec.ring_index} after {last[rec.ring]}")
        last[rec.ring] = rec.ring_index


@cocotb.test()
async def test_four_rings_static_priority(dut):
    """Dispatch is held by a full completion ring while every ring is loaded, then released at
    once by one CPL_CONS write, so the dispatch order is the model's."""
    env = await bring_up(dut, rings=(), cpl_log2=4)
    for ring, priority in enumerate((1, 3, 1, 2)):
        await env.setup_ring(ring, size_log2=5, priority=priority)
    for _ in range(15):
        env.post(0, make_job(env, degrees([]), 8))
    await env.doorbell(0)
    for _ in range(15):
        env.engine.dispatch()
        env.engine.reserved -= 1
    fillers = await env.wait_records(15, consume=False)
    for rec in fillers:
        env.check_record(env.match(rec))
    for ring in range(4):
        for _ in range(3):
            env.post(ring, small_job(env))
        await env.doorbell(ring)
    await ClockCycles(dut.clk, 200)
    if await env.read(REG_CPL_PROD) != 15:
        raise TestFailure("a job was dispatched while the completion ring was full")
    env.engine.cpl_prod = env.engine.cpl_cons = 15
    order = []
    while (picked := env.engine.dispatch()) is not None:
        order.append(picked)
        env.engine.reserved -= 1
    await env.write(REG_CPL_CONS, 15)
    records = await env.wait_records(12)
    got = [(r.ring, r.ring_index) for r in records]
    if got != order:
        raise TestFailure(f"dispatch order {got}, model {order}")
    for rec in records:
        env.check_record(env.match(rec))
    for job in env.submitted:
        env.check_rows(job)
    await env.drain()
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()


@cocotb.test()
async def test_doorbells_in_mid_traffic(dut):
    env = await bring_up(dut, rings=(), budget=400_000)
    for ring, priority in enumerate((0, 2, 1, 3)):
        await env.setup_ring(ring, size_log2=5, priority=priority)
    total = 0
    for wave in range(4):
        for ring in range(4):
            count = int(env.rng.integers(1, 4))
            for _ in range(count):
                env.post(ring, small_job(env, nodes=int(env.rng.integers(4, 30))))
            total += count
            await env.doorbell(ring)
            await ClockCycles(dut.clk, int(env.rng.integers(0, 200)))
    records = await env.wait_records(total)
    check_ring_order(records)
    for rec in records:
        env.check_record(env.match(rec))
    for job in env.submitted:
        env.check_rows(job)
    await env.drain()
    env.check_feature_reads()
    env.check_bursts()


@cocotb.test()
async def test_completion_ring_wrap_and_full(dut):
    env = await bring_up(dut, cpl_log2=2)
    jobs = [env.post(0, small_job(env, nodes=6)) for _ in range(10)]
    await env.doorbell(0)
    seen = []
    while len(seen) < len(jobs):
        await ClockCycles(dut.clk, 1500)
        prod = await env.read(REG_CPL_PROD)
        pending = (prod - env.cpl_seen) % 4
        if pending > 3:
            raise TestFailure(f"CPL_PROD {prod} ran past the consumer ({env.cpl_seen})")
        if len(seen) + 3 <= len(jobs) and pending != 3:
            raise TestFailure(f"completion ring not filled to 3 records while held (CPL_PROD {prod})")
        records = await env.wait_records(pending, consume=False)
        seen += records
        await env.write(REG_CPL_CONS, env.cpl_seen % 4)
    for rec in seen:
        env.check_record(env.match(rec))
    check_ring_order(seen)
    for job in jobs:
        env.check_rows(job)
    await env.drain()


@cocotb.test()
async def test_interrupt(dut):
    env = await bring_up(dut)
    if int(dut.irq.value) != 0:
        raise TestFailure("irq high after reset")
    await env.write(REG_IRQ_ENABLE, 1)
    await env.run_jobs([small_job(env, irq_en=0)])
    if int(dut.irq.value) != 0 or await env.read(REG_IRQ_STATUS) & 1:
        raise TestFailure("done raised by a job without irq_en")
    await env.run_jobs([small_job(env, irq_en=1)])
    await ClockCycles(dut.clk, 2)
    if int(dut.irq.value) != 1 or not await env.read(REG_IRQ_STATUS) & 1:
        raise TestFailure("irq not raised by a job with irq_en")
    await env.write(REG_IRQ_STATUS, 1)
    await ClockCycles(dut.clk, 3)
    if int(dut.irq.value) != 0:
        raise TestFailure("irq still high after clearing done")
    await env.write(REG_IRQ_ENABLE, 0)
    await env.run_jobs([small_job(env, irq_en=1)])
    await ClockCycles(dut.clk, 3)
    if int(dut.irq.value) != 0 or not await env.read(REG_IRQ_STATUS) & 1:
        raise TestFailure("masked done must set status and leave irq low")


@cocotb.test()
async def test_reset_in_mid_traffic(dut):
    env = await bring_up(dut, rings=(0, 1, 2, 3), budget=400_000)
    for ring in range(4):
        for _ in range(2):
            env.post(ring, small_job(env, nodes=60, row_len=64))
        await env.doorbell(ring)
    await ClockCycles(dut.clk, 700)
    await env.reset()

    # an access presented in the first cycle after the release
    value = await env.read(REG_ID)
    if value != 0x41425847:
        raise TestFailure(f"ID read {value:#x} straight after reset")
    if await env.read(REG_CPL_PROD) != 0 or not await env.read(REG_STATUS) & 2:
        raise TestFailure("completion ring or STATUS not at reset values")
    head = await env.read(REG_RING + RING_HEAD)
    if head != 0:
        raise TestFailure(f"RING_HEAD {head} after reset")

    env.jobs.clear()
    env.submitted.clear()
    await env.setup_completion(6)
    await env.setup_ring(0, size_log2=5, priority=1)
    await env.run_jobs([small_job(env, nodes=30)], check_reads=False)


@cocotb.test()
async def test_reset_when_idle_then_first_cycle_write(dut):
    env = await bring_up(dut)
    await env.run_jobs([small_job(env)])
    await env.reset()
    await env.write(REG_IRQ_ENABLE, 0xF)
    if await env.read(REG_IRQ_ENABLE) != 0xF:
        raise TestFailure("register write in the first cycle after reset was lost")
    env.jobs.clear()
    env.submitted.clear()
    await env.setup_completion(6)
    await env.setup_ring(0, size_log2=5, priority=1)
    await env.run_jobs([small_job(env)], check_reads=False)
    await RisingEdge(dut.clk)


@cocotb.test()
async def test_degree_zero_rings(dut):
    env = await bring_up(dut, rings=(0, 1))
    env.post(0, make_job(env, degrees([0] * 500), 8))
    env.post(1, make_job(env, degrees([1, 0, 2] * 50), 8))
    await env.doorbell(0)
    await env.doorbell(1)
    records = await env.wait_records(2)
    for rec in records:
        env.check_record(env.match(rec))
    for job in env.submitted:
        env.check_rows(job)
    await env.drain()
    env.check_bursts()
