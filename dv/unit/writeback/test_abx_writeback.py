import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from layouts import CPL_DONE, JOB_CTX, pack, unpack, width

CLOCK_NS = 2.5
MAX_BEATS = 16
DRAIN_CYCLES = 64
MAX_OUTSTANDING = 16

# packed layouts from abx_pkg, most significant field first
OUT_PIECE = [
    ("kind", 2), ("tag", 2), ("node", 32), ("row_off", 13), ("nbytes", 7), ("data", 512),
    ("row_last", 1), ("extra_rows", 2), ("status", 4), ("err", 8), ("err_node", 32), ("err_edge", 32),
]
LIST_REC = [
    ("kind", 2), ("tag", 2), ("node", 32), ("run", 32), ("pos", 7), ("picks", 2), ("index", 64),
    ("last", 1), ("err", 8), ("err_edge", 32),
]
LIST_PICKS, LIST_ZERO, LIST_END, LIST_JOB = range(4)
EVENTS = ([("active", 1), ("edges", 3), ("rows", 4)]
          + [(n, 1) for n in ("tree_busy", "feat_beat0", "feat_beat1", "index_stall")]
          + [("cache_lookup", 3)]
          + [(n, 4) for n in ("cache_hit", "cache_miss", "cache_merge", "cache_bypass")]
          + [(n, 2) for n in ("pf_n", "pf_p", "pf_a", "pf_alpha", "pf_b", "pf_beta", "pf_d",
                              "pf_delta", "pf_md", "pf_mf", "pf_mp", "pf_m")]
          + [("pick", 2), ("pick_replace", 2)]
          + [(n, 3) for n in ("pick_lookup", "pick_hit", "pick_miss", "pick_merge")])
# counter_e order
COUNTERS = ["active", "feat_beat0", "feat_beat1", "tree_busy", "index_stall", "edges", "rows",
            "cache_lookup", "cache_hit", "cache_miss", "cache_merge", "cache_bypass", "pf_n",
            "pf_p", "pf_a", "pf_alpha", "pf_b", "pf_beta", "pf_d", "pf_delta", "pf_md", "pf_mf",
            "pf_mp", "pf_m", "pick", "pick_replace", "pick_lookup", "pick_hit", "pick_miss",
            "pick_merge"]
STATUS_OK, STATUS_INVALID, STATUS_ERROR, STATUS_ABORTED = range(4)
ERR_DESC_FETCH, ERR_DESC_CHECK, ERR_FEAT_READ, ERR_OUT_WRITE, ERR_ABORT = 1, 2, 8, 9, 10
ERR_INDEX_READ, ERR_INDEX_RANGE = 5, 7
OP_SAMPLE, OUT_INT32 = 5, 2
CPL_BASE = 0x7_0000_0000


class Job:
    def __init__(self, rng, tag, job_id, base, stride, row_bytes, first, count, cpl_index,
                 end_status=STATUS_OK, end_err=0, end_node=0, abort_after=None, invalid=False,
                 fetch_error=False):
        self.tag = tag
        self.ctx = dict(job_id=job_id, ring=job_id % 4, ring_index=job_id * 3 % 65536,
                        cpl_index=cpl_index, out_base=base, out_stride=stride,
                        out_row_bytes=row_bytes, invalid=int(invalid),
                        bad=0x7021 if invalid else 0, fetch_error=int(fetch_error))
        self.first = first
        self.count = 0 if (invalid or fetch_error) else count
        self.rows = {n: bytes(rng.getrandbits(8) for _ in range(row_bytes))
                     for n in range(first, first + self.count)}
        self.end = dict(status=end_status, err=end_err, err_node=end_node, err_edge=0)
        self.abort_after = abort_after

    def row_addr(self, node):
        return self.ctx["out_base"] + node * self.ctx["out_stride"]

    def pieces(self, rng, size=None, shared=False):
        """Pieces of each row; with shared, whole rows of one line are also sent several to a piece."""
        if shared:
            return self.shared_pieces(rng)
        out = []
        for node, data in self.rows.items():
            offset = 0
            while offset < len(data):
                take = min(len(data) - offset, size or rng.choice([64, 64, rng.randint(1, 64)]))
                out.append(dict(kind=0, tag=self.tag, node=node, row_off=offset, nbytes=take,
                                data=int.from_bytes(data[offset:offset + take], "little"),
                                row_last=int(offset + take == len(data))))
                offset += take
        out.append(dict(kind=1, tag=self.tag, **self.end))
        return out

    def shared_pieces(self, rng, most=False):
        row_bytes = self.ctx["out_row_bytes"]
        assert row_bytes in (16, 32) and self.ctx["out_stride"] == row_bytes
        assert self.ctx["out_base"] % row_bytes == 0
        out = []
        nodes = sorted(self.rows)
        index = 0
        while index < len(nodes):
            room = (64 - self.row_addr(nodes[index]) % 64) // row_bytes
            take = min(room, len(nodes) - index, 4 if most else rng.choice([1, 4, 4, 4]))
            group = nodes[index:index + take]
            data = b"".join(self.rows[n] for n in group)
            out.append(dict(kind=0, tag=self.tag, node=group[0], row_off=0, nbytes=len(data),
                            data=int.from_bytes(data, "little"), row_last=1, extra_rows=take - 1))
            index += take
        out.append(dict(kind=1, tag=self.tag, **self.end))
        return out

    def expected_bursts(self):
        """Runs of consecutive lines of this job, cut at 4 KB and at 16 beats."""
        lines = sorted({(self.row_addr(n) + b) >> 6 for n, d in self.rows.items()
                        for b in range(len(d))})
        bursts = []
        for line in lines:
            if (bursts and line == bursts[-1][0] + bursts[-1][1] and line % 64 != 0
                    and bursts[-1][1] < MAX_BEATS):
                bursts[-1][1] += 1
            else:
                bursts.append([line, 1])
        return [(start << 6, length - 1) for start, length in bursts]


