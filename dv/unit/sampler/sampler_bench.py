"""Drivers, pick-line memory and beat scoreboard of the sampler's testbench."""

from collections import deque

from cocotb.triggers import ReadOnly, RisingEdge

import sample_ref

MASK32 = 0xFFFFFFFF
LINE = 64
ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
ERR_NONE, ERR_ROWPTR_READ, ERR_INDEX_READ, ERR_WEIGHT_READ = 0, 3, 5, 6
OP_SUM, OP_WSUM, OP_MEAN, OP_MAX, OP_MIN = 0, 1, 2, 3, 4
EVENTS = ["pick", "pick_replace", "pick_lookup", "pick_hit", "pick_miss", "pick_merge"]
SLOTS = 64
REGION_SHIFT = 34
MUL_A = 0x2545F491
MUL_B = 0x846CA68B


def _mix(e, region, epoch):
    x = e ^ ((region * 0x9E3779B9 + epoch * 0x7F4A7C15) & MASK32)
    x = (x * MUL_A) & MASK32
    x ^= x >> 15
    x = (x * MUL_B) & MASK32
    return x ^ (x >> 16)


def word_at(addr, epoch=0):
    """Memory word at a 4-byte aligned address. Within one region it is an
    invertible hash of the word number, so an index names the edge it came from."""
    return _mix((addr >> 2) & MASK32, addr >> REGION_SHIFT, epoch)


def word_number(value, region, epoch=0):
    """Inverse of word_at within a region, for failure messages."""
    x = value ^ (value >> 16)
    x = (x * pow(MUL_B, -1, 1 << 32)) & MASK32
    x ^= x >> 15
    x ^= x >> 30
    x = (x * pow(MUL_A, -1, 1 << 32)) & MASK32
    return x ^ ((region * 0x9E3779B9 + epoch * 0x7F4A7C15) & MASK32)


def line_of(addr):
    return addr // LINE * LINE


class Job:
    """One job as the sampler sees it: its context and the walker's items.

    nodes lists ("node", n, b, d), ("zero", n, count) and ("err", n, err) in
    walker order. sampler(seed, n, d, K, replace) gives the expected picks.
    """

    def __init__(self, uid, tag, nodes=(), sampled=True, replace=False, fanout=10, seed=0,
                 op=OP_SUM, phase=(0, 0), sampler=sample_ref.picks, col_base=None,
                 weight_base=None, after=None, abort_at=None):
        self.uid = uid
        self.tag = tag
        self.sampled = sampled
        self.replace = replace
        self.fanout = fanout
        self.seed = seed
        self.op = op
        self.col_base = col_base if col_base is not None else \
            ((4 * uid + 1) << REGION_SHIFT) + 4 * phase[0]
        self.weight_base = weight_base if weight_base is not None else \
            ((4 * uid + 3) << REGION_SHIFT) + 4 * phase[1]
        self.after = after
        self.abort_at = abort_at
        self.err_lines = {}
        self.items = []
        self.lines = set()
        self.picks = 0
        self.replacements = 0
        self.loaded = None
        self.first_item = None
        self.abort_raised = None
        self.end_seen = None
        self.ended = None
        self.outstanding = 0
        self.reads = 0
        self.pick_beats = 0
        self.picks_out = 0
        self.markers = 0
        self.last_pick_beat = None
        if sampled:
            for entry in nodes:
                self._add(entry, sampler)

    @property
    def weighted(self):
        return self.op == OP_WSUM

    def col_addr(self, edge):
        return self.col_base + 4 * edge

    def weight_addr(self, edge):
        return self.weight_base + 4 * edge

    def _add(self, entry, sampler):
        item = dict(kind=ITEM_NODE, tag=self.tag, slot=0, node=entry[1], degree=0,
                    graph_degree=0, edge_base=0, seg_edges=0, seg_pos=0, zero_run=0,
                    seg_first=1, seg_last=1, err=ERR_NONE, picks=[], observed=[])
        if entry[0] == "zero":
            item.update(kind=ITEM_ZERO, zero_run=entry[2])
        elif entry[0] == "err":
            item.update(err=entry[2])
        else:
            _, n, b, d = entry
            picks, replaced = sampler(self.seed, n, d, self.fanout, self.replace)
            want = sample_ref.sampled_degree(d, self.fanout, self.replace)
            assert len(picks) == want, "sampler and d' disagree"
            if d == 0:
                item.update(kind=ITEM_ZERO, zero_run=1)
            else:
                item.update(degree=want, graph_degree=d, edge_base=b, seg_edges=want,
                            picks=picks)
                self.picks += want
                self.replacements += replaced
                for p in picks:
                    self.lines.add(line_of(self.col_addr(b + p)))
                    if self.weighted:
                        self.lines.add(line_of(self.weight_addr(b + p)))
        self.items.append(item)

    def lookups(self):
        return self.picks * (2 if self.weighted else 1)

    def pick_fails(self, edge):
        ix = line_of(self.col_addr(edge)) in self.err_lines
        wt = self.weighted and line_of(self.weight_addr(edge)) in self.err_lines
        return ix, wt


