import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from stream_model import (ERR_INDEX_READ, ERR_NONE, ERR_WEIGHT_READ, ITEM_JOB_END, ITEM_NODE,
                          LINE, Job, build_items, expected_beats, expected_edges, line_data,
                          make_jobs)

EVENTS = ["n", "p", "a", "alpha", "b", "beta", "d", "delta", "md", "mf", "mp", "m"]
BUFFER_LINES = 64


class Memory:
    """Descriptor-port model: one request a cycle shared by both streams, two beats a line."""

    def __init__(self, rng, latency, jitter, interleave, err_lines):
        self.rng = rng
        self.latency = latency
        self.jitter = jitter
        self.interleave = interleave
        self.err_lines = err_lines
        self.pending = []
        self.requests = {"ix": [], "wt": []}

    def accept(self, stream, addr, dest, now):
        due = now + self.latency + (self.rng.randrange(self.jitter + 1) if self.jitter else 0)
        self.pending.append([due, stream, addr, dest, 0])
        self.requests[stream].append(addr)

    def pick(self, now):
        ready = [p for p in self.pending if p[0] <= now]
        if not ready:
            return None
        if self.interleave:
            entry = self.rng.choice(ready)
        else:
            entry = min(ready, key=lambda p: p[0])
        due, stream, addr, dest, beat = entry
        words = line_data(addr)[8 * beat:8 * beat + 8]
        data = sum(w << (32 * k) for k, w in enumerate(words))
        err = addr in self.err_lines[stream]
        if beat == 1:
            self.pending.remove(entry)
        else:
            entry[4] = 1
        return stream, dest, beat, data, err


