import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from layouts import DESC_REQ, JOB_CTX, pack, unpack, width

# packed layouts, most significant field first, as declared in abx_pkg
SLOT_ITEM = [("kind", 2), ("tag", 2), ("slot", 7), ("node", 32), ("degree", 32),
             ("graph_degree", 32), ("edge_base", 32), ("seg_edges", 32), ("seg_pos", 32),
             ("zero_run", 32), ("seg_first", 1), ("seg_last", 1), ("err", 8)]
SLOT_INFO = [("kind", 2), ("tag", 2), ("node", 32), ("degree", 32), ("zero_run", 32),
             ("seg_first", 1), ("seg_last", 1), ("err", 8)]
STREAM_OPEN = [("tag", 2), ("edge_first", 32), ("edge_end", 32), ("weighted", 1)]
JOB_SRC = [("tag", 2), ("sampled", 1)]

ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
ERR_NONE, ERR_ROWPTR_BAD, ERR_ABORT = 0, 4, 10
OP_SUM, OP_WSUM, OP_MEAN, OP_SAMPLE = 0, 1, 2, 5
SIDES = ("main", "smp")


def picks_of(d, fanout, replace):
    """d' of a sampled node: no picks for degree 0, K with replacement, else min(d, K)"""
    if d == 0:
        return 0
    return fanout if replace else min(d, fanout)


class Job:
    """one job for the walker: a row pointer array, the node range and its context"""

    def __init__(self, rowptr, first, count, op=OP_SUM, sampled=False, replace=False, fanout=0,
                 invalid=False, fetch_error=False):
        self.rowptr = rowptr
        self.first = first
        self.count = count
        self.op = op
        self.sampled = sampled
        self.replace = replace
        self.fanout = fanout
        self.invalid = invalid
        self.fetch_error = fetch_error

    @property
    def walked_sampled(self):
        # a job that failed its fetch or its check goes the unsampled way
        return self.sampled and not self.invalid and not self.fetch_error

    @property
    def sample_op(self):
        # a SAMPLE job's nodes and degree-0 runs hold no slot, only its job end does
        return self.walked_sampled and self.op == OP_SAMPLE


def as_job(job):
    return job if isinstance(job, Job) else Job(*job)


def expected_items(job, threshold):
    """items the walker must hand out for one job, slots left out, and the edge span"""
    rowptr, first, count = job.rowptr, job.first, job.count
    end = dict(kind=ITEM_JOB_END, node=0, err=ERR_NONE, degree=0, graph_degree=0)
    if job.invalid or job.fetch_error or count == 0:
        return [end], None
    items = []
    final = rowptr[first + count]
    if rowptr[first] > final:
        return [dict(end, node=first, err=ERR_ROWPTR_BAD)], None
    zero_node, zero_run = None, 0
    for n in range(first, first + count):
        lo, hi = rowptr[n], rowptr[n + 1]
        if hi < lo or hi > final:
            if zero_run:
                items.append(dict(kind=ITEM_ZERO, node=zero_node, zero_run=zero_run, degree=0,
                                  graph_degree=0))
            items.append(dict(end, node=n, err=ERR_ROWPTR_BAD))
            return items, (rowptr[first], final)
        d = hi - lo
        if d == 0:
            if not zero_run:
                zero_node = n
            zero_run += 1
            continue
        if zero_run:
            items.append(dict(kind=ITEM_ZERO, node=zero_node, zero_run=zero_run, degree=0,
                              graph_degree=0))
            zero_run = 0
        if job.sampled:
            # a sampled node is one item of d' picks, never split
            picks = picks_of(d, job.fanout, job.replace)
            items.append(dict(kind=ITEM_NODE, node=n, degree=picks, graph_degree=d,
                              edge_base=lo, seg_edges=picks, seg_pos=0, seg_first=1,
                              seg_last=1, zero_run=0))
            continue
        pos = 0
        while pos < d:
            seg = min(threshold, d - pos)
            items.append(dict(kind=ITEM_NODE, node=n, degree=d, graph_degree=d, edge_base=lo + pos,
                              seg_edges=seg, seg_pos=pos, seg_first=int(pos == 0),
                              seg_last=int(pos + seg == d)))
            pos += seg
    if zero_run:
        items.append(dict(kind=ITEM_ZERO, node=zero_node, zero_run=zero_run, degree=0,
                          graph_degree=0))
    items.append(end)
    return items, (rowptr[first], final)


def routed(job, items):
    """the items each side must see: a sampled job's nodes and runs go to the sampler, an
    unsampled job's to the index streamer, and the job end to both"""
    body = items[:-1]
    return {"main": ([] if job.walked_sampled else body) + items[-1:],
            "smp": (body if job.walked_sampled else []) + items[-1:]}


