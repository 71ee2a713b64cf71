import cocotb
from cocotb.triggers import ClockCycles

from abx_model.desc import DESC_BYTES
from abx_tb import TestFailure, bring_up
from abx_tb.control import ReadArrivals
from abx_tb.env import REG_CPL_CONS, REG_CPL_PROD
from abx_tb.jobs import degrees, make_job
from abx_tb.review import hold_lines

PRIORITY = {0: 0, 1: 3, 2: 1, 3: 2}
JOBS = {0: 3, 1: 8, 2: 4, 3: 5}
FILLERS = 3
# cycles between the last beat of a descriptor and the release of a completion slot, for
# the descriptor to count as present; the release write itself takes a few cycles more
SETTLE = 0


def tiny_job(env):
    return make_job(env, degrees([1, 0, 2]), 8, rows=8)


async def wait_prod(env, want, limit=20_000):
    end = env.cycles.now + limit
    while (prod := await env.read(REG_CPL_PROD)) != want:
        if env.cycles.now > end:
            raise TestFailure(f"CPL_PROD {prod}, waited for {want}")
        await ClockCycles(env.dut.clk, 8)


@cocotb.test()
async def test_present_descriptor_of_higher_priority_wins(dut):
    """A full completion ring lets one job through per freed slot. Descriptor reads of the
    rings return after random delays, so that at each release some rings have their next
    descriptor inside the block and some do not; the ring dispatched must have the highest
    priority among the rings whose next descriptor had arrived."""
    env = await bring_up(dut, rings=(), cpl_log2=2, budget=400_000)
    for ring, priority in PRIORITY.items():
        await env.setup_ring(ring, size_log2=5, priority=priority)
    arrivals = ReadArrivals(env, env.desc_mem)

    # three records fill the 4-slot completion ring, which then holds dispatch
    for _ in range(FILLERS):
        env.post(0, make_job(env, degrees([]), 8))
    await env.doorbell(0)
    for rec in await env.wait_records(FILLERS, consume=False):
        env.check_record(env.match(rec))

    # random delays on every descriptor read, longest on the highest priority
    delays = {}
    heads = {}
    for ring, count in JOBS.items():
        heads[ring] = env.rings[ring]["tail"]
        for _ in range(count):
            job = env.post(ring, tiny_job(env))
            addr = env.rings[ring]["base"] + DESC_BYTES * job.index
            delays[addr] = int(env.rng.integers(1, 1500 if PRIORITY[ring] == 3 else 400))
    hold_lines([env.desc_mem], delays)
    for ring in JOBS:
        await env.doorbell(ring)

    def next_descriptor(ring):
        info = env.rings[ring]
        return info["base"] + DESC_BYTES * (heads[ring] % (1 << info["size"]))

    checked = absent = 0
    order = []
    cons = 0
    for turn in range(sum(JOBS.values())):
        await ClockCycles(dut.clk, int(env.rng.integers(0, 300)))
        now = env.cycles.now
        waiting = [r for r in JOBS if heads[r] < env.rings[r]["tail"]]
        arrived = [(r, arrivals.arrived.get(next_descriptor(r))) for r in waiting]
        present = [r for r, cycle in arrived if cycle is not None and cycle + SETTLE <= now]
        cons = (cons + 1) % 4
        await env.write(REG_CPL_CONS, cons)
        await wait_prod(env, (FILLERS + turn + 1) % 4)
        records = await env.wait_records(1, consume=False)
        job = env.match(records[0])
        env.check_record(job)
        winner = job.ring
        if job.index != heads[winner]:
            raise TestFailure(f"ring {winner} dispatched index {job.index}, expected {heads[winner]}")
        heads[winner] += 1
        order.append(winner)
        if present:
            best = max(PRIORITY[r] for r in present)
            checked += 1
            if PRIORITY[winner] < best:
                raise TestFailure(
                    f"release {turn}: ring {winner} (priority {PRIORITY[winner]}) dispatched while "
                    f"the next descriptors of rings {present} had arrived, best priority {best} "
                    f"(arrivals {[arrivals.arrived.get(next_descriptor(r)) for r in present]}, "
                    f"release at cycle {now})")
            absent += any(PRIORITY[r] > PRIORITY[winner] for r in waiting if r not in present)

    for job in env.submitted:
        env.check_rows(job)
    await env.drain()
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()
    dut._log.info("dispatch order %s, %d releases checked with a descriptor present, %d of them "
                  "with a higher-priority descriptor still in flight", order, checked, absent)
    if checked < sum(JOBS.values()) // 2 or not absent:
        raise TestFailure(f"stimulus: {checked} releases with a descriptor present, {absent} with a "
                          "higher-priority one still in flight")
