from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model.desc import IN_BF16, OP_MAX, OP_MEAN, OUT_BF16, OUT_FP32
from abx_tb import TestFailure, graphs
from abx_tb.feeder import JobFeeder
from abx_tb.jobs import degrees, make_job
from test_abx_sampling import (CNT_PICKS, Ext, Problems, RoundTrip, check_record,
                               desc_read_problems, drain, exact_desc_reads, feature_read_problems,
                               independent_rows, log, model_problems, new_seed, post_sampled,
                               read_counter, wait_records)
from test_abx_usecases import PoolingTable, clear_counters, rate, report, sample, start

WINDOW = 20_000


def sampled_feeder(env, make, depth, problems):
    """A feeder of the sampled jobs that make(index) returns as a descriptor and extension,
    each record held to the model's."""
    return JobFeeder(env, lambda index: post_sampled(env, 0, *make(index)), depth,
                     check=lambda job: problems.run(check_record, job),
                     wait=lambda count: wait_records(env, count))


async def check_jobs(env, jobs, problems, name):
    for job in jobs:
        problems.run(env.check_rows, job)
    await drain(env, problems)
    if all(j.desc.bypass for j in env.submitted):
        problems += feature_read_problems(env, env.submitted, Counter())
    problems.run(env.check_bursts)
    problems += desc_read_problems(env, env.submitted)
    exact_desc_reads(env, problems)
    problems += model_problems(jobs)
    worst = []
    for job in jobs:
        found, how = independent_rows(env, job)
        problems += [f"{name} job {job.desc.job_id} against the independent check: {p}"
                     for p in found]
        worst.append(how)
    log(env.dut, f"{name}: {len(jobs)} jobs, independent check {worst}")


@cocotb.test()
async def test_s1_graphsage_mean(dut):
    """GraphSAGE mean on R-MAT graphs of 512 nodes at average degree 16, fanout 10 without
    replacement, 128-element BF16 rows, both ports, bypass, 150-cycle memory."""
    env = await start(dut, budget=400_000)
    problems = Problems()

    def make(_):
        indptr, indices = graphs.rmat(9, 16 * 512, env.rng)
        codes = graphs.random_features(512, 128, IN_BF16, env.rng)
        desc = make_job(env, indptr, 128, indices=indices, rows=512, codes=codes, in_fmt=IN_BF16,
                        out_fmt=OUT_FP32, op=OP_MEAN, bypass=1)
        return desc, Ext(sample=1, replace=0, fanout=10, seed=new_seed(env.rng))

    feeder = sampled_feeder(env, make, 2, problems)
    ports = env.feat_mem
    while sum(p.r_bursts for p in ports) < 2_000:
        await env.wait_cycles(100)
        feeder.raise_failure()
        if env.cycles.now > 50_000:
            raise TestFailure("feature reads did not start")
    first = sum(p.r_bursts for p in ports)
    picks_first = await read_counter(env, CNT_PICKS)
    await ClockCycles(dut.clk, WINDOW)
    beats = sum(p.r_bursts for p in ports) - first
    picks = await read_counter(env, CNT_PICKS) - picks_first
    met = report(dut, "s1_graphsage_mean", "beats_per_cycle", beats / WINDOW, WINDOW, 1.8)
    log(dut, f"s1: {picks} picks in the window ({picks / WINDOW:.4f} per cycle)")

    jobs = await feeder.finish()
    await check_jobs(env, jobs, problems, "s1")
    picks_total = sum(j.independent.pick_count for j in jobs)
    degree = np.concatenate([np.diff(j.graph["indptr"]) for j in jobs])
    log(dut, f"s1: {len(jobs)} jobs, {picks_total} picks, sampled degree mean {degree.mean():.2f}")
    if not met:
        problems.append(f"S1: {beats / WINDOW:.4f} feature read beats per cycle, requirement at "
                        f"least 1.8")
    problems.done("S1")


