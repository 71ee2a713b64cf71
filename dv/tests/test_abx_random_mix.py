import bisect
import os
from collections import Counter

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import bursts_of, pick_identities, predicted_counters
from abx_model.check import U32, bf16_reference, csr, int_sum_reference, reduceat_maxmin
from abx_model.desc import (ERR_ABORT, ERR_DESC_FETCH, IN_BF16, IN_FP32, IN_INT8, LINE,
                            OP_MAX, OP_MEAN, OP_MIN, OP_SAMPLE, OP_WSUM, OUT_BF16, OUT_FP32,
                            OUT_INT32, STATUS_ABORTED, STATUS_INVALID, STATUS_OK)
from abx_tb import Latency, TestFailure, bring_up, seed_from_env
from abx_tb.env import (FILL, REG_ABORT, REG_CTRL, REG_ERR_EDGE, REG_ERR_INFO, REG_ERR_NODE,
                        REG_ERR_RING_INDEX, REG_IRQ_STATUS, REG_RING, REG_SPLIT, RING_CTRL,
                        RING_HEAD, RING_STRIDE)
from abx_tb.random_faults import (Faults, abort_delay, empty_region, prefix_problems,
                                  rows_fully_written, tally, truncated)
from abx_tb.random_job import FORMATS, OPS, Coverage, RandomJobs, describe, split_threshold
from abx_tb.sampling import pick_reads

SPLIT_VALUES = (0, 64, 128, 192, 320, 2048)
TINY = {OUT_FP32: 2.0**-149, OUT_BF16: 2.0**-133}
RELATIVE = {OUT_FP32: 2.0**-24, OUT_BF16: 2.0**-8}
OVERFLOW = {OUT_FP32: 2.0**128 * (1 - 2.0**-25), OUT_BF16: 2.0**128 * (1 - 2.0**-9)}


def log(dut, text):
    dut._log.info("%s", text)
    print(text, flush=True)


# independent checks

def gathered(env, desc, info):
    """Distinct feature rows of a job (float64 or int64) and each edge's position among them."""
    indices = info["indices"]
    distinct, position = np.unique(indices, return_inverse=True)
    dtype = {IN_FP32: "<u4", IN_BF16: "<u2", IN_INT8: "i1"}[desc.in_fmt]
    rows = np.stack([np.frombuffer(env.memory.read(desc.feat_base + int(i) * desc.feat_stride,
                                                   desc.row_bytes), dtype) for i in distinct]) \
        if len(distinct) else np.zeros((0, desc.row_len), dtype)
    if desc.in_fmt == IN_INT8:
        return rows.astype(np.int64), position
    bits = rows.astype(np.uint32) << (16 if desc.in_fmt == IN_BF16 else 0)
    return bits.view(np.float32), position


def written(env, desc):
    dtype = {OUT_FP32: "<u4", OUT_BF16: "<u2", OUT_INT32: "<i4"}[desc.out_fmt]
    size = desc.out_row_bytes
    raw = b"".join(env.memory.read(desc.out_base + n * desc.out_stride, size)
                   for n in range(desc.node_first, desc.node_first + desc.node_count))
    return np.frombuffer(raw, dtype).reshape(desc.node_count, desc.row_len)


