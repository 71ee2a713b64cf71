import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# packed layouts, most significant field first, as declared in abx_pkg
JOB_CTX = [("job_id", 16), ("ring", 2), ("ring_index", 16), ("cpl_index", 16), ("op", 3),
           ("in_fmt", 2), ("out_fmt", 2), ("relu", 1), ("bypass", 1), ("irq_en", 1),
           ("int8_scale", 32), ("wfrac", 4), ("node_first", 32), ("node_count", 32),
           ("rowptr_base", 48), ("col_base", 48), ("weight_base", 48), ("feat_base", 48),
           ("feat_rows", 32), ("feat_stride", 16), ("row_len", 11), ("row_bytes", 13),
           ("elem_shift", 2), ("chunks", 5), ("row_slot", 6), ("rows_per_group", 4),
           ("partials", 4), ("out_base", 48), ("out_stride", 16), ("out_row_bytes", 13),
           ("invalid", 1), ("bad", 12), ("fetch_error", 1)]
SLOT_ITEM = [("kind", 2), ("tag", 2), ("slot", 7), ("node", 32), ("degree", 32),
             ("edge_base", 32), ("seg_edges", 32), ("seg_pos", 32), ("zero_run", 32),
             ("seg_first", 1), ("seg_last", 1), ("err", 8)]
SLOT_INFO = [("kind", 2), ("tag", 2), ("node", 32), ("degree", 32), ("zero_run", 32),
             ("seg_first", 1), ("seg_last", 1), ("err", 8)]
STREAM_OPEN = [("tag", 2), ("edge_first", 32), ("edge_end", 32), ("weighted", 1)]
DESC_REQ = [("addr", 48), ("dest", 8)]

ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
ERR_NONE, ERR_ROWPTR_BAD, ERR_ABORT = 0, 4, 10
OP_SUM, OP_WSUM, OP_MEAN = 0, 1, 2


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, values):
    word = 0
    for name, w in layout:
        word = (word << w) | (values.get(name, 0) & ((1 << w) - 1))
    return word


def unpack(layout, word):
    out = {}
    shift = width(layout)
    for name, w in layout:
        shift -= w
        out[name] = (word >> shift) & ((1 << w) - 1)
    return out


def expected_items(rowptr, first, count, threshold, tag):
    """items the walker must hand out for one job, slots left out"""
    items = []
    final = rowptr[first + count]
    if rowptr[first] > final:
        return [dict(kind=ITEM_JOB_END, node=first, err=ERR_ROWPTR_BAD)], None
    zero_node, zero_run = None, 0
    for n in range(first, first + count):
        lo, hi = rowptr[n], rowptr[n + 1]
        if hi < lo or hi > final:
            if zero_run:
                items.append(dict(kind=ITEM_ZERO, node=zero_node, zero_run=zero_run))
            items.append(dict(kind=ITEM_JOB_END, node=n, err=ERR_ROWPTR_BAD))
            return items, (rowptr[first], final)
        d = hi - lo
        if d == 0:
            if not zero_run:
                zero_node = n
            zero_run += 1
            continue
        if zero_run:
            items.append(dict(kind=ITEM_ZERO, node=zero_node, zero_run=zero_run))
            zero_run = 0
        pos = 0
        while pos < d:
            seg = min(threshold, d - pos)
            items.append(dict(kind=ITEM_NODE, node=n, degree=d, edge_base=lo + pos,
                              seg_edges=seg, seg_pos=pos, seg_first=int(pos == 0),
                              seg_last=int(pos + seg == d)))
            pos += seg
    if zero_run:
        items.append(dict(kind=ITEM_ZERO, node=zero_node, zero_run=zero_run))
    items.append(dict(kind=ITEM_JOB_END, node=0, err=ERR_NONE))
    return items, (rowptr[first], final)


