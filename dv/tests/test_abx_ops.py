import cocotb
import numpy as np

from abx_model import predicted_counters
from abx_model.desc import (IN_BF16, IN_FP32, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM, OUT_BF16,
                            OUT_FP32)
from abx_tb import TestFailure, bring_up, graphs
from abx_tb.env import REG_CTRL, REG_SPLIT
from abx_tb.jobs import OPS, degrees, make_job, op_job

@cocotb.test()
async def test_fp32_ops(dut):
    env = await bring_up(dut, budget=600_000)
    specs = [op_job(env, op, IN_FP32, out, r, relu)
             for op in OPS for out, r, relu in ((OUT_FP32, 8, 0), (OUT_BF16, 33, 1), (OUT_FP32, 64, 1))]
    await env.run_jobs(specs)


@cocotb.test()
async def test_bf16_ops(dut):
    env = await bring_up(dut, budget=600_000)
    specs = [op_job(env, op, IN_BF16, out, r, relu)
             for op in OPS for out, r, relu in ((OUT_BF16, 16, 0), (OUT_FP32, 128, 0), (OUT_BF16, 65, 1))]
    await env.run_jobs(specs)


@cocotb.test()
async def test_nan_and_signed_zero_short_nodes(dut):
    env = await bring_up(dut)
    pool = np.array([0x7FC00000, 0xFFC00005, 0x7F800001, 0xFF800001, 0x80000000, 0x00000000,
                     0x3F800000], np.uint32)
    codes32 = env.rng.choice(pool, (16, 16)).astype(np.uint32)
    specs = []
    for fmt, codes in ((IN_FP32, codes32), (IN_BF16, (codes32 >> 16).astype(np.uint32))):
        for op in (OP_SUM, OP_MAX, OP_MIN):
            indptr = degrees([1, 2, 1, 2, 1, 2, 0, 1])
            specs.append(make_job(env, indptr, 16, rows=16, codes=codes, op=op, in_fmt=fmt,
                                  out_fmt=OUT_FP32 if op != OP_MIN else OUT_BF16))
    await env.run_jobs(specs)


@cocotb.test()
async def test_split_hub_same_bits(dut):
    env = await bring_up(dut, budget=800_000)
    indptr = degrees([2, 1500, 1, 0, 300, 5])
    indices = env.rng.integers(0, 256, int(indptr[-1]))
    codes = graphs.random_features(256, 64, IN_FP32, env.rng)
    await env.write(REG_SPLIT, 64)
    first = make_job(env, indptr, 64, indices=indices, codes=codes, rows=256)
    short = make_job(env, indptr, 16, indices=indices, codes=codes[:, :16], rows=256, op=OP_MEAN)
    await env.run_jobs([first, short], defer=True)
    await env.write(REG_SPLIT, 2048)
    second = make_job(env, indptr, 64, indices=indices, codes=codes, rows=256)
    await env.run_jobs([second], defer=True)
    a = env.memory.read(first.out_base, 6 * first.out_stride)
    b = env.memory.read(second.out_base, 6 * second.out_stride)
    if a != b:
        raise TestFailure("split and unsplit runs of one hub differ")
    env.raise_deferred()


