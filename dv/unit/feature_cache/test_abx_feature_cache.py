"""Unit tests of the feature cache: random traffic against the memory model and
the directed cases of the protocol models (C1 to C11)."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from cache_bench import CacheBench, MSHRS, TARGETS, LANES


async def bench_of(dut, seed=1):
    bench = CacheBench(dut, seed)
    await bench.start()
    return bench


async def wait_for(bench, condition, limit=2000, what="condition"):
    for _ in range(limit):
        if condition():
            return
        await bench.step()
    bench.fail(f"timed out waiting for {what}")


def line_pool(bench, banks=range(8), sets=range(4), tags=range(12)):
    return [bench.make_line(b, s, t) for b in banks for s in sets for t in tags]


async def random_traffic(bench, requests, pool, repeat=0.3, recent=0.2):
    rng = bench.rng
    history = []
    sent = 0
    while sent < requests:
        for _ in range(rng.randint(0, LANES)):
            if sent >= requests or len(bench.free_entries) < 8:
                break
            draw = rng.random()
            if history and draw < repeat:
                line = history[-1]
            elif len(history) > 8 and draw < repeat + recent:
                line = rng.choice(history[-8:])
            else:
                line = rng.choice(pool)
            history.append(line)
            bench.submit(line)
            sent += 1
        await bench.step()


@cocotb.test()
async def test_random_traffic(dut):
    """Repeats within and across edges, out-of-order returns, SLVERR, backpressure."""
    bench = await bench_of(dut, seed=11)
    bench.latency = (3, 90)
    bench.err_rate = 0.04
    bench.port_ready_rate = 0.8
    bench.rob_ready_rate = 0.7
    bench.ids_per_port = 24
    await random_traffic(bench, 4000, line_pool(bench))
    await bench.drain()
    stats = bench.events
    assert stats["hit"] > 0 and stats["merge"] > 0 and stats["bypass"] > 0, stats
    dut._log.info("events %s, errored fills %d", stats, sum(map(len, bench.errored_fills.values())))
    bench.finish()


@cocotb.test()
async def test_random_port1_inactive(dut):
    """With port 1 inactive every read goes to port 0."""
    bench = await bench_of(dut, seed=12)
    bench.port1_active = 0
    bench.err_rate = 0.02
    bench.rob_ready_rate = 0.8
    await random_traffic(bench, 1500, line_pool(bench, tags=range(10)))
    await bench.drain()
    assert not [r for r in bench.read_log if r.port != 0], "read on port 1"
    bench.finish()


@cocotb.test()
async def test_c1_back_to_back_misses(dut):
    """C1: two requests for a line in consecutive cycles, and two in one cycle."""
    bench = await bench_of(dut, seed=21)
    line_a = bench.make_line(3, 1, 5)
    line_b = bench.make_line(6, 2, 9)
    bench.hold_lines = {line_a, line_b}
    bench.submit(line_a, lane=0)
    await bench.step()
    bench.submit(line_a, lane=1)
    await bench.step()
    bench.submit(line_b, lane=2)
    bench.submit(line_b, lane=3)
    await bench.run(30)
    bench.hold_lines.clear()
    await bench.drain()
    assert len(bench.reads_of(line_a)) == 1, "line A read more than once"
    assert len(bench.reads_of(line_b)) == 1, "line B read more than once"
    assert bench.events["miss"] == 2 and bench.events["merge"] == 2, bench.events
    assert len(bench.delivered) == 4
    bench.finish()


@cocotb.test()
async def test_c2_errored_fill_not_installed(dut):
    """C2 and DR-2: a line answered SLVERR poisons its request and is read again later."""
    bench = await bench_of(dut, seed=22)
    line_a = bench.make_line(1, 0, 3)
    bench.force_err[line_a] = 1
    first = bench.submit(line_a)
    await bench.drain()
    second = bench.submit(line_a)
    await bench.drain()
    results = {ent: err for _, ent, _, err, _ in bench.delivered}
    assert results[first] is True, "errored fill did not poison its target"
    assert results[second] is False, "later request received poison"
    assert len(bench.reads_of(line_a, to_mshr=True)) == 2, "line not read again"
    assert bench.events["hit"] == 0 and bench.events["miss"] == 2, bench.events
    bench.finish()


@cocotb.test()
async def test_c3_request_after_errored_fill(dut):
    """C3: a request arriving after an errored fill returned reads the line again."""
    bench = await bench_of(dut, seed=23)
    line_a = bench.make_line(2, 3, 4)
    bench.force_err[line_a] = 1
    bench.hold_lines = {line_a}
    bench.latency = (1, 1)
    first = bench.submit(line_a)
    await wait_for(bench, lambda: bench.reads_of(line_a), what="the fill read")
    await bench.run(3)
    bench.hold_lines.clear()
    await wait_for(bench, lambda: line_a in bench.errored_fills, what="the errored return")
    second = bench.submit(line_a)
    await bench.drain()
    results = {ent: err for _, ent, _, err, _ in bench.delivered}
    assert results[first] is True
    assert results[second] is False, "request after the errored fill received poison"
    assert len(bench.reads_of(line_a)) == 2
    bench.finish()


@cocotb.test()
async def test_c4_fill_meets_hit_on_victim(dut):
    """C4: a fill whose victim way is being hit waits; every hit gets its old line."""
    bench = await bench_of(dut, seed=24)
    resident = [bench.make_line(0, 1, t) for t in range(8)]
    for line in resident:
        bench.submit(line)
    await bench.drain()
    newcomer = bench.make_line(0, 1, 8)
    bench.hold_lines = {newcomer}
    bench.submit(newcomer)
    await wait_for(bench, lambda: bench.reads_of(newcomer), what="the fill read")
    rng = random.Random(4)
    for cycle in range(80):
        for _ in range(2):
            if len(bench.lane_queue[0]) < 3:
                bench.submit(rng.choice(resident), lane=rng.randrange(LANES))
        if cycle == 30:
            bench.hold_lines.clear()
        await bench.step()
    await bench.drain()
    assert bench.events["hit"] > 60, bench.events
    bench.finish()


@cocotb.test()
async def test_c5_c6_full_target_list(dut):
    """C5 and C6: requests past the eighth target become non-allocating reads."""
    bench = await bench_of(dut, seed=25)
    line_a = bench.make_line(5, 0, 1)
    bench.hold_lines = {line_a}
    for _ in range(12):
        bench.submit(line_a)
    await bench.run(40)
    assert len(bench.reads_of(line_a, to_mshr=False)) == 12 - TARGETS, "C5: expected four own reads"
    bench.hold_lines.clear()
    await bench.drain()
    assert len(bench.reads_of(line_a, to_mshr=True)) == 1
    assert bench.events["merge"] == TARGETS - 1 and bench.events["bypass"] == 12 - TARGETS

    line_b = bench.make_line(4, 2, 2)
    bench.hold_lines = {line_b}
    for _ in range(TARGETS):
        bench.submit(line_b)
    await bench.run(30)
    ninth = bench.submit(line_b)
    await bench.run(30)
    own = bench.reads_of(line_b, to_mshr=False)
    assert len(own) == 1 and own[0].dest == ninth, "C6: ninth request did not read on its own"
    bench.hold_lines.clear()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_c7_no_free_mshr(dut):
    """C7: a miss with every MSHR of its bank busy reads on its own at once."""
    bench = await bench_of(dut, seed=26)
    busy = [bench.make_line(7, s % 4, s) for s in range(MSHRS)]
    bench.hold_lines = set(busy)
    for line in busy:
        bench.submit(line)
    await bench.run(30)
    extra = bench.make_line(7, 0, 20)
    bench.submit(extra)
    await bench.run(12)
    own = bench.reads_of(extra, to_mshr=False)
    assert len(own) == 1, "C7: miss without a free MSHR waited"
    bench.hold_lines.clear()
    await bench.drain()
    assert bench.events["miss"] == MSHRS and bench.events["bypass"] == 1, bench.events
    bench.finish()


@cocotb.test()
async def test_c8_invalidate(dut):
    """C8: invalidate waits for the outstanding miss, then the line is read again."""
    bench = await bench_of(dut, seed=27)
    line_a = bench.make_line(1, 2, 6)
    bench.submit(line_a)
    await bench.drain()
    line_b = bench.make_line(1, 2, 7)
    bench.hold_lines = {line_b}
    bench.submit(line_b)
    await wait_for(bench, lambda: bench.reads_of(line_b), what="the fill read")
    bench.inval_pulse = True
    start = len(bench.inval_done_log)
    await bench.run(20)
    assert not any(bench.inval_done_log[start:]), "done rose while a miss was outstanding"
    bench.hold_lines.clear()
    await bench.drain()
    # done is a strobe in the cycle of the clear
    await wait_for(bench, lambda: any(bench.inval_done_log[start:]), what="the invalidate")
    assert sum(bench.inval_done_log[start:]) == 1, "invalidate completed more than once"
    # the memory changes behind the cache; after the clear both lines are read anew
    bench.version = 1
    reads_before = len(bench.read_log)
    bench.submit(line_a)
    bench.submit(line_b)
    await bench.drain()
    assert len(bench.read_log) == reads_before + 2, "a line survived the invalidate"
    bench.finish()


@cocotb.test()
async def test_c9_id_stall(dut):
    """C9: one ID per port; stage 3 waits for a free ID and nothing is lost."""
    bench = await bench_of(dut, seed=28)
    bench.ids_per_port = 1
    bench.port_ready_rate = 0.6
    bench.latency = (2, 20)
    bench.err_rate = 0.05
    await random_traffic(bench, 600, line_pool(bench, sets=range(2), tags=range(10)))
    await bench.drain(limit=60000)
    bench.finish()


@cocotb.test()
async def test_c11_out_of_order_returns(dut):
    """C11: returns in a different order from issue, across both ports."""
    bench = await bench_of(dut, seed=29)
    bench.latency = (1, 200)
    lines = [bench.make_line(b, s, t) for b in range(8) for s in range(2) for t in range(2)]
    for line in lines:
        bench.submit(line)
        bench.submit(line)
        await bench.step()
    await bench.drain()
    order = [r.issued for r in sorted(bench.read_log, key=lambda r: r.due)]
    assert order != sorted(order), "returns came back in issue order"
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with requests, reads and writes in flight, then a request at once."""
    bench = await bench_of(dut, seed=30)
    await random_traffic(bench, 200, line_pool(bench))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    fresh = CacheBench(dut, seed=31)
    await fresh.start(clock=False)
    line_a = fresh.make_line(0, 0, 0)
    fresh.submit(line_a)
    await fresh.drain()
    assert [d[2] for d in fresh.delivered] == [line_a]
    assert fresh.delivered[0][3] is False
    fresh.finish()


