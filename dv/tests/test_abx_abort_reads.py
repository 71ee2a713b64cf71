import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from abx_model import Record
from abx_model.desc import ERR_ABORT, LINE, OP_WSUM, STATUS_ABORTED
from abx_tb import TestFailure, bring_up, graphs
from abx_tb.env import REG_ABORT
from abx_tb.jobs import make_job
from abx_tb.review import hold_lines

HELD = 400
# index and weight reads of an aborted job that can still be issued after the abort
STREAM_READS_AFTER_ABORT = 6
JOB_READS_AFTER_ABORT = 10


class DescReturns:
    """AR and R times of every line read on the descriptor port."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.issued = []
        self.returned = []
        self.by_id = {}
        cocotb.start_soon(self._run())

    def _high(self, name):
        return str(getattr(self.dut, name).value) == "1"

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            now = self.cycles.now
            if self._high("m_axi_desc_rvalid") and self._high("m_axi_desc_rready") \
                    and self._high("m_axi_desc_rlast"):
                rid = int(self.dut.m_axi_desc_rid.value)
                addrs = self.by_id.get(rid)
                if not addrs:
                    raise TestFailure(f"descriptor-port return on ID {rid} with no read outstanding")
                self.returned.append((now, addrs.pop(0)))
            if self._high("m_axi_desc_arvalid") and self._high("m_axi_desc_arready"):
                addr = int(self.dut.m_axi_desc_araddr.value)
                self.by_id.setdefault(int(self.dut.m_axi_desc_arid.value), []).append(addr)
                self.issued.append((now, addr))

    def ars(self, lines):
        return [c for c, a in self.issued if a in lines]

    def returns(self, lines):
        return [c for c, a in self.returned if a in lines]


class WriteTime:
    """Cycle of the last register write handshake (the later of AW and W)."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.aw = self.w = None
        cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            if str(d.s_axil_awvalid.value) == "1" and str(d.s_axil_awready.value) == "1":
                self.aw = self.cycles.now
            if str(d.s_axil_wvalid.value) == "1" and str(d.s_axil_wready.value) == "1":
                self.w = self.cycles.now

    @property
    def last(self):
        return max(self.aw, self.w)


