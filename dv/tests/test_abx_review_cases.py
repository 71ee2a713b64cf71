import time
from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model.desc import ERR_ABORT, IN_BF16, LINE, OUT_BF16, OUT_FP32, STATUS_ABORTED
from abx_tb import Latency, TestFailure, bring_up, graphs, okay_rows
from abx_tb.control import feature_reads, first_bvalid, poll, read_from, record_answer
from abx_tb.env import (COUNTERS, REG_ABORT, REG_COUNTER, REG_CTRL, REG_RING, REG_SPLIT,
                        REG_STATUS, RING_HEAD, RING_STRIDE)
from abx_tb.jobs import degrees, make_job
from abx_tb.output import check_partial_prefix

CACHED = int(cocotb.top.CACHE_KB.value) > 0
ON_16_SLOTS = int(cocotb.top.DEST_SLOTS.value) == 16
TARGETS = 8
FILL_LATENCY = 600
ABORT_WINDOW = 64
REG_EDGES = REG_COUNTER + 8 * COUNTERS.index("EDGES")
REG_LOOKUP = REG_COUNTER + 8 * COUNTERS.index("CACHE_LOOKUP")


def timed(dut, started, what):
    dut._log.info("%s took %.1f s wall clock", what, time.monotonic() - started)


async def clear_counters(env):
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)


async def heads(env, rings):
    return [await env.read(REG_RING + RING_STRIDE * ring + RING_HEAD) for ring in rings]


# lines named again while their fill is in flight

def in_flight_counts(result):
    """Cache counts of a cold job whose every lookup comes before any fill returns: per line,
    the first request allocates, the next seven join the fetch and the rest read the line
    themselves."""
    requests = Counter(result.feature_lines)
    return {
        "CACHE_LOOKUP": sum(requests.values()),
        "CACHE_HIT": 0,
        "CACHE_MISS": len(requests),
        "CACHE_MERGE": sum(min(n - 1, TARGETS - 1) for n in requests.values()),
        "CACHE_BYPASS": sum(max(n - TARGETS, 0) for n in requests.values()),
    }, {line: 1 + max(n - TARGETS, 0) for line, n in requests.items()}


@cocotb.skipif(not CACHED or ON_16_SLOTS, reason="needs the feature cache, run on the default build")
@cocotb.test()
async def test_repeated_line_in_flight(dut):
    """One neighbor repeated within a node, across the last and first edges of two nodes and
    past the eight target slots of its fetch, all while the line is in flight."""
    env = await bring_up(dut, budget=40_000)
    for port in env.feat_mem:
        port.latency = Latency(fixed=FILL_LATENCY)
    cases = [
        # row length, degrees, indices
        (16, [8, 11, 3, 4, 2, 5], [3] * 8 + [5] * 11 + [10, 7, 7] + [7, 7, 7, 12] + [14, 15]
         + [3, 3, 20, 3, 21]),
        (40, [6, 6, 1], [2, 2, 2, 3, 3, 2] + [3, 4, 2, 2, 9, 9] + [2]),
    ]
    for row_len, degree, indices in cases:
        await clear_counters(env)
        spec = make_job(env, degrees(degree), row_len, indices=np.array(indices), rows=24, bypass=0)
        job = env.post(0, spec)
        want, reads = in_flight_counts(job.result)
        banks = Counter(line >> 6 & 7 for line in reads)
        if max(banks.values()) > 4:
            raise TestFailure(f"case: {max(banks.values())} lines in one cache bank")
        mark = env.cycles.now
        await env.doorbell(0)
        await poll(env, REG_EDGES, lambda v: v >= job.result.edges, 5_000, "every edge handed on")
        edges_done = env.cycles.now
        await env.wait_records(1)
        env.check_record(env.match(env.records[-1]))
        env.check_rows(job)
        await env.drain()

        history = [h for h in env.feat_mem[0].history + env.feat_mem[1].history if h[0] > mark]
        first_return = min(c for c, _, _ in history) + FILL_LATENCY
        if edges_done + 100 > first_return:
            raise TestFailure(f"stimulus: edges handed on by cycle {edges_done}, first fill back "
                              f"at {first_return}, so lookups may have met an installed line")
        got = {name: await env.counter(name) for name in want}
        beats = await env.counter("FEAT_BEATS0") + await env.counter("FEAT_BEATS1")
        got_reads = Counter(a for _, a, _ in history)
        dut._log.info("%d-element rows: counters %s, model with the fetch rules %s, %d beats",
                      row_len, got, want, beats)
        problems = [f"{name} {got[name]}, expected {want[name]}" for name in want
                    if got[name] != want[name]]
        if beats != want["CACHE_MISS"] + want["CACHE_BYPASS"]:
            problems.append(f"{beats} feature beats, expected "
                            f"{want['CACHE_MISS'] + want['CACHE_BYPASS']}")
        if got_reads != Counter(reads):
            problems.append(f"reads per line {dict(got_reads)}, expected {reads}")
        if problems:
            raise TestFailure(f"{row_len}-element rows: " + "; ".join(problems))
    env.check_bursts()