class Walker:
    def __init__(self, dut, rng, memory, max_latency, item_rate=0.8):
        self.dut = dut
        self.rng = rng
        self.memory = memory
        self.max_latency = max_latency
        self.item_rate = item_rate
        self.items = []
        self.opens = []
        self.ends = 0
        self.held = []
        self.requests = 0
        self.lines = []
        self.hold = False
        self.thresholds = []
        self.slot_table = {}

    def read_word(self, addr):
        return self.memory.get(addr, 0)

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

    async def consumer(self):
        dut = self.dut
        while True:
            # as in the index streamer, a job's items wait for its edge range
            opened = len(self.opens) > self.ends
            dut.item_ready_i.value = int(opened and self.rng.random() < self.item_rate)
            dut.so_ready_i.value = int(self.rng.random() < 0.8)
            # slots retire in the order they were handed out
            frees = []
            for held in self.held:
                held[0] -= 1
            while self.held and self.held[0][0] <= 0 and len(frees) < 8:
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
                self.slot_table[int(dut.slot_info_slot_o.value)] = unpack(
                    SLOT_INFO, int(dut.slot_info_o.value))
            if int(dut.item_valid_o.value) and int(dut.item_ready_i.value):
                item = unpack(SLOT_ITEM, int(dut.item_o.value))
                # the slot table entry is written no later than the item leaves
                info = self.slot_table.get(item["slot"])
                assert info is not None and all(info[k] == item[k] for k in info), (
                    f"slot {item['slot']}: table entry {info} for item {item}")
                self.items.append(item)
                self.ends += item["kind"] == ITEM_JOB_END
                self.held.append([self.rng.randint(1, 40), item["slot"]])
            if int(dut.so_valid_o.value) and int(dut.so_ready_i.value):
                so = unpack(STREAM_OPEN, int(dut.so_o.value))
                so["items_before"] = len(self.items)
                self.opens.append(so)
            await RisingEdge(dut.clk_i)


async def setup(dut):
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
    dut.slot_free_valid_i.value = 0
    dut.slot_free_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(2):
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