class Bench:
    def __init__(self, dut, jobs, rng, latency=150, jitter=0, interleave=False, edge_ready=1.0,
                 item_rate=1.0, port_ready=1.0, err_lines=None, abort=None, early_items=False,
                 open_rate=1.0, early_ends=False, early_gaps=(200,)):
        self.dut = dut
        self.jobs = jobs
        self.rng = rng
        self.err_lines = err_lines or {"ix": set(), "wt": set()}
        self.mem = Memory(rng, latency, jitter, interleave, self.err_lines)
        self.edge_ready = edge_ready
        self.item_rate = item_rate
        self.port_ready = port_ready
        self.abort = abort or {}
        self.early_items = early_items
        self.open_rate = open_rate
        self.early_ends = early_ends
        self.early_gaps = early_gaps
        self.early_taken = 0
        self.early_ends_taken = 0
        self.early_ends_full = 0
        self.trace = None
        self.events = {e: 0 for e in EVENTS}
        self.stall = 0
        self.starved = 0
        self.starved_before = False
        self.cycles = 0
        self.first_item_cycle = None
        self.last_edge_cycle = None
        self.job_end_cycles = []
        self.so_next = 0
        self.so_done = 0
        self.items = deque()
        self.expected = deque()
        self.current = None
        self.delivered = 0
        self.edges = 0
        self.beats = 0
        self.jobs_done = 0
        self.aborted_tags = set()
        self.aborted_jobs = set()
        self.open_jobs = []
        for index, job in enumerate(jobs):
            for item, edges in expected_edges(job):
                self.expected.append((index, item, edges))

    def drive_idle(self):
        dut = self.dut
        for name in ["so_valid_i", "item_valid_i", "ix_req_ready_i", "wt_req_ready_i",
                     "ix_rsp_valid_i", "wt_rsp_valid_i", "edge_ready_i", "job_abort_i"]:
            getattr(dut, name).value = 0
        for name in ["col_base_i", "weight_base_i", "weighted_i", "so_tag_i", "so_edge_first_i",
                     "so_edge_end_i", "item_kind_i", "item_tag_i", "item_slot_i",
                     "item_edge_base_i", "item_seg_edges_i", "item_seg_pos_i", "item_err_i",
                     "rsp_dest_i", "rsp_beat_i", "rsp_data_i", "rsp_err_i"]:
            getattr(dut, name).value = 0
        self.col_base = [0] * 4
        self.weight_base = [0] * 4
        self.weighted = [0] * 4

    def set_context(self, job):
        self.col_base[job.tag] = job.col_base
        self.weight_base[job.tag] = job.weight_base
        self.weighted[job.tag] = int(job.weighted)
        self.dut.col_base_i.value = sum(v << (48 * i) for i, v in enumerate(self.col_base))
        self.dut.weight_base_i.value = sum(v << (48 * i) for i, v in enumerate(self.weight_base))
        self.dut.weighted_i.value = sum(v << i for i, v in enumerate(self.weighted))

    def check_request(self, stream, addr, dest):
        assert addr % LINE == 0, f"{stream} request {addr:#x} not line aligned"
        assert dest < BUFFER_LINES, f"{stream} request dest {dest} outside the buffer"
        for index in self.open_jobs:
            job = self.jobs[index]
            if stream == "wt" and not job.weighted:
                continue
            span = job.lines(job.col_base if stream == "ix" else job.weight_base)
            if span and span[0] <= addr <= span[1]:
                return
        raise AssertionError(f"{stream} request {addr:#x} outside every open stream "
                             f"(prefetch past the last line?)")

    def failing(self, job, edge):
        ix = (job.col_base + 4 * edge) // LINE * LINE in self.err_lines["ix"]
        wt = job.weighted and (job.weight_base + 4 * edge) // LINE * LINE in self.err_lines["wt"]
        return ix, wt

    def check_beat(self, beat):
        assert self.expected, f"unexpected beat {beat}"
        index, item, edges = self.expected[0]
        job = self.jobs[index]
        where = f"job {index} slot {item['slot']} kind {item['kind']}"
        assert beat["kind"] == item["kind"], f"{where}: kind {beat['kind']}"
        assert beat["tag"] == item["tag"], f"{where}: tag {beat['tag']}"
        assert beat["slot"] == item["slot"], f"{where}: slot {beat['slot']}"
        # per-lane edge numbers are the sampler's; the streamer's beats carry none
        assert beat["lane_edge"] == 0, f"{where}: lane_edge {beat['lane_edge']:#x}"
        if item["kind"] != ITEM_NODE:
            assert beat["count"] == 0 and beat["split"] == 0 and beat["first"] and beat["last"], (
                f"{where}: marker {beat}")
            self.beats += 1
            self.expected.popleft()
            if item["kind"] == ITEM_JOB_END:
                self.jobs_done += 1
                self.job_end_cycles.append(self.cycles)
                self.open_jobs.remove(index)
                if item["tag"] in self.aborted_tags:
                    self.aborted_tags.discard(item["tag"])
            return
        count = beat["count"]
        split = beat["split"]
        assert 1 <= count <= 4, f"{where}: count {count}"
        assert 1 <= split <= count, f"{where}: split {split} of {count}"
        assert beat["first"] == (self.delivered == 0), f"{where}: first flag"
        e0 = edges[self.delivered][0]
        assert beat["edge_num"] == e0, f"{where}: edge {beat['edge_num']} want {e0}"
        fails = [self.failing(job, e0 + i) for i in range(count)]
        skip_data = index in self.aborted_jobs
        if beat["err"] != ERR_NONE:
            ix, wt = fails[0]
            assert ix or wt, f"{where}: error on edge {e0} whose lines are good"
            want = ERR_INDEX_READ if ix else ERR_WEIGHT_READ
            assert beat["err"] == want, f"{where}: err {beat['err']} want {want}"
            skip_data = True
        else:
            bad = [i for i, f in enumerate(fails) if f[0] or f[1]]
            assert not bad or skip_data, f"{where}: edge {e0 + bad[0] if bad else 0} of a failed line without error"
        # lanes below the split belong to the first slot, the rest to the next node
        for i in range(count):
            if i == split:
                assert self.delivered == 0, f"{where}: split at lane {i} inside a node"
                assert self.expected, f"{where}: second slot beyond the items"
                next_index, item, edges = self.expected[0]
                where = f"job {next_index} slot {item['slot']} kind {item['kind']}"
                assert next_index == index and item["kind"] == ITEM_NODE, (
                    f"{where}: beat joins a node of job {index} to another item")
                assert beat["next_slot"] == item["slot"], (
                    f"{where}: next slot {beat['next_slot']}")
            e, p, want_index, want_weight = edges[self.delivered]
            assert e == e0 + i, f"{where}: lane {i} carries edge {e0 + i}, want {e}"
            pos = beat["pos"] + i if i < split else beat["next_pos"] + i - split
            assert pos == p, f"{where}: edge {e} pos {pos} want {p}"
            if not skip_data:
                assert beat["index"][i] == want_index, (
                    f"{where}: edge {e} index {beat['index'][i]:#x} want {want_index:#x}")
                assert beat["weight"][i] == want_weight, (
                    f"{where}: edge {e} weight {beat['weight'][i]:#x} want {want_weight:#x}")
            self.delivered += 1
            if self.delivered == len(edges):
                self.delivered = 0
                self.expected.popleft()
                assert i == count - 1 or i == split - 1, (
                    f"{where}: node ends at lane {i} of a beat split at {split}")
            else:
                assert i != split - 1 or split == count, (
                    f"{where}: split at {split} before the node ends")
        assert beat["last"] == (self.delivered == 0), f"{where}: last flag"
        self.edges += count
        self.beats += 1
        for i in range(count, 4):
            assert beat["index"][i] == 0 and beat["weight"][i] == 0, f"{where}: idle lane {i}"

    async def run(self, max_cycles):
        dut = self.dut
        rng = self.rng
        for job in self.jobs:
            self.items.extend((job, item) for item in job.items)
        so_pending = None
        item_pending = None
        item_index = 0
        while self.cycles < max_cycles:
            await RisingEdge(dut.clk_i)
            self.cycles += 1
            now = self.cycles

            # aborts planned by job and cycle, held until the job's end has passed
            dut.job_abort_i.value = sum(1 << t for t in self.aborted_tags)
            for index, when in list(self.abort.items()):
                if when <= now and index < self.so_next:
                    tag = self.jobs[index].tag
                    self.aborted_tags.add(tag)
                    self.aborted_jobs.add(index)
                    dut.job_abort_i.value = sum(1 << t for t in self.aborted_tags)
                    del self.abort[index]

            # stream opens, at most four jobs in flight; with early items an open
            # waits until the items of every earlier job are taken
            items_ahead = self.items and self.jobs.index(self.items[0][0]) < self.so_next
            if so_pending is None and self.so_next < len(self.jobs) and \
                    self.so_next - self.jobs_done < 4 and rng.random() < self.open_rate and \
                    not (self.early_items and items_ahead):
                job = self.jobs[self.so_next]
                self.set_context(job)
                so_pending = job
            dut.so_valid_i.value = int(so_pending is not None)
            if so_pending is not None:
                dut.so_tag_i.value = so_pending.tag
                dut.so_edge_first_i.value = so_pending.edge_first
                dut.so_edge_end_i.value = so_pending.edge_end

            # items follow their job's open; with early items, the nodes and zero
            # runs of the next job to open may come before its open, once the job
            # four places back, which had its record and tag, has been done for a
            # number of cycles. with early ends its job end may come early too.
            if item_pending is None and self.items and rng.random() < self.item_rate:
                job, item = self.items[0]
                index = self.jobs.index(job)
                gap = self.early_gaps[index % len(self.early_gaps)]
                early = self.early_items and index == self.so_done \
                    and (item["kind"] != ITEM_JOB_END or self.early_ends) \
                    and (index < 4 or (len(self.job_end_cycles) > index - 4
                                       and now > self.job_end_cycles[index - 4] + gap))
                if index < self.so_done or early:
                    item_pending = self.items.popleft()[1]
                    item_index = index
            dut.item_valid_i.value = int(item_pending is not None)
            if item_pending is not None:
                dut.item_kind_i.value = item_pending["kind"]
                dut.item_tag_i.value = item_pending["tag"]
                dut.item_slot_i.value = item_pending["slot"]
                dut.item_edge_base_i.value = item_pending["edge_base"]
                dut.item_seg_edges_i.value = item_pending["seg_edges"]
                dut.item_seg_pos_i.value = item_pending["seg_pos"]
                dut.item_err_i.value = item_pending["err"]

            # one request a cycle on the shared port
            ix_turn = now % 2 == 0
            port = rng.random() < self.port_ready
            dut.ix_req_ready_i.value = int(port and ix_turn)
            dut.wt_req_ready_i.value = int(port and not ix_turn)

            beat = self.mem.pick(now)
            dut.ix_rsp_valid_i.value = int(beat is not None and beat[0] == "ix")
            dut.wt_rsp_valid_i.value = int(beat is not None and beat[0] == "wt")
            if beat is not None:
                _, dest, index, data, err = beat
                dut.rsp_dest_i.value = dest
                dut.rsp_beat_i.value = index
                dut.rsp_data_i.value = data
                dut.rsp_err_i.value = int(err)

            dut.edge_ready_i.value = int(rng.random() < self.edge_ready)

            await ReadOnly()
            if item_pending is not None and int(dut.item_ready_o.value) and \
                    item_index >= self.so_done:
                self.early_taken += 1
                if item_pending["kind"] == ITEM_JOB_END:
                    self.early_ends_taken += 1
                    # an open refused while its job's end is taken: every record is busy
                    if so_pending is self.jobs[item_index] and not int(dut.so_ready_o.value):
                        self.early_ends_full += 1
            if so_pending is not None and int(dut.so_ready_o.value):
                self.open_jobs.append(self.so_next)
                self.so_next += 1
                self.so_done = self.so_next
                so_pending = None
            if item_pending is not None and int(dut.item_ready_o.value):
                if self.first_item_cycle is None:
                    self.first_item_cycle = now
                item_pending = None
            for stream in ("ix", "wt"):
                if int(getattr(dut, f"{stream}_req_valid_o").value) and \
                        int(getattr(dut, f"{stream}_req_ready_i").value):
                    addr = int(getattr(dut, f"{stream}_req_addr_o").value)
                    dest = int(getattr(dut, f"{stream}_req_dest_o").value)
                    self.check_request(stream, addr, dest)
                    self.mem.accept(stream, addr, dest, now)
            if int(dut.edge_valid_o.value) and int(dut.edge_ready_i.value):
                index_bits = int(dut.edge_index_o.value)
                weight_bits = int(dut.edge_weight_o.value)
                self.check_beat(dict(
                    kind=int(dut.edge_kind_o.value), tag=int(dut.edge_tag_o.value),
                    slot=int(dut.edge_slot_o.value), pos=int(dut.edge_pos_o.value),
                    next_slot=int(dut.edge_next_slot_o.value),
                    next_pos=int(dut.edge_next_pos_o.value), split=int(dut.edge_split_o.value),
                    edge_num=int(dut.edge_num_o.value), count=int(dut.edge_count_o.value),
                    lane_edge=int(dut.edge_lane_edge_o.value),
                    first=int(dut.edge_first_o.value), last=int(dut.edge_last_o.value),
                    err=int(dut.edge_err_o.value),
                    index=[(index_bits >> (32 * i)) & 0xFFFFFFFF for i in range(4)],
                    weight=[(weight_bits >> (32 * i)) & 0xFFFFFFFF for i in range(4)]))
                self.last_edge_cycle = now
            cycle_events = {e: int(getattr(dut, f"ev_{e}_o").value) for e in EVENTS}
            assert cycle_events["m"] == cycle_events["md"] + cycle_events["mf"], \
                f"cycle {now}: m != md + mf"
            for e in EVENTS:
                self.events[e] += cycle_events[e]
            # events leave the streamer a cycle late, so a stall is checked
            # against the cycle before
            stall = int(dut.ev_stall_o.value)
            starved = int(dut.edge_ready_i.value) and not int(dut.edge_valid_o.value) \
                and bool(self.expected) and self.first_item_cycle is not None
            assert not stall or self.starved_before, \
                f"cycle {now}: stall counted while edges flowed"
            self.starved_before = starved
            self.stall += stall
            self.starved += int(starved)
            if self.trace is not None and int(dut.ev_stall_o.value):
                self.trace.append((now, int(dut.u_dut.distance.value)))
            assert int(dut.ev_other_o.value) == 0, "event outside the index streamer's own"
            if not self.expected and not self.mem.pending and not self.items:
                break
        assert not self.expected, (
            f"time-out after {self.cycles} cycles with {len(self.expected)} items undelivered")
        # let the buffers release their last lines
        for _ in range(20):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            for e in EVENTS:
                self.events[e] += int(getattr(dut, f"ev_{e}_o").value)

    def check_beats(self, exact=True):
        """Beat count against the packing model, for runs whose items are never late.

        A stall that holds an arriving item in the generator lets it join the
        next node, so a run with stalls may use fewer beats than the model.
        """
        want = expected_beats(self.jobs)
        self.dut._log.info("%d edges in %d beats (%.3f a beat), model %d beats", self.edges,
                           self.beats, self.edges / max(1, self.beats), want)
        if exact:
            assert self.beats == want, f"{self.beats} beats, packing model {want}"
        else:
            assert self.beats <= want, f"{self.beats} beats, above the packing model's {want}"

    def check_accounting(self):
        ev = self.events
        requests = len(self.mem.requests["ix"]) + len(self.mem.requests["wt"])
        log = self.dut._log
        log.info("events %s, requests %d, stall %d of %d cycles", ev, requests, self.stall,
                 self.cycles)
        assert ev["m"] == ev["md"] + ev["mf"], "m != md + mf"
        assert ev["a"] == ev["md"], "A != md"
        assert ev["alpha"] == ev["mf"], "alpha != mf"
        assert ev["mp"] == ev["b"], "mp != B"
        assert ev["a"] + ev["b"] == requests, f"A + B = {ev['a'] + ev['b']}, lines fetched {requests}"
        assert ev["d"] + ev["delta"] == ev["b"], f"D + delta = {ev['d'] + ev['delta']}, B = {ev['b']}"
        assert ev["p"] >= ev["b"] + ev["beta"], "P below B + beta"
        whole = [j for i, j in enumerate(self.jobs) if i not in self.aborted_jobs]
        want_n = sum(j.line_count(j.col_base) + (j.line_count(j.weight_base) if j.weighted else 0)
                     for j in whole)
        if not self.aborted_jobs:
            assert ev["n"] == want_n, f"N = {ev['n']}, lines entered by the model {want_n}"
            want_ix = sum(j.line_count(j.col_base) for j in whole)
            want_wt = sum(j.line_count(j.weight_base) for j in whole if j.weighted)
            assert len(self.mem.requests["ix"]) == want_ix, (
                f"index lines fetched {len(self.mem.requests['ix'])}, stream lines {want_ix}")
            assert len(self.mem.requests["wt"]) == want_wt, (
                f"weight lines fetched {len(self.mem.requests['wt'])}, stream lines {want_wt}")
            assert ev["delta"] == 0, "prefetched lines dropped without an abort"
        else:
            assert ev["n"] <= want_n + sum(
                j.line_count(j.col_base) + j.line_count(j.weight_base) for i, j in
                enumerate(self.jobs) if i in self.aborted_jobs), "N above the lines of the jobs"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    rng = random.Random(seed)
    dut.rst_ni.value = 0
    return rng