class Walker:
    def __init__(self, dut, rng, memory, max_latency, jobs, item_rate=0.8, smp_rate=0.8,
                 src_rate=0.8, frozen_items=0):
        self.dut = dut
        self.rng = rng
        self.memory = memory
        self.max_latency = max_latency
        self.jobs = jobs
        self.rates = {"main": item_rate, "smp": smp_rate}
        self.src_rate = src_rate
        self.frozen_items = frozen_items
        self.items = {side: [] for side in SIDES}
        self.ends = {side: 0 for side in SIDES}
        self.end_cycles = {side: [] for side in SIDES}
        self.opens = []
        self.sources = []
        self.source_cycles = []
        self.start_cycles = []
        self.infos = []
        self.walked = 0
        self.held = []
        self.requests = 0
        self.lines = []
        self.hold = False
        self.thresholds = []
        self.slot_table = {}
        self.info_jobs = []
        self.slots = int(dut.DestSlots.value)
        self.cycle = 0

    def read_word(self, addr):
        return self.memory.get(addr, 0)

    def ended(self):
        return min(self.ends.values())

    async def responder(self):
        dut = self.dut
        pending = []
        cycle = 0
        while True:
            dut.rp_req_ready_i.value = int(self.rng.random() < 0.7)
            await ReadOnly()
            if int(dut.rp_req_valid_o.value) and int(dut.rp_req_ready_i.value):
                req = unpack(DESC_REQ, int(dut.rp_req_o.value))
                self.requests += 1
                self.lines.append(req["addr"])
                due = cycle + self.rng.randint(2, self.max_latency)
                pending.append([due, req, 0])
            await RisingEdge(dut.clk_i)
            cycle += 1
            dut.rp_rsp_valid_i.value = 0
            ready = [p for p in pending if p[0] <= cycle and not self.hold]
            if ready:
                p = self.rng.choice(ready)
                addr = p[1]["addr"] + 32 * p[2]
                data = 0
                for k in range(8):
                    data |= self.read_word(addr + 4 * k) << (32 * k)
                dut.rp_rsp_i.value = (p[1]["dest"] << 258) | (p[2] << 257) | (data << 1)
                dut.rp_rsp_valid_i.value = 1
                p[2] += 1
                if p[2] == 2:
                    pending.remove(p)

    def take(self, side, item):
        item["cycle"] = self.cycle
        item["pool_full"] = len(self.held) >= self.slots
        job = self.jobs[self.ends[side]]
        if job.sample_op and item["kind"] != ITEM_JOB_END:
            self.items[side].append(item)
            return
        # the slot table entry is written no later than the item leaves
        info = self.slot_table.get(item["slot"])
        assert info is not None and all(info[k] == item[k] for k in info), (
            f"{side} slot {item['slot']}: table entry {info} for item {item}")
        self.items[side].append(item)
        if item["kind"] == ITEM_JOB_END:
            self.ends[side] += 1
            self.end_cycles[side].append(self.cycle)
        for held in self.held:
            if held[1] == item["slot"] and side in held[2]:
                held[2].discard(side)
                break
        else:
            assert False, f"{side} took slot {item['slot']}, which is not handed out to it"

    async def consumer(self):
        dut = self.dut
        while True:
            # as in the index streamer, a job's items wait for its edge range
            opened = len(self.opens) > self.ends["main"]
            dut.item_ready_i.value = int(opened and self.rng.random() < self.rates["main"])
            dut.smp_item_ready_i.value = int(self.rng.random() < self.rates["smp"])
            dut.src_ready_i.value = int(self.rng.random() < self.src_rate)
            dut.so_ready_i.value = int(self.rng.random() < 0.8)
            # slots retire in the order they were handed out, once every side took the item
            frees = []
            for held in self.held:
                held[0] -= 1
            # no slot is freed until the sampler side has taken frozen_items items
            frozen = len(self.items["smp"]) < self.frozen_items
            while (self.held and self.held[0][0] <= 0 and not self.held[0][2]
                   and len(frees) < 8 and not frozen):
                frees.append(self.held.pop(0)[1])
            valid = 0
            value = 0
            for k, slot in enumerate(frees):
                valid |= 1 << k
                value |= slot << (7 * k)
            dut.slot_free_valid_i.value = valid
            dut.slot_free_i.value = value
            await ReadOnly()
            if int(dut.slot_info_valid_o.value):
                slot = int(dut.slot_info_slot_o.value)
                info = unpack(SLOT_INFO, int(dut.slot_info_o.value))
                self.slot_table[slot] = info
                self.infos.append(slot)
                self.info_jobs.append(self.walked)
                job = self.jobs[self.walked]
                assert not job.sample_op or info["kind"] == ITEM_JOB_END, (
                    f"SAMPLE job {self.walked} sent slot info {info}")
                if info["kind"] == ITEM_JOB_END:
                    need = {"main", "smp"}
                    self.walked += 1
                else:
                    need = {"smp" if job.walked_sampled else "main"}
                self.held.append([self.rng.randint(1, 40), slot, need])
            if int(dut.item_valid_o.value) and int(dut.item_ready_i.value):
                self.take("main", unpack(SLOT_ITEM, int(dut.item_o.value)))
            if int(dut.smp_item_valid_o.value) and int(dut.smp_item_ready_i.value):
                self.take("smp", unpack(SLOT_ITEM, int(dut.smp_item_o.value)))
            if int(dut.src_valid_o.value) and int(dut.src_ready_i.value):
                self.sources.append(unpack(JOB_SRC, int(dut.src_o.value)))
                self.source_cycles.append(self.cycle)
            if int(dut.so_valid_o.value) and int(dut.so_ready_i.value):
                so = unpack(STREAM_OPEN, int(dut.so_o.value))
                so["items_before"] = len(self.items["main"])
                self.opens.append(so)
            await RisingEdge(dut.clk_i)
            self.cycle += 1


