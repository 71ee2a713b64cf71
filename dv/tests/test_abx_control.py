import time

import cocotb
from cocotb.triggers import ClockCycles

from abx_model import run_job
from abx_model.desc import ERR_ABORT, ERR_FEAT_READ, LINE, STATUS_ABORTED, STATUS_ERROR
from abx_tb import TestFailure, bring_up, graphs, okay_rows
from abx_tb.control import (ArStarts, feature_reads, first_bvalid, image_with_rows, output_table,
                            poll, read_from, reads_of, record_answer, repredict)
from abx_tb.env import (FILL, REG_ABORT, REG_CPL_CONS, REG_CPL_ERR, REG_CPL_PROD, REG_CTRL,
                        REG_ERR_INFO, REG_IRQ_STATUS, REG_RING, REG_SPLIT, REG_STATUS, RING_HEAD,
                        RING_STRIDE)
from abx_tb.jobs import degrees, make_job
from abx_tb.memory import pauses
from abx_tb.output import check_prefix

NOT_16_SLOTS = cocotb.top.DEST_SLOTS.value != 16
ON_16_SLOTS = not NOT_16_SLOTS
HUB_EDGES = 100_000


def ring_job(env, nodes, row_len=16, avg=5, rows=64, **fields):
    indptr, indices = graphs.uniform(nodes, avg, rows, env.rng)
    return make_job(env, indptr, row_len, indices=indices, rows=rows, **fields)


async def finish(env, count):
    records = await env.wait_records(count)
    for rec in records:
        job = env.match(rec)
        env.check_record(job)
        env.check_rows(job)
    return records


def timed(dut, started, what):
    dut._log.info("%s took %.1f s wall clock", what, time.monotonic() - started)


# fence and invalidate

@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_fence_orders_behind_ring_writes(dut):
    """The second job gathers the rows that the first job of its ring writes."""
    env = await bring_up(dut, budget=300_000)
    nodes = 300
    first = ring_job(env, nodes, avg=8, rows=200)
    table = output_table(env, nodes)
    first = first.copy(out_base=table)
    second = ring_job(env, 60, avg=6, rows=nodes, fence=1)
    second = read_from(env, second, table, nodes)

    writer = env.post(0, first)
    reader = env.post(0, second)
    repredict(reader, image_with_rows(env, [writer]))
    await env.doorbell(0)
    await finish(env, 2)
    await env.drain()

    released = record_answer(env, 0)
    array_reads = reads_of(env.desc_mem, reader.result.desc_lines)
    table_reads = feature_reads(env, range(table, table + nodes * LINE, LINE))
    dut._log.info("first record answered at %d, second job's first array read at %s, first "
                  "table read at %s", released, array_reads[:1], table_reads[:1])
    if released < 500:
        raise TestFailure(f"first job finished at cycle {released}, too short to test the fence")
    early = [c for c, _ in array_reads + table_reads if c <= released]
    if early:
        raise TestFailure(f"fenced job read {len(early)} lines before the earlier job's record "
                          f"was answered (cycle {released}), first at {min(early)}")
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()


@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_invalidate_sees_bypass_writes(dut):
    """A cached job warms the cache with table H, a fenced bypassed job rewrites H and a
    cached job with invalidate set must gather the new rows."""
    env = await bring_up(dut, budget=300_000)
    rows = 48
    warm = ring_job(env, 60, avg=6, rows=rows, bypass=0)
    table = warm.feat_base
    writer = ring_job(env, rows, avg=4, rows=64, fence=1)
    writer = writer.copy(out_base=table, out_stride=LINE, node_count=rows)
    env.output_regions.append((table, table + rows * LINE))
    reader = ring_job(env, 60, avg=6, rows=rows, bypass=0, invalidate=1)
    reader = read_from(env, reader, table, rows)

    jobs = [env.post(0, d) for d in (warm, writer, reader)]
    repredict(jobs[2], image_with_rows(env, [jobs[1]]))
    if run_job(env.memory, reader).rows == jobs[2].result.rows:
        raise TestFailure("stimulus: the rewritten table gives the same rows as the old one")
    await env.doorbell(0)
    await finish(env, 3)
    await env.drain()

    rewritten = record_answer(env, 1)
    lines = set(jobs[2].result.feature_lines)
    fresh = {a for c, a in feature_reads(env, lines) if c > rewritten}
    if lines - fresh:
        raise TestFailure(f"{len(lines - fresh)} of {len(lines)} lines of the invalidating job "
                          "were not read from memory after the rewrite")
    env.check_bursts()


