import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import bursts_of, resolve_write_faults
from abx_model.desc import (ERR_ABORT, ERR_OUT_WRITE, IN_BF16, IN_FP32, IN_INT8, LINE, OP_MAX,
                            OP_MEAN, OP_MIN, OP_SUM, OP_WSUM, OUT_BF16, OUT_ELEM, OUT_FP32,
                            OUT_INT32, STATUS_ABORTED, STATUS_ERROR)
from abx_tb import TestFailure, bring_up, graphs, okay_rows
from abx_tb.control import ReadArrivals
from abx_tb.env import FILL, REG_ABORT, REG_RING, RING_CTRL, RING_STRIDE
from abx_tb.inflight import DispatchWatch
from abx_tb.jobs import degrees, make_job
from abx_tb.memory import Latency
from abx_tb.output import (WriteHolds, check_partial_prefix, check_row_lines, job_entries,
                           place_output, strobe_faults)
from abx_tb.review import hold_lines

ABORT_NODES = 1_500
ABORT_AFTER_BURSTS = 6


def small_degrees(env, nodes, high=4):
    d = env.rng.integers(0, high + 1, nodes)
    d[env.rng.random(nodes) < 0.3] = 1
    return d


def unaligned_job(env, row_len, in_fmt, out_fmt, op, stride, offset, nodes, first=0, high=4,
                  rows=64, **fields):
    if in_fmt == IN_INT8 and op == OP_WSUM:
        fields.setdefault("wfrac", 5)
    spec = make_job(env, degrees(small_degrees(env, nodes, high)), row_len, rows=rows, op=op,
                    in_fmt=in_fmt, out_fmt=out_fmt, special=0.05, node_first=first, **fields)
    size = row_len * OUT_ELEM[out_fmt]
    if stride % OUT_ELEM[out_fmt] or stride < size or offset % OUT_ELEM[out_fmt]:
        raise TestFailure(f"case: stride {stride} or offset {offset} illegal for the format")
    return place_output(env, spec, offset, stride)


def straddles(spec):
    """Rows of a job that do not start on a line and rows that end inside a line."""
    size = spec.row_len * OUT_ELEM[spec.out_fmt]
    starts = [spec.out_base + n * spec.out_stride
              for n in range(spec.node_first, spec.node_first + spec.node_count)]
    return sum(1 for a in starts if a % LINE), sum(1 for a in starts if (a + size) % LINE)


# output rows that are not line-aligned

UNALIGNED = [
    # row_len, in_fmt, out_fmt, op, out_stride, offset into the first line, nodes, node_first
    (64, IN_BF16, OUT_BF16, OP_SUM, 130, 2, 90, 0),
    (64, IN_BF16, OUT_BF16, OP_MAX, 130, 62, 70, 3),
    (64, IN_FP32, OUT_BF16, OP_MEAN, 130, 34, 60, 0),
    (64, IN_FP32, OUT_FP32, OP_SUM, 260, 4, 50, 1),
    (32, IN_FP32, OUT_FP32, OP_WSUM, 132, 36, 60, 0),
    (24, IN_BF16, OUT_BF16, OP_MIN, 50, 14, 90, 0),
    (12, IN_FP32, OUT_FP32, OP_WSUM, 52, 60, 90, 2),
    (20, IN_BF16, OUT_FP32, OP_SUM, 84, 36, 70, 0),
    (40, IN_FP32, OUT_FP32, OP_MAX, 164, 12, 60, 0),
    (100, IN_BF16, OUT_BF16, OP_WSUM, 202, 22, 50, 0),
    (16, IN_FP32, OUT_FP32, OP_SUM, 200, 44, 60, 0),
    (8, IN_BF16, OUT_BF16, OP_MAX, 18, 6, 90, 0),
    (48, IN_INT8, OUT_INT32, OP_SUM, 196, 4, 50, 0),
    (33, IN_FP32, OUT_FP32, OP_MEAN, 136, 8, 50, 0),
    (1024, IN_BF16, OUT_BF16, OP_SUM, 2050, 2, 8, 0),
    (1024, IN_FP32, OUT_FP32, OP_MIN, 4100, 60, 5, 0),
]