async def release_reset(dut, bench):
    bench.drive_idle()
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


@cocotb.test()
async def random_latency(dut):
    """Random latency, interleaved returns, backpressure on every side."""
    rng = await start(dut, 11)
    jobs = make_jobs(rng, 14, sequential=False, weighted_mix=0.5, mean_degree=12,
                     threshold=64)
    bench = Bench(dut, jobs, rng, latency=20, jitter=280, interleave=True, edge_ready=0.7,
                  item_rate=0.8, port_ready=0.8)
    await release_reset(dut, bench)
    await bench.run(200_000)
    bench.check_accounting()


@cocotb.test()
async def short_latency_full_rate(dut):
    """Latency below the beat pipeline, back-to-back jobs, weighted, every side ready."""
    rng = await start(dut, 12)
    jobs = make_jobs(rng, 10, sequential=True, weighted_mix=1.0, mean_degree=5, threshold=2048)
    bench = Bench(dut, jobs, rng, latency=3, jitter=2, interleave=True)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()
    bench.check_beats()


@cocotb.test()
async def sequential_stall(dut):
    """Back-to-back sequential jobs at fixed latency: demand stalls under 1% of cycles."""
    rng = await start(dut, 13)
    jobs = make_jobs(rng, 24, sequential=True, weighted_mix=1.0, mean_degree=16,
                     edges_per_job=3000, zero_fraction=0.05)
    bench = Bench(dut, jobs, rng, latency=150, jitter=0, interleave=False)
    bench.trace = []
    await release_reset(dut, bench)
    await bench.run(200_000)
    bench.check_accounting()
    bench.check_beats()
    cycles = bench.last_edge_cycle - bench.first_item_cycle + 1
    first_end = bench.job_end_cycles[0]
    later = sum(1 for cycle, _ in bench.trace if cycle > first_end)
    dut._log.info("stalls after the first job (cycle, distance): %s",
                  [t for t in bench.trace if t[0] > first_end])
    later_cycles = bench.last_edge_cycle - first_end
    dut._log.info("index stall %d of %d cycles (%.3f%%); after the first job %d of %d (%.3f%%)",
                  bench.stall, cycles, 100.0 * bench.stall / cycles, later, later_cycles,
                  100.0 * later / later_cycles)
    dut._log.info("cycles without an edge for a ready consumer: %d", bench.starved)
    assert bench.stall < 0.01 * cycles, f"index stall {bench.stall} of {cycles} cycles"
    assert bench.starved < 0.01 * cycles, f"consumer starved {bench.starved} of {cycles} cycles"
    assert later < 0.01 * later_cycles, f"index stall {later} of {later_cycles} cycles after the first job"