# helpers started by the run in progress, so that a reset in mid-traffic can stop them
RUNNING = []


def start_helper(coroutine):
    RUNNING.append(cocotb.start_soon(coroutine))


async def setup(dut, clock=True, settle=2):
    """reset with every input idle; settle is the number of cycles left after the reset
    before the first job start is offered"""
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.job_ctx_i.value = 0
    dut.job_abort_i.value = 0
    dut.job_start_valid_i.value = 0
    dut.job_start_tag_i.value = 0
    dut.split_threshold_i.value = 2048
    dut.rp_req_ready_i.value = 0
    dut.rp_rsp_valid_i.value = 0
    dut.rp_rsp_i.value = 0
    dut.so_ready_i.value = 0
    dut.item_ready_i.value = 0
    dut.smp_item_ready_i.value = 0
    dut.src_ready_i.value = 0
    dut.slot_free_valid_i.value = 0
    dut.slot_free_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(settle):
        await RisingEdge(dut.clk_i)


def random_graph(rng, nodes, max_degree, hub_every, bad_at=None):
    degrees = []
    for n in range(nodes):
        r = rng.random()
        if r < 0.3:
            degrees.append(0)
        elif hub_every and n % hub_every == hub_every - 1:
            degrees.append(rng.randint(100, 400))
        else:
            degrees.append(rng.randint(1, max_degree))
    return graph_of(degrees, bad_at)


def graph_of(degrees, bad_at=None):
    rowptr = [0]
    for d in degrees:
        rowptr.append(rowptr[-1] + d)
    if bad_at is not None:
        rowptr[bad_at] = rowptr[bad_at - 1] - 1 if rowptr[bad_at - 1] else rowptr[-1] + 5
    return rowptr


def check_aborted(tag, got, want):
    """an aborted job hands out a prefix of its items, a shortened degree-0 run, then one job end
    that names the abort"""
    assert got and got[-1]["kind"] == ITEM_JOB_END, f"job {tag}: no job end"
    assert got[-1]["err"] in (ERR_ABORT, want[-1]["err"]), f"job {tag}: job end {got[-1]}"
    for item, expect in zip(got[:-1], want):
        if item["kind"] == ITEM_ZERO and expect["kind"] == ITEM_ZERO:
            assert item["node"] == expect["node"] and item["zero_run"] <= expect["zero_run"]
            continue
        for key, value in expect.items():
            assert item[key] == value, f"aborted job {tag}: {key} {item[key]} != {value}"
    assert len(got) - 1 <= len(want), f"aborted job {tag}: {len(got)} items"


def split_jobs(items):
    """items of one side cut into jobs at the job ends"""
    by_job = []
    cut = True
    for item in items:
        if cut:
            by_job.append([])
        by_job[-1].append(item)
        cut = item["kind"] == ITEM_JOB_END
    return by_job


def context_of(job, index, base):
    return pack(JOB_CTX, dict(job_id=index, node_first=job.first, node_count=job.count,
                              rowptr_base=base, op=job.op, sampled=int(job.sampled),
                              replace=int(job.replace), fanout=job.fanout,
                              seed=0x1234_5678_9ABC_DEF0 ^ index, invalid=int(job.invalid),
                              bad=0x1000 if job.invalid else 0,
                              fetch_error=int(job.fetch_error)))


