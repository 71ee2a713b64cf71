from collections import Counter

import cocotb
import numpy as np

from abx_model import fp
from abx_model.desc import (IN_BF16, IN_FP32, IN_INT8, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM,
                            OUT_BF16, OUT_FP32, OUT_INT32)
from abx_tb import TestFailure, bring_up
from abx_tb.env import REG_SPLIT
from abx_tb.jobs import degrees, make_job
from test_abx_usecases import finish_checks

FORMATS = {IN_FP32: "FP32", IN_BF16: "BF16", IN_INT8: "INT8"}
OPS = {OP_SUM: "sum", OP_WSUM: "wsum", OP_MEAN: "mean", OP_MAX: "max", OP_MIN: "min"}
SPLIT = 64
HUB_DEGREES = (65, 400)


def output_formats(in_fmt, op):
    if in_fmt == IN_INT8 and op != OP_MEAN:
        return (OUT_FP32, OUT_BF16, OUT_INT32)
    return (OUT_FP32, OUT_BF16)


def mixed_degrees(rng, nodes, hubs):
    """Degrees 0 to 40, weighted to small nodes and runs of zeros, with hubs above SPLIT."""
    small = rng.integers(0, 9, nodes)
    large = rng.integers(9, 41, nodes)
    d = np.where(rng.random(nodes) < 0.25, large, small)
    d[rng.random(nodes) < 0.15] = 0
    for node in rng.choice(nodes, hubs, replace=False):
        d[node] = rng.integers(*HUB_DEGREES)
    return d


def mixed_job(env, in_fmt, op, r):
    rng = env.rng
    out_fmt = int(rng.choice(output_formats(in_fmt, op)))
    rows = int(rng.integers(24, 160))
    fields = {"relu": int(rng.random() < 0.3), "bypass": int(rng.random() < 0.5)}
    if in_fmt == IN_INT8 and op == OP_WSUM:
        fields["wfrac"] = int(rng.integers(0, 16))
    if in_fmt == IN_INT8 and out_fmt != OUT_INT32:
        fields["int8_scale"] = int(fp.bits32(np.float32(rng.choice([0.0371, -1.5, 3.0e-3]))))
    nodes = int(rng.integers(20, 60))
    d = mixed_degrees(rng, nodes, hubs=int(rng.random() < 0.4))
    special = 0.05 if in_fmt != IN_INT8 else 0.0
    spec = make_job(env, degrees(d), r, rows=rows, op=op, in_fmt=in_fmt, out_fmt=out_fmt,
                    special=special, **fields)
    return spec, (FORMATS[in_fmt], OPS[op], out_fmt, r, int(d.max()))


@cocotb.test()
async def test_short_row_mixes(dut):
    """Every format and op on rows of 1 to 32 elements over two rings, degrees 0 to 40 with
    hubs split at the lowest threshold, random latency and pauses on every channel."""
    env = await bring_up(dut, rings=(0, 1), budget=500_000)
    await env.write(REG_SPLIT, SPLIT)
    if await env.read(REG_SPLIT) != SPLIT:
        raise TestFailure("SPLIT does not read back the threshold")

    jobs = []
    seen = Counter()
    lengths = set()
    hubs = 0
    combos = [(f, op) for f in FORMATS for op in OPS]
    order = combos + combos + combos[:2]
    for turn, ((in_fmt, op), r) in enumerate(zip(order, env.rng.permutation(32) + 1)):
        spec, info = mixed_job(env, in_fmt, op, int(r))
        jobs.append(env.post(turn % 2, spec))
        seen[info[:2]] += 1
        lengths.add(info[3])
        hubs += info[4] > SPLIT
    for ring in (0, 1):
        await env.doorbell(ring)

    records = await env.wait_records(len(jobs))
    for rec in records:
        env.check_record(env.match(rec))
    await finish_checks(env, jobs)

    edges = sum(j.result.edges for j in jobs)
    dut._log.info("short-row mixes: %d jobs, %d edges, %d jobs with a hub, row lengths %s, "
                  "format and op pairs %s", len(jobs), edges, hubs, sorted(lengths), dict(seen))
    if len(seen) != len(combos) or len(lengths) != 32 or not hubs:
        raise TestFailure(f"stimulus: {len(seen)} of {len(combos)} format and op pairs, "
                          f"{len(lengths)} row lengths, {hubs} hubs")
