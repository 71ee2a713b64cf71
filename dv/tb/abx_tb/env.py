import os
import random
import struct
from collections import Counter

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from abx_model import (Allocator, Engine, Fetch, Memory, Record, bursts_of, place_job,
                       rows_in_okay_bursts, run_fetch)
from abx_model.desc import DESC_BYTES, EXT_MARK, LINE, STATUS_OK, is_ext_mark

from .memory import (CycleCounter, Latency, ReadMemory, ReadyMonitor, ResetMonitor, WriteMemory,
                     pauses)
from .sampling import pick_reads

REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_SPLIT = 0x010
REG_ABORT = 0x014
REG_IRQ_STATUS = 0x018
REG_IRQ_ENABLE = 0x01C
REG_ERR_INFO = 0x020
REG_ERR_RING_INDEX = 0x024
REG_ERR_NODE = 0x028
REG_ERR_EDGE = 0x02C
REG_CPL_BASE_LO = 0x030
REG_CPL_BASE_HI = 0x034
REG_CPL_SIZE = 0x038
REG_CPL_PROD = 0x03C
REG_CPL_CONS = 0x040
REG_CPL_ERR = 0x044
REG_RING = 0x100
RING_STRIDE = 0x20
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
RING_CTRL = 0x0C
RING_TAIL = 0x10
RING_HEAD = 0x14
REG_COUNTER = 0x200

COUNTERS = ["ACTIVE", "FEAT_BEATS0", "FEAT_BEATS1", "TREE_BUSY", "INDEX_STALL", "EDGES", "ROWS",
            "CACHE_LOOKUP", "CACHE_HIT", "CACHE_MISS", "CACHE_MERGE", "CACHE_BYPASS", "PF_N", "PF_P",
            "PF_A", "PF_ALPHA", "PF_B", "PF_BETA", "PF_D", "PF_DELTA", "PF_MD", "PF_MF", "PF_MP",
            "PF_M"]
PICK_COUNTERS = ["PICKS", "PICK_REPLACE", "PICK_LOOKUP", "PICK_HIT", "PICK_MISS", "PICK_MERGE"]

# channel order of hold_broken in the testbench top
HOLD_CHANNELS = ["s_axil_aw", "s_axil_w", "s_axil_b", "s_axil_ar", "s_axil_r", "m_axi_desc_ar",
                 "m_axi_desc_r", "m_axi_feat0_ar", "m_axi_feat0_r", "m_axi_feat1_ar",
                 "m_axi_feat1_r", "m_axi_out_aw", "m_axi_out_w", "m_axi_out_b"]

MEM_BASE = 0x7F00_0000_0000
MEM_SIZE = 48 << 20
FILL = 0xA5


class TestFailure(AssertionError):
    pass


# a ring slot written before its extension is posted, so that an early read of it is seen
UNPOSTED = bytes([0x5A]) * DESC_BYTES


class Job:
    def __init__(self, ring, index, desc, result):
        self.ring = ring
        self.index = index
        self.desc = desc
        self.result = result
        self.record = None
        self.fault_slots = []
        self.pending = None


class Silent:
    """An extension slot that the command processor consumes without a record."""

    def __init__(self, ring, index, addr):
        self.ring = ring
        self.index = index
        self.addr = addr