@cocotb.test()
async def test_unaligned_rows(dut):
    """FP32 and BF16 output rows at strides below and above a line that are not multiples of
    it, from bases inside a line; lines, strobes and bursts against the model."""
    # each budget is two to three times the run, so a hang fails within the run time-out
    env = await bring_up(dut, rings=(0, 1), budget=12_000)
    jobs = []
    straddling = 0
    for number, case in enumerate(UNALIGNED):
        row_len, in_fmt, out_fmt, op, stride, offset, nodes, first = case
        high = 2 if row_len > 256 else 4
        spec = unaligned_job(env, row_len, in_fmt, out_fmt, op, stride, offset, nodes, first,
                             high=high, rows=16 if row_len > 256 else 64)
        straddling += sum(straddles(spec))
        jobs.append(env.post(number % 2, spec))
    for ring in (0, 1):
        await env.doorbell(ring)
    for record in await env.wait_records(len(jobs)):
        env.check_record(env.match(record))
    for job in jobs:
        env.check_rows(job)
    await env.drain(max_cycles=40_000)
    for job in jobs:
        check_row_lines(env, job)
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()

    # bursts cut inside a row, at a page or after 16 beats
    cut = 0
    for job in jobs:
        size = job.desc.row_len * job.desc.out_elem
        starts = {b.addr for b in bursts_of(job.result)}
        for node in job.result.row_order:
            first_line = job.result.row_address(node) // LINE * LINE
            inner = range(first_line + LINE, job.result.row_address(node) + size, LINE)
            cut += any(a in starts for a in inner)
    dut._log.info("%d jobs, %d row starts and ends inside a line, %d rows with a burst "
                  "starting inside them", len(jobs), straddling, cut)
    if not cut:
        raise TestFailure("stimulus: no burst boundary fell inside a row")

    # the strobe check must catch a strobe below the first row, which starts 2 bytes in
    entry = min(job_entries(env, jobs[0]), key=lambda e: e["addr"])
    addr, data, strobe = entry["lines"][0]
    entry["lines"][0] = (addr, data, strobe | 1)
    caught = strobe_faults(env, jobs[0])
    entry["lines"][0] = (addr, data, strobe)
    if not caught or strobe_faults(env, jobs[0]):
        raise TestFailure("the strobe check misses a strobe outside the rows")


def fault_line_between(spec, node):
    """The first line from row node on that holds the end of one row and the start of the
    next."""
    size = spec.row_len * OUT_ELEM[spec.out_fmt]
    for n in range(node, spec.node_first + spec.node_count - 1):
        end = spec.out_base + n * spec.out_stride + size - 1
        start = spec.out_base + (n + 1) * spec.out_stride
        if end // LINE == start // LINE:
            return end // LINE * LINE
    raise TestFailure(f"case: no two rows from row {node} on share a line")


def fault_line_inside(spec, node):
    """A line holding bytes of row node alone."""
    size = spec.row_len * OUT_ELEM[spec.out_fmt]
    start = spec.out_base + node * spec.out_stride
    line = start // LINE * LINE + LINE
    if line + LINE > start + size:
        raise TestFailure(f"case: row {node} holds no line of its own")
    return line


