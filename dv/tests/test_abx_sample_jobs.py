import itertools
from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import Record, check, resolve_write_faults
from abx_model.desc import (BAD_EXT_RESERVED, BAD_EXT_RING, BAD_FANOUT, BAD_FEAT_FIT, BAD_IN_FMT,
                            BAD_OP, BAD_OUT_FMT, BAD_SAMPLE_OP, BAD_WFRAC, ERR_ABORT,
                            ERR_DESC_CHECK, ERR_INDEX_RANGE, ERR_INDEX_READ, ERR_OUT_WRITE,
                            IN_BF16, IN_FP32, IN_INT8, LINE, OP_MAX, OP_MEAN, OP_MIN, OP_SAMPLE,
                            OP_SUM, OP_WSUM, OUT_BF16, OUT_FP32, OUT_INT32, STATUS_ABORTED,
                            STATUS_ERROR, STATUS_INVALID, STATUS_OK)
from abx_tb import Latency, TestFailure, bring_up
from abx_tb.env import COUNTERS, FILL, REG_ABORT, REG_IRQ_STATUS, REG_RING, RING_CTRL
from abx_tb.graphs import random_features
from abx_tb.jobs import degrees, make_job
from abx_tb.output import place_output, strobe_faults
from abx_tb.sampling import SAMPLE_PAD, SampleReference, listed_graph, reference_floyd
from test_abx_random_mix import error_register_problems, feature_problems, independent_check
from test_abx_sampling import (Ext, Problems, build_of, check_record, clear_counters, drain, line,
                               independent_rows, log, model_problems, new_seed, out_of_order_pair,
                               pick_counters, post_sampled, ring_head, sampled, set_column,
                               small_plain, small_sampled, stimulus, wait_records)

HUB = 100_000

_job_ids = itertools.count(0x5A00)


class Findings(Problems):
    """Problems of the design, and apart from them disagreements between the model and the
    reference, all logged and reported design first."""

    def __init__(self, dut):
        super().__init__()
        self.dut = dut
        self.model = []

    def done(self, name):
        for problem in self + self.model:
            log(self.dut, f"{name}: {problem}")
        self += [f"model: {p}" for p in self.model]
        super().done(name)


# SAMPLE descriptors

