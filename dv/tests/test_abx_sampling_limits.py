from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model.desc import IN_BF16, IN_FP32, OP_MEAN, OP_SUM, OP_WSUM, OUT_BF16
from abx_tb import graphs
from abx_tb.env import COUNTERS, REG_COUNTER
from abx_tb.feeder import JobFeeder
from abx_tb.jobs import degrees, make_job
from test_abx_sample_jobs import (all_counters, check_sample_job, desc_read_problems,
                                  expected_picks, graph_table, model_sample_problems,
                                  pick_counter_problems, post_sample, sample_spec)
from test_abx_sampling import (CNT_PICK_REPLACE, CNT_PICKS, Ext, Problems, check_record, drain,
                               log, new_seed, post_sampled, stimulus, wait_records)
from test_abx_sampling_rates import check_jobs
from test_abx_usecases import start

WINDOW = 2_000
DEPTH = 3
TABLE_ROWS = 1_024
ROW_LEN = 16

# ceilings stated for the sampler's output: two picks per beat and one beat per cycle,
# and one pick per beat for a weighted sum
PICK_CEILING = 2.0
WEIGHTED_PICK_CEILING = 1.0

MEASURED = {"EDGES": COUNTERS.index("EDGES"), "ROWS": COUNTERS.index("ROWS"),
            "PICKS": CNT_PICKS, "PICK_REPLACE": CNT_PICK_REPLACE}


def start_feeder(env, post, check):
    return JobFeeder(env, post, DEPTH, check=check, wait=lambda count: wait_records(env, count))


async def snapshot(env):
    """Low words of the measured counters, each with the cycle at which its read returned."""
    return {name: (await env.read(REG_COUNTER + 8 * index), env.cycles.now)
            for name, index in MEASURED.items()}


def rates(first, last):
    return {name: ((last[name][0] - first[name][0]) % (1 << 32))
            / (last[name][1] - first[name][1]) for name in MEASURED}


