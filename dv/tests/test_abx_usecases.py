import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import fp, predicted_counters
from abx_model.check import (bf16_reference, bf16_to_fp32_reference, csr, int_sum_reference,
                             reduceat_maxmin)
from abx_model.desc import IN_BF16, IN_INT8, OP_MAX, OP_SUM, OP_WSUM, OUT_BF16, OUT_FP32, OUT_INT32
from abx_tb import Latency, TestFailure, bring_up, graphs
from abx_tb.env import COUNTERS, REG_COUNTER, REG_CTRL, REG_SPLIT, REG_STATUS
from abx_tb.feeder import JobFeeder
from abx_tb.jobs import degrees, make_job
from test_abx_random_mix import (as_values, feature_problems, fixed_weights, independent_check,
                                 written)

WINDOW = 20_000
LATENCY = 150


async def start(dut, budget):
    """Throughput bring-up: fixed memory latency and no pauses on any channel."""
    return await bring_up(dut, budget=budget, latency=Latency(fixed=LATENCY), pause=0.0,
                          lite_pause=0.0)


async def clear_counters(env):
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)


async def sample(env, name):
    """Low word of a counter and the cycle at which the read returned."""
    value = await env.read(REG_COUNTER + 8 * COUNTERS.index(name))
    return value, env.cycles.now


def rate(first, last):
    return ((last[0] - first[0]) % (1 << 32)) / (last[1] - first[1]), last[1] - first[1]


def report(dut, name, figure, value, window, target, above=True):
    relation = "at least" if above else "below"
    verdict = "meets" if (value >= target if above else value < target) else "MISSES"
    dut._log.info("%s: %s %.4f over %d cycles, requirement %s %s, %s", name, figure, value, window,
                  relation, target, verdict)
    print(f"USECASE {name} {figure}={value:.4f} window={window} target={target}")
    return value >= target if above else value < target


async def finish_checks(env, jobs):
    """Rows against the model, then the read, burst and descriptor monitors."""
    for job in jobs:
        env.check_rows(job)
    await env.drain(max_cycles=40_000)
    if all(j.desc.bypass for j in env.submitted):
        env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()


def scipy_checks(env, jobs, graphs_of, name):
    """Every written row against SciPy float64 sums within the FP32 summation bound."""
    problems = []
    rows = 0
    for job in jobs:
        found, how = independent_check(env, job, graphs_of[job.desc.job_id])
        problems += [f"job {job.desc.job_id} against SciPy: {p}" for p in found]
        rows += job.desc.node_count
        env.dut._log.info("%s: job %d, %d rows against SciPy, %s", name, job.desc.job_id,
                          job.desc.node_count, how)
    if problems:
        raise TestFailure(f"{name}: " + "; ".join(problems))
    env.dut._log.info("%s: %d rows of %d jobs within the SciPy bound", name, rows, len(jobs))


async def use_case_1(dut, bypass):
    name = "use_case_1_" + ("bypass" if bypass else "cached")
    env = await start(dut, budget=400_000)

    # uniform graph, BF16 rows of 128 elements (four lines per edge), a fresh table per job
    graphs_of = {}

    def make(_):
        indptr, indices = graphs.uniform(160, 16, 16_384, env.rng)
        desc = make_job(env, indptr, 128, indices=indices, rows=16_384, in_fmt=IN_BF16,
                        out_fmt=OUT_BF16, bypass=bypass)
        graphs_of[desc.job_id] = dict(indptr=indptr, indices=indices, weights=None)
        return desc

    feeder = JobFeeder.from_descriptors(env, make, depth=2)
    ports = env.feat_mem
    while sum(p.r_bursts for p in ports) < 2_000:
        await env.wait_cycles(100)
        if env.cycles.now > 50_000:
            raise TestFailure("feature reads did not start")
    first = sum(p.r_bursts for p in ports)
    await ClockCycles(dut.clk, WINDOW)
    beats = sum(p.r_bursts for p in ports) - first
    met = report(dut, name, "beats_per_cycle", beats / WINDOW, WINDOW, 1.8)

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    scipy_checks(env, jobs, graphs_of, name)
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    total = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    dut._log.info("%s: %d jobs, %d line requests, %d feature beats, cache %s", name, len(jobs), lines,
                  total, {k: v for k, v in got.items() if k.startswith("CACHE")})
    if total != sum(p.r_bursts for p in ports):
        raise TestFailure(f"FEAT_BEATS {total} differ from the {sum(p.r_bursts for p in ports)} "
                          f"beats seen on the ports")
    if bypass and (total != lines or got["CACHE_BYPASS"] != lines):
        raise TestFailure(f"bypassed jobs: {total} beats, {got['CACHE_BYPASS']} bypass reads, "
                          f"model {lines} line requests")
    if not bypass and (got["CACHE_LOOKUP"] != lines or total != got["CACHE_MISS"] + got["CACHE_BYPASS"]):
        raise TestFailure(f"cached jobs: {got['CACHE_LOOKUP']} lookups for {lines} line requests, "
                          f"{total} beats for {got['CACHE_MISS']} misses and {got['CACHE_BYPASS']} "
                          f"bypass reads")
    if not met:
        raise TestFailure(f"{name}: {beats / WINDOW:.4f} feature read beats per cycle, "
                          f"requirement at least 1.8")