@cocotb.test()
async def test_unaligned_write_error(dut):
    """SLVERR on a line shared by two unaligned rows and on a line inside one long row; the
    record names the first node of the failing burst and no later burst of the job starts."""
    env = await bring_up(dut, rings=(0, 1, 2, 3), budget=15_000)
    cases = [
        # row_len, in_fmt, out_fmt, stride, offset, fault kind, node
        (64, IN_BF16, OUT_BF16, 130, 2, "between", 120, 0),
        (64, IN_FP32, OUT_FP32, 260, 36, "inside", 100, 1),
        (24, IN_BF16, OUT_BF16, 50, 62, "between", 200, 2),
    ]
    failing = []
    for row_len, in_fmt, out_fmt, stride, offset, kind, node, ring in cases:
        spec = unaligned_job(env, row_len, in_fmt, out_fmt, OP_SUM, stride, offset, 500, high=3)
        line = (fault_line_between if kind == "between" else fault_line_inside)(spec, node)
        env.memory.write_fault_lines.add(line)
        failing.append((env.post(ring, spec), kind, line))
    other = env.post(3, unaligned_job(env, 40, IN_BF16, OUT_BF16, OP_MEAN, 84, 10, 80))
    for ring in (0, 1, 2, 3):
        await env.doorbell(ring)
    for record in await env.wait_records(4):
        env.match(record)
    env.check_record(other)
    env.check_rows(other)
    check_row_lines(env, other)

    for job, kind, line in failing:
        d, rec = job.desc, job.record
        want_node = resolve_write_faults(job.result, {line})
        rows = okay_rows(env, job)
        model = job.result.record
        got = (rec.job_id, rec.ring, rec.ring_index, rec.status, rec.err, rec.node, rec.edge,
               rec.rows_written)
        want = (model.job_id, model.ring, model.ring_index, STATUS_ERROR, ERR_OUT_WRITE, want_node,
                0, rows)
        if got != want:
            raise TestFailure(f"job {d.job_id}, SLVERR {kind} rows at {line:#x}: record {got}, "
                              f"expected {want}")
        entries = job_entries(env, job)
        answers = [e["answered"] for e in entries if e["resp"] and "answered" in e]
        if not answers:
            raise TestFailure(f"job {d.job_id}: no error response to a row burst was seen")
        late = [e for e in entries if env.out_mem.started(e) > min(answers)]
        if late:
            raise TestFailure(f"job {d.job_id}: {len(late)} bursts started after the error "
                              f"response at cycle {min(answers)}")
        problem = strobe_faults(env, job)
        if problem:
            raise TestFailure(problem)

        # rows in OKAY bursts hold the model's bytes, rows with no OKAY line hold the fill
        okay = {a for e in entries if e["resp"] == 0 for a, _, _ in e["lines"]}
        for node in job.result.row_order:
            addr = job.result.row_address(node)
            want_row = job.result.rows[node]
            lines = set(range(addr // LINE * LINE, addr + len(want_row), LINE))
            got_row = env.memory.read(addr, len(want_row))
            if lines <= okay and got_row != want_row:
                raise TestFailure(f"job {d.job_id}: row {node} in OKAY bursts differs from "
                                  "the model")
            if not lines & okay and got_row != bytes([FILL]) * len(got_row):
                raise TestFailure(f"job {d.job_id}: row {node} outside OKAY bursts was written")
        planned = len(bursts_of(job.result))
        dut._log.info("job %d: SLVERR %s rows at %#x, record %s, %d of %d bursts issued",
                      d.job_id, kind, line, rec, len(entries), planned)
        if len(entries) >= planned:
            raise TestFailure(f"stimulus: every burst of job {d.job_id} started before the "
                              f"error response")
    await env.drain()


@cocotb.test()
async def test_unaligned_abort(dut):
    """Abort jobs of unaligned BF16 and FP32 rows in mid-run: ABORTED with rows_written equal
    to the rows in OKAY bursts, a prefix in memory whose last row may be partly written, and
    no burst later than 64 cycles after the abort."""
    env = await bring_up(dut, rings=(0, 1, 2), budget=8_000)
    cases = [(0, 64, IN_BF16, OUT_BF16, OP_SUM, 130, 2),
             (2, 24, IN_FP32, OUT_FP32, OP_MAX, 100, 52)]
    other = env.post(1, unaligned_job(env, 20, IN_BF16, OUT_FP32, OP_SUM, 84, 36, 300))
    await env.doorbell(1)
    for ring, row_len, in_fmt, out_fmt, op, stride, offset in cases:
        victim = env.post(ring, unaligned_job(env, row_len, in_fmt, out_fmt, op, stride, offset,
                                              ABORT_NODES, high=2))
        await env.doorbell(ring)
        # abort once the job's rows are being written
        while len(job_entries(env, victim)) < ABORT_AFTER_BURSTS:
            await env.wait_cycles(10)
            if env.cycles.now > env.cycle_budget:
                raise TestFailure("watchdog: the job to abort wrote no rows")
        await env.write(REG_ABORT, 1 << ring)
        abort_cycle = env.cycles.now
        while victim.record is None:
            for record in await env.wait_records(1):
                env.match(record)
        rec, d = victim.record, victim.desc
        if rec.status != STATUS_ABORTED:
            raise TestFailure(f"stimulus or abort: job of {d.node_count} nodes ended {rec}")
        model = victim.result.record
        if ((rec.job_id, rec.ring, rec.ring_index, rec.err, rec.node, rec.edge)
                != (model.job_id, model.ring, model.ring_index, ERR_ABORT, 0, 0)):
            raise TestFailure(f"aborted record {rec}")
        rows = okay_rows(env, victim)
        if rec.rows_written != rows:
            raise TestFailure(f"rows_written {rec.rows_written}, rows in OKAY bursts {rows}")
        if not 0 < rows < d.node_count:
            raise TestFailure(f"stimulus: abort after {rows} of {d.node_count} rows")
        check_partial_prefix(env, victim, rows)
        problem = strobe_faults(env, victim)
        if problem:
            raise TestFailure(problem)
        late = [e for e in job_entries(env, victim) if env.out_mem.started(e) > abort_cycle + 64]
        if late:
            raise TestFailure(f"{len(late)} bursts of the aborted job started more than 64 cycles "
                              f"after the abort")
        partial = rows < len(victim.result.row_order) and env.memory.read(
            victim.result.row_address(victim.result.row_order[rows]), 1) != bytes([FILL])
        dut._log.info("ring %d: abort at cycle %d after %d of %d rows, next row %s: %s", ring,
                      abort_cycle, rows, d.node_count, "partly written" if partial else "untouched",
                      rec)
        if await env.read(REG_RING + RING_STRIDE * ring + RING_CTRL) & 1:
            raise TestFailure(f"ring {ring} still enabled after the abort")
    while other.record is None:
        for record in await env.wait_records(1):
            env.match(record)
    env.check_record(other)
    env.check_rows(other)
    check_row_lines(env, other)
    await env.drain()


# a burst of degree-1 max and min nodes with the write port held back

BURST_CASES = [
    # row_len, in_fmt, out_fmt, op, output stride in rows (0 packed)
    (8, IN_FP32, OUT_FP32, OP_MAX, 0),
    (8, IN_BF16, OUT_BF16, OP_MIN, 0),
    (16, IN_BF16, OUT_BF16, OP_MAX, 0),
    (16, IN_FP32, OUT_FP32, OP_MIN, 0),
    (8, IN_FP32, OUT_BF16, OP_MAX, 2),
]
BURST_NODES = 300
TABLE_ROWS = 512


@cocotb.test()
async def test_node_result_burst(dut):
    """Degree-1 max and min nodes on 8- and 16-element rows that hit in the cache, with
    AWREADY and WREADY held low for long stretches, so that results back up through
    normalization into the reduction's node-result queue; every row once and bit-exact."""
    env = await bring_up(dut, rings=(0, 1), budget=40_000, latency=Latency(fixed=40))
    tables = {}
    for row_len, in_fmt, _, _, _ in BURST_CASES:
        if (row_len, in_fmt) not in tables:
            codes = graphs.random_features(TABLE_ROWS, row_len, in_fmt, env.rng, special=0.05)
            tables[(row_len, in_fmt)] = (codes, make_job(env, degrees([1]), row_len, indices=[0],
                                                         rows=TABLE_ROWS, codes=codes,
                                                         in_fmt=in_fmt, bypass=0))

    def on_table(spec, table):
        return spec.copy(feat_base=table.feat_base, feat_rows=table.feat_rows,
                         feat_lines=table.feat_lines)

    # warm the tables into the cache first, so the burst runs at the hit rate
    warm = []
    for codes, table in tables.values():
        spec = make_job(env, degrees(np.full(TABLE_ROWS // 8, 8, np.int64)), table.row_len,
                        indices=np.arange(TABLE_ROWS), rows=TABLE_ROWS, codes=codes[:8],
                        in_fmt=table.in_fmt, bypass=0)
        warm.append(env.post(0, on_table(spec, table)))
    await env.doorbell(0)
    for record in await env.wait_records(len(warm)):
        env.check_record(env.match(record))

    jobs = []
    for number, (row_len, in_fmt, out_fmt, op, gap) in enumerate(BURST_CASES):
        codes, table = tables[(row_len, in_fmt)]
        node_degrees = np.ones(BURST_NODES, np.int64)
        node_degrees[env.rng.random(BURST_NODES) < 0.02] = 0
        indptr = degrees(node_degrees)
        indices = env.rng.integers(0, TABLE_ROWS, int(indptr[-1]))
        fields = {"out_stride": row_len * OUT_ELEM[out_fmt] * (1 + gap)} if gap else {}
        spec = make_job(env, indptr, row_len, indices=indices, rows=TABLE_ROWS, codes=codes[:8],
                        in_fmt=in_fmt, out_fmt=out_fmt, op=op, bypass=0, **fields)
        jobs.append(env.post(number % 2, on_table(spec, table)))

    holds = WriteHolds(env, held=(800, 1_200), released=(40, 160), seed=env.seed + 21)
    probes = []

    async def probe():
        # EDGES early in every held stretch and twice near its end
        while not holds.stopped:
            await ClockCycles(dut.clk, 10)
            if not env.out_mem.aw.pause:
                continue
            stretch = len(holds.stretches)
            first = env.cycles.now
            edges = [await env.counter("EDGES")]
            for wait in (550, 200):
                await ClockCycles(dut.clk, wait)
                edges.append(await env.counter("EDGES"))
            if len(holds.stretches) == stretch:
                probes.append((first, env.cycles.now, edges))
            while len(holds.stretches) == stretch and not holds.stopped:
                await ClockCycles(dut.clk, 10)

    prober = cocotb.start_soon(probe())
    for ring in (0, 1):
        await env.doorbell(ring)
    for record in await env.wait_records(len(jobs)):
        env.check_record(env.match(record))
    await holds.stop()
    await prober
    for job in jobs:
        env.check_rows(job)
    await env.drain(max_cycles=40_000)
    for job in jobs:
        check_row_lines(env, job)
    env.check_bursts()
    env.check_desc_reads()

    # the burst backed up to the edge stream inside a held stretch
    total = sum(j.result.edges for j in env.submitted)
    stalled = [p for p in probes if p[2][1] == p[2][2] < total and p[2][1] > p[2][0]]
    dut._log.info("%d held stretches, %d probed: EDGES grew then stood still while held in %d "
                  "of them (first %s)", len(holds.stretches), len(probes), len(stalled),
                  stalled[0] if stalled else None)
    nodes = sum(j.desc.node_count for j in jobs)
    print(f"MEASURE node_result_burst nodes={nodes} held_stretches={len(holds.stretches)} "
          f"stalled_stretches={len(stalled)} cycles={env.cycles.now}")
    if not stalled:
        raise TestFailure("stimulus: no held stretch stopped the edge stream, so the results "
                          "never backed up into the reduction")


# index streamer records with four jobs in flight and empty jobs behind open streams

# job kinds in posting order (n: open stream, e: node_count 0, z: degree-0 nodes only). Every
# n job's index lines are held for its own random delay, so that a job behind three n jobs is
# often dispatched while all three still wait for their lines.
ROUNDS = ["nnne", "nnnz"] * 6 + ["nnee", "nenz"]
INDEX_DELAY = (100, 900)


@cocotb.test()
async def test_stream_records_busy(dut):
    """Jobs queued back to back over the four rings, three with open index streams whose
    lines are held, then an empty job (node_count 0) or a job of degree-0 nodes only."""
    env = await bring_up(dut, rings=(0, 1, 2, 3), budget=40_000, cpl_log2=7, lite_pause=0.0)

    # descriptors arrive well ahead of dispatch, so the rings are mostly taken in rotation
    env.desc_mem.latency = Latency(low=1, high=8, seed=env.seed + 5)
    held = hold_lines([env.desc_mem], {})[0]
    arrivals = ReadArrivals(env, env.desc_mem)
    jobs, kinds, last_lines = [], [], {}
    number = 0
    for pattern in ROUNDS:
        for kind in pattern:
            ring = number % 4
            number += 1
            if kind == "n":
                node_degrees = env.rng.integers(1, 4, int(env.rng.integers(2, 10)))
                spec = make_job(env, degrees(node_degrees), 16, rows=32)
                edges = int(node_degrees.sum())
                lines = range(spec.col_base // LINE * LINE, spec.col_base + 4 * edges, LINE)
                delay = int(env.rng.integers(*INDEX_DELAY))
                for line in lines:
                    held.delays[line] = delay
                last_lines[len(jobs)] = max(lines)
            elif kind == "e":
                spec = make_job(env, degrees([1]), 16, rows=32).copy(node_count=0)
            else:
                spec = make_job(env, degrees(np.zeros(int(env.rng.integers(1, 30)), np.int64)),
                                16, rows=32)
            jobs.append(env.post(ring, spec))
            kinds.append(kind)
    watch = DispatchWatch(env)
    for ring in (0, 1, 2, 3):
        await env.doorbell(ring)
    records = await env.wait_records(len(jobs))
    await watch.stop()
    for record in records:
        env.check_record(env.match(record))
    for job in jobs:
        env.check_rows(job)
    await env.drain()
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()
    if len(held.held) < len(last_lines):
        raise TestFailure(f"stimulus: only {len(held.held)} index reads were held")

    # empty jobs dispatched while the three jobs before them held open streams
    order = [(r.ring, r.ring_index) for r in records]
    position = {key: i for i, key in enumerate(order)}
    reached = {"e": 0, "z": 0}
    for i, job in enumerate(jobs):
        if kinds[i] == "n":
            continue
        p = position[(job.ring, job.index)]
        if p < 3:
            continue
        before = [jobs.index(next(j for j in jobs if (j.ring, j.index) == order[q]))
                  for q in range(p - 3, p)]
        cycles = watch.in_flight_with(job, p - 3)
        open_streams = [c for c in cycles if all(
            kinds[b] == "n" and arrivals.arrived.get(last_lines[b], c + 1) > c for b in before)]
        dut._log.info("job %d (%s) at dispatch position %d behind %s: %d samples with four in "
                      "flight, %d of them with three open streams", i, kinds[i], p,
                      "".join(kinds[b] for b in before), len(cycles), len(open_streams))
        if open_streams:
            reached[kinds[i]] += 1
    dut._log.info("%d jobs, %d index reads held; empty jobs dispatched with four jobs in "
                  "flight and three open streams: %d of node_count 0, %d of degree-0 nodes",
                  len(jobs), len(held.held), reached["e"], reached["z"])
    if not reached["e"] or not reached["z"]:
        raise TestFailure(f"stimulus: the four-busy-records case was reached {reached}")