def block_bound(runs):
    """Picks per cycle if the generator's one block per cycle were the only limit. runs holds
    (d' of each node) per job, and a node of d' picks takes ceil(d'/2) blocks, a run of
    degree-0 nodes and a job end one each."""
    picks = blocks = 0
    for counts in runs:
        counts = np.asarray(counts)
        picks += int(counts.sum())
        blocks += int(np.sum((counts[counts > 0] + 1) // 2)) + 1
        zero = counts == 0
        blocks += int(np.sum(zero[1:] & ~zero[:-1])) + int(zero[:1].sum())
    return picks / blocks if blocks else 0.0


def report(dut, name, figures, bound, blocks, problems):
    """Print the case's MEASURE line and hold its picks per cycle to the stated ceiling. An
    unsampled case has no ceiling, and its edges stand in the picks' place."""
    log(dut, f"{name}: {figures['EDGES']:.4f} picks or edges passed on, {figures['PICKS']:.4f} "
             f"formed, {figures['PICK_REPLACE']:.4f} Floyd replacements and "
             f"{figures['ROWS']:.4f} rows per cycle over {WINDOW} cycles, ceiling {bound}, one "
             f"block per cycle would give {blocks:.4f}")
    print(f"MEASURE {name} picks_per_cycle={figures['EDGES']:.4f} "
          f"rows_per_cycle={figures['ROWS']:.4f} formed_per_cycle={figures['PICKS']:.4f} "
          f"replaced_per_cycle={figures['PICK_REPLACE']:.4f} window={WINDOW} ceiling={bound} "
          f"block_bound={blocks:.4f}")
    if bound is not None and figures["EDGES"] > bound:
        problems.append(f"{name}: {figures['EDGES']:.4f} picks per cycle passed on, above the "
                        f"ceiling of {bound}")


async def measure(env, feeder):
    await feeder.first_done(20_000)
    first = await snapshot(env)
    await ClockCycles(env.dut.clk, WINDOW)
    last = await snapshot(env)
    return rates(first, last)


# sampled aggregation over one cached table of short rows

class ShortTable:
    """A table of 1,024 16-element BF16 rows that every job reads through the cache. One
    unsampled job reads every row before the first window, so that the rows hit and the
    feature path is not the limit."""

    def __init__(self, env):
        self.env = env
        self.codes = graphs.random_features(TABLE_ROWS, ROW_LEN, IN_BF16, env.rng)
        self.table = make_job(env, degrees([1]), ROW_LEN, indices=[0], rows=TABLE_ROWS,
                              codes=self.codes, in_fmt=IN_BF16, out_fmt=OUT_BF16, bypass=0)

    def job(self, values, op):
        env = self.env
        indptr, indices = graphs.from_degrees(values, TABLE_ROWS, env.rng)
        spec = make_job(env, indptr, ROW_LEN, indices=indices, rows=TABLE_ROWS,
                        codes=self.codes[:8], in_fmt=IN_BF16, out_fmt=OUT_BF16, op=op, bypass=0)
        return spec.copy(feat_base=self.table.feat_base, feat_rows=self.table.feat_rows,
                         feat_lines=self.table.feat_lines)

    async def warm(self, problems):
        env = self.env
        indptr = degrees(np.full(TABLE_ROWS // 16, 16))
        spec = make_job(env, indptr, ROW_LEN, indices=env.rng.permutation(TABLE_ROWS),
                        rows=TABLE_ROWS, codes=self.codes[:8], in_fmt=IN_BF16,
                        out_fmt=OUT_BF16, bypass=0)
        job = env.post(0, spec.copy(feat_base=self.table.feat_base,
                                    feat_rows=self.table.feat_rows,
                                    feat_lines=self.table.feat_lines))
        await env.doorbell(0)
        for record in await wait_records(env, 1):
            env.match(record)
        problems.run(check_record, job)
        problems.run(env.check_rows, job)


AGGREGATION_CASES = [
    # name, op, fanout (0 for unsampled), nodes per job, degree draw
    ("mean_k10_poisson4", OP_MEAN, 10, 200, lambda rng, n: rng.poisson(4, n)),
    ("sum_k10_poisson4", OP_SUM, 10, 200, lambda rng, n: rng.poisson(4, n)),
    ("unsampled_sum_poisson4", OP_SUM, 0, 300, lambda rng, n: rng.poisson(4, n)),
    ("unsampled_mean_poisson4", OP_MEAN, 0, 240, lambda rng, n: rng.poisson(4, n)),
    ("sum_k10_degree11_13", OP_SUM, 10, 140, lambda rng, n: rng.integers(11, 14, n)),
    ("weighted_sum_k10_poisson16", OP_WSUM, 10, 70, lambda rng, n: rng.poisson(16, n)),
]


@cocotb.test()
async def test_sampled_aggregation_limits(dut):
    """Sampled means and sums at degrees below and just above the fanout, the same sums and
    means unsampled, and a weighted sum, over short rows that hit in the cache, each measured
    over its own window."""
    env = await start(dut, budget=200_000)
    problems = Problems()
    table = ShortTable(env)
    await table.warm(problems)
    for name, op, fanout, nodes, draw in AGGREGATION_CASES:
        def post(_, op=op, fanout=fanout, nodes=nodes, draw=draw):
            desc = table.job(draw(env.rng, nodes), op)
            if not fanout:
                return env.post(0, desc)
            ext = Ext(sample=1, fanout=fanout, seed=new_seed(env.rng))
            return post_sampled(env, 0, desc, ext)

        feeder = start_feeder(env, post, lambda job: problems.run(check_record, job))
        figures = await measure(env, feeder)
        jobs = await feeder.finish()
        if fanout:
            runs = [np.diff(job.graph["indptr"]) for job in jobs]
            bound = WEIGHTED_PICK_CEILING if op == OP_WSUM else PICK_CEILING
            report(dut, name, figures, bound, block_bound(runs), problems)
        else:
            report(dut, name, figures, None, 0.0, problems)
        if name == "sum_k10_degree11_13":
            stimulus(figures["PICK_REPLACE"] > 0, "no Floyd replacement in the window")
        await check_jobs(env, jobs, problems, name)
    problems.done("sampled aggregation limits")


# SAMPLE jobs

SAMPLE_CASES = [
    # name, fanout, nodes per job, degree draw
    ("sample_k1_poisson16", 1, 360, lambda rng, n: rng.poisson(16, n)),
    ("sample_k10_poisson16", 10, 140, lambda rng, n: rng.poisson(16, n)),
    ("sample_k64_degree65_80", 64, 20, lambda rng, n: rng.integers(65, 81, n)),
    ("sample_k10_degree0", 10, 540, lambda rng, n: np.zeros(n, np.int64)),
]


@cocotb.test()
async def test_sample_job_limits(dut):
    """SAMPLE jobs of fanouts 1, 10 and 64 and of degree-0 nodes alone: picks and rows
    written per cycle, every row against the reference sampler and the model."""
    env = await start(dut, budget=200_000)
    problems = Problems()
    before = Counter(env.desc_mem.addresses)
    every = []
    for name, fanout, nodes, draw in SAMPLE_CASES:
        base = graph_table(env, draw(env.rng, nodes), rows=256, in_fmt=IN_FP32)

        def post(_, base=base, fanout=fanout):
            job = post_sample(env, 0, sample_spec(env, base, fanout))
            problems.extend(model_sample_problems(job))
            return job

        feeder = start_feeder(env, post, lambda job: check_sample_job(env, job, problems))
        figures = await measure(env, feeder)
        jobs = await feeder.finish()
        runs = [[len(positions) for _, _, _, positions in job.reference.nodes] for job in jobs]
        report(dut, name, figures, PICK_CEILING, block_bound(runs), problems)
        every += jobs

    await drain(env, problems)
    problems.run(env.check_bursts)
    found, reads = desc_read_problems(env, every, before)
    problems += found
    got = await all_counters(env)
    problems += pick_counter_problems(got, every, reads)
    wanted = {"EDGES": expected_picks(every)["PICKS"],
              "ROWS": sum(job.desc.node_count for job in every)}
    for name, value in wanted.items():
        if got[name] != value:
            problems.append(f"{name} {got[name]}, expected {value}")
    seen = sum(sum(port.addresses.values()) for port in env.feat_mem)
    if seen:
        problems.append(f"{seen} feature reads for SAMPLE jobs alone")
    log(dut, f"sample job limits: {len(every)} jobs, {wanted['ROWS']} rows, "
             f"{wanted['EDGES']} picks, {env.cycles.now} cycles")
    problems.done("SAMPLE job limits")