@cocotb.test()
async def test_s2_max_pooling_replace(dut):
    """Max pooling, fanout 20 with replacement, over use case 2's table of 16-element BF16
    rows whose hot set fits the cache."""
    env = await start(dut, budget=400_000)
    await clear_counters(env)
    problems = Problems()
    pool = PoolingTable(env)

    def make(_):
        indptr, indices = graphs.uniform(300, 16, pool.rows, env.rng)
        return pool.job(indptr, indices), Ext(sample=1, replace=1, fanout=20,
                                              seed=new_seed(env.rng))

    feeder = sampled_feeder(env, make, 3, problems)
    while feeder.done < 1:
        await env.wait_cycles(50)
        feeder.raise_failure()
        if env.cycles.now > 50_000:
            raise TestFailure("no sampled job completed in 50,000 cycles")
    first = await sample(env, "EDGES")
    picks_first = await read_counter(env, CNT_PICKS)
    await ClockCycles(dut.clk, WINDOW)
    last = await sample(env, "EDGES")
    picks = await read_counter(env, CNT_PICKS) - picks_first
    value, window = rate(first, last)
    met = report(dut, "s2_max_pooling_replace", "edges_per_cycle", value, window, 1.8)
    log(dut, f"s2: {picks} picks in the window ({picks / window:.4f} per cycle)")

    jobs = await feeder.finish()
    for job in jobs:
        pool.graphs_of[job.desc.job_id] = (job.graph["indptr"], job.graph["indices"])
    await check_jobs(env, jobs, problems, "s2")
    try:
        pool.check(jobs, "s2_max_pooling_replace")
    except TestFailure as failure:
        problems.append(str(failure))
    if not met:
        problems.append(f"S2: {value:.4f} edges per cycle, requirement at least 1.8")
    problems.done("S2")


@cocotb.test()
async def test_s3_hub_picks(dut):
    """Hubs only: every node of degree 10,000 or more, fanout 25. Each pick needs a line of
    its own, so the 64 descriptor-port reads in flight bound the picks per cycle at 64 over
    the measured round trip."""
    env = await start(dut, budget=300_000)
    problems = Problems()
    hubs = 160
    values = env.rng.integers(10_000, 12_000, hubs)
    desc = make_job(env, degrees(values), 16, rows=64, in_fmt=IN_BF16, out_fmt=OUT_BF16,
                    op=OP_MAX, bypass=0)
    job = post_sampled(env, 0, desc, Ext(sample=1, fanout=25, seed=new_seed(env.rng)))
    trips = RoundTrip(env)
    await env.doorbell(0)
    while await read_counter(env, CNT_PICKS) < 300:
        await env.wait_cycles(50)
        if env.cycles.now > 30_000:
            raise TestFailure("picks did not start")
    first = (await read_counter(env, CNT_PICKS), env.cycles.now)
    await ClockCycles(dut.clk, 5_000)
    last = (await read_counter(env, CNT_PICKS), env.cycles.now)
    rate_picks = (last[0] - first[0]) / (last[1] - first[1])
    round_trip, count = trips.mean(first[1], last[1])
    trips.stop()
    if round_trip is None:
        problems.append("S3: no descriptor-port read completed in the window")
        round_trip = float("inf")
    bound = 64 / round_trip
    log(dut, f"s3: {rate_picks:.4f} picks per cycle over {last[1] - first[1]} cycles, mean "
             f"descriptor-port round trip {round_trip:.1f} cycles over {count} reads, bound "
             f"{bound:.4f}, target {0.85 * bound:.4f}")
    print(f"USECASE s3_hub_picks picks_per_cycle={rate_picks:.4f} round_trip={round_trip:.1f} "
          f"bound={bound:.4f} target={0.85 * bound:.4f}")

    for record in await wait_records(env, 1):
        env.match(record)
    problems.run(check_record, job)
    await check_jobs(env, [job], problems, "s3")
    if not rate_picks >= 0.85 * bound:
        problems.append(f"S3: {rate_picks:.4f} picks per cycle, requirement at least 0.85 x "
                        f"64 / {round_trip:.1f} = {0.85 * bound:.4f}")
    problems.done("S3")