async def run_jobs(dut, seed, jobs, threshold, max_latency, ops=None, aborts=None,
                   item_rate=0.8, hold=0, threshold_writes=None, smp_rate=0.8, src_rate=0.8,
                   clock=True, settle=2, frozen_items=0):
    """jobs start in order, job j on tag j % 4 once job j - 4 has left on both sides. aborts
    maps a job to the cycle after its start at which its abort is raised, hold is the number
    of cycles for which every pointer read is left unanswered, threshold_writes lists
    (cycle, threshold) writes from the first start on, and no slot is freed until the sampler
    side has taken frozen_items items"""
    aborts = aborts or {}
    jobs = [as_job(job) for job in jobs]
    if ops:
        for job, op in zip(jobs, ops):
            job.op = op
    rng = random.Random(seed)
    await setup(dut, clock, settle)
    dut.split_threshold_i.value = threshold
    memory = {}
    contexts = [0] * 4
    expect = []
    base = 0x10000
    bases = []
    for index, job in enumerate(jobs):
        job_base = base + 0x100000 * index + 4 * rng.randint(0, 15)
        bases.append(job_base)
        for i, v in enumerate(job.rowptr):
            memory[job_base + 4 * i] = v & 0xFFFFFFFF
        expect.append(None)
    walker = Walker(dut, rng, memory, max_latency, jobs, item_rate, smp_rate, src_rate,
                    frozen_items)
    start_helper(walker.responder())
    start_helper(walker.consumer())
    aborted = 0

    async def release():
        walker.hold = True
        for _ in range(hold):
            await RisingEdge(dut.clk_i)
        walker.requests_held = walker.requests
        walker.hold = False

    if hold:
        start_helper(release())

    async def write_thresholds():
        for delay, value in threshold_writes:
            for _ in range(delay):
                await RisingEdge(dut.clk_i)
            dut.split_threshold_i.value = value

    if threshold_writes:
        start_helper(write_thresholds())

    async def raise_abort(tag, delay):
        nonlocal aborted
        for _ in range(delay + 1):
            await RisingEdge(dut.clk_i)
        aborted |= 1 << tag
        dut.job_abort_i.value = aborted

    for index, job in enumerate(jobs):
        tag = index % 4
        # a tag is used again once its last job has left the walker on both sides
        while walker.ended() < index - 3:
            await RisingEdge(dut.clk_i)
        aborted &= ~(1 << tag)
        dut.job_abort_i.value = aborted
        contexts[tag] = context_of(job, index, bases[index])
        dut.job_ctx_i.value = sum(c << (width(JOB_CTX) * t) for t, c in enumerate(contexts))
        dut.job_start_tag_i.value = tag
        dut.job_start_valid_i.value = 1
        await ReadOnly()
        while not int(dut.job_start_ready_o.value):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
        walker.start_cycles.append(walker.cycle)
        # a job splits its hubs by the threshold in force at its start
        walker.thresholds.append(int(dut.split_threshold_i.value) & ~63 or 64)
        expect[index] = expected_items(job, walker.thresholds[-1])
        if index in aborts:
            start_helper(raise_abort(tag, aborts[index]))
        await RisingEdge(dut.clk_i)
        dut.job_start_valid_i.value = 0

    for cycle in range(200000):
        await RisingEdge(dut.clk_i)
        if walker.ended() == len(jobs) and not walker.held and \
                len(walker.sources) == len(jobs):
            break
    else:
        for index, (items, span) in enumerate(expect):
            dut._log.info("job %d expects %d items, last %s", index, len(items), items[-1])
        for side in SIDES:
            dut._log.info("last %s items seen: %s", side, walker.items[side][-3:])
        assert False, (f"watchdog: {walker.ends} of {len(jobs)} job ends and "
                       f"{len(walker.sources)} job sources after 200000 cycles")
    for _ in range(50):
        await RisingEdge(dut.clk_i)
    for side in SIDES:
        assert walker.ends[side] == len(jobs), f"{side}: items after the last job end"

    # each side gets its items in job order, each job closed by exactly one job end
    by_job = {side: split_jobs(walker.items[side]) for side in SIDES}
    for index, (job, (items, span)) in enumerate(zip(jobs, expect)):
        tag = index % 4
        want = routed(job, items)
        for side in SIDES:
            got = by_job[side][index]
            assert all(item["tag"] == tag for item in got), (
                f"job {index} on {side}: items of another tag")
            if index in aborts:
                check_aborted(index, got, want[side])
                continue
            assert len(got) == len(want[side]), (
                f"job {index} on {side}: {len(got)} items, want {len(want[side])}")
            for item, expect_item in zip(got, want[side]):
                for key, value in expect_item.items():
                    assert item[key] == value, (
                        f"job {index} on {side}: {key} {item[key]} != {value} in {item}")

    # exactly one edge range per job, in job order, empty for a sampled job
    assert [o["tag"] for o in walker.opens] == [k % 4 for k in range(len(jobs))], (
        f"stream opens for tags {[o['tag'] for o in walker.opens]}")
    for index, (job, (items, span)) in enumerate(zip(jobs, expect)):
        opened = walker.opens[index]
        if job.walked_sampled:
            assert (opened["edge_first"], opened["edge_end"], opened["weighted"]) == (0, 0, 0), (
                f"sampled job {index} opened {opened}")
            continue
        if index in aborts:
            continue
        if span is not None and items[-1]["err"] == ERR_NONE:
            assert (opened["edge_first"], opened["edge_end"]) == span
        # only a weighted sum opens a weight stream
        if job.op != OP_WSUM:
            assert opened["weighted"] == 0, f"job {index}: weight stream opened for op {job.op}"
        elif span is not None and items[-1]["err"] == ERR_NONE and span[0] != span[1]:
            assert opened["weighted"] == 1, f"job {index}: no weight stream for a weighted sum"

    # one job source per job, in job order
    want_sources = [dict(tag=k % 4, sampled=int(job.walked_sampled)) for k, job in enumerate(jobs)]
    assert walker.sources == want_sources, f"job sources {walker.sources}, want {want_sources}"

    # a job that ends normally reads each line of its pointer range exactly once
    for index, job in enumerate(jobs):
        window = base + 0x100000 * index
        got_lines = sorted(a for a in walker.lines if window <= a < window + 0x100000)
        if expect[index][0][-1]["err"] != ERR_NONE or index in aborts:
            assert len(got_lines) == len(set(got_lines)), f"job {index} read a line twice"
            continue
        reads = job.count and not job.invalid and not job.fetch_error
        lo = (bases[index] + 4 * job.first) & ~63
        hi = (bases[index] + 4 * (job.first + job.count)) & ~63
        want_lines = list(range(lo, hi + 64, 64)) if reads else []
        assert got_lines == want_lines, f"job {index}: lines {got_lines} != {want_lines}"
    assert walker.infos == [k % walker.slots for k in range(len(walker.infos))], (
        "slots not handed out in ring order")
    # one slot per item, except the nodes and degree-0 runs of a SAMPLE job
    for index, job in enumerate(jobs):
        side = "smp" if job.walked_sampled else "main"
        want = 1 if job.sample_op else len(by_job[side][index])
        got = walker.info_jobs.count(index)
        assert got == want, f"job {index}: {got} slot infos, want {want}"
    dut._log.info("%d and %d items, %d line requests", len(walker.items["main"]),
                  len(walker.items["smp"]), walker.requests)
    return walker, by_job["main"]