# register invalidate with cache jobs queued on three rings

def cached_job(env, nodes, rows, avg=5):
    indptr, indices = graphs.uniform(nodes, avg, rows, env.rng)
    return make_job(env, indptr, 16, indices=indices, rows=rows, bypass=0)


@cocotb.skipif(not CACHED or ON_16_SLOTS, reason="needs the feature cache, run on the default build")
@cocotb.test()
async def test_invalidate_with_cache_jobs_queued(dut):
    """CTRL.invalidate written while cache jobs are in flight and more wait on three rings; the
    invalidate completes, nothing is dispatched meanwhile and later jobs read memory again."""
    rings = (0, 1, 2)
    env = await bring_up(dut, rings=rings, budget=80_000)
    rows = 64
    warm = env.post(0, cached_job(env, 60, rows, avg=8))
    table = warm.desc.feat_base
    await env.doorbell(0)
    env.check_record(env.match((await env.wait_records(1))[0]))

    queued = []
    for ring in rings:
        for _ in range(4):
            spec = read_from(env, cached_job(env, 50, rows), table, rows)
            queued.append(env.post(ring, spec))
    for ring in rings:
        await env.doorbell(ring)
    await poll(env, REG_STATUS, lambda v: v >> 4 & 15 >= 2, 5_000, "two jobs in flight")

    response = cocotb.start_soon(first_bvalid(env))
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 2)
    written = await response
    held = await heads(env, rings)
    in_flight = (await env.read(REG_STATUS)) >> 4 & 15
    # heads are read ahead of CTRL, so a move seen while the bit still reads 1 happened while
    # the invalidate was pending
    pending = 0
    while True:
        now = await heads(env, rings)
        if not (await env.read(REG_CTRL)) >> 1 & 1:
            break
        pending += 1
        if now != held:
            raise TestFailure(f"RING_HEAD moved from {held} to {now} with CTRL.invalidate "
                              f"reading 1 (written at cycle {written})")
        if env.cycles.now > written + 20_000:
            raise TestFailure(f"invalidate written at cycle {written} not complete after 20,000 "
                              "cycles")
        await ClockCycles(dut.clk, 16)
    done = env.cycles.now
    before = sum(held) - 1
    dut._log.info("invalidate written at cycle %d with %d jobs in flight and %d dispatched before "
                  "it, complete by cycle %d after %d polls", written, in_flight, before, done,
                  pending)
    if not pending or before < 1 or before >= len(queued):
        raise TestFailure(f"stimulus: {pending} polls pending, {before} of {len(queued)} queued "
                          "jobs dispatched before the invalidate")

    records = await env.wait_records(len(queued))
    for record in records:
        job = env.match(record)
        env.check_record(job)
        env.check_rows(job)
    await env.drain()

    # records come in dispatch order, so the later ones are the jobs dispatched after the clear
    last_before = record_answer(env, before)
    later = [env.jobs[(r.ring, r.ring_index)] for r in records[before:]]
    lines = set()
    for job in later:
        lines.update(job.result.feature_lines)
    warmed = lines & set(warm.result.feature_lines)
    fresh = {a for c, a in feature_reads(env, lines) if c > last_before}
    dut._log.info("%d jobs after the clear name %d lines, %d of them warmed before, %d read "
                  "after the last earlier record (cycle %d)", len(later), len(lines), len(warmed),
                  len(fresh), last_before)
    if not warmed:
        raise TestFailure("stimulus: no line of the later jobs was in the cache before the clear")
    if lines - fresh:
        raise TestFailure(f"{len(lines - fresh)} of {len(lines)} lines of the jobs dispatched "
                          "after the invalidate were not read from memory after it")
    env.check_bursts()