@cocotb.test()
async def test_use_case_1_bf16_bypass(dut):
    await use_case_1(dut, bypass=1)


@cocotb.test()
async def test_use_case_1_bf16_cached(dut):
    """The same traffic through the feature cache, cold after reset."""
    await use_case_1(dut, bypass=0)


def signed_zero_rows(rows, rng):
    """BF16 rows of +0, -0, negative values and a rare NaN, so that many maxima are zeros."""
    pool = np.array([0x0000, 0x8000, 0x8000, 0xBF80, 0xC020, 0x8001, 0xFFC1], np.uint32)
    weights = np.array([0.3, 0.3, 0.0, 0.2, 0.16, 0.02, 0.02])
    return rng.choice(pool, (rows, 16), p=weights / weights.sum()).astype(np.uint32)


class PoolingTable:
    """One shared table of 16-element BF16 rows (1,024 rows, 32 KB, unless given), its first
    256 rows rich in zeros and NaNs, and jobs of 300 nodes that max-pool over it through the
    cache."""

    def __init__(self, env, rows=1_024):
        self.env = env
        self.rows = rows
        self.codes = graphs.random_features(self.rows, 16, IN_BF16, env.rng, special=0.03)
        self.codes[:256] = signed_zero_rows(256, env.rng)
        self.table = make_job(env, degrees([1]), 16, indices=[0], rows=self.rows, codes=self.codes,
                              in_fmt=IN_BF16, out_fmt=OUT_BF16, op=OP_MAX, bypass=0)
        self.graphs_of = {}

    def job(self, indptr, indices, zeros=True):
        env = self.env
        zero_nodes = env.rng.random(len(indptr) - 1) < (0.15 if zeros else 0.0)
        for node in np.flatnonzero(zero_nodes):
            indices[indptr[node]:indptr[node + 1]] %= 256
        spec = make_job(env, indptr, 16, indices=indices, rows=self.rows, codes=self.codes[:8],
                        in_fmt=IN_BF16, out_fmt=OUT_BF16, op=OP_MAX, bypass=0)
        spec = spec.copy(feat_base=self.table.feat_base, feat_rows=self.table.feat_rows,
                         feat_lines=self.table.feat_lines)
        self.graphs_of[spec.job_id] = (indptr, indices)
        return spec

    def check(self, jobs, name):
        """Model and hardware against NumPy maximum.reduceat with the NaN and signed-zero rules."""
        features = bf16_to_fp32_reference(self.codes)
        nan_lanes = negative_zero_lanes = 0
        for job in jobs:
            indptr, indices = self.graphs_of[job.desc.job_id]
            want = bf16_reference(reduceat_maxmin(indptr, features[indices], True))
            nodes = len(indptr) - 1
            model = np.frombuffer(b"".join(job.result.rows[n] for n in range(nodes)), "<u2")
            d = job.desc
            raw = self.env.memory.read(d.out_base, nodes * d.out_stride)
            hardware = np.frombuffer(raw, "<u2").reshape(nodes, -1)[:, :16].reshape(-1)
            if not np.array_equal(model, want.reshape(-1)):
                bad = int(np.flatnonzero(model != want.reshape(-1))[0])
                raise TestFailure(f"job {d.job_id}: model differs from NumPy reduceat at element "
                                  f"{bad}: {model[bad]:#06x} against {want.reshape(-1)[bad]:#06x}")
            if not np.array_equal(hardware, want.reshape(-1)):
                bad = int(np.flatnonzero(hardware != want.reshape(-1))[0])
                raise TestFailure(f"job {d.job_id}: output differs from NumPy reduceat at element {bad}")
            nan_lanes += int(np.sum(want == 0x7FC0))
            negative_zero_lanes += int(np.sum(want == 0x8000))
        self.env.dut._log.info("%s: %d jobs checked against reduceat, %d NaN lanes and %d lanes "
                               "of -0", name, len(jobs), nan_lanes, negative_zero_lanes)