@cocotb.test()
async def short_nodes_joined(dut):
    """Short nodes and hub segments share beats across slots at full rate."""
    rng = await start(dut, 17)
    jobs = make_jobs(rng, 8, sequential=True, weighted_mix=0.5, mean_degree=3, zero_fraction=0.1,
                     threshold=5)
    bench = Bench(dut, jobs, rng, latency=3, jitter=2, interleave=True)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()
    bench.check_beats(exact=False)


@cocotb.test()
async def short_nodes_backpressure(dut):
    """Short nodes across slots with late items and backpressure from gather issue."""
    rng = await start(dut, 19)
    jobs = make_jobs(rng, 8, sequential=True, weighted_mix=0.5, mean_degree=3, zero_fraction=0.1,
                     threshold=5)
    bench = Bench(dut, jobs, rng, latency=20, jitter=20, interleave=True, edge_ready=0.6,
                  item_rate=0.9)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()
    dut._log.info("%d edges in %d beats", bench.edges, bench.beats)


def error_lines(jobs, rng, rate):
    """Index and weight lines of the jobs, each drawn to be answered with an error at the rate."""
    err = {"ix": set(), "wt": set()}
    for job in jobs:
        for stream, base in (("ix", job.col_base), ("wt", job.weight_base)):
            first, last = job.lines(base)
            for addr in range(first, last + 1, LINE):
                if rng.random() < rate:
                    err[stream].add(addr)
    return err