class Bench:
    def __init__(self, dut, seed, jobs, aw_pause=0.2, w_pause=0.2, b_delay=(1, 40),
                 error_lines=()):
        self.dut = dut
        self.rng = random.Random(seed)
        self.jobs = jobs
        self.aw_pause = aw_pause
        self.w_pause = w_pause
        self.b_delay = b_delay
        self.error_lines = set(error_lines)
        self.memory = {}
        self.writes_per_byte = {}
        self.aw_queue = []
        self.w_queue = []
        self.b_queue = []
        self.aw_log = []
        self.b_log = []
        self.done = []
        self.cycle = 0
        self.aw_start = None
        self.max_outstanding = 0
        self.abort = 0
        self.abort_cycle = {}
        self.events = {}
        self.list_queue = []
        self.list_pause = 0.2

    async def start(self):
        dut = self.dut
        for name in ["job_ctx_i", "job_abort_i", "out_valid_i", "out_i", "list_valid_i", "list_i",
                     "cpl_base_i",
                     "cpl_size_log2_i", "events_i", "cnt_rd_idx_i", "cnt_clear_i",
                     "m_axi_awready_i", "m_axi_wready_i", "m_axi_bid_i", "m_axi_bresp_i",
                     "m_axi_bvalid_i"]:
            getattr(dut, name).value = 0
        dut.cpl_base_i.value = CPL_BASE
        dut.cpl_size_log2_i.value = 4
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        assert int(dut.m_axi_awvalid_o.value) == 0 and int(dut.m_axi_wvalid_o.value) == 0
        assert int(dut.m_axi_bready_o.value) == 0
        dut.rst_ni.value = 1
        self.set_contexts()
        cocotb.start_soon(self._subordinate())
        cocotb.start_soon(self._lists())

    def set_contexts(self):
        flat = 0
        w = width(JOB_CTX)
        for job in self.jobs:
            flat |= pack(JOB_CTX, job.ctx) << (w * job.tag)
        self.dut.job_ctx_i.value = flat

    async def _subordinate(self):
        dut = self.dut
        rng = self.rng
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.m_axi_awready_i.value = int(rng.random() >= self.aw_pause)
            dut.m_axi_wready_i.value = int(rng.random() >= self.w_pause)
            dut.m_axi_bvalid_i.value = 0
            if self.b_queue and self.b_queue[0][0] <= self.cycle:
                dut.m_axi_bvalid_i.value = 1
                dut.m_axi_bresp_i.value = self.b_queue[0][1]
            dut.job_abort_i.value = self.abort
            await ReadOnly()
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                self.b_log.append((self.cycle, self.b_queue.pop(0)))
            # a burst starts in the cycle its AWVALID is first raised
            if int(dut.m_axi_awvalid_o.value) and self.aw_start is None:
                self.aw_start = self.cycle
            if int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value):
                aw = dict(addr=int(dut.m_axi_awaddr_o.value), len=int(dut.m_axi_awlen_o.value),
                          size=int(dut.m_axi_awsize_o.value), burst=int(dut.m_axi_awburst_o.value),
                          id=int(dut.m_axi_awid_o.value), cycle=self.cycle, start=self.aw_start)
                self.aw_queue.append(aw)
                self.aw_log.append(aw)
                self.aw_start = None
            if int(dut.m_axi_wvalid_o.value) and int(dut.m_axi_wready_i.value):
                self.w_queue.append((int(dut.m_axi_wdata_o.value), int(dut.m_axi_wstrb_o.value),
                                     int(dut.m_axi_wlast_o.value)))
            self.max_outstanding = max(self.max_outstanding, len(self.aw_log) - len(self.b_log))
            if int(dut.cpl_done_valid_o.value):
                self.done.append((self.cycle, unpack(CPL_DONE, int(dut.cpl_done_o.value))))
            self._apply()

    def _apply(self):
        while self.aw_queue and len(self.w_queue) > self.aw_queue[0]["len"]:
            aw = self.aw_queue.pop(0)
            error = False
            for beat in range(aw["len"] + 1):
                data, strb, last = self.w_queue.pop(0)
                assert last == int(beat == aw["len"]), "WLAST out of place"
                line = (aw["addr"] >> 6) + beat
                error |= line in self.error_lines
                for b in range(64):
                    if strb >> b & 1:
                        addr = (line << 6) + b
                        self.memory[addr] = (data >> (8 * b)) & 0xFF
                        self.writes_per_byte[addr] = self.writes_per_byte.get(addr, 0) + 1
            delay = self.rng.randint(*self.b_delay)
            due = max(self.cycle + delay, self.b_queue[-1][0] + 1 if self.b_queue else 0)
            self.b_queue.append((due, 2 if error else 0, aw["addr"], aw["len"]))

    async def _lists(self):
        """List records in order, with pauses; a record may abort its job once taken."""
        dut = self.dut
        while True:
            if not self.list_queue:
                await FallingEdge(dut.clk_i)
                continue
            record = self.list_queue.pop(0)
            while self.rng.random() < self.list_pause:
                dut.list_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.list_i.value = pack(LIST_REC, record)
            dut.list_valid_i.value = 1
            while True:
                await ReadOnly()
                fire = int(dut.list_ready_o.value)
                await FallingEdge(dut.clk_i)
                if fire:
                    break
            dut.list_valid_i.value = 0
            if record.get("abort"):
                self.abort |= 1 << record["tag"]
                self.abort_cycle[record["tag"]] = self.cycle
                dut.job_abort_i.value = self.abort

    async def drive(self, pieces, gap=0.2, lists=True):
        """Pieces in order; with lists, each job end's LIST_JOB record is queued first."""
        dut = self.dut
        if lists:
            self.list_queue += [dict(kind=LIST_JOB, tag=p["tag"]) for p in pieces if p["kind"] == 1]
        for piece in pieces:
            while self.rng.random() < gap:
                await FallingEdge(dut.clk_i)
                dut.out_valid_i.value = 0
            dut.out_i.value = pack(OUT_PIECE, piece)
            dut.out_valid_i.value = 1
            while True:
                await ReadOnly()
                fire = int(dut.out_ready_o.value)
                await FallingEdge(dut.clk_i)
                if fire:
                    break
            dut.out_valid_i.value = 0
            for job in self.jobs:
                if job.abort_after is not None and piece.get("node") == job.abort_after \
                        and piece["tag"] == job.tag and job.tag not in self.abort_cycle:
                    self.abort |= 1 << job.tag
                    self.abort_cycle[job.tag] = self.cycle
                    dut.job_abort_i.value = self.abort

    async def wait_done(self, count, limit=20000):
        for _ in range(limit):
            if len(self.done) >= count:
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError(f"{len(self.done)} of {count} completions")

    def record(self, job):
        base = CPL_BASE + 64 * job.ctx["cpl_index"]
        raw = bytes(self.memory.get(base + i, 0xEE) for i in range(64))
        return [int.from_bytes(raw[4 * k:4 * k + 4], "little") for k in range(16)]