# abort of a hub with more segments than slots, at the default slot count

@cocotb.skipif(not CACHED or ON_16_SLOTS, reason="run on the default build")
@cocotb.test()
async def test_abort_hub_past_slot_count(dut):
    """A hub of 94 segments at a threshold of 64 is aborted once more than 16 segments have been
    handed on; the record, the rows and a job posted on another ring after the abort."""
    env = await bring_up(dut, rings=(0, 1), budget=60_000)
    slots = int(dut.DEST_SLOTS.value)
    await env.write(REG_SPLIT, 64)
    hub = 6_000
    indptr = degrees([3, hub, 0, 4, 2])
    rows = 64
    spec = make_job(env, indptr, 8, indices=env.rng.integers(0, rows, int(indptr[-1])),
                    rows=rows, bypass=0)
    victim = env.post(0, spec)
    env.post(1, cached_job(env, 30, 64))
    await env.doorbell(0)
    await env.doorbell(1)

    reached = 3 + 64 * 17
    await poll(env, REG_EDGES, lambda v: v >= reached, 20_000, f"{reached} edges handed on")
    response = cocotb.start_soon(first_bvalid(env))
    await env.write(REG_ABORT, 1)
    abort_cycle = await response
    edges = await env.counter("EDGES")
    dut._log.info("abort written at cycle %d, %d edges handed on (hub of %d in %d segments, %d "
                  "slots)", abort_cycle, edges, hub, -(-hub // 64), slots)
    if edges >= 3 + hub:
        raise TestFailure(f"stimulus: {edges} edges handed on, the hub had ended before the abort")
    after = env.post(1, cached_job(env, 30, 64))
    await env.doorbell(1)

    for record in await env.wait_records(3):
        job = env.match(record)
        if job is not victim:
            env.check_record(job)
            env.check_rows(job)
    rec = victim.record
    if (rec.status, rec.err, rec.node, rec.edge) != (STATUS_ABORTED, ERR_ABORT, 0, 0):
        raise TestFailure(f"hub job aborted inside the hub reported {rec}")
    rows_ok = okay_rows(env, victim)
    if rec.rows_written != rows_ok:
        raise TestFailure(f"rows_written {rec.rows_written}, rows in OKAY bursts {rows_ok}")
    check_partial_prefix(env, victim, rows_ok)
    d = victim.desc
    low = d.out_base // LINE * LINE
    high = d.out_base + (d.node_first + d.node_count) * d.out_stride
    late = [e for e in env.out_mem.log if low <= e["addr"] < high
            and env.out_mem.started(e) > abort_cycle + 1 + ABORT_WINDOW]
    if late:
        raise TestFailure(f"{len(late)} bursts of the aborted job started more than "
                          f"{ABORT_WINDOW} cycles after the abort took effect")
    if after.record is None:
        raise TestFailure("the job posted on ring 1 after the abort has no record")
    await env.drain()
    if await env.read(REG_ABORT) & 1:
        raise TestFailure("ABORT bit 0 still set after the aborted job completed")
    if await env.read(REG_RING + RING_HEAD) != 1:
        raise TestFailure("RING_HEAD of the aborted ring is not one past the hub job")


# 1,024-element rows of a hub with more segments than slots

@cocotb.skipif(not ON_16_SLOTS, reason="run on the 16-slot build")
@cocotb.test()
async def test_long_row_hub_more_segments_than_slots(dut):
    """A hub of 1,100 edges on 1,024-element rows at a threshold of 64 takes 18 segments at
    16 slots; its row and its neighbors' rows against the model, which does not split."""
    env = await bring_up(dut, budget=120_000)
    await env.write(REG_SPLIT, 64)
    hub = 1_100
    indptr = degrees([2, hub, 0, 3, 1])
    rows = 8
    indices = env.rng.integers(0, rows, int(indptr[-1]))
    # a 16 KB table that stays in the cache, so the tree sets the pace
    spec = make_job(env, indptr, 1024, indices=indices, rows=rows, in_fmt=IN_BF16,
                    out_fmt=OUT_FP32, bypass=0)
    started = time.monotonic()
    jobs = await env.run_jobs([spec])
    timed(dut, started, f"hub of {hub} edges on 1,024-element rows ({env.cycles.now} cycles)")
    got = await env.counter("EDGES")
    if got != jobs[0].result.edges:
        raise TestFailure(f"EDGES {got}, model {jobs[0].result.edges}")


# R-MAT through a cold cache

RMAT_LATENCY = 150
RMAT_WINDOW = 6_000


@cocotb.skipif(not CACHED or ON_16_SLOTS, reason="needs the feature cache, run on the default build")
@cocotb.test()
async def test_rmat_cold_cache(dut):
    """R-MAT jobs on 128-element BF16 rows over a 256 KB table, cached and cold after reset, at a
    fixed latency; feature beats per cycle are reported without a target."""
    env = await bring_up(dut, budget=80_000, latency=Latency(fixed=RMAT_LATENCY), pause=0.0,
                         lite_pause=0.0)
    await clear_counters(env)
    scale = 10
    codes = graphs.random_features(1 << scale, 128, IN_BF16, env.rng)
    table = None
    jobs = []
    for _ in range(2):
        indptr, indices = graphs.rmat(scale, 4_000, env.rng)
        spec = make_job(env, indptr, 128, indices=indices, rows=1 << scale, codes=codes,
                        in_fmt=IN_BF16, out_fmt=OUT_BF16, bypass=0)
        if table is None:
            table = spec
        else:
            spec = spec.copy(feat_base=table.feat_base, feat_rows=table.feat_rows,
                             feat_lines=table.feat_lines)
        jobs.append(env.post(0, spec))
    await env.doorbell(0)

    ports = env.feat_mem
    while sum(p.r_bursts for p in ports) < 1_000:
        await env.wait_cycles(50)
        if env.cycles.now > 20_000:
            raise TestFailure("feature reads did not start")
    first = sum(p.r_bursts for p in ports)
    lookups = await env.read(REG_LOOKUP)
    await ClockCycles(dut.clk, RMAT_WINDOW)
    beats = sum(p.r_bursts for p in ports) - first
    lookups = ((await env.read(REG_LOOKUP)) - lookups) % (1 << 32)
    dut._log.info("rmat_cold_cache: %.4f feature beats and %.4f line requests per cycle over %d "
                  "cycles (reported only)", beats / RMAT_WINDOW, lookups / RMAT_WINDOW, RMAT_WINDOW)
    print(f"MEASURE rmat_cold_cache beats_per_cycle={beats / RMAT_WINDOW:.4f} "
          f"lines_per_cycle={lookups / RMAT_WINDOW:.4f} window={RMAT_WINDOW}")

    for record in await env.wait_records(len(jobs)):
        env.check_record(env.match(record))
    for job in jobs:
        env.check_rows(job)
    await env.drain(max_cycles=40_000)
    env.check_bursts()
    env.check_desc_reads()
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    total = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    dut._log.info("rmat_cold_cache: %d line requests, %d beats, cache %s", lines, total,
                  {k: v for k, v in got.items() if k.startswith("CACHE")})
    if got["CACHE_LOOKUP"] != lines or total != got["CACHE_MISS"] + got["CACHE_BYPASS"]:
        raise TestFailure(f"{got['CACHE_LOOKUP']} lookups for {lines} line requests, {total} beats "
                          f"for {got['CACHE_MISS']} misses and {got['CACHE_BYPASS']} reads around "
                          "the cache")
    if not got["CACHE_BYPASS"]:
        raise TestFailure("stimulus: no miss read around the cache, so the MSHRs never ran out")