# cache fill error

@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_fill_error_not_installed(dut):
    """SLVERR on a fill of a cached job; a later cached job on another ring gathers the
    same line and must get the memory's data, not the errored beat."""
    env = await bring_up(dut, rings=(0, 1), budget=300_000)
    indptr, indices = graphs.uniform(80, 5, 64, env.rng)
    failing = make_job(env, indptr, 16, indices=indices, rows=64, bypass=0)
    victim = int(indices[int(indptr[40])])
    line = failing.feat_base + victim * LINE
    good = env.memory.read(line, LINE)
    env.memory.write(line, bytes([0x3C]) * LINE)
    env.memory.read_fault_lines.add(line)

    job = env.post(0, failing)
    if (job.result.record.status, job.result.record.err) != (STATUS_ERROR, ERR_FEAT_READ):
        raise TestFailure(f"stimulus: model record {job.result.record}")
    await env.doorbell(0)
    await finish(env, 1)
    failed_at = record_answer(env, 0)
    if not await env.read(REG_IRQ_STATUS) & 2:
        raise TestFailure("IRQ_STATUS.error not set by the failed job")

    env.memory.write(line, good)
    env.memory.read_fault_lines.discard(line)
    indptr, indices = graphs.uniform(60, 6, 64, env.rng)
    indices[::3] = victim
    later = make_job(env, indptr, 16, indices=indices, rows=64, bypass=0)
    later = read_from(env, later, failing.feat_base, 64)
    env.post(1, later)
    await env.doorbell(1)
    await finish(env, 1)
    await env.drain()
    if not [c for c, _ in feature_reads(env, [line]) if c > failed_at]:
        raise TestFailure("the errored line was not read again by the later job")
    env.check_bursts()


# port-1 enable

def squeeze_port(env, port, turn):
    """Hold AR of the giving port mostly stalled around a change, so that reads are still
    waiting there at the drain point; None restores the usual pauses on both."""
    for index in (0, 1):
        odds = 0.85 if index == port else env.pause
        env.feat_mem[index].ar.set_pause_generator(pauses(odds, env.seed * 31 + 7 * turn + index))