@cocotb.test()
async def test_port1_change_with_reads_presented(dut):
    """Port 1 disabled while it takes no read and fills wait on it.

    The fills already presented to port 1 stay there until taken, odd reads that
    come later wait for the drain point, and the setting changes only once port 1
    has nothing presented or outstanding. Before the drain input and the busy
    output existed, the setting changed as soon as port 1 had nothing
    outstanding, so the fill presented on port 1 moved to port 0 before it was
    taken, and the ReadStable and FillRequestStable checks failed.
    """
    bench = await bench_of(dut, seed=32)
    two = bench.feat_ports > 1
    bench.latency = (5, 30)
    bench.port_ready = [1.0, 0.0]
    early = [bench.make_line(b, s, 2) for b in range(8) for s in range(2)]
    for line in early:
        bench.submit(line)
    await bench.run(40)
    if two:
        assert bench.presented[1] is not None, "no fill waiting on port 1"
        assert not bench.outstanding[1], "port 1 took a read"
    port1_before = len([r for r in bench.read_log if r.port == 1])

    # a one-port build ignores the setting
    bench.port1_enable = 0
    await bench.run(60)
    late = [bench.make_line(b, s, 3) for b in range(1, 8, 2) for s in range(2)]
    for line in late:
        bench.submit(line)
    await bench.run(60)
    assert not bench.switch_log, "setting changed with a read presented"

    bench.port_ready = [1.0, 1.0]
    if two:
        await wait_for(bench, lambda: bench.port1_active == 0, what="the drain point")
    after_clear = [r for r in bench.read_log if r.port == 1][port1_before:]
    assert len(after_clear) <= 8, f"{len(after_clear)} reads on port 1 after the clear"
    assert not [r for r in after_clear if r.line in late], "a later odd read went to port 1"
    await bench.drain()
    assert {r.line for r in bench.read_log} >= set(early + late)
    if two:
        assert after_clear, "no read presented on port 1 at the clear"
        assert not [r for r in bench.read_log if r.port == 1 and r.issued > bench.switch_log[0]]
        dut._log.info("%d reads on port 1 after the clear, drain point at cycle %d",
                      len(after_clear), bench.switch_log[0])
    else:
        assert not [r for r in bench.read_log if r.port == 1], "read on port 1 of a one-port build"
    bench.finish()