def as_values(codes, out_fmt):
    if out_fmt == OUT_BF16:
        return codes.astype(np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
    if out_fmt == OUT_FP32:
        with np.errstate(invalid="ignore"):
            return codes.astype(np.uint32).view(np.float32).astype(np.float64)
    return codes.astype(np.float64)


def fixed_weights(bits, wfrac):
    w = np.asarray(bits, np.uint32).view(np.float32).astype(np.float64)
    with np.errstate(invalid="ignore"):
        fixed = np.clip(np.rint(w * 2.0**wfrac), -32768, 32767)
    return np.where(np.isnan(w), 0, fixed).astype(np.int64)


def scaled_problems(out, value, desc, degree):
    """Rows of an exactly scaled result rounded once: within one ulp, infinity past the
    format's largest value."""
    values = as_values(out, desc.out_fmt)
    relative = RELATIVE[desc.out_fmt] * (2 if desc.op == OP_MEAN else 1)
    big = np.abs(value) >= OVERFLOW[desc.out_fmt]
    with np.errstate(invalid="ignore"):
        inf_wrong = big & ~(np.isinf(values) & (np.sign(values) == np.sign(value)))
        error = np.abs(values - value)
    near = ~big & (error <= relative * np.abs(value) + TINY[desc.out_fmt])
    bad = (inf_wrong | (~big & ~near)) & (degree > 0)
    if bad.any():
        node, lane = np.argwhere(bad)[0]
        return [f"node {desc.node_first + node} lane {lane}: {values[node, lane]!r}, "
                f"exact {value[node, lane]!r}"]
    return []


def check_int8(env, desc, info, out, degree):
    table, position = gathered(env, desc, info)
    indptr = info["indptr"]
    if desc.op in (OP_MAX, OP_MIN):
        exact = np.zeros((desc.node_count, desc.row_len), np.int64)
        rows = table[position]
        for n in np.flatnonzero(degree[:, 0]):
            part = rows[indptr[n]:indptr[n + 1]]
            exact[n] = part.max(axis=0) if desc.op == OP_MAX else part.min(axis=0)
    else:
        w16 = fixed_weights(info["weights"], desc.wfrac) if desc.op == OP_WSUM else None
        exact = int_sum_reference(indptr, position, table, w16).astype(np.int64)
    if desc.out_fmt == OUT_INT32:
        want = np.maximum(exact, 0) if desc.relu else exact
        if not np.array_equal(out.astype(np.int64), want):
            node = int(np.flatnonzero((out != want).any(axis=1))[0])
            return [f"node {desc.node_first + node}: INT32 row differs from NumPy int32"], "int32 exact"
        return [], "int32 exact"
    scale = float(np.uint32(desc.int8_scale).view(np.float32))
    if not np.isfinite(scale):
        return [], "skipped, scale not finite (model only)"
    value = exact * scale * 2.0**-(desc.wfrac if desc.op == OP_WSUM else 0)
    if desc.op == OP_MEAN:
        value = value / np.maximum(degree, 1)
    if desc.relu:
        value = np.maximum(value, 0.0)
    return scaled_problems(out, value, desc, degree), "within one rounding"


def check_float(env, desc, info, out, degree):
    table, position = gathered(env, desc, info)
    indptr = info["indptr"]
    values = as_values(out, desc.out_fmt)
    canon = 0x7FC0 if desc.out_fmt == OUT_BF16 else 0x7FC00000
    if desc.op in (OP_MAX, OP_MIN):
        ref = reduceat_maxmin(indptr, table[position], desc.op == OP_MAX)
        if desc.relu:
            negative = (ref < 0) | ((ref == 0) & np.signbit(ref))
            ref = np.where(negative & ~np.isnan(ref), np.float32(0.0), ref).astype(np.float32)
        want = bf16_reference(ref) if desc.out_fmt == OUT_BF16 else ref.view(np.uint32)
        if not np.array_equal(out, want):
            node, lane = np.argwhere(out != want)[0]
            return [f"node {desc.node_first + node} lane {lane}: {int(out[node, lane]):#x}, "
                    f"NumPy reduceat {int(want[node, lane]):#x}"], "bit-exact"
        return [], "bit-exact"

    # sums against SciPy in float64, lanes with a NaN or infinity only for NaN
    finite = np.isfinite(table)
    x = np.where(finite, table, 0).astype(np.float64)
    weights = None
    node_bad = np.zeros(desc.node_count, bool)
    node_nan = np.zeros(desc.node_count, bool)
    if desc.op == OP_WSUM:
        w = np.asarray(info["weights"], np.uint32).view(np.float32).astype(np.float64)
        per_edge_bad = ~np.isfinite(w)
        edge_node = np.repeat(np.arange(desc.node_count), np.diff(indptr))
        node_bad[edge_node[per_edge_bad]] = True
        node_nan[edge_node[np.isnan(w)]] = True
        weights = np.where(per_edge_bad, 0.0, w)
    columns = len(table)
    ones = csr(indptr, position, columns)
    lane_bad = (ones @ (~finite).astype(np.float64) > 0) | node_bad[:, None]
    lane_nan = (ones @ np.isnan(table).astype(np.float64) > 0) | node_nan[:, None]
    a = csr(indptr, position, columns, weights)
    exact = a @ x
    absolute = None if weights is None else np.abs(weights)
    magnitude = csr(indptr, position, columns, absolute) @ np.abs(x)
    terms = degree if weights is not None else np.maximum(degree - 1, 0)
    relative = RELATIVE[desc.out_fmt]
    got = values
    if desc.op == OP_MEAN:
        got = values * degree
        relative *= 2
    if desc.relu:
        exact = np.maximum(exact, 0.0)
    bound = (terms * U32 * (1 + U32) ** (degree + 1) * magnitude + relative * np.abs(got)
             + (degree + 1) * TINY[desc.out_fmt] * np.maximum(degree, 1))
    with np.errstate(invalid="ignore"):
        ratio = np.where(lane_bad | (degree == 0), 0.0, np.abs(got - exact) / bound)
    problems = []
    if ratio.max(initial=0.0) > 1.0 or np.isnan(ratio).any():
        node, lane = np.argwhere(~(ratio <= 1.0))[0]
        problems.append(f"node {desc.node_first + node} lane {lane}: {values[node, lane]!r}, "
                        f"SciPy {exact[node, lane]!r}, {ratio[node, lane]:.3g} of the bound")
    nan_wrong = lane_nan & (degree > 0) & (out != canon)
    if nan_wrong.any():
        node, lane = np.argwhere(nan_wrong)[0]
        problems.append(f"node {desc.node_first + node} lane {lane}: NaN input gave "
                        f"{int(out[node, lane]):#x}")
    return problems, f"worst {ratio.max(initial=0.0):.3f} of the bound"


def check_sample(env, desc, info):
    """SAMPLE rows bit for bit against the independent sampler's lists, padded with
    0xFFFFFFFF to K words."""
    size = desc.out_row_bytes
    raw = b"".join(env.memory.read(desc.out_base + n * desc.out_stride, size)
                   for n in range(desc.node_first, desc.node_first + desc.node_count))
    out = np.frombuffer(raw, "<u4").reshape(desc.node_count, desc.fanout)
    want = np.full_like(out, 0xFFFFFFFF)
    indptr = info["indptr"]
    for n in range(desc.node_count):
        picked = info["indices"][indptr[n]:indptr[n + 1]]
        want[n, :len(picked)] = picked
    if not np.array_equal(out, want):
        node = int(np.flatnonzero((out != want).any(axis=1))[0])
        return [f"node {desc.node_first + node}: row {[hex(int(w)) for w in out[node][:8]]}, "
                f"sampler {[hex(int(w)) for w in want[node][:8]]}"], "bit-exact picks"
    return [], "bit-exact picks"


def independent_check(env, job, info, desc=None):
    """Written rows against NumPy and SciPy; returns (problems, what was compared)."""
    desc = job.desc if desc is None else desc
    if not desc.node_count:
        return [], "no rows"
    if desc.sample_job:
        return check_sample(env, desc, info)
    out = written(env, desc)
    degree = np.diff(info["indptr"]).astype(np.int64)[:, None]
    zero_rows = (degree[:, 0] == 0) & (out != 0).any(axis=1)
    problems = [f"node {desc.node_first + n}: degree 0 gave a nonzero row"
                for n in np.flatnonzero(zero_rows)[:1]]
    if desc.in_fmt == IN_INT8:
        more, how = check_int8(env, desc, info, out, degree)
    else:
        more, how = check_float(env, desc, info, out, degree.astype(np.float64))
    return problems + more, how


# whole-batch checks

def region_of(job):
    d = job.desc
    start = d.out_base + d.node_first * d.out_stride
    return start // LINE * LINE, -(-(start + d.node_count * d.out_stride) // LINE) * LINE


def burst_problems(env, jobs, first_entry, loose=()):
    """Bursts of every job against the model's. Jobs in loose stopped early, so their bursts
    are not predicted and may only touch the lines of their own rows."""
    base, size_log2 = env.cpl
    want = Counter()
    for job in jobs:
        if job not in loose:
            for burst in bursts_of(job.result):
                want[(burst.addr, tuple(s for _, s in burst.beats))] += 1
    got = Counter()
    for entry in env.out_mem.log[first_entry:]:
        if base <= entry["addr"] < base + (64 << size_log2):
            continue
        got[(entry["addr"], tuple(s for _, _, s in entry["lines"]))] += 1
    if got == want:
        return []
    extra, missing = got - want, want - got
    if loose:
        regions = [region_of(job) for job in loose]
        extra = Counter({key: n for key, n in extra.items()
                         if not any(lo <= key[0] < hi for lo, hi in regions)})
    if not extra and not missing:
        return []
    return [f"row bursts differ from the model: extra {[(hex(a), len(s)) for a, s in sorted(extra)][:4]}, "
            f"missing {[(hex(a), len(s)) for a, s in sorted(missing)][:4]}"]


def desc_problems(env, jobs, before, loose=(), required_only=False):
    """Descriptor-port reads against the model. In a fault batch only the reads of the jobs
    outside loose are required, because a failed job can read ahead and an abort can cut a
    descriptor fetch that is then repeated. The pick lines of sampled jobs are read at least
    once, as often as the sampler needs."""
    want = Counter()
    picks = Counter()
    for job in jobs:
        if job in loose:
            continue
        want.update(job.result.slot_reads)
        want.update(job.result.desc_lines)
        picks.update(job.result.pick_lines)
    got = env.desc_mem.addresses - before
    if picks and not required_only:
        return pick_reads(got, want, picks)[1]
    if got == want:
        return []
    if required_only:
        missing = want + picks - got
        if not missing:
            return []
        return [f"descriptor-port reads missing: {[hex(a) for a in sorted(missing)][:4]}"]
    return [f"descriptor-port reads differ from the model: extra "
            f"{[hex(a) for a in sorted(got - want)][:4]}, missing "
            f"{[hex(a) for a in sorted(want - got)][:4]}"]


def stream_read_problems(env, jobs, before, infos):
    """(problems, count, pick count) of the batch's index and weight line reads: each line of
    a stream at most once. The arrays of sampled jobs are read by the sampler, which may read
    a line again, and their reads are counted apart."""
    ranges, pick_ranges = [], []
    for job in jobs:
        d, info = job.desc, infos[id(job)]
        if d.node_count and info["edges"]:
            first, last = info["edge_first"], info["edge_first"] + info["edges"]
            bases = [d.col_base] + ([d.weight_base] if d.op == OP_WSUM else [])
            (pick_ranges if d.sampled else ranges).extend(
                ((b + 4 * first) // LINE * LINE, b + 4 * last) for b in bases)
    got = env.desc_mem.addresses - before
    reads = {a: n for a, n in got.items() if any(lo <= a < hi for lo, hi in ranges)}
    picks = sum(n for a, n in got.items() if any(lo <= a < hi for lo, hi in pick_ranges))
    twice = [hex(a) for a, n in reads.items() if n > 1]
    problems = [f"index or weight lines read more than once: {twice[:4]}"] if twice else []
    return problems, sum(reads.values()), picks


def feature_problems(env, jobs, before, cache_kb, loose=()):
    """Bypassed line requests are read exactly once each. Any further read is a line that a
    cached job requested, or a line of the table of a job in loose, which can read ahead of
    the edge where it stopped."""
    got = env.feat_mem[0].addresses + env.feat_mem[1].addresses - before
    direct, cached = Counter(), Counter()
    for job in jobs:
        if job not in loose:
            (direct if job.desc.bypass or not cache_kb else cached).update(job.result.feature_lines)
    tables = [(j.desc.feat_base, j.desc.feat_base + LINE * j.desc.feat_lines) for j in loose]
    missing = direct - got
    extra = got - direct
    problems = []
    if missing:
        problems.append(f"{sum(missing.values())} bypassed line requests not read, e.g. "
                        f"{[hex(a) for a in list(missing)[:3]]}")
    stray = [a for a in extra if a not in cached and not any(lo <= a < hi for lo, hi in tables)]
    if stray:
        problems.append(f"{len(stray)} feature lines read that no job requested, e.g. "
                        f"{[hex(a) for a in stray[:3]]}")
    if not loose and sum(extra.values()) > sum(cached.values()):
        problems.append(f"{sum(extra.values())} reads for {sum(cached.values())} cached line requests")
    return problems


def counter_problems(got, jobs, cache_kb, ports, beats_seen, loose=(), stream_reads=None,
                     pick_line_reads=None, aborted=()):
    """Counters against the model and the identities. Jobs in loose leave EDGES, PF_N, PF_DELTA
    and the cache's line requests open, ROWS then counts the rows that the records report, and
    PF_A + PF_B must equal the index and weight line reads seen. The pick counts are exact
    unless a job was aborted."""
    # a job that failed its check adds to no counter
    want = predicted_counters([j.result for j in jobs
                               if j in loose or j.result.record.status != STATUS_INVALID])
    names = ("EDGES", "ROWS", "PF_N", "PICKS", "PICK_REPLACE", "PICK_LOOKUP")
    if loose:
        want["ROWS"] = sum(j.record.rows_written for j in jobs)
        names = ("ROWS",) + (() if aborted else ("PICKS", "PICK_REPLACE", "PICK_LOOKUP"))
    problems = [f"{name} {got[name]}, model {want[name]}" for name in names
                if got[name] != want[name]]
    direct = sum(len(j.result.feature_lines) for j in jobs if j.desc.bypass or not cache_kb)
    cached = sum(len(j.result.feature_lines) for j in jobs if not (j.desc.bypass or not cache_kb))
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    checks = [
        ("FEAT_BEATS0 + FEAT_BEATS1 = R beats seen", beats == beats_seen),
        ("FEAT_BEATS1 = 0 with one port", ports == 2 or got["FEAT_BEATS1"] == 0),
        ("hits + misses + merges <= lookups",
         got["CACHE_HIT"] + got["CACHE_MISS"] + got["CACHE_MERGE"] <= got["CACHE_LOOKUP"]),
        ("beats = misses + bypass reads", beats == got["CACHE_MISS"] + got["CACHE_BYPASS"]),
        ("PF_M = PF_MD + PF_MF", got["PF_M"] == got["PF_MD"] + got["PF_MF"]),
        ("PF_MD = PF_A", got["PF_MD"] == got["PF_A"]),
        ("PF_MF = PF_ALPHA", got["PF_MF"] == got["PF_ALPHA"]),
        ("PF_MP = PF_B", got["PF_MP"] == got["PF_B"]),
        ("PF_D + PF_DELTA = PF_B", got["PF_D"] + got["PF_DELTA"] == got["PF_B"]),
        ("PF_N >= PF_M", got["PF_N"] >= got["PF_M"]),
        ("PF_P >= PF_B + PF_BETA", got["PF_P"] >= got["PF_B"] + got["PF_BETA"]),
        ("TREE_BUSY <= ACTIVE", got["TREE_BUSY"] <= got["ACTIVE"]),
        ("INDEX_STALL <= ACTIVE", got["INDEX_STALL"] <= got["ACTIVE"]),
    ]
    if loose:
        checks.append((f"PF_A + PF_B = {stream_reads} index and weight line reads",
                       got["PF_A"] + got["PF_B"] == stream_reads))
    else:
        checks += [
            ("PF_DELTA = 0", got["PF_DELTA"] == 0),
            ("CACHE_LOOKUP = cached line requests", got["CACHE_LOOKUP"] == cached),
            ("CACHE_BYPASS = bypassed line requests" if not cached else
             "CACHE_BYPASS >= bypassed line requests",
             got["CACHE_BYPASS"] == direct if not cached else got["CACHE_BYPASS"] >= direct),
            ("PF_A + PF_B = PF_N", got["PF_A"] + got["PF_B"] == want["PF_N"]),
        ]
    failed = [name for name, ok in checks if not ok]
    failed += pick_identities(got, pick_line_reads)
    if failed:
        problems.append(f"counter checks fail: {', '.join(failed)} (counters "
                        f"{', '.join(f'{k}={v}' for k, v in got.items() if v)})")
    return problems


def pick_kinds(rng, count):
    """(in_fmt, op) pairs for a batch, every format and op drawn at least once where the
    batch is long enough."""
    pairs = [(f, op) for f in FORMATS for op in OPS]
    while True:
        chosen = [pairs[i] for i in rng.permutation(len(pairs))[:min(count, len(pairs))]]
        chosen += [pairs[i] for i in rng.integers(0, len(pairs), max(0, count - len(pairs)))]
        if count < 5 or ({op for _, op in chosen} == set(OPS) and {f for f, _ in chosen} == set(FORMATS)):
            return [chosen[i] for i in rng.permutation(count)]


def drawn_jobs(gen, rng, count):
    """((descriptor, info), ring) of a batch's jobs in draw order, a SAMPLE job following one
    now and then. A SAMPLE job's ring comes from its own generator."""
    for in_fmt, op in pick_kinds(rng, count):
        yield gen.draw(op=op, in_fmt=in_fmt), int(rng.integers(0, 4))
        extra = gen.sample_job()
        if extra is not None:
            yield extra, int(gen.sample_rng.integers(0, 4))


async def run_batch(env, gen, rng, count, cache_kb, ports, coverage, number, only=None, faults=None,
                    priorities=None):
    dut = env.dut
    value = int(rng.choice(SPLIT_VALUES)) | int(rng.integers(0, 64))
    await env.write(REG_SPLIT, value)
    readback = await env.read(REG_SPLIT)
    problems = []
    if readback != value & ~0x3F:
        problems.append(f"SPLIT wrote {value:#x}, read {readback:#x}")
    gen.threshold = split_threshold(value)
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)

    desc_before = Counter(env.desc_mem.addresses)
    feat_before = env.feat_mem[0].addresses + env.feat_mem[1].addresses
    beats_before = sum(p.r_bursts for p in env.feat_mem)
    log_first = len(env.out_mem.log)

    jobs, infos = [], {}
    kinds = {}
    rings_used = set()
    lines = nodes = edges = 0
    for position, ((desc, info), ring) in enumerate(drawn_jobs(gen, rng, count)):
        kind, fetch_error, note = None, False, ""
        drawn = desc
        if faults is not None and not info.get("invalid"):
            kind, desc, fetch_error, note = faults.draw(desc, info)
        if only is not None and (number, position) not in only:
            log(dut, f"batch {number} job {position} drawn and left out: {describe(desc, info)}")
            continue
        job = env.post(ring, desc, fetch_error=fetch_error)
        if fetch_error:
            faults.fault_lines.update(job.fault_slots)
        jobs.append(job)
        infos[id(job)] = info
        kinds[id(job)] = kind
        rings_used.add(ring)
        coverage.add(drawn, info)
        lines += len(job.result.feature_lines)
        nodes += info["nodes"]
        edges += info["edges"]
        log(dut, f"batch {number} ring {ring} index {job.index}: {describe(desc, info)}"
            f"{f' FAULT {kind}: {note}' if kind else ''}")

    abort_ring = None
    estimate = 12 * lines + 40 * nodes + 4 * edges
    if faults is not None and rings_used and faults.rng.random() < 0.6:
        abort_ring = int(faults.rng.choice(sorted(rings_used)))
        delay = abort_delay(faults.rng, estimate // 16)
    log(dut, f"batch {number}: SPLIT {value:#x} (threshold {gen.threshold}), {len(jobs)} jobs, "
        f"{nodes} nodes, {edges} edges, {lines} feature line requests, rings {sorted(rings_used)}"
        f"{'' if faults is None else ', fault batch'}"
        f"{'' if abort_ring is None else f', abort of ring {abort_ring} {delay} cycles after the doorbells'}")

    # the watchdog allows each batch its own share of cycles
    env.cycle_budget = env.cycles.now + 40_000 + estimate
    for ring in rng.permutation(4):
        if int(ring) in rings_used:
            await env.doorbell(int(ring))

    abort_cycle = None
    cut_candidates = []
    if abort_ring is not None:
        env.cycle_budget += delay
        await ClockCycles(dut.clk, delay)
        await env.write(REG_ABORT, 1 << abort_ring)
        abort_cycle = env.cycles.now
        while await env.read(REG_ABORT) >> abort_ring & 1:
            if env.cycles.now > env.cycle_budget:
                raise TestFailure(f"watchdog: ABORT bit {abort_ring} still set at cycle {env.cycles.now}")
            await ClockCycles(dut.clk, 50)
        # jobs of the ring from RING_HEAD on were not dispatched before the abort, so they
        # run in full once the ring is enabled again
        head = await env.read(REG_RING + RING_STRIDE * abort_ring + RING_HEAD)
        ring_jobs = [j for j in jobs if j.ring == abort_ring]
        size = 1 << env.rings[abort_ring]["size"]
        taken = (head - ring_jobs[0].index) % size if ring_jobs else 0
        cut_candidates = [j for j in ring_jobs if (j.index - ring_jobs[0].index) % size < taken]
        log(dut, f"batch {number}: abort written at cycle {abort_cycle}, bit clear by "
            f"{env.cycles.now}, RING_HEAD {head}")
        # the descriptors left in the ring run once it is enabled again
        await env.write(REG_RING + RING_STRIDE * abort_ring + RING_CTRL,
                        1 | priorities[abort_ring] << 4)

    records = await env.wait_records(len(jobs))
    aborted, loose = [], []
    for record in records:
        job = env.match(record)
        on_aborted_ring = job in cut_candidates
        # a failed job that meets the abort reports ERROR or ABORTED, and either way its rows
        # stop where the abort cut them
        if on_aborted_ring and (record.status == STATUS_ABORTED or
                                record.status != STATUS_OK and job.result.record.status != STATUS_OK):
            aborted.append(job)
            loose.append(job)
            continue
        if job.result.record.status != STATUS_OK and not infos[id(job)].get("invalid"):
            loose.append(job)
        try:
            env.check_record(job)
        except TestFailure as failure:
            problems.append(str(failure))
    for job in jobs:
        info = infos[id(job)]
        if job in aborted:
            found = aborted_problems(env, job, abort_cycle, kinds[id(job)])
            problems += [f"aborted job {job.desc.job_id}: {p}" for p in found]
            rows = job.record.rows_written if not found else 0
            log(dut, f"batch {number} job {job.desc.job_id}: cut by the abort with status "
                f"{job.record.status} and {rows} rows written"
                f"{', FAILED' if found else ''}")
            desc, part = truncated(job.desc, info, rows)
        elif ((kinds[id(job)] in ("desc_fetch", "desc_check") or info.get("invalid"))
              and job.result.record.status != STATUS_OK):
            found = empty_region(env, job.desc, info, FILL)
            problems += [f"job {job.desc.job_id}: {p}" for p in found]
            continue
        else:
            try:
                env.check_rows(job)
            except TestFailure as failure:
                problems.append(str(failure))
            desc, part = job.desc, info
            if job.result.record.status != STATUS_OK:
                desc, part = truncated(job.desc, info, len(job.result.row_order))
        found, how = independent_check(env, job, part, desc)
        problems += [f"job {job.desc.job_id} against NumPy/SciPy: {p}" for p in found]
        log(dut, f"batch {number} job {job.desc.job_id}: independent check {how}"
            f"{', FAILED' if found else ''}")

    irq = await env.read(REG_IRQ_STATUS)
    if faults is None:
        want_irq = (int(any(j.desc.irq_en for j in jobs))
                    | 2 * int(any(j.record.status != STATUS_OK for j in jobs)))
    else:
        want_irq = (int(any(j.desc.irq_en and j.record.err != ERR_DESC_FETCH for j in jobs))
                    | 2 * int(any(j.record.status != STATUS_OK for j in jobs))
                    | 8 * int(any(j.record.err == ERR_DESC_FETCH for j in jobs)))
    if irq != want_irq:
        problems.append(f"IRQ_STATUS {irq:#x}, expected {want_irq:#x}")
    await env.write(REG_IRQ_STATUS, irq)
    if faults is not None or any(r.status != STATUS_OK for r in records):
        problems += await error_register_problems(env, records)

    await env.drain(max_cycles=40_000)
    problems += burst_problems(env, jobs, log_first, loose)
    problems += desc_problems(env, jobs, before=desc_before, loose=loose,
                              required_only=faults is not None)
    problems += feature_problems(env, jobs, feat_before, cache_kb, loose)
    stream_reads = None
    found, batch_stream_reads, batch_pick_reads = stream_read_problems(env, jobs, desc_before, infos)
    if faults is not None:
        stream_reads = batch_stream_reads
        problems += found
    got = await env.counters()
    got.update(await env.pick_counters())
    beats_seen = sum(p.r_bursts for p in env.feat_mem) - beats_before
    problems += counter_problems(got, jobs, cache_kb, ports, beats_seen, loose, stream_reads,
                                 batch_pick_reads, aborted)
    if faults is not None:
        faults.clear()
    log(dut, f"batch {number}: {env.cycles.now} cycles, counters "
        f"{ {k: v for k, v in got.items() if v} }")
    failing = sum(1 for j in jobs if j.record.status != STATUS_OK)
    sampled = [(j.desc.replace, j.desc.fanout) for j in jobs
               if j.desc.op == OP_SAMPLE and kinds[id(j)] is None and j not in aborted
               and j.result.record.status == STATUS_OK and infos[id(j)]["picks"]]
    return (problems, len(jobs), nodes, edges, failing, len(aborted),
            [k for k in kinds.values() if k], sampled)


def sample_shortfall(sampled, least):
    """What the valid SAMPLE jobs with picks of a run lack against the number required. Two
    or more must also hold both modes and two fanouts."""
    missing = []
    if len(sampled) < least:
        missing.append(f"{len(sampled)} valid SAMPLE jobs, {least} required")
    if least >= 2:
        modes = {replace for replace, _ in sampled}
        if modes != {0, 1}:
            missing.append("SAMPLE jobs " + ("of one mode only" if modes else "of neither mode"))
        if len({fanout for _, fanout in sampled}) < 2:
            missing.append("SAMPLE jobs of fewer than two fanouts")
    return missing


def sample_tally(sampled):
    by_mode = [sorted(fanout for replace, fanout in sampled if replace == mode) for mode in (0, 1)]
    return (f"{len(sampled)}, without replacement K {by_mode[0] or 'none'}, "
            f"with replacement K {by_mode[1] or 'none'}")


def aborted_problems(env, job, abort_cycle, kind):
    """A record cut by the abort, ABORTED or the job's own error: its fields, rows_written
    against the rows written, the rows a prefix of the model's, and no burst of the job later
    than 64 cycles after the abort."""
    rec, d = job.record, job.desc
    problems = []
    fields = (rec.job_id, rec.ring, rec.ring_index, rec.status, rec.err, rec.node, rec.edge)
    if rec.status == STATUS_ABORTED:
        job_id = 0 if kind == "desc_fetch" else d.job_id
        want = (job_id, job.ring, job.index, STATUS_ABORTED, ERR_ABORT, 0, 0)
    else:
        model = job.result.record
        want = (model.job_id, model.ring, model.ring_index, model.status, model.err, model.node,
                model.edge)
    if fields != want:
        problems.append(f"record {rec}, expected fields {want}")
    rows = rows_fully_written(env, job)
    if rec.rows_written != rows or rows > len(job.result.row_order):
        problems.append(f"rows_written {rec.rows_written}, rows fully written {rows}, model rows "
                        f"{len(job.result.row_order)}")
    problems += prefix_problems(env, job, rows, FILL)
    starts = sorted(d.out_base + node * d.out_stride for node in job.result.row_order)
    late = 0
    for entry in env.out_mem.log:
        if env.out_mem.started(entry) <= abort_cycle + 64:
            continue
        for addr, _, strobe in entry["lines"]:
            hit = False
            for i in range(64):
                if strobe >> i & 1:
                    k = bisect.bisect_right(starts, addr + i) - 1
                    if k >= 0 and addr + i < starts[k] + d.out_row_bytes:
                        hit = True
                        break
            if hit:
                late += 1
                break
    if late:
        problems.append(f"{late} bursts with its rows started more than 64 cycles after the abort")
    return problems


async def error_register_problems(env, records):
    """ERR_INFO and the registers beside it hold the batch's first record with status other
    than OK, or nothing; valid is cleared for the next batch."""
    info = await env.read(REG_ERR_INFO)
    first = next((r for r in records if r.status != STATUS_OK), None)
    problems = []
    if first is None:
        if info & 1:
            problems.append(f"ERR_INFO {info:#x} valid with every record OK")
        return problems
    expect = 1 | first.ring << 1 | first.status << 4 | first.err << 8 | first.job_id << 16
    regs = (await env.read(REG_ERR_RING_INDEX), await env.read(REG_ERR_NODE),
            await env.read(REG_ERR_EDGE))
    if info != expect or regs != (first.ring_index, first.node, first.edge):
        problems.append(f"error registers {info:#x} {regs}, first failing record {first}")
    await env.write(REG_ERR_INFO, 1)
    return problems


@cocotb.test()
async def test_random_mix(dut):
    """Constrained-random legal jobs over every descriptor field, on four rings with random
    priorities, latency and pauses, checked against the model and NumPy/SciPy."""
    seed = seed_from_env()
    count = int(os.environ.get("ABX_RANDOM_JOBS", "6"))
    # replays chosen jobs of a run, as batch.position pairs, with the run's draws unchanged
    only = os.environ.get("ABX_RANDOM_ONLY")
    only = None if not only else {tuple(int(v) for v in item.split(".")) for item in only.split(",")}
    batches = int(os.environ.get("ABX_RANDOM_BATCHES", "2"))
    # share of batches that also draw failing jobs and an abort, from a generator of their own
    fault_odds = float(os.environ.get("ABX_RANDOM_FAULTS", "0"))
    # share of extended jobs, half of them or more sampled; 0 gives the draws without extension
    ext_odds = float(os.environ.get("ABX_RANDOM_EXT", "0.45"))
    # odds of a SAMPLE job after each job, one seventh of ext_odds unless given
    sample_odds = os.environ.get("ABX_RANDOM_SAMPLE")
    sample_odds = float(sample_odds) if sample_odds else None
    # valid SAMPLE jobs with picks that the run must post
    sample_least = int(os.environ.get("ABX_RANDOM_SAMPLE_MIN", "0"))
    fault_rng = np.random.default_rng([seed, 0x66])
    rng = np.random.default_rng([seed, 0x61])
    low = int(rng.integers(1, 30))
    high = int(rng.integers(low + 20, 240))
    pause = float(rng.uniform(0.02, 0.3))
    write_high = int(rng.integers(5, 80))
    env = await bring_up(dut, seed=seed, rings=(), budget=100_000,
                         latency=Latency(low=low, high=high, seed=seed), pause=pause,
                         write_latency=Latency(low=1, high=write_high, seed=seed + 99))
    priorities = [int(p) for p in rng.integers(0, 4, 4)]
    for ring in range(4):
        await env.setup_ring(ring, size_log2=5, priority=priorities[ring])
    cache_kb = int(dut.CACHE_KB.value)
    ports = int(dut.FEAT_PORTS.value)
    log(dut, f"random mix: seed {seed}, {batches} batches of {count} jobs, read latency {low} to "
        f"{high} cycles, write latency 1 to {write_high}, pause odds {pause:.2f} on every channel, "
        f"ring priorities {priorities}, CACHE_KB {cache_kb}, FEAT_PORTS {ports}, DEST_SLOTS "
        f"{int(dut.DEST_SLOTS.value)}, FEAT_OUTSTANDING {int(dut.FEAT_OUTSTANDING.value)}"
        f"{f', fault batch odds {fault_odds}' if fault_odds else ''}, extended job odds {ext_odds}"
        f"{f', SAMPLE job odds {sample_odds}' if sample_odds is not None else ''}"
        f"{f', at least {sample_least} valid SAMPLE jobs' if sample_least else ''}")

    gen = RandomJobs(env, rng, ext_odds=ext_odds, sample_odds=sample_odds)
    coverage = Coverage()
    problems = []
    totals = [0, 0, 0, 0, 0]
    fault_kinds = []
    sampled = []
    for number in range(batches):
        faults = None
        if fault_odds and fault_rng.random() < fault_odds:
            faults = Faults(env, gen, fault_rng)
        found, *counts, kinds, valid = await run_batch(env, gen, rng, count, cache_kb, ports,
                                                       coverage, number, only, faults, priorities)
        problems += [f"batch {number}: {p}" for p in found]
        totals = [a + b for a, b in zip(totals, counts)]
        fault_kinds += kinds
        sampled += valid

    log(dut, f"random mix seed {seed}: {totals[0]} jobs, {totals[1]} nodes, {totals[2]} edges, "
        f"{env.cycles.now} cycles, {len(problems)} problems"
        f"{f', {totals[3]} failing jobs, {totals[4]} aborts' if fault_odds else ''}")
    for line in coverage.lines():
        log(dut, f"drawn {line}")
    if fault_odds:
        log(dut, f"drawn faults: {tally(fault_kinds)}")
    log(dut, f"drawn valid SAMPLE jobs: {sample_tally(sampled)}")
    problems = [f"stimulus: {text}" for text in sample_shortfall(sampled, sample_least)] + problems
    for problem in problems:
        log(dut, f"problem: {problem}")
    if problems:
        raise TestFailure(f"seed {seed}: " + "; ".join(problems[:12]))
