import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import Descriptor, resolve_write_faults
from abx_model.desc import (ERR_OUT_WRITE, IN_BF16, IN_FP32, IN_INT8, LINE, OP_SUM, OP_WSUM,
                            OUT_BF16, OUT_FP32, OUT_INT32, STATUS_ERROR)
from abx_tb import TestFailure, bring_up, okay_rows
from abx_tb.control import poll
from abx_tb.env import (MEM_SIZE, REG_CPL_ERR, REG_CPL_PROD, REG_IRQ_STATUS, REG_RING,
                        RING_HEAD)
from abx_tb.jobs import degrees, make_job
from abx_tb.memory import EXOKAY, READ_ATTRIBUTES, WRITE_ATTRIBUTES

TOP = 1 << 48
FORMAT_3 = 3

# attribute values of the Ports tables, in the order of READ_ATTRIBUTES and WRITE_ATTRIBUTES
DESC_AR = (1, 5, 1, 0, 0b0011, 0b000, 0)
FEAT_AR = (0, 6, 1, 0, 0b0011, 0b000, 0)
OUT_AW_FIXED = {"awid": 0, "awsize": 6, "awburst": 1, "awlock": 0, "awcache": 0b0011,
                "awprot": 0b000, "awqos": 0}


def template(env):
    """A valid descriptor with no nodes, which reads nothing but its ring slot."""
    return Descriptor(job_id=0x100, op=OP_SUM, in_fmt=IN_FP32, out_fmt=OUT_FP32, row_len=16,
                      node_count=0, rowptr_base=env.alloc.take(64), col_base=env.alloc.take(64),
                      feat_base=env.alloc.take(LINE), feat_stride=64, feat_rows=1, feat_lines=1,
                      out_base=env.alloc.take(LINE), out_stride=64)


def describe(desc):
    return (f"in_fmt {desc.in_fmt} out_fmt {desc.out_fmt} row_len {desc.row_len} feat_base "
            f"{desc.feat_base:#x} feat_rows {desc.feat_rows:#x} feat_lines {desc.feat_lines:#x} "
            f"feat_stride {desc.feat_stride} out_base {desc.out_base:#x} out_stride {desc.out_stride}")


async def check_descriptors(env, descriptors, batch=24):
    """Post the descriptors in batches and compare every record with the model's."""
    differ = []
    for start in range(0, len(descriptors), batch):
        jobs = [env.post(0, d.copy(job_id=0x100 + start + i))
                for i, d in enumerate(descriptors[start:start + batch])]
        await env.doorbell(0)
        for record in await env.wait_records(len(jobs)):
            job = env.match(record)
            want = job.result.record
            if record != want:
                differ.append(f"{describe(job.desc)}: status {record.status} err {record.err} "
                              f"bad {record.bad:#06x}, model status {want.status} err {want.err} "
                              f"bad {want.bad:#06x}")
    await env.drain()
    env.check_desc_reads()
    if differ:
        raise TestFailure(f"{len(differ)} of {len(descriptors)} records differ from the model: "
                          + "; ".join(differ[:6]))


# feature table against the top of the address space

@cocotb.test()
async def test_feat_fit_past_top(dut):
    env = await bring_up(dut)
    base = template(env)
    tables = [
        (0xFFFF_FFFF_FFC0, 2), (0xFFFF_FFFF_0000, 0x800), (0xFFFF_0000_0000, 0x10000),
        (0x8000_0000_0000, 0x8000_0000), (0xFFFF_0000_0000, 0x400_0001),
        (0xFFC0_0000_0080, 0xFFFF_FFFF), (0xFFFF_FFFF_FE00, 9), (0xFFFF_FFFF_FFC0, 0xFFFF_FFFF),
        # tables that end exactly at 2^48
        (0xFFFF_FFFF_FFC0, 1), (0xFFFF_FFFF_FE00, 8), (0xFFFF_FFFF_0000, 0x400),
        (0xFFFF_0000_0000, 0x400_0000), (0xFFC0_0000_0040, 0xFFFF_FFFF),
    ]
    descriptors = [base.copy(feat_base=feat_base, feat_lines=lines) for feat_base, lines in tables]
    past = [d for d in descriptors if d.feat_base + LINE * d.feat_lines > TOP]
    dut._log.info("%d tables, %d of them past 2^48", len(descriptors), len(past))
    await check_descriptors(env, descriptors)