@cocotb.test()
async def plain_jobs(dut):
    rng = random.Random(1)
    jobs = []
    for tag in range(4):
        g = random_graph(rng, 300, 20, 0)
        first = rng.randint(0, 50)
        jobs.append((g, first, rng.randint(0, 300 - first)))
    await run_jobs(dut, 11, jobs, 2048, 60)


@cocotb.test()
async def split_hubs(dut):
    rng = random.Random(2)
    jobs = []
    for tag in range(3):
        g = random_graph(rng, 200, 12, 7)
        jobs.append((g, 0, 200))
    await run_jobs(dut, 12, jobs, 64, 120)


@cocotb.test()
async def degree_zero_run(dut):
    g = [0] * 3001 + [5]
    await run_jobs(dut, 13, [(g, 0, 3001), (g, 1000, 0)], 2048, 40)


@cocotb.test()
async def weighted_stream_opens(dut):
    rng = random.Random(5)
    g = random_graph(rng, 200, 8, 0)
    jobs = [(g, 0, 50), (g, 0, 0), (g, 20, 40), (g, 0, 0)]
    await run_jobs(dut, 15, jobs, 2048, 30, ops=[OP_WSUM, OP_SUM, OP_MEAN, OP_WSUM])


@cocotb.test()
async def bad_pointer(dut):
    rng = random.Random(4)
    g = random_graph(rng, 100, 10, 0, bad_at=57)
    g2 = random_graph(rng, 100, 10, 0)
    await run_jobs(dut, 14, [(g, 0, 100), (g2, 3, 90)], 2048, 30)


@cocotb.test()
async def ranges_open_ahead(dut):
    """A slow consumer: every job's range goes out while the job before it is still walked."""
    rng = random.Random(6)
    jobs = [(random_graph(rng, 300, 16, 0), 0, 200) for _ in range(4)]
    walker, by_job = await run_jobs(dut, 16, jobs, 2048, 150, item_rate=0.3)
    ends = []
    for got in by_job:
        ends.append((ends[-1] if ends else 0) + len(got))
    for tag in range(1, len(jobs)):
        # the job end of job tag - 1 is item ends[tag - 1] - 1
        assert walker.opens[tag]["items_before"] < ends[tag - 1] - 1, (
            f"job {tag}: range sent after {walker.opens[tag]['items_before']} items, job "
            f"{tag - 1} ends at item {ends[tag - 1] - 1}")


@cocotb.test()
async def abort_at_start(dut):
    """An abort as the job starts, behind a job that fills the line buffer: the next job's
    final pointer lands in the buffer line the aborted job never requested."""
    rng = random.Random(7)
    jobs = [(random_graph(rng, 300, 12, 0), 0, 300) for _ in range(4)]
    _, by_job = await run_jobs(dut, 17, jobs, 2048, 80, aborts={1: 0, 3: 40}, item_rate=0.4)
    assert [i["kind"] for i in by_job[1]] == [ITEM_JOB_END] and by_job[1][0]["err"] == ERR_ABORT


@cocotb.test()
async def abort_mid_hub(dut):
    """Aborts during split hubs and while the pointers are still in flight."""
    rng = random.Random(8)
    jobs = [(random_graph(rng, 200, 12, 9), 0, 200) for _ in range(4)]
    _, by_job = await run_jobs(dut, 18, jobs, 64, 60, aborts={0: 300, 3: 2})
    assert by_job[0][-1]["err"] == ERR_ABORT and by_job[3][-1]["err"] == ERR_ABORT


@cocotb.test()
async def window_depth(dut):
    """With every pointer read held, exactly 16 lines are requested, the depth of the window."""
    rng = random.Random(9)
    jobs = [(random_graph(rng, 600, 8, 0), 0, 600), (random_graph(rng, 100, 8, 0), 0, 100)]
    walker, _ = await run_jobs(dut, 19, jobs, 2048, 60, hold=400)
    assert walker.requests_held == 16, f"{walker.requests_held} lines in flight, want 16"


