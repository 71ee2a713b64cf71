import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import bursts_of, resolve_write_faults
from abx_model.desc import (BAD_FEAT_ALIGN, BAD_OP, BAD_OUT_FMT, BAD_RESERVED, BAD_ROW_LEN,
                            ERR_ABORT, ERR_OUT_WRITE, OP_WSUM, OUT_INT32, STATUS_ABORTED,
                            STATUS_ERROR, STATUS_OK)
from abx_tb import TestFailure, bring_up, graphs, okay_rows
from abx_tb.env import (REG_ABORT, REG_ERR_EDGE, REG_ERR_INFO, REG_ERR_NODE,
                        REG_ERR_RING_INDEX, REG_IRQ_STATUS, REG_RING, REG_SPLIT, RING_HEAD)
from abx_tb.jobs import degrees, make_job
from abx_tb.output import check_prefix


def job_on(env, nodes=40, row_len=16, avg=4, rows=64, **fields):
    indptr, indices = graphs.uniform(nodes, avg, rows, env.rng)
    return make_job(env, indptr, row_len, indices=indices, rows=rows, **fields)


async def finish(env, count, accept_aborted=()):
    records = await env.wait_records(count)
    for rec in records:
        job = env.match(rec)
        if (job.ring, job.index) in accept_aborted and rec.status == STATUS_ABORTED:
            continue
        env.check_record(job)
        env.check_rows(job)
    await env.drain()
    return records


async def check_error_registers(env, job):
    want = job.result.record
    info = await env.read(REG_ERR_INFO)
    expect = 1 | want.ring << 1 | want.status << 4 | want.err << 8 | want.job_id << 16
    if info != expect:
        raise TestFailure(f"ERR_INFO {info:#x}, model {expect:#x}")
    regs = (await env.read(REG_ERR_RING_INDEX), await env.read(REG_ERR_NODE), await env.read(REG_ERR_EDGE))
    if regs != (want.ring_index, want.node, want.edge):
        raise TestFailure(f"error record registers {regs}, model {(want.ring_index, want.node, want.edge)}")
    if not await env.read(REG_IRQ_STATUS) & 2:
        raise TestFailure("IRQ_STATUS.error not set")


@cocotb.test()
async def test_index_out_of_range(dut):
    env = await bring_up(dut, rings=(0, 1))
    indptr, indices = graphs.uniform(50, 5, 64, env.rng)
    indices[int(indptr[20]) + 1] = 64
    bad = env.post(0, make_job(env, indptr, 16, indices=indices, rows=64))
    env.post(1, job_on(env))
    await env.doorbell(0)
    await env.doorbell(1)
    await finish(env, 2)
    await check_error_registers(env, bad)