def lines_of(base, count):
    if not count:
        return set()
    return set(range(base // LINE * LINE, base + 4 * count, LINE))


def job_lines(job):
    """Row-pointer, index and weight lines that any read of the job can touch."""
    d = job.desc
    pointers = lines_of(d.rowptr_base + 4 * d.node_first, d.node_count + 1)
    edges = job.edge_count
    index = lines_of(d.col_base, edges)
    weight = lines_of(d.weight_base, edges) if d.op == OP_WSUM else set()
    return pointers, index, weight


def final_line(job):
    d = job.desc
    return (d.rowptr_base + 4 * (d.node_first + d.node_count)) // LINE * LINE


def post_job(env, ring, nodes, avg, rows=128, row_len=16, **fields):
    indptr, indices = graphs.uniform(nodes, avg, rows, env.rng)
    job = env.post(ring, make_job(env, indptr, row_len, indices=indices, rows=rows, **fields))
    job.edge_count = int(indptr[-1])
    return job


def record_cycle(env, job):
    """AW start of the completion record write of the job."""
    base, size_log2 = env.cpl
    for entry in env.out_mem.log:
        if base <= entry["addr"] < base + (64 << size_log2):
            rec, _ = Record.from_bytes(entry["lines"][0][1][:64])
            if (rec.ring, rec.ring_index) == (job.ring, job.index):
                return env.out_mem.started(entry)
    raise TestFailure(f"no completion record write seen for ring {job.ring} index {job.index}")


async def wait_for(env, condition, limit, what):
    end = env.cycles.now + limit
    while not condition():
        if env.cycles.now > end:
            raise TestFailure(f"stimulus: {what} not seen within {limit} cycles")
        await ClockCycles(env.dut.clk, 1)


async def run_abort_case(dut, hold, a_nodes=24):
    """Job A (ring 0) is short, job B (ring 1, weighted sum) follows it, and the lines of B
    named by hold come back HELD cycles after their AR. Ring 1 is aborted while the first of
    them is in flight, and job C (ring 2) is posted behind the abort."""
    env = await bring_up(dut, rings=(0, 1, 2), budget=600_000)
    reads = DescReturns(dut, env.cycles)
    writes = WriteTime(dut, env.cycles)
    a = post_job(env, 0, nodes=a_nodes, avg=3 if hold != "none" else 8)
    b = post_job(env, 1, nodes=100, avg=6, op=OP_WSUM)
    c = post_job(env, 2, nodes=47, avg=5)
    pointers, index, weight = job_lines(b)
    # arrays of one job can share a line, which then counts as a pointer line
    held = {"pointers": pointers, "index": (index | weight) - pointers, "none": set()}[hold]
    hold_lines([env.desc_mem], {addr: HELD for addr in held})

    await env.doorbell(0)
    await wait_for(env, lambda: reads.ars({final_line(a)}), 5000, "job A's final pointer line")
    await env.doorbell(1)
    if hold == "none":
        # B's range is out once its pointer lines are in
        await wait_for(env, lambda: len(reads.returns(pointers)) == len(pointers), 20000,
                       "the pointer lines of job B")
        await ClockCycles(dut.clk, 20)
        held = pointers
    else:
        await wait_for(env, lambda: reads.ars(held), 20000, f"a held {hold} line of job B")
    first_held = min(reads.ars(held))
    await env.write(REG_ABORT, 2)
    effect = writes.last + 1
    if hold != "none" and min(reads.returns(held) or [effect]) < effect:
        raise TestFailure("stimulus: a held line of job B returned before the abort")
    await env.doorbell(2)

    records = await env.wait_records(3)
    for rec in records:
        env.match(rec)
    for job in (a, c):
        env.check_record(job)
        env.check_rows(job)
    rec = b.record
    dut._log.info("job B record %s, abort effect at cycle %d, first held AR at %d", rec, effect,
                  first_held)
    if rec.status == STATUS_ABORTED:
        if (rec.err, rec.node, rec.edge, rec.rows_written) != (ERR_ABORT, 0, 0, 0):
            raise TestFailure(f"job B record {rec}")
    else:
        env.check_record(b)
        env.check_rows(b)
    await env.drain()

    # the record of B follows every return of a read of B
    b_lines = pointers | index | weight
    issued = reads.ars(b_lines)
    back = reads.returns(b_lines)
    if len(issued) != len(back):
        raise TestFailure(f"job B: {len(issued)} reads issued, {len(back)} returned")
    written = record_cycle(env, b)
    dut._log.info("job B: %d reads, last return at cycle %d, record AW at cycle %d",
                  len(issued), max(back), written)
    if written <= max(back):
        raise TestFailure(f"job B's record was written at cycle {written}, before its last read "
                          f"returned at cycle {max(back)}")

    # index and weight reads of B after the abort stay within the bound
    total = 0
    for name, lines in (("index", index - pointers), ("weight", weight - pointers - index)):
        late = [cycle for cycle in reads.ars(lines) if cycle > effect]
        total += len(late)
        dut._log.info("job B: %d %s reads issued after the abort", len(late), name)
        if len(late) > STREAM_READS_AFTER_ABORT:
            raise TestFailure(f"job B: {len(late)} {name} reads issued after the abort took effect")
    if total > JOB_READS_AFTER_ABORT:
        raise TestFailure(f"job B: {total} index and weight reads issued after the abort took effect")

    # C's final pointer line went out while lines of B were still in flight
    c_final = min(reads.ars({final_line(c)}))
    if hold != "none" and c_final >= max(back):
        raise TestFailure(f"stimulus: job C's final pointer line was read at cycle {c_final}, "
                          f"after every line of B had returned ({max(back)})")
    for job in (a, c):
        want = set(job.result.desc_lines)
        got = {addr for _, addr in reads.issued if addr in want}
        if got != want:
            raise TestFailure(f"job on ring {job.ring}: array lines read differ from the model")


@cocotb.test()
async def test_abort_with_pointer_lines_held(dut):
    await run_abort_case(dut, "pointers")


@cocotb.test()
async def test_abort_with_prefetched_index_lines_held(dut):
    await run_abort_case(dut, "index")


@cocotb.test()
async def test_abort_with_stream_opened_early(dut):
    """Ring 1 is aborted after B's range has been sent behind a long job A, with no line
    held."""
    await run_abort_case(dut, "none", a_nodes=300)


@cocotb.test()
async def test_first_pointer_at_line_end(dut):
    """rowptr[node_first] ends a line and the next pointer, on the following line, is below
    it, so the range opened from the first and final pointers is not empty while the job
    fails at node_first. A job of another ring runs behind it."""
    env = await bring_up(dut, rings=(0, 1))
    indptr = np.concatenate([[0], np.cumsum(np.full(131, 6))]).astype(np.int64)
    indptr[32] = indptr[31] - 5
    bad = env.post(0, make_job(env, indptr, 16, rows=64, node_first=31, node_count=100))
    if (bad.desc.rowptr_base + 4 * 31) % LINE != LINE - 4:
        raise TestFailure("stimulus: rowptr[node_first] does not end a line")
    other = post_job(env, 1, nodes=40, avg=4)
    await env.doorbell(0)
    await env.doorbell(1)
    for rec in await env.wait_records(2):
        env.match(rec)
    for job in (bad, other):
        env.check_record(job)
        env.check_rows(job)
    dut._log.info("job at node_first 31: %s", bad.record)
    await env.drain()