@cocotb.test()
async def threshold_written_while_walking(dut):
    """Threshold writes while jobs start and hubs are walked: each job keeps the threshold
    in force at its start."""
    rng = random.Random(10)
    jobs = [(random_graph(rng, 300, 12, 4), 0, 300) for _ in range(4)]
    writes = [(rng.randint(3, 40), rng.choice([64, 128, 192, 256])) for _ in range(60)]
    walker, _ = await run_jobs(dut, 20, jobs, 64, 40, item_rate=0.9, threshold_writes=writes)
    dut._log.info("thresholds at the starts: %s", walker.thresholds)
    assert len(set(walker.thresholds)) >= 2, f"jobs started with {walker.thresholds} only"


def sampled_job(rng, rowptr, first, count, fanout=None, replace=None):
    return Job(rowptr, first, count, op=rng.choice([OP_SUM, OP_WSUM, OP_MEAN]), sampled=True,
               replace=rng.random() < 0.5 if replace is None else replace,
               fanout=rng.randint(1, 64) if fanout is None else fanout)


@cocotb.test()
async def sampled_and_unsampled_back_to_back(dut):
    """Sampled and unsampled jobs alternate, with hubs over the threshold and an abort of a
    sampled job, under random backpressure on both item outputs."""
    rng = random.Random(31)
    jobs = []
    for index in range(12):
        g = random_graph(rng, 150, 80, 9)
        first = rng.randint(0, 20)
        count = rng.randint(1, 150 - first)
        if index % 2:
            jobs.append(sampled_job(rng, g, first, count))
        else:
            jobs.append(Job(g, first, count, op=rng.choice([OP_SUM, OP_WSUM])))
    await run_jobs(dut, 32, jobs, 64, 60, aborts={7: 40}, item_rate=0.7, smp_rate=0.6)


@cocotb.test()
async def sampled_run_then_unsampled(dut):
    """Two unsampled jobs, eight sampled ones in a row (an INVALID one, a fetch error and an
    empty one among them), then three unsampled jobs."""
    rng = random.Random(33)
    jobs = [Job(random_graph(rng, 120, 20, 0), 0, 120, op=OP_WSUM),
            Job(random_graph(rng, 80, 20, 0), 5, 60)]
    for index in range(8):
        g = random_graph(rng, 100, 90, 0)
        job = sampled_job(rng, g, rng.randint(0, 10), rng.randint(1, 90))
        job.invalid = index == 2
        job.fetch_error = index == 5
        if index == 6:
            job.count = 0
        jobs.append(job)
    for _ in range(3):
        jobs.append(Job(random_graph(rng, 100, 20, 5), 0, 100, op=rng.choice([OP_SUM, OP_WSUM])))
    await run_jobs(dut, 34, jobs, 64, 50, item_rate=0.8, smp_rate=0.5)


@cocotb.test()
async def fanout_caps(dut):
    """d' for degrees 0, 1, K-1, K, K+1 and a hub over the split threshold, without and with
    replacement, at fanouts 1, 10 and 64; the same graph unsampled splits its hub."""
    jobs = []
    for fanout in (1, 10, 64):
        degrees = [0, 1, max(fanout - 1, 0), fanout, fanout + 1, 5000, 0, 0, 3, fanout + 1, 2]
        g = graph_of(degrees)
        for replace in (False, True):
            jobs.append(Job(g, 0, len(degrees), op=OP_MEAN, sampled=True, replace=replace,
                            fanout=fanout))
        jobs.append(Job(g, 0, len(degrees), op=OP_MEAN))
    walker, _ = await run_jobs(dut, 35, jobs, 64, 40)
    smp = split_jobs(walker.items["smp"])
    # written out for fanout 10 without replacement: 1, 9, 10, 10, 10, 3, 10, 2 picks
    nodes = [item for item in smp[3] if item["kind"] == ITEM_NODE]
    assert [i["degree"] for i in nodes] == [1, 9, 10, 10, 10, 3, 10, 2], nodes
    assert [i["graph_degree"] for i in nodes] == [1, 9, 10, 11, 5000, 3, 11, 2], nodes
    # with replacement every node of nonzero degree takes K picks
    nodes = [item for item in smp[4] if item["kind"] == ITEM_NODE]
    assert [i["degree"] for i in nodes] == [10] * 8, nodes
    # the unsampled hub of 5000 edges is cut into segments of 64
    hub = [item for item in walker.items["main"] if item["kind"] == ITEM_NODE
           and item["degree"] == 5000]
    assert len(hub) == 3 * 79 and all(i["graph_degree"] == 5000 for i in hub), len(hub)


@cocotb.test()
async def sampled_zero_runs(dut):
    """Degree-0 runs at the start, middle and end of sampled jobs, and a job of degree-0
    nodes only, in both modes."""
    rng = random.Random(36)
    jobs = []
    for replace in (False, True):
        degrees = [0] * 5 + [7, 0, 0, 0, 40, 1] + [0] * 20 + [2, 65] + [0] * 9
        jobs.append(Job(graph_of(degrees), 0, len(degrees), sampled=True, replace=replace,
                        fanout=rng.randint(1, 64)))
        jobs.append(Job(graph_of([0] * 300), 0, 300, sampled=True, replace=replace, fanout=5))
    jobs.append(Job(graph_of([0] * 4 + [3, 0, 0]), 0, 7))
    walker, _ = await run_jobs(dut, 37, jobs, 2048, 40)
    smp = split_jobs(walker.items["smp"])
    kinds = [(i["kind"], i.get("zero_run", 0)) for i in smp[0]]
    assert kinds[0] == (ITEM_ZERO, 5) and kinds[-2] == (ITEM_ZERO, 9), kinds
    assert [(i["kind"], i["zero_run"]) for i in smp[1]] == [(ITEM_ZERO, 300), (ITEM_JOB_END, 0)]


