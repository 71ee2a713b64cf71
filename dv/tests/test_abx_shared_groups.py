import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import bursts_of, fp, lane_groups, resolve_write_faults, run_job
from abx_model.check import U32, csr, int_sum_reference
from abx_model.desc import (ERR_ABORT, ERR_FEAT_READ, ERR_INDEX_RANGE, ERR_OUT_WRITE, IN_BF16,
                            IN_ELEM, IN_FP32, IN_INT8, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM,
                            OUT_BF16, OUT_ELEM, OUT_FP32, OUT_INT32, STATUS_ABORTED, STATUS_ERROR,
                            STATUS_OK)
from abx_model.reduce import LANES, row_slot
from abx_tb import TestFailure, bring_up, graphs, okay_rows
from abx_tb.env import (FILL, REG_ABORT, REG_CTRL, REG_ERR_EDGE, REG_ERR_INFO, REG_ERR_NODE,
                        REG_ERR_RING_INDEX, REG_IRQ_STATUS, REG_RING, REG_SPLIT, RING_HEAD)
from abx_tb.feeder import JobFeeder
from abx_tb.jobs import degrees, make_job
from abx_tb.output import check_prefix
from test_abx_usecases import finish_checks, rate, sample, start

SPLIT = 64
SUMS = (OP_SUM, OP_WSUM, OP_MEAN)
FORMATS = (IN_FP32, IN_BF16, IN_INT8)
ROW_LENGTHS = {8: (3, 8, 5), 16: (16, 9, 12), 32: (20, 32, 27)}
SCALES = (0.0371, -1.5, 3.0e-3)


def block_of(rows):
    return 1 << (rows - 1).bit_length()


def outputs_of(in_fmt, op):
    if in_fmt == IN_INT8 and op != OP_MEAN:
        return (OUT_INT32, OUT_FP32, OUT_BF16)
    return (OUT_FP32, OUT_BF16)