def row_bursts(bench, job):
    lo = job.ctx["out_base"] + job.first * job.ctx["out_stride"]
    hi = lo + max(job.count, 1) * job.ctx["out_stride"] + 64
    return [a for a in bench.aw_log if lo - 64 < a["addr"] < hi]


def check_job(bench, job, status, err, node=0, edge=0, rows=None, check_memory=True):
    words = bench.record(job)
    ctx = job.ctx
    assert words[0] == ctx["job_id"] | ctx["ring"] << 16 | status << 20 | err << 24, hex(words[0])
    assert words[1] == ctx["ring_index"]
    assert words[2] == node and words[3] == edge, (words[2], words[3])
    if rows is not None:
        assert words[4] == rows, (words[4], rows)
    assert words[5] == ctx["bad"]
    assert all(w == 0 for w in words[6:])
    done = [d for _, d in bench.done if d["tag"] == job.tag]
    assert done and done[-1]["status"] == status and done[-1]["err"] == err
    assert done[-1]["rows_written"] == words[4] and done[-1]["record_ok"] == 1
    if check_memory:
        for n, data in job.rows.items():
            base = job.row_addr(n)
            got = bytes(bench.memory.get(base + i, 0xEE) for i in range(len(data)))
            assert got == data, f"row {n} of job {ctx['job_id']}"


def check_protocol(bench, jobs):
    assert bench.max_outstanding <= MAX_OUTSTANDING, bench.max_outstanding
    for aw in bench.aw_log:
        assert aw["size"] == 6 and aw["burst"] == 1 and aw["id"] == 0
        assert aw["len"] < MAX_BEATS
        assert (aw["addr"] >> 12) == ((aw["addr"] + 64 * aw["len"]) >> 12), "4 KB crossed"
    assert all(v == 1 for v in bench.writes_per_byte.values()), "byte written twice"
    # nothing outside the rows and the records
    allowed = set()
    for job in jobs:
        for n, d in job.rows.items():
            allowed.update(range(job.row_addr(n), job.row_addr(n) + len(d)))
        allowed.update(range(CPL_BASE + 64 * job.ctx["cpl_index"],
                             CPL_BASE + 64 * job.ctx["cpl_index"] + 64))
    stray = [a for a in bench.writes_per_byte if a not in allowed]
    assert not stray, hex(stray[0])


def layout(rng, count):
    """Jobs with a mix of row sizes, strides and alignments in separate regions."""
    jobs = []
    cases = [(256, 256), (24, 24), (100, 100), (4096, 4096), (8, 40), (2, 2), (60, 68),
             (130, 200), (64, 64), (4, 4)]
    for i in range(count):
        row_bytes, stride = cases[i % len(cases)]
        base = 0x1_0000_0000 * (i + 1) + rng.randrange(0, 4096, 2) + 2048 * (i % 2)
        jobs.append(dict(base=base, stride=stride, row_bytes=row_bytes,
                         first=rng.randrange(0, 50), count=rng.randint(1, 60)))
    return jobs


@cocotb.test()
async def rows_records_and_bursts(dut):
    rng = random.Random(11)
    specs = layout(rng, 10)
    jobs = [Job(rng, i % 4, 0x100 + i, s["base"], s["stride"], s["row_bytes"], s["first"],
                s["count"], i) for i, s in enumerate(specs)]
    # jobs run four at a time, since tags are reused only after completion
    bench = Bench(dut, 11, jobs[:4])
    await bench.start()
    done = 0
    for start in range(0, len(jobs), 4):
        group = jobs[start:start + 4]
        bench.jobs = group
        bench.set_contexts()
        for job in group:
            await bench.drive(job.pieces(rng))
        done += len(group)
        await bench.wait_done(done)
        for job in group:
            check_job(bench, job, STATUS_OK, 0, rows=job.count)
            assert [(a["addr"], a["len"]) for a in row_bursts(bench, job)] \
                == job.expected_bursts(), job.ctx["job_id"]
    bench.jobs = jobs
    check_protocol(bench, jobs)
    assert [d["tag"] for _, d in bench.done] == [j.tag for j in jobs]


@cocotb.test()
async def full_rate_stream(dut):
    rng = random.Random(12)
    job = Job(rng, 1, 7, 0x2_0000_0000, 256, 256, 0, 400, 3)
    bench = Bench(dut, 12, [job], aw_pause=0.0, w_pause=0.0, b_delay=(20, 20))
    await bench.start()
    pieces = job.pieces(rng, size=64)
    start = bench.cycle
    await bench.drive(pieces, gap=0.0)
    await bench.wait_done(1)
    beats = sum(a["len"] + 1 for a in bench.aw_log)
    cycles = bench.cycle - start
    check_job(bench, job, STATUS_OK, 0, rows=400)
    dut._log.info("%d beats in %d cycles", beats, cycles)
    # pipeline fill, one B round trip and the record are the only overhead
    assert cycles < beats + 120, (beats, cycles)