class Env:
    def __init__(self, dut, seed=1, latency=None, pause=0.15, lite_pause=0.1, cycle_budget=200_000,
                 write_latency=None, mem_base=MEM_BASE):
        self.dut = dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.prng = random.Random(seed)
        self.errors = []
        self.memory = Memory(MEM_SIZE, mem_base)
        self.alloc = Allocator(mem_base + 0x40000, MEM_SIZE - 0x40000)
        self.ring_alloc = Allocator(mem_base, 0x40000)
        self.cycle_budget = cycle_budget
        self.tables = []
        self.streams = []
        self.rings = {}
        self.jobs = {}
        self.submitted = []
        self.cpl = None
        self.cpl_seen = 0
        self.records = []
        self.output_regions = []
        self.engine = Engine(memory=self.memory)
        self.silent = []
        self.latency = latency or Latency(low=1, high=60, seed=seed)
        self.write_latency = write_latency or Latency(low=1, high=30, seed=seed + 99)
        self.pause = pause
        self.lite_pause = lite_pause
        self.resets = 0
        self.deferred = []

    # bring-up

    async def start(self, reset_cycles=10):
        dut = self.dut
        # rst_n falls and the clock rises once in reset before the first check, because from
        # a random start a flop whose reset begins low is cleared only by an edge
        dut.clk.value = 0
        dut.rst_n.value = 1
        self.cycles = CycleCounter(dut.clk)
        self.lite = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        p = self.lite_pause
        self.lite.write_if.aw_channel.set_pause_generator(pauses(p, self.seed + 11))
        self.lite.write_if.w_channel.set_pause_generator(pauses(p, self.seed + 12))
        self.lite.write_if.b_channel.set_pause_generator(pauses(p, self.seed + 13))
        self.lite.read_if.ar_channel.set_pause_generator(pauses(p, self.seed + 14))
        self.lite.read_if.r_channel.set_pause_generator(pauses(p, self.seed + 15))
        p = self.pause
        self.desc_mem = ReadMemory(dut, "m_axi_desc", dut.clk, dut.rst_n, self.memory, self.cycles,
                                   self.latency, self.seed + 1, p, p, self._check_desc_read)
        self.feat_mem = [
            ReadMemory(dut, f"m_axi_feat{i}", dut.clk, dut.rst_n, self.memory, self.cycles,
                       self.latency, self.seed + 2 + i, p, p, self._check_feat_read)
            for i in range(2)]
        self.out_mem = WriteMemory(dut, "m_axi_out", dut.clk, dut.rst_n, self.memory, self.cycles,
                                   self.write_latency, self.seed + 4, p, p, p)
        self.read_ports = [self.desc_mem] + self.feat_mem
        for name in ("m_axi_desc_rready", "m_axi_feat0_rready", "m_axi_feat1_rready",
                     "m_axi_out_bready"):
            ReadyMonitor(getattr(dut, name), dut.rst_n, self.errors)
        ResetMonitor(dut, dut.clk, self.errors)
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        await ClockCycles(dut.clk, reset_cycles)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)

    async def _watchdog(self):
        while True:
            await ClockCycles(self.dut.clk, 1000)
            if self.cycles.now > self.cycle_budget:
                raise TestFailure(f"watchdog: {self.cycles.now} cycles, budget {self.cycle_budget}")

    def hold_faults(self):
        """Channels whose transfer was withdrawn or changed while stalled."""
        value = self.dut.hold_broken.value
        if not value.is_resolvable:
            return [f"hold monitor flags unknown ({value})"]
        bits = int(value)
        return [name for i, name in enumerate(HOLD_CHANNELS) if bits >> i & 1]

    def check_errors(self):
        problems = list(self.errors)
        broken = self.hold_faults()
        if broken:
            problems.append(f"transfer withdrawn or changed while stalled on {', '.join(broken)}")
        for port in self.read_ports:
            problems += port.errors
        problems += self.out_mem.errors
        if problems:
            raise TestFailure("; ".join(problems[:20]))

    async def wait_cycles(self, n):
        await ClockCycles(self.dut.clk, n)
        self.check_errors()

    async def reset(self, cycles=5):
        """Assert rst_n in mid-traffic; memories and interconnect are reset with the block."""
        self.dut.rst_n.value = 0
        await RisingEdge(self.dut.clk)
        for port in self.read_ports:
            port.clear()
            port.ar_count = port.r_bursts = 0
            port.addresses.clear()
        self.out_mem.clear()
        await ClockCycles(self.dut.clk, cycles)
        self.rings = {}
        self.cpl = None
        self.cpl_seen = 0
        self.engine = Engine(memory=self.memory)
        self.silent = []
        self.resets += 1
        self.dut.rst_n.value = 1

    # registers

    async def write(self, addr, value):
        resp = await self.lite.write(addr, struct.pack("<I", value & 0xFFFFFFFF))
        if resp is None or int(resp.resp) != 0:
            raise TestFailure(f"register write {addr:#x} answered {resp}")

    async def read(self, addr):
        resp = await self.lite.read(addr, 4)
        if resp is None or int(resp.resp) != 0:
            raise TestFailure(f"register read {addr:#x} answered {resp}")
        return struct.unpack("<I", resp.data)[0]

    async def counter(self, name):
        index = (COUNTERS + PICK_COUNTERS).index(name)
        lo = await self.read(REG_COUNTER + 8 * index)
        hi = await self.read(REG_COUNTER + 8 * index + 4)
        return hi << 32 | lo

    async def counters(self):
        return {name: await self.counter(name) for name in COUNTERS}

    async def pick_counters(self):
        return {name: await self.counter(name) for name in PICK_COUNTERS}

    # rings

    async def setup_completion(self, size_log2=6):
        base = self.ring_alloc.take(64 << size_log2, 64)
        self.memory.write(base, bytes([FILL]) * (64 << size_log2))
        self.cpl = (base, size_log2)
        self.engine.cpl_base, self.engine.cpl_size_log2 = base, size_log2
        await self.write(REG_CPL_BASE_LO, base & 0xFFFFFFFF)
        await self.write(REG_CPL_BASE_HI, base >> 32)
        await self.write(REG_CPL_SIZE, size_log2)

    async def setup_ring(self, ring, size_log2=4, priority=0, enable=True):
        base = self.ring_alloc.take(DESC_BYTES << size_log2, 64)
        self.rings[ring] = {"base": base, "size": size_log2, "tail": 0}
        r = self.engine.rings[ring]
        r.base, r.size_log2, r.priority, r.enable = base, size_log2, priority, int(enable)
        reg = REG_RING + RING_STRIDE * ring
        await self.write(reg + RING_BASE_LO, base & 0xFFFFFFFF)
        await self.write(reg + RING_BASE_HI, base >> 32)
        await self.write(reg + RING_SIZE, size_log2)
        await self.write(reg + RING_CTRL, int(enable) | priority << 4)

    def slot_addr(self, ring, index):
        info = self.rings[ring]
        return info["base"] + DESC_BYTES * (index % (1 << info["size"]))

    def _advance(self, ring, slots):
        info = self.rings[ring]
        index = info["tail"]
        info["tail"] = (index + slots) % (1 << info["size"])
        return index

    def post(self, ring, desc, fetch_error=False, parts=None):
        """Write a descriptor into the ring's next slot, or a pair into the next two (the
        extension wrapping to slot 0), and predict the job (no doorbell).

        fetch_error fails the read of the first line (True or "first"), the second line of a
        pair ("second") or both ("both"). parts=1 posts only the first slot of a pair and
        leaves the other slot holding a pattern that is no extension, for post_second. In a
        ring of two entries only the first slot of a pair is written, since the check fails
        the pair with one slot consumed; post_extension can then post the extension.

        A descriptor with ext = 1 and op 7 carries the extension mark, so it and its
        extension are consumed without a record. They are kept in silent, and None is
        returned in place of a job."""
        info = self.rings[ring]
        entries = 1 << info["size"]
        pair = bool(desc.ext) and entries > 2
        marked = is_ext_mark(desc.words()[0])
        if marked and (fetch_error or parts == 1):
            raise ValueError("a marked descriptor is posted whole and without fetch errors")
        index = self._advance(ring, 2 if pair and parts != 1 else 1)
        first, second = self.slot_addr(ring, index), self.slot_addr(ring, index + 1)
        self.memory.write(first, desc.to_bytes()[:DESC_BYTES])
        if pair:
            self.memory.write(second, desc.ext_bytes() if parts != 1 else UNPOSTED)
        if marked:
            self.silent.append(Silent(ring, index, first))
            if pair:
                self.silent.append(Silent(ring, (index + 1) % entries, second))
            return None
        line = {False: None, True: "first"}.get(fetch_error, fetch_error)
        faults = {"first": [first], "second": [second], "both": [first, second], None: []}[line]
        if not pair and line not in (None, "first"):
            raise ValueError(f"fetch error on line {line} of a descriptor without a pair")
        for addr in faults:
            self.memory.read_fault_lines.add(addr)

        # the command processor's view of the slots, through the model
        fetch = Fetch(ring, index, 2 if pair else 1, [first] + ([second] if pair else []),
                      desc=desc, ring_entries=entries)
        if line in ("first", "both"):
            fetch.slots, fetch.reads, fetch.fetch_error = 1, [first], 1
        elif line == "second":
            fetch.fetch_error = 2
        job = self._job(ring, index, desc, run_fetch(self.memory, fetch))
        job.fault_slots = faults
        if pair and line == "first":
            self.silent.append(Silent(ring, (index + 1) % entries, second))
        elif pair and line == "both":
            # the extension's mark is never seen, so its slot gives a fetch error of its own
            again = Fetch(ring, (index + 1) % entries, 1, [second], fetch_error=1,
                          ring_entries=entries)
            self._job(ring, again.index, desc, run_fetch(self.memory, again))
        if pair and parts == 1:
            job.pending = second
        return job

    def _job(self, ring, index, desc, result):
        job = Job(ring, index, desc, result)
        self.jobs[(ring, index)] = job
        self.submitted.append(job)
        return job

    def post_second(self, job):
        """Post the extension of a pair whose first slot was posted alone; it must be the
        ring's next slot."""
        info = self.rings[job.ring]
        if job.pending is None or self.slot_addr(job.ring, info["tail"]) != job.pending:
            raise ValueError("the extension of this job is not the ring's next slot")
        self.memory.write(job.pending, job.desc.ext_bytes())
        self._advance(job.ring, 1)
        job.pending = None

    def post_extension(self, ring, desc=None, raw=None):
        """Post an extension slot alone (the extension of desc, or 64 raw bytes carrying the
        mark); it is consumed at RING_HEAD without a record."""
        data = raw if raw is not None else desc.ext_bytes()
        word0 = int.from_bytes(data[:4], "little")
        if not is_ext_mark(word0):
            raise ValueError(f"slot word 0 {word0:#x} carries no extension mark ({EXT_MARK:#x})")
        index = self._advance(ring, 1)
        addr = self.slot_addr(ring, index)
        self.memory.write(addr, bytes(data[:DESC_BYTES]))
        silent = Silent(ring, index, addr)
        self.silent.append(silent)
        return silent

    async def doorbell(self, ring):
        info = self.rings[ring]
        self.engine.rings[ring].tail = info["tail"]
        await self.write(REG_RING + RING_STRIDE * ring + RING_TAIL, info["tail"])

    # jobs

    def place(self, indptr, indices, codes, desc, weights=None, **kw):
        """Lay a job's arrays out in memory and fill its output region with a known pattern."""
        d = place_job(self.memory, self.alloc, indptr, indices, codes, desc, weights, **kw)
        self.tables.append((d.feat_base, d.feat_base + d.feat_lines * LINE))
        for base, count in ((d.rowptr_base, len(indptr)), (d.col_base, len(indices)),
                            (d.weight_base, len(indices) if weights is not None else 0)):
            if count:
                self.streams.append((base // LINE * LINE, (base + 4 * count + LINE - 1) // LINE * LINE))
        start = d.out_base + d.node_first * d.out_stride
        end = d.out_base + (d.node_first + d.node_count) * d.out_stride
        if end > start:
            self.memory.write(start, bytes([FILL]) * (end - start))
            self.output_regions.append((start, end))
        return d

    def _check_feat_read(self, addr, nbytes, beats, size):
        if beats != 1 or size != LINE or addr % LINE:
            return f"feature read {addr:#x} is not one aligned 64-byte beat"
        if not any(lo <= addr and addr + nbytes <= hi for lo, hi in self.tables):
            return f"feature read {addr:#x} leaves every feature table"
        return None

    def _check_desc_read(self, addr, nbytes, beats, size):
        if addr % LINE or nbytes != LINE:
            return f"descriptor-port read {addr:#x} of {nbytes} bytes is not one 64-byte line"
        for info in self.rings.values():
            if info["base"] <= addr < info["base"] + (DESC_BYTES << info["size"]):
                return None
        if any(lo <= addr < hi for lo, hi in self.streams):
            return None
        return f"descriptor-port read {addr:#x} outside rings and index arrays"

    async def wait_records(self, count, consume=True):
        """Poll CPL_PROD until count more records have landed; returns them in ring order."""
        base, size_log2 = self.cpl
        got = []
        while len(got) < count:
            self.check_errors()
            if self.cycles.now > self.cycle_budget:
                raise TestFailure(f"watchdog: {len(got)} of {count} completion records after "
                                  f"{self.cycles.now} cycles")
            prod = await self.read(REG_CPL_PROD)
            while self.cpl_seen % (1 << size_log2) != prod and len(got) < count:
                slot = self.cpl_seen % (1 << size_log2)
                raw = self.memory.read(base + 64 * slot, 64)
                record, words = Record.from_bytes(raw)
                if any(words[6:]):
                    raise TestFailure(f"completion record slot {slot} words 6..15 not zero: {words}")
                got.append(record)
                self.cpl_seen += 1
                if consume:
                    await self.write(REG_CPL_CONS, self.cpl_seen % (1 << size_log2))
            await ClockCycles(self.dut.clk, 20)
        self.records += got
        return got

    def match(self, record):
        job = self.jobs.get((record.ring, record.ring_index))
        if job is None or job.record is not None:
            raise TestFailure(f"completion record for no outstanding job: {record}")
        job.record = record
        return job

    def check_record(self, job, accept_aborted=False):
        want = job.result.record
        got = job.record
        if accept_aborted and got.status != STATUS_OK:
            return
        if got != want:
            raise TestFailure(f"job ring {job.ring} index {job.index}: record {got}, model {want}")

    def check_rows(self, job, rows_written=None):
        """Output region against the model: predicted rows where written, fill elsewhere."""
        d, res = job.desc, job.result
        if not d.node_count or res.record.status == 1:
            return
        written = set(res.row_order if rows_written is None else res.row_order[:rows_written])
        bad = []
        for node in range(d.node_first, d.node_first + d.node_count):
            addr = d.out_base + node * d.out_stride
            got = self.memory.read(addr, d.out_stride)
            if node in written:
                want = res.rows[node] + bytes([FILL]) * (d.out_stride - len(res.rows[node]))
            else:
                want = bytes([FILL]) * d.out_stride
            if got != want:
                bad.append(node)
        if bad:
            node = bad[0]
            addr = d.out_base + node * d.out_stride
            got = self.memory.read(addr, min(32, d.out_stride)).hex()
            want = res.rows.get(node, b"")[:32].hex() or "fill"
            raise TestFailure(f"job ring {job.ring} index {job.index}: {len(bad)} rows differ, "
                              f"first node {node}: got {got} model {want}")

    def check_feature_reads(self, jobs=None):
        """Bypassed jobs: the multiset of feature lines read equals the model's."""
        jobs = self.submitted if jobs is None else jobs
        want = Counter()
        for job in jobs:
            want.update(job.result.feature_lines)
        got = self.feat_mem[0].addresses + self.feat_mem[1].addresses
        if got != want:
            extra = got - want
            missing = want - got
            raise TestFailure(f"feature reads differ from the model: {len(extra)} extra lines "
                              f"(e.g. {[hex(a) for a in list(extra)[:3]]}), {len(missing)} missing "
                              f"(e.g. {[hex(a) for a in list(missing)[:3]]})")

    def desc_reads_wanted(self, jobs=None, silent=None):
        """(Counter of the exact descriptor-port reads, Counter of pick lines) of jobs without
        fence: each ring slot the command processor fetches, extension slots consumed
        silently, and each line of the jobs' row-pointer and index arrays. The pick lines of
        sampled jobs are read at least once for each job that needs them, as often as the
        sampler's line store needs. A slot is read once also when a pair was posted in
        halves."""
        jobs = self.submitted if jobs is None else jobs
        silent = self.silent if silent is None else silent
        want = Counter()
        picks = Counter()
        for job in jobs:
            want.update(self.slot_reads_of(job))
            want.update(job.result.desc_lines)
            picks.update(job.result.pick_lines)
        want.update(s.addr for s in silent)
        return want, picks

    def slot_reads_of(self, job):
        """Ring slots read for a job: as the model's fetch gave them, or for a result
        predicted without the fetch, the descriptor's slot and its extension's."""
        if job.result.slot_reads:
            return job.result.slot_reads
        reads = [self.slot_addr(job.ring, job.index)]
        if job.desc is not None and job.desc.ext and self.rings[job.ring]["size"] > 1:
            reads.append(self.slot_addr(job.ring, job.index + 1))
        return reads

    def pick_line_reads(self, jobs=None, silent=None):
        """Pick-line reads seen on the descriptor port, for PICK_MISS: every read of a line
        that a pick needs beyond the reads of the other clients."""
        want, picks = self.desc_reads_wanted(jobs, silent)
        return pick_reads(self.desc_mem.addresses, want, picks)[0]

    def check_desc_reads(self, jobs=None, silent=None):
        """Jobs without fence: one read of each descriptor slot and of each line of their
        arrays, and every pick line read at least once and no other line."""
        want, picks = self.desc_reads_wanted(jobs, silent)
        got = self.desc_mem.addresses
        if picks:
            _, problems = pick_reads(got, want, picks)
            if problems:
                raise TestFailure("; ".join(problems))
            return
        if got != want:
            extra = got - want
            missing = want - got
            when = {hex(a): [c for c, b, _ in self.desc_mem.history if b == a] for a in list(extra)[:2]}
            raise TestFailure(f"descriptor-port reads differ from the model: extra "
                              f"{[hex(a) for a in sorted(extra)][:4]} (read at cycles {when}), missing "
                              f"{[hex(a) for a in sorted(missing)][:4]}")

    def check_bursts(self, jobs=None):
        """Row bursts depend only on addresses and job boundaries, so they must equal the model's."""
        jobs = self.submitted if jobs is None else jobs
        base, size_log2 = self.cpl
        want = Counter()
        for job in jobs:
            for burst in bursts_of(job.result):
                want[(burst.addr, tuple(s for _, s in burst.beats))] += 1
        got = Counter()
        for entry in self.out_mem.log:
            if base <= entry["addr"] < base + (64 << size_log2):
                if len(entry["lines"]) != 1 or entry["lines"][0][2] != (1 << 64) - 1:
                    raise TestFailure(f"completion record write at {entry['addr']:#x} is not one full beat")
                continue
            got[(entry["addr"], tuple(s for _, _, s in entry["lines"]))] += 1
        if got != want:
            extra = got - want
            missing = want - got
            raise TestFailure(f"row bursts differ from the model: extra "
                              f"{[(hex(a), len(s)) for a, s in sorted(extra)][:4]}, missing "
                              f"{[(hex(a), len(s)) for a, s in sorted(missing)][:4]}")

    def check_writes_once(self):
        twice = [a for a, n in self.out_mem.written.items() if n > 1
                 and any(lo <= a < hi for lo, hi in self.output_regions)]
        if twice:
            raise TestFailure(f"{len(twice)} output bytes written twice, first {min(twice):#x}")

    async def drain(self, max_cycles=20000):
        """Wait for STATUS.idle, then check that no read or write is left outstanding."""
        limit = self.cycles.now + max_cycles
        while True:
            status = await self.read(REG_STATUS)
            if status & 2:
                break
            if self.cycles.now > limit or self.cycles.now > self.cycle_budget:
                raise TestFailure(f"watchdog: block not idle after {max_cycles} cycles (STATUS {status:#x})")
            await ClockCycles(self.dut.clk, 20)
        await ClockCycles(self.dut.clk, 10)
        for port in self.read_ports:
            if port.outstanding:
                raise TestFailure(f"{port.name}: {port.outstanding} reads outstanding at idle")
            if port.ar_count != port.r_bursts:
                raise TestFailure(f"{port.name}: {port.ar_count} AR but {port.r_bursts} R bursts")
        if self.out_mem.outstanding:
            raise TestFailure("write responses outstanding at idle")
        self.check_writes_once()
        self.check_errors()

    def raise_deferred(self):
        if self.deferred:
            raise TestFailure("; ".join(self.deferred))

    async def run_jobs(self, specs, ring=0, check_reads=True, defer=False):
        """Post, ring and check a list of descriptors on one ring. With defer, failures of the
        read and burst checks are kept for raise_deferred so that the test can go on."""
        jobs = [self.post(ring, d) for d in specs]
        await self.doorbell(ring)
        records = await self.wait_records(len(jobs))
        for rec in records:
            self.check_record(self.match(rec))
        for job in jobs:
            self.check_rows(job)
        await self.drain()
        if check_reads and not self.resets:
            clean = all(j.result.record.status in (0, 1) for j in self.submitted)
            checks = []
            if all(j.desc.bypass for j in self.submitted):
                checks.append(self.check_feature_reads)
            if clean:
                checks.append(self.check_bursts)
            if clean and not any(j.desc.fence or j.desc.invalidate for j in self.submitted):
                checks.append(self.check_desc_reads)
            problems = []
            for check in checks:
                try:
                    check()
                except TestFailure as failure:
                    problems.append(str(failure))
            if problems and defer:
                self.deferred += problems
            elif problems:
                raise TestFailure("; ".join(problems))
        return jobs


def seed_from_env(default=1):
    return int(os.environ.get("ABX_SEED", default))


async def bring_up(dut, seed=None, budget=200_000, rings=(0,), cpl_log2=6, **kw):
    env = Env(dut, seed=seed_from_env() if seed is None else seed, cycle_budget=budget, **kw)
    await env.start()
    await env.setup_completion(cpl_log2)
    for ring in rings:
        await env.setup_ring(ring, size_log2=5, priority=1)
    return env


def okay_rows(env, job):
    """Rows of a job whose lines were written by bursts answered OKAY (for write errors)."""
    okay = set()
    for entry in env.out_mem.log:
        if entry["resp"] == 0:
            okay.update(a // LINE * LINE for a, _, _ in entry["lines"])
    return rows_in_okay_bursts(job.result, okay)
