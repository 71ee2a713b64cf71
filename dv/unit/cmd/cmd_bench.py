import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from layouts import CPL_DONE, DESC_REQ, JOB_CTX, pack, unpack, width

CLOCK_NS = 2.5

# packed layouts from abx_pkg, most significant field first
DESC_RSP = [("dest", 8), ("beat", 1), ("data", 256), ("err", 1)]


# register map of the specification
REG = dict(
    ID=0x000, VERSION=0x004, CTRL=0x008, STATUS=0x00C, SPLIT=0x010, ABORT=0x014,
    IRQ_STATUS=0x018, IRQ_ENABLE=0x01C, ERR_INFO=0x020, ERR_RING_INDEX=0x024,
    ERR_NODE=0x028, ERR_EDGE=0x02C, CPL_BASE_LO=0x030, CPL_BASE_HI=0x034,
    CPL_SIZE=0x038, CPL_PROD=0x03C, CPL_CONS=0x040, CPL_ERR=0x044,
)
RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_CTRL, RING_TAIL, RING_HEAD = range(0, 0x18, 4)


def ring_reg(ring, offset):
    return 0x100 + 0x20 * ring + offset


def counter_reg(index, high):
    return 0x200 + 8 * index + (4 if high else 0)


class Bench:
    """Drives every input of abx_cmd on falling edges and samples on ReadOnly."""

    def __init__(self, dut, seed, lite_pause=0.3, desc_pause=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lite_pause = lite_pause
        self.desc_pause = desc_pause
        self.memory = {}
        self.fetch_errors = set()
        self.requests = []
        self.pending_beats = []
        self.outstanding = 0
        self.feat_idle = 0x3
        self.latency = (2, 40)
        self.counters = {}
        self.starts = []
        self.start_ready_rate = 0.7
        self.auto_complete = True
        self.done_queue = []
        self.in_flight = []
        self.done_override = {}
        self.done_rule = None
        self.clear_pulses = 0
        self.inval_pulses = 0
        self.cycle = 0
        self.ctx_width = width(JOB_CTX)

    async def start(self):
        dut = self.dut
        for name in [
            "s_axil_awaddr_i", "s_axil_awprot_i", "s_axil_awvalid_i", "s_axil_wdata_i",
            "s_axil_wstrb_i", "s_axil_wvalid_i", "s_axil_bready_i", "s_axil_araddr_i",
            "s_axil_arprot_i", "s_axil_arvalid_i", "s_axil_rready_i", "desc_req_ready_i",
            "desc_rsp_valid_i", "desc_rsp_i", "job_start_ready_i", "port1_active_i",
            "inval_done_i", "cpl_done_valid_i", "cpl_done_i", "cnt_rd_data_i",
            "desc_idle_i", "feat_idle_i",
        ]:
            getattr(dut, name).value = 0
        dut.inval_done_i.value = 1
        dut.desc_idle_i.value = 1
        dut.feat_idle_i.value = 0x3
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        # no ready output while in reset
        for name in ["s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o",
                     "s_axil_bvalid_o", "s_axil_rvalid_o", "desc_req_valid_o",
                     "job_start_valid_o"]:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.rst_ni.value = 1
        cocotb.start_soon(self._loop())

    async def _loop(self):
        dut = self.dut
        rng = self.rng
        counter_index = 0
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1

            # counter read port, one cycle of latency
            dut.cnt_rd_data_i.value = self.counters.get(counter_index, 0)

            # a read is outstanding from its acceptance until its last beat is delivered
            dut.desc_idle_i.value = int(self.outstanding == 0)
            dut.feat_idle_i.value = self.feat_idle

            # descriptor port
            dut.desc_req_ready_i.value = int(rng.random() >= self.desc_pause)
            dut.desc_rsp_valid_i.value = 0
            ready_beats = [b for b in self.pending_beats if b[0] <= self.cycle]
            if ready_beats:
                beat = rng.choice(ready_beats)
                # the two beats of one request stay in order
                first = [b for b in self.pending_beats if b[2] == beat[2]][0]
                self.pending_beats.remove(first)
                _, dest, _, index, data, err = first
                dut.desc_rsp_valid_i.value = 1
                dut.desc_rsp_i.value = pack(
                    DESC_RSP, dict(dest=dest, beat=index, data=data, err=err))
                if index == 1:
                    self.outstanding -= 1

            # job start
            dut.job_start_ready_i.value = int(rng.random() < self.start_ready_rate)

            # completions in dispatch order
            dut.cpl_done_valid_i.value = 0
            if self.done_queue and self.done_queue[0][0] <= self.cycle:
                _, tag = self.done_queue.pop(0)
                fields = dict(tag=tag, record_ok=1, status=0, err=0)
                ctx = [j for j in self.in_flight if j["tag"] == tag][0]["ctx"]
                if self.done_rule:
                    fields.update(self.done_rule(ctx))
                fields.update(self.done_override.pop(ctx["job_id"], {}))
                dut.cpl_done_valid_i.value = 1
                dut.cpl_done_i.value = pack(CPL_DONE, fields)
                self.in_flight = [j for j in self.in_flight if j["tag"] != tag]

            await ReadOnly()
            counter_index = int(dut.cnt_rd_idx_o.value)
            if int(dut.cnt_clear_o.value):
                self.clear_pulses += 1
            if int(dut.inval_req_o.value):
                self.inval_pulses += 1
            if int(dut.desc_req_valid_o.value) and int(dut.desc_req_ready_i.value):
                req = unpack(DESC_REQ, int(dut.desc_req_o.value))
                self.requests.append(req)
                line = self.memory.get(req["addr"], bytes(64))
                err = int(req["addr"] in self.fetch_errors)
                tag = len(self.requests)
                due = self.cycle + rng.randint(*self.latency)
                self.outstanding += 1
                for index in range(2):
                    data = int.from_bytes(line[32 * index:32 * index + 32], "little")
                    self.pending_beats.append((due + index, req["dest"], tag, index, data, err))
            if int(dut.job_start_valid_o.value) and int(dut.job_start_ready_i.value):
                tag = int(dut.job_start_tag_o.value)
                ctx = self.ctx(tag)
                job = dict(tag=tag, ctx=ctx, cycle=self.cycle,
                           busy_ring=[j["ctx"]["ring"] for j in self.in_flight])
                self.starts.append(job)
                self.in_flight.append(job)
                if self.auto_complete:
                    last = self.done_queue[-1][0] if self.done_queue else self.cycle
                    self.done_queue.append((max(last, self.cycle) + rng.randint(3, 30), tag))

    def ctx(self, tag):
        flat = int(self.dut.job_ctx_o.value)
        return unpack(JOB_CTX, (flat >> (tag * self.ctx_width)) & ((1 << self.ctx_width) - 1))

    # register port
    async def _pause(self):
        while self.rng.random() < self.lite_pause:
            await FallingEdge(self.dut.clk_i)

    async def _send(self, valid, ready, values):
        dut = self.dut
        await self._pause()
        for name, value in values.items():
            getattr(dut, name).value = value
        getattr(dut, valid).value = 1
        while True:
            await ReadOnly()
            fire = int(getattr(dut, ready).value)
            await FallingEdge(dut.clk_i)
            if fire:
                getattr(dut, valid).value = 0
                return

    async def _receive(self, valid, ready, data):
        dut = self.dut
        while True:
            getattr(dut, ready).value = int(self.rng.random() >= self.lite_pause)
            await ReadOnly()
            if int(getattr(dut, valid).value) and int(getattr(dut, ready).value):
                value = int(getattr(dut, data).value)
                await FallingEdge(dut.clk_i)
                getattr(dut, ready).value = 0
                return value
            await FallingEdge(dut.clk_i)

    async def write(self, addr, data, strb=0xF):
        await FallingEdge(self.dut.clk_i)
        aw = cocotb.start_soon(self._send("s_axil_awvalid_i", "s_axil_awready_o",
                                          {"s_axil_awaddr_i": addr}))
        w = cocotb.start_soon(self._send("s_axil_wvalid_i", "s_axil_wready_o",
                                         {"s_axil_wdata_i": data, "s_axil_wstrb_i": strb}))
        resp = await self._receive("s_axil_bvalid_o", "s_axil_bready_i", "s_axil_bresp_o")
        await aw
        await w
        assert resp == 0

    async def read(self, addr):
        await FallingEdge(self.dut.clk_i)
        await self._send("s_axil_arvalid_i", "s_axil_arready_o", {"s_axil_araddr_i": addr})
        return await self._receive("s_axil_rvalid_o", "s_axil_rready_i", "s_axil_rdata_o")

    async def wait_until(self, predicate, limit=5000):
        for _ in range(limit):
            if predicate():
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("timed out")


# descriptor encoding and the descriptor check of the specification
ELEM = {0: 4, 1: 2, 2: 1}
OUT_ELEM = {0: 4, 1: 2, 2: 4}
BAD = dict(ROW_LEN=0, OP=1, IN_FMT=2, OUT_FMT=3, FEAT_ALIGN=4, FEAT_FIT=5, FEAT_STRIDE=6,
           OUT_STRIDE=7, OUT_ALIGN=8, STREAM_ALIGN=9, WFRAC=10, RESERVED=11, FANOUT=12,
           EXT_RESERVED=13, EXT_RING=14, SAMPLE_OP=15)


def default_desc(**kw):
    d = dict(job_id=0x1234, op=0, in_fmt=0, out_fmt=0, relu=0, bypass=1, irq_en=1,
             invalidate=0, fence=0, int8_scale=0x3F800000, node_first=10, node_count=20,
             rowptr_base=0x1000_0000, row_len=100, wfrac=0, col_base=0x2000_0000,
             feat_stride=512, weight_base=0x3000_0000, out_stride=512,
             feat_base=0x4000_0000, feat_rows=1000, feat_lines=8000,
             out_base=0x5000_0000, rsvd=0, ext=0)
    d.update(kw)
    return d


def encode_desc(d):
    w = [0] * 16
    w[0] = ((d["job_id"] & 0xFFFF) | (d["op"] << 16) | (d["in_fmt"] << 20) | (d["out_fmt"] << 24)
            | (d["relu"] << 26) | (d["bypass"] << 27) | (d["irq_en"] << 28)
            | (d["invalidate"] << 29) | (d["fence"] << 30) | (d["ext"] << 31))
    w[1] = d["int8_scale"]
    w[2] = d["node_first"]
    w[3] = d["node_count"]
    w[4] = d["rowptr_base"] & 0xFFFFFFFF
    w[5] = (d["rowptr_base"] >> 32) | (d["row_len"] << 16) | (d["wfrac"] << 28)
    w[6] = d["col_base"] & 0xFFFFFFFF
    w[7] = (d["col_base"] >> 32) | (d["feat_stride"] << 16)
    w[8] = d["weight_base"] & 0xFFFFFFFF
    w[9] = (d["weight_base"] >> 32) | (d["out_stride"] << 16)
    w[10] = d["feat_base"] & 0xFFFFFFFF
    w[11] = d["feat_base"] >> 32
    w[12] = d["feat_rows"]
    w[13] = d["feat_lines"]
    w[14] = d["out_base"] & 0xFFFFFFFF
    w[15] = d["out_base"] >> 32
    # word 0 bit 19 stays reserved in interface version 1.1
    if d["rsvd"]:
        w[0] |= 1 << 19
    return b"".join(x.to_bytes(4, "little") for x in w)


def expected_bad(d, ext=None):
    """Check bits of the descriptor's own fields. ext is the (sample, fanout) pair of an
    extension that was read, None when none was."""
    bad = 0
    sample_job = d["op"] == 5 and ext is not None and ext[0] == 1
    elem = ELEM.get(d["in_fmt"], 1)
    oelem = OUT_ELEM.get(d["out_fmt"], 4)
    row_bytes = d["row_len"] * elem
    out_row_bytes = d["row_len"] * oelem
    if not 1 <= d["row_len"] <= 1024:
        bad |= 1 << BAD["ROW_LEN"]
    if d["op"] > 5 or (d["op"] == 5 and not sample_job):
        bad |= 1 << BAD["OP"]
    if d["in_fmt"] > 2:
        bad |= 1 << BAD["IN_FMT"]
    int32_ok = d["in_fmt"] == 2 and d["op"] in (0, 1, 3, 4)
    if d["out_fmt"] > 2 or (d["out_fmt"] == 2 and not int32_ok and not sample_job):
        bad |= 1 << BAD["OUT_FMT"]
    if d["feat_base"] % 64:
        bad |= 1 << BAD["FEAT_ALIGN"]
    if d["in_fmt"] != 3:
        if (d["feat_rows"] < 1
                or (d["feat_rows"] - 1) * d["feat_stride"] + row_bytes > d["feat_lines"] * 64
                or d["feat_base"] + 64 * d["feat_lines"] > 1 << 48):
            bad |= 1 << BAD["FEAT_FIT"]
        if d["feat_stride"] % elem or d["feat_stride"] < row_bytes:
            bad |= 1 << BAD["FEAT_STRIDE"]
    if d["out_fmt"] != 3:
        if d["out_stride"] % oelem or d["out_stride"] < out_row_bytes:
            bad |= 1 << BAD["OUT_STRIDE"]
        if d["out_base"] % oelem:
            bad |= 1 << BAD["OUT_ALIGN"]
    if d["rowptr_base"] % 4 or d["col_base"] % 4 or (d["op"] == 1 and d["weight_base"] % 4):
        bad |= 1 << BAD["STREAM_ALIGN"]
    if d["wfrac"] and not (d["in_fmt"] == 2 and d["op"] == 1):
        bad |= 1 << BAD["WFRAC"]
    if d["rsvd"]:
        bad |= 1 << BAD["RESERVED"]
    if sample_job and (d["row_len"] != ext[1] or d["out_fmt"] != 2):
        bad |= 1 << BAD["SAMPLE_OP"]
    return bad


def expected_ctx(d, ring, ring_index, cpl_index, ext=None):
    """Decoded and derived context fields, from the specification and the architecture."""
    bad = expected_bad(d, ext)
    elem = ELEM.get(d["in_fmt"], 1)
    oelem = OUT_ELEM.get(d["out_fmt"], 4)
    r = d["row_len"]
    chunks = -(-r // 64)
    short = r <= 32
    slot = 8 if r <= 8 else 16 if r <= 16 else 32 if r <= 32 else 0
    if short or chunks == 1:
        partials = 8
    elif chunks <= 3:
        partials = 4
    elif chunks <= 7:
        partials = 2
    else:
        partials = 1
    return dict(
        job_id=d["job_id"], ring=ring, ring_index=ring_index, cpl_index=cpl_index, op=d["op"],
        in_fmt=d["in_fmt"], out_fmt=d["out_fmt"], relu=d["relu"], bypass=d["bypass"],
        irq_en=d["irq_en"], int8_scale=d["int8_scale"], wfrac=d["wfrac"],
        node_first=d["node_first"], node_count=d["node_count"],
        rowptr_base=d["rowptr_base"], col_base=d["col_base"], weight_base=d["weight_base"],
        feat_base=d["feat_base"], feat_rows=d["feat_rows"], feat_stride=d["feat_stride"],
        row_len=r, row_bytes=r * elem, elem_shift={4: 2, 2: 1, 1: 0}[elem], chunks=chunks,
        row_slot=slot, rows_per_group=64 // slot if short else 1, partials=partials,
        out_base=d["out_base"], out_stride=d["out_stride"], out_row_bytes=r * oelem,
        sampled=0, replace=0, fanout=0, seed=0,
        invalid=int(bad != 0), bad=bad, fetch_error=0,
    )


# extended descriptors of interface version 1.1
MARK_WORD = (1 << 31) | (7 << 16)
EXT_WORD1_FIELDS = 0x3 | (0x7F << 8)


def default_ext(**kw):
    e = dict(word0=MARK_WORD, sample=1, replace=0, fanout=10, seed=0x0123_4567_89AB_CDEF,
             extra={})
    e.update(kw)
    return e


def encode_ext(e):
    w = [0] * 16
    w[0] = e["word0"]
    w[1] = e["sample"] | (e["replace"] << 1) | ((e["fanout"] & 0x7F) << 8)
    w[2] = e["seed"] & 0xFFFFFFFF
    w[3] = e["seed"] >> 32
    for index, bits in e["extra"].items():
        w[index] |= bits
    return b"".join(x.to_bytes(4, "little") for x in w)


def line_word(line, index):
    return int.from_bytes(line[4 * index:4 * index + 4], "little")


def is_mark(word0):
    return (word0 >> 31) & 1 == 1 and (word0 >> 16) & 7 == 7


def expected_ext_bad(line):
    """Check bits that an extension line adds, from its words."""
    w = [line_word(line, i) for i in range(16)]
    bad = 0
    reserved = (w[0] & ~MARK_WORD) or (w[1] & ~EXT_WORD1_FIELDS) or any(w[4:])
    if not is_mark(w[0]) or reserved:
        bad |= 1 << BAD["EXT_RESERVED"]
    fanout = (w[1] >> 8) & 0x7F
    if w[1] & 1 and not 1 <= fanout <= 64:
        bad |= 1 << BAD["FANOUT"]
    return bad


def ring_reference(slots, size_log2, head, tail):
    """Jobs that one ring dispatches from head up to tail, and the final head.

    slots maps a ring index to (line, fetch_error). A job is a dict with the
    ring index of its first slot and either fetch_error, or the descriptor
    line, the extension line (None without one) and the extra check bits.
    """
    size = 1 << size_log2
    jobs = []
    while head != tail:
        line, err = slots[head]
        word0 = line_word(line, 0)
        step = 1
        if err:
            jobs.append(dict(ring_index=head, fetch_error=1))
        elif is_mark(word0):
            pass
        elif word0 >> 31 and size == 2:
            jobs.append(dict(ring_index=head, fetch_error=0, line=line, ext=None,
                             extra=1 << BAD["EXT_RING"]))
        elif word0 >> 31:
            if (tail - head) % size < 2:
                break
            ext_line, ext_err = slots[(head + 1) % size]
            if ext_err:
                jobs.append(dict(ring_index=head, fetch_error=1))
            else:
                jobs.append(dict(ring_index=head, fetch_error=0, line=line, ext=ext_line,
                                 extra=expected_ext_bad(ext_line)))
            step = 2
        else:
            jobs.append(dict(ring_index=head, fetch_error=0, line=line, ext=None, extra=0))
        head = (head + step) % size
    return jobs, head


def expected_job_ctx(job, desc, ring, cpl_index):
    """Context of one reference job; desc is the decoded first line."""
    if job["fetch_error"]:
        ctx = {name: 0 for name, _ in JOB_CTX}
        ctx.update(ring=ring, ring_index=job["ring_index"], cpl_index=cpl_index, fetch_error=1)
        return ctx
    ext = None
    if job["ext"] is not None:
        w1 = line_word(job["ext"], 1)
        ext = (w1 & 1, (w1 >> 8) & 0x7F)
    ctx = expected_ctx(desc, ring, job["ring_index"], cpl_index, ext)
    ctx["bad"] |= job["extra"]
    ctx["invalid"] = int(ctx["bad"] != 0)
    if job["ext"] is not None:
        ctx["sampled"] = int(w1 & 1 == 1 and not ctx["invalid"])
        ctx["replace"] = (w1 >> 1) & 1
        ctx["fanout"] = (w1 >> 8) & 0x7F
        ctx["seed"] = line_word(job["ext"], 2) | (line_word(job["ext"], 3) << 32)
    return ctx


def compare_ctx(got, want):
    """Differences that matter: every field of a valid job, the record fields of
    an INVALID or fetch error job, and the sampling fields only when sampled."""
    keys = list(want)
    if want["invalid"] or want["fetch_error"]:
        keys = ["invalid", "bad", "ring", "ring_index", "cpl_index", "job_id", "fetch_error",
                "sampled"]
    elif not want["sampled"]:
        keys = [k for k in keys if k not in ("replace", "fanout", "seed")]
    return {k: (got[k], want[k]) for k in keys if got[k] != want[k]}
