import hashlib
import struct
from collections import Counter
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from randomgen import ThreeFry

from abx_model import Descriptor, JobResult, Record, fp, predicted_counters, run_job
from abx_model.desc import (BAD_EXT_RESERVED, BAD_EXT_RING, BAD_FANOUT, BAD_OP, BAD_OUT_FMT,
                            BAD_SAMPLE_OP, DESC_BYTES, ERR_ABORT, ERR_DESC_CHECK, ERR_DESC_FETCH,
                            ERR_FEAT_READ, ERR_INDEX_RANGE, ERR_INDEX_READ, ERR_NONE,
                            ERR_ROWPTR_BAD, ERR_ROWPTR_READ, ERR_WEIGHT_READ, IN_BF16, IN_FP32,
                            IN_INT8, LINE, OP_MEAN, OP_SAMPLE, OP_SUM, OP_WSUM, OUT_BF16,
                            OUT_FP32, OUT_INT32, STATUS_ABORTED, STATUS_ERROR, STATUS_INVALID,
                            STATUS_OK, check)
from abx_model.job import lines_of
from abx_model.reduce import output_row, reduce_nodes, row_bytes_of
from abx_tb import TestFailure, bring_up, graphs, okay_rows
from abx_tb.env import (COUNTERS, FILL, REG_ABORT, REG_COUNTER, REG_CPL_PROD, REG_CTRL,
                        REG_ERR_EDGE, REG_ERR_INFO, REG_ERR_NODE, REG_ERR_RING_INDEX, REG_ID,
                        REG_RING, REG_STATUS, RING_HEAD, RING_STRIDE)
from abx_tb.jobs import degrees, make_job
from abx_tb.output import check_partial_prefix
from test_abx_random_mix import independent_check

EXT_MARK = 1 << 31 | 7 << 16

CNT_PICKS = 24
CNT_PICK_REPLACE = 25
CNT_PICK_LOOKUP = 26
CNT_PICK_HIT = 27
CNT_PICK_MISS = 28
CNT_PICK_MERGE = 29
PICK_COUNTERS = {"PICKS": CNT_PICKS, "PICK_REPLACE": CNT_PICK_REPLACE,
                 "PICK_LOOKUP": CNT_PICK_LOOKUP, "PICK_HIT": CNT_PICK_HIT,
                 "PICK_MISS": CNT_PICK_MISS, "PICK_MERGE": CNT_PICK_MERGE}


# independent sampler on randomgen's ThreeFry

def uniform_words(seed, node, count):
    """u_0 .. u_{count-1} of a node: block c of the generator keyed by the seed at counter
    (c, node), two words per block. randomgen steps the counter before each block."""
    if count <= 0:
        return []
    blocks = (count + 1) // 2
    start = ((node << 32) - 1) % (1 << 64)
    gen = ThreeFry(key=seed, counter=start, number=2, width=32)
    return [int(x) for x in gen.random_raw(2 * blocks)[:count]]


def picks_of(seed, node, degree, fanout, replace):
    """Positions of a node's picks in pick order and its number of Floyd replacements."""
    if degree == 0:
        return [], 0
    if not replace and degree <= fanout:
        return list(range(degree)), 0
    u = uniform_words(seed, node, fanout)
    if replace:
        return [(x * degree) >> 32 for x in u], 0
    picks, taken, replaced = [], set(), 0
    for i in range(fanout):
        j = degree - fanout + i
        t = (u[i] * (j + 1)) >> 32
        if t in taken:
            t = j
            replaced += 1
        taken.add(t)
        picks.append(t)
    return picks, replaced


@dataclass
class Ext:
    sample: int = 1
    replace: int = 0
    fanout: int = 10
    seed: int = 0
    mark: int = 1
    reserved1: int = 0
    reserved_word: int = 0

    def words(self):
        w = [0] * 16
        w[0] = EXT_MARK if self.mark else 0
        w[1] = ((self.sample & 1) | (self.replace & 1) << 1 | (self.fanout & 0x7F) << 8
                | self.reserved1)
        w[2] = self.seed & 0xFFFFFFFF
        w[3] = self.seed >> 32 & 0xFFFFFFFF
        if self.reserved_word:
            w[4 + self.reserved_word % 12] = 1 << (self.reserved_word % 32)
        return w

    def to_bytes(self):
        return struct.pack("<16I", *self.words())

    @property
    def bad(self):
        mask = 0
        if self.sample and not 1 <= self.fanout <= 64:
            mask |= 1 << BAD_FANOUT
        if not self.mark or self.reserved1 or self.reserved_word:
            mask |= 1 << BAD_EXT_RESERVED
        return mask


def node_picks(indptr, ext, node_first, node_count):
    """Per node of a job: (node, edge base b, degree d, positions, replacements)."""
    out = []
    for i in range(node_count):
        n = node_first + i
        b, d = int(indptr[n]), int(indptr[n + 1] - indptr[n])
        picks, replaced = picks_of(ext.seed, n, d, ext.fanout, ext.replace)
        out.append((n, b, d, picks, replaced))
    return out


def sampled_graph(indptr, indices, weights, ext, node_first=0, node_count=None):
    """The sampled adjacency in pick order: indptr over d', the picked column indices and
    weight bits, and each pick's absolute edge number."""
    node_count = len(indptr) - 1 - node_first if node_count is None else node_count
    ptr, cols, wts, edges = [0], [], [], []
    for _, b, _, picks, _ in node_picks(indptr, ext, node_first, node_count):
        for p in picks:
            edges.append(b + p)
            cols.append(int(indices[b + p]))
            if weights is not None:
                wts.append(int(weights[b + p]))
        ptr.append(len(edges))
    return dict(indptr=np.array(ptr, np.int64), indices=np.array(cols, np.int64),
                weights=np.array(wts, np.uint32) if weights is not None else None,
                edges=np.array(edges, np.int64))


# descriptors and their prediction

def plain(desc):
    """The descriptor without ext, as the version 1.0 check sees its other fields."""
    return desc.copy(ext=0, sample=0, replace=0, fanout=0, seed=0)


def extended(desc):
    return desc.copy(ext=1)


def _codes(raw, in_fmt):
    if in_fmt == IN_FP32:
        return np.frombuffer(raw, "<u4").astype(np.uint32)
    if in_fmt == IN_BF16:
        return np.frombuffer(raw, "<u2").astype(np.uint32)
    return np.frombuffer(raw, np.int8).astype(np.int64)