@cocotb.test()
async def test_feature_slverr(dut):
    env = await bring_up(dut, rings=(0, 1))
    indptr, indices = graphs.uniform(50, 5, 64, env.rng)
    spec = make_job(env, indptr, 64, indices=indices, rows=64)
    victim = int(indices[int(indptr[-1]) // 2])
    env.memory.read_fault_lines.add(spec.feat_base + victim * spec.feat_stride + 64)
    bad = env.post(0, spec)
    env.post(1, job_on(env))
    await env.doorbell(0)
    await env.doorbell(1)
    await finish(env, 2)
    await check_error_registers(env, bad)


@cocotb.test()
async def test_stream_read_errors(dut):
    env = await bring_up(dut)
    indptr = degrees(env.rng.integers(1, 6, 120))
    first = make_job(env, indptr, 16)
    env.memory.read_fault_lines.add((first.col_base + 4 * 200) // 64 * 64)
    second = make_job(env, indptr, 16, op=OP_WSUM)
    env.memory.read_fault_lines.add((second.weight_base + 4 * 150) // 64 * 64)
    third = make_job(env, degrees(env.rng.integers(0, 4, 300)), 8)
    env.memory.read_fault_lines.add((third.rowptr_base + 4 * 100) // 64 * 64)
    for spec in (first, second, third):
        env.post(0, spec)
    await env.doorbell(0)
    await finish(env, 3)
    await check_error_registers(env, env.submitted[0])


@cocotb.test()
async def test_rowptr_checks(dut):
    env = await bring_up(dut)
    indptr = np.array([0, 40, 24, 48, 60])
    env.post(0, make_job(env, indptr, 16, rows=64))
    indptr = np.array([0, 5, 9, 70, 12])
    env.post(0, make_job(env, indptr, 16, rows=64))
    env.post(0, job_on(env))
    await env.doorbell(0)
    await finish(env, 3)


@cocotb.test()
async def test_invalid_descriptors(dut):
    env = await bring_up(dut)
    base = job_on(env, nodes=8)
    cases = [base.copy(row_len=0), base.copy(op=5), base.copy(out_fmt=OUT_INT32),
             base.copy(feat_base=base.feat_base + 32), base.copy(reserved0=1 << 23),
             base.copy(row_len=1100, op=6)]
    for d in cases:
        env.post(0, d)
    env.post(0, base)
    await env.doorbell(0)
    records = await finish(env, len(cases) + 1)
    masks = [r.bad for r in records[:5]]
    want = [1 << BAD_ROW_LEN, 1 << BAD_OP, 1 << BAD_OUT_FMT, 1 << BAD_FEAT_ALIGN, 1 << BAD_RESERVED]
    if masks != want:
        raise TestFailure(f"bad masks {masks}, expected {want}")
    await check_error_registers(env, env.submitted[0])


@cocotb.test()
async def test_descriptor_fetch_error(dut):
    env = await bring_up(dut)
    env.post(0, job_on(env))
    env.post(0, job_on(env), fetch_error=True)
    env.post(0, job_on(env))
    await env.doorbell(0)
    await finish(env, 3)
    if not await env.read(REG_IRQ_STATUS) & 8:
        raise TestFailure("IRQ_STATUS.fetch_err not set")


@cocotb.test()
async def test_write_error(dut):
    env = await bring_up(dut, rings=(0, 1))
    spec = make_job(env, degrees(env.rng.integers(1, 5, 200)), 32, rows=64)
    job = env.post(0, spec)
    fault = spec.out_base + 70 * spec.out_stride
    env.memory.write_fault_lines.add(fault // 64 * 64)
    other = env.post(1, job_on(env))
    await env.doorbell(0)
    await env.doorbell(1)
    records = await env.wait_records(2)
    for rec in records:
        env.match(rec)
    env.check_record(other)
    env.check_rows(other)
    rec = job.record
    want_node = resolve_write_faults(job.result, env.memory.write_fault_lines)
    rows = okay_rows(env, job)
    got = (rec.status, rec.err, rec.node, rec.edge, rec.rows_written)
    if got != (STATUS_ERROR, ERR_OUT_WRITE, want_node, 0, rows):
        raise TestFailure(f"write error record {got}, expected {(STATUS_ERROR, ERR_OUT_WRITE, want_node, 0, rows)}")
    answers = [e["answered"] for e in env.out_mem.log if e["resp"] and "answered" in e]
    if not answers:
        raise TestFailure("no error response to a row burst was seen")
    error_answer = min(answers)
    late = [e for e in env.out_mem.log if env.out_mem.started(e) > error_answer
            and spec.out_base <= e["addr"] < spec.out_base + 200 * spec.out_stride]
    if late:
        first = min(env.out_mem.started(e) for e in late)
        raise TestFailure(f"{len(late)} bursts of the failed job started after its error response "
                          f"at cycle {error_answer}, first at cycle {first}")
    issued = [e for e in env.out_mem.log if spec.out_base <= e["addr"] < spec.out_base + 200 * spec.out_stride]
    held = len(bursts_of(job.result)) - len(issued)
    dut._log.info("write error answered at cycle %d: %d bursts of the job issued, %d never started",
                  error_answer, len(issued), held)
    if held <= 0:
        raise TestFailure("stimulus: every burst of the job started before the error response")
    await env.drain()


@cocotb.test()
async def test_abort(dut):
    env = await bring_up(dut, rings=(0, 1), budget=400_000)
    victim = env.post(0, job_on(env, nodes=400, row_len=64, avg=8, rows=512))
    follower = env.post(0, job_on(env, nodes=50))
    other = env.post(1, job_on(env, nodes=100))
    await env.doorbell(0)
    await env.doorbell(1)
    await ClockCycles(dut.clk, 1500)
    await env.write(REG_ABORT, 1)
    abort_cycle = env.cycles.now
    if not await env.read(REG_ABORT) & 1:
        raise TestFailure("ABORT bit 0 does not read 1 with the aborted job in flight")
    dispatched = await env.read(REG_RING + RING_HEAD)
    records = await env.wait_records(1 + dispatched)
    for rec in records:
        env.match(rec)
    env.check_record(other)
    env.check_rows(other)
    if dispatched == 2 and follower.record.status not in (STATUS_ABORTED, STATUS_OK):
        raise TestFailure(f"second job of the aborted ring: {follower.record}")
    rec = victim.record
    dut._log.info("aborted job record: %s", rec)
    if rec.status == STATUS_ABORTED:
        if (rec.err, rec.node, rec.edge) != (ERR_ABORT, 0, 0):
            raise TestFailure(f"aborted record {rec}")
        rows = okay_rows(env, victim)
        if rec.rows_written != rows:
            raise TestFailure(f"rows_written {rec.rows_written}, rows in OKAY bursts {rows}")
        check_prefix(env, victim, rows)
        d = victim.desc
        # bursts start on a line, which may lie below an unaligned output base
        region = (d.out_base & ~63, d.out_base + (d.node_first + d.node_count) * d.out_stride)
        late = [e for e in env.out_mem.log if region[0] <= e["addr"] < region[1]
                and env.out_mem.started(e) > abort_cycle + 64]
        if late:
            raise TestFailure(f"{len(late)} bursts of the aborted job started more than 64 cycles after the abort")
    elif rec.status == STATUS_OK:
        env.check_record(victim)
        env.check_rows(victim)
    else:
        raise TestFailure(f"aborted job record {rec}")
    await env.drain()
    if await env.read(REG_ABORT) & 1:
        raise TestFailure("ABORT bit 0 still set after the aborted job completed")


@cocotb.test()
async def test_abort_split_hub(dut):
    env = await bring_up(dut, rings=(0, 1), budget=500_000)
    await env.write(REG_SPLIT, 64)
    indptr = degrees([3, 3000, 2, 2500, 1])
    victim = env.post(0, make_job(env, indptr, 64, rows=256))
    other = env.post(1, job_on(env, nodes=30))
    await env.doorbell(0)
    await env.doorbell(1)
    await ClockCycles(dut.clk, 1200)
    await env.write(REG_ABORT, 1)
    records = await env.wait_records(2)
    for rec in records:
        env.match(rec)
    env.check_record(other)
    env.check_rows(other)
    dut._log.info("hub job record: %s", victim.record)
    if victim.record.status not in (STATUS_ABORTED, STATUS_OK):
        raise TestFailure(f"hub job record {victim.record}")
    if victim.record.status == STATUS_ABORTED:
        check_prefix(env, victim, okay_rows(env, victim))
    await env.drain()