@cocotb.test()
async def long_write_latency(dut):
    rng = random.Random(21)
    # one-beat bursts against a slow memory reach the outstanding limit
    job = Job(rng, 0, 0x41, 0xC_0000_0000 + 1000, 128, 20, 0, 100, 9)
    bench = Bench(dut, 21, [job], aw_pause=0.0, w_pause=0.0, b_delay=(200, 200))
    await bench.start()
    await bench.drive(job.pieces(rng), gap=0.0)
    await bench.wait_done(1)
    check_job(bench, job, STATUS_OK, 0, rows=100)
    check_protocol(bench, [job])
    assert bench.max_outstanding == MAX_OUTSTANDING


@cocotb.test()
async def special_jobs(dut):
    rng = random.Random(13)
    jobs = [
        Job(rng, 0, 0x10, 0x3_0000_0000, 48, 40, 5, 30, 0, end_status=STATUS_ERROR,
            end_err=ERR_FEAT_READ, end_node=35),
        Job(rng, 1, 0x11, 0x4_0000_0000, 64, 64, 0, 10, 1, invalid=True),
        Job(rng, 2, 0, 0x5_0000_0000, 64, 64, 0, 10, 2, fetch_error=True),
        Job(rng, 3, 0x13, 0x6_0000_0000, 64, 64, 0, 0, 3),
    ]
    bench = Bench(dut, 13, jobs)
    await bench.start()
    for job in jobs:
        await bench.drive(job.pieces(rng))
    await bench.wait_done(4)
    check_job(bench, jobs[0], STATUS_ERROR, ERR_FEAT_READ, node=35, rows=30)
    check_job(bench, jobs[1], STATUS_INVALID, 2, rows=0)
    check_job(bench, jobs[2], STATUS_ERROR, ERR_DESC_FETCH, rows=0)
    check_job(bench, jobs[3], STATUS_OK, 0, rows=0)
    check_protocol(bench, jobs)


async def run_write_error(dut, seed, stride, row_bytes, b_delay, aw_pause, base_offset=1000, shared=False):
    rng = random.Random(seed)
    job = Job(rng, 2, 0x21, 0x8_0000_0000 + base_offset, stride, row_bytes, 0, 200, 5)
    other = Job(rng, 3, 0x22, 0x9_0000_0000, 128, 128, 0, 50, 6)
    bursts = job.expected_bursts()
    failing = bursts[4]
    bad_line = (failing[0] >> 6) + failing[1]
    bench = Bench(dut, seed, [job, other], error_lines={bad_line}, b_delay=b_delay,
                  aw_pause=aw_pause)
    await bench.start()
    await bench.drive(job.pieces(rng, shared=shared))
    await bench.drive(other.pieces(rng))
    await bench.wait_done(2)
    # first node with a byte in the failing burst
    lo, hi = failing[0], failing[0] + 64 * (failing[1] + 1)
    first_node = min(n for n in job.rows if job.row_addr(n) + job.ctx["out_row_bytes"] > lo
                     and job.row_addr(n) < hi)
    error_seen = [c for c, b in bench.b_log if b[1] == 2][0]
    issued = row_bursts(bench, job)
    assert all(a["start"] <= error_seen for a in issued), "burst after the error response"
    # rows whose every byte lies in bursts answered OKAY
    ok_bytes = set()
    for c, (_, resp, addr, length) in bench.b_log:
        if resp == 0:
            ok_bytes.update(range(addr, addr + 64 * (length + 1)))
    rows = sum(all(job.row_addr(n) + b in ok_bytes for b in range(len(d)))
               for n, d in job.rows.items())
    check_job(bench, job, STATUS_ERROR, ERR_OUT_WRITE, node=first_node, rows=rows,
              check_memory=False)
    check_job(bench, other, STATUS_OK, 0, rows=50)
    check_protocol(bench, [job, other])


@cocotb.test()
async def write_error(dut):
    await run_write_error(dut, 14, 200, 130, (30, 60), 0.2)


# one-beat bursts leave the AW channel every cycle, so one is due in the
# very cycle of the error response. each seed is a test of its own, because
# a bench keeps running until its test ends.
@cocotb.test()
@cocotb.parametrize(seed=[17, 18, 19, 20])
async def write_error_short_bursts(dut, seed):
    await run_write_error(dut, seed, 128, 20, (8, 12), 0.0)


# rows sent several to a piece count and fail by the same rules as rows sent
# alone. each case is a test of its own, because a bench keeps running until
# its test ends.
@cocotb.test()
async def write_error_shared_rows_32(dut):
    await run_write_error(dut, 22, 32, 32, (8, 30), 0.1, base_offset=992, shared=True)


@cocotb.test()
async def write_error_shared_rows_16(dut):
    """The failing burst is the last of the job."""
    await run_write_error(dut, 23, 16, 16, (8, 30), 0.1, base_offset=1008, shared=True)


@cocotb.test()
async def write_error_shared_rows_aligned(dut):
    await run_write_error(dut, 24, 32, 32, (8, 30), 0.0, base_offset=0, shared=True)


@cocotb.test()
async def shared_rows_records_and_bursts(dut):
    """Whole rows of one line sent together merge with their neighbours and burst as rows sent alone."""
    rng = random.Random(25)
    jobs = [Job(rng, tag, 0x200 + tag, 0x1_0000_0000 * (tag + 1) + offset, row_bytes, row_bytes,
                rng.randrange(0, 9), count, tag)
            for tag, (row_bytes, offset, count) in enumerate([(32, 0, 300), (16, 48, 301), (32, 4064, 77),
                                                              (16, 4080, 5)])]
    bench = Bench(dut, 25, jobs)
    await bench.start()
    for job in jobs:
        await bench.drive(job.pieces(rng, shared=True))
    await bench.wait_done(len(jobs))
    for job in jobs:
        check_job(bench, job, STATUS_OK, 0, rows=job.count)
        assert [(a["addr"], a["len"]) for a in row_bursts(bench, job)] == job.expected_bursts(), \
            job.ctx["job_id"]
    check_protocol(bench, jobs)