def number_slots(jobs, start=0):
    slot = start
    for job in jobs:
        if not job.sampled:
            job.items = []
        job.items.append(dict(kind=ITEM_JOB_END, tag=job.tag, slot=0, node=0, degree=0,
                              graph_degree=0, edge_base=0, seg_edges=0, seg_pos=0,
                              zero_run=0, seg_first=1, seg_last=1, err=ERR_NONE, picks=[],
                              observed=[]))
        for item in job.items:
            item["slot"] = slot
            slot = (slot + 1) % SLOTS
    return slot


class Memory:
    """Pick-line reads: two 256-bit beats a line, random latency, pauses,
    returns out of order across reads, and errors on chosen lines."""

    def __init__(self, rng, latency=(20, 150), interleave=True, pause=0.0, port_ready=1.0,
                 max_outstanding=64, epoch=0):
        self.rng = rng
        self.latency = latency
        self.interleave = interleave
        self.pause = pause
        self.port_ready = port_ready
        self.max_outstanding = max_outstanding
        self.epoch = epoch
        self.err_lines = {}
        self.err_first = {}
        self.pending = []
        self.reads = 0
        self.error_reads = 0
        self.read_counts = {}
        self.round_trips = []

    def ready(self):
        return len(self.pending) < self.max_outstanding and self.rng.random() < self.port_ready

    def accept(self, addr, dest, job, now):
        due = now + self.rng.randint(*self.latency)
        mask = self.err_lines.get(addr, 0) | self.err_first.pop(addr, 0)
        self.pending.append([due, addr, dest, 0, mask, job, now])
        self.reads += 1
        self.error_reads += int(mask != 0)
        self.read_counts[addr] = self.read_counts.get(addr, 0) + 1

    def pick(self, now):
        if self.pause and self.rng.random() < self.pause:
            return None
        ready = [p for p in self.pending if p[0] <= now]
        if not ready:
            return None
        if self.interleave:
            entry = self.rng.choice(ready)
        else:
            entry = min(ready, key=lambda p: p[0])
        _, addr, dest, beat, mask, job, issued = entry
        data = 0
        for k in range(8):
            data |= word_at(addr + 32 * beat + 4 * k, self.epoch) << (32 * k)
        if beat == 1:
            self.pending.remove(entry)
            self.round_trips.append(now - issued + 1)
        else:
            entry[3] = 1
        return job, dest, beat, data, bool(mask >> beat & 1)