@cocotb.test()
async def read_errors_short_nodes(dut):
    """A read error inside a beat of two slots leads its own beat."""
    rng = await start(dut, 18)
    jobs = make_jobs(rng, 6, sequential=False, weighted_mix=1.0, mean_degree=3, zero_fraction=0.05)
    err = error_lines(jobs, rng, 0.1)
    bench = Bench(dut, jobs, rng, latency=40, jitter=60, interleave=True, edge_ready=0.9,
                  err_lines=err)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()


@cocotb.test()
async def read_errors(dut):
    """Index and weight lines answered with an error mark the edges they hold."""
    rng = await start(dut, 14)
    jobs = make_jobs(rng, 6, sequential=False, weighted_mix=1.0, mean_degree=9)
    err = error_lines(jobs, rng, 0.08)
    bench = Bench(dut, jobs, rng, latency=40, jitter=60, interleave=True, edge_ready=0.9,
                  err_lines=err)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()


@cocotb.test()
async def abort_mid_job(dut):
    """An aborted job still delivers its remaining beats in order and releases its lines."""
    rng = await start(dut, 15)
    jobs = make_jobs(rng, 5, sequential=False, weighted_mix=1.0, mean_degree=16,
                     edges_per_job=4000)
    bench = Bench(dut, jobs, rng, latency=100, jitter=40, interleave=True, abort={1: 1700})
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()
    dut._log.info("job ends %s", bench.job_end_cycles)
    assert bench.job_end_cycles[0] < 1700 < bench.job_end_cycles[1], "abort outside job 1"
    assert bench.events["delta"] > 0, "no prefetched line of the aborted job was dropped"
    fetched = len(bench.mem.requests["ix"]) + len(bench.mem.requests["wt"])
    whole = sum(j.line_count(j.col_base) + j.line_count(j.weight_base)
                for i, j in enumerate(jobs) if i != 1)
    assert fetched < whole + jobs[1].line_count(jobs[1].col_base) * 2, "aborted job fetched whole"