@cocotb.test()
async def full_rate_shared_rows(dut):
    """32-byte rows two to a piece leave at one beat per cycle."""
    rng = random.Random(26)
    job = Job(rng, 1, 8, 0x2_0000_0000, 32, 32, 0, 800, 3)
    bench = Bench(dut, 26, [job], aw_pause=0.0, w_pause=0.0, b_delay=(20, 20))
    await bench.start()
    pieces = job.shared_pieces(rng, most=True)
    start = bench.cycle
    await bench.drive(pieces, gap=0.0)
    await bench.wait_done(1)
    beats = sum(a["len"] + 1 for a in bench.aw_log)
    cycles = bench.cycle - start
    check_job(bench, job, STATUS_OK, 0, rows=800)
    row_beats = sum(a["len"] + 1 for a in row_bursts(bench, job))
    dut._log.info("%d rows in %d beats over %d cycles", 800, row_beats, cycles)
    assert row_beats == 400 and cycles < beats + 120, (row_beats, cycles)


@cocotb.test()
async def abort_drain(dut):
    rng = random.Random(15)
    job = Job(rng, 1, 0x31, 0xA_0000_0000, 256, 256, 0, 300, 7, abort_after=40)
    other = Job(rng, 2, 0x32, 0xB_0000_0000, 256, 256, 0, 30, 8)
    bench = Bench(dut, 15, [job, other], aw_pause=0.5)
    await bench.start()
    # the closing marker arrives later, as the pipeline drains
    pieces = job.pieces(rng)
    cut = [i for i, p in enumerate(pieces) if p.get("node") == 60][0]
    await bench.drive(pieces[:cut] + [pieces[-1]])
    await bench.drive(other.pieces(rng))
    await bench.wait_done(2)
    aborted_at = bench.abort_cycle[job.tag]
    late = [a for a in row_bursts(bench, job) if a["start"] > aborted_at + DRAIN_CYCLES]
    assert not late, late
    ok_bytes = set()
    for _, (_, resp, addr, length) in bench.b_log:
        if resp == 0:
            ok_bytes.update(range(addr, addr + 64 * (length + 1)))
    rows = sum(all(job.row_addr(n) + b in ok_bytes for b in range(256)) for n in job.rows)
    check_job(bench, job, STATUS_ABORTED, ERR_ABORT, rows=rows, check_memory=False)
    check_job(bench, other, STATUS_OK, 0, rows=30)


@cocotb.test()
async def counters(dut):
    rng = random.Random(16)
    bench = Bench(dut, 16, [])
    await bench.start()
    totals = [0] * len(COUNTERS)
    for cycle in range(300):
        fields = {}
        for name, w in EVENTS:
            if name == "rows":
                continue
            fields[name] = rng.getrandbits(w) if rng.random() < 0.4 else 0
        dut.events_i.value = pack(EVENTS, fields)
        for i, name in enumerate(COUNTERS):
            value = fields.get(name, 0)
            totals[i] += value
        await FallingEdge(dut.clk_i)
        if cycle == 150:
            # clear takes effect with this cycle's events dropped
            dut.cnt_clear_i.value = 1
            await FallingEdge(dut.clk_i)
            dut.cnt_clear_i.value = 0
            totals = [0] * len(COUNTERS)
    dut.events_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    for i in range(len(COUNTERS)):
        await FallingEdge(dut.clk_i)
        dut.cnt_rd_idx_i.value = i
        await FallingEdge(dut.clk_i)
        assert int(dut.cnt_rd_data_o.value) == totals[i], COUNTERS[i]


@cocotb.test()
async def counter_carry(dut):
    """Counts that start just below 2**32 carry into the upper half without a lost step."""
    rng = random.Random(17)
    bench = Bench(dut, 17, [])
    await bench.start()
    start = (1 << 32) - 24
    await FallingEdge(dut.clk_i)
    # every lower half starts near its wrap, with the flag of its upper bits set to match
    dut.u_counters.low_q.value = sum(start << (32 * i) for i in range(len(COUNTERS)))
    dut.u_counters.top_q.value = (1 << len(COUNTERS)) - 1
    totals = [start] * len(COUNTERS)
    for _ in range(40):
        fields = {}
        for name, w in EVENTS:
            if name == "rows":
                continue
            fields[name] = rng.getrandbits(w)
        dut.events_i.value = pack(EVENTS, fields)
        for i, name in enumerate(COUNTERS):
            totals[i] += fields.get(name, 0)
        await FallingEdge(dut.clk_i)
    dut.events_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    for i in range(len(COUNTERS)):
        await FallingEdge(dut.clk_i)
        dut.cnt_rd_idx_i.value = i
        await FallingEdge(dut.clk_i)
        assert int(dut.cnt_rd_data_o.value) == totals[i], \
            f"{COUNTERS[i]}: {int(dut.cnt_rd_data_o.value):#x}, want {totals[i]:#x}"
    assert any(t >= 1 << 32 for t in totals), "no counter carried"


# counter index of each sampling event field, from the counter table of the specification
PICK_COUNTERS = {"pick": 24, "pick_replace": 25, "pick_lookup": 26, "pick_hit": 27,
                 "pick_miss": 28, "pick_merge": 29}