@cocotb.test()
async def test_use_case_2_max_pooling(dut):
    env = await start(dut, budget=400_000)
    await clear_counters(env)
    pool = PoolingTable(env)

    def make(_):
        indptr, indices = graphs.uniform(300, 16, pool.rows, env.rng)
        return pool.job(indptr, indices)

    # the window opens with the first record, once the hot set is in the cache
    feeder = JobFeeder.from_descriptors(env, make, depth=3)
    while feeder.done < 1:
        await env.wait_cycles(50)
    first = await sample(env, "EDGES")
    await ClockCycles(dut.clk, WINDOW)
    last = await sample(env, "EDGES")
    value, window = rate(first, last)
    met = report(dut, "use_case_2_max_pooling", "edges_per_cycle", value, window, 3.5)

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    pool.check(jobs, "use_case_2_max_pooling")

    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    edges = sum(j.result.edges for j in jobs)
    dut._log.info("use_case_2_max_pooling: counters %s",
                  {k: v for k, v in got.items() if k.startswith(("CACHE", "FEAT", "EDGES"))})
    if got["EDGES"] != edges or got["CACHE_LOOKUP"] != lines:
        raise TestFailure(f"EDGES {got['EDGES']} and CACHE_LOOKUP {got['CACHE_LOOKUP']}, model "
                          f"{edges} edges and {lines} line requests")
    if not met:
        raise TestFailure(f"use case 2: {value:.4f} edges per cycle, requirement at least 3.5")


POOLING_WINDOW = 6_000


@cocotb.test()
async def test_max_pooling_low_degrees(dut):
    """Use case 2's traffic at average degree 8 and at degree 5, where nodes leave short-row
    groups partly empty. The edge rates are printed and not held to a target."""
    env = await start(dut, budget=400_000)
    pool = PoolingTable(env)
    cases = {
        "max_pooling_degree_8": lambda: graphs.uniform(300, 8, pool.rows, env.rng),
        "max_pooling_degree_5": lambda: graphs.from_degrees(np.full(300, 5), pool.rows, env.rng),
    }
    figures = {}
    for name, draw in cases.items():
        feeder = JobFeeder.from_descriptors(env, lambda _: pool.job(*draw()), depth=3)
        while feeder.done < 1:
            await env.wait_cycles(50)
        first = {c: await sample(env, c) for c in ("EDGES", "TREE_BUSY", "INDEX_STALL")}
        await ClockCycles(dut.clk, POOLING_WINDOW)
        last = {c: await sample(env, c) for c in ("EDGES", "TREE_BUSY", "INDEX_STALL")}
        figures[name], window = rate(first["EDGES"], last["EDGES"])
        dut._log.info("%s: %.4f edges per cycle over %d cycles (reported only), tree busy %.3f "
                      "and index stalls %.3f of cycles", name, figures[name], window,
                      rate(first["TREE_BUSY"], last["TREE_BUSY"])[0],
                      rate(first["INDEX_STALL"], last["INDEX_STALL"])[0])
        print(f"MEASURE {name} edges_per_cycle={figures[name]:.4f} window={window}")
        jobs = await feeder.finish()
        await finish_checks(env, jobs)
        pool.check(jobs, name)


