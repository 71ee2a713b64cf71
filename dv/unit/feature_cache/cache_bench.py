"""Bench for the feature cache: a memory and feature-port model, a request
driver and a checker of which reorder entry receives which line."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

LANES = 4
BANKS = 8
PORTS = 2
ROB_ENTRIES = 1024
TARGETS = 8
MSHRS = 8
DEST_W = 11
MSHR_FLAG = 1 << (DEST_W - 1)
LINE_MASK = (1 << 512) - 1


def line_data(line, version):
    """Contents of a memory line, a function of its address and the memory version."""
    return random.Random(line * 1000003 + version * 7919 + 17).getrandbits(512)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def field_of(signal, index, width):
    """One field of a flattened vector; fields of idle lanes may be unknown."""
    bits = str(signal.value)
    text = bits[len(bits) - (index + 1) * width:len(bits) - index * width]
    if not set(text) <= {"0", "1"}:
        raise AssertionError(f"{signal._name} field {index} is not known: {text[:16]}...")
    return int(text, 2)


class Read:
    def __init__(self, port, dest, line, due, err, issued):
        self.port = port
        self.dest = dest
        self.line = line
        self.due = due
        self.err = err
        self.issued = issued

    @property
    def to_mshr(self):
        return bool(self.dest & MSHR_FLAG)


class CacheBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.version = 0
        self.failures = []

        # knobs
        self.latency = (3, 40)
        self.err_rate = 0.0
        self.port_ready_rate = 1.0
        self.rob_ready_rate = 1.0
        self.ids_per_port = 64
        self.port_ready = [1.0, 1.0]
        self.port1_active = 1
        self.port1_enable = None
        self.hold_lines = set()
        self.force_err = {}
        self.inval_pulse = False

        # request side
        self.free_entries = deque(range(ROB_ENTRIES))
        self.lane_queue = [deque() for _ in range(LANES)]
        self.inflight = {}
        self.accepted = 0
        self.accept_log = []

        # port side
        self.outstanding = [[] for _ in range(PORTS)]
        self.mshr_reads = 0
        self.nonalloc_reads = 0
        self.read_log = []
        self.errored_fills = {}
        self.poisoned = {}
        self.presented = [None, None]
        self.switch_log = []

        # results
        self.delivered = []
        self.events = dict(lookup=0, hit=0, miss=0, merge=0, bypass=0)
        self.inval_done_log = []

    # ------------------------------------------------------------------
    async def start(self, clock=True):
        dut = self.dut
        dut.rst_ni.value = 0
        self._drive_idle()
        if clock:
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for _ in range(5):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        self.cache_kb = int(dut.cache_kb_o.value)
        self.feat_ports = int(dut.feat_ports_o.value)
        self.set_bits = (self.cache_kb * 2).bit_length() - 1

    def _drive_idle(self):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_addr_i.value = 0
        dut.req_entry_i.value = 0
        dut.fill_req_ready_i.value = 0
        dut.fill_rsp_valid_i.value = 0
        dut.fill_rsp_dest_i.value = 0
        dut.fill_rsp_data_i.value = 0
        dut.fill_rsp_err_i.value = 0
        dut.rob_wr_ready_i.value = 0
        dut.port1_active_i.value = 1
        dut.port1_enable_i.value = 1
        dut.inval_req_i.value = 0

    def fail(self, text):
        if len(self.failures) < 50:
            self.failures.append(f"cycle {self.cycle}: {text}")

    # ------------------------------------------------------------------
    def make_line(self, bank, set_index, tag):
        return (tag << (self.set_bits + 3)) | (set_index << 3) | bank

    def use_port1(self):
        return self.feat_ports > 1 and self.port1_active

    def submit(self, line, lane=None):
        if not self.free_entries:
            raise RuntimeError("testbench ran out of reorder entries")
        entry = self.free_entries.popleft()
        if lane is None:
            lane = min(range(LANES), key=lambda c: len(self.lane_queue[c]))
        self.lane_queue[lane].append((line, entry))
        return entry

    def pending(self):
        return (any(self.lane_queue) or self.inflight
                or any(self.outstanding[p] for p in range(PORTS)))

    # ------------------------------------------------------------------
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1

        # requests
        valid = 0
        addr = 0
        entry = 0
        for c in range(LANES):
            if self.lane_queue[c]:
                line, ent = self.lane_queue[c][0]
                valid |= 1 << c
                addr |= (line << 6) << (48 * c)
                entry |= ent << (10 * c)
        dut.req_valid_i.value = valid
        dut.req_addr_i.value = addr
        dut.req_entry_i.value = entry

        # port returns: one due read per port, in any order
        rsp_valid = 0
        rsp_dest = 0
        rsp_data = 0
        rsp_err = 0
        port_bank = set()
        returned = []
        for p in range(PORTS):
            due = [r for r in self.outstanding[p]
                   if r.due <= self.cycle and r.line not in self.hold_lines]
            if not due:
                continue
            read = self.rng.choice(due)
            self.outstanding[p].remove(read)
            data = self.rng.getrandbits(512) if read.err else line_data(read.line, self.version)
            if read.to_mshr:
                rsp_valid |= 1 << p
                rsp_dest |= read.dest << (DEST_W * p)
                rsp_data |= data << (512 * p)
                rsp_err |= int(read.err) << p
                if read.err:
                    self.errored_fills.setdefault(read.line, []).append(self.cycle)
            else:
                port_bank.add(read.dest & 7)
                returned.append((read, data))
        dut.fill_rsp_valid_i.value = rsp_valid
        dut.fill_rsp_dest_i.value = rsp_dest
        dut.fill_rsp_data_i.value = rsp_data
        dut.fill_rsp_err_i.value = rsp_err

        # feature port acceptance
        ready = 0
        for p in range(PORTS):
            if len(self.outstanding[p]) < self.ids_per_port and \
                    self.rng.random() < self.port_ready_rate * self.port_ready[p]:
                ready |= 1 << p
        dut.fill_req_ready_i.value = ready

        # reorder banks: a port write takes its bank
        rob_ready = 0
        for b in range(BANKS):
            if b not in port_bank and self.rng.random() < self.rob_ready_rate:
                rob_ready |= 1 << b
        dut.rob_wr_ready_i.value = rob_ready
        dut.port1_active_i.value = self.port1_active
        enable = self.port1_active if self.port1_enable is None else self.port1_enable
        dut.port1_enable_i.value = int(enable)
        drain = self.feat_ports > 1 and enable != self.port1_active
        dut.inval_req_i.value = int(self.inval_pulse)
        self.inval_pulse = False

        await ReadOnly()

        for read, data in returned:
            self._deliver(read.dest & (ROB_ENTRIES - 1), data, read.err, "port", read)

        # accepted requests
        req_ready = int(dut.req_ready_o.value)
        for c in range(LANES):
            if (valid >> c) & 1 and (req_ready >> c) & 1:
                line, ent = self.lane_queue[c].popleft()
                self.inflight[ent] = (line, self.cycle)
                self.accepted += 1
                self.accept_log.append((self.cycle, line, ent))

        # drain point: nothing outstanding on the giving port and no read presented to it
        giving = int(self.port1_active)
        drained = drain and not self.outstanding[giving] and \
            not (int(dut.rd_busy_o.value) >> giving) & 1

        # reads issued; a read presented and not taken must stay as it is
        fill_valid = int(dut.fill_req_valid_o.value)
        for p in range(PORTS):
            shown = None
            if (fill_valid >> p) & 1:
                shown = (field_of(dut.fill_req_addr_o, p, 48),
                         field_of(dut.fill_req_dest_o, p, DEST_W))
                if p == 1 and not self.use_port1():
                    self.fail("read presented on port 1 while it is inactive")
            if self.presented[p] is not None and shown != self.presented[p]:
                self.fail(f"read {self.presented[p]} on port {p} withdrawn or changed "
                          f"before it was taken, now {shown}")
            self.presented[p] = shown if shown is not None and not (ready >> p) & 1 else None
            if shown is not None and (ready >> p) & 1:
                self._issue(p, *shown)
        if drained:
            self.port1_active = int(not self.port1_active)
            self.switch_log.append(self.cycle)

        # reorder writes
        wr_valid = int(dut.rob_wr_valid_o.value)
        if wr_valid & rob_ready:
            for b in range(BANKS):
                if (wr_valid >> b) & (rob_ready >> b) & 1:
                    ent = field_of(dut.rob_wr_entry_o, b, 10)
                    if ent & 7 != b:
                        self.fail(f"entry {ent} written through reorder bank {b}")
                    self._deliver(ent, field_of(dut.rob_wr_data_o, b, 512),
                                  field_of(dut.rob_wr_err_o, b, 1), "cache", None)

        # counters
        self.events["lookup"] += int(dut.ev_lookup_o.value)
        self.events["hit"] += int(dut.ev_hit_o.value)
        self.events["miss"] += int(dut.ev_miss_o.value)
        self.events["merge"] += int(dut.ev_merge_o.value)
        self.events["bypass"] += int(dut.ev_bypass_o.value)
        self.inval_done_log.append(int(dut.inval_done_o.value))

    def _issue(self, port, addr, dest):
        if addr & 63:
            self.fail(f"read address {addr:#x} not line aligned")
        line = addr >> 6
        if not any(line == l for l, _ in self.inflight.values()):
            self.fail(f"read of line {line:#x} that no request in flight names")
        if dest & MSHR_FLAG:
            bank = (dest >> 3) & 7
            if bank != line & 7:
                self.fail(f"fill of line {line:#x} for bank {bank}")
            want = bank & 1 if self.use_port1() else 0
            self.mshr_reads += 1
        else:
            ent = dest & (ROB_ENTRIES - 1)
            if ent not in self.inflight:
                self.fail(f"non-allocating read for entry {ent} not in flight")
            elif self.inflight[ent][0] != line:
                self.fail(f"non-allocating read of line {line:#x} for entry {ent} of another line")
            want = ent & 1 if self.use_port1() else 0
            self.nonalloc_reads += 1
        if port != want:
            self.fail(f"read with dest {dest:#x} on port {port}, expected port {want}")
        err = self.rng.random() < self.err_rate
        if self.force_err.get(line, 0) > 0:
            self.force_err[line] -= 1
            err = True
        lo, hi = self.latency
        read = Read(port, dest, line, self.cycle + self.rng.randint(lo, hi), err, self.cycle)
        self.outstanding[port].append(read)
        self.read_log.append(read)

    def _deliver(self, ent, data, err, source, read):
        if ent not in self.inflight:
            self.fail(f"entry {ent} written by {source} but not waiting")
            return
        line, accepted = self.inflight.pop(ent)
        self.free_entries.append(ent)
        self.delivered.append((self.cycle, ent, line, bool(err), source))
        if source == "port":
            if bool(err) != read.err:
                self.fail(f"entry {ent}: port error flag {err}, read error {read.err}")
            elif not err and data != line_data(line, self.version):
                self.fail(f"entry {ent}: wrong data from its own read")
            return
        if err:
            # poison only from an errored fill of this line that returned after the request was near
            fills = [t for t in self.errored_fills.get(line, [])
                     if accepted - 256 <= t <= self.cycle]
            if not fills:
                self.fail(f"entry {ent} (line {line:#x}) poisoned with no errored fill of its line")
            self.poisoned[line] = self.poisoned.get(line, 0) + 1
        elif data != line_data(line, self.version):
            self.fail(f"entry {ent} (line {line:#x}) received the wrong line")

    # ------------------------------------------------------------------
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.pending():
                break
            await self.step()
        else:
            self.fail("requests still in flight after the drain limit: "
                      f"{len(self.inflight)} entries, queues {[len(q) for q in self.lane_queue]}, "
                      f"reads {[len(o) for o in self.outstanding]}")
        # let the counters and the output queues settle
        await self.run(20)

    def check_counters(self):
        ev = self.events
        if ev["lookup"] != self.accepted:
            self.fail(f"lookup count {ev['lookup']} != accepted requests {self.accepted}")
        total = ev["hit"] + ev["miss"] + ev["merge"] + ev["bypass"]
        if ev["lookup"] != total:
            self.fail(f"lookups {ev['lookup']} != hits + misses + merges + non-allocating {total}")
        if ev["miss"] != self.mshr_reads:
            self.fail(f"miss count {ev['miss']} != MSHR fill reads {self.mshr_reads}")
        if ev["bypass"] != self.nonalloc_reads:
            self.fail(f"bypass count {ev['bypass']} != non-allocating reads {self.nonalloc_reads}")
        for line, count in self.poisoned.items():
            if count > TARGETS * len(self.errored_fills.get(line, [])):
                self.fail(f"line {line:#x}: {count} poisoned entries from "
                          f"{len(self.errored_fills.get(line, []))} errored fills")

    def reads_of(self, line, to_mshr=None, since=0):
        return [r for r in self.read_log if r.line == line and r.issued >= since
                and (to_mshr is None or r.to_mshr == to_mshr)]

    def result_of(self, ent_line_cycle_filter):
        return [d for d in self.delivered if ent_line_cycle_filter(d)]

    def finish(self):
        self.check_counters()
        assert not self.failures, "\n".join(self.failures)