@cocotb.test()
async def pick_counters(dut):
    """Each sampling counter adds its own event field, up to the field's largest value, and
    no other counter moves."""
    bench = Bench(dut, 18, [])
    await bench.start()
    widths = dict(EVENTS)
    totals = {i: 0 for i in range(len(COUNTERS))}
    for name, index in PICK_COUNTERS.items():
        top = (1 << widths[name]) - 1
        for value in [1, top, 0, top - 1, 2, top]:
            await FallingEdge(dut.clk_i)
            dut.events_i.value = pack(EVENTS, {name: value})
            totals[index] += value
        await FallingEdge(dut.clk_i)
        dut.events_i.value = 0
        await ClockCycles(dut.clk_i, 2)
        for i in range(len(COUNTERS)):
            await FallingEdge(dut.clk_i)
            dut.cnt_rd_idx_i.value = i
            await FallingEdge(dut.clk_i)
            got = int(dut.cnt_rd_data_o.value)
            assert got == totals[i], f"after {name}: counter {i} reads {got}, want {totals[i]}"
    # all six in one cycle, at their largest values
    await FallingEdge(dut.clk_i)
    dut.events_i.value = pack(EVENTS, {n: (1 << widths[n]) - 1 for n in PICK_COUNTERS})
    for name, index in PICK_COUNTERS.items():
        totals[index] += (1 << widths[name]) - 1
    await FallingEdge(dut.clk_i)
    dut.events_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    for name, index in PICK_COUNTERS.items():
        await FallingEdge(dut.clk_i)
        dut.cnt_rd_idx_i.value = index
        await FallingEdge(dut.clk_i)
        assert int(dut.cnt_rd_data_o.value) == totals[index], name


NO_PICK = 0xFFFFFFFF


class SampleJob(Job):
    """A SAMPLE job: row n holds node n's picks as 32-bit words, padded to K with 0xFFFFFFFF."""

    def __init__(self, rng, tag, job_id, base, stride, fanout, first, degrees, cpl_index,
                 fail=None, end_status=STATUS_OK, end_err=0, end_node=0):
        super().__init__(rng, tag, job_id, base, stride, 4 * fanout, first, 0, cpl_index,
                         end_status=end_status, end_err=end_err, end_node=end_node)
        self.ctx.update(op=OP_SAMPLE, sampled=1, fanout=fanout, row_len=fanout,
                        out_fmt=OUT_INT32)
        self.fanout = fanout
        self.degrees = list(degrees)
        self.count = len(self.degrees)
        self.picks = {first + i: [rng.getrandbits(32) for _ in range(d)]
                      for i, d in enumerate(self.degrees)}
        # fail is (node, pick position, code, edge): that record fails the node and the job
        self.fail = fail
        written = self.picks if fail is None else {n: p for n, p in self.picks.items()
                                                   if n < fail[0]}
        self.rows = {n: b"".join(w.to_bytes(4, "little")
                                 for w in p + [NO_PICK] * (fanout - len(p)))
                     for n, p in written.items()}

    def list_records(self, rng, per_record=None):
        """Records in order: picks one or two at a time (per_record fixes it), one per degree-0
        run, and the end; after a failed record only the end follows."""
        out = []
        nodes = sorted(self.picks)
        index = 0
        while index < len(nodes):
            node = nodes[index]
            picks = self.picks[node]
            if not picks:
                run = 1
                while index + run < len(nodes) and not self.picks[nodes[index + run]]:
                    run += 1
                out.append(dict(kind=LIST_ZERO, tag=self.tag, node=node, run=run))
                index += run
                continue
            pos = 0
            while pos < len(picks):
                take = min(len(picks) - pos, per_record or rng.choice([1, 2, 2, 2]))
                record = dict(kind=LIST_PICKS, tag=self.tag, node=node, pos=pos, picks=take,
                              index=sum(w << (32 * k) for k, w in enumerate(picks[pos:pos + take])),
                              last=int(pos + take == len(picks)))
                if self.fail and self.fail[0] == node and pos <= self.fail[1] < pos + take:
                    record.update(err=self.fail[2], err_edge=self.fail[3])
                    out.append(record)
                    out.append(dict(kind=LIST_END, tag=self.tag, node=node, err=self.fail[2],
                                    err_edge=self.fail[3]))
                    return out
                out.append(record)
                pos += take
            index += 1
        out.append(dict(kind=LIST_END, tag=self.tag))
        return out

    def pieces(self, rng, size=None, shared=False):
        # normalization hands writeback nothing of a SAMPLE job but its end
        return [dict(kind=1, tag=self.tag, **self.end)]


def degree_list(rng, count, fanout, zero_runs):
    """Degrees d' <= K with K itself and values below it, and degree-0 runs at the given places."""
    degrees = [rng.choice([fanout, fanout, rng.randint(1, fanout)]) for _ in range(count)]
    for start, length in zero_runs:
        degrees[start:start + length] = [0] * length
    return degrees


async def run_sample_jobs(bench, jobs, rng, gap=0.2, per_record=None):
    for job in jobs:
        bench.list_queue += job.list_records(rng, per_record)
    pieces = []
    for job in jobs:
        pieces += job.pieces(rng)
    await bench.drive(pieces, gap=gap, lists=False)


async def run_mixed_jobs(bench, jobs, rng):
    """Aggregation and SAMPLE jobs in their order, each job's list records queued as its
    pieces are drawn, until every job is done."""
    await bench.start()
    pieces = []
    for job in jobs:
        if isinstance(job, SampleJob):
            bench.list_queue += job.list_records(rng)
        else:
            bench.list_queue.append(dict(kind=LIST_JOB, tag=job.tag))
        pieces += job.pieces(rng)
    await bench.drive(pieces, lists=False)
    await bench.wait_done(len(jobs))


def ok_rows(bench, job):
    ok_bytes = set()
    for _, (_, resp, addr, length) in bench.b_log:
        if resp == 0:
            ok_bytes.update(range(addr, addr + 64 * (length + 1)))
    return sum(all(job.row_addr(n) + b in ok_bytes for b in range(len(d)))
               for n, d in job.rows.items())