def read_signal(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class Bench:
    """Job contexts, items, the pick-line memory and the edge-beat scoreboard."""

    def __init__(self, dut, rng, jobs, memory, edge_ready=1.0, item_rate=1.0, epoch=0,
                 abort_slack=6):
        self.dut = dut
        self.rng = rng
        self.jobs = jobs
        self.mem = memory
        self.mem.epoch = epoch
        self.epoch = epoch
        self.edge_ready = edge_ready
        self.item_rate = item_rate
        self.abort_slack = abort_slack
        self.errors = []
        self.broken = False
        self.cycles = 0
        self.events = {e: 0 for e in EVENTS}
        self.pick_events = []
        self.expected = deque()
        for job in jobs:
            for item in job.items:
                self.expected.append((job, item))
        self.items = deque(self.expected)
        self.delivered = 0
        self.item_pending = None
        self.ctx = dict(sampled=[0] * 4, replace=[0] * 4, fanout=[0] * 4, seed=[0] * 4,
                        col_base=[0] * 4, weight_base=[0] * 4, op=[0] * 4)
        self.first_item_cycle = None
        self.last_pick_cycle = None
        self.picks_out = 0
        self.prev_edge = None
        self.prev_req = None
        self.zero_runs = []

    # driving

    def error(self, text):
        if len(self.errors) < 40:
            self.dut._log.error(text)
        self.errors.append(text)

    def drive_idle(self):
        dut = self.dut
        for name in ["item_valid_i", "pk_req_ready_i", "pk_rsp_valid_i", "edge_ready_i",
                     "job_abort_i", "item_kind_i", "item_tag_i", "item_slot_i", "item_node_i",
                     "item_degree_i", "item_graph_degree_i", "item_edge_base_i",
                     "item_seg_edges_i", "item_seg_pos_i", "item_zero_run_i",
                     "item_seg_first_i", "item_seg_last_i", "item_err_i", "rsp_dest_i",
                     "rsp_beat_i", "rsp_data_i", "rsp_err_i"]:
            getattr(dut, name).value = 0
        self.write_ctx()

    def write_ctx(self):
        widths = dict(sampled=1, replace=1, fanout=7, seed=64, col_base=48, weight_base=48, op=3)
        for field, width in widths.items():
            value = sum(v << (width * t) for t, v in enumerate(self.ctx[field]))
            getattr(self.dut, f"ctx_{field}_i").value = value

    def load(self, job):
        t = job.tag
        self.ctx["sampled"][t] = int(job.sampled)
        self.ctx["replace"][t] = int(job.replace)
        self.ctx["fanout"][t] = job.fanout
        self.ctx["seed"][t] = job.seed
        self.ctx["col_base"][t] = job.col_base
        self.ctx["weight_base"][t] = job.weight_base
        self.ctx["op"][t] = job.op
        self.write_ctx()
        job.loaded = self.cycles

    def loadable(self, job):
        for other in self.jobs:
            if other is job:
                break
            if other.tag == job.tag and other.ended is None:
                return False
        if job.after is not None and job.after.ended is None:
            return False
        return True

    def preload(self):
        """Contexts of the first jobs, loaded before the run starts."""
        seen = set()
        for job in self.jobs:
            if job.tag in seen or job.after is not None:
                break
            seen.add(job.tag)
            self.load(job)
            job.loaded = -1

    def drive_item(self):
        dut = self.dut
        if self.item_pending is None and self.items and self.rng.random() < self.item_rate:
            job, item = self.items[0]
            if job.loaded is None and self.loadable(job):
                self.load(job)
            elif job.loaded is not None and job.loaded < self.cycles:
                self.item_pending = self.items.popleft()
        dut.item_valid_i.value = int(self.item_pending is not None)
        if self.item_pending is not None:
            item = self.item_pending[1]
            for field in ["kind", "tag", "slot", "node", "degree", "graph_degree", "edge_base",
                          "seg_edges", "seg_pos", "zero_run", "seg_first", "seg_last", "err"]:
                getattr(dut, f"item_{field}_i").value = item[field]

    def drive_abort(self):
        mask = 0
        for job in self.jobs:
            # a negative time raises the abort as soon as the context is loaded
            start = job.loaded if job.abort_at is not None and job.abort_at < 0 else \
                job.first_item
            if job.abort_at is not None and start is not None and job.ended is None \
                    and self.cycles >= start + max(0, job.abort_at):
                if job.abort_raised is None:
                    job.abort_raised = self.cycles
                mask |= 1 << job.tag
        self.dut.job_abort_i.value = mask

    def drive_memory(self):
        dut = self.dut
        dut.pk_req_ready_i.value = int(self.mem.ready())
        beat = self.mem.pick(self.cycles)
        dut.pk_rsp_valid_i.value = int(beat is not None)
        if beat is not None:
            job, dest, index, data, err = beat
            dut.rsp_dest_i.value = dest
            dut.rsp_beat_i.value = index
            dut.rsp_data_i.value = data
            dut.rsp_err_i.value = int(err)
            if index == 1 and job is not None:
                job.outstanding -= 1
        else:
            dut.rsp_dest_i.value = 0
            dut.rsp_beat_i.value = 0
            dut.rsp_data_i.value = 0
            dut.rsp_err_i.value = 0

    # checking

    def owners(self, addr):
        return [job for job in self.jobs
                if job.loaded is not None and job.ended is None and addr in job.lines]

    def take_request(self, addr, dest):
        now = self.cycles
        if addr % LINE:
            self.error(f"cycle {now}: pick-line read {addr:#x} not on a line boundary")
        if any(entry[2] == dest for entry in self.mem.pending):
            self.error(f"cycle {now}: pick-line read {addr:#x} names dest {dest}, which a read "
                       f"in flight already names")
        owners = self.owners(line_of(addr))
        # a line that two open jobs need cannot be charged to either
        job = owners[0] if len(owners) == 1 else None
        if not owners:
            ended = [j for j in self.jobs if line_of(addr) in j.lines]
            what = f"job {ended[0].uid} whose end has left" if ended else "no job's picks"
            self.error(f"cycle {now}: pick-line read {addr:#x} of a line of {what}")
        elif job is not None:
            job.outstanding += 1
            job.reads += 1
        self.mem.accept(addr, dest, job, now)

    def decode_beat(self):
        dut = self.dut
        lane_bits = read_signal(dut.edge_lane_edge_o)
        index_bits = read_signal(dut.edge_index_o)
        weight_bits = read_signal(dut.edge_weight_o)
        beat = dict(kind=read_signal(dut.edge_kind_o), tag=read_signal(dut.edge_tag_o),
                    slot=read_signal(dut.edge_slot_o), pos=read_signal(dut.edge_pos_o),
                    split=read_signal(dut.edge_split_o), edge_num=read_signal(dut.edge_num_o),
                    count=read_signal(dut.edge_count_o), run=read_signal(dut.edge_run_o),
                    first=read_signal(dut.edge_first_o),
                    last=read_signal(dut.edge_last_o), err=read_signal(dut.edge_err_o))
        if None in beat.values() or None in (lane_bits, index_bits, weight_bits):
            return None
        beat["lane_edge"] = [(lane_bits >> (32 * i)) & MASK32 for i in range(4)]
        beat["index"] = [(index_bits >> (32 * i)) & MASK32 for i in range(4)]
        beat["weight"] = [(weight_bits >> (32 * i)) & MASK32 for i in range(4)]
        return beat

    def check_beat(self, beat):
        now = self.cycles
        if not self.expected:
            self.error(f"cycle {now}: beat {beat} after the last item")
            self.broken = True
            return
        job, item = self.expected[0]
        where = (f"cycle {now}: job {job.uid} tag {job.tag} slot {item['slot']} "
                 f"kind {item['kind']} node {item['node']:#x}")
        if (beat["kind"], beat["tag"], beat["slot"]) != (item["kind"], item["tag"], item["slot"]):
            self.error(f"{where}: beat has kind {beat['kind']} tag {beat['tag']} "
                       f"slot {beat['slot']}")
            self.broken = True
            return
        aborted = job.abort_raised is not None and job.abort_raised <= now
        # a degree-0 run's beat carries the run's length, every other beat 0
        want_run = item["zero_run"] if item["kind"] == ITEM_ZERO else 0
        if beat["run"] != want_run:
            self.error(f"{where}: run {beat['run']}, want {want_run}")
        if item["kind"] == ITEM_ZERO:
            self.zero_runs.append((job.uid, item["node"], beat["run"]))
        if item["kind"] != ITEM_NODE or item["err"] != ERR_NONE:
            if beat["count"] != 0 or not beat["first"] or not beat["last"]:
                self.error(f"{where}: marker beat has count {beat['count']} "
                           f"first {beat['first']} last {beat['last']}")
            if not aborted and beat["err"] != item["err"]:
                self.error(f"{where}: marker err {beat['err']}, item err {item['err']}")
            self.expected.popleft()
            self.delivered = 0
            if item["kind"] == ITEM_JOB_END:
                job.ended = now
                for addr in job.err_lines:
                    self.mem.err_lines.pop(addr, None)
            return
        picks = item["picks"]
        b = item["edge_base"]
        i = self.delivered
        count = beat["count"]
        if count == 0:
            if not aborted:
                self.error(f"{where}: empty beat at pick {i} of {len(picks)} of a job not aborted")
            elif not beat["last"]:
                self.error(f"{where}: marker of an aborted node without last")
            job.markers += 1
            self.expected.popleft()
            self.delivered = 0
            return
        if count > 2 or beat["split"] != count or i + count > len(picks):
            self.error(f"{where}: count {count} split {beat['split']} at pick {i} "
                       f"of {len(picks)}")
            self.broken = True
            return
        if beat["pos"] != i:
            self.error(f"{where}: pos {beat['pos']}, want {i}")
        if beat["first"] != int(i == 0) or beat["last"] != int(i + count == len(picks)):
            self.error(f"{where}: first {beat['first']} last {beat['last']} for picks "
                       f"{i}..{i + count - 1} of {len(picks)}")
        if beat["edge_num"] != (b + picks[i]) & MASK32:
            self.error(f"{where}: edge_num {beat['edge_num']:#x}, want b + p_{i} = "
                       f"{b + picks[i]:#x}")
        for lane in range(count):
            want = (b + picks[i + lane]) & MASK32
            if beat["lane_edge"][lane] != want:
                self.error(f"{where}: lane_edge[{lane}] {beat['lane_edge'][lane]:#x} "
                           f"(position {beat['lane_edge'][lane] - b}), want b + p_{i + lane} = "
                           f"{want:#x} (position {picks[i + lane]})")
            item["observed"].append(beat["lane_edge"][lane] - b)
        fails = [job.pick_fails(b + picks[i + lane]) for lane in range(count)]
        if beat["err"] != ERR_NONE:
            ix, wt = fails[0]
            want = ERR_INDEX_READ if ix else ERR_WEIGHT_READ if wt else ERR_NONE
            if beat["err"] != want:
                self.error(f"{where}: pick {i} (edge {b + picks[i]:#x}) err {beat['err']}, "
                           f"want {want}")
        elif any(fails[0]):
            self.error(f"{where}: pick {i} (edge {b + picks[i]:#x}) uses a failed line "
                       f"{fails[0]} but its beat has no error")
        for lane in range(1, count):
            if any(fails[lane]) and not aborted:
                self.error(f"{where}: pick {i + lane} uses a failed line {fails[lane]} "
                           f"but does not start its own beat")
        if beat["err"] == ERR_NONE and not aborted:
            for lane in range(count):
                e = b + picks[i + lane]
                want_index = word_at(job.col_addr(e), self.epoch)
                want_weight = word_at(job.weight_addr(e), self.epoch) if job.weighted else 0
                if beat["index"][lane] != want_index:
                    region = job.col_base >> REGION_SHIFT
                    seen = word_number(beat["index"][lane], region, self.epoch) - \
                        ((job.col_base >> 2) & MASK32)
                    self.error(f"{where}: pick {i + lane} index {beat['index'][lane]:#x}, want "
                               f"col[{e:#x}] = {want_index:#x} (value is col[{seen & MASK32:#x}]"
                               f" of this epoch)")
                if beat["weight"][lane] != want_weight:
                    self.error(f"{where}: pick {i + lane} weight {beat['weight'][lane]:#x}, "
                               f"want {want_weight:#x}")
        for lane in range(count, 4):
            if beat["index"][lane] or beat["weight"][lane]:
                self.error(f"{where}: idle lane {lane} carries index or weight")
        job.pick_beats += 1
        job.picks_out += count
        job.last_pick_beat = now
        self.picks_out += count
        self.last_pick_cycle = now
        self.delivered += count
        if self.delivered == len(picks):
            self.expected.popleft()
            self.delivered = 0

    def check_job_end_valid(self, beat):
        """A job end is offered only once every line its picks requested has returned."""
        if not self.expected or beat is None or beat["kind"] != ITEM_JOB_END:
            return
        job, item = self.expected[0]
        if item["kind"] != ITEM_JOB_END or job.end_seen is not None:
            return
        job.end_seen = self.cycles
        if job.outstanding:
            self.error(f"cycle {self.cycles}: job {job.uid} end offered with "
                       f"{job.outstanding} pick-line reads outstanding")

    def sample(self):
        dut = self.dut
        now = self.cycles
        if read_signal(dut.ev_other_o) != 0:
            self.error(f"cycle {now}: event outside the sampler's own fields")
        counts = {e: read_signal(getattr(dut, f"ev_{e}_o")) for e in EVENTS}
        if None in counts.values():
            self.error(f"cycle {now}: unknown event count {counts}")
        else:
            for e in EVENTS:
                self.events[e] += counts[e]
            if counts["pick"]:
                self.pick_events.append((now, counts["pick"]))

        item_ready = read_signal(dut.item_ready_o)
        if item_ready is None:
            self.error(f"cycle {now}: item_ready_o unknown")
        if self.item_pending is not None and item_ready:
            job, item = self.item_pending
            if job.first_item is None:
                job.first_item = now
            if self.first_item_cycle is None:
                self.first_item_cycle = now
            self.item_pending = None

        req_valid = read_signal(dut.pk_req_valid_o)
        if req_valid is None:
            self.error(f"cycle {now}: pk_req_valid_o unknown")
        req = None
        if req_valid:
            req = (read_signal(dut.pk_req_addr_o), read_signal(dut.pk_req_dest_o))
        if self.prev_req is not None and req != self.prev_req:
            self.error(f"cycle {now}: pick-line request {self.prev_req} withdrawn or changed "
                       f"before it was taken, now {req}")
        if req is not None and None in req:
            self.error(f"cycle {now}: pick-line request with unknown address or dest")
            req = None
        self.prev_req = None
        if req is not None:
            if int(dut.pk_req_ready_i.value):
                self.take_request(*req)
            else:
                self.prev_req = req

        edge_valid = read_signal(dut.edge_valid_o)
        if edge_valid is None:
            self.error(f"cycle {now}: edge_valid_o unknown")
        beat = self.decode_beat() if edge_valid else None
        if edge_valid and beat is None:
            self.error(f"cycle {now}: edge beat with unknown fields")
        if self.prev_edge is not None and beat != self.prev_edge:
            self.error(f"cycle {now}: edge beat withdrawn or changed before it was taken")
        self.prev_edge = None
        if beat is not None:
            self.check_job_end_valid(beat)
            if int(dut.edge_ready_i.value):
                self.check_beat(beat)
            else:
                self.prev_edge = beat

    async def step(self):
        await RisingEdge(self.dut.clk_i)

    async def run(self, max_cycles, stop_at=None, start_now=False):
        """Run until every item has left and every read returned, or stop_at."""
        dut = self.dut
        first = True
        while True:
            if not (first and start_now):
                await self.step()
            first = False
            self.cycles += 1
            self.drive_abort()
            self.drive_item()
            self.drive_memory()
            if callable(self.edge_ready):
                dut.edge_ready_i.value = int(self.edge_ready(self.cycles))
            else:
                dut.edge_ready_i.value = int(self.rng.random() < self.edge_ready)
            await ReadOnly()
            self.sample()
            if self.broken:
                break
            if stop_at is not None and self.cycles >= stop_at:
                return
            if not self.expected and not self.mem.pending and not self.items:
                break
            if self.cycles >= max_cycles:
                self.error(f"time-out after {self.cycles} cycles: {len(self.expected)} items "
                           f"not delivered, {len(self.mem.pending)} reads outstanding")
                break
        # idle tail: late events, and no read after the last job end
        await self.step()
        dut.item_valid_i.value = 0
        dut.pk_rsp_valid_i.value = 0
        dut.job_abort_i.value = 0
        dut.edge_ready_i.value = 1
        for _ in range(40):
            await ReadOnly()
            self.cycles += 1
            self.sample()
            await self.step()
            dut.pk_req_ready_i.value = 1

    # results

    def check_counters(self, exact=True):
        ev = self.events
        log = self.dut._log
        log.info("events %s, pick-line reads %d (%d answered with an error)", ev,
                 self.mem.reads, self.mem.error_reads)
        if ev["pick_hit"] + ev["pick_miss"] + ev["pick_merge"] != ev["pick_lookup"]:
            self.error(f"hits {ev['pick_hit']} + misses {ev['pick_miss']} + merges "
                       f"{ev['pick_merge']} != lookups {ev['pick_lookup']}")
        if ev["pick_miss"] != self.mem.reads:
            self.error(f"misses {ev['pick_miss']} != pick-line reads {self.mem.reads}")
        if exact:
            picks = sum(j.picks for j in self.jobs)
            replacements = sum(j.replacements for j in self.jobs)
            lookups = sum(j.lookups() for j in self.jobs)
            for name, want in (("pick", picks), ("pick_replace", replacements),
                               ("pick_lookup", lookups)):
                if ev[name] != want:
                    self.error(f"{name} events {ev[name]}, want {want}")

    def rate(self):
        if self.first_item_cycle is None or self.last_pick_cycle is None:
            return 0.0
        return self.picks_out / (self.last_pick_cycle - self.first_item_cycle + 1)

    def finish(self, failed=None):
        """Fail on the errors so far, or with a list given, add them to it and go on."""
        if self.expected:
            self.error(f"{len(self.expected)} items never left the sampler")
        if self.mem.pending:
            self.error(f"{len(self.mem.pending)} pick-line reads never returned")
        if failed is not None:
            failed.extend(self.errors)
            return
        assert not self.errors, f"{len(self.errors)} check(s) failed, first: {self.errors[0]}"


def check_all(failed):
    assert not failed, f"{len(failed)} check(s) failed, first: {failed[0]}"
