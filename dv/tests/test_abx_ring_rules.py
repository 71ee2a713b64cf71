import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model.desc import BAD_RESERVED, DESC_BYTES, STATUS_INVALID
from abx_tb import TestFailure, bring_up, graphs
from abx_tb.control import ReadArrivals, poll, read_from, record_answer
from abx_tb.env import (REG_ABORT, REG_RING, REG_STATUS, RING_BASE_HI, RING_BASE_LO, RING_CTRL,
                        RING_HEAD, RING_SIZE, RING_STRIDE, RING_TAIL)
from abx_tb.jobs import degrees, make_job
from abx_tb.review import hold_lines

CACHED = int(cocotb.top.CACHE_KB.value) > 0

STATUS_IDLE = 2
# word 0 bit 19 is reserved, so a descriptor with it set fails BAD_RESERVED
RESERVED_BIT19 = 1 << 19
SLOT_LATENCY = 400


def small_job(env, nodes=10, **fields):
    indptr, indices = graphs.uniform(nodes, 4, 64, env.rng)
    return make_job(env, indptr, 16, indices=indices, rows=64, **fields)


def long_job(env, **fields):
    indptr, indices = graphs.uniform(300, 8, 256, env.rng)
    return make_job(env, indptr, 16, indices=indices, rows=256, **fields)


def invalid_job(env, **fields):
    return small_job(env, nodes=4, reserved0=RESERVED_BIT19, **fields)


def ring_reg(ring, offset):
    return REG_RING + RING_STRIDE * ring + offset


async def wait_until(env, done, limit, what):
    end = env.cycles.now + limit
    while not done():
        if env.cycles.now > end:
            raise TestFailure(f"stimulus: {what} not seen within {limit} cycles")
        await ClockCycles(env.dut.clk, 1)


async def finish(env, count):
    records = await env.wait_records(count)
    for record in records:
        job = env.match(record)
        env.check_record(job)
        env.check_rows(job)
    return records


# idle with slot reads outstanding

async def idle_over_slot_reads(dut, stop):
    """Slot reads of ring 0 return 400 cycles after their AR. stop() disables or aborts the
    ring once the three reads are accepted, and STATUS.idle must stay 0 until their last
    beats have returned."""
    env = await bring_up(dut, rings=(), budget=100_000)
    await env.setup_ring(0, size_log2=3, priority=1)
    jobs = [env.post(0, small_job(env)) for _ in range(3)]
    slots = [env.slot_addr(0, job.index) for job in jobs]
    hold_lines([env.desc_mem], {addr: SLOT_LATENCY for addr in slots})
    arrivals = ReadArrivals(env, env.desc_mem)

    def accepted():
        return {addr: cycle for cycle, addr, _ in env.desc_mem.history if addr in slots}

    await env.doorbell(0)
    await wait_until(env, lambda: len(accepted()) == len(slots), 200, "three slot reads")
    await stop(env)
    stopped = env.cycles.now

    # poll STATUS until the reads have returned and idle is seen
    samples = []
    while True:
        start = env.cycles.now
        status = await env.read(REG_STATUS)
        samples.append((start, env.cycles.now, status & STATUS_IDLE))
        returned = [arrivals.arrived.get(addr) for addr in slots]
        if all(c is not None for c in returned) and status & STATUS_IDLE:
            break
        if env.cycles.now > stopped + SLOT_LATENCY + 2000:
            raise TestFailure(f"STATUS.idle not 1 within 2000 cycles of the slot reads' return "
                              f"(returned at {returned}, STATUS {status:#x})")
    env.check_errors()

    issued = accepted()
    returned = {addr: arrivals.arrived[addr] for addr in slots}
    last = max(returned.values())
    early = [(end, status) for _, end, status in samples if status and end < last]
    dut._log.info("slot reads accepted at %s, last beats at %s, %d STATUS reads, first idle read "
                  "ending at cycle %s", sorted(issued.values()), sorted(returned.values()),
                  len(samples), next((end for _, end, s in samples if s), None))
    if early:
        end = early[0][0]
        pending = sum(1 for cycle in returned.values() if cycle > end)
        raise TestFailure(f"STATUS.idle read 1 at cycle {end} with {pending} slot reads outstanding "
                          f"(ring stopped at cycle {stopped}, last beat at cycle {last})")
    busy = [end for _, end, status in samples if not status and end < min(returned.values())]
    if not busy:
        raise TestFailure("stimulus: no STATUS read completed while every slot read was outstanding")

    await env.drain()
    if not await env.read(REG_STATUS) & STATUS_IDLE:
        raise TestFailure("STATUS.idle fell again after the slot reads drained")

    # the ring picks up where it was, reading its slots again
    await env.write(ring_reg(0, RING_CTRL), 1 | 1 << 4)
    await finish(env, len(jobs))
    await env.drain()
    want, _ = env.desc_reads_wanted()
    want.update(slots)
    got = env.desc_mem.addresses
    if got != want:
        raise TestFailure(f"descriptor-port reads differ from the model with the slots read twice: "
                          f"extra {[hex(a) for a in sorted(got - want)][:4]}, missing "
                          f"{[hex(a) for a in sorted(want - got)][:4]}")
    env.check_feature_reads()
    env.check_bursts()