@cocotb.test()
async def test_counters(dut):
    env = await bring_up(dut, budget=400_000)
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)
    specs = [make_job(env, degrees(env.rng.integers(0, 9, 80)), r, op=op)
             for r, op in ((16, OP_SUM), (64, OP_WSUM), (100, OP_MAX))]
    jobs = await env.run_jobs(specs, defer=True)
    got = await env.counters()
    want = predicted_counters([j.result for j in jobs])
    problems = []
    for name in ("EDGES", "ROWS", "PF_N"):
        if got[name] != want[name]:
            problems.append(f"{name} {got[name]} model {want[name]}")
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    if beats != want["FEAT_BEATS"] or got["CACHE_BYPASS"] != want["FEAT_BEATS"]:
        problems.append(f"feature beats {beats}, bypass reads {got['CACHE_BYPASS']}, model {want['FEAT_BEATS']}")
    identities = [
        ("PF_M = PF_MD + PF_MF", got["PF_M"] == got["PF_MD"] + got["PF_MF"]),
        ("PF_MD = PF_A", got["PF_MD"] == got["PF_A"]),
        ("PF_MF = PF_ALPHA", got["PF_MF"] == got["PF_ALPHA"]),
        ("PF_MP = PF_B", got["PF_MP"] == got["PF_B"]),
        ("PF_A + PF_B = N", got["PF_A"] + got["PF_B"] == want["PF_N"]),
        ("PF_D + PF_DELTA = PF_B", got["PF_D"] + got["PF_DELTA"] == got["PF_B"]),
        ("PF_DELTA = 0", got["PF_DELTA"] == 0),
        ("PF_N >= PF_M", got["PF_N"] >= got["PF_M"]),
        ("PF_P >= PF_B + PF_BETA", got["PF_P"] >= got["PF_B"] + got["PF_BETA"]),
        ("cache lookups", got["CACHE_HIT"] + got["CACHE_MISS"] + got["CACHE_MERGE"] <= got["CACHE_LOOKUP"]),
        ("beats = misses + bypass", beats == got["CACHE_MISS"] + got["CACHE_BYPASS"]),
        ("TREE_BUSY <= ACTIVE", got["TREE_BUSY"] <= got["ACTIVE"] > 0),
        ("INDEX_STALL <= ACTIVE", got["INDEX_STALL"] <= got["ACTIVE"]),
    ]
    problems += [name for name, ok in identities if not ok]
    env.dut._log.info("counters: %s", got)
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)
    if await env.counter("EDGES") or await env.counter("ROWS"):
        problems.append("counter clear left EDGES or ROWS nonzero")
    if problems:
        raise TestFailure("; ".join(problems + env.deferred))
    env.raise_deferred()


@cocotb.test()
async def test_cached_jobs(dut):
    """Cache on (bypass clear) with heavy reuse: rows bit-exact and the cache counter identities."""
    env = await bring_up(dut, budget=400_000)
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)
    specs = []
    for r, op in ((16, OP_SUM), (64, OP_MAX), (33, OP_MEAN)):
        indptr, indices = graphs.uniform(120, 6, 40, env.rng)
        specs.append(make_job(env, indptr, r, indices=indices, rows=40, op=op, bypass=0))
    jobs = await env.run_jobs(specs, defer=True)
    got = await env.counters()
    lines = sum(len(j.result.feature_lines) for j in jobs)
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    problems = []
    # without a cache every job reads as a bypassed job does
    cached = int(dut.CACHE_KB.value) > 0
    if got["CACHE_LOOKUP"] != (lines if cached else 0):
        problems.append(f"CACHE_LOOKUP {got['CACHE_LOOKUP']}, model {lines} line requests, "
                        f"cache {'built' if cached else 'absent'}")
    if not cached and got["CACHE_BYPASS"] != lines:
        problems.append(f"CACHE_BYPASS {got['CACHE_BYPASS']} without a cache, model {lines}")
    if got["CACHE_HIT"] + got["CACHE_MISS"] + got["CACHE_MERGE"] > got["CACHE_LOOKUP"]:
        problems.append("hits + misses + merges exceed lookups")
    if beats != got["CACHE_MISS"] + got["CACHE_BYPASS"]:
        problems.append(f"feature beats {beats} != misses {got['CACHE_MISS']} + bypass {got['CACHE_BYPASS']}")
    env.dut._log.info("cache counters: %s", {k: v for k, v in got.items() if k.startswith(("CACHE", "FEAT"))})
    if problems:
        raise TestFailure("; ".join(problems + env.deferred))
    env.raise_deferred()