@cocotb.test()
async def abort_full_window(dut):
    """An abort with the whole buffer in flight: the next job's first lines are demand misses."""
    rng = await start(dut, 16)
    jobs = make_jobs(rng, 3, sequential=False, weighted_mix=1.0, mean_degree=20,
                     edges_per_job=3000)
    bench = Bench(dut, jobs, rng, latency=320, jitter=0, interleave=False, abort={0: 700})
    await release_reset(dut, bench)
    await bench.run(200_000)
    bench.check_accounting()
    assert bench.events["a"] > 0, "no demand miss behind an aborted full window"
    assert bench.events["delta"] > 0, "no prefetched line of the aborted job was dropped"


@cocotb.test()
async def items_before_open(dut):
    """Nodes that arrive before their job's stream open wait in the generator."""
    rng = await start(dut, 20)
    jobs = make_jobs(rng, 12, sequential=True, weighted_mix=0.5, mean_degree=3, zero_fraction=0.1,
                     threshold=5)
    bench = Bench(dut, jobs, rng, latency=20, jitter=20, interleave=True, edge_ready=0.8,
                  early_items=True, open_rate=0.05)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_accounting()
    bench.check_beats(exact=False)
    dut._log.info("%d items taken before their job's open", bench.early_taken)
    assert bench.early_taken > 0, "no item was taken before its job's open"