# fields of format 3

@cocotb.test()
async def test_unused_format_checks(dut):
    env = await bring_up(dut)
    base = template(env)
    odd = base.out_base + 1
    descriptors = [
        base.copy(in_fmt=FORMAT_3, feat_rows=0),
        base.copy(in_fmt=FORMAT_3, feat_lines=1, feat_rows=8),
        base.copy(in_fmt=FORMAT_3, feat_lines=0),
        base.copy(in_fmt=FORMAT_3, feat_stride=3),
        base.copy(in_fmt=FORMAT_3, feat_stride=0, feat_rows=4),
        base.copy(in_fmt=FORMAT_3, row_len=1024, feat_stride=64, feat_rows=2),
        base.copy(in_fmt=FORMAT_3, feat_base=0xFFFF_FFFF_FFC0, feat_lines=2),
        base.copy(out_fmt=FORMAT_3, out_stride=3),
        base.copy(out_fmt=FORMAT_3, out_stride=0),
        base.copy(out_fmt=FORMAT_3, out_base=odd),
        base.copy(out_fmt=FORMAT_3, out_base=odd, out_stride=3),
        base.copy(out_fmt=FORMAT_3, out_base=base.out_base + 2, out_stride=6),
        base.copy(in_fmt=FORMAT_3, out_fmt=FORMAT_3, feat_stride=3, out_stride=3, out_base=odd),
    ]

    # random variants around the format and fit conditions
    rng = np.random.default_rng(env.seed + 40)
    for _ in range(36):
        row_len = int(rng.choice([1, 16, 100, 1024]))
        feat_base = int(rng.choice([base.feat_base, 0xFFFF_FFFF_FE00, 0xFFFF_FFFF_FFC0]))
        descriptors.append(base.copy(
            op=int(rng.choice([OP_SUM, OP_WSUM, 4])),
            in_fmt=int(rng.choice([IN_FP32, IN_BF16, IN_INT8, FORMAT_3])),
            out_fmt=int(rng.choice([OUT_FP32, OUT_BF16, OUT_INT32, FORMAT_3])),
            row_len=row_len, feat_base=feat_base,
            feat_rows=int(rng.choice([0, 1, 8])),
            feat_lines=int(rng.choice([0, 1, 8, 64])),
            feat_stride=int(rng.choice([0, 1, 2, 3, 64, 4096])),
            out_base=base.out_base + int(rng.integers(0, 4)),
            out_stride=int(rng.choice([0, 3, 6, 64, 4096]))))
    await check_descriptors(env, descriptors)


# write responses of EXOKAY

@cocotb.test()
async def test_row_write_exokay(dut):
    env = await bring_up(dut)
    spec = make_job(env, degrees(env.rng.integers(1, 5, 8)), 16, rows=16)
    job = env.post(0, spec)
    first_line = spec.out_base // LINE * LINE
    env.memory.write_fault_lines.add(first_line)
    env.out_mem.fault_resp = EXOKAY
    await env.doorbell(0)
    env.match((await env.wait_records(1))[0])
    await env.drain()

    answered = [e for e in env.out_mem.log if e["resp"] == EXOKAY]
    if not answered:
        raise TestFailure("stimulus: no row burst was answered EXOKAY")
    node = resolve_write_faults(job.result, env.memory.write_fault_lines)
    want = (STATUS_ERROR, ERR_OUT_WRITE, node, 0, okay_rows(env, job))
    rec = job.record
    got = (rec.status, rec.err, rec.node, rec.edge, rec.rows_written)
    if got != want or node != spec.node_first or rec.rows_written >= 8:
        raise TestFailure(f"record after an EXOKAY row burst (status, err, node, edge, rows): "
                          f"{got}, expected {want} with node {spec.node_first} and fewer than 8 rows")