@cocotb.test()
async def test_idle_waits_for_slot_reads_after_disable(dut):
    async def disable(env):
        await env.write(ring_reg(0, RING_CTRL), 0)

    await idle_over_slot_reads(dut, disable)


@cocotb.test()
async def test_idle_waits_for_slot_reads_after_abort(dut):
    async def abort(env):
        await env.write(REG_ABORT, 1)

    await idle_over_slot_reads(dut, abort)


# INVALID descriptors and their flags

@cocotb.test()
async def test_invalid_descriptor_ignores_fence(dut):
    """Ring 0 (priority 3) holds a long job A and then B, INVALID with fence set. Once B's
    slot has been read, ring 1 (priority 0) is given C. B is not held, so its ring wins and
    its record comes before C's."""
    env = await bring_up(dut, rings=(), budget=200_000)
    await env.setup_ring(0, size_log2=3, priority=3)
    await env.setup_ring(1, size_log2=3, priority=0)
    arrivals = ReadArrivals(env, env.desc_mem)

    first = env.post(0, long_job(env))
    fenced = env.post(0, invalid_job(env, fence=1))
    record = fenced.result.record
    if record.status != STATUS_INVALID or record.bad != 1 << BAD_RESERVED:
        raise TestFailure(f"stimulus: model record of the INVALID job {record}")
    await env.doorbell(0)

    # slot reads return out of order, so B must be at RING_HEAD with its slot inside
    slots = [env.slot_addr(0, job.index) for job in (first, fenced)]
    await wait_until(env, lambda: all(a in arrivals.arrived for a in slots), 2000, "ring 0's slots")
    await poll(env, ring_reg(0, RING_HEAD), lambda head: head != first.index, 2000,
               "the dispatch of job A")

    later = env.post(1, small_job(env))
    await env.doorbell(1)
    records = await env.wait_records(3)
    got = [(r.ring, r.ring_index) for r in records]
    want = [(job.ring, job.index) for job in (first, fenced, later)]
    for rec in records:
        env.check_record(env.match(rec))
    if got != want:
        raise TestFailure(f"records in order {got}, model {want}: the INVALID job with fence set "
                          "was held behind the earlier job of its ring")
    for job in (first, later):
        env.check_rows(job)
    await env.drain()

    later_slot = env.slot_addr(1, later.index)
    first_done = record_answer(env, 0)
    dut._log.info("C's slot arrived at cycle %d, A's record answered at cycle %d",
                  arrivals.arrived[later_slot], first_done)
    if arrivals.arrived[later_slot] >= first_done:
        raise TestFailure(f"stimulus: job A finished at cycle {first_done}, before C's slot "
                          f"arrived at cycle {arrivals.arrived[later_slot]}")
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()


CACHE_COUNTERS = ("CACHE_LOOKUP", "CACHE_HIT", "CACHE_MISS", "CACHE_MERGE")


async def cache_counts(env):
    return {name: await env.counter(name) for name in CACHE_COUNTERS}