def graph_table(env, values, rows=4096, in_fmt=IN_FP32, **fields):
    """A graph of the given degrees over a feature table of 64-element rows, wide enough for
    a SAMPLE job of any fanout in any input format."""
    indptr = degrees(values)
    indices = env.rng.integers(0, rows, int(indptr[-1]))
    codes = random_features(rows, 64, in_fmt, env.rng)
    base = make_job(env, indptr, 64, indices=indices, rows=rows, codes=codes, in_fmt=in_fmt,
                    **fields)

    # the column indices move to lines of their own, away from the row pointers, because
    # a row-pointer line that also holds picks cannot be told apart from a pick-line read
    nbytes = 4 * max(len(indices), 1)
    start = env.alloc.take(nbytes + 2 * LINE, LINE) + 4 * int(env.rng.integers(0, 16))
    env.memory.write(start, env.memory.read(base.col_base, nbytes))
    env.streams.append((start // LINE * LINE, (start + nbytes + LINE - 1) // LINE * LINE))
    return base.copy(col_base=start)


def sample_spec(env, base, fanout, replace=0, seed=None, offset=0, stride=None, **fields):
    """A SAMPLE job over the graph and table of base, with its own output area whose row 0
    lies offset bytes into a line."""
    spec = base.copy(op=OP_SAMPLE, out_fmt=OUT_INT32, row_len=fanout, wfrac=0, ext=1, sample=1,
                     fanout=fanout, replace=replace, job_id=next(_job_ids),
                     seed=new_seed(env.rng) if seed is None else seed)
    spec = spec.copy(**fields)
    return place_output(env, spec, offset, stride or 4 * spec.row_len)


def post_sample(env, ring, spec):
    job = env.post(ring, spec)
    job.reference = SampleReference(env.memory, spec)
    return job


def is_sample(job):
    return hasattr(job, "reference")


def reference_record(job, **changes):
    ref, d = job.reference, job.desc
    record = Record(d.job_id, job.ring, ref.status, ref.code, job.index, ref.node, ref.edge,
                    ref.rows_written)
    for name, value in changes.items():
        setattr(record, name, value)
    return record


# checks of one SAMPLE job

def row_problems(env, job, rows, partial=False):
    """The first rows rows of the job, in node order, hold the reference's words, and every
    other row and every gap between rows holds the fill. With partial the row after them
    may hold either, byte by byte."""
    d, ref = job.desc, job.reference
    size = 4 * d.fanout
    fill = bytes([FILL]) * size
    for i, node in enumerate(range(d.node_first, d.node_first + d.node_count)):
        got = env.memory.read(d.out_base + node * d.out_stride, d.out_stride)
        row, gap = got[:size], got[size:]
        if gap != bytes([FILL]) * len(gap):
            return [f"job {d.job_id}: bytes after row {node} were written"]
        if i < rows:
            if row != ref.rows[node]:
                words = np.frombuffer(row, "<u4")[:6]
                want = np.frombuffer(ref.rows[node], "<u4")[:6]
                return [f"job {d.job_id}: row {node} holds {[hex(w) for w in words]}, reference "
                        f"{[hex(w) for w in want]}"]
        elif i == rows and partial and node in ref.rows:
            if any(g not in (w, FILL) for g, w in zip(row, ref.rows[node])):
                return [f"job {d.job_id}: partly written row {node} holds other bytes"]
        elif row != fill:
            return [f"job {d.job_id}: row {node} past the written rows was touched"]
    return []


def model_sample_problems(job):
    """The model's prediction of a SAMPLE job against the reference."""
    res, ref = job.result, job.reference
    name = f"job {job.desc.job_id}"
    problems = []
    want = reference_record(job)
    if res.record != want:
        problems.append(f"{name}: model record {res.record}, reference {want}")
        return problems
    if res.row_order != ref.row_order:
        problems.append(f"{name}: model writes {len(res.row_order)} rows, reference "
                        f"{len(ref.row_order)}")
    elif any(res.rows[n] != ref.rows[n] for n in ref.row_order):
        node = next(n for n in ref.row_order if res.rows[n] != ref.rows[n])
        problems.append(f"{name}: model row {node} differs from the reference")
    counts = (res.pick_count, res.pick_replacements, res.pick_lookups)
    if counts != (ref.picks, ref.replacements, ref.lookups):
        problems.append(f"{name}: model picks, replacements, lookups {counts}, reference "
                        f"{(ref.picks, ref.replacements, ref.lookups)}")
    if set(res.pick_lines) != ref.pick_lines:
        problems.append(f"{name}: model pick lines differ from the reference")
    if res.feature_lines or res.weight_lines or res.index_lines:
        problems.append(f"{name}: model reads feature, weight or index-stream lines")
    if res.record.status == STATUS_OK and res.edges != ref.picks:
        problems.append(f"{name}: model counts {res.edges} edges for {ref.picks} picks")
    return problems


def check_sample_job(env, job, problems):
    """A SAMPLE job that the reference says completes or fails on a read: its record and
    rows against the reference and the model, and its strobes."""
    want = reference_record(job)
    if job.record != want:
        problems.append(f"job {job.desc.job_id} ring {job.ring}: record {job.record}, reference "
                        f"{want}")
    problems.run(check_record, job)
    problems.run(env.check_rows, job)
    problems += row_problems(env, job, job.reference.rows_written)
    if job.reference.rows_written:
        fault = strobe_faults(env, job)
        if fault:
            problems.append(fault)


def invalid_record(job, mask):
    return Record(job.desc.job_id, job.ring, STATUS_INVALID, ERR_DESC_CHECK, job.index, 0, 0, 0,
                  mask)


async def collect(env, count, problems):
    """Wait for count records and check each job that is not a SAMPLE job against the model
    and, when it completed, NumPy and SciPy."""
    records = await wait_records(env, count)
    for rec in records:
        try:
            job = env.match(rec)
        except TestFailure as failure:
            problems.append(str(failure))
            continue
        if is_sample(job) or getattr(job, "expected", None) is not None:
            continue
        problems.run(check_record, job)
        problems.run(env.check_rows, job)
        if rec.status == STATUS_OK and job.desc.node_count:
            found = independent_rows_of(env, job)
            problems += [f"job {job.desc.job_id} against NumPy/SciPy: {p}" for p in found]
    return records


def independent_rows_of(env, job):
    return independent_rows(env, job)[0]


# batch checks

def pick_lines_of(job):
    if is_sample(job):
        return job.reference.pick_lines
    if sampled(job):
        return job.independent.pick_lines
    return set()


def desc_read_problems(env, jobs, before, loose=(), reread=()):
    """Descriptor-port reads of a batch. Ring slots, extension slots consumed silently and
    the row-pointer and index lines of unsampled jobs are read exactly once; each pick line
    at least once for every completed job that needs it; nothing else. Jobs in loose
    failed or were aborted, so their row-pointer and pick lines may be read or not, and the
    slots in reread may be read once more after an abort."""
    want, needed, allowed, optional = Counter(), Counter(), set(), set()
    for job in jobs:
        want.update(env.slot_reads_of(job))
        lines = pick_lines_of(job)
        allowed |= lines
        if job in loose:
            optional |= set(job.result.desc_lines)
            if is_sample(job):
                optional |= job.reference.rowptr_lines
            continue
        if is_sample(job):
            want.update(job.reference.rowptr_lines)
        else:
            want.update(job.result.desc_lines)
        needed.update(lines)
    want.update(s.addr for s in env.silent)
    got = env.desc_mem.addresses - before
    problems, extra, missing = [], [], []
    for addr in set(got) | set(want) | set(needed):
        if addr in allowed:
            if got[addr] < want[addr] + needed[addr]:
                missing.append(addr)
        elif got[addr] != want[addr] and not (addr in optional and got[addr] == want[addr] + 1) \
                and not (addr in reread and got[addr] == want[addr] + 1):
            (extra if got[addr] > want[addr] else missing).append(addr)
    if extra:
        problems.append(f"descriptor-port lines read more often than needed or by no job: "
                        f"{[hex(a) for a in sorted(extra)[:4]]}")
    if missing:
        problems.append(f"descriptor-port lines read less often than needed: "
                        f"{[hex(a) for a in sorted(missing)[:4]]}")
    reads = sum(max(0, got[a] - want[a]) for a in allowed)
    return problems, reads


def expected_picks(jobs):
    picks = replaced = lookups = 0
    for job in jobs:
        if is_sample(job):
            ref = job.reference
            picks, replaced, lookups = picks + ref.picks, replaced + ref.replacements, \
                lookups + ref.lookups
        elif sampled(job) and job.independent.record.status != STATUS_INVALID:
            ind = job.independent
            picks, replaced, lookups = picks + ind.pick_count, \
                replaced + ind.pick_replacements, lookups + ind.pick_lookups
    return {"PICKS": picks, "PICK_REPLACE": replaced, "PICK_LOOKUP": lookups}


async def all_counters(env):
    got = await env.counters()
    got.update(await pick_counters(env))
    return got


def pick_counter_problems(got, jobs, pick_reads, exact=True):
    problems = []
    if exact:
        for name, value in expected_picks(jobs).items():
            if got[name] != value:
                problems.append(f"{name} {got[name]}, reference {value}")
    if got["PICK_HIT"] + got["PICK_MISS"] + got["PICK_MERGE"] != got["PICK_LOOKUP"]:
        problems.append(f"PICK_HIT {got['PICK_HIT']} + PICK_MISS {got['PICK_MISS']} + PICK_MERGE "
                        f"{got['PICK_MERGE']} != PICK_LOOKUP {got['PICK_LOOKUP']}")
    if got["PICK_MISS"] != pick_reads:
        problems.append(f"PICK_MISS {got['PICK_MISS']}, pick-line reads {pick_reads}")
    return problems


def beats_seen(env):
    return sum(p.r_bursts for p in env.feat_mem)


# degrees 0, 1, K-1, K and K+1 of fanouts 1, 10 and 64, a hub, and runs of degree 0 at the
# start, in the middle and at the end
ROW_DEGREES = [0, 0, 0, 1, 9, 10, 11, 0, 63, 64, 65, 2, HUB, 0, 0, 0, 0, 30, 200, 1, 64, 5, 0, 0]
LAYOUTS = {(1, 0): (0, 4), (1, 1): (12, 8), (10, 0): (8, 40), (10, 1): (0, 64),
           (64, 0): (60, 260), (64, 1): (0, 256)}
FORMATS = {1: IN_INT8, 10: IN_BF16, 64: IN_FP32}


@cocotb.test()
async def test_sample_rows(dut):
    """SAMPLE jobs of fanouts 1, 10 and 64 with and without replacement over degrees 0, 1,
    K-1, K, K+1 and a hub of 100,000 edges, rows on and off the line grid, on two rings:
    every row, record and counter against the reference sampler and the model."""
    env = await bring_up(dut, rings=(0, 1), budget=150_000)
    problems = Findings(dut)
    base = graph_table(env, ROW_DEGREES)
    jobs = []
    for (fanout, replace), (offset, stride) in LAYOUTS.items():
        spec = sample_spec(env, base, fanout, replace, offset=offset, stride=stride,
                           in_fmt=FORMATS[fanout])
        jobs.append(post_sample(env, replace, spec))
    # the hub and its neighbors alone, and a run of degree-0 nodes alone
    jobs.append(post_sample(env, 0, sample_spec(env, base, 64, node_first=11, node_count=3,
                                                seed=0x2222222211111111)))
    jobs.append(post_sample(env, 1, sample_spec(env, base, 10, 1, node_first=13, node_count=4)))
    for job in jobs:
        problems.model += model_sample_problems(job)
    stimulus(any(j.reference.replacements for j in jobs), "no Floyd replacement in the jobs")

    await clear_counters(env)
    before = Counter(env.desc_mem.addresses)
    await env.doorbell(0)
    await env.doorbell(1)
    await collect(env, len(jobs), problems)
    for job in jobs:
        check_sample_job(env, job, problems)
    await drain(env, problems)
    problems.run(env.check_bursts)

    found, reads = desc_read_problems(env, jobs, before)
    problems += found
    got = await all_counters(env)
    problems += pick_counter_problems(got, jobs, reads)
    rows = sum(j.desc.node_count for j in jobs)
    picks = expected_picks(jobs)["PICKS"]
    wanted = {"EDGES": picks, "ROWS": rows}
    # SAMPLE jobs read no feature line and open empty index streams
    wanted.update({name: 0 for name in COUNTERS[1:3] + COUNTERS[7:24]})
    for name, value in wanted.items():
        if got[name] != value:
            problems.append(f"{name} {got[name]}, expected {value}")
    seen = sum(env.feat_mem[0].addresses.values()) + sum(env.feat_mem[1].addresses.values())
    if seen:
        problems.append(f"{seen} feature reads for SAMPLE jobs alone")
    log(dut, f"sample rows: {len(jobs)} jobs, {rows} rows, {picks} picks, "
             f"{got['PICK_REPLACE']} replacements, {reads} pick-line reads, "
             f"{env.cycles.now} cycles")
    problems.done("SAMPLE rows")


# the pick tables of the specification, seed 0x2222222211111111: (node, degree, fanout,
# replace) and the positions picked, in pick order
TABLE_SEED = 0x2222222211111111
TABLE_PICKS = {(7, 100, 5, 0): [5, 18, 55, 95, 6], (7, 100, 5, 1): [6, 18, 56, 96, 6],
               (7, 3, 5, 0): [0, 1, 2], (7, 3, 5, 1): [0, 0, 1, 2, 0],
               (0, 8, 6, 0): [2, 0, 3, 5, 6, 7]}


def identity_graph(env, values):
    """A graph of the given degrees whose column index of edge e is e, over a feature table
    that holds a row for every edge, so a SAMPLE row gives b + p_i for each pick. No SAMPLE
    job reads the table, so it is only reserved."""
    base = graph_table(env, values, rows=64, in_fmt=IN_INT8)
    edges = int(degrees(values)[-1])
    env.memory.write(base.col_base, np.arange(edges, dtype="<u4").tobytes())
    rows = max(edges, 1)
    lines = -(-((rows - 1) * base.feat_stride + 64) // LINE)
    start = env.alloc.take(lines * LINE, LINE)
    env.tables.append((start, start + lines * LINE))
    return base.copy(feat_base=start, feat_rows=rows, feat_lines=lines)


def position_problems(env, job, indptr):
    """Positions that the rows of a SAMPLE job over an identity graph list, against the
    sampling rule alone: the number of picks, the pad after them, p_i = i without
    replacement up to K edges, distinct positions with p_i <= d - K + i above K, and every
    position inside its node."""
    d = job.desc
    k = d.fanout
    for node in range(d.node_first, d.node_first + d.node_count):
        b, degree = int(indptr[node]), int(indptr[node + 1] - indptr[node])
        words = [int(w) for w in np.frombuffer(env.memory.read(d.out_base + node * d.out_stride,
                                                                4 * k), "<u4")]
        count = 0 if degree == 0 else k if d.replace else min(degree, k)
        name = f"job {d.job_id} node {node} (d {degree}, K {k}, replace {d.replace})"
        if any(w == SAMPLE_PAD for w in words[:count]) or \
                any(w != SAMPLE_PAD for w in words[count:]):
            return [f"{name}: {count} picks expected before the pad, row {words[:8]}"]
        positions = [w - b for w in words[:count]]
        if any(not 0 <= p < degree for p in positions):
            return [f"{name}: position outside the node in {positions[:8]}"]
        if d.replace or degree == 0:
            continue
        if degree <= k and positions != list(range(degree)):
            return [f"{name}: positions {positions[:8]} are not 0 to d - 1 in order"]
        if len(set(positions)) != count:
            return [f"{name}: a position is picked twice in {positions[:8]}"]
        if degree > k and any(p > degree - k + i for i, p in enumerate(positions)):
            return [f"{name}: a pick above its Floyd bound d - K + i in {positions[:8]}"]
    return []


@cocotb.test()
async def test_sample_positions(dut):
    """SAMPLE jobs over graphs whose column index is the edge number, so that every row
    lists positions: the pick tables of the specification bit for bit, and fanouts 1, 10
    and 64 in both modes over degrees 0, 1, K-1, K, K+1 and a hub of 100,000 edges held to
    the sampling rule itself, beside the reference sampler and the model."""
    env = await bring_up(dut, rings=(0, 1), budget=150_000)
    problems = Findings(dut)
    table_graphs = {100: [8, 0, 0, 0, 0, 0, 0, 100], 3: [8, 0, 0, 0, 0, 0, 0, 3]}
    graphs = {degree: (identity_graph(env, values), degrees(values))
              for degree, values in table_graphs.items()}
    tabled = []
    for (node, degree, fanout, replace), want in TABLE_PICKS.items():
        base, indptr = graphs[100 if node == 0 else degree]
        job = post_sample(env, replace, sample_spec(env, base, fanout, replace, seed=TABLE_SEED))
        tabled.append((job, node, indptr, want))
        got = reference_floyd(TABLE_SEED, node, int(indptr[node + 1] - indptr[node]), fanout,
                              replace)[0]
        if got != want:
            problems.model.append(f"reference sampler picks {got} for the table's {want}")

    base = identity_graph(env, ROW_DEGREES)
    indptr = degrees(ROW_DEGREES)
    ruled = [post_sample(env, replace, sample_spec(env, base, fanout, replace))
             for fanout, replace in LAYOUTS]
    jobs = [job for job, *_ in tabled] + ruled
    for job in jobs:
        problems.model += model_sample_problems(job)
    stimulus(any(j.reference.replacements for j in ruled), "no Floyd replacement in the jobs")

    before = Counter(env.desc_mem.addresses)
    await env.doorbell(0)
    await env.doorbell(1)
    await collect(env, len(jobs), problems)
    for job in jobs:
        check_sample_job(env, job, problems)
    for job, node, graph, want in tabled:
        d = job.desc
        words = np.frombuffer(env.memory.read(d.out_base + node * d.out_stride, 4 * d.fanout),
                              "<u4")
        got = [int(w) - int(graph[node]) if w != SAMPLE_PAD else None for w in words]
        listed = want + [None] * (d.fanout - len(want))
        if got != listed:
            problems.append(f"job {d.job_id} node {node} (K {d.fanout}, replace {d.replace}): "
                            f"positions {got}, specification {listed}")
    for job in ruled:
        problems += position_problems(env, job, indptr)
    await drain(env, problems)
    problems.run(env.check_bursts)
    found, _ = desc_read_problems(env, jobs, before)
    problems += found
    log(dut, f"sample positions: {len(jobs)} jobs, {sum(j.reference.picks for j in jobs)} "
             f"picks, {sum(j.reference.replacements for j in jobs)} replacements, "
             f"{env.cycles.now} cycles")
    problems.done("SAMPLE positions")


@cocotb.test()
async def test_sample_empty_jobs(dut):
    """A SAMPLE job and a sampled sum with node_count 0 beside a SAMPLE job of degree-0 nodes
    alone: records with no row, and nothing written."""
    env = await bring_up(dut, rings=(0, 1), budget=30_000)
    problems = Findings(dut)
    base = graph_table(env, [0, 0, 4, 0, 0, 0, 70], rows=128)
    jobs = [post_sample(env, 0, sample_spec(env, base, 10, node_first=2, node_count=0)),
            post_sample(env, 1, sample_spec(env, base, 3, 1, node_first=3, node_count=3)),
            post_sampled(env, 0, base.copy(node_first=2, node_count=0, row_len=16),
                         Ext(sample=1, fanout=5, seed=new_seed(env.rng)))]
    problems.model += model_sample_problems(jobs[0]) + model_sample_problems(jobs[1])
    problems.model += model_problems(jobs[2:])
    before = Counter(env.desc_mem.addresses)
    await env.doorbell(0)
    await env.doorbell(1)
    await collect(env, len(jobs), problems)
    for job in jobs[:2]:
        check_sample_job(env, job, problems)
    await drain(env, problems)
    found, _ = desc_read_problems(env, jobs, before)
    problems += found
    problems.done("SAMPLE empty jobs")


AGGREGATE_DEGREES = [0, 3, 0, 0, 12, 25, 1, 40, 0, 2000, 17, 64, 65, 0, 9, 33, 0, 0]


@cocotb.test()
async def test_sample_then_aggregate(dut):
    """A SAMPLE job, then a sampled aggregation job with the same seed, fanout and replace:
    the aggregation's rows equal NumPy's aggregation over the neighbors that the SAMPLE
    job's rows list, and the model's bits."""
    env = await bring_up(dut, budget=150_000)
    problems = Findings(dut)
    cases = ((10, 0, OP_SUM, 1), (16, 1, OP_MEAN, 0), (64, 0, OP_MAX, 1), (7, 1, OP_MIN, 0))
    pairs = []
    for fanout, replace, op, bypass in cases:
        base = make_job(env, degrees(AGGREGATE_DEGREES), 32, rows=256, op=op, bypass=bypass,
                        special=0.02 if op in (OP_MAX, OP_MIN) else 0.0)
        seed = new_seed(env.rng)
        # 32-element FP32 rows are 128 bytes apart, so K = 64 is listed over BF16 fields
        listing = sample_spec(env, base, fanout, replace, seed=seed,
                              in_fmt=IN_BF16 if 4 * fanout > base.feat_stride else IN_FP32)
        first = post_sample(env, 0, listing)
        second = post_sampled(env, 0, base, Ext(sample=1, replace=replace, fanout=fanout,
                                                 seed=seed))
        pairs.append((first, second))
        problems.model += model_sample_problems(first)
    problems.model += model_problems([second for _, second in pairs])

    before = Counter(env.desc_mem.addresses)
    await env.doorbell(0)
    await collect(env, 2 * len(pairs), problems)
    for first, second in pairs:
        check_sample_job(env, first, problems)
        d = first.desc
        raw = [env.memory.read(d.out_base + n * d.out_stride, 4 * d.fanout)
               for n in range(d.node_first, d.node_first + d.node_count)]
        indptr, indices = listed_graph(raw)
        if not np.array_equal(indices, second.graph["indices"]) or \
                not np.array_equal(indptr, second.graph["indptr"]):
            problems.append(f"job {d.job_id}: listed neighbors differ from the sampled "
                            f"adjacency of job {second.desc.job_id}")
        if first.record.status != STATUS_OK or indices.size and indices.max() >= d.feat_rows:
            problems.append(f"job {d.job_id}: no neighbor list to aggregate over")
        elif second.record.status == STATUS_OK:
            found, how = independent_check(env, second, dict(indptr=indptr, indices=indices,
                                                             weights=None))
            problems += [f"job {second.desc.job_id} over the listed neighbors: {p}" for p in found]
            log(dut, f"op {second.desc.op} fanout {d.fanout} replace {d.replace}: {len(indices)} "
                     f"listed neighbors, {how}")
    await drain(env, problems)
    problems.run(env.check_bursts)
    found, _ = desc_read_problems(env, [j for pair in pairs for j in pair], before)
    problems += found
    problems.done("SAMPLE then aggregate")


def check_cases(env, base):
    """(label, descriptor, expected check mask, ring) of op 5 at the descriptor check. Masks
    follow the bits of the check table, with every other field valid."""
    k = 8

    def spec(**fields):
        return sample_spec(env, base, fields.pop("fanout", k), **fields)

    bad_op_fmt = 1 << BAD_OP | 1 << BAD_OUT_FMT
    return [
        ("valid", spec(), 0, 0),
        ("valid, ignored fields set", spec(relu=1, bypass=0, int8_scale=0x7FC00000,
                                           weight_base=base.col_base + 2, irq_en=1), 0, 0),
        ("ext 0", spec(ext=0), bad_op_fmt, 0),
        ("ext 0, INT8 features", spec(ext=0, in_fmt=IN_INT8), bad_op_fmt, 0),
        ("sample 0", spec(sample=0), bad_op_fmt, 0),
        ("R != K", spec(row_len=k + 1), 1 << BAD_SAMPLE_OP, 0),
        ("out_fmt FP32", spec(out_fmt=OUT_FP32), 1 << BAD_SAMPLE_OP, 0),
        ("out_fmt BF16", spec(out_fmt=OUT_BF16), 1 << BAD_SAMPLE_OP, 0),
        ("out_fmt 3", spec(out_fmt=3), 1 << BAD_OUT_FMT | 1 << BAD_SAMPLE_OP, 0),
        ("R != K, out_fmt FP32", spec(row_len=k - 1, out_fmt=OUT_FP32), 1 << BAD_SAMPLE_OP, 0),
        ("fanout 0", spec(fanout=0, row_len=1), 1 << BAD_FANOUT | 1 << BAD_SAMPLE_OP, 0),
        ("fanout 65", spec(fanout=65, row_len=65, in_fmt=IN_BF16), 1 << BAD_FANOUT, 0),
        ("wfrac 3", spec(wfrac=3), 1 << BAD_WFRAC, 0),
        ("feat_rows 0", spec(feat_rows=0), 1 << BAD_FEAT_FIT, 0),
        ("in_fmt 3", spec(in_fmt=3), 1 << BAD_IN_FMT, 0),
        ("extension reserved bit", spec(ext_reserved1=1 << 20), 1 << BAD_EXT_RESERVED, 0),
        ("ring of two entries", spec(), bad_op_fmt | 1 << BAD_EXT_RING, 3),
        ("valid after the failures", spec(replace=1), 0, 0),
    ]


@cocotb.test()
async def test_sample_descriptor_check(dut):
    """Op 5 at the descriptor check: valid jobs, ext 0, sample 0, R != K, out_fmt other
    than INT32 and the fields that the check still covers, each INVALID with its mask and
    writing nothing, beside valid SAMPLE jobs."""
    env = await bring_up(dut, rings=(), budget=60_000)
    await env.setup_ring(0, size_log2=6, priority=1)
    await env.setup_ring(3, size_log2=1, priority=1)
    problems = Findings(dut)
    base = graph_table(env, [0, 5, 12, 0, 3, 70, 1, 0], rows=64)
    jobs = []
    for label, spec, mask, ring in check_cases(env, base):
        if mask:
            job = env.post(ring, spec)
            job.expected = invalid_record(job, mask)
            job.label = label
            modelled = check(spec, 1 << env.rings[ring]["size"])
            if modelled != mask:
                problems.model.append(f"{label}: model check mask {modelled:#06x}, expected "
                                      f"{mask:#06x}")
        else:
            job = post_sample(env, ring, spec)
            problems.model += model_sample_problems(job)
        jobs.append(job)

    before = Counter(env.desc_mem.addresses)
    await env.doorbell(0)
    await env.doorbell(3)
    await collect(env, len(jobs), problems)
    for job in jobs:
        if is_sample(job):
            check_sample_job(env, job, problems)
            continue
        if job.record != job.expected:
            problems.append(f"{job.label}: record {job.record}, expected {job.expected}")
        problems.run(check_record, job)
        problems += row_problems_blank(env, job)
    irq = await env.read(REG_IRQ_STATUS)
    if irq & 3 != 3:
        problems.append(f"IRQ_STATUS {irq:#x} without done and error")
    await drain(env, problems)
    found, _ = desc_read_problems(env, jobs, before)
    problems += found
    problems.done("SAMPLE descriptor check")


def row_problems_blank(env, job):
    """An INVALID job writes nothing in its output area."""
    d = job.desc
    start = d.out_base + d.node_first * d.out_stride
    size = d.node_count * d.out_stride
    if size and env.memory.read(start, size) != bytes([FILL]) * size:
        return [f"{job.label}: output area of an INVALID job was written"]
    return []


# errors

def range_error_spec(env):
    """Node 6 (degree 150, fanout 40) has two picked indices out of range whose positions
    run against the pick order; node 3 has one at an edge that no pick takes."""
    values = [int(v) for v in env.rng.integers(2, 30, 16)]
    values[3], values[6] = 90, 150
    base = graph_table(env, values, rows=512)
    spec = sample_spec(env, base, 40)
    indptr = degrees(values)
    picks3, _ = reference_floyd(spec.seed, 3, 90, 40, 0)
    set_column(env, spec, int(indptr[3]) + min(set(range(90)) - set(picks3)), spec.feat_rows)
    picks6, _ = reference_floyd(spec.seed, 6, 150, 40, 0)
    b = int(indptr[6])
    pair = out_of_order_pair(picks6, spec.col_base, b)
    stimulus(pair is not None, "no two picks of node 6 out of position order")
    i, j = pair
    set_column(env, spec, b + picks6[i], spec.feat_rows + 7)
    set_column(env, spec, b + picks6[j], SAMPLE_PAD)
    return spec, (ERR_INDEX_RANGE, 6, b + picks6[i])


def read_error_spec(env):
    """Node 7 (degree 300, fanout 64) has two picks, out of position order and on lines that
    no earlier pick uses, whose index lines answer SLVERR."""
    values = [int(v) for v in env.rng.integers(2, 30, 14)]
    values[7] = 300
    base = graph_table(env, values, rows=512)
    spec = sample_spec(env, base, 64, offset=20, stride=260)
    indptr = degrees(values)
    earlier = {line(spec.col_base, int(indptr[n]) + p) for n in range(7)
               for p in reference_floyd(spec.seed, n, values[n], 64, 0)[0]}
    picks, _ = reference_floyd(spec.seed, 7, 300, 64, 0)
    b = int(indptr[7])
    pair = out_of_order_pair(picks, spec.col_base, b, separate_lines=True, forbidden=earlier)
    stimulus(pair is not None, "no two picks of node 7 out of order on lines of their own")
    i, j = pair
    for k in (i, j):
        env.memory.read_fault_lines.add(line(spec.col_base, b + picks[k]))
    return spec, (ERR_INDEX_READ, 7, b + picks[i])


def burst_cuts(desc, nodes):
    """Bursts of a job's rows as lists of line addresses, cut by address alone."""
    size = 4 * desc.fanout
    lines = sorted({a for n in nodes for a in range((desc.out_base + n * desc.out_stride) // LINE
                                                    * LINE, desc.out_base + n * desc.out_stride
                                                    + size, LINE)})
    bursts = []
    for addr in lines:
        if (not bursts or addr != bursts[-1][-1] + LINE or addr % 4096 == 0
                or len(bursts[-1]) == 16):
            bursts.append([])
        bursts[-1].append(addr)
    return bursts


def row_lines_of(desc, node):
    start = desc.out_base + node * desc.out_stride
    return set(range(start // LINE * LINE, start + 4 * desc.fanout, LINE))


def write_error_node(desc, nodes, fault_lines):
    for burst in burst_cuts(desc, nodes):
        if set(burst) & fault_lines:
            return min(n for n in nodes if row_lines_of(desc, n) & set(burst))
    return None


def check_write_error(env, job, fault_lines, problems):
    """The record of a job whose row burst failed, its rows against the bursts answered,
    and no burst of the job after the first error response."""
    d, ref = job.desc, job.reference
    node = write_error_node(d, ref.row_order, fault_lines)
    model_node = resolve_write_faults(job.result, fault_lines)
    if model_node != node:
        problems.append(f"job {d.job_id}: model names node {model_node} for the failing burst, "
                        f"burst arithmetic node {node}")
    low = d.out_base + d.node_first * d.out_stride
    high = d.out_base + (d.node_first + d.node_count) * d.out_stride
    entries = [e for e in env.out_mem.log if low // LINE * LINE <= e["addr"] < high]
    okay = {a // LINE * LINE for e in entries if e["resp"] == 0 for a, _, _ in e["lines"]}
    rows = sum(1 for n in ref.row_order if row_lines_of(d, n) <= okay)
    want = reference_record(job, status=STATUS_ERROR, err=ERR_OUT_WRITE, node=node, edge=0,
                            rows_written=rows)
    if job.record != want:
        problems.append(f"job {d.job_id}: write error record {job.record}, expected {want}")
    answers = [e["answered"] for e in entries if e["resp"] and "answered" in e]
    stimulus(answers, "no error response to a row burst of the job")
    late = [e for e in entries if env.out_mem.started(e) > min(answers)]
    if late:
        problems.append(f"job {d.job_id}: {len(late)} bursts started after the error response")
    held = len(burst_cuts(d, ref.row_order)) - len(entries)
    stimulus(held > 0, "every burst of the job started before the error response")
    for n in ref.row_order:
        got = env.memory.read(d.out_base + n * d.out_stride, 4 * d.fanout)
        lines = row_lines_of(d, n)
        want_row = ref.rows[n] if lines <= okay else bytes([FILL]) * len(got)
        if lines & okay and not lines <= okay:
            continue
        if got != want_row:
            problems.append(f"job {d.job_id}: row {n} after the write error holds neither the "
                            f"reference nor the fill as its bursts were answered")
            break
    return rows, held


@cocotb.test()
async def test_sample_errors(dut):
    """An out-of-range picked index, SLVERR on a pick line and SLVERR on a row burst, each in
    a SAMPLE job of its own ring, beside clean jobs on the other rings."""
    env = await bring_up(dut, rings=(0, 1, 2, 3), budget=200_000)
    problems = Findings(dut)
    spec, meant_range = range_error_spec(env)
    ranged = post_sample(env, 0, spec)
    spec, meant_read = read_error_spec(env)
    unread = post_sample(env, 0, spec)
    for job, meant in ((ranged, meant_range), (unread, meant_read)):
        ref = job.reference
        stimulus((ref.status, ref.code, ref.node, ref.edge) == (STATUS_ERROR,) + meant,
                 f"job {job.desc.job_id}: reference {ref.code} {ref.node} {ref.edge}, meant "
                 f"{meant}")
        problems.model += model_sample_problems(job)

    values = [int(v) for v in env.rng.integers(0, 21, 240)]
    base = graph_table(env, values, rows=512)
    written = post_sample(env, 2, sample_spec(env, base, 16))
    fault = row_lines_of(written.desc, 40)
    env.memory.write_fault_lines |= fault

    clean = [post_sample(env, 1, sample_spec(env, base, 7, 1, node_first=30, node_count=50)),
             env.post(1, small_plain(env, nodes=20)),
             post_sampled(env, 3, *small_sampled(env, nodes=20, fanout=9, op=OP_MEAN)),
             post_sample(env, 3, sample_spec(env, base, 33, offset=4))]
    for job in clean:
        if is_sample(job):
            problems.model += model_sample_problems(job)
    problems.model += model_problems(clean)

    await clear_counters(env)
    before = Counter(env.desc_mem.addresses)
    beats = beats_seen(env)
    for ring in (0, 1, 2, 3):
        await env.doorbell(ring)
    jobs = [ranged, unread, written] + clean
    records = await collect(env, len(jobs), problems)
    for job in (ranged, unread) + tuple(j for j in clean if is_sample(j)):
        check_sample_job(env, job, problems)
    rows, held = check_write_error(env, written, fault, problems)
    fields = [(r.ring, r.status, r.err, r.node, r.edge, r.rows_written) for r in records]
    log(dut, f"errors: records {fields}, write error job {rows} rows written and {held} "
             f"bursts never started")
    problems += await error_register_problems(env, records)
    await drain(env, problems)
    env.memory.write_fault_lines -= fault

    found, reads = desc_read_problems(env, jobs, before, loose=(ranged, unread))
    problems += found
    got = await all_counters(env)
    problems += pick_counter_problems(got, jobs, reads)
    edges = expected_picks(jobs)["PICKS"] + sum(j.result.edges for j in clean
                                                if not is_sample(j) and not sampled(j))
    rows_total = sum(j.reference.rows_written for j in (ranged, unread)) + rows + \
        sum(j.desc.node_count for j in clean)
    if got["EDGES"] != edges:
        problems.append(f"EDGES {got['EDGES']}, expected {edges}")
    if got["ROWS"] != rows_total:
        problems.append(f"ROWS {got['ROWS']}, expected {rows_total}")
    if got["FEAT_BEATS0"] + got["FEAT_BEATS1"] != beats_seen(env) - beats:
        problems.append("FEAT_BEATS0 + FEAT_BEATS1 differ from the R beats seen")
    problems.done("SAMPLE errors")


@cocotb.test()
async def test_sample_abort(dut):
    """Abort ring 0 while a long SAMPLE job writes its rows; the job behind it runs once the
    ring is enabled again, and ring 1 completes."""
    env = await bring_up(dut, rings=(0, 1), budget=120_000)
    problems = Findings(dut)
    values = [int(v) for v in env.rng.poisson(100, 800)]
    base = graph_table(env, values, rows=512)
    victim = post_sample(env, 0, sample_spec(env, base, 64, offset=32, stride=272))
    follower = post_sample(env, 0, sample_spec(env, base, 5, 1, node_first=10, node_count=30))
    others = [post_sample(env, 1, sample_spec(env, base, 12, node_first=100, node_count=40)),
              post_sampled(env, 1, *small_sampled(env, nodes=24, fanout=11, hub=400)),
              env.post(1, small_plain(env, nodes=20, op=OP_MAX))]
    problems.model += model_sample_problems(follower)
    problems.model += model_problems(others)

    await clear_counters(env)
    before = Counter(env.desc_mem.addresses)
    d = victim.desc
    low = (d.out_base + d.node_first * d.out_stride) // LINE * LINE
    high = d.out_base + (d.node_first + d.node_count) * d.out_stride
    await env.doorbell(0)
    await env.doorbell(1)
    for _ in range(800):
        if sum(1 for e in env.out_mem.log if low <= e["addr"] < high) >= 4:
            break
        await ClockCycles(dut.clk, 10)
    await env.write(REG_ABORT, 1)
    abort_cycle = env.cycles.now
    head = await ring_head(env, 0)
    dispatched = (head - victim.index) % 32 // 2
    log(dut, f"abort at cycle {abort_cycle}, ring 0 RING_HEAD {head}, {dispatched} jobs dispatched")
    await collect(env, dispatched + len(others), problems)
    while await env.read(REG_ABORT) & 1:
        await env.wait_cycles(50)

    # the ring runs what is left in it, and a job posted since, once enabled again
    again = post_sample(env, 0, sample_spec(env, base, 20, 1, node_first=200, node_count=30))
    problems.model += model_sample_problems(again)
    await env.write(REG_RING + RING_CTRL, 1 | 1 << 4)
    await env.doorbell(0)
    await collect(env, 1 + (follower.record is None), problems)

    rec = victim.record
    stimulus(rec is not None and rec.status == STATUS_ABORTED,
             f"the SAMPLE job was not aborted in flight ({rec})")
    entries = [e for e in env.out_mem.log if low <= e["addr"] < high]
    okay = {a // LINE * LINE for e in entries if e["resp"] == 0 for a, _, _ in e["lines"]}
    nodes = range(d.node_first, d.node_first + d.node_count)
    rows = 0
    for n in nodes:
        if not row_lines_of(d, n) <= okay:
            break
        rows += 1
    want = reference_record(victim, status=STATUS_ABORTED, err=ERR_ABORT, node=0, edge=0,
                            rows_written=rows)
    if rec != want:
        problems.append(f"aborted record {rec}, expected {want}")
    problems += row_problems(env, victim, rows, partial=True)
    late = [e for e in entries if env.out_mem.started(e) > abort_cycle + 64]
    if late:
        problems.append(f"{len(late)} bursts of the aborted job started more than 64 cycles "
                        f"after the abort")
    stimulus(0 < rows < d.node_count, f"abort after {rows} of {d.node_count} rows")
    cut = [victim] + [follower] * (follower.record.status == STATUS_ABORTED)
    for job in [follower, again] + [j for j in others if is_sample(j)]:
        if job not in cut:
            check_sample_job(env, job, problems)
    log(dut, f"abort: {rows} rows of {d.node_count} written, follower {follower.record}")
    await drain(env, problems)

    jobs = [victim, follower, again] + others
    reread = set() if dispatched == 2 else set(env.slot_reads_of(follower))
    found, reads = desc_read_problems(env, jobs, before, loose=cut, reread=reread)
    problems += found
    got = await all_counters(env)
    problems += pick_counter_problems(got, jobs, reads, exact=False)
    problems.done("SAMPLE abort")


# SAMPLE jobs among every other kind of job

def aggregation_fields(op, in_fmt):
    fields = dict(op=op, in_fmt=in_fmt, out_fmt=OUT_FP32)
    if in_fmt == IN_BF16:
        fields["out_fmt"] = OUT_BF16
    if in_fmt == IN_INT8:
        fields["out_fmt"] = OUT_FP32 if op == OP_MEAN else OUT_INT32
        if op == OP_MEAN:
            fields["int8_scale"] = 0x3D17F62B
        if op == OP_WSUM:
            fields["wfrac"] = 7
    return fields


@cocotb.test()
async def test_sample_mix(dut):
    """SAMPLE jobs among sum, weighted sum, mean, max and min jobs, sampled and unsampled,
    and INVALID jobs on all four rings, with long random latency and backpressure on every
    channel: every record, row, read and counter."""
    env = await bring_up(dut, rings=(), budget=250_000, pause=0.3,
                         latency=Latency(low=1, high=150, seed=7),
                         write_latency=Latency(low=1, high=60, seed=8))
    for ring, priority in ((0, 1), (1, 1), (2, 2), (3, 0)):
        await env.setup_ring(ring, size_log2=4, priority=priority)
    problems = Findings(dut)
    rng = env.rng
    build = build_of(dut)

    kinds = [("sample", k) for k in range(8)] + [("invalid", k) for k in range(2)]
    formats = (IN_FP32, IN_BF16, IN_INT8)
    for number, op in enumerate((OP_SUM, OP_WSUM, OP_MEAN, OP_MAX, OP_MIN)):
        kinds.append(("plain", (op, formats[number % 3])))
        kinds.append(("sampled", (op, formats[(number + 1) % 3])))
    order = [kinds[i] for i in rng.permutation(len(kinds))]
    base = graph_table(env, [int(v) for v in rng.choice([0, 0, 1, 3, 8, 20, 70], 40)], rows=256)
    jobs = []
    for position, (kind, detail) in enumerate(order):
        ring = position % 4
        if kind == "sample":
            fanout = int(rng.choice([1, 4, 10, 17, 64]))
            first = int(rng.integers(0, 20))
            spec = sample_spec(env, base, fanout, int(rng.integers(0, 2)), node_first=first,
                               node_count=int(rng.integers(1, 40 - first)),
                               bypass=int(rng.integers(0, 2)), offset=4 * int(rng.integers(0, 16)),
                               fence=int(detail == 3), invalidate=int(detail == 5))
            job = post_sample(env, ring, spec)
            problems.model += model_sample_problems(job)
        elif kind == "invalid":
            spec = sample_spec(env, base, 12, **({"row_len": 11} if detail else {"ext": 0}))
            mask = 1 << BAD_SAMPLE_OP if detail else 1 << BAD_OP | 1 << BAD_OUT_FMT
            job = env.post(ring, spec)
            job.expected = invalid_record(job, mask)
            job.label = f"op 5 with {'R != K' if detail else 'ext 0'}"
        elif kind == "plain":
            op, in_fmt = detail
            job = env.post(ring, small_plain(env, nodes=int(rng.integers(8, 24)),
                                             bypass=int(rng.integers(0, 2)),
                                             **aggregation_fields(op, in_fmt)))
        else:
            op, in_fmt = detail
            desc, ext = small_sampled(env, nodes=int(rng.integers(8, 24)),
                                      fanout=int(rng.integers(1, 20)),
                                      replace=int(rng.integers(0, 2)),
                                      bypass=int(rng.integers(0, 2)), hub=150,
                                      **aggregation_fields(op, in_fmt))
            job = post_sampled(env, ring, desc, ext)
        job.kind = kind
        jobs.append(job)
        log(dut, f"ring {ring} index {job.index}: {kind} {detail} job {job.desc.job_id}")
    stimulus({j.ring for j in jobs if is_sample(j)} == {0, 1, 2, 3},
             "SAMPLE jobs missing from a ring")
    problems.model += model_problems(jobs)

    await clear_counters(env)
    before = Counter(env.desc_mem.addresses)
    feat_before = env.feat_mem[0].addresses + env.feat_mem[1].addresses
    beats = beats_seen(env)
    for ring in rng.permutation(4):
        await env.doorbell(int(ring))
    await collect(env, len(jobs), problems)
    for job in jobs:
        if is_sample(job):
            check_sample_job(env, job, problems)
        elif job.kind == "invalid":
            if job.record != job.expected:
                problems.append(f"{job.label}: record {job.record}, expected {job.expected}")
            problems += row_problems_blank(env, job)
    await drain(env, problems, max_cycles=60_000)
    problems.run(env.check_bursts)
    found, reads = desc_read_problems(env, jobs, before)
    problems += found
    problems += feature_problems(env, jobs, feat_before, build["CACHE_KB"])

    got = await all_counters(env)
    problems += pick_counter_problems(got, jobs, reads)
    direct = sum(len(j.result.feature_lines) for j in jobs
                 if j.desc.bypass or not build["CACHE_KB"])
    cached = sum(len(j.result.feature_lines) for j in jobs) - direct
    seen = beats_seen(env) - beats
    checks = {
        "EDGES": (got["EDGES"], sum(j.result.edges for j in jobs)),
        "ROWS": (got["ROWS"], sum(j.desc.node_count for j in jobs
                                  if getattr(j, "expected", None) is None)),
        "FEAT_BEATS0 + FEAT_BEATS1": (got["FEAT_BEATS0"] + got["FEAT_BEATS1"], seen),
        "CACHE_LOOKUP": (got["CACHE_LOOKUP"], cached),
        "PF_N": (got["PF_N"], sum(j.result.index_lines + j.result.weight_lines for j in jobs)),
    }
    for name, (value, want) in checks.items():
        if value != want:
            problems.append(f"{name} {value}, expected {want}")
    if got["CACHE_MISS"] + got["CACHE_BYPASS"] != seen or \
            (not cached and got["CACHE_BYPASS"] != direct):
        problems.append(f"CACHE_MISS {got['CACHE_MISS']} + CACHE_BYPASS {got['CACHE_BYPASS']}, "
                        f"{seen} beats, {direct} bypassed line requests")
    log(dut, f"mix: {len(jobs)} jobs on four rings in {env.cycles.now} cycles, counters "
             f"{ {k: v for k, v in got.items() if v} }")
    problems.done("SAMPLE mix")