def short_degrees(rng, k, nodes):
    """Degrees 0 to 9 and k-1, k, k+1, 2k-1 in one list, with runs of degree-1 nodes, runs of
    zeros and two hubs above the split threshold among the small nodes."""
    d = list(range(10)) + [k - 1, k, k + 1, 2 * k - 1] + [1] * (2 * k + 1)

    # a full group, then nodes of one block size filling the next group at every offset
    for block in {block_of(r) for r in range(1, k)}:
        d += [k] + [block // 2 + 1] * (k // block)
    directed = len(d)
    while len(d) < nodes:
        pick = rng.random()
        if pick < 0.2:
            d += [1] * int(rng.integers(2, 2 * k + 2))
        elif pick < 0.3:
            d += list(rng.permutation([k - 1, k, k + 1, 2 * k - 1]))
        elif pick < 0.38:
            d += [0] * int(rng.integers(1, 4))
        elif pick < 0.5:
            d += [int(rng.integers(1, k + 1))] * int(rng.integers(2, 5))
        else:
            d.append(int(rng.integers(0, 10)))
    for _ in range(2):
        d.insert(int(rng.integers(directed, len(d) + 1)), int(rng.integers(SPLIT + 1, 5 * SPLIT)))
    return np.asarray(d, np.int64)


def blocks_used(node_degrees, row_len):
    """(block size, first position) of every partial group under shared lane groups."""
    k = LANES // row_slot(row_len)
    seen = set()
    for group in lane_groups(node_degrees, row_len, "shared"):
        runs = {}
        for position, cell in enumerate(group):
            if cell is not None:
                runs.setdefault(cell[0], []).append(position)
        for positions in runs.values():
            if len(positions) < k:
                seen.add((block_of(len(positions)), positions[0]))
    return seen


def every_block(k):
    return {(block_of(r), offset) for r in range(1, k) for offset in range(0, k, block_of(r))}


def shared_neighbours(node_degrees, row_len):
    """Nodes whose rows sit in a shared lane group between rows of other nodes on both sides,
    or beside one other node where a group has only two row slots."""
    found = []
    for group in lane_groups(node_degrees, row_len, "shared"):
        nodes = []
        for cell in group:
            if cell is not None and cell[0] not in nodes:
                nodes.append(cell[0])
        found += nodes if len(group) == 2 and len(nodes) == 2 else nodes[1:-1]
    return found


def short_job(env, in_fmt, op, out_fmt, row_len, node_degrees, **fields):
    rng = env.rng
    if in_fmt == IN_INT8 and op == OP_WSUM:
        fields.setdefault("wfrac", int(rng.integers(0, 16)))
    if in_fmt == IN_INT8 and out_fmt != OUT_INT32:
        fields.setdefault("int8_scale", int(fp.bits32(np.float32(rng.choice(SCALES)))))
    rows = int(rng.integers(40, 160))
    return make_job(env, degrees(node_degrees), row_len, rows=rows, op=op, in_fmt=in_fmt,
                    out_fmt=out_fmt, **fields)


# independent checks

def job_arrays(env, job):
    """CSR arrays, feature codes and weights of a job, read back from memory."""
    d = job.desc
    nodes = d.node_first + d.node_count
    indptr = np.frombuffer(env.memory.read(d.rowptr_base, 4 * (nodes + 1)), "<u4").astype(np.int64)
    edges = int(indptr[-1])
    indices = np.frombuffer(env.memory.read(d.col_base, 4 * edges), "<u4").astype(np.int64)
    weights = None
    if d.op == OP_WSUM:
        weights = np.frombuffer(env.memory.read(d.weight_base, 4 * edges), "<u4").astype(np.uint32)
    elem = IN_ELEM[d.in_fmt]
    dtype = {4: "<u4", 2: "<u2", 1: "i1"}[elem]
    codes = np.stack([np.frombuffer(env.memory.read(d.feat_base + i * d.feat_stride,
                                                    d.row_len * elem), dtype)
                      for i in range(d.feat_rows)])
    return indptr, indices, codes, weights


def written_rows(env, job):
    d = job.desc
    dtype = {OUT_FP32: "<u4", OUT_BF16: "<u2", OUT_INT32: "<i4"}[d.out_fmt]
    return np.stack([np.frombuffer(env.memory.read(d.out_base + n * d.out_stride,
                                                   d.row_len * OUT_ELEM[d.out_fmt]), dtype)
                     for n in range(d.node_first, d.node_first + d.node_count)])


def output_values(raw, out_fmt):
    if out_fmt == OUT_BF16:
        return raw.astype(np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
    if out_fmt == OUT_FP32:
        return raw.astype(np.uint32).view(np.float32).astype(np.float64)
    return raw.astype(np.float64)


def wsum_fixed(weight_codes, wfrac):
    w = weight_codes.view(np.float32).astype(np.float64)
    with np.errstate(invalid="ignore"):
        fixed = np.clip(np.rint(w * 2.0**wfrac), -32768, 32767)
    return np.where(np.isnan(w), 0, fixed).astype(np.int64)


def independent_check(env, job):
    """Hardware rows against SciPy float64 sums within the FP32 bound, or NumPy INT32 sums;
    returns the worst ratio of error to bound."""
    d = job.desc
    indptr, indices, codes, weights = job_arrays(env, job)
    out = output_values(written_rows(env, job), d.out_fmt)
    degree = np.diff(indptr).astype(np.float64)[:, None]
    out_ulp = {OUT_FP32: 0.0, OUT_BF16: 2.0**-8, OUT_INT32: 0.0}[d.out_fmt]
    if d.in_fmt == IN_INT8:
        w16 = wsum_fixed(weights, d.wfrac) if d.op == OP_WSUM else None
        exact = int_sum_reference(indptr, indices, codes, w16).astype(np.float64)
        if d.out_fmt == OUT_INT32:
            if not np.array_equal(out, exact):
                node = int(np.flatnonzero((out != exact).any(axis=1))[0])
                raise TestFailure(f"job {d.job_id}: INT32 row of node {node} differs from "
                                  f"NumPy int32")
            return 0.0
        scale = float(np.uint32(d.int8_scale).view(np.float32))
        value = exact * scale * 2.0**-(d.wfrac if d.op == OP_WSUM else 0)
        if d.op == OP_MEAN:
            value = np.where(degree > 0, value / np.maximum(degree, 1), 0.0)
        # one rounding from the exact value, plus the degree reciprocal for a mean
        tolerance = (out_ulp or 2.0**-24) * (2 if d.op == OP_MEAN else 1) * np.abs(value) + 1e-45
        ratio = np.abs(out - value) / tolerance
        return float(ratio.max())
    features = (codes.astype(np.uint32) << (16 if d.in_fmt == IN_BF16 else 0)).view(np.float32)
    w = weights.view(np.float32) if weights is not None else None
    if d.op == OP_MEAN:
        return sum_ratio(indptr, indices, features, out * degree, w, 2 * (out_ulp or U32))
    return sum_ratio(indptr, indices, features, out, w, out_ulp)


def sum_ratio(indptr, indices, features, out, weights, out_rel):
    """Largest ratio of |out - exact| to the FP32 summation bound of d terms, in SciPy float64,
    plus out_rel of the output for its own rounding."""
    a = csr(indptr, indices, features.shape[0], weights)
    x = features.astype(np.float64)
    exact = a @ x

    # abs() of the matrix would add the weights of a repeated neighbour before taking the
    # magnitude, so the magnitudes are built from the absolute weights instead
    absolute = None if weights is None else np.abs(np.asarray(weights, np.float64))
    magnitude = csr(indptr, indices, features.shape[0], absolute) @ np.abs(x)
    degree = np.diff(indptr)[:, None].astype(np.float64)
    terms = degree if weights is not None else np.maximum(degree - 1, 0)
    bound = terms * U32 * (1 + U32) ** (degree + 1) * magnitude + out_rel * np.abs(out) + 1e-45
    return float(np.max(np.abs(out - exact) / bound))


def order_sensitive_nodes(env, job):
    """Nodes of an FP sum into FP32 whose left-to-right fold differs from the written row, so
    that a change of summation order shows in the bits."""
    d = job.desc
    if d.in_fmt == IN_INT8 or d.op == OP_MEAN or d.out_fmt != OUT_FP32:
        return 0
    indptr, indices, codes, weights = job_arrays(env, job)
    features = (codes.astype(np.uint32) << (16 if d.in_fmt == IN_BF16 else 0)).view(np.float32)
    out = written_rows(env, job)
    count = 0
    for node in range(len(indptr) - 1):
        lo, hi = indptr[node], indptr[node + 1]
        if hi - lo < 3:
            continue
        rows = features[indices[lo:hi]]
        if weights is not None:
            rows = rows * weights[lo:hi].view(np.float32)[:, None]
        fold = rows[0]
        for row in rows[1:]:
            fold = fold + row
        count += not np.array_equal(fold.view(np.uint32), out[node])
    return count


async def shared_block_jobs(dut, slot):
    """Sum, weighted sum and mean on every input format with slot-sized rows over mixes that
    fill every block size and position of a shared lane group; two rings, hubs split at 64."""
    env = await bring_up(dut, rings=(0, 1), budget=600_000)
    await env.write(REG_SPLIT, SPLIT)
    await env.write(REG_CTRL, (await env.read(REG_CTRL)) & 1 | 4)
    k = LANES // slot
    turn = list(ROW_LENGTHS).index(slot)
    jobs, covered = [], set()
    for number, (in_fmt, op) in enumerate((f, o) for f in FORMATS for o in SUMS):
        outs = outputs_of(in_fmt, op)
        out_fmt = outs[(turn + op) % len(outs)]
        row_len = ROW_LENGTHS[slot][number % 3]
        node_degrees = short_degrees(env.rng, k, int(env.rng.integers(60, 90)))
        spec = short_job(env, in_fmt, op, out_fmt, row_len, node_degrees)
        jobs.append(env.post(number % 2, spec))
        covered |= blocks_used(node_degrees, row_len)
    missing = every_block(k) - covered
    if missing:
        raise TestFailure(f"stimulus: blocks (size, position) {sorted(missing)} never formed "
                          f"at S = {slot}")

    # the shared grouping of the model must give the same rows as groups of one node
    for job in jobs:
        shared = run_job(env.memory, job.desc, job.ring, job.index, grouping="shared")
        if shared.rows != job.result.rows:
            raise TestFailure(f"model: shared lane groups change the rows of job {job.desc.job_id}")

    for ring in (0, 1):
        await env.doorbell(ring)
    for record in await env.wait_records(len(jobs)):
        env.check_record(env.match(record))
    for job in jobs:
        env.check_rows(job)
    await env.drain(max_cycles=40_000)
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()

    worst = 0.0
    for job in jobs:
        ratio = independent_check(env, job)
        if ratio > 1.0:
            raise TestFailure(f"job {job.desc.job_id} (format {job.desc.in_fmt}, op {job.desc.op}, "
                              f"output {job.desc.out_fmt}): error {ratio:.3f} of the bound")
        worst = max(worst, ratio)
    # groups that entered the tree, against the counts of the two groupings (no target)
    busy = await env.counter("TREE_BUSY")
    counts = {}
    for grouping in ("own", "shared"):
        counts[grouping] = sum(len(lane_groups(np.diff(job_arrays(env, j)[0]), j.desc.row_len,
                                               grouping)) for j in jobs)
    dut._log.info("S = %d: TREE_BUSY %d, lane groups %d of one node each and %d shared", slot,
                  busy, counts["own"], counts["shared"])
    print(f"MEASURE shared_blocks_slot{slot} tree_busy={busy} own_groups={counts['own']} "
          f"shared_groups={counts['shared']}")

    sensitive = sum(order_sensitive_nodes(env, job) for job in jobs)
    edges = sum(j.result.edges for j in jobs)
    dut._log.info("S = %d: %d jobs, %d edges, %d block placements, worst error %.3f of the bound, "
                  "%d nodes whose bits a plain left-to-right sum would change", slot, len(jobs),
                  edges, len(covered), worst, sensitive)
    if not sensitive:
        raise TestFailure("stimulus: no node of an FP32 sum whose bits depend on the order")


@cocotb.test()
async def test_shared_blocks_slot8(dut):
    await shared_block_jobs(dut, 8)


@cocotb.test()
async def test_shared_blocks_slot16(dut):
    await shared_block_jobs(dut, 16)


@cocotb.test()
async def test_shared_blocks_slot32(dut):
    await shared_block_jobs(dut, 32)


# errors inside shared groups

async def check_error_registers(env, job):
    want = job.result.record
    info = await env.read(REG_ERR_INFO)
    expect = 1 | want.ring << 1 | want.status << 4 | want.err << 8 | want.job_id << 16
    regs = (await env.read(REG_ERR_RING_INDEX), await env.read(REG_ERR_NODE),
            await env.read(REG_ERR_EDGE))
    if info != expect or regs != (want.ring_index, want.node, want.edge):
        raise TestFailure(f"ERR_INFO {info:#x} and registers {regs}, model {expect:#x} and "
                          f"{(want.ring_index, want.node, want.edge)}")
    if not await env.read(REG_IRQ_STATUS) & 2:
        raise TestFailure("IRQ_STATUS.error not set")


def small_node_mix(env, k, nodes):
    d = env.rng.integers(1, k // 2 + 1, nodes)
    d[env.rng.random(nodes) < 0.15] = 0
    d[env.rng.random(nodes) < 0.15] = k + 1
    return d


async def shared_group_error(env, row_len, in_fmt, op, out_fmt, fault, bypass=1):
    """One job whose node between two neighbours of a shared group fails at its first edge,
    beside a clean job on the other ring."""
    k = LANES // row_slot(row_len)
    node_degrees = small_node_mix(env, k, 120)
    candidates = [n for n in shared_neighbours(node_degrees, row_len)
                  if 20 <= n < 100 and node_degrees[n] > 0]
    if not candidates:
        raise TestFailure("stimulus: no node shares a lane group with neighbours")
    victim = candidates[int(env.rng.integers(0, len(candidates)))]
    indptr = degrees(node_degrees)
    edge = int(indptr[victim])

    # neighbours read rows 0 to 63, so the line of row 96 is read by the failing edge alone
    rows = 128
    indices = env.rng.integers(0, 64, int(indptr[-1]))
    indices[edge] = rows if fault == "range" else 96
    fields = {}
    if in_fmt == IN_INT8 and op == OP_WSUM:
        fields["wfrac"] = 5
    spec = make_job(env, indptr, row_len, indices=indices, rows=rows, op=op, in_fmt=in_fmt,
                    out_fmt=out_fmt, bypass=bypass, **fields)
    if fault == "slverr":
        row = spec.feat_base + 96 * spec.feat_stride
        env.memory.read_fault_lines.add(row // 64 * 64)
    bad = env.post(0, spec)
    env.post(1, make_job(env, degrees(small_node_mix(env, k, 60)), row_len, op=op, in_fmt=in_fmt,
                         out_fmt=out_fmt, **fields))
    want = bad.result.record
    code = ERR_INDEX_RANGE if fault == "range" else ERR_FEAT_READ
    if (want.status, want.err, want.node, want.edge) != (STATUS_ERROR, code, victim, edge):
        raise TestFailure(f"stimulus: model record {want} does not name node {victim} edge {edge}")

    await env.doorbell(0)
    await env.doorbell(1)
    for record in await env.wait_records(2):
        job = env.match(record)
        env.check_record(job)
        env.check_rows(job)
    await env.drain()
    await check_error_registers(env, bad)
    env.dut._log.info("R = %d: node %d (degree %d) fails at edge %d in a group shared with "
                      "its neighbours: %s", row_len, victim, node_degrees[victim], edge, bad.record)

    # the next case sees its own error
    await env.write(REG_ERR_INFO, 1)
    await env.write(REG_IRQ_STATUS, 2)


@cocotb.test()
async def test_index_range_in_shared_group(dut):
    env = await bring_up(dut, rings=(0, 1))
    for case in ((8, IN_FP32, OP_SUM, OUT_FP32), (12, IN_BF16, OP_MEAN, OUT_FP32),
                 (3, IN_INT8, OP_WSUM, OUT_INT32), (24, IN_FP32, OP_WSUM, OUT_BF16)):
        await shared_group_error(env, *case, "range")


@cocotb.test()
async def test_feature_slverr_in_shared_group(dut):
    env = await bring_up(dut, rings=(0, 1))
    for case in ((12, IN_BF16, OP_MEAN, OUT_BF16, 1), (5, IN_FP32, OP_SUM, OUT_BF16, 1),
                 (16, IN_INT8, OP_SUM, OUT_FP32, 0), (32, IN_BF16, OP_WSUM, OUT_FP32, 0)):
        await shared_group_error(env, *case[:4], "slverr", bypass=case[4])


@cocotb.test()
async def test_abort_during_small_node_run(dut):
    """Abort while a job of several thousand nodes of degree 0 to 2 on 8-element rows runs."""
    env = await bring_up(dut, rings=(0, 1), budget=400_000)
    node_degrees = env.rng.choice([0, 1, 1, 1, 2], 4_000)
    victim = env.post(0, make_job(env, degrees(node_degrees), 8, rows=256, op=OP_SUM,
                                  in_fmt=IN_BF16, out_fmt=OUT_BF16))
    follower = env.post(0, make_job(env, degrees(small_node_mix(env, 8, 40)), 8, op=OP_MEAN))
    other = env.post(1, make_job(env, degrees(small_node_mix(env, 8, 200)), 8, op=OP_WSUM))
    await env.doorbell(0)
    await env.doorbell(1)
    await ClockCycles(dut.clk, 2_000)
    await env.write(REG_ABORT, 1)
    abort_cycle = env.cycles.now
    dispatched = await env.read(REG_RING + RING_HEAD)
    for record in await env.wait_records(1 + dispatched):
        env.match(record)
    env.check_record(other)
    env.check_rows(other)
    if dispatched == 2 and follower.record.status not in (STATUS_ABORTED, STATUS_OK):
        raise TestFailure(f"second job of the aborted ring: {follower.record}")
    if dispatched == 2 and follower.record.status == STATUS_OK:
        env.check_record(follower)
        env.check_rows(follower)

    rec = victim.record
    d = victim.desc
    if rec.status == STATUS_ABORTED:
        if (rec.err, rec.node, rec.edge) != (ERR_ABORT, 0, 0):
            raise TestFailure(f"aborted record {rec}")
        rows = okay_rows(env, victim)
        if rec.rows_written != rows:
            raise TestFailure(f"rows_written {rec.rows_written}, rows in OKAY bursts {rows}")
        check_prefix(env, victim, rows)
        region = (d.out_base // 64 * 64, d.out_base + (d.node_first + d.node_count) * d.out_stride)
        late = [e for e in env.out_mem.log if region[0] <= e["addr"] < region[1]
                and env.out_mem.started(e) > abort_cycle + 64]
        if late:
            raise TestFailure(f"{len(late)} bursts of the aborted job started more than 64 cycles "
                              f"after the abort")
        if not 0 < rows < d.node_count:
            raise TestFailure(f"stimulus: abort after {rows} of {d.node_count} rows")
    elif rec.status == STATUS_OK:
        raise TestFailure("stimulus: the job of 4,000 nodes completed before the abort")
    else:
        raise TestFailure(f"aborted job record {rec}")
    dut._log.info("abort at cycle %d after %d of %d rows: %s", abort_cycle, rec.rows_written,
                  d.node_count, rec)
    await env.drain()


# write combining with several rows per line

@cocotb.test()
async def test_rows_per_line_strides(dut):
    """Rows of 2 to 64 bytes written packed (stride equal to the row) and with gaps, so one
    line holds up to 32 rows, and rows straddle lines; bursts and strobes against the model."""
    env = await bring_up(dut, rings=(0, 1), budget=600_000)
    cases = [
        # row_len, in_fmt, out_fmt, op, gap in output elements, first node
        (1, IN_BF16, OUT_BF16, OP_SUM, 0, 0),
        (1, IN_FP32, OUT_BF16, OP_MEAN, 2, 5),
        (2, IN_INT8, OUT_INT32, OP_SUM, 0, 3),
        (4, IN_BF16, OUT_BF16, OP_MEAN, 0, 0),
        (4, IN_FP32, OUT_FP32, OP_WSUM, 1, 0),
        (8, IN_FP32, OUT_FP32, OP_SUM, 0, 1),
        (8, IN_BF16, OUT_BF16, OP_MAX, 6, 0),
        (12, IN_FP32, OUT_FP32, OP_SUM, 0, 0),
        (16, IN_BF16, OUT_BF16, OP_SUM, 2, 7),
        (16, IN_INT8, OUT_FP32, OP_MIN, 0, 0),
        (24, IN_BF16, OUT_BF16, OP_MEAN, 0, 0),
        (32, IN_FP32, OUT_BF16, OP_WSUM, 0, 2),
    ]
    jobs = []
    for number, (row_len, in_fmt, out_fmt, op, gap, first) in enumerate(cases):
        k = LANES // row_slot(row_len)
        node_degrees = env.rng.integers(0, k + 2, int(env.rng.integers(80, 200)))
        node_degrees[env.rng.random(len(node_degrees)) < 0.3] = 1
        stride = (row_len + gap) * OUT_ELEM[out_fmt]
        spec = short_job(env, in_fmt, op, out_fmt, row_len, node_degrees, out_stride=stride,
                         node_first=first)
        jobs.append(env.post(number % 2, spec))
    for ring in (0, 1):
        await env.doorbell(ring)
    for record in await env.wait_records(len(jobs)):
        env.check_record(env.match(record))
    for job in jobs:
        env.check_rows(job)
    await env.drain(max_cycles=40_000)
    env.check_feature_reads()
    env.check_bursts()
    env.check_desc_reads()
    rows = sum(j.desc.node_count for j in jobs)
    dut._log.info("%d jobs, %d rows written in %d row bursts", len(jobs), rows,
                  len(env.out_mem.log) - len(jobs))


@cocotb.test()
async def test_jobs_meet_inside_output_lines(dut):
    """Back-to-back jobs whose output rows follow each other in memory, so that a job ends
    and the next begins inside one line; each job writes its own beat with its own strobes."""
    env = await bring_up(dut, budget=400_000)
    cases = [(4, IN_BF16, OUT_BF16, OP_SUM), (4, IN_FP32, OUT_BF16, OP_MEAN),
             (3, IN_INT8, OUT_INT32, OP_SUM), (4, IN_BF16, OUT_BF16, OP_MAX),
             (6, IN_FP32, OUT_FP32, OP_WSUM), (2, IN_BF16, OUT_BF16, OP_SUM)]
    specs = []
    for row_len, in_fmt, out_fmt, op in cases:
        node_degrees = env.rng.integers(0, 6, int(env.rng.integers(20, 45)))
        specs.append(short_job(env, in_fmt, op, out_fmt, row_len, node_degrees))

    # one output area, each job's rows starting right after the previous job's last row
    size = sum(s.node_count * s.out_stride for s in specs)
    area = env.alloc.take(size + 128) + 36
    env.memory.write(area, bytes([FILL]) * size)
    env.output_regions.append((area, area + size))
    jobs, addr = [], area
    for spec in specs:
        jobs.append(env.post(0, spec.copy(out_base=addr)))
        addr += spec.node_count * spec.out_stride
    shared = sum(1 for a, b in zip(jobs, jobs[1:]) if b.desc.out_base % 64)
    if shared < 3:
        raise TestFailure(f"stimulus: only {shared} job boundaries fall inside a line")

    await env.doorbell(0)
    for record in await env.wait_records(len(jobs)):
        env.check_record(env.match(record))
    for job in jobs:
        env.check_rows(job)
    await env.drain()
    env.check_feature_reads()
    env.check_bursts()
    dut._log.info("%d jobs in one output area, %d boundaries inside a line", len(jobs), shared)


def write_error_job(env, row_len, out_fmt, gap, fault_line, ring):
    """Job of 1,500 small nodes whose output line number fault_line answers SLVERR."""
    node_degrees = env.rng.integers(0, 4, 1_500)
    stride = (row_len + gap) * OUT_ELEM[out_fmt]
    spec = short_job(env, IN_BF16 if out_fmt == OUT_BF16 else IN_FP32, OP_SUM, out_fmt, row_len,
                     node_degrees, out_stride=stride)
    line = spec.out_base // 64 * 64 + 64 * fault_line
    env.memory.write_fault_lines.add(line)
    job = env.post(ring, spec)
    row_bytes = row_len * OUT_ELEM[out_fmt]
    starts = [spec.out_base + n * stride for n in range(spec.node_count)]
    nodes = [n for n, a in enumerate(starts) if a < line + 64 and a + row_bytes > line]
    return job, nodes


@cocotb.test()
async def test_write_error_on_shared_line(dut):
    """SLVERR on a line holding rows of several nodes, packed and with rows straddling lines."""
    env = await bring_up(dut, rings=(0, 1, 2), budget=400_000)
    packed, packed_nodes = write_error_job(env, 4, OUT_BF16, 0, 45, 0)
    straddled, straddled_nodes = write_error_job(env, 16, OUT_BF16, 2, 70, 1)
    other = env.post(2, make_job(env, degrees(small_node_mix(env, 8, 100)), 8))
    for ring in (0, 1, 2):
        await env.doorbell(ring)
    for record in await env.wait_records(3):
        env.match(record)
    env.check_record(other)
    env.check_rows(other)

    for job, nodes in ((packed, packed_nodes), (straddled, straddled_nodes)):
        d, rec = job.desc, job.record
        if len(nodes) < 2:
            raise TestFailure(f"stimulus: the fault line of job {d.job_id} holds rows of {nodes}")
        want_node = resolve_write_faults(job.result, env.memory.write_fault_lines)
        rows = okay_rows(env, job)
        got = (rec.status, rec.err, rec.node, rec.edge, rec.rows_written)
        want = (STATUS_ERROR, ERR_OUT_WRITE, want_node, 0, rows)
        if got != want:
            raise TestFailure(f"job {d.job_id}, fault line holding nodes {nodes}: record {got}, "
                              f"expected {want}")
        region = (d.out_base // 64 * 64, d.out_base + d.node_count * d.out_stride)
        entries = [e for e in env.out_mem.log if region[0] <= e["addr"] < region[1]]
        answers = [e["answered"] for e in entries if e["resp"] and "answered" in e]
        if not answers:
            raise TestFailure(f"job {d.job_id}: no error response to a row burst was seen")
        late = [e for e in entries if env.out_mem.started(e) > min(answers)]
        if late:
            raise TestFailure(f"job {d.job_id}: {len(late)} bursts started after the error "
                              f"response at cycle {min(answers)}")
        okay = {a for e in entries if e["resp"] == 0 for a, _, _ in e["lines"]}
        for node in job.result.row_order:
            addr = d.out_base + node * d.out_stride
            lines = set(range(addr // 64 * 64, addr + len(job.result.rows[node]), 64))
            got_row = env.memory.read(addr, len(job.result.rows[node]))
            if lines <= okay and got_row != job.result.rows[node]:
                raise TestFailure(f"job {d.job_id}: row {node} in OKAY bursts differs from "
                                  f"the model")
            if not lines & okay and got_row != bytes([FILL]) * len(got_row):
                raise TestFailure(f"job {d.job_id}: row {node} outside OKAY bursts was written")
        planned = len(bursts_of(job.result))
        env.dut._log.info("job %d: fault line holds nodes %s, record %s, %d of %d bursts issued",
                          d.job_id, nodes, rec, len(entries), planned)
        if len(entries) >= planned:
            raise TestFailure(f"stimulus: every burst of job {d.job_id} started before the "
                              f"error response")
    await env.drain()


# rates, reported without a target

RATE_WINDOW = 4_000


class SharedTable:
    """One table of 1,024 short rows (32 KB) that every job of a rate case reads through
    the cache, as the low-degree max-pooling cases do."""

    rows = 1_024

    def __init__(self, env, row_len, in_fmt):
        self.env = env
        self.row_len = row_len
        self.in_fmt = in_fmt
        self.codes = graphs.random_features(self.rows, row_len, in_fmt, env.rng)
        self.table = make_job(env, degrees([1]), row_len, indices=[0], rows=self.rows,
                              codes=self.codes, in_fmt=in_fmt, bypass=0)

    def job(self, indptr, indices, op, out_fmt):
        spec = make_job(self.env, indptr, self.row_len, indices=indices, rows=self.rows,
                        codes=self.codes[:8], in_fmt=self.in_fmt, out_fmt=out_fmt, op=op, bypass=0)
        return spec.copy(feat_base=self.table.feat_base, feat_rows=self.table.feat_rows,
                         feat_lines=self.table.feat_lines)


async def record_times(env, feeder, times):
    """Cycle at which each completion record was seen, polled every 10 cycles."""
    seen = feeder.done
    while True:
        await ClockCycles(env.dut.clk, 10)
        while seen < feeder.done:
            seen += 1
            times.append((env.cycles.now, seen))


async def measure(env, name, make, counter, cycles=RATE_WINDOW):
    """The counter's rate over the window, as the low-degree pooling cases measure it, and the
    rate of the jobs completed between the first and last record of the window (or the first
    two records), which in-flight work does not skew."""
    feeder = JobFeeder.from_descriptors(env, make, depth=3)
    while feeder.done < 1:
        await env.wait_cycles(50)
    names = ("EDGES", "ROWS", "TREE_BUSY")
    first = {c: await sample(env, c) for c in names}
    times = []
    watcher = cocotb.start_soon(record_times(env, feeder, times))
    await ClockCycles(env.dut.clk, cycles)
    last = {c: await sample(env, c) for c in names}

    # the completed-job figure takes two records at least, past the window if need be
    while len(times) < 2:
        await env.wait_cycles(50)
        if env.cycles.now > env.cycle_budget:
            raise TestFailure(f"watchdog: {name} saw {len(times)} records in the window")
    watcher.cancel()
    figure, window = rate(first[counter], last[counter])
    env.dut._log.info("%s: %.4f %s per cycle over %d cycles (reported only), edges %.4f, rows "
                      "%.4f, tree busy %.3f", name, figure, counter.lower(), window,
                      rate(first["EDGES"], last["EDGES"])[0], rate(first["ROWS"], last["ROWS"])[0],
                      rate(first["TREE_BUSY"], last["TREE_BUSY"])[0])
    print(f"MEASURE {name} {counter.lower()}_per_cycle={figure:.4f} window={window}")
    jobs = await feeder.finish()
    await finish_checks(env, jobs)

    (start_cycle, start_done), (end_cycle, end_done) = times[0], times[-1]
    done = [j.result for j in jobs[start_done:end_done]]
    amount = sum(r.edges if counter == "EDGES" else len(r.row_order) for r in done)
    whole = amount / (end_cycle - start_cycle)
    env.dut._log.info("%s: %.4f %s per cycle over the %d jobs completed in %d cycles", name, whole,
                      counter.lower(), len(done), end_cycle - start_cycle)
    print(f"MEASURE {name}_completed_jobs {counter.lower()}_per_cycle={whole:.4f} "
          f"cycles={end_cycle - start_cycle} jobs={len(done)}")
    return figure


@cocotb.test()
async def test_rate_sum_mean_bf16_short_rows(dut):
    """Edges per cycle of sum and mean on 16-element BF16 rows at Poisson degree 16 and 8."""
    env = await start(dut, budget=600_000)
    table = SharedTable(env, 16, IN_BF16)
    for op, op_name in ((OP_SUM, "sum"), (OP_MEAN, "mean")):
        for average in (16, 8):
            def make(_, op=op, average=average):
                indptr, indices = graphs.uniform(300, average, table.rows, env.rng)
                return table.job(indptr, indices, op, OUT_BF16)
            await measure(env, f"{op_name}_bf16_16_degree_{average}", make, "EDGES")


@cocotb.test()
async def test_rate_degree_one_fp32_rows(dut):
    """Rows per cycle of degree-1 nodes on 8-element FP32 rows, max, sum and mean."""
    env = await start(dut, budget=800_000)
    table = SharedTable(env, 8, IN_FP32)
    for op, op_name in ((OP_MAX, "max"), (OP_SUM, "sum"), (OP_MEAN, "mean")):
        def make(_, op=op):
            indptr, indices = graphs.from_degrees(np.ones(1_500, np.int64), table.rows, env.rng)
            return table.job(indptr, indices, op, OUT_FP32)
        await measure(env, f"{op_name}_fp32_8_degree_1", make, "ROWS", cycles=6_000)
