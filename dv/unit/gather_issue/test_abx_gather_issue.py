import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
ENT_DATA, ENT_MARKER = 0, 1
LIST_PICKS, LIST_ZERO, LIST_END, LIST_JOB = 0, 1, 2, 3
OP_SUM, OP_SAMPLE = 0, 5
ERR_NONE, ERR_ROWPTR_READ, ERR_INDEX_READ, ERR_INDEX_RANGE, ERR_ABORT = 0, 3, 5, 7, 10
FIELDS = ["kind", "slot", "pos", "byte_lo", "byte_len", "row_off", "weight", "edge_first",
          "edge_last", "slot_last", "edge_num", "err"]


def marker_beat(kind, slot, run=0):
    return dict(kind=kind, slot=slot, pos=0, next_slot=0, next_pos=0, split=0, edge_num=0,
                lane_edge=[0] * 4, count=0, index=[0] * 4, weight=[0] * 4, first=1, last=1,
                err=ERR_NONE, run=run)


class Job:
    """Beats of one job; with join set, a beat may carry the end of one node and
    the start of the next."""

    sampled = False
    sample = False
    node_first = 0

    def __init__(self, rng, tag, aborted=False, bad_rate=0.0, err_rate=0.0, join=0.0,
                 max_degree=13, node_count=None, wide=False):
        self.tag = tag
        self.aborted = aborted
        elem = rng.choice([1, 2, 4])
        length = rng.choice([1, 3, 8, 16, 17, 32, 33, 100, 128, 500, 1024])
        self.row_bytes = elem * length
        self.stride = self.row_bytes + elem * rng.randrange(0, 40)
        self.rows = rng.randrange(1, 5000)
        self.base = 64 * rng.randrange(1 << 20, 1 << 30)
        if wide:
            # strides and indices reach their top bytes, and the table ends below 2**48
            self.stride = elem * rng.randrange(max(length, (1 << 15) // elem), (1 << 16) // elem)
            self.rows = rng.randrange(1 << 31, 1 << 32)
            self.base = 64 * rng.randrange(((1 << 48) - self.rows * self.stride) // 64)
        self.beats = []
        edge = rng.randrange(0, 1 << 20)
        slot = rng.randrange(64)
        # runs of nodes between degree-0 runs, as (slot, degree) lists
        runs = [[]]
        for _ in range(node_count if node_count else rng.randrange(40, 120)):
            if rng.random() < 0.15:
                runs.append(("zero", slot))
                runs.append([])
            else:
                runs[-1].append((slot, rng.randrange(1, max_degree + 1)))
            slot = (slot + 1) % 128
        for run in runs:
            if run and run[0] == "zero":
                self.beats.append(marker_beat(ITEM_ZERO, run[1]))
                continue
            edges = [(s, p, d) for s, d in run for p in range(d)]
            done = 0
            while done < len(edges):
                want = rng.choice([1, 2, 3, 4, 4, 4])
                lanes = [edges[done]]
                while len(lanes) < want and done + len(lanes) < len(edges):
                    nxt = edges[done + len(lanes)]
                    if nxt[0] != lanes[-1][0]:
                        if lanes[-1][0] != lanes[0][0] or rng.random() >= join:
                            break
                    lanes.append(nxt)
                count = len(lanes)
                split = next((i for i in range(count) if lanes[i][0] != lanes[0][0]), count)
                index = []
                for _ in range(count):
                    if rng.random() < bad_rate:
                        index.append(rng.randrange(self.rows, 1 << 32))
                    else:
                        index.append(rng.randrange(self.rows))
                err = ERR_INDEX_READ if rng.random() < err_rate else ERR_NONE
                final = lanes[-1]
                self.beats.append(dict(
                    kind=ITEM_NODE, slot=lanes[0][0], pos=lanes[0][1],
                    next_slot=lanes[split][0] if split < count else 0,
                    next_pos=lanes[split][1] if split < count else 0, split=split,
                    edge_num=edge + done, lane_edge=[0] * 4, count=count,
                    index=index + [0] * (4 - count),
                    weight=[rng.getrandbits(32) for _ in range(count)] + [0] * (4 - count),
                    first=int(lanes[0][1] == 0), last=int(final[1] == final[2] - 1), err=err))
                done += count
            edge += len(edges)
        self.beats.append(marker_beat(ITEM_JOB_END, slot))


class SampledJob:
    """Beats of a sampled job as the sampler forms them: up to two picks of one node per
    beat, never across a node's end, lane l naming edge b + p of its pick. A pick whose
    line failed starts its own beat. With nodes given, each is (slot, base, picks, indices);
    the table is then fixed by rows."""

    sampled = True
    sample = False
    node_first = 0

    def __init__(self, rng, tag, aborted=False, bad_rate=0.0, err_rate=0.0, nodes=None,
                 rows=None, node_count=None, beats=None):
        self.tag = tag
        self.aborted = aborted
        elem = rng.choice([1, 2, 4])
        length = rng.choice([1, 8, 16, 33, 128, 500, 1024])
        self.row_bytes = elem * length
        self.stride = self.row_bytes + elem * rng.randrange(0, 40)
        self.rows = rows if rows is not None else rng.randrange(1, 5000)
        self.base = 64 * rng.randrange(1 << 20, 1 << 30)
        self.beats = []
        slot = rng.randrange(64)
        if nodes is None:
            nodes = []
            base = rng.randrange(0, 1 << 30)
            for _ in range(node_count if node_count else rng.randrange(20, 60)):
                if rng.random() < 0.12:
                    nodes.append((slot, None, None, None))
                else:
                    degree = rng.choice([1, 2, 3, 5, 9, 40, 200, 5000])
                    fanout = rng.choice([1, 2, 3, 10, 25, 64])
                    if rng.random() < 0.5:
                        picks = [rng.randrange(degree) for _ in range(fanout)]
                    else:
                        picks = rng.sample(range(degree), min(degree, fanout))
                    indices = [rng.randrange(self.rows, 1 << 32) if rng.random() < bad_rate
                               else rng.randrange(self.rows) for _ in picks]
                    nodes.append((slot, base, picks, indices))
                    base += degree
                slot = (slot + 1) % 128
        if beats is not None:
            self.beats = list(beats)
            nodes = []
        for node_slot, base, picks, indices in nodes:
            if picks is None:
                self.beats.append(marker_beat(ITEM_ZERO, node_slot))
                continue
            errs = [ERR_INDEX_READ if rng.random() < err_rate else ERR_NONE for _ in picks]
            i = 0
            while i < len(picks):
                count = 1 if i + 1 == len(picks) or errs[i + 1] != ERR_NONE else \
                    rng.choice([1, 2, 2])
                lanes = [base + p for p in picks[i:i + count]]
                self.beats.append(dict(
                    kind=ITEM_NODE, slot=node_slot, pos=i, next_slot=0, next_pos=0,
                    split=count, edge_num=lanes[0], lane_edge=lanes + [0] * (4 - count),
                    count=count, index=indices[i:i + count] + [0] * (4 - count),
                    weight=[rng.getrandbits(32) for _ in range(count)] + [0] * (4 - count),
                    first=int(i == 0), last=int(i + count == len(picks)), err=errs[i]))
                i += count
        self.beats.append(marker_beat(ITEM_JOB_END, slot))


def pick_beat(slot, base, picks, first_pick, count, indices, err=ERR_NONE, last=None):
    """One sampler beat of picks first_pick .. first_pick + count - 1 of a node."""
    lanes = [base + p for p in picks[first_pick:first_pick + count]]
    return dict(kind=ITEM_NODE, slot=slot, pos=first_pick, next_slot=0, next_pos=0, split=count,
                edge_num=lanes[0], lane_edge=lanes + [0] * (4 - count), count=count,
                index=list(indices[first_pick:first_pick + count]) + [0] * (4 - count),
                weight=[0x3F80_0000 + first_pick + i for i in range(count)] + [0] * (4 - count),
                first=int(first_pick == 0),
                last=int(first_pick + count == len(picks)) if last is None else last, err=err)


def empty_beat(slot, base, pos, first, last, err=ERR_NONE):
    """A sampler beat without picks: the rest of a node of an aborted job, or a node whose
    walker error left no picks to form."""
    return dict(kind=ITEM_NODE, slot=slot, pos=pos, next_slot=0, next_pos=0, split=0,
                edge_num=base, lane_edge=[0] * 4, count=0, index=[0] * 4, weight=[0] * 4,
                first=first, last=last, err=err)


class SampleJob(SampledJob):
    """A SAMPLE job: its nodes' picks and its degree-0 runs become list records, and only
    its job end takes a reorder entry. layout holds ("zero", run) and, per node, (base, picks,
    indices) or (base, picks, indices, read_errors) with the positions i whose index line
    failed. Slots are random, because SAMPLE beats carry no meaningful slot."""

    sample = True

    def __init__(self, rng, tag, layout, rows=100, aborted=False, node_first=None, pairs=0.7):
        beats = []
        for entry in layout:
            slot = rng.randrange(128)
            if entry[0] == "zero":
                beats.append(marker_beat(ITEM_ZERO, slot, run=entry[1]))
                continue
            base, picks, indices = entry[:3]
            failed = set(entry[3]) if len(entry) > 3 else set()
            i = 0
            while i < len(picks):
                pair = i + 1 < len(picks) and i + 1 not in failed and rng.random() < pairs
                count = 2 if pair else 1
                beats.append(pick_beat(slot, base, picks, i, count, indices,
                                       err=ERR_INDEX_READ if i in failed else ERR_NONE))
                i += count
        super().__init__(rng, tag, aborted=aborted, rows=rows, beats=beats)
        self.node_first = rng.getrandbits(32) if node_first is None else node_first


def random_layout(rng, nodes, rows, bad_rate=0.0, err_rate=0.0):
    """Nodes of 1 to 64 picks between degree-0 runs of random length."""
    layout = []
    base = rng.randrange(1 << 28)
    for _ in range(nodes):
        if rng.random() < 0.2:
            layout.append(("zero", rng.choice([1, 2, 3, 7, 100, 65_536, rng.getrandbits(20)])))
            continue
        degree = rng.randrange(1, 300)
        fanout = rng.choice([1, 2, 3, 4, 5, 16, 64])
        picks = [rng.randrange(degree) for _ in range(fanout)]
        indices = [rng.randrange(rows, 1 << 32) if rng.random() < bad_rate else
                   rng.randrange(rows) for _ in picks]
        failed = [i for i in range(len(picks)) if rng.random() < err_rate]
        layout.append((base, picks, indices, failed))
        base += degree
    return layout


def expected_list(jobs_in_order):
    """List records in push order. A SAMPLE job's node counter starts at node_first, steps
    by 1 after a node's last beat and by the run after a degree-0 beat. A record's error is
    that of its first failing pick in pick order, the beat's read error on lane 0 before an
    index not below feat_rows; after a failed record the job pushes nothing until its end,
    and an aborted job pushes only its end. Every job end pushes LIST_END for a SAMPLE job
    and LIST_JOB for any other."""
    out = []
    node = None
    failure = None
    for job, beat in jobs_in_order:
        if beat["kind"] == ITEM_JOB_END:
            if job.sample:
                err, err_node, err_edge = failure or (ERR_NONE, 0, 0)
                out.append(dict(kind=LIST_END, tag=job.tag, node=err_node, run=0, pos=0,
                                picks=0, index=[0, 0], last=0, err=err, err_edge=err_edge))
            else:
                out.append(dict(kind=LIST_JOB, tag=job.tag, node=0, run=0, pos=0, picks=0,
                                index=[0, 0], last=0, err=ERR_NONE, err_edge=0))
            node = None
            failure = None
            continue
        if not job.sample:
            continue
        if node is None:
            node = job.node_first
        if job.aborted or failure:
            continue
        if beat["kind"] == ITEM_ZERO:
            out.append(dict(kind=LIST_ZERO, tag=job.tag, node=node, run=beat["run"], pos=0,
                            picks=0, index=[0, 0], last=0, err=ERR_NONE, err_edge=0))
            node = (node + beat["run"]) & 0xFFFFFFFF
            continue
        count = beat["count"]
        err, err_edge = ERR_NONE, 0
        if beat["err"] != ERR_NONE:
            err, err_edge = beat["err"], beat["lane_edge"][0] if count else beat["edge_num"]
        else:
            for i in range(count):
                if beat["index"][i] >= job.rows:
                    err, err_edge = ERR_INDEX_RANGE, beat["lane_edge"][i]
                    break
        out.append(dict(kind=LIST_PICKS, tag=job.tag, node=node, run=0, pos=beat["pos"],
                        picks=count, index=beat["index"][:2], last=beat["last"], err=err,
                        err_edge=err_edge))
        if err != ERR_NONE:
            failure = (err, node, err_edge)
        if beat["last"]:
            node = (node + 1) & 0xFFFFFFFF
    return out


def expected_entries(jobs_in_order):
    """Reorder entries in allocation order, with the line address of data entries.

    Lanes are taken in CSR order: an edge after a failed edge of its own slot
    is dropped, and the first edge of a later slot of the job becomes a marker.
    """
    out = []
    failed = {}
    dropping = False

    def marker(slot, pos, err, edge):
        return dict(kind=ENT_MARKER, slot=slot, pos=pos, byte_lo=0, byte_len=0, row_off=0,
                    weight=0, edge_first=0, edge_last=0, slot_last=1, edge_num=edge, err=err,
                    addr=None)

    for job, beat in jobs_in_order:
        tag = job.tag
        # a SAMPLE job's nodes and runs go to the list alone
        if job.sample and beat["kind"] != ITEM_JOB_END:
            continue
        if beat["kind"] == ITEM_ZERO:
            if job.aborted:
                out.append(marker(beat["slot"], 0, ERR_ABORT, 0))
            elif tag in failed:
                out.append(marker(beat["slot"], 0, *failed[tag]))
            else:
                out.append(marker(beat["slot"], 0, ERR_NONE, 0))
            continue
        if beat["kind"] == ITEM_JOB_END:
            out.append(dict(marker(beat["slot"], 0, beat["err"], 0), end_of=job))
            failed.pop(tag, None)
            continue
        if beat["count"] == 0:
            # a node beat without picks, as the sampler sends the rest of a node after an
            # abort, takes one marker unless an earlier marker already ended the node
            if not dropping:
                slot, pos, edge = beat["slot"], beat["pos"], beat["edge_num"]
                if job.aborted:
                    out.append(marker(slot, pos, ERR_ABORT, edge))
                elif tag in failed:
                    out.append(marker(slot, pos, *failed[tag]))
                elif beat["err"] != ERR_NONE:
                    out.append(marker(slot, pos, beat["err"], edge))
                    failed[tag] = (beat["err"], edge)
                else:
                    out.append(marker(slot, pos, ERR_NONE, 0))
            dropping = not beat["last"]
            continue
        count, split = beat["count"], beat["split"]
        for i in range(count):
            if i < split:
                slot, pos = beat["slot"], beat["pos"] + i
            else:
                slot, pos = beat["next_slot"], beat["next_pos"] + i - split
            ends = (i == split - 1 and split < count) or (i == count - 1 and beat["last"])
            # picks of a sampled job are not consecutive: each lane names its own edge
            edge = beat["lane_edge"][i] if job.sampled else beat["edge_num"] + i
            if dropping:
                dropping = not ends
                continue
            if job.aborted or tag in failed:
                err, err_edge = (ERR_ABORT, edge) if job.aborted else failed[tag]
                out.append(marker(slot, pos, err, err_edge))
                dropping = not ends
                continue
            if i == 0 and beat["err"] != ERR_NONE:
                out.append(marker(slot, pos, beat["err"], edge))
                failed[tag] = (beat["err"], edge)
                dropping = not ends
                continue
            index = beat["index"][i]
            if index >= job.rows:
                out.append(marker(slot, pos, ERR_INDEX_RANGE, edge))
                failed[tag] = (ERR_INDEX_RANGE, edge)
                dropping = not ends
                continue
            row = job.base + index * job.stride
            a0 = row % 64
            lines = (a0 + job.row_bytes + 63) // 64
            for line in range(lines):
                byte_lo = a0 if line == 0 else 0
                row_off = 0 if line == 0 else 64 * line - a0
                out.append(dict(
                    kind=ENT_DATA, slot=slot, pos=pos, byte_lo=byte_lo,
                    byte_len=min(64 - byte_lo, job.row_bytes - row_off), row_off=row_off,
                    weight=beat["weight"][i], edge_first=int(line == 0),
                    edge_last=int(line == lines - 1), slot_last=int(ends and line == lines - 1),
                    edge_num=edge, err=ERR_NONE, addr=(row // 64 + line) * 64))
    return out


def pack(values, width):
    return sum(v << (width * i) for i, v in enumerate(values))


def lane(value, width, i):
    return (value >> (width * i)) & ((1 << width) - 1)


def known_lane(handle, width, i):
    """Lane i of a packed output, read alone: the lanes of an idle port may be unknown."""
    bits = str(handle.value)
    text = bits[len(bits) - width * (i + 1):len(bits) - width * i]
    assert set(text) <= {"0", "1"}, f"{handle._name} lane {i} is not known: {text}"
    return int(text, 2)


EDGE_PINS = ("kind", "tag", "slot", "pos", "next_slot", "next_pos", "split", "num", "count",
             "run", "index", "weight", "first", "last", "err")
SMP_PINS = ("kind", "tag", "slot", "pos", "split", "num", "lane_edge", "count", "run", "index",
            "weight", "first", "last", "err")
LIST_FIELDS = dict(kind=2, tag=2, node=32, run=32, pos=7, picks=2, index=64, last=1, err=8,
                   err_edge=32)


def drive_beat(dut, pending, source="edge"):
    getattr(dut, f"{source}_valid_i").value = int(pending is not None)
    if pending is not None:
        job, beat = pending
        values = dict(kind=beat["kind"], tag=job.tag, slot=beat["slot"], pos=beat["pos"],
                      split=beat["split"], num=beat["edge_num"], count=beat["count"],
                      run=beat.get("run", 0) if source == "smp" else 0,
                      index=pack(beat["index"], 32), weight=pack(beat["weight"], 32),
                      first=beat["first"], last=beat["last"], err=beat["err"])
        if source == "edge":
            values.update(next_slot=beat["next_slot"], next_pos=beat["next_pos"])
        else:
            values["lane_edge"] = pack(beat["lane_edge"], 32)
        for name, value in values.items():
            getattr(dut, f"{source}_{name}_i").value = value


class Source:
    """One beat source: the index streamer (edge) or the sampler (smp). Every job's end
    comes on both; the other beats of a job come on the source that its entry names.

    stall is the chance that a beat waiting at the head is held back for a cycle, and
    end_delay bounds a random wait of a job end once it reaches the head. With together,
    a job end waits for the other source's end of the job, so that both come in one
    cycle."""

    def __init__(self, name, jobs, stall, end_delay, rng, together=False):
        self.name = name
        self.queue = deque()
        for job in jobs:
            mine = job.sampled == (name == "smp")
            for beat in job.beats:
                if mine or beat["kind"] == ITEM_JOB_END:
                    self.queue.append((job, beat))
        self.stall = stall
        self.end_delay = end_delay
        self.rng = rng
        self.pending = None
        self.wait = None
        self.end_cycles = {}
        self.together = together
        self.partner = None

    def choose(self, started):
        if self.pending is not None or not self.queue or id(self.queue[0][0]) not in started:
            return
        if self.together and self.queue[0][1]["kind"] == ITEM_JOB_END:
            job = self.queue[0][0]
            other = self.partner.pending or (self.partner.queue[0] if self.partner.queue else None)
            if other is None or other[0] is not job or other[1]["kind"] != ITEM_JOB_END:
                return
        elif self.end_delay and self.queue[0][1]["kind"] == ITEM_JOB_END:
            if self.wait is None:
                self.wait = self.rng.randrange(self.end_delay)
            if self.wait > 0:
                self.wait -= 1
                return
            self.wait = None
        elif self.stall and self.rng.random() < self.stall:
            return
        self.pending = self.queue.popleft()


def install(dut, contexts):
    """Drive the job context of every tag from the job that holds it."""
    jobs = [contexts.get(t) for t in range(4)]
    dut.feat_base_i.value = pack([j.base if j else 0 for j in jobs], 48)
    dut.feat_stride_i.value = pack([j.stride if j else 0 for j in jobs], 16)
    dut.feat_rows_i.value = pack([j.rows if j else 0 for j in jobs], 32)
    dut.row_bytes_i.value = pack([j.row_bytes if j else 0 for j in jobs], 13)
    dut.job_sampled_i.value = sum(1 << t for t, j in enumerate(jobs) if j and j.sampled)
    dut.job_op_i.value = pack([OP_SAMPLE if j and j.sample else OP_SUM for j in jobs], 3)
    dut.node_first_i.value = pack([j.node_first if j else 0 for j in jobs], 32)
    dut.job_abort_i.value = sum(1 << t for t, j in enumerate(jobs) if j and j.aborted)


async def run(dut, seed, jobs, rob_entries, two_ports=None, toggle_every=0, ready=0.8,
              latency=(5, 200), max_cycles=100_000, clock=True, stop_after=None,
              first_cycle=False, busy_rate=0.0, stall=(0.0, 0.0, 0.0), end_delay=(0, 0),
              together=False, list_ready=1.0, list_stretch=0):
    """Reset, then feed the jobs and check every entry and read against the model.

    Each job's entry goes to the job-source port once no earlier job of its tag is left,
    with its context. With stop_after the run ends after that many cycles with traffic
    still in flight. With first_cycle the first beat and job entry are presented in the
    cycle of the reset release. With busy_rate the cache reports a read presented to each
    port at that rate, and the setting must not change while the giving port has one.
    stall holds back the edge beats, the sampler beats and the job entries at those
    rates, end_delay delays the job ends of the two sources, and together presents them
    in one cycle. list_ready is the rate at which list records are taken; with list_stretch
    the list is instead held off and let go in turns of up to that many cycles each.
    Every list record is checked in order against the model, and with the list always
    ready a job end's record must be out by the time its reorder entry is. Returns the
    number of
    port-1 switches and, per job, the cycles in which its two job ends were taken.
    """
    if two_ports is None:
        two_ports = int(dut.FeatPorts.value) == 2
    rng = random.Random(seed)
    source_rng = random.Random(seed + 7919)
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.edge_valid_i.value = 0
    dut.smp_valid_i.value = 0
    dut.src_valid_i.value = 0
    for name in EDGE_PINS:
        getattr(dut, f"edge_{name}_i").value = 0
    for name in SMP_PINS:
        getattr(dut, f"smp_{name}_i").value = 0
    dut.src_tag_i.value = 0
    dut.src_sampled_i.value = 0
    dut.retired_count_i.value = 0
    dut.req_ready_i.value = 0
    dut.port1_enable_i.value = int(two_ports)
    dut.feat_idle_i.value = 3
    dut.cache_busy_i.value = 0
    dut.list_ready_i.value = 0
    contexts = {}
    install(dut, contexts)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.req_valid_o.value) == 0, "feature read offered in reset"
        assert int(dut.list_valid_o.value) == 0, "list record offered in reset"
        assert int(dut.alloc_valid_o.value) == 0, "reorder entry allocated in reset"
        assert int(dut.port1_active_o.value) == int(two_ports), "port-1 setting not reset"
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    beats = [(job, beat) for job in jobs for beat in job.beats]
    expected = expected_entries(beats)
    want_list = expected_list(beats)
    list_taken = []
    list_open = 1
    list_turn = 0
    ends_seen = 0
    sources = [Source("edge", jobs, stall[0], end_delay[0], source_rng, together),
               Source("smp", jobs, stall[1], end_delay[1], source_rng, together)]
    sources[0].partner, sources[1].partner = sources[1], sources[0]
    allocated = []
    completed = {}
    requested = set()
    outstanding = [dict(), dict()]
    retired = 0
    enable = int(two_ports)
    edges_in = 0
    edge_events = 0
    switches = 0
    active = int(two_ports)
    busy = 0
    want_edges = sum(b["count"] for job in jobs for b in job.beats if b["kind"] == ITEM_NODE)
    started = set()
    finished = set()
    next_job = 0
    src_pending = None

    def offer_source():
        nonlocal next_job, src_pending
        if src_pending is None and next_job < len(jobs):
            job = jobs[next_job]
            earlier = [j for j in jobs[:next_job] if j.tag == job.tag]
            if all(id(j) in finished for j in earlier):
                if not (stall[2] and source_rng.random() < stall[2]):
                    src_pending = job
                    next_job += 1
                    contexts[job.tag] = job
                    install(dut, contexts)
        dut.src_valid_i.value = int(src_pending is not None)
        if src_pending is not None:
            dut.src_tag_i.value = src_pending.tag
            dut.src_sampled_i.value = int(src_pending.sampled)

    def take(cycle):
        nonlocal src_pending, edges_in
        if src_pending is not None and int(dut.src_ready_o.value):
            started.add(id(src_pending))
            src_pending = None
        for source in sources:
            if source.pending is not None and int(getattr(dut, f"{source.name}_ready_o").value):
                job, beat = source.pending
                if beat["kind"] == ITEM_NODE:
                    edges_in += beat["count"]
                if beat["kind"] == ITEM_JOB_END:
                    source.end_cycles[id(job)] = cycle
                source.pending = None

    if first_cycle:
        offer_source()
        started.add(id(jobs[0]))
        for source in sources:
            source.choose(started)
        started.discard(id(jobs[0]))
        drive_beat(dut, sources[0].pending, "edge")
        drive_beat(dut, sources[1].pending, "smp")
        await ReadOnly()
        assert int(dut.src_ready_o.value), "first job entry after reset refused"
        assert sources[0].pending is not None and int(dut.edge_ready_o.value), (
            "first beat after reset refused")
        take(-1)
    for cycle in range(max_cycles):
        await RisingEdge(dut.clk_i)
        if cycle == stop_after:
            assert any(outstanding) or len(allocated) < len(expected), "traffic had drained"
            dut._log.info("stopped after %d cycles with %d of %d entries allocated", cycle,
                          len(allocated), len(expected))
            return 0, {}
        # returns complete their entries
        for p in range(2):
            for entry, due in list(outstanding[p].items()):
                if due <= cycle:
                    del outstanding[p][entry]
                    completed[entry] = True
        dut.feat_idle_i.value = int(not outstanding[0]) | (int(not outstanding[1]) << 1)
        # retire in order, up to eight a cycle
        count = 0
        while count < 8 and retired < len(allocated) and completed.get(retired, False):
            retired += 1
            count += 1
        dut.retired_count_i.value = count
        # the drain flag follows the port-1 request one cycle late
        enable_taken = enable
        if toggle_every and cycle % toggle_every == toggle_every - 1:
            enable ^= 1
            dut.port1_enable_i.value = enable
        offer_source()
        for source in sources:
            source.choose(started)
            drive_beat(dut, source.pending, source.name)
        dut.req_ready_i.value = int(rng.random() < ready) | (int(rng.random() < ready) << 1)
        busy_before = busy
        busy = int(rng.random() < busy_rate) | (int(rng.random() < busy_rate) << 1)
        dut.cache_busy_i.value = busy
        if list_stretch:
            if list_turn == 0:
                list_open ^= 1
                list_turn = rng.randrange(1, list_stretch + 1)
            list_turn -= 1
        else:
            list_open = int(rng.random() < list_ready)
        dut.list_ready_i.value = list_open

        await ReadOnly()
        take(cycle)
        if int(dut.list_valid_o.value) and list_open:
            got = {f: int(getattr(dut, f"list_{f}_o").value) for f in LIST_FIELDS}
            got["index"] = [lane(got["index"], 32, i) for i in range(2)]
            number = len(list_taken)
            assert number < len(want_list), f"cycle {cycle}: list record {number} {got} " \
                f"beyond the model"
            assert got == want_list[number], (
                f"cycle {cycle}: list record {number}: got {got} want {want_list[number]}")
            list_taken.append(got)
        if int(dut.port1_active_o.value) != active:
            assert not busy_before >> active & 1, (
                f"cycle {cycle}: switched with a cache read presented")
            active ^= 1
            switches += 1
            assert two_ports, "port 1 became active in a one-port build"
        edge_events += int(dut.edges_o.value)
        assert int(dut.port1_drain_o.value) == int(bool(two_ports) and enable_taken != active), (
            f"cycle {cycle}: drain flag")
        valid = int(dut.alloc_valid_o.value)
        values = {f: int(getattr(dut, f"alloc_{f}_o").value) for f in FIELDS}
        widths = {"kind": 2, "slot": 7, "pos": 32, "byte_lo": 6, "byte_len": 7, "row_off": 13,
                  "weight": 32, "edge_first": 1, "edge_last": 1, "slot_last": 1,
                  "edge_num": 32, "err": 8}
        seen_gap = False
        for j in range(4):
            if not valid >> j & 1:
                seen_gap = True
                continue
            assert not seen_gap, f"cycle {cycle}: allocation lanes not from 0 upward"
            got = {f: lane(values[f], widths[f], j) for f in FIELDS}
            number = len(allocated)
            assert number < len(expected), f"cycle {cycle}: entry {number} beyond the model"
            want = expected[number]
            for f in FIELDS:
                assert got[f] == want[f], (
                    f"entry {number} field {f}: got {got[f]} want {want[f]} ({want})")
            allocated.append(want)
            if want["kind"] == ENT_MARKER:
                completed[number] = True
            if "end_of" in want:
                finished.add(id(want["end_of"]))
                ends_seen += 1
                if list_ready == 1.0 and not list_stretch:
                    ends_out = sum(r["kind"] in (LIST_END, LIST_JOB) for r in list_taken)
                    assert ends_out >= ends_seen, (
                        f"cycle {cycle}: job end entry {number} allocated before its list "
                        f"record left")
            assert number - retired < rob_entries, f"entry {number} past the free space"
        for p in range(2):
            if int(dut.req_valid_o.value) >> p & 1 and int(dut.req_ready_i.value) >> p & 1:
                addr = known_lane(dut.req_addr_o, 48, p)
                dest = known_lane(dut.req_dest_o, 11, p)
                assert dest < rob_entries, f"dest {dest} outside the reorder buffer"
                # requests may lead the allocation output by a cycle
                number = next(n for n in range(retired, len(expected))
                              if n % rob_entries == dest and n not in requested
                              and expected[n]["kind"] == ENT_DATA)
                assert expected[number]["addr"] == addr, (
                    f"entry {number}: address {addr:#x} want {expected[number]['addr']:#x}")
                assert p == 0 or dest % 2 == 1, f"even entry {dest} on port 1"
                assert p == 0 or active, "port 1 used while inactive"
                assert two_ports or p == 0, "port 1 used in a one-port build"
                if dest % 2 == 1:
                    other = outstanding[1 - p]
                    assert not any(e % 2 == 1 for e in other), (
                        f"odd entry {dest} on port {p} while port {1 - p} holds odd entries")
                requested.add(number)
                outstanding[p][number] = cycle + rng.randrange(*latency)
        if not any(s.queue or s.pending for s in sources) and retired == len(expected) and \
                len(allocated) == len(expected) and len(list_taken) == len(want_list):
            break
    assert len(allocated) == len(expected), f"allocated {len(allocated)} of {len(expected)}"
    assert len(list_taken) == len(want_list), (
        f"{len(list_taken)} of {len(want_list)} list records taken")
    assert next_job == len(jobs) and src_pending is None, "job entries left over"
    want_requests = {n for n, e in enumerate(expected) if e["kind"] == ENT_DATA}
    assert requested == want_requests, "data entries not requested exactly once"
    assert edges_in == want_edges
    assert edge_events == want_edges, f"edge events {edge_events}, want {want_edges}"
    dut._log.info("%d entries, %d reads, %d cycles, %d port-1 switches", len(allocated),
                  len(requested), cycle, switches)
    ends = {id(job): (sources[0].end_cycles.get(id(job)), sources[1].end_cycles.get(id(job)))
            for job in jobs}
    return switches, ends


@cocotb.test()
async def rows_and_markers(dut):
    """Rows of every alignment and length, degree-0 runs, job ends."""
    rng = random.Random(21)
    jobs = [Job(rng, t) for t in range(3)]
    await run(dut, 21, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def range_errors_and_abort(dut):
    """Out-of-range indices and read errors fail the job; an aborted job is all markers."""
    rng = random.Random(22)
    jobs = [Job(rng, 0, bad_rate=0.02), Job(rng, 1, err_rate=0.05), Job(rng, 2, bad_rate=0.01),
            Job(rng, 3, aborted=True)]
    await run(dut, 22, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def wide_row_addresses(dut):
    """Indices, strides and bases over their whole widths, so that every partial
    product of the address and every carry into its upper half is exercised."""
    rng = random.Random(31)
    jobs = [Job(rng, t, wide=True, bad_rate=0.01) for t in range(4)]
    await run(dut, 31, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def joined_beats(dut):
    """Beats that end one node and start the next, with short rows and short nodes."""
    rng = random.Random(26)
    jobs = [Job(rng, t, join=0.8, max_degree=6) for t in range(4)]
    await run(dut, 26, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def joined_beats_errors(dut):
    """A failure in the first slot of a joined beat turns the second slot into a marker."""
    rng = random.Random(27)
    jobs = [Job(rng, 0, bad_rate=0.04, join=0.8, max_degree=5),
            Job(rng, 1, err_rate=0.08, join=0.8, max_degree=5),
            Job(rng, 2, bad_rate=0.02, err_rate=0.03, join=0.8, max_degree=5),
            Job(rng, 3, aborted=True, join=0.8, max_degree=5)]
    await run(dut, 27, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def port_one_toggle(dut):
    """Port 1 enable toggled during traffic: one port per odd entry at any time."""
    rng = random.Random(23)
    jobs = [Job(rng, t) for t in range(3)]
    switches, _ = await run(dut, 23, jobs, int(dut.RobEntries.value), toggle_every=300)
    assert switches >= 4, f"only {switches} port-1 switches took effect"


@cocotb.test()
async def port_one_toggle_cache_busy(dut):
    """Port 1 enable toggled while cache reads are presented now and then."""
    rng = random.Random(26)
    jobs = [Job(rng, t) for t in range(3)]
    switches, _ = await run(dut, 26, jobs, int(dut.RobEntries.value), toggle_every=300,
                         busy_rate=0.6)
    assert switches >= 4 or int(dut.FeatPorts.value) == 1, (
        f"only {switches} port-1 switches took effect")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads and entries in flight, then a fresh run from the first cycle after it."""
    rng = random.Random(24)
    rob = int(dut.RobEntries.value)
    first = [Job(rng, t) for t in range(2)]
    await run(dut, 24, first, rob, latency=(100, 300), stop_after=120)
    second = [Job(rng, t) for t in range(3)]
    await run(dut, 25, second, rob, clock=False, first_cycle=True)


def mixed_jobs(rng, kinds, **options):
    """Jobs in the order of kinds ("s" sampled, "u" unsampled), tags in turn."""
    return [SampledJob(rng, n % 4, **options) if kind == "s" else Job(rng, n % 4, **options)
            for n, kind in enumerate(kinds)]


@cocotb.test()
async def sampled_and_unsampled_interleaved(dut):
    """Sampled and unsampled jobs in turn, tags reused, both sources and the job entries
    stalled at random."""
    rng = random.Random(31)
    jobs = mixed_jobs(rng, "susuussus", node_count=25)
    await run(dut, 31, jobs, int(dut.RobEntries.value), stall=(0.3, 0.3, 0.2),
              end_delay=(5, 5))


@cocotb.test()
async def sources_in_any_order(dut):
    """Heavy random stalls on both beat sources, with range and read errors and an abort."""
    rng = random.Random(32)
    jobs = [SampledJob(rng, 0, bad_rate=0.01, node_count=30), Job(rng, 1, node_count=30),
            SampledJob(rng, 2, err_rate=0.02, node_count=30),
            SampledJob(rng, 3, aborted=True, node_count=10), Job(rng, 0, bad_rate=0.01),
            SampledJob(rng, 1, node_count=30), Job(rng, 2, err_rate=0.03, node_count=20),
            SampledJob(rng, 3, bad_rate=0.02, err_rate=0.02, node_count=30)]
    await run(dut, 32, jobs, int(dut.RobEntries.value), stall=(0.6, 0.6, 0.5),
              end_delay=(3, 3))


@cocotb.test()
async def job_ends_apart(dut):
    """Short jobs whose two job ends arrive many cycles apart, in either order."""
    rng = random.Random(33)
    jobs = mixed_jobs(rng, "sususssuuusssu" * 2, node_count=3)
    _, ends = await run(dut, 33, jobs, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.0),
                        end_delay=(60, 40))
    orders = set()
    for job in jobs:
        edge_cycle, smp_cycle = ends[id(job)]
        assert edge_cycle is not None and smp_cycle is not None
        if edge_cycle != smp_cycle:
            orders.add((job.sampled, edge_cycle < smp_cycle))
    assert orders == {(False, False), (False, True), (True, False), (True, True)}, (
        f"job-end orders seen (sampled, edge first): {sorted(orders)}")


@cocotb.test()
async def sampled_jobs_in_a_row(dut):
    """Seven sampled jobs back to back, then unsampled jobs, all completing in order."""
    rng = random.Random(34)
    jobs = mixed_jobs(rng, "sssssssuuu", node_count=12)
    _, ends = await run(dut, 34, jobs, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.1),
                        end_delay=(4, 4))
    assert all(None not in ends[id(job)] for job in jobs)


@cocotb.test()
async def lane_edges_in_rob_meta(dut):
    """Each lane of a sampled beat names its own edge: the entries carry b + p of their pick,
    repeats of a pick with replacement included."""
    rng = random.Random(35)
    first = (10, 1000, [7, 3, 3, 0, 5], [11, 12, 13, 14, 15])
    second = (11, 50_000, [63, 1], [21, 22])
    beats = []
    for slot, base, picks, indices in (first, second):
        beats += [pick_beat(slot, base, picks, i, min(2, len(picks) - i), indices)
                  for i in range(0, len(picks), 2)]
    job = SampledJob(rng, 1, rows=100, beats=beats)
    after = Job(rng, 2, node_count=10)
    want = [1007, 1003, 1003, 1000, 1005, 50_063, 50_001]
    # the model's first line of every edge, against the positions given above
    model = [e["edge_num"] for e in expected_entries([(job, b) for b in job.beats])
             if e["kind"] == ENT_DATA and e["edge_first"]]
    assert model == want, model
    await run(dut, 35, [job, after], int(dut.RobEntries.value), stall=(0.3, 0.3, 0.0))


@cocotb.test()
async def sampled_range_error_names_lane_edge(dut):
    """An out-of-range index on the second lane of a sampled beat names that lane's edge,
    and of two failing picks the first in pick order is named, not the lowest edge."""
    rng = random.Random(36)
    rows = 100
    # picks 57, 12, 30 of node base 3000: 12 is out of range, on lane 1 of the first beat
    second_lane = SampledJob(rng, 0, rows=rows, beats=[
        pick_beat(4, 3000, [57, 12, 30], 0, 2, [5, 100 + 7, 9]),
        pick_beat(4, 3000, [57, 12, 30], 2, 1, [5, 100 + 7, 9]),
        pick_beat(5, 3100, [1, 2], 0, 2, [1, 2])])
    # picks 57 then 12 both out of range: edge 4057 is named
    both = SampledJob(rng, 1, rows=rows, beats=[
        pick_beat(6, 4000, [57, 12], 0, 2, [rows, rows + 1]),
        pick_beat(7, 4100, [3], 0, 1, [3])])
    # a read error on a pick's line starts its beat: lane 0 is named with ERR_INDEX_READ
    read = SampledJob(rng, 2, rows=rows, beats=[
        pick_beat(8, 5000, [40, 9, 2], 0, 1, [1, 2, rows + 5]),
        pick_beat(8, 5000, [40, 9, 2], 1, 2, [1, 2, rows + 5], err=ERR_INDEX_READ)])
    after = Job(rng, 3, node_count=10)
    jobs = [second_lane, both, read, after]
    named = {}
    for job in jobs[:3]:
        entries = expected_entries([(job, b) for b in job.beats])
        named[job.tag] = next((e["err"], e["edge_num"]) for e in entries
                              if e["err"] != ERR_NONE)
    assert named == {0: (ERR_INDEX_RANGE, 3012), 1: (ERR_INDEX_RANGE, 4057),
                     2: (ERR_INDEX_READ, 5009)}, named
    await run(dut, 36, jobs, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.0),
              end_delay=(3, 3))


@cocotb.test()
async def job_ends_together(dut):
    """Both job ends of every job arrive in one cycle, for sampled and unsampled jobs."""
    rng = random.Random(37)
    jobs = mixed_jobs(rng, "ssuusus", node_count=6)
    _, ends = await run(dut, 37, jobs, int(dut.RobEntries.value), stall=(0.3, 0.3, 0.0),
                        together=True)
    for job in jobs:
        edge_cycle, smp_cycle = ends[id(job)]
        assert edge_cycle is not None and edge_cycle == smp_cycle, (job.tag, ends[id(job)])


@cocotb.test()
async def sampled_abort_empty_beats(dut):
    """After an abort the sampler sends the rest of each node as a beat without picks. Every
    node of the aborted job still ends its slot with exactly one marker, whether its picks
    were formed before the abort or not, and the jobs after it are untouched."""
    rng = random.Random(38)
    picks = [7, 3, 3, 0, 5]
    aborted = SampledJob(rng, 0, aborted=True, rows=100, beats=[
        # picks formed before the abort, the rest of the node after it
        pick_beat(20, 1000, picks, 0, 2, [11, 12, 13, 14, 15]),
        empty_beat(20, 1000, 2, first=0, last=1),
        # nodes reached after the abort
        empty_beat(21, 2000, 0, first=1, last=1),
        marker_beat(ITEM_ZERO, 22),
        empty_beat(23, 3000, 0, first=1, last=1),
        empty_beat(24, 4000, 0, first=1, last=1)])
    aborted.beats[-1]["slot"] = 25
    # a node that carries a walker error and no picks fails the job at lane 0
    walker_error = SampledJob(rng, 1, rows=100, beats=[
        pick_beat(30, 500, [4, 1], 0, 2, [1, 2]),
        empty_beat(31, 600, 0, first=1, last=1, err=ERR_ROWPTR_READ),
        pick_beat(32, 700, [2], 0, 1, [3])])
    walker_error.beats[-1]["slot"] = 33
    after = [walker_error, Job(rng, 2, node_count=12),
             SampledJob(rng, 3, aborted=True, node_count=6), SampledJob(rng, 1, node_count=12)]
    markers = [(e["slot"], e["err"]) for e in expected_entries([(aborted, b)
                                                                for b in aborted.beats])]
    assert markers == [(20, ERR_ABORT), (21, ERR_ABORT), (22, ERR_ABORT), (23, ERR_ABORT),
                       (24, ERR_ABORT), (25, ERR_NONE)], markers
    failing = [(e["slot"], e["err"], e["edge_num"]) for e in expected_entries(
        [(walker_error, b) for b in walker_error.beats]) if e["kind"] == ENT_MARKER]
    assert failing == [(31, ERR_ROWPTR_READ, 600), (32, ERR_ROWPTR_READ, 600),
                       (33, ERR_NONE, 0)], failing
    await run(dut, 38, [aborted] + after, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.0),
              end_delay=(3, 3))


def list_summary(records, kinds=(LIST_PICKS, LIST_ZERO, LIST_END)):
    """Per record: kind, node, run, picks and the failure, for the hand-written checks."""
    return [(r["kind"], r["node"], r["run"], r["picks"], r["last"], r["err"], r["err_edge"])
            for r in records if r["kind"] in kinds]


def records_of(job):
    return expected_list([(job, b) for b in job.beats])


@cocotb.test()
async def sample_job_nodes_and_runs(dut):
    """A SAMPLE job with nodes of 1, 2 and 3 picks and degree-0 runs at its start, middle and
    end: one record per beat, nodes numbered from node_first, and no reorder entry but the
    job end's."""
    rng = random.Random(41)
    layout = [("zero", 3), (2000, [4], [7]), (2100, [9, 1], [8, 9]), ("zero", 1),
              (2200, [5, 0, 2], [10, 11, 12]), ("zero", 5)]
    job = SampleJob(rng, 1, layout, node_first=1000, pairs=1.0)
    assert list_summary(records_of(job)) == [
        (LIST_ZERO, 1000, 3, 0, 0, ERR_NONE, 0),
        (LIST_PICKS, 1003, 0, 1, 1, ERR_NONE, 0),
        (LIST_PICKS, 1004, 0, 2, 1, ERR_NONE, 0),
        (LIST_ZERO, 1005, 1, 0, 0, ERR_NONE, 0),
        (LIST_PICKS, 1006, 0, 2, 0, ERR_NONE, 0),
        (LIST_PICKS, 1006, 0, 1, 1, ERR_NONE, 0),
        (LIST_ZERO, 1007, 5, 0, 0, ERR_NONE, 0),
        (LIST_END, 0, 0, 0, 0, ERR_NONE, 0)]
    assert [(r["pos"], r["index"]) for r in records_of(job) if r["kind"] == LIST_PICKS] == [
        (0, [7, 0]), (0, [8, 9]), (0, [10, 11]), (2, [12, 0])]
    # the same layout split one pick per beat, and a node counter that wraps
    single = SampleJob(rng, 2, layout, node_first=0xFFFF_FFFE, pairs=0.0)
    assert [r["node"] for r in records_of(single)] == [
        0xFFFF_FFFE, 1, 2, 2, 3, 4, 4, 4, 5, 0]
    jobs = [Job(rng, 0, node_count=20), job, single, Job(rng, 3, node_count=20)]
    await run(dut, 41, jobs, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.0))


@cocotb.test()
async def sample_job_range_error(dut):
    """An index not below feat_rows on the second pick of a node fails its record with that
    pick's edge; later records of the job are dropped and the job end carries the error."""
    rng = random.Random(42)
    rows = 100
    layout = [(3000, [4, 8], [1, 2]), ("zero", 2), (3100, [57, 12, 30], [5, rows + 7, 9]),
              (3200, [1], [3]), ("zero", 4)]
    job = SampleJob(rng, 0, layout, rows=rows, node_first=500, pairs=1.0)
    assert list_summary(records_of(job)) == [
        (LIST_PICKS, 500, 0, 2, 1, ERR_NONE, 0),
        (LIST_ZERO, 501, 2, 0, 0, ERR_NONE, 0),
        (LIST_PICKS, 503, 0, 2, 0, ERR_INDEX_RANGE, 3112),
        (LIST_END, 503, 0, 0, 0, ERR_INDEX_RANGE, 3112)]
    # the failing pick leads its beat when it cannot pair
    alone = SampleJob(rng, 1, layout, rows=rows, node_first=500, pairs=0.0)
    assert list_summary(records_of(alone))[-2:] == [
        (LIST_PICKS, 503, 0, 1, 0, ERR_INDEX_RANGE, 3112),
        (LIST_END, 503, 0, 0, 0, ERR_INDEX_RANGE, 3112)]
    # of two failing picks the first in pick order is named
    both = SampleJob(rng, 2, [(4000, [57, 12], [rows, rows + 1]), (4100, [3], [3])], rows=rows,
                     node_first=7, pairs=1.0)
    assert list_summary(records_of(both)) == [
        (LIST_PICKS, 7, 0, 2, 1, ERR_INDEX_RANGE, 4057),
        (LIST_END, 7, 0, 0, 0, ERR_INDEX_RANGE, 4057)]
    jobs = [job, Job(rng, 3, node_count=10), alone, both, SampleJob(rng, 0, layout, rows=1000)]
    await run(dut, 42, jobs, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.0), end_delay=(3, 3))


@cocotb.test()
async def sample_job_read_error(dut):
    """A read error on a beat fails its record with ERR_INDEX_READ on the beat's first pick,
    ahead of an index out of range later in the same beat."""
    rng = random.Random(43)
    rows = 100
    layout = [(5000, [40, 9, 2], [1, 2, rows + 5], [1]), ("zero", 9), (5100, [0], [0])]
    job = SampleJob(rng, 2, layout, rows=rows, node_first=60, pairs=1.0)
    assert list_summary(records_of(job)) == [
        (LIST_PICKS, 60, 0, 1, 0, ERR_NONE, 0),
        (LIST_PICKS, 60, 0, 2, 1, ERR_INDEX_READ, 5009),
        (LIST_END, 60, 0, 0, 0, ERR_INDEX_READ, 5009)]
    # a read error on the first pick of a node whose index is also out of range
    first = SampleJob(rng, 3, [(6000, [3, 1], [rows, 1], [0])], rows=rows, node_first=9,
                      pairs=1.0)
    assert list_summary(records_of(first)) == [
        (LIST_PICKS, 9, 0, 2, 1, ERR_INDEX_READ, 6003),
        (LIST_END, 9, 0, 0, 0, ERR_INDEX_READ, 6003)]
    jobs = [Job(rng, 0, node_count=10), job, first, Job(rng, 1, err_rate=0.05)]
    await run(dut, 43, jobs, int(dut.RobEntries.value), stall=(0.2, 0.2, 0.0))


@cocotb.test()
async def sample_job_aborted(dut):
    """An aborted SAMPLE job pushes its end record alone, and the jobs around it are
    untouched."""
    rng = random.Random(44)
    layout = random_layout(rng, 30, 1000)
    aborted = SampleJob(rng, 1, layout, rows=1000, aborted=True)
    assert list_summary(records_of(aborted)) == [(LIST_END, 0, 0, 0, 0, ERR_NONE, 0)]
    jobs = [SampleJob(rng, 0, random_layout(rng, 20, 1000), rows=1000), aborted,
            Job(rng, 2, node_count=20), SampledJob(rng, 3, node_count=10),
            SampleJob(rng, 0, random_layout(rng, 20, 1000), rows=1000)]
    await run(dut, 44, jobs, int(dut.RobEntries.value), stall=(0.3, 0.3, 0.1), end_delay=(4, 4))


def mixed_with_sample(rng, kinds, rows=1000, **errors):
    """Jobs in the order of kinds ("S" SAMPLE, "s" sampled, "u" unsampled), tags in turn."""
    jobs = []
    for n, kind in enumerate(kinds):
        if kind == "S":
            jobs.append(SampleJob(rng, n % 4, random_layout(rng, rng.randrange(1, 40), rows,
                                                            **errors), rows=rows))
        elif kind == "s":
            jobs.append(SampledJob(rng, n % 4, node_count=15))
        else:
            jobs.append(Job(rng, n % 4, node_count=15))
    return jobs


@cocotb.test()
async def sample_jobs_between_aggregation(dut):
    """SAMPLE jobs between sampled and unsampled aggregation jobs, with failures now and then:
    every job end pushes its record in job order, LIST_JOB for the aggregation jobs."""
    rng = random.Random(45)
    jobs = mixed_with_sample(rng, "uSsSuSSsuSuusSS", bad_rate=0.01, err_rate=0.01)
    kinds = [r["kind"] for r in expected_list([(j, b) for j in jobs for b in j.beats])
             if r["kind"] in (LIST_END, LIST_JOB)]
    assert kinds == [LIST_END if j.sample else LIST_JOB for j in jobs], kinds
    _, ends = await run(dut, 45, jobs, int(dut.RobEntries.value), stall=(0.3, 0.3, 0.2),
                        end_delay=(6, 6))
    assert all(None not in ends[id(job)] for job in jobs)


@cocotb.test()
async def list_backpressure(dut):
    """The list held off for stretches and taken at random: no record is lost or reordered,
    and the aggregation jobs around the SAMPLE jobs still complete."""
    rng = random.Random(46)
    jobs = mixed_with_sample(rng, "SSuSsSS", bad_rate=0.005)
    await run(dut, 46, jobs, int(dut.RobEntries.value), list_stretch=60)
    await RisingEdge(dut.clk_i)
    jobs = mixed_with_sample(rng, "SuSSsuS")
    await run(dut, 47, jobs, int(dut.RobEntries.value), clock=False, list_ready=0.3,
              stall=(0.1, 0.1, 0.0))