@cocotb.test()
async def job_ends_apart(dut):
    """Short sampled and unsampled jobs with random backpressure on each output: the two sides
    take job ends in different cycles, in either order, and an unsampled job's items pass a
    sampled job's items still waiting for the sampler."""
    rng = random.Random(38)
    jobs = []
    for index in range(24):
        g = random_graph(rng, 40, 12, 0)
        if rng.random() < 0.5:
            jobs.append(sampled_job(rng, g, 0, rng.randint(1, 40)))
        else:
            jobs.append(Job(g, 0, rng.randint(1, 40)))
    walker, _ = await run_jobs(dut, 39, jobs, 2048, 30, item_rate=0.6, smp_rate=0.3)
    main_first = sum(m < s for m, s in zip(walker.end_cycles["main"], walker.end_cycles["smp"]))
    smp_first = sum(m > s for m, s in zip(walker.end_cycles["main"], walker.end_cycles["smp"]))
    dut._log.info("job ends taken first by the streamer side %d, by the sampler side %d, of %d",
                  main_first, smp_first, len(jobs))
    assert main_first and smp_first, "the two sides never took a job end in either order"
    # an item of a later unsampled job taken before an earlier sampled job's end
    main_jobs = split_jobs(walker.items["main"])
    passed = 0
    for index in range(1, len(jobs)):
        if jobs[index].walked_sampled or len(main_jobs[index]) < 2:
            continue
        first_item = main_jobs[index][0]["cycle"]
        passed += any(jobs[k].walked_sampled and walker.end_cycles["smp"][k] > first_item
                      for k in range(index))
    dut._log.info("%d unsampled jobs started while a sampled job's end waited", passed)
    assert passed, "no unsampled job ran beside a sampled job held by the sampler side"


@cocotb.test()
async def job_sources_held(dut):
    """A slow job-source consumer: starts wait for room in the queue, entries stay in order."""
    rng = random.Random(40)
    jobs = []
    for index in range(10):
        g = random_graph(rng, 30, 10, 0)
        jobs.append(sampled_job(rng, g, 0, 30) if index % 3 else Job(g, 0, 30))
    walker, _ = await run_jobs(dut, 41, jobs, 2048, 20, src_rate=0.02)
    # four sources wait in the queue and a fifth start in its register, no more
    ahead = max(sum(c <= cycle for c in walker.start_cycles)
                - sum(c < cycle for c in walker.source_cycles) for cycle in walker.start_cycles)
    dut._log.info("at most %d starts ahead of the job sources taken", ahead)
    assert ahead == 5, f"{ahead} starts ahead of the job sources taken, want 5"