@cocotb.test()
async def test_record_write_exokay(dut):
    env = await bring_up(dut)
    base, _ = env.cpl
    env.memory.write_fault_lines.add(base)
    env.out_mem.fault_resp = EXOKAY
    job = env.post(0, make_job(env, degrees(env.rng.integers(1, 5, 20)), 16, irq_en=1))
    await env.doorbell(0)

    value = await poll(env, REG_CPL_ERR, lambda v: v & 1, 40_000, "CPL_ERR.valid")
    want = 1 | job.ring << 1 | job.desc.job_id << 16
    if value != want:
        raise TestFailure(f"CPL_ERR {value:#x}, expected {want:#x}")
    irq = await env.read(REG_IRQ_STATUS)
    if not irq & 4:
        raise TestFailure(f"IRQ_STATUS {irq:#x} without cpl_write_err")
    await ClockCycles(dut.clk, 1000)
    prod = await env.read(REG_CPL_PROD)
    if prod != 0:
        raise TestFailure(f"CPL_PROD {prod} moved over the record answered EXOKAY")
    if await env.read(REG_RING + RING_HEAD) != 1:
        raise TestFailure("stimulus: the job was not dispatched")

    # give the slot up so the block drains
    await env.write(REG_CPL_ERR, 1)
    await poll(env, REG_CPL_PROD, lambda v: v == 1, 20_000, "CPL_PROD passing the given-up slot")
    env.check_rows(job)
    await env.drain()


# AXI attributes

def attribute_problems(name, seen, want):
    return [f"{name}: {count} transfers with {dict(zip(READ_ATTRIBUTES, values))}, expected "
            f"{dict(zip(READ_ATTRIBUTES, want))}" for values, count in seen.items() if values != want]


@cocotb.test()
async def test_axi_attributes(dut):
    env = await bring_up(dut)
    specs = []
    for bypass in (1, 0):
        indptr = degrees(env.rng.integers(2, 12, 48))
        specs.append(make_job(env, indptr, 64, rows=96, op=OP_WSUM, bypass=bypass))
    await env.run_jobs(specs)

    problems = attribute_problems("descriptor port", env.desc_mem.attributes, DESC_AR)
    ports = int(dut.FEAT_PORTS.value)
    outstanding = int(dut.FEAT_OUTSTANDING.value)
    for index, port in enumerate(env.feat_mem):
        problems += attribute_problems(f"feature port {index}", port.attributes, FEAT_AR)
        if index < ports and not port.ar_count:
            problems.append(f"stimulus: feature port {index} carried no read")
        high = [i for i in port.ids if i >= outstanding]
        if high:
            problems.append(f"feature port {index}: ARID {max(high)} not below {outstanding}")
    for values, count in env.out_mem.attributes.items():
        fields = dict(zip(WRITE_ATTRIBUTES, values))
        wrong = {k: v for k, v in fields.items() if k in OUT_AW_FIXED and v != OUT_AW_FIXED[k]}
        if wrong or not 0 <= fields["awlen"] <= 15:
            problems.append(f"output port: {count} bursts with {fields}, expected {OUT_AW_FIXED} "
                            f"and awlen 0 to 15")

    cpl_base, size_log2 = env.cpl
    records = [e for e in env.out_mem.log if cpl_base <= e["addr"] < cpl_base + (LINE << size_log2)]
    if len(records) != len(specs) or len(records) == len(env.out_mem.log):
        problems.append(f"stimulus: {len(records)} record writes in {len(env.out_mem.log)} bursts")
    if problems:
        raise TestFailure("; ".join(problems[:8]))


# feature table that ends at 2^48

async def table_end_at_top(dut, bypass):
    env = await bring_up(dut, mem_base=TOP - MEM_SIZE)
    spec = make_job(env, [0, 2], 16, indices=[7, 6], rows=8, bypass=bypass)
    if (spec.feat_rows, spec.feat_lines, spec.feat_stride) != (8, 8, 64):
        raise TestFailure(f"stimulus: table of {spec.feat_rows} rows in {spec.feat_lines} lines")

    # move the table so that its last line is the last of the address space
    feat_base = TOP - LINE * spec.feat_lines
    env.memory.write(feat_base, env.memory.read(spec.feat_base, LINE * spec.feat_lines))
    env.tables[-1] = (feat_base, TOP)
    await env.run_jobs([spec.copy(feat_base=feat_base)])
    if not env.feat_mem[0].ar_count + env.feat_mem[1].ar_count:
        raise TestFailure("stimulus: no feature read")


@cocotb.test()
async def test_table_end_at_top_bypassed(dut):
    await table_end_at_top(dut, bypass=1)


@cocotb.test()
async def test_table_end_at_top_cached(dut):
    await table_end_at_top(dut, bypass=0)