# (K, out_stride, offset of out_base in its line, node count, degree-0 runs)
SAMPLE_SHAPES = [
    (1, 4, 8, 300, [(0, 3), (100, 40), (290, 10)]),
    (10, 44, 20, 120, [(0, 1), (50, 7), (119, 1)]),
    (16, 68, 60, 90, [(0, 5), (40, 1), (85, 5)]),
    (17, 68, 36, 90, [(0, 2), (30, 30), (88, 2)]),
    (64, 260, 2, 60, [(0, 4), (20, 3), (57, 3)]),
]


@cocotb.test()
async def sample_rows(dut):
    """SAMPLE jobs of K = 1, 10, 16, 17 and 64 with rows off the line grid and degree-0 runs at
    the start, middle and end: every row, its padding, rows_written and the bursts."""
    rng = random.Random(31)
    jobs = []
    for i, (fanout, stride, offset, count, runs) in enumerate(SAMPLE_SHAPES):
        base = 0x1_0000_0000 * (i + 1) + 4096 * rng.randrange(0, 8) + offset
        jobs.append(SampleJob(rng, i % 4, 0x300 + i, base, stride, fanout, rng.randrange(0, 40),
                              degree_list(rng, count, fanout, runs), i))
    bench = Bench(dut, 31, jobs[:4])
    await bench.start()
    done = 0
    for start in range(0, len(jobs), 4):
        group = jobs[start:start + 4]
        bench.jobs = group
        bench.set_contexts()
        await run_sample_jobs(bench, group, rng)
        done += len(group)
        await bench.wait_done(done)
        for job in group:
            check_job(bench, job, STATUS_OK, 0, rows=job.count)
            assert [(a["addr"], a["len"]) for a in row_bursts(bench, job)] \
                == job.expected_bursts(), job.ctx["job_id"]
    bench.jobs = jobs
    check_protocol(bench, jobs)