def with_empty_jobs(rng, count, pattern):
    """Short jobs and empty ones (no edges, or degree-0 nodes only), placed by a
    pattern of F (short) and E (empty) or at random where the pattern is None."""
    full = make_jobs(rng, count, sequential=False, weighted_mix=0.5, mean_degree=3,
                     zero_fraction=0.1, threshold=5, edges_per_job=6)
    jobs = []
    for j, job in enumerate(full):
        empty = rng.random() < 0.5 if pattern is None else pattern[j % len(pattern)] == "E"
        if empty:
            degrees = [] if rng.random() < 0.5 else [0] * rng.randrange(1, 4)
            job = Job(tag=0, col_base=job.col_base, weight_base=job.weight_base,
                      weighted=job.weighted, edge_first=rng.randrange(0, 1 << 16),
                      degrees=degrees)
        jobs.append(job)
    slot = 0
    for j, job in enumerate(jobs):
        job.tag = j % 4
        slot = build_items(job, slot)
    return jobs


async def empty_ends_early(dut, seed, pattern, edge_ready, item_rate, latency, jitter, gaps):
    rng = await start(dut, seed)
    jobs = with_empty_jobs(rng, 100, pattern)
    bench = Bench(dut, jobs, rng, latency=latency, jitter=jitter, interleave=True,
                  edge_ready=edge_ready, item_rate=item_rate, early_items=True,
                  early_ends=True, early_gaps=tuple(rng.choice(gaps) for _ in jobs))
    await release_reset(dut, bench)
    await bench.run(40_000)
    bench.check_accounting()
    bench.check_beats(exact=False)
    dut._log.info("%d items taken before their job's open, %d of them job ends, %d with every "
                  "record busy", bench.early_taken, bench.early_ends_taken, bench.early_ends_full)
    assert bench.jobs_done == len(jobs), f"{bench.jobs_done} of {len(jobs)} job ends delivered"
    return bench