async def max_pooling_rate(dut, name, draw):
    """Use case 2's traffic over a 64 KB table whose every row is read into the cache before
    the feeder starts, held to 3.5 edges per cycle over a 20,000-cycle window."""
    env = await start(dut, budget=400_000)
    pool = PoolingTable(env, rows=2_048)

    # warm-up job reading every row once
    order = env.rng.permutation(pool.rows)
    warm = await env.run_jobs([pool.job(degrees(np.full(pool.rows // 8, 8)), order, zeros=False)])
    await clear_counters(env)

    feeder = JobFeeder.from_descriptors(env, lambda _: pool.job(*draw(env, pool)), depth=3)
    await feeder.first_done(50_000)
    names = ("EDGES", "TREE_BUSY", "INDEX_STALL", "CACHE_MISS")
    first = {c: await sample(env, c) for c in names}
    await ClockCycles(dut.clk, WINDOW)
    last = {c: await sample(env, c) for c in names}
    value, window = rate(first["EDGES"], last["EDGES"])
    dut._log.info("%s: tree busy %.3f, index stalls %.4f and misses %.4f of cycles", name,
                  *(rate(first[c], last[c])[0] for c in names[1:]))
    print(f"MEASURE {name} index_stall={rate(first['INDEX_STALL'], last['INDEX_STALL'])[0]:.4f} "
          f"window={window}")
    met = report(dut, name, "edges_per_cycle", value, window, 3.5)

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    pool.check(warm + jobs, name)
    got = await env.counters()
    edges = sum(j.result.edges for j in jobs)
    if got["EDGES"] != edges:
        raise TestFailure(f"EDGES {got['EDGES']}, model {edges}")
    if not met:
        raise TestFailure(f"{name}: {value:.4f} edges per cycle, requirement at least 3.5")


@cocotb.test()
async def test_max_pooling_degree_5(dut):
    await max_pooling_rate(dut, "max_pooling_degree_5",
                           lambda env, pool: graphs.from_degrees(np.full(300, 5), pool.rows, env.rng))


@cocotb.test()
async def test_max_pooling_degree_8(dut):
    """Poisson degrees of mean 8."""
    await max_pooling_rate(dut, "max_pooling_degree_8",
                           lambda env, pool: graphs.uniform(300, 8, pool.rows, env.rng))


async def disable_port1(env):
    await env.write(REG_CTRL, 0)
    while (await env.read(REG_STATUS)) & 1:
        await env.wait_cycles(10)


@cocotb.test()
async def test_use_case_3_rmat_cached(dut):
    """Cached sum jobs of 80 nodes drawn at random from one R-MAT graph of 2^14 nodes and
    16 edges per node, over one table of 128-element BF16 rows (4 MB), on port 0 alone."""
    env = await start(dut, budget=400_000)
    await disable_port1(env)
    await clear_counters(env)

    nodes = 1 << 14
    indptr, indices = graphs.rmat(14, 16 * nodes, env.rng)
    codes = graphs.random_features(nodes, 128, IN_BF16, env.rng)
    table = make_job(env, degrees([1]), 128, indices=[0], rows=nodes, codes=codes,
                     in_fmt=IN_BF16, bypass=0)
    degree = np.diff(indptr)

    def make(_):
        picked = env.rng.choice(nodes, 80, replace=False)
        neighbors = np.concatenate([indices[indptr[n]:indptr[n + 1]] for n in picked])
        spec = make_job(env, degrees(degree[picked]), 128, indices=neighbors, rows=nodes,
                        codes=codes[:8], in_fmt=IN_BF16, out_fmt=OUT_FP32, bypass=0)
        return spec.copy(feat_base=table.feat_base, feat_rows=table.feat_rows,
                         feat_lines=table.feat_lines)

    feeder = JobFeeder.from_descriptors(env, make, depth=2)
    while env.feat_mem[0].r_bursts < 2_000:
        await env.wait_cycles(100)
        feeder.raise_failure()
        if env.cycles.now > 50_000:
            raise TestFailure("feature reads did not start")
    names = ("TREE_BUSY", "EDGES", "FEAT_BEATS0", "CACHE_HIT")
    first = {c: await sample(env, c) for c in names}
    await ClockCycles(dut.clk, WINDOW)
    last = {c: await sample(env, c) for c in names}
    value, window = rate(first["TREE_BUSY"], last["TREE_BUSY"])
    edges, beats, hits = (rate(first[c], last[c])[0] for c in names[1:])
    dut._log.info("use_case_3_rmat_cached: %.4f edges, %.4f feature beats and %.4f hits per "
                  "cycle", edges, beats, hits)
    print(f"MEASURE use_case_3_rmat_cached edges_per_cycle={edges:.4f} beats_per_cycle="
          f"{beats:.4f} hits_per_cycle={hits:.4f} window={window}")
    met = report(dut, "use_case_3_rmat_cached", "tree_busy", value, window, 0.85)

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    if env.feat_mem[1].ar_count:
        raise TestFailure(f"{env.feat_mem[1].ar_count} reads on feature port 1 while it was disabled")
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    if got["CACHE_LOOKUP"] != lines:
        raise TestFailure(f"CACHE_LOOKUP {got['CACHE_LOOKUP']}, model {lines} line requests")
    dut._log.info("use_case_3_rmat_cached: %d jobs, %d edges, largest degree of the graph %d",
                  len(jobs), sum(j.result.edges for j in jobs), int(degree.max()))
    if not met:
        raise TestFailure(f"use case 3 cached: tree busy {value:.4f} of cycles, requirement at "
                          f"least 0.85")


@cocotb.test()
async def test_use_case_3_rmat_one_port(dut):
    env = await start(dut, budget=400_000)
    await env.write(REG_CTRL, 0)
    while (await env.read(REG_STATUS)) & 1:
        await env.wait_cycles(10)
    await env.write(REG_SPLIT, 64)
    await clear_counters(env)

    # R-MAT graphs of 512 nodes, 128-element BF16 rows; node 0 is a hub over the threshold
    kept = {}

    def make(i):
        indptr, indices = graphs.rmat(9, 1_500, env.rng)
        codes = graphs.random_features(512, 128, IN_BF16, env.rng)
        if i == 0:
            kept.update(indptr=indptr, indices=indices, codes=codes)
        return make_job(env, indptr, 128, indices=indices, rows=512, codes=codes, in_fmt=IN_BF16,
                        out_fmt=OUT_FP32)

    feeder = JobFeeder.from_descriptors(env, make, depth=2)
    while env.feat_mem[0].r_bursts < 2_000:
        await env.wait_cycles(100)
        if env.cycles.now > 50_000:
            raise TestFailure("feature reads did not start")
    first = await sample(env, "TREE_BUSY")
    await ClockCycles(dut.clk, WINDOW)
    last = await sample(env, "TREE_BUSY")
    value, window = rate(first, last)
    met = report(dut, "use_case_3_rmat_one_port", "tree_busy", value, window, 0.85)

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    if env.feat_mem[1].ar_count:
        raise TestFailure(f"{env.feat_mem[1].ar_count} reads on feature port 1 while it was disabled")

    # the first graph's leading nodes again, unsplit
    indptr = kept["indptr"]
    count = 16
    hub = int(np.max(np.diff(indptr[:count + 1])))
    if hub <= 64 or hub > 2048:
        raise TestFailure(f"largest degree of the first {count} nodes is {hub}, not split at 64 "
                          f"and whole at 2,048")
    await env.write(REG_SPLIT, 2048)
    unsplit = make_job(env, indptr, 128, indices=kept["indices"], rows=512, codes=kept["codes"],
                       in_fmt=IN_BF16, out_fmt=OUT_FP32, place={"node_count": count})
    await env.run_jobs([unsplit])
    split = jobs[0].desc
    a = env.memory.read(split.out_base, count * split.out_stride)
    b = env.memory.read(unsplit.out_base, count * unsplit.out_stride)
    if a != b:
        raise TestFailure("hub rows split at 64 edges differ from the unsplit run")
    dut._log.info("use_case_3_rmat_one_port: hub of %d edges in %d segments has the unsplit bits",
                  hub, -(-hub // 64))
    if not met:
        raise TestFailure(f"use case 3: tree busy {value:.4f} of cycles, requirement at least 0.85")


def identities(got, want):
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    return [
        ("PF_M = PF_MD + PF_MF", got["PF_M"] == got["PF_MD"] + got["PF_MF"]),
        ("PF_MD = PF_A", got["PF_MD"] == got["PF_A"]),
        ("PF_MF = PF_ALPHA", got["PF_MF"] == got["PF_ALPHA"]),
        ("PF_MP = PF_B", got["PF_MP"] == got["PF_B"]),
        ("PF_A + PF_B = PF_N", got["PF_A"] + got["PF_B"] == want["PF_N"]),
        ("PF_D + PF_DELTA = PF_B", got["PF_D"] + got["PF_DELTA"] == got["PF_B"]),
        ("PF_DELTA = 0", got["PF_DELTA"] == 0),
        ("PF_N >= PF_M", got["PF_N"] >= got["PF_M"]),
        ("PF_P >= PF_B + PF_BETA", got["PF_P"] >= got["PF_B"] + got["PF_BETA"]),
        ("hits + misses + merges <= lookups",
         got["CACHE_HIT"] + got["CACHE_MISS"] + got["CACHE_MERGE"] <= got["CACHE_LOOKUP"]),
        ("beats = misses + bypass reads", beats == got["CACHE_MISS"] + got["CACHE_BYPASS"]),
        ("TREE_BUSY <= ACTIVE", got["TREE_BUSY"] <= got["ACTIVE"]),
        ("INDEX_STALL <= ACTIVE", got["INDEX_STALL"] <= got["ACTIVE"]),
    ]


def counter_problems(got, jobs, bypass_lines=None, cached_lines=None):
    want = predicted_counters([j.result for j in jobs])
    problems = [f"{name} {got[name]}, model {want[name]}" for name in ("EDGES", "ROWS", "PF_N")
                if got[name] != want[name]]
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    if bypass_lines is not None and (beats != bypass_lines or got["CACHE_BYPASS"] != bypass_lines):
        problems.append(f"feature beats {beats} and bypass reads {got['CACHE_BYPASS']}, model "
                        f"{bypass_lines}")
    if cached_lines is not None and got["CACHE_LOOKUP"] != cached_lines:
        problems.append(f"CACHE_LOOKUP {got['CACHE_LOOKUP']}, model {cached_lines}")
    problems += [name for name, ok in identities(got, want) if not ok]
    return problems


@cocotb.test()
async def test_use_case_6_counters(dut):
    env = await start(dut, budget=400_000)
    problems = []

    # directed bypassed jobs: degree 0 runs, a hub, repeated neighbors, a weighted sum
    await clear_counters(env)
    repeated = np.full(40, 5)
    repeated[10:20] = 6
    specs = [
        make_job(env, degrees([0, 1, 2, 3, 17, 0, 0, 64, 1]), 16),
        make_job(env, degrees([5, 0, 9, 31, 2]), 64, op=OP_WSUM),
        make_job(env, degrees([12, 1, 27]), 33, indices=repeated, rows=8, op=OP_MAX),
        make_job(env, degrees([0] * 50 + [300] + [0] * 20 + [7]), 100, in_fmt=IN_BF16),
        make_job(env, degrees([]), 8),
    ]
    jobs = await env.run_jobs(specs, defer=True)
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    problems += [f"bypassed jobs: {p}" for p in counter_problems(got, jobs, bypass_lines=lines)]
    dut._log.info("use_case_6 bypassed directed jobs: %s", got)

    # directed cached jobs
    await clear_counters(env)
    specs = [
        make_job(env, degrees([4, 0, 12, 3, 40]), 16, indices=env.rng.integers(0, 10, 59), rows=10,
                 bypass=0),
        make_job(env, degrees([6, 6, 0, 1]), 65, rows=12, op=OP_WSUM, bypass=0),
    ]
    jobs = await env.run_jobs(specs, defer=True)
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    problems += [f"cached jobs: {p}" for p in counter_problems(got, jobs, cached_lines=lines)]
    dut._log.info("use_case_6 cached directed jobs: %s", got)

    # sequential index streams over back-to-back jobs, index stalls over the window
    await clear_counters(env)

    def make(_):
        indptr, indices = graphs.uniform(200, 16, 4_096, env.rng)
        return make_job(env, indptr, 16, indices=indices, rows=4_096, in_fmt=IN_BF16,
                        out_fmt=OUT_BF16, op=OP_SUM)

    feeder = JobFeeder.from_descriptors(env, make, depth=3)
    while sum(p.r_bursts for p in env.feat_mem) < 1_000:
        await env.wait_cycles(50)
    first = await sample(env, "INDEX_STALL")
    edges_first = await sample(env, "EDGES")
    await ClockCycles(dut.clk, WINDOW)
    last = await sample(env, "INDEX_STALL")
    edges_last = await sample(env, "EDGES")
    value, window = rate(first, last)
    dut._log.info("use_case_6: %.3f edges per cycle over the window, %d jobs posted so far",
                  rate(edges_first, edges_last)[0], len(feeder.jobs))
    met = report(dut, "use_case_6_index_stall", "index_stall", value, window, 0.01, above=False)

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    problems += [f"back-to-back jobs: {p}" for p in counter_problems(got, jobs, bypass_lines=lines)]
    dut._log.info("use_case_6 back-to-back jobs (%d): %s", len(jobs), got)
    if not met:
        problems.append(f"index stalls {value:.4f} of cycles, requirement below 0.01")
    if problems or env.deferred:
        raise TestFailure("; ".join(problems + env.deferred))


def gcn_graph(scale, edges, rng):
    """Undirected R-MAT graph with a self loop on every node, as CSR sorted by neighbor, and
    its FP32 GCN weights 1 / sqrt(d_i d_j) from the degrees with the loops. The last node
    keeps only its loop, so its weight is exactly 1."""
    indptr, indices = graphs.rmat(scale, edges, rng)
    nodes = 1 << scale
    src = np.repeat(np.arange(nodes), np.diff(indptr))
    pairs = np.concatenate([np.stack([src, indices], 1), np.stack([indices, src], 1)])
    pairs = pairs[(pairs[:, 0] != pairs[:, 1]) & (pairs != nodes - 1).all(axis=1)]
    loops = np.stack([np.arange(nodes), np.arange(nodes)], 1)
    pairs = np.unique(np.concatenate([pairs, loops]), axis=0)
    indptr = np.searchsorted(pairs[:, 0], np.arange(nodes + 1)).astype(np.int64)
    indices = pairs[:, 1].astype(np.int64)
    degree = np.diff(indptr).astype(np.float64)
    weights = (1.0 / np.sqrt(degree[pairs[:, 0]] * degree[indices])).astype(np.float32)
    return indptr, indices, weights


def quantized_features(nodes, row_len, rng):
    """Symmetric per-tensor INT8 quantization of normal features: codes and FP32 scale."""
    x = rng.standard_normal((nodes, row_len))
    scale = np.float32(np.abs(x).max() / 127)
    codes = np.clip(np.rint(x / np.float64(scale)), -127, 127).astype(np.int64)
    return codes, scale


def ulp_error(out, value, out_fmt):
    """|output - exact| in units in the last place of the exact value in the output format."""
    precision = 24 if out_fmt == OUT_FP32 else 8
    magnitude = np.abs(value)
    exponent = np.floor(np.log2(np.where(magnitude > 0, magnitude, 2.0**-126)))
    ulp = np.exp2(np.maximum(exponent, -126) - (precision - 1))
    return np.abs(as_values(out, out_fmt) - value) / ulp


class GcnCase:
    """One graph and feature table, run once per output format."""

    def __init__(self, env, row_len, scale, edges, wfrac, bypass):
        self.row_len = row_len
        self.wfrac = wfrac
        self.indptr, self.indices, self.weights = gcn_graph(scale, edges, env.rng)
        self.codes, self.scale = quantized_features(1 << scale, row_len, env.rng)
        self.bypass = bypass
        self.weight_bits = fp.bits32(self.weights)

    def job(self, env, out_fmt):
        return make_job(env, self.indptr, self.row_len, indices=self.indices,
                        rows=len(self.codes), codes=self.codes, weights=self.weight_bits,
                        op=OP_WSUM, in_fmt=IN_INT8, out_fmt=out_fmt, wfrac=self.wfrac,
                        int8_scale=int(fp.bits32(self.scale)), bypass=self.bypass)

    def describe(self):
        degree = np.diff(self.indptr)
        w16 = fixed_weights(self.weight_bits, self.wfrac)
        return (f"R={self.row_len}, {len(degree)} nodes, {len(self.indices)} edges with loops, "
                f"degree {degree.min()} to {degree.max()} (mean {degree.mean():.1f}), wfrac "
                f"{self.wfrac}, int8_scale {float(self.scale):.6g}, {int(np.sum(w16 == 32767))} "
                f"weights saturated")

    def check(self, env, job):
        """NumPy against the written rows: INT32 sums exact, the scaled rows within 1 ulp of
        the float64 value, and the fixed-point weights within their rounding of the FP32
        GCN sum. Returns the problems, the worst error in ulps and, for scaled rows, the
        median distance in ulps from the value with the FP32 weights unrounded."""
        desc = job.desc
        info = dict(indptr=self.indptr, indices=self.indices, weights=self.weight_bits)
        problems, how = independent_check(env, job, info)
        out = written(env, desc)
        w16 = fixed_weights(self.weight_bits, self.wfrac)
        exact = int_sum_reference(self.indptr, self.indices, self.codes, w16).astype(np.int64)
        worst = median = 0.0
        if desc.out_fmt == OUT_INT32:
            if not np.array_equal(out.astype(np.int64), exact):
                node, lane = np.argwhere(out != exact)[0]
                problems.append(f"node {node} lane {lane}: INT32 {int(out[node, lane])}, NumPy "
                                f"{int(exact[node, lane])}")
        else:
            value = exact * np.float64(self.scale) * 2.0**-self.wfrac
            error = ulp_error(out, value, desc.out_fmt)
            worst = float(error.max())
            if not worst <= 1.0:
                node, lane = np.unravel_index(int(np.argmax(np.nan_to_num(error, nan=np.inf))),
                                              error.shape)
                problems.append(f"node {node} lane {lane}: {as_values(out, desc.out_fmt)[node, lane]!r}, "
                                f"float64 {value[node, lane]!r}, {error[node, lane]:.3g} ulp")

        # each weight is off by at most 2^-wfrac after rounding and saturation
        gcn = csr(self.indptr, self.indices, len(self.codes), self.weights) @ self.codes
        if desc.out_fmt != OUT_INT32:
            median = float(np.median(ulp_error(out, gcn * np.float64(self.scale), desc.out_fmt)))
        spread = csr(self.indptr, self.indices, len(self.codes)) @ np.abs(self.codes)
        slack = (spread + np.abs(gcn)) * 2.0**-40
        drift = np.abs(exact * 2.0**-self.wfrac - gcn) - spread * 2.0**-self.wfrac - slack
        if (drift > 0).any():
            node, lane = np.argwhere(drift > 0)[0]
            problems.append(f"node {node} lane {lane}: fixed-point sum "
                            f"{exact[node, lane] * 2.0**-self.wfrac!r} is further than the weight "
                            f"rounding from the FP32 GCN sum {gcn[node, lane]!r}")
        return problems, how, worst, median


@cocotb.test()
async def test_use_case_4_gcn_int8(dut):
    env = await bring_up(dut, budget=300_000)
    cases = [
        GcnCase(env, 1024, 6, 160, 14, bypass=1),
        GcnCase(env, 100, 8, 900, 15, bypass=0),
        GcnCase(env, 24, 8, 900, 12, bypass=1),
    ]
    formats = {1024: (OUT_INT32, OUT_FP32), 100: (OUT_INT32, OUT_FP32),
               24: (OUT_INT32, OUT_FP32, OUT_BF16)}
    for case in cases:
        dut._log.info("use_case_4: %s", case.describe())

    # post every job on ring 0, then one doorbell
    feat_before = env.feat_mem[0].addresses + env.feat_mem[1].addresses
    jobs, case_of = [], {}
    for case in cases:
        for out_fmt in formats[case.row_len]:
            job = env.post(0, case.job(env, out_fmt))
            jobs.append(job)
            case_of[id(job)] = case
    start = env.cycles.now
    await env.doorbell(0)

    problems = []
    for record in await env.wait_records(len(jobs)):
        try:
            env.check_record(env.match(record))
        except TestFailure as failure:
            problems.append(str(failure))
    cycles = env.cycles.now - start

    # model bit for bit, then NumPy
    names = {OUT_INT32: "INT32", OUT_FP32: "FP32", OUT_BF16: "BF16"}
    for job in jobs:
        case = case_of[id(job)]
        try:
            env.check_rows(job)
        except TestFailure as failure:
            problems.append(str(failure))
        found, how, worst, median = case.check(env, job)
        label = f"R={case.row_len} {names[job.desc.out_fmt]}"
        problems += [f"{label}: {p}" for p in found]
        dut._log.info("use_case_4 %s: %d rows, independent check %s, worst %.3f ulp%s", label,
                      job.desc.node_count, how, worst, ", FAILED" if found else "")
        if job.desc.out_fmt != OUT_INT32:
            print(f"USECASE use_case_4 R={case.row_len} {names[job.desc.out_fmt]} "
                  f"worst_ulp={worst:.4f} target=1")
            print(f"MEASURE use_case_4 R={case.row_len} {names[job.desc.out_fmt]} wfrac="
                  f"{case.wfrac} median_ulp_from_fp32_weights={median:.1f}")

    await env.drain(max_cycles=40_000)
    for check in (env.check_bursts, env.check_desc_reads):
        try:
            check()
        except TestFailure as failure:
            problems.append(str(failure))
    problems += feature_problems(env, jobs, feat_before, int(dut.CACHE_KB.value))
    edges = sum(j.result.edges for j in jobs)
    dut._log.info("use_case_4: %d jobs, %d edges in %d cycles", len(jobs), edges, cycles)
    if problems:
        raise TestFailure("use case 4: " + "; ".join(problems[:12]))