async def toggle_port1(env, start, rounds, total, hold, squeeze):
    """Clear and set CTRL.port1_enable in traffic and check the drain points."""
    starts = ArStarts(env, "m_axi_feat1")
    env.ar_watch = [starts, ArStarts(env, "m_axi_feat0")]
    dut = env.dut
    await ClockCycles(dut.clk, start)
    for turn in range(rounds):
        ctrl = await env.read(REG_CTRL)
        if squeeze:
            squeeze_port(env, 1, turn)
        await env.write(REG_CTRL, ctrl & ~1 & ~6)
        written = env.cycles.now
        await poll(env, REG_STATUS, lambda v: not v & 1, 20_000, "STATUS.port1_active falling")
        off = env.cycles.now
        if squeeze:
            squeeze_port(env, None, turn)
        await ClockCycles(dut.clk, 2)
        if env.feat_mem[1].outstanding:
            raise TestFailure(f"port 1 has {env.feat_mem[1].outstanding} reads outstanding with "
                              "STATUS.port1_active low")
        await ClockCycles(dut.clk, hold + 50 * turn)
        on = env.cycles.now
        for watch in env.ar_watch:
            watch.check()
        late = starts.between(off, on)
        if late:
            raise TestFailure(f"{len(late)} reads presented on port 1 while STATUS.port1_active "
                              f"read 0 (from cycle {off}, reads presented at {late[:12]})")
        prod = await env.read(REG_CPL_PROD)
        if prod >= total:
            raise TestFailure("stimulus: traffic ended before port 1 was enabled again")
        if squeeze:
            squeeze_port(env, 0, turn)
        await env.write(REG_CTRL, ctrl & ~6 | 1)
        await poll(env, REG_STATUS, lambda v: v & 1, 20_000, "STATUS.port1_active rising")
        if squeeze:
            squeeze_port(env, None, turn)
        before = len(starts.starts)
        await ClockCycles(dut.clk, hold // 2 + 50 * turn)
        dut._log.info("port 1 round %d: disabled at %d, inactive seen at %d, enabled at %d, "
                      "%d port-1 reads between the write and the drain point, %d after enabling",
                      turn, written, off, on, len(starts.between(written, off)),
                      len(starts.starts) - before)


async def port1_traffic(dut, bypass, rows, rounds, hold, pause, nodes=120, squeeze=False):
    env = await bring_up(dut, rings=(0, 1), budget=400_000, pause=pause)
    if not await env.read(REG_CTRL) & 1:
        raise TestFailure("port 1 not enabled out of reset on this build")
    specs = []
    for ring in (0, 1):
        for _ in range(3):
            spec = ring_job(env, nodes, row_len=64, avg=6, rows=rows, bypass=bypass)
            specs.append(env.post(ring, spec))
    for ring in (0, 1):
        await env.doorbell(ring)
    await toggle_port1(env, 300, rounds, len(specs), hold, squeeze)
    await finish(env, len(specs))
    await env.drain()
    for watch in env.ar_watch:
        watch.check()
    if not await env.read(REG_STATUS) & 1:
        raise TestFailure("STATUS.port1_active low at the end with port1_enable set")
    if bypass:
        env.check_feature_reads()
    env.check_bursts()


@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_port1_toggle_bypassed(dut):
    await port1_traffic(dut, bypass=1, rows=96, rounds=2, hold=300, pause=0.15)


@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_port1_toggle_cached(dut):
    """A 2,000-row table of 4-line rows misses in the cache, and AR backpressure on the
    giving port keeps fills waiting there while the setting changes."""
    await port1_traffic(dut, bypass=0, rows=2000, rounds=6, hold=100, pause=0.4, nodes=90,
                        squeeze=True)


ROUNDS = 3
# reads committed to port 1 before a write clearing port1_enable takes effect, counted as
# AR transfers from the write's BVALID to STATUS.port1_active reading 0
PORT1_LATE_READS = 14
PORT1_LATE_READS_NO_CACHE = 6


async def held_change(env, giving, enable, hold, starts, both=False):
    """Write CTRL.port1_enable while ARREADY of the giving port is held low with reads
    presented on it, keep it low for hold cycles, then release it and wait for the drain point.
    With both, the write waits until fills and non-allocating reads have both been counted.
    Returns the cycle of the write, the cycle at which STATUS showed the change and the counts."""
    dut = env.dut
    port = env.feat_mem[giving]
    valid = getattr(dut, f"m_axi_feat{giving}_arvalid")
    port.hold(True)
    held = env.cycles.now
    while True:
        await ClockCycles(dut.clk, 20)
        counts = {name: await env.counter(name) for name in ("CACHE_MISS", "CACHE_BYPASS")}
        ready = not both or (counts["CACHE_MISS"] and counts["CACHE_BYPASS"])
        if str(valid.value) == "1" and env.cycles.now - held >= 200 and ready:
            break
        if env.cycles.now - held > 5_000:
            raise TestFailure(f"stimulus: port {giving} held for 5,000 cycles, read presented "
                              f"{valid.value}, counts {counts}")
    accepted = port.ar_count
    ctrl = await env.read(REG_CTRL)
    response = cocotb.start_soon(first_bvalid(env))
    await env.write(REG_CTRL, ctrl & ~7 | enable)
    written = await response

    # the giving port cannot drain while its AR is held, so the setting in force stays
    end = written + hold
    while env.cycles.now < end:
        status = await env.read(REG_STATUS)
        if (status & 1) == enable:
            raise TestFailure(f"STATUS.port1_active changed to {enable} at cycle {env.cycles.now} "
                              f"with ARREADY of port {giving} held low since before the write at "
                              f"cycle {written}")
        await ClockCycles(dut.clk, 16)
    if str(valid.value) != "1":
        raise TestFailure(f"no read presented on port {giving} at the end of the hold")
    if port.ar_count != accepted:
        raise TestFailure(f"port {giving} accepted {port.ar_count - accepted} reads with ARREADY low")
    # a mostly stalled AR up to the drain point keeps the next read presented and waiting
    # when the last accepted one returns
    port.hold(False, odds=0.85)
    await poll(env, REG_STATUS, lambda v: (v & 1) == enable, 20_000,
               f"STATUS.port1_active {'rising' if enable else 'falling'}")
    changed = env.cycles.now
    port.hold(False)
    transfers = len(starts.transfers(written, changed))
    dut._log.info("port 1 enable %d: written at cycle %d with ARREADY of port %d held low, %d "
                  "misses and %d non-allocating reads so far, %d AR transfers on port 1 from the "
                  "write response until STATUS changed by cycle %d", enable, written, giving,
                  counts["CACHE_MISS"], counts["CACHE_BYPASS"], transfers, changed)
    limit = PORT1_LATE_READS if int(dut.CACHE_KB.value) else PORT1_LATE_READS_NO_CACHE
    if not enable and transfers > limit:
        env.deferred.append(f"{transfers} AR transfers on port 1 between the response of the "
                            f"write clearing port1_enable (cycle {written}) and "
                            f"STATUS.port1_active reading 0 (cycle {changed}), at most {limit} "
                            "allowed")
    return written, changed, counts


@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_port1_change_with_reads_held(dut):
    """Cache fills and non-allocating reads wait on the giving port, whose ARREADY is held
    low, while CTRL.port1_enable is cleared and then set again."""
    env = await bring_up(dut, budget=400_000)
    await env.write(REG_CTRL, 1 | 4)
    starts = ArStarts(env, "m_axi_feat1")
    watches = [starts, ArStarts(env, "m_axi_feat0")]

    # jobs that name a few hot rows over and over, so that requests pile up on fills in
    # flight past their 8 target slots and read the line themselves, alternate with jobs on
    # a 2,000-row table of one-line rows that miss; a hot job goes first
    jobs = []
    for _ in range(ROUNDS):
        hot = degrees(env.rng.integers(10, 40, 60))
        indices = env.rng.integers(0, 6, int(hot[-1]))
        jobs.append(env.post(0, make_job(env, hot, 16, indices=indices, rows=6, bypass=0)))
        jobs.append(env.post(0, ring_job(env, 120, row_len=16, avg=6, rows=2000, bypass=0)))
    await env.doorbell(0)

    for turn in range(ROUNDS):
        hold = int(env.rng.integers(200, 500))
        _, off, _ = await held_change(env, 1, 0, hold, starts, both=(turn == 0))
        await ClockCycles(dut.clk, int(env.rng.integers(100, 300)))
        late = starts.between(off, env.cycles.now)
        if late:
            raise TestFailure(f"{len(late)} reads presented on port 1 after STATUS.port1_active "
                              f"fell (cycle {off}), first at {late[0]}")
        if env.feat_mem[1].outstanding:
            raise TestFailure(f"port 1 has {env.feat_mem[1].outstanding} reads outstanding with "
                              "STATUS.port1_active low")
        if await env.read(REG_CPL_PROD) >= len(jobs):
            raise TestFailure(f"stimulus: traffic ended in round {turn}")
        await held_change(env, 0, 1, int(env.rng.integers(200, 500)), starts)

    await finish(env, len(jobs))
    await env.drain()
    for watch in watches:
        watch.check()
    got = await env.counters()
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    lines = sum(len(j.result.feature_lines) for j in jobs)
    dut._log.info("cache counters: %s", {k: v for k, v in got.items() if k.startswith(("CACHE", "FEAT"))})
    if got["CACHE_LOOKUP"] != lines or beats != got["CACHE_MISS"] + got["CACHE_BYPASS"]:
        raise TestFailure(f"CACHE_LOOKUP {got['CACHE_LOOKUP']} for {lines} line requests, {beats} "
                          f"beats for {got['CACHE_MISS']} misses and {got['CACHE_BYPASS']} reads "
                          "around the cache")
    env.check_bursts()
    env.check_desc_reads()
    env.raise_deferred()


# completion record write error

@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_completion_write_error(dut):
    env = await bring_up(dut, rings=(0, 1), budget=300_000)
    base, _ = env.cpl
    env.memory.write_fault_lines.add(base)
    lost = env.post(0, ring_job(env, 150, irq_en=1))
    waiting = env.post(0, ring_job(env, 20))
    await env.doorbell(0)

    value = await poll(env, REG_CPL_ERR, lambda v: v & 1, 40_000, "CPL_ERR.valid")
    want = 1 | lost.ring << 1 | lost.desc.job_id << 16
    if value != want:
        raise TestFailure(f"CPL_ERR {value:#x}, expected {want:#x}")
    if not await env.read(REG_IRQ_STATUS) & 4:
        raise TestFailure("IRQ_STATUS.cpl_write_err not set")

    # held: jobs in flight finish, nothing new is dispatched and nothing is published
    await poll(env, REG_STATUS, lambda v: not v >> 4 & 15, 40_000, "jobs in flight draining")
    held_head = await env.read(REG_RING + RING_HEAD)
    late = [env.post(1, ring_job(env, 10)), env.post(0, ring_job(env, 10))]
    await env.doorbell(1)
    await env.doorbell(0)
    await ClockCycles(dut.clk, 1500)
    heads = (await env.read(REG_RING + RING_HEAD), await env.read(REG_RING + RING_STRIDE + RING_HEAD))
    prod = await env.read(REG_CPL_PROD)
    status = await env.read(REG_STATUS)
    if prod != 0:
        raise TestFailure(f"CPL_PROD {prod} moved over the failed record")
    if heads != (held_head, 0) or status >> 4 & 15:
        raise TestFailure(f"dispatch went on with CPL_ERR set: RING_HEAD {heads}, STATUS {status:#x}")
    for job in late:
        if reads_of(env.desc_mem, job.result.desc_lines):
            raise TestFailure("a job doorbelled after CPL_ERR read its arrays")
    if held_head == 2:
        record = env.memory.read(base + LINE, LINE)
        if record != waiting.result.record.to_bytes():
            raise TestFailure("record of the job in flight was not written to its slot")
    irq = await env.read(REG_IRQ_STATUS)
    if irq & 3:
        raise TestFailure(f"IRQ_STATUS {irq:#x}: done or error set by an unpublished record")

    await env.write(REG_CPL_ERR, 1)
    await poll(env, REG_CPL_PROD, lambda v: v != 0, 20_000, "CPL_PROD passing the given-up slot")
    if await env.read(REG_CPL_ERR) & 1:
        raise TestFailure("CPL_ERR.valid still set after clearing")
    env.cpl_seen = 1
    await env.write(REG_CPL_CONS, 1)
    records = await env.wait_records(3)
    for rec in records:
        job = env.match(rec)
        env.check_record(job)
    if held_head == 2 and (records[0].ring, records[0].ring_index) != (0, 1):
        raise TestFailure(f"first published record {records[0]}, expected ring 0 index 1")
    for job in env.submitted:
        env.check_rows(job)
    await env.drain()
    irq = await env.read(REG_IRQ_STATUS)
    if irq & 3 or not irq & 4:
        raise TestFailure(f"IRQ_STATUS {irq:#x} after the given-up slot, expected only cpl_write_err")
    if await env.read(REG_ERR_INFO) & 1:
        raise TestFailure("ERR_INFO loaded by a completion record write error")
    env.check_feature_reads()
    env.check_bursts()


@cocotb.skipif(ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_completion_write_error_twice(dut):
    """Two failed records in a row: clearing CPL_ERR gives up one slot and stops at the next."""
    env = await bring_up(dut, budget=300_000)
    base, _ = env.cpl
    env.memory.write_fault_lines |= {base, base + LINE}
    jobs = [env.post(0, ring_job(env, nodes)) for nodes in (150, 10, 10)]
    await env.doorbell(0)
    await poll(env, REG_STATUS, lambda v: v & 2, 40_000, "STATUS.idle")
    if await env.read(REG_RING + RING_HEAD) != 3:
        raise TestFailure("stimulus: the three jobs were not all dispatched")

    for turn, job in enumerate(jobs[:2]):
        value = await env.read(REG_CPL_ERR)
        want = 1 | job.ring << 1 | job.desc.job_id << 16
        prod = await env.read(REG_CPL_PROD)
        if (value, prod) != (want, turn):
            raise TestFailure(f"failed slot {turn}: CPL_ERR {value:#x} CPL_PROD {prod}, "
                              f"expected {want:#x} and {turn}")
        await env.write(REG_CPL_ERR, 1)
        await ClockCycles(dut.clk, 20)

    await poll(env, REG_CPL_PROD, lambda v: v == 3, 2_000, "CPL_PROD passing both given-up slots")
    if await env.read(REG_CPL_ERR) & 1:
        raise TestFailure("CPL_ERR.valid set with no failed record left")
    env.cpl_seen = 2
    await env.write(REG_CPL_CONS, 2)
    records = await env.wait_records(1)
    env.check_record(env.match(records[0]))
    if jobs[2].record is None:
        raise TestFailure(f"published record {records[0]} is not the third job's")
    for job in jobs:
        env.check_rows(job)
    await env.drain()
    irq = await env.read(REG_IRQ_STATUS)
    if irq & 3 or not irq & 4:
        raise TestFailure(f"IRQ_STATUS {irq:#x}, expected only cpl_write_err")


# hubs at 16 destination slots

def hub_job(env, **fields):
    indptr = degrees([3, HUB_EDGES, 0, 5, 2])
    rows = 64
    indices = env.rng.integers(0, rows, int(indptr[-1]))
    # cached on a 32-line table, so most of the 100,000 line requests hit and the run stays short
    fields.setdefault("bypass", 0)
    return make_job(env, indptr, 8, indices=indices, rows=rows, **fields)


@cocotb.skipif(NOT_16_SLOTS, reason="run on the 16-slot build")
@cocotb.test()
async def test_hub_100k_split_same_bits(dut):
    env = await bring_up(dut, budget=400_000)
    split = hub_job(env)
    unsplit = split.copy(out_base=env.alloc.take(split.out_stride * 5 + LINE, 4),
                         job_id=split.job_id + 1)
    env.memory.write(unsplit.out_base, bytes([FILL]) * (unsplit.out_stride * 5))
    env.output_regions.append((unsplit.out_base, unsplit.out_base + unsplit.out_stride * 5))

    started = time.monotonic()
    await env.write(REG_SPLIT, 64)
    first = env.post(0, split)
    await env.doorbell(0)
    await finish(env, 1)
    split_cycles = env.cycles.now
    timed(dut, started, f"split hub ({split_cycles} cycles)")

    started = time.monotonic()
    await env.write(REG_SPLIT, 1 << 17)
    second = env.post(0, unsplit)
    await env.doorbell(0)
    await finish(env, 1)
    timed(dut, started, f"unsplit hub ({env.cycles.now - split_cycles} cycles)")
    await env.drain()

    for node in range(5):
        a = env.memory.read(split.out_base + node * split.out_stride, 32)
        b = env.memory.read(unsplit.out_base + node * unsplit.out_stride, 32)
        if a != b:
            raise TestFailure(f"node {node}: split {a.hex()} unsplit {b.hex()}")
    if first.result.rows[1] != second.result.rows[1]:
        raise TestFailure("model rows of the two runs differ")
    edges = first.result.edges + second.result.edges
    lookups = len(first.result.feature_lines) + len(second.result.feature_lines)
    got = (await env.counter("EDGES"), await env.counter("CACHE_LOOKUP"))
    if got != (edges, lookups):
        raise TestFailure(f"EDGES and CACHE_LOOKUP {got}, model {(edges, lookups)}")
    env.check_bursts()
    env.check_desc_reads()


@cocotb.skipif(NOT_16_SLOTS, reason="run on the 16-slot build")
@cocotb.test()
async def test_abort_hub_100k_segments(dut):
    env = await bring_up(dut, rings=(0, 1), budget=200_000)
    await env.write(REG_SPLIT, 64)
    victim = env.post(0, hub_job(env))
    env.post(1, ring_job(env, 30))
    await env.doorbell(0)
    await env.doorbell(1)
    await ClockCycles(dut.clk, 2500)
    await env.write(REG_ABORT, 1)
    abort_cycle = env.cycles.now
    env.post(1, ring_job(env, 30))
    await env.doorbell(1)

    records = await env.wait_records(3)
    for rec in records:
        job = env.match(rec)
        if job is not victim:
            env.check_record(job)
            env.check_rows(job)
    rec = victim.record
    dut._log.info("hub job record: %s", rec)
    if (rec.status, rec.err, rec.node, rec.edge) != (STATUS_ABORTED, ERR_ABORT, 0, 0):
        raise TestFailure(f"hub job aborted mid-hub reported {rec}")
    rows = okay_rows(env, victim)
    if rec.rows_written != rows:
        raise TestFailure(f"rows_written {rec.rows_written}, rows in OKAY bursts {rows}")
    check_prefix(env, victim, rows)
    d = victim.desc
    region = (d.out_base, d.out_base + 5 * d.out_stride)
    late = [e for e in env.out_mem.log if region[0] <= e["addr"] < region[1]
            and env.out_mem.started(e) > abort_cycle + 64]
    if late:
        raise TestFailure(f"{len(late)} bursts of the aborted job started over 64 cycles after the abort")
    await env.drain()
    if await env.read(REG_ABORT) & 1:
        raise TestFailure("ABORT bit 0 still set after the aborted job completed")
    if await env.read(REG_RING + RING_HEAD) != 1:
        raise TestFailure("RING_HEAD of the aborted ring is not one past the hub job")