@cocotb.test()
async def sample_between_jobs(dut):
    """SAMPLE jobs between aggregation jobs: records in job order and rows in job order."""
    rng = random.Random(32)
    jobs = [
        Job(rng, 0, 0x400, 0x1_0000_0000 + 100, 256, 256, 0, 40, 0),
        SampleJob(rng, 1, 0x401, 0x2_0000_0000 + 4000, 40, 10, 5,
                  degree_list(rng, 70, 10, [(0, 2), (30, 5), (68, 2)]), 1),
        Job(rng, 2, 0x402, 0x3_0000_0000 + 6, 24, 24, 3, 60, 2),
        SampleJob(rng, 3, 0x403, 0x4_0000_0000 + 64, 256, 64, 0,
                  degree_list(rng, 25, 64, [(10, 2)]), 3),
    ]
    bench = Bench(dut, 32, jobs)
    await run_mixed_jobs(bench, jobs, rng)
    for job in jobs:
        check_job(bench, job, STATUS_OK, 0, rows=job.count)
        assert [(a["addr"], a["len"]) for a in row_bursts(bench, job)] == job.expected_bursts()
    check_protocol(bench, jobs)
    assert [d["tag"] for _, d in bench.done] == [j.tag for j in jobs]
    # every burst, rows and records alike, belongs to a job no older than the one before it
    order = [a["addr"] >> 32 for a in bench.aw_log]
    owner = [7 if region == 7 else region - 1 for region in order]
    rows_order = [o for o in owner if o != 7]
    assert rows_order == sorted(rows_order), rows_order
    records = [(a["addr"] - CPL_BASE) // 64 for a in bench.aw_log if a["addr"] >> 32 == 7]
    assert records == [0, 1, 2, 3], records
    for job in jobs:
        record_at = next(i for i, a in enumerate(bench.aw_log)
                         if a["addr"] == CPL_BASE + 64 * job.ctx["cpl_index"])
        last_row = max(i for i, a in enumerate(bench.aw_log) if owner[i] == jobs.index(job))
        assert last_row < record_at


@cocotb.test()
async def record_fields_full_width(dut):
    """Job IDs and ring indices with their top bits set, on aggregation and SAMPLE jobs."""
    rng = random.Random(14)
    jobs = [
        Job(rng, 0, 0xFFFF, 0x1_0000_0000 + 64, 64, 64, 0, 12, 0),
        SampleJob(rng, 1, 0x8000, 0x2_0000_0000 + 8, 16, 4, 3, degree_list(rng, 20, 4, [(5, 2)]), 1),
        Job(rng, 2, 0xA5C3, 0x3_0000_0000, 32, 32, 7, 9, 2),
        SampleJob(rng, 3, 0x7FFE, 0x4_0000_0000 + 4, 8, 2, 0, degree_list(rng, 15, 2, []), 3),
    ]
    for job, index in zip(jobs, [0xFFFF, 0x8000, 0x5A3C, 0x7FFF]):
        job.ctx["ring_index"] = index
    bench = Bench(dut, 14, jobs)
    await run_mixed_jobs(bench, jobs, rng)
    for job in jobs:
        check_job(bench, job, STATUS_OK, 0, rows=job.count)
    check_protocol(bench, jobs)


@cocotb.test()
async def sample_failed_node(dut):
    """A failed pick record drops its node's row and the rest of the job; the record names the
    node and the edge."""
    rng = random.Random(33)
    degrees = degree_list(rng, 80, 17, [(0, 2), (20, 3)])
    degrees[45] = 17
    jobs = [
        SampleJob(rng, 0, 0x500, 0x1_0000_0000 + 36, 68, 17, 10, degrees, 0,
                  fail=(55, 9, ERR_INDEX_RANGE, 123456)),
        SampleJob(rng, 1, 0x501, 0x2_0000_0000 + 8, 8, 2, 0, degree_list(rng, 50, 2, [(5, 5)]), 1,
                  fail=(0, 0, ERR_INDEX_READ, 77)),
        Job(rng, 2, 0x502, 0x3_0000_0000, 64, 64, 0, 20, 2),
    ]
    bench = Bench(dut, 33, jobs)
    await bench.start()
    await run_sample_jobs(bench, jobs[:2], rng)
    await bench.drive(jobs[2].pieces(rng))
    await bench.wait_done(3)
    check_job(bench, jobs[0], STATUS_ERROR, ERR_INDEX_RANGE, node=55, edge=123456, rows=45)
    check_job(bench, jobs[1], STATUS_ERROR, ERR_INDEX_READ, node=0, edge=77, rows=0)
    check_job(bench, jobs[2], STATUS_OK, 0, rows=20)
    check_protocol(bench, jobs)


@cocotb.test()
async def sample_write_error(dut):
    """SLVERR on a row burst of a SAMPLE job: no later burst of the job, ERR_OUT_WRITE at the
    first node of the failing burst, rows_written from the OKAY bursts."""
    rng = random.Random(34)
    job = SampleJob(rng, 2, 0x600, 0x8_0000_0000 + 1000, 76, 17, 0,
                    degree_list(rng, 200, 17, [(0, 3), (60, 20), (197, 3)]), 5)
    other = Job(rng, 3, 0x601, 0x9_0000_0000, 128, 128, 0, 50, 6)
    failing = job.expected_bursts()[4]
    bad_line = (failing[0] >> 6) + failing[1]
    bench = Bench(dut, 34, [job, other], error_lines={bad_line}, b_delay=(30, 60))
    await bench.start()
    await run_sample_jobs(bench, [job], rng)
    await bench.drive(other.pieces(rng))
    await bench.wait_done(2)
    lo, hi = failing[0], failing[0] + 64 * (failing[1] + 1)
    first_node = min(n for n in job.rows if job.row_addr(n) + job.ctx["out_row_bytes"] > lo
                     and job.row_addr(n) < hi)
    error_seen = [c for c, b in bench.b_log if b[1] == 2][0]
    assert all(a["start"] <= error_seen for a in row_bursts(bench, job)), "burst after the error"
    check_job(bench, job, STATUS_ERROR, ERR_OUT_WRITE, node=first_node, rows=ok_rows(bench, job),
              check_memory=False)
    check_job(bench, other, STATUS_OK, 0, rows=50)
    check_protocol(bench, [job, other])


@cocotb.test()
async def sample_abort(dut):
    """An abort inside a SAMPLE job, taken with a pick record: no burst of the job later than the
    drain limit, status ABORTED, rows_written from the OKAY bursts and a prefix in memory."""
    rng = random.Random(35)
    job = SampleJob(rng, 1, 0x700, 0xA_0000_0000 + 12, 260, 64, 0,
                    degree_list(rng, 150, 64, [(0, 2), (70, 10)]), 7)
    other = Job(rng, 2, 0x701, 0xB_0000_0000, 256, 256, 0, 30, 8)
    bench = Bench(dut, 35, [job, other], aw_pause=0.5)
    await bench.start()
    records = job.list_records(rng)
    cut = next(i for i, r in enumerate(records) if r.get("node") == 40)
    records[cut]["abort"] = True
    bench.list_queue += records
    await bench.drive(job.pieces(rng), lists=False)
    await bench.drive(other.pieces(rng))
    await bench.wait_done(2)
    aborted_at = bench.abort_cycle[job.tag]
    late = [a for a in row_bursts(bench, job) if a["start"] > aborted_at + DRAIN_CYCLES]
    assert not late, late
    rows = ok_rows(bench, job)
    check_job(bench, job, STATUS_ABORTED, ERR_ABORT, rows=rows, check_memory=False)
    for n in range(rows):
        got = bytes(bench.memory.get(job.row_addr(n) + i, 0xEE) for i in range(256))
        assert got == job.rows[n], f"row {n}"
    check_job(bench, other, STATUS_OK, 0, rows=30)
    check_protocol(bench, [job, other])


@cocotb.test()
async def sample_backpressure(dut):
    """Pauses on the list and on every write channel, with the list often empty."""
    rng = random.Random(36)
    jobs = [SampleJob(rng, t, 0x800 + t, 0x1_0000_0000 * (t + 1) + 4 * rng.randrange(0, 16), 4 * k,
                      k, 0, degree_list(rng, 120, k, [(0, 1), (60, 4), (118, 2)]), t)
            for t, k in enumerate([1, 3, 16, 33])]
    bench = Bench(dut, 36, jobs, aw_pause=0.6, w_pause=0.6, b_delay=(1, 80))
    bench.list_pause = 0.7
    await bench.start()
    await run_sample_jobs(bench, jobs, rng, gap=0.5)
    await bench.wait_done(len(jobs), limit=60000)
    for job in jobs:
        check_job(bench, job, STATUS_OK, 0, rows=job.count)
        assert [(a["addr"], a["len"]) for a in row_bursts(bench, job)] == job.expected_bursts()
    check_protocol(bench, jobs)


@cocotb.test()
async def sample_full_rate(dut):
    """Rows of one line each leave at one piece per cycle, from pick records of two picks and
    from a long degree-0 run alike."""
    rng = random.Random(37)
    picks = SampleJob(rng, 0, 0x900, 0x2_0000_0000, 64, 2, 0, [2] * 400, 0)
    zeros = SampleJob(rng, 1, 0x901, 0x3_0000_0000, 256, 64, 0, [0] * 100, 1)
    bench = Bench(dut, 37, [picks, zeros], aw_pause=0.0, w_pause=0.0, b_delay=(20, 20))
    bench.list_pause = 0.0
    await bench.start()
    for job in (picks, zeros):
        start = bench.cycle
        await run_sample_jobs(bench, [job], rng, gap=0.0, per_record=2)
        await bench.wait_done(1 + job.tag)
        cycles = bench.cycle - start
        beats = sum(a["len"] + 1 for a in row_bursts(bench, job))
        check_job(bench, job, STATUS_OK, 0, rows=job.count)
        dut._log.info("%d row beats in %d cycles", beats, cycles)
        assert beats == 400 and cycles < beats + 120, (beats, cycles)