@cocotb.skipif(not CACHED, reason="needs the feature cache")
@cocotb.test()
async def test_invalid_descriptor_ignores_invalidate(dut):
    """Cached jobs gather the same 16 lines. An INVALID descriptor with invalidate set leaves
    them cached, and a valid one with invalidate set clears them."""
    env = await bring_up(dut, budget=200_000)
    lines = 16
    indptr = degrees([4] * 4)
    indices = np.arange(lines)
    codes = graphs.random_features(lines, 16, 0, env.rng, 0.0)

    def cached_job(**fields):
        desc = make_job(env, indptr, 16, indices=indices, codes=codes, bypass=0, **fields)
        return desc if table is None else read_from(env, desc, table, lines)

    table = None
    cold = cached_job()
    table = cold.feat_base
    if cold.feat_lines != lines:
        raise TestFailure(f"stimulus: table of {cold.feat_lines} lines")

    async def run(desc, what):
        before = await cache_counts(env)
        jobs = await env.run_jobs([desc])
        after = await cache_counts(env)
        delta = {name: after[name] - before[name] for name in CACHE_COUNTERS}
        dut._log.info("%s: %s, record %s", what, delta, jobs[0].record)
        return delta

    await run(cold, "cold job")
    warm = await run(cached_job(), "warm job")
    if (warm["CACHE_LOOKUP"], warm["CACHE_HIT"]) != (lines, lines):
        raise TestFailure(f"stimulus: second cached job counted {warm}, expected {lines} hits")

    ignored = await run(invalid_job(env, invalidate=1), "INVALID job with invalidate")
    if any(ignored.values()):
        raise TestFailure(f"INVALID job looked the cache up: {ignored}")
    kept = await run(cached_job(), "job after the INVALID one")
    if (kept["CACHE_LOOKUP"], kept["CACHE_HIT"], kept["CACHE_MISS"]) != (lines, lines, 0):
        raise TestFailure(f"cached job after an INVALID descriptor with invalidate set: "
                          f"{kept['CACHE_HIT']} hits and {kept['CACHE_MISS']} misses of "
                          f"{kept['CACHE_LOOKUP']} lookups, expected {lines} hits")

    cleared = await run(cached_job(invalidate=1), "valid job with invalidate")
    if (cleared["CACHE_LOOKUP"], cleared["CACHE_HIT"], cleared["CACHE_MISS"]) != (lines, 0, lines):
        raise TestFailure(f"valid cached job with invalidate set: {cleared['CACHE_HIT']} hits and "
                          f"{cleared['CACHE_MISS']} misses of {cleared['CACHE_LOOKUP']} lookups, "
                          f"expected {lines} misses")


# ring registers while enabled

async def check_ring_regs(env, ring, size, base):
    want = {RING_SIZE: size, RING_BASE_LO: base & 0xFFFFFFFF, RING_BASE_HI: base >> 32}
    names = {RING_SIZE: "RING_SIZE", RING_BASE_LO: "RING_BASE_LO", RING_BASE_HI: "RING_BASE_HI"}
    for offset, value in want.items():
        got = await env.read(ring_reg(ring, offset))
        if got != value:
            raise TestFailure(f"{names[offset]}({ring}) read {got:#x} after writes while enabled, "
                              f"expected {value:#x}")


@cocotb.test()
async def test_ring_registers_held_while_enabled(dut):
    env = await bring_up(dut, rings=(), budget=100_000)

    # the values of the case, on a ring that has no work
    base = 0x12_0004_0000
    await env.write(ring_reg(2, RING_BASE_LO), base & 0xFFFFFFFF)
    await env.write(ring_reg(2, RING_BASE_HI), base >> 32)
    await env.write(ring_reg(2, RING_SIZE), 3)
    await env.write(ring_reg(2, RING_CTRL), 1)
    await env.write(ring_reg(2, RING_SIZE), 5)
    await env.write(ring_reg(2, RING_BASE_LO), 0x0008_0000)
    await env.write(ring_reg(2, RING_BASE_HI), 0x77)
    await check_ring_regs(env, 2, 3, base)
    await env.write(ring_reg(2, RING_CTRL), 0)

    # a ring in memory keeps its base, size and indices, and a decoy stands where the
    # ignored base would point
    await env.setup_ring(2, size_log2=3, priority=1)
    old = env.rings[2]["base"]
    first = env.post(2, small_job(env))
    await env.doorbell(2)
    await finish(env, 1)

    decoy = env.ring_alloc.take(DESC_BYTES << 5, 64)
    for index in range(4):
        env.memory.write(decoy + DESC_BYTES * index, small_job(env).to_bytes())
    await env.write(ring_reg(2, RING_SIZE), 5)
    await env.write(ring_reg(2, RING_BASE_LO), decoy & 0xFFFFFFFF)
    await env.write(ring_reg(2, RING_BASE_HI), decoy >> 32)
    await check_ring_regs(env, 2, 3, old)
    head = await env.read(ring_reg(2, RING_HEAD))
    tail = await env.read(ring_reg(2, RING_TAIL))
    if (head, tail) != (1, 1):
        raise TestFailure(f"RING_HEAD(2) {head} and RING_TAIL(2) {tail} after the ignored writes, "
                          "expected 1 and 1")

    second = env.post(2, small_job(env))
    await env.doorbell(2)
    await finish(env, 1)
    await env.drain()
    if second.record is None or first.record is None:
        raise TestFailure("a job of ring 2 has no record")
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()