def independent_result(mem, desc, ext, ring, index, ring_log2, fetch=(False, False)):
    """Prediction of an extended job from the sampler above, the specification's error
    rules and the model's reduction of each node's rows in pick order. Returns a JobResult
    with the pick counts, the pick lines and the picks added."""
    desc = plain(desc)
    if fetch[0] or fetch[1]:
        result = JobResult(desc, Record(0, ring, STATUS_ERROR, ERR_DESC_FETCH, index))
        result.pick_lines = set()
        result.node_picks = []
        return result
    # in a ring of two entries the extension is never read
    bad = check(desc) | (1 << BAD_EXT_RING if ring_log2 == 1 else ext.bad)
    if desc.op == OP_SAMPLE and ext.sample and ring_log2 != 1:
        # the version 1.0 check of the plain descriptor rejects op 5 and its INT32 output
        bad &= ~(1 << BAD_OP | (1 << BAD_OUT_FMT if desc.out_fmt == OUT_INT32 else 0))
        if desc.row_len != ext.fanout or desc.out_fmt != OUT_INT32:
            bad |= 1 << BAD_SAMPLE_OP
    record = Record(desc.job_id, ring, STATUS_OK, ERR_NONE, index)
    result = JobResult(desc, record)
    result.pick_lines = set()
    result.node_picks = []
    if bad:
        record.status, record.err, record.bad = STATUS_INVALID, ERR_DESC_CHECK, bad
        return result
    if not ext.sample:
        unsampled = run_job(mem, desc, ring, index)
        for name in ("pick_lines", "node_picks"):
            setattr(unsampled, name, getattr(result, name))
        return unsampled
    if desc.node_count == 0:
        return result

    first, count = desc.node_first, desc.node_count
    pointer_addrs = [desc.rowptr_base + 4 * (first + i) for i in range(count + 1)]
    result.desc_lines = sorted({a // LINE * LINE for a in pointer_addrs})

    def fail(code, node, edge=0):
        record.status, record.err, record.node, record.edge = STATUS_ERROR, code, node, edge
        result.failed_node = node

    pointers = [None if mem.read_fails(a, 4) else mem.u32(a) for a in pointer_addrs]
    final = pointers[-1]
    limit = count
    for i in range(count):
        start, end = pointers[i], pointers[i + 1]
        if start is None or end is None or final is None:
            fail(ERR_ROWPTR_READ, first + i)
            limit = i
            break
        if end < start or end > final:
            fail(ERR_ROWPTR_BAD, first + i)
            limit = i
            break

    # every node handed out forms its picks, also past a failing pick
    weighted = desc.op == OP_WSUM
    for i in range(limit):
        node, b, d = first + i, pointers[i], pointers[i + 1] - pointers[i]
        picks, replaced = picks_of(ext.seed, node, d, ext.fanout, ext.replace)
        result.node_picks.append((node, b, d, picks, replaced))
        result.pick_count += len(picks)
        result.pick_replacements += replaced
        result.pick_lookups += len(picks) * (2 if weighted else 1)
        for p in picks:
            result.pick_lines.add(line(desc.col_base, b + p))
            if weighted:
                result.pick_lines.add(line(desc.weight_base, b + p))

    gathered = []
    for node, b, d, picks, _ in result.node_picks:
        rows, weights, error = [], [], None
        for p in picks:
            edge = b + p
            col_addr = desc.col_base + 4 * edge
            if mem.read_fails(col_addr, 4):
                error = (ERR_INDEX_READ, edge)
                break
            weight = 0
            if weighted:
                weight_addr = desc.weight_base + 4 * edge
                if mem.read_fails(weight_addr, 4):
                    error = (ERR_WEIGHT_READ, edge)
                    break
                weight = mem.u32(weight_addr)
            column = mem.u32(col_addr)
            if column >= desc.feat_rows:
                error = (ERR_INDEX_RANGE, edge)
                break
            row_addr = desc.feat_base + column * desc.feat_stride
            result.feature_lines.extend(lines_of(row_addr, desc.row_bytes))
            if mem.read_fails(row_addr, desc.row_bytes):
                error = (ERR_FEAT_READ, edge)
                break
            rows.append(_codes(mem.read(row_addr, desc.row_bytes), desc.in_fmt))
            weights.append(weight)
        if error:
            fail(error[0], node, error[1])
            break
        result.edges += len(picks)
        gathered.append((node, np.stack(rows) if rows else np.zeros((0, desc.row_len)), weights))

    accs = reduce_nodes([g[1] for g in gathered], desc, [g[2] for g in gathered])
    for (node, rows, _), acc in zip(gathered, accs):
        result.rows[node] = row_bytes_of(output_row(acc, desc, len(rows)), desc.out_fmt)
        result.row_order.append(node)
    record.rows_written = len(result.row_order)
    return result


def compare_results(model, mine):
    """Problems between the model's prediction and the independent one."""
    problems = []
    if model.record != mine.record:
        problems.append(f"model record {model.record}, independent {mine.record}")
    if model.row_order != mine.row_order:
        problems.append(f"model writes {len(model.row_order)} rows, independent "
                        f"{len(mine.row_order)}")
    else:
        bad = [n for n in mine.row_order if model.rows[n] != mine.rows[n]]
        if bad:
            problems.append(f"model and independent rows differ at {len(bad)} nodes, first "
                            f"{bad[0]}")
    for name in ("pick_count", "pick_replacements", "pick_lookups"):
        if getattr(model, name) != getattr(mine, name):
            problems.append(f"model {name} {getattr(model, name)}, independent "
                            f"{getattr(mine, name)}")
    for node, _, _, picks, _ in getattr(mine, "node_picks", []):
        if node in model.picks and model.picks[node].positions != picks:
            problems.append(f"node {node}: model picks {model.picks[node].positions[:8]}, "
                            f"independent {picks[:8]}")
            break
    return problems


def full_descriptor(desc, ext):
    """The pair as the two slots hold it, parsed by the model."""
    full = Descriptor.from_pair(extended(desc).to_bytes()[:DESC_BYTES], ext.to_bytes())
    if full.ext_bytes() != ext.to_bytes():
        raise TestFailure(f"the model encodes the extension {ext} differently")
    return full


FETCH_LINES = {(False, False): False, (True, False): "first", (False, True): "second",
               (True, True): "both"}


def post_pair(env, ring, desc, ext, graph=None, fetch=(False, False), tail_only=False):
    """Post an extended descriptor and its extension into the ring's next two slots (no
    doorbell). The environment predicts the job through the model, and the independent
    prediction and the sampled adjacency go with it. With tail_only only the first slot is
    posted, for a half-posted pair or a ring of two entries."""
    info = env.rings[ring]
    job = env.post(ring, full_descriptor(desc, ext), fetch_error=FETCH_LINES[tuple(fetch)],
                   parts=1 if tail_only else None)
    job.ext = ext
    job.graph = graph
    job.independent = independent_result(env.memory, desc, ext, ring, job.index, info["size"],
                                         fetch)
    if fetch[0] and fetch[1]:
        # the extension's slot gives a fetch error of its own
        twin = env.jobs[(ring, (job.index + 1) % (1 << info["size"]))]
        twin.ext, twin.graph = ext, None
        twin.independent = independent_result(env.memory, desc, ext, ring, twin.index,
                                              info["size"], fetch)
    return job


def sampled(job):
    return hasattr(job, "independent")


def model_problems(jobs):
    """The model's predictions against the independent ones."""
    problems = []
    for job in jobs:
        if sampled(job):
            problems += [f"job {job.desc.job_id}: {p}" for p in compare_results(job.result,
                                                                                job.independent)]
    return problems


# output areas, counters and descriptor-port reads

def fresh_output(env, desc):
    """The descriptor with its own output area, filled with the known pattern."""
    nodes = desc.node_first + desc.node_count
    base = env.alloc.take(nodes * desc.out_stride + LINE, LINE)
    start = base + desc.node_first * desc.out_stride
    end = base + nodes * desc.out_stride
    if end > start:
        env.memory.write(start, bytes([FILL]) * (end - start))
        env.output_regions.append((start, end))
    return desc.copy(out_base=base)


async def clear_counters(env):
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)


async def read_counter(env, index):
    lo = await env.read(REG_COUNTER + 8 * index)
    hi = await env.read(REG_COUNTER + 8 * index + 4)
    return hi << 32 | lo


async def pick_counters(env):
    return {name: await read_counter(env, index) for name, index in PICK_COUNTERS.items()}


def desc_read_problems(env, jobs, before=None):
    """Every line a completed job needs was read, and every line read is a ring slot, a
    row-pointer line or a pick line of some job. Failed sampled jobs may stop reading pick
    lines at any point, so this is the check for batches with failures, and counts are
    compared by the environment's own check on clean batches."""
    got = env.desc_mem.addresses - (before or Counter())
    allowed = {s.addr for s in env.silent}
    needed = set()
    for job in jobs:
        lines = job.independent.pick_lines if sampled(job) else set()
        allowed.update(job.result.slot_reads, job.result.desc_lines, lines)
        if sampled(job) and job.result.slot_reads:
            # a failed fetch of the first line leaves the extension to be read as a slot
            allowed.add(env.slot_addr(job.ring, job.index + 1))
        if job.result.record.status == STATUS_OK:
            needed.update(job.result.slot_reads, job.result.desc_lines, lines)
    extra = [a for a in got if a not in allowed]
    missing = [a for a in needed if a not in got]
    problems = []
    if extra:
        problems.append(f"{len(extra)} descriptor-port lines read that no job needs, e.g. "
                        f"{[hex(a) for a in sorted(extra)[:3]]}")
    if missing:
        problems.append(f"{len(missing)} lines needed by completed jobs never read, e.g. "
                        f"{[hex(a) for a in sorted(missing)[:3]]}")
    return problems


def exact_desc_reads(env, problems):
    """The environment's check of a clean batch: every slot and row-pointer line read
    exactly once, every pick line at least once and no other line."""
    problems.run(env.check_desc_reads)


def feature_read_problems(env, jobs, before):
    """Bypassed jobs only: the multiset of feature lines read equals the prediction."""
    want = Counter()
    for job in jobs:
        want.update(job.result.feature_lines)
    got = (env.feat_mem[0].addresses + env.feat_mem[1].addresses) - before
    if got != want:
        return [f"feature reads differ from the prediction: {sum((got - want).values())} extra, "
                f"{sum((want - got).values())} missing"]
    return []


def digest(env, desc):
    raw = b"".join(env.memory.read(desc.out_base + n * desc.out_stride, desc.out_row_bytes)
                   for n in range(desc.node_first, desc.node_first + desc.node_count))
    return hashlib.sha256(raw).hexdigest()[:16]


def model_digest(job):
    d = job.desc
    nodes = range(d.node_first, d.node_first + d.node_count)
    raw = b"".join(job.result.rows.get(n, b"") for n in nodes)
    return hashlib.sha256(raw).hexdigest()[:16]


class Problems(list):
    def run(self, check, *args, label=""):
        try:
            check(*args)
        except TestFailure as failure:
            self.append(f"{label}{failure}")

    def done(self, name):
        if self:
            raise TestFailure(f"{name}: " + "; ".join(self[:12]))


class RoundTrip:
    """Descriptor-port round trips: AR handshake to the handshake of the burst's last R
    beat, matched per ARID in order."""

    def __init__(self, env):
        self.env = env
        self.pending = {}
        self.samples = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        high = lambda s: str(s.value) == "1"
        while True:
            await ClockCycles(dut.clk, 1)
            now = self.env.cycles.now
            if high(dut.m_axi_desc_arvalid) and high(dut.m_axi_desc_arready):
                self.pending.setdefault(int(dut.m_axi_desc_arid.value), []).append(now)
            if (high(dut.m_axi_desc_rvalid) and high(dut.m_axi_desc_rready)
                    and high(dut.m_axi_desc_rlast)):
                queue = self.pending.get(int(dut.m_axi_desc_rid.value))
                if queue:
                    self.samples.append((now, now - queue.pop(0)))

    def mean(self, first, last):
        inside = [t for c, t in self.samples if first <= c < last]
        return (sum(inside) / len(inside) if inside else None), len(inside)

    def stop(self):
        self.task.cancel()


# posting, waiting and checking

def arrays_of(env, desc):
    """Row pointers, column indices and weight bits of a placed job, read back from memory."""
    nodes = desc.node_first + desc.node_count
    raw = env.memory.read(desc.rowptr_base, 4 * (nodes + 1))
    indptr = np.frombuffer(raw, "<u4").astype(np.int64)
    edges = int(indptr[-1])
    indices = np.frombuffer(env.memory.read(desc.col_base, 4 * edges), "<u4").astype(np.int64)
    weights = None
    if desc.op == OP_WSUM:
        raw = env.memory.read(desc.weight_base, 4 * edges)
        weights = np.frombuffer(raw, "<u4").astype(np.uint32)
    return indptr, indices, weights


def post_sampled(env, ring, desc, ext, **kw):
    indptr, indices, weights = arrays_of(env, desc)
    graph = sampled_graph(indptr, indices, weights, ext, desc.node_first, desc.node_count)
    return post_pair(env, ring, desc, ext, graph=graph, **kw)


async def wait_records(env, count):
    """Completion records with the whole 16-bit check mask of word 5."""
    base, size_log2 = env.cpl
    first = env.cpl_seen
    records = await env.wait_records(count)
    for k, rec in enumerate(records):
        slot = (first + k) % (1 << size_log2)
        rec.bad = struct.unpack("<I", env.memory.read(base + 64 * slot + 20, 4))[0] & 0xFFFF
    return records


def check_record(job):
    want, got = job.result.record, job.record
    if got != want:
        raise TestFailure(f"job {job.desc.job_id} ring {job.ring} index {job.index}: record {got}, "
                          f"prediction {want}")


def independent_rows(env, job):
    """Rows of a completed sampled job against NumPy and SciPy on the sampled adjacency."""
    if job.result.record.status != STATUS_OK or not job.desc.node_count:
        return [], "no rows"
    graph = job.graph if sampled(job) else None
    if graph is None:
        indptr, indices, weights = arrays_of(env, job.desc)
        graph = dict(indptr=indptr, indices=indices, weights=weights)
    info = dict(indptr=graph["indptr"], indices=graph["indices"], weights=graph["weights"])
    return independent_check(env, job, info)


async def finish(env, count, problems, accept_aborted=(), independent=True):
    """Wait for count records, check each against its prediction and its rows against the
    prediction and the independent check. Returns the records."""
    records = await wait_records(env, count)
    for rec in records:
        try:
            job = env.match(rec)
        except TestFailure as failure:
            problems.append(str(failure))
            continue
        if (job.ring, job.index) in accept_aborted:
            continue
        problems.run(check_record, job)
        problems.run(env.check_rows, job)
        if independent and rec.status == STATUS_OK:
            found, how = independent_rows(env, job)
            problems += [f"job {job.desc.job_id} against NumPy/SciPy: {p}" for p in found]
    return records


async def drain(env, problems, max_cycles=40_000):
    try:
        await env.drain(max_cycles=max_cycles)
    except TestFailure as failure:
        problems.append(str(failure))


def degrees_mix(rng, nodes, fanout, hub=0):
    """Degrees 0, 1, K-1, K, K+1, a few well above K and, with hub, hubs of that degree."""
    base = [0, 1, max(fanout - 1, 0), fanout, fanout + 1, 3 * fanout, 0, 0]
    values = list(rng.choice(base + [int(rng.integers(1, 4 * fanout + 2))], nodes))
    if hub:
        for k in rng.choice(nodes, max(1, nodes // 16), replace=False):
            values[int(k)] = hub
    return degrees(values)


_seeds = iter(range(1, 1 << 20))


def new_seed(rng):
    return int(rng.integers(0, 1 << 63)) << 1 | next(_seeds) & 1


def small_sampled(env, nodes=20, row_len=16, fanout=6, replace=0, rows=64, hub=0, **fields):
    indptr = degrees_mix(env.rng, nodes, fanout, hub)
    desc = make_job(env, indptr, row_len, rows=rows, **fields)
    return desc, Ext(sample=1, replace=replace, fanout=fanout, seed=new_seed(env.rng))


def small_plain(env, nodes=16, row_len=16, rows=64, **fields):
    indptr, indices = graphs.uniform(nodes, 4, rows, env.rng)
    return make_job(env, indptr, row_len, indices=indices, rows=rows, **fields)


def set_column(env, desc, edge, value):
    env.memory.write(desc.col_base + 4 * edge, struct.pack("<I", value))


def line(base, edge):
    return (base + 4 * edge) // LINE * LINE


def stimulus(condition, text):
    if not condition:
        raise TestFailure(f"stimulus: {text}")


def out_of_order_pair(picks, base, b, separate_lines=False, forbidden=()):
    """Pick positions i < j with p_i > p_j. With separate_lines their lines (array base,
    edge base b) differ and neither line holds a pick before i or a forbidden line."""
    for i in range(len(picks)):
        for j in range(i + 1, len(picks)):
            if picks[i] <= picks[j]:
                continue
            li, lj = line(base, b + picks[i]), line(base, b + picks[j])
            if not separate_lines:
                if li != lj:
                    return i, j
                continue
            if li == lj:
                continue
            earlier = {line(base, b + p) for p in picks[:i]} | set(forbidden)
            if li not in earlier and lj not in earlier:
                return i, j
    return None


def log(dut, text):
    dut._log.info("%s", text)
    print(text, flush=True)


# S5: errors of sampled jobs

async def check_error_registers(env, job, problems):
    want = job.result.record
    info = await env.read(REG_ERR_INFO)
    expect = 1 | want.ring << 1 | want.status << 4 | want.err << 8 | want.job_id << 16
    regs = (await env.read(REG_ERR_RING_INDEX), await env.read(REG_ERR_NODE),
            await env.read(REG_ERR_EDGE))
    if info != expect or regs != (want.ring_index, want.node, want.edge):
        problems.append(f"error record registers {info:#x} {regs}, prediction {expect:#x} "
                        f"{(want.ring_index, want.node, want.edge)}")


def range_failure_job(env, out_of_order):
    """A sampled job whose node 9 (degree 150, fanout 40) has picked indices out of range:
    one, or two whose positions run against the pick order. Node 4 has an out-of-range
    index at an edge that no pick takes."""
    values = [int(v) for v in env.rng.integers(2, 30, 24)]
    values[9] = 150
    values[4] = 90
    desc = make_job(env, degrees(values), 16, rows=64)
    ext = Ext(sample=1, fanout=40, seed=new_seed(env.rng))
    indptr = degrees(values)
    picks9, _ = picks_of(ext.seed, 9, 150, 40, 0)
    picks4, _ = picks_of(ext.seed, 4, 90, 40, 0)
    unpicked = min(set(range(90)) - set(picks4))
    set_column(env, desc, int(indptr[4]) + unpicked, 64)
    b = int(indptr[9])
    if out_of_order:
        pair = out_of_order_pair(picks9, desc.col_base, b)
        stimulus(pair is not None, "no two picks of node 9 out of position order")
        i, j = pair
        for k in (i, j):
            set_column(env, desc, b + picks9[k], 64 + k)
        return desc, ext, (9, b + picks9[i], b + picks9[j])
    set_column(env, desc, b + picks9[5], 1000)
    return desc, ext, (9, b + picks9[5], None)


def read_failure_job(env, weighted):
    """A sampled job whose node 7 (degree 300, fanout 64) has two picks, out of position
    order and on separate lines, whose index (or weight) lines answer SLVERR."""
    values = [int(v) for v in env.rng.integers(2, 30, 20)]
    values[7] = 300
    desc = make_job(env, degrees(values), 16, rows=64, op=OP_WSUM if weighted else 0)
    ext = Ext(sample=1, fanout=64, seed=new_seed(env.rng))
    indptr = degrees(values)
    picks, _ = picks_of(ext.seed, 7, 300, 64, 0)
    b = int(indptr[7])
    base = desc.weight_base if weighted else desc.col_base
    earlier = {line(base, int(indptr[n]) + p) for n in range(7)
               for p in picks_of(ext.seed, n, values[n], 64, 0)[0]}
    pair = out_of_order_pair(picks, base, b, separate_lines=True, forbidden=earlier)
    stimulus(pair is not None, "no two picks of node 7 out of order on lines of their own")
    i, j = pair
    for k in (i, j):
        env.memory.read_fault_lines.add(line(base, b + picks[k]))
    # the lowest failing edge, which the released rule for unsampled jobs would name
    lowest = min(b + p for p in picks if line(base, b + p) in
                 {line(base, b + picks[i]), line(base, b + picks[j])})
    return desc, ext, (7, b + picks[i], lowest)


def expect_failure(job, code, node, edge, problems, other=None):
    rec = job.independent.record
    meant = rec.status == STATUS_ERROR and (rec.err, rec.node, rec.edge) == (code, node, edge)
    stimulus(meant,
             f"job {job.desc.job_id}: independent prediction {rec}, meant code {code} node {node} "
             f"edge {edge}")
    if other is not None and other != edge:
        got = job.record
        if got is not None and got.edge == other:
            problems.append(f"job {job.desc.job_id}: record names edge {other}, the lowest failing "
                            f"edge, not edge {edge} of the first failing pick in pick order")


async def sampled_errors(env, problems, out_of_order_only=False):
    """Range and read errors of sampled jobs on ring 0 beside traffic on ring 1."""
    cases = []
    if not out_of_order_only:
        desc, ext, (node, edge, _) = range_failure_job(env, out_of_order=False)
        cases.append((post_sampled(env, 0, desc, ext), ERR_INDEX_RANGE, node, edge, None))
    desc, ext, (node, edge, other) = range_failure_job(env, out_of_order=True)
    cases.append((post_sampled(env, 0, desc, ext), ERR_INDEX_RANGE, node, edge, other))
    desc, ext, (node, edge, other) = read_failure_job(env, weighted=False)
    cases.append((post_sampled(env, 0, desc, ext), ERR_INDEX_READ, node, edge, other))
    desc, ext, (node, edge, other) = read_failure_job(env, weighted=True)
    cases.append((post_sampled(env, 0, desc, ext), ERR_WEIGHT_READ, node, edge, other))
    if not out_of_order_only:
        # SLVERR on a feature line that a pick reads
        desc, ext = small_sampled(env, nodes=30, row_len=32, fanout=5, rows=256)
        indptr, indices, _ = arrays_of(env, desc)
        chosen = next((c for c in node_picks(indptr, ext, 0, 30)[10:] if c[3]), None)
        stimulus(chosen is not None, "no node from 10 on has picks")
        column = int(indices[chosen[1] + chosen[3][-1]])
        env.memory.read_fault_lines.add(desc.feat_base + column * desc.feat_stride)
        job = post_sampled(env, 0, desc, ext)
        rec = job.independent.record
        cases.append((job, ERR_FEAT_READ, rec.node, rec.edge, None))
    for job, code, node, edge, _ in cases:
        expect_failure(job, code, node, edge, problems)
    desc, ext = small_sampled(env, nodes=30)
    post_sampled(env, 1, desc, ext)
    env.post(1, small_plain(env))
    desc, ext = small_sampled(env, nodes=25, replace=1, fanout=9, op=OP_WSUM)
    post_sampled(env, 1, desc, ext)
    await env.doorbell(0)
    await env.doorbell(1)
    await finish(env, len(cases) + 3, problems)
    for job, code, node, edge, other in cases:
        expect_failure(job, code, node, edge, problems, other)
    await check_error_registers(env, cases[0][0], problems)
    await drain(env, problems)
    problems += desc_read_problems(env, env.submitted)


async def sampled_abort(env, problems):
    """Abort ring 0 while a sampled job of hubs is in flight; ring 1 runs on."""
    values = [4000] * 24
    desc = make_job(env, degrees(values), 64, rows=256)
    victim = post_sampled(env, 0, desc, Ext(sample=1, fanout=64, seed=new_seed(env.rng)))
    desc, ext = small_sampled(env, nodes=40, fanout=12, hub=400)
    post_sampled(env, 1, desc, ext)
    env.post(1, small_plain(env, nodes=30))
    first_entry = len(env.out_mem.log)
    await env.doorbell(0)
    await env.doorbell(1)
    await ClockCycles(env.dut.clk, 1500)
    await env.write(REG_ABORT, 1)
    abort_cycle = env.cycles.now
    await finish(env, 3, problems, accept_aborted={(0, victim.index)}, independent=True)
    rec = victim.record
    log(env.dut, f"s5 abort: record of the sampled hub job {rec}")
    if rec is None:
        problems.append("no completion record for the aborted hub job")
    elif rec.status != STATUS_ABORTED:
        problems.append(f"the hub job was not aborted in flight ({rec})")
    else:
        if (rec.err, rec.node, rec.edge) != (ERR_ABORT, 0, 0):
            problems.append(f"aborted record {rec}")
        rows = okay_rows(env, victim)
        if rec.rows_written != rows:
            problems.append(f"aborted job: rows_written {rec.rows_written}, rows in OKAY "
                            f"bursts {rows}")
        problems.run(check_partial_prefix, env, victim, rows)
        d = victim.desc
        region = (d.out_base & ~63, d.out_base + d.node_count * d.out_stride)
        late = [e for e in env.out_mem.log[first_entry:] if region[0] <= e["addr"] < region[1]
                and env.out_mem.started(e) > abort_cycle + 64]
        if late:
            problems.append(f"{len(late)} bursts of the aborted job started more than 64 cycles "
                            f"after the abort")
    await drain(env, problems)
    if await env.read(REG_ABORT) & 1:
        problems.append("ABORT bit 0 still set after the aborted job completed")


@cocotb.test()
async def test_s5_sampled_errors(dut):
    env = await bring_up(dut, rings=(0, 1), budget=500_000)
    problems = Problems()
    await sampled_errors(env, problems)
    await sampled_abort(env, problems)
    problems += model_problems(env.submitted)
    problems.done("S5")


@cocotb.test()
async def test_ds4_failing_picks_out_of_order(dut):
    env = await bring_up(dut, rings=(0, 1), budget=300_000)
    problems = Problems()
    await sampled_errors(env, problems, out_of_order_only=True)
    problems += model_problems(env.submitted)
    problems.done("DS-4")


# S6: determinism across builds, cache and traffic

def build_of(dut):
    names = ("DEST_SLOTS", "CACHE_KB", "FEAT_OUTSTANDING", "FEAT_PORTS")
    return {n: int(getattr(dut, n).value) for n in names}


@cocotb.test()
async def test_s6_determinism(dut):
    """One sampled job, with the cache on and off and beside traffic on three other rings,
    against the model. The model's rows do not depend on the build, so every build that
    matches them gives the same bits; the digests are printed for comparison."""
    env = await bring_up(dut, rings=(0, 1, 2, 3), budget=400_000)
    problems = Problems()
    build = build_of(dut)
    log(dut, f"s6: build {build}")

    values = [0, 1, 6, 7, 8, 30, 200, 0, 0, 3, 64, 65, 2, 11, 500, 7] * 3
    base = make_job(env, degrees(values), 24, rows=96, bypass=1)
    ext = Ext(sample=1, fanout=7, seed=0x0123456789ABCDEF)
    specs = [base, fresh_output(env, base.copy(bypass=0, job_id=base.job_id + 0x4000))]
    replace = make_job(env, degrees(values), 40, rows=96, in_fmt=IN_BF16, out_fmt=OUT_BF16,
                           op=OP_MEAN, bypass=1)
    replace_ext = Ext(sample=1, replace=1, fanout=20, seed=0xFEDCBA9876543210)
    specs_replace = [replace, fresh_output(env, replace.copy(bypass=0,
                                                             job_id=replace.job_id + 0x4000))]
    jobs = [post_sampled(env, 0, d, ext) for d in specs]
    jobs += [post_sampled(env, 0, d, replace_ext) for d in specs_replace]

    # other traffic: unsampled jobs and sampled jobs of other seeds
    for ring in (1, 2, 3):
        for _ in range(2):
            env.post(ring, small_plain(env, nodes=int(env.rng.integers(10, 40)),
                                       bypass=int(env.rng.integers(0, 2))))
            desc, other = small_sampled(env, nodes=24, fanout=int(env.rng.integers(1, 65)),
                                        replace=int(env.rng.integers(0, 2)),
                                        bypass=int(env.rng.integers(0, 2)))
            post_sampled(env, ring, desc, other)
    for ring in (0, 1, 2, 3):
        await env.doorbell(ring)
    await finish(env, len(env.submitted), problems)
    await drain(env, problems)
    problems += desc_read_problems(env, env.submitted)
    exact_desc_reads(env, problems)
    problems.run(env.check_bursts)

    digests = [digest(env, j.desc) for j in jobs]
    wanted = [model_digest(j) for j in jobs]
    log(dut, f"s6: DEST_SLOTS={build['DEST_SLOTS']} CACHE_KB={build['CACHE_KB']} "
             f"FEAT_OUTSTANDING={build['FEAT_OUTSTANDING']} FEAT_PORTS={build['FEAT_PORTS']} "
             f"fanout 7 bypass/cache {digests[0]}/{digests[1]}, fanout 20 with replacement "
             f"bypass/cache {digests[2]}/{digests[3]}, model {wanted[0]} and {wanted[2]}")
    print(f"MEASURE s6_determinism digest_fanout7={digests[0]} digest_replace20={digests[2]}")
    if digests[0] != digests[1] or digests[2] != digests[3]:
        problems.append(f"cache on and off give different bits: {digests}")
    if digests != wanted:
        problems.append(f"output digests {digests}, model {wanted}")
    problems += model_problems(env.submitted)
    problems.done("S6")


# weighted sampled sums

@cocotb.test()
async def test_weighted_sampled(dut):
    """Sampled weighted sums, sums and means on FP32 and INT8 features, bypassed and through
    the cache, with and without replacement."""
    env = await bring_up(dut, budget=400_000)
    problems = Problems()
    jobs = []
    for in_fmt in (IN_FP32, IN_INT8):
        for op in (OP_WSUM, OP_SUM, OP_MEAN):
            for bypass in (1, 0):
                fields = dict(op=op, in_fmt=in_fmt, bypass=bypass)
                if in_fmt == IN_INT8:
                    fields["out_fmt"] = OUT_FP32 if op == OP_MEAN else OUT_INT32
                    if op == OP_MEAN:
                        fields["int8_scale"] = int(fp.bits32(np.float32(0.0371)))
                    if op == OP_WSUM:
                        fields["wfrac"] = 9
                replace = int(len(jobs) % 3 == 1)
                desc, ext = small_sampled(env, nodes=24, row_len=24 if in_fmt == IN_FP32 else 40,
                                          fanout=int(env.rng.choice([3, 8, 17])), replace=replace,
                                          rows=80, hub=120, **fields)
                jobs.append(post_sampled(env, 0, desc, ext))
    await env.doorbell(0)
    await finish(env, len(jobs), problems)
    await drain(env, problems)
    for job in jobs:
        d = job.desc
        found, how = independent_rows(env, job)
        log(dut, f"weighted_sampled: op {d.op} in_fmt {d.in_fmt} bypass {d.bypass} fanout "
                 f"{job.ext.fanout} replace {job.ext.replace}: {job.independent.pick_count} "
                 f"picks, {how}")
    problems += desc_read_problems(env, jobs)
    exact_desc_reads(env, problems)
    problems.run(env.check_bursts)
    problems += model_problems(jobs)
    problems.done("weighted sampled")


# DS-1: sampled and unsampled jobs back to back

@cocotb.test()
async def test_ds1_back_to_back(dut):
    env = await bring_up(dut, rings=(), budget=400_000)
    await env.setup_ring(0, size_log2=6, priority=1)
    problems = Problems()
    kinds = ["plain", "sampled", "plain", "sampled", "plain"] + ["sampled"] * 7 + ["sample_op"] \
        + ["sampled"] + ["plain"] * 4
    for kind in kinds:
        if kind == "plain":
            env.post(0, small_plain(env, nodes=int(env.rng.integers(5, 30))))
        elif kind == "sampled":
            desc, ext = small_sampled(env, nodes=int(env.rng.integers(5, 30)),
                                      fanout=int(env.rng.integers(1, 20)),
                                      replace=int(env.rng.integers(0, 2)))
            post_sampled(env, 0, desc, ext)
        else:
            # op 5 with sampling enabled and FP32 output fails BAD_SAMPLE_OP
            desc, ext = small_sampled(env, nodes=12, fanout=8)
            job = post_sampled(env, 0, desc.copy(op=5, row_len=8, out_fmt=OUT_FP32, in_fmt=IN_INT8),
                               ext)
            stimulus(job.independent.record.status == STATUS_INVALID, "op 5 job not invalid")
    await env.doorbell(0)
    await finish(env, len(kinds), problems)
    await drain(env, problems)
    problems += desc_read_problems(env, env.submitted)
    exact_desc_reads(env, problems)
    problems.run(env.check_bursts)
    plain_jobs = [j for j in env.submitted if not sampled(j)]
    problems += feature_read_problems(env, env.submitted, Counter())
    problems += model_problems(env.submitted)
    log(dut, f"ds1: {len(kinds)} jobs ({kinds.count('sampled')} sampled, {len(plain_jobs)} "
             f"unsampled, one op 5) completed in {env.cycles.now} cycles")
    problems.done("DS-1")


# DS-3: extended descriptors at the ring's limits

async def ring_head(env, ring):
    return await env.read(REG_RING + RING_STRIDE * ring + RING_HEAD)


@cocotb.test()
async def test_ds3_ring_pairs(dut):
    env = await bring_up(dut, rings=(), budget=400_000)
    problems = Problems()
    await env.setup_ring(0, size_log2=5, priority=3)
    await env.setup_ring(1, size_log2=3, priority=1)
    await env.setup_ring(2, size_log2=5, priority=1)
    await env.setup_ring(3, size_log2=1, priority=1)

    # a half-posted pair at the head of the highest ring blocks no lower ring
    desc, ext = small_sampled(env, nodes=20)
    held = post_pair(env, 0, desc, ext, graph=sampled_graph(*arrays_of(env, desc), ext),
                     tail_only=True)
    await env.doorbell(0)
    others = 0
    for ring in (1, 2):
        env.post(ring, small_plain(env))
        desc, ext = small_sampled(env, nodes=15, replace=1)
        post_sampled(env, ring, desc, ext)
        others += 2
        await env.doorbell(ring)
    env.post(3, small_plain(env))
    others += 1
    await env.doorbell(3)
    await finish(env, others, problems)
    head = await ring_head(env, 0)
    if head != held.index:
        problems.append(f"ring 0 RING_HEAD {head} with only the first slot of a pair posted, "
                        f"expected {held.index}")
    env.post_second(held)
    await env.doorbell(0)
    await finish(env, 1, problems)
    head = await ring_head(env, 0)
    if head != (held.index + 2) % 32:
        problems.append(f"ring 0 RING_HEAD {head} after the pair, expected {(held.index + 2) % 32}")

    # a pair across the wrap of an eight-entry ring: descriptor in slot 7, extension in slot 0
    fillers = (7 - env.rings[1]["tail"]) % 8
    for _ in range(fillers):
        env.post(1, make_job(env, degrees([]), 8))
    await env.doorbell(1)
    await finish(env, fillers, problems)
    desc, ext = small_sampled(env, nodes=25, fanout=5)
    wrapped = post_sampled(env, 1, desc, ext)
    stimulus(wrapped.index % 8 == 7, f"pair at ring 1 index {wrapped.index}, not in the last slot")
    env.post(1, small_plain(env))
    await env.doorbell(1)
    await finish(env, 2, problems)
    head = await ring_head(env, 1)
    if head != (wrapped.index + 3) % 8:
        problems.append(f"ring 1 RING_HEAD {head} after a wrapped pair and one job, expected "
                        f"{(wrapped.index + 3) % 8}")

    # SLVERR on the first line of a pair: one ERROR record, the extension consumed silently;
    # on the second line: one ERROR record for the pair; on both: one record for each slot
    start = env.rings[2]["tail"]
    for fetch in ((True, False), (False, True), (True, True)):
        desc, ext = small_sampled(env, nodes=10)
        job = post_sampled(env, 2, desc, ext, fetch=fetch)
        stimulus(job.independent.record.err == ERR_DESC_FETCH, "fetch error not predicted")
        env.post(2, small_plain(env))
    await env.doorbell(2)
    records = await finish(env, 7, problems)
    fetch_records = [r for r in records if r.ring == 2 and r.err == ERR_DESC_FETCH]
    if len(fetch_records) != 4:
        problems.append(f"{len(fetch_records)} ERR_DESC_FETCH records for three failing pairs, "
                        f"expected 4")
    head = await ring_head(env, 2)
    if head != (start + 9) % 32:
        problems.append(f"ring 2 RING_HEAD {head} after three failing pairs and three jobs, "
                        f"expected {(start + 9) % 32}")

    # a pair in a two-entry ring fails the check with one slot consumed
    desc, ext = small_sampled(env, nodes=10)
    lonely = post_pair(env, 3, desc, ext, tail_only=True)
    stimulus(lonely.independent.record.bad & 1 << BAD_EXT_RING, "BAD_EXT_RING not predicted")
    await env.doorbell(3)
    await finish(env, 1, problems)
    after = (lonely.index + 1) % 2
    if await ring_head(env, 3) != after:
        problems.append(f"two-entry ring: RING_HEAD not {after} after the failed pair")

    # its extension posted later is a marked slot, consumed without a record
    env.post_extension(3, lonely.desc)
    await env.doorbell(3)
    for _ in range(50):
        if await ring_head(env, 3) == lonely.index:
            break
        await env.wait_cycles(20)
    else:
        problems.append("two-entry ring: the marked slot was not consumed")
    env.post(3, small_plain(env))
    await env.doorbell(3)
    await finish(env, 1, problems)
    if await ring_head(env, 3) != after:
        problems.append(f"two-entry ring: RING_HEAD not {after} after the job behind the marked "
                        f"slot")

    await drain(env, problems)
    problems += desc_read_problems(env, env.submitted)
    exact_desc_reads(env, problems)
    problems += model_problems(env.submitted)
    problems.done("DS-3")


# DS-5: pick counters

async def counter_batch(env, label, specs, problems):
    await clear_counters(env)
    jobs = [post_sampled(env, 0, d, e) for d, e in specs]
    await env.doorbell(0)
    await finish(env, len(jobs), problems)
    await drain(env, problems)
    got = await pick_counters(env)
    plain = await env.counters()
    want = predicted_counters([j.result for j in jobs])
    mine = predicted_counters([j.independent for j in jobs])
    # reads of the batch's pick lines beyond the row-pointer reads that share a line
    reads = env.pick_line_reads(jobs, silent=[])
    exact_desc_reads(env, problems)
    stimulus(mine["PICK_REPLACE"] > 0, f"{label}: no Floyd replacement in the jobs")
    for name in ("PICKS", "PICK_REPLACE", "PICK_LOOKUP"):
        if got[name] != want[name] or got[name] != mine[name]:
            problems.append(f"{label}: {name} {got[name]}, model {want[name]}, independent "
                            f"{mine[name]}")
    if got["PICK_HIT"] + got["PICK_MISS"] + got["PICK_MERGE"] != got["PICK_LOOKUP"]:
        problems.append(f"{label}: hits {got['PICK_HIT']} + misses {got['PICK_MISS']} + merges "
                        f"{got['PICK_MERGE']} != lookups {got['PICK_LOOKUP']}")
    if got["PICK_MISS"] != reads:
        problems.append(f"{label}: PICK_MISS {got['PICK_MISS']}, pick-line reads on the "
                        f"descriptor port {reads}")
    counts = predicted_counters([j.result for j in jobs])
    for name in ("EDGES", "ROWS", "PF_N"):
        if plain[name] != counts[name]:
            problems.append(f"{label}: {name} {plain[name]}, prediction {counts[name]}")
    # sampled jobs open empty index streams and count their edges as picks
    streams = {name: plain[name] for name in COUNTERS[12:24] if plain[name]}
    if streams:
        problems.append(f"{label}: index stream counters {streams} for sampled jobs alone")
    if plain["EDGES"] != got["PICKS"]:
        problems.append(f"{label}: EDGES {plain['EDGES']}, PICKS {got['PICKS']}")
    log(env.dut, f"ds5 {label}: counters {got}, pick-line reads {reads}, prediction "
                 f"{ {k: want[k] for k in ('PICKS', 'PICK_REPLACE', 'PICK_LOOKUP')} }")
    return jobs


@cocotb.test()
async def test_ds5_counters(dut):
    env = await bring_up(dut, budget=400_000)
    problems = Problems()
    rng = env.rng

    def spec(fanout, replace, hub=0, **fields):
        return small_sampled(env, nodes=24, fanout=fanout, replace=replace, hub=hub, **fields)

    # floyd replacements need d a little above K: 12 picks of degree 13 to 20
    dense = degrees([0, 13, 14, 12, 20, 1, 0, 16, 11, 40, 15])
    batches = {
        "bypassed": [spec(10, 0, hub=500), spec(16, 1), (make_job(env, dense, 16, rows=64),
                                                        Ext(fanout=12, seed=new_seed(rng)))],
        "weighted": [spec(9, 0, hub=300, op=OP_WSUM), spec(5, 1, op=OP_WSUM),
                     (make_job(env, dense, 16, rows=64, op=OP_WSUM),
                      Ext(fanout=12, seed=new_seed(rng)))],
        "cached": [spec(20, 0, hub=64, bypass=0), spec(64, 1, bypass=0),
                   (make_job(env, dense, 16, rows=64, bypass=0),
                    Ext(fanout=12, seed=new_seed(rng)))],
    }
    jobs = []
    for label, specs in batches.items():
        jobs += await counter_batch(env, label, specs, problems)
    problems += model_problems(jobs)
    problems.done("DS-5")


# reset under sampled traffic

@cocotb.test()
async def test_reset_under_sampling(dut):
    env = await bring_up(dut, rings=(0, 1, 2, 3), budget=400_000)
    problems = Problems()
    kept = []
    for ring in range(4):
        for k in range(2):
            desc, ext = small_sampled(env, nodes=30, row_len=64, fanout=32, hub=600,
                                      op=OP_WSUM if k else 0, rows=128)
            post_sampled(env, ring, desc, ext)
            kept.append((desc, ext))
        await env.doorbell(ring)
    await ClockCycles(dut.clk, 700)
    sampler_busy = any(p.outstanding for p in env.read_ports)
    await env.reset()

    # an access in the first cycle after the release
    value = await env.read(REG_ID)
    if value != 0x41425847:
        problems.append(f"ID read {value:#x} straight after reset")
    if await env.read(REG_CPL_PROD) != 0 or not await env.read(REG_STATUS) & 2:
        problems.append("completion ring or STATUS not at reset values")
    for ring in range(4):
        head = await ring_head(env, ring)
        if head:
            problems.append(f"ring {ring} RING_HEAD {head} after reset")
    if not sampler_busy:
        problems.append("no read in flight when reset was asserted")

    # the same jobs again after reset give the model's bits
    env.jobs.clear()
    env.submitted.clear()
    await env.setup_completion(6)
    await env.setup_ring(0, size_log2=5, priority=1)
    jobs = [post_sampled(env, 0, fresh_output(env, d), e) for d, e in kept[:3]]
    await env.doorbell(0)
    await finish(env, len(jobs), problems)
    await drain(env, problems)
    problems += model_problems(jobs)
    problems.done("reset under sampling")


# a sampled job short enough for a netlist

@cocotb.test()
async def test_sampled_short_job(dut):
    """Six nodes around fanout 4 on 8-element FP32 rows: two nodes pick 4 of more, one
    takes all of exactly 4, two take fewer and one has none."""
    env = await bring_up(dut)
    problems = Problems()
    fanout = 4
    values = [7, 2, 0, 4, 11, 3]
    desc = make_job(env, degrees(values), 8, rows=24)
    job = post_sampled(env, 0, desc, Ext(sample=1, fanout=fanout, seed=0x2F6B1D09C4E8A357))
    picked = [len(p) for _, _, _, p, _ in job.independent.node_picks]
    stimulus(picked == [min(d, fanout) for d in values], f"picks per node {picked}")
    start = env.cycles.now
    await env.doorbell(0)
    await finish(env, 1, problems)
    await drain(env, problems)
    problems += desc_read_problems(env, [job])
    exact_desc_reads(env, problems)
    problems.run(env.check_bursts)
    problems += feature_read_problems(env, [job], Counter())
    problems += model_problems([job])
    log(dut, f"sampled short job: {sum(picked)} picks of {sum(values)} edges, "
             f"{env.cycles.now - start} cycles from the doorbell, {env.cycles.now} in all")
    problems.done("sampled short job")