async def run_jobs(dut, seed, jobs, threshold, max_latency, ops=None, aborts=None,
                   item_rate=0.8, hold=0, threshold_writes=None):
    """aborts maps a job to the cycle after its start at which its abort is raised, hold is
    the number of cycles for which every pointer read is left unanswered, and
    threshold_writes lists (cycle, threshold) writes from the first start on"""
    aborts = aborts or {}
    rng = random.Random(seed)
    await setup(dut)
    dut.split_threshold_i.value = threshold
    memory = {}
    contexts = 0
    expect = []
    base = 0x10000
    bases = []
    for tag, (rowptr, first, count) in enumerate(jobs):
        job_base = base + 0x100000 * tag + 4 * rng.randint(0, 15)
        bases.append(job_base)
        for i, v in enumerate(rowptr):
            memory[job_base + 4 * i] = v & 0xFFFFFFFF
        op = ops[tag] if ops else OP_SUM
        ctx = dict(job_id=tag, node_first=first, node_count=count, rowptr_base=job_base, op=op)
        contexts |= pack(JOB_CTX, ctx) << (width(JOB_CTX) * tag)
        items, span = expected_items(rowptr, first, count, threshold, tag)
        expect.append((tag, items, span))
    dut.job_ctx_i.value = contexts
    walker = Walker(dut, rng, memory, max_latency, item_rate)
    cocotb.start_soon(walker.responder())
    cocotb.start_soon(walker.consumer())
    aborted = 0

    async def release():
        walker.hold = True
        for _ in range(hold):
            await RisingEdge(dut.clk_i)
        walker.requests_held = walker.requests
        walker.hold = False

    if hold:
        cocotb.start_soon(release())

    async def write_thresholds():
        for delay, value in threshold_writes:
            for _ in range(delay):
                await RisingEdge(dut.clk_i)
            dut.split_threshold_i.value = value

    if threshold_writes:
        cocotb.start_soon(write_thresholds())

    async def raise_abort(tag, delay):
        nonlocal aborted
        for _ in range(delay + 1):
            await RisingEdge(dut.clk_i)
        aborted |= 1 << tag
        dut.job_abort_i.value = aborted

    for tag in range(len(jobs)):
        dut.job_start_tag_i.value = tag
        dut.job_start_valid_i.value = 1
        await ReadOnly()
        while not int(dut.job_start_ready_o.value):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
        # a job splits its hubs by the threshold in force at its start
        walker.thresholds.append(int(dut.split_threshold_i.value) & ~63 or 64)
        rowptr, first, count = jobs[tag]
        expect[tag] = (tag, *expected_items(rowptr, first, count, walker.thresholds[-1], tag))
        if tag in aborts:
            cocotb.start_soon(raise_abort(tag, aborts[tag]))
        await RisingEdge(dut.clk_i)
        dut.job_start_valid_i.value = 0

    def ended():
        return sum(1 for i in walker.items if i["kind"] == ITEM_JOB_END)

    for cycle in range(200000):
        await RisingEdge(dut.clk_i)
        if ended() == len(jobs) and not walker.held:
            break
    else:
        for tag, items, span in expect:
            dut._log.info("job %d expects %d items, last %s", tag, len(items), items[-1])
        dut._log.info("last items seen: %s", walker.items[-3:])
        assert False, f"watchdog: {ended()} of {len(jobs)} job ends after 200000 cycles"
    for _ in range(50):
        await RisingEdge(dut.clk_i)
    assert ended() == len(jobs), "items after the last job end"

    # items come in job order, each job closed by exactly one job end
    by_job = []
    for item in walker.items:
        if not by_job or by_job[-1][-1]["kind"] == ITEM_JOB_END:
            by_job.append([])
        by_job[-1].append(item)
    for (tag, items, span), got in zip(expect, by_job):
        assert all(item["tag"] == tag for item in got), f"job {tag}: items of another tag"
        if tag in aborts:
            check_aborted(tag, got, items)
            continue
        assert len(got) == len(items), f"job {tag}: {len(got)} items, want {len(items)}"
        for item, want in zip(got, items):
            for key, value in want.items():
                assert item[key] == value, f"job {tag}: {key} {item[key]} != {value} in {item}"

    # exactly one edge range per job, in job order
    assert [o["tag"] for o in walker.opens] == list(range(len(jobs))), (
        f"stream opens for tags {[o['tag'] for o in walker.opens]}")
    opens = {o["tag"]: o for o in walker.opens}
    for tag, items, span in expect:
        if tag in aborts:
            continue
        if span is not None and items[-1]["err"] == ERR_NONE:
            assert (opens[tag]["edge_first"], opens[tag]["edge_end"]) == span
        # only a weighted sum opens a weight stream
        op = ops[tag] if ops else OP_SUM
        if op != OP_WSUM:
            assert opens[tag]["weighted"] == 0, f"job {tag}: weight stream opened for op {op}"
        elif span is not None and items[-1]["err"] == ERR_NONE and span[0] != span[1]:
            assert opens[tag]["weighted"] == 1, f"job {tag}: no weight stream for a weighted sum"
    # a job that ends normally reads each line of its pointer range exactly once
    for tag, (rowptr, first, count) in enumerate(jobs):
        window = base + 0x100000 * tag
        got_lines = sorted(a for a in walker.lines if window <= a < window + 0x100000)
        if expect[tag][1][-1]["err"] != ERR_NONE or tag in aborts:
            assert len(got_lines) == len(set(got_lines)), f"job {tag} read a line twice"
            continue
        lo = (bases[tag] + 4 * first) & ~63
        hi = (bases[tag] + 4 * (first + count)) & ~63
        want_lines = list(range(lo, hi + 64, 64)) if count else []
        assert got_lines == want_lines, f"job {tag}: lines {got_lines} != {want_lines}"
    slots = [i["slot"] for i in walker.items]
    assert slots == [k % 64 for k in range(len(slots))], "slots not handed out in ring order"
    dut._log.info("%d items, %d line requests", len(walker.items), walker.requests)
    return walker, by_job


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