@cocotb.test()
async def empty_job_end_before_record(dut):
    """An empty job's end that arrives while all four records are busy.

    A short job is followed by three empty ones, whose ends queue behind its
    own while its lines are read. The empty job four places after it takes the
    short job's tag once that job's end has left, and its open and end come in
    the next cycle, while the short job's record still releases its last line.
    """
    bench = await empty_ends_early(dut, 21, "FEEEE", edge_ready=1.0, item_rate=1.0, latency=30,
                                   jitter=0, gaps=(0,))
    assert bench.early_ends_full > 0, "no job end was taken while every record was busy"


@cocotb.test()
async def empty_job_end_before_record_backpressure(dut):
    """Early job ends of empty and short jobs at random, with backpressure and late items."""
    await empty_ends_early(dut, 22, None, edge_ready=0.7, item_rate=0.9, latency=6, jitter=40,
                           gaps=(0, 0, 1, 2, 4))


def with_sampled_runs(rng, pattern):
    """Ordinary jobs (O) and sampled ones (S) by a pattern. The walker sends a sampled job's
    nodes to the sampler, so the streamer sees an empty range at edge 0 and the job end alone,
    whose slot comes after the slots of the job's nodes."""
    full = make_jobs(rng, len(pattern), sequential=False, weighted_mix=0.5, mean_degree=4,
                     zero_fraction=0.1, threshold=6, edges_per_job=24)
    jobs = []
    for job, kind in zip(full, pattern):
        if kind == "S":
            job = Job(tag=0, col_base=job.col_base, weight_base=job.weight_base,
                      weighted=job.weighted, edge_first=0, degrees=[])
        jobs.append(job)
    slot = 0
    for j, job in enumerate(jobs):
        job.tag = j % 4
        if pattern[j] == "S":
            slot = (slot + rng.randrange(0, 40)) % 64
        slot = build_items(job, slot)
    return jobs


async def sampled_runs(dut, seed, early, edge_ready, item_rate, latency, jitter):
    pattern = "OO" + "S" * 7 + "OO" + "S" * 6 + "O" + "S" * 9 + "OSOSSO" + "S" * 12 + "OO"
    rng = await start(dut, seed)
    jobs = with_sampled_runs(rng, pattern)
    bench = Bench(dut, jobs, rng, latency=latency, jitter=jitter, interleave=True,
                  edge_ready=edge_ready, item_rate=item_rate, early_items=early,
                  early_ends=early, open_rate=0.3 if early else 1.0,
                  early_gaps=(0, 1, 3) if early else (200,))
    await release_reset(dut, bench)
    await bench.run(60_000)
    bench.check_accounting()
    bench.check_beats(exact=not early)
    assert bench.jobs_done == len(jobs), f"{bench.jobs_done} of {len(jobs)} job ends delivered"
    # exactly one job-end beat per job: nothing follows the last one
    await RisingEdge(dut.clk_i)
    dut.edge_ready_i.value = 1
    for _ in range(100):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert not int(dut.edge_valid_o.value), "a beat after the last job end"
    dut._log.info("%d jobs, %d of them sampled, %d beats, %d items taken early", len(jobs),
                  pattern.count("S"), bench.beats, bench.early_taken)
    return bench


@cocotb.test()
async def sampled_job_ends(dut):
    """Runs of six to twelve sampled jobs, each an empty range and its job end, between
    ordinary jobs: one job-end beat per job, no read for a sampled job, records in step."""
    await sampled_runs(dut, 23, early=False, edge_ready=1.0, item_rate=1.0, latency=30, jitter=10)


@cocotb.test()
async def sampled_job_ends_early(dut):
    """The same runs with job ends that arrive before their range, late opens and
    backpressure from gather issue."""
    bench = await sampled_runs(dut, 24, early=True, edge_ready=0.6, item_rate=0.9, latency=6,
                               jitter=40)
    assert bench.early_ends_taken > 0, "no job end was taken before its range"