@cocotb.test()
async def reset_under_sampling(dut):
    """A reset while sampled and unsampled jobs are walked, then a fresh run whose first job
    start is offered in the first cycle after the reset."""
    rng = random.Random(42)

    def mixed(count):
        jobs = []
        for index in range(count):
            g = random_graph(rng, 200, 70, 8)
            jobs.append(sampled_job(rng, g, 0, 200) if index % 2 else Job(g, 0, 200))
        return jobs

    RUNNING.clear()
    cut = cocotb.start_soon(run_jobs(dut, 43, mixed(8), 64, 80, item_rate=0.5, smp_rate=0.5))
    for _ in range(700):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    busy = int(dut.item_valid_o.value) + int(dut.smp_item_valid_o.value) + \
        int(dut.rp_req_valid_o.value)
    assert busy, "no traffic when the reset came"
    cut.cancel()
    for task in RUNNING:
        task.cancel()
    RUNNING.clear()
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    for name in ("item_valid_o", "smp_item_valid_o", "src_valid_o", "so_valid_o",
                 "rp_req_valid_o", "slot_info_valid_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.clk_i)
    await run_jobs(dut, 44, mixed(6), 64, 40, clock=False, settle=0)


@cocotb.test()
async def full_rate(dut):
    """Degree-1 nodes with both sides always ready: a slot a cycle on either output."""
    g = graph_of([1] * 1200)
    jobs = [Job(g, 0, 1200), Job(g, 0, 1200, sampled=True, replace=True, fanout=5),
            Job(g, 0, 1200)]
    walker, _ = await run_jobs(dut, 45, jobs, 2048, 4, item_rate=1.0, smp_rate=1.0)
    for side, index in (("main", 0), ("smp", 1), ("main", 2)):
        items = split_jobs(walker.items[side])[index][:-1]
        cycles = items[-1]["cycle"] - items[0]["cycle"] + 1
        dut._log.info("job %d on %s: %d items in %d cycles", index, side, len(items), cycles)
        assert len(items) >= 0.95 * cycles, f"job {index}: {len(items)} items in {cycles} cycles"


def sample_job(rowptr, first, count, fanout, replace=False):
    return Job(rowptr, first, count, op=OP_SAMPLE, sampled=True, replace=replace, fanout=fanout)


@cocotb.test()
async def sample_job_slots(dut):
    """SAMPLE jobs with nodes of degree 0, 1 and above K and degree-0 runs at the start, middle
    and end, between an unsampled and a sampled aggregation job: only their job ends take a
    slot and send a slot table entry."""
    degrees = [0, 0, 1, 0, 70, 0, 0, 0, 1, 100, 0, 0]
    g = graph_of(degrees)
    jobs = [Job(g, 0, 12), sample_job(g, 0, 12, 8), sample_job(g, 0, 12, 8, replace=True),
            Job(g, 0, 12, op=OP_MEAN, sampled=True, fanout=8)]
    walker, _ = await run_jobs(dut, 51, jobs, 2048, 30)
    smp = split_jobs(walker.items["smp"])
    main = split_jobs(walker.items["main"])

    # written out from the rule for K = 8
    zero, node, end = ITEM_ZERO, ITEM_NODE, ITEM_JOB_END
    want = [(zero, 0, 0, 2), (node, 2, 1, 0), (zero, 3, 0, 1), (node, 4, 8, 0),
            (zero, 5, 0, 3), (node, 8, 1, 0), (node, 9, 8, 0), (zero, 10, 0, 2), (end, 0, 0, 0)]
    got = [(i["kind"], i["node"], i["degree"], i["zero_run"]) for i in smp[1]]
    assert got == want, f"SAMPLE job without replacement: {got}"
    want_replace = [(k, n, 8 if k == node else d, r) for k, n, d, r in want]
    got = [(i["kind"], i["node"], i["degree"], i["zero_run"]) for i in smp[2]]
    assert got == want_replace, f"SAMPLE job with replacement: {got}"

    # the unsampled job takes slots 0 to 8, the SAMPLE job ends 9 and 10, and the sampled
    # aggregation job the nine after
    slots = walker.slots
    assert [i["slot"] for i in main[0]] == [k % slots for k in range(9)], main[0]
    assert smp[1][-1]["slot"] == 9 % slots and main[1][-1]["slot"] == 9 % slots
    assert smp[2][-1]["slot"] == 10 % slots and main[2][-1]["slot"] == 10 % slots
    assert [i["slot"] for i in smp[3]] == [k % slots for k in range(11, 20)], smp[3]
    assert [walker.info_jobs.count(k) for k in range(4)] == [9, 1, 1, 9], walker.info_jobs


@cocotb.test()
async def sample_job_slot_order(dut):
    """A SAMPLE job between two aggregation jobs, after a job that fills every slot, with no
    slot freed until the SAMPLE job's nodes and runs have left: they leave while every slot
    is held, the SAMPLE job's end takes the slot after the first job's end, and slots keep
    their ring order."""
    rng = random.Random(52)
    slots = int(dut.DestSlots.value)
    first = Job(graph_of([1] * (slots - 1)), 0, slots - 1)
    middle = sample_job(random_graph(rng, 300, 40, 0), 0, 300, 12, replace=rng.random() < 0.5)
    last = Job(random_graph(rng, 100, 10, 0), 0, 100, op=OP_WSUM)
    body = len(expected_items(middle, 2048)[0]) - 1
    walker, main = await run_jobs(dut, 53, [first, middle, last], 2048, 30, item_rate=1.0,
                                  smp_rate=1.0, frozen_items=1 + body)
    smp = split_jobs(walker.items["smp"])
    assert len(main[0]) == slots, f"first job took {len(main[0])} slots"
    assert all(i["pool_full"] for i in smp[1][:-1]), "a SAMPLE item waited for a free slot"
    assert smp[1][-1]["slot"] == 0, f"SAMPLE job end on slot {smp[1][-1]['slot']}"
    assert main[2][0]["slot"] == 1, f"next job starts on slot {main[2][0]['slot']}"


@cocotb.test()
async def sample_job_mix(dut):
    """SAMPLE jobs mixed with sampled and unsampled aggregation jobs, hubs over the threshold,
    an INVALID SAMPLE job and an abort of a SAMPLE job, under random backpressure."""
    rng = random.Random(54)
    jobs = []
    for index in range(12):
        g = random_graph(rng, 120, 80, 9)
        first = rng.randint(0, 20)
        count = rng.randint(1, 120 - first)
        kind = index % 3
        if kind == 0:
            jobs.append(sample_job(g, first, count, rng.randint(1, 64), rng.random() < 0.5))
        elif kind == 1:
            jobs.append(sampled_job(rng, g, first, count))
        else:
            jobs.append(Job(g, first, count, op=rng.choice([OP_SUM, OP_WSUM])))
    jobs[6].invalid = True
    await run_jobs(dut, 55, jobs, 64, 60, aborts={9: 30}, item_rate=0.6, smp_rate=0.5)
