import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi.axi_channels import (AxiARBus, AxiARSink, AxiAWBus, AxiAWSink, AxiBBus,
                                        AxiBSource, AxiBTransaction, AxiRBus, AxiRSource,
                                        AxiRTransaction, AxiWBus, AxiWSink)

OKAY = 0
EXOKAY = 1
SLVERR = 2

READ_ATTRIBUTES = ("arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos")
WRITE_ATTRIBUTES = ("awid", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos")


def attributes(transaction, names):
    """Field values of an AR or AW as sampled, a field with X or Z bits as its text."""
    values = []
    for name in names:
        value = getattr(transaction, name)
        values.append(int(value) if value.is_resolvable else str(value))
    return tuple(values)


def pauses(probability, seed, burst=4):
    """Pause generator for a stream channel: random runs of stalled cycles."""
    rng = random.Random(seed)
    while True:
        if probability and rng.random() < probability:
            for _ in range(rng.randint(1, burst)):
                yield True
        else:
            yield False


class Latency:
    def __init__(self, fixed=None, low=1, high=40, seed=0):
        self.fixed = fixed
        self.low = low
        self.high = high
        self.rng = random.Random(seed)

    def draw(self):
        if self.fixed is not None:
            return self.fixed
        return self.rng.randint(self.low, self.high)


class ReadMemory:
    """AXI4 read subordinate over the shared memory image.

    The cocotbext-axi RAM models answer one burst at a time in order, so this model takes
    AR and drives R through their channel interfaces and returns bursts of different IDs
    out of order after a random latency, keeping bursts of one ID in order."""

    def __init__(self, dut, prefix, clock, reset, memory, cycles, latency, seed=0,
                 ar_pause=0.0, r_pause=0.0, check_addr=None):
        self.name = prefix
        self.memory = memory
        self.cycles = cycles
        self.latency = latency
        self.rng = random.Random(seed)
        self.check_addr = check_addr
        self.ar = AxiARSink(AxiARBus.from_prefix(dut, prefix), clock, reset, False)
        self.r = AxiRSource(AxiRBus.from_prefix(dut, prefix), clock, reset, False)
        self.ar.set_pause_generator(pauses(ar_pause, seed * 7 + 1))
        self.r.set_pause_generator(pauses(r_pause, seed * 7 + 2))
        self.ar_pause = ar_pause
        self.seed = seed
        self.holds = 0
        self.width = len(self.r.bus.rdata) // 8
        self.pending = []
        self.ar_count = 0
        self.r_bursts = 0
        self.addresses = Counter()
        self.attributes = Counter()
        self.ids = Counter()
        self.history = []
        self.errors = []
        self.clock = clock
        self.reset = reset
        cocotb.start_soon(self._accept())
        cocotb.start_soon(self._respond())
        cocotb.start_soon(self._watch_r())

    def clear(self):
        self.pending.clear()
        self.r.clear()

    def hold(self, held, odds=None):
        """Hold ARREADY low from the next cycle on, or give AR random pauses again, its own or
        with the given odds."""
        if held:
            self.ar.clear_pause_generator()
            self.ar.pause = True
        else:
            self.holds += 1
            self.ar.pause = False
            odds = self.ar_pause if odds is None else odds
            self.ar.set_pause_generator(pauses(odds, self.seed * 7 + 100 + self.holds))

    @property
    def outstanding(self):
        return len(self.pending) + self.r.count() + (0 if self.r.idle() else 1)

    async def _accept(self):
        while True:
            ar = await self.ar.recv()
            addr = int(ar.araddr)
            beats = int(ar.arlen) + 1
            size = 1 << int(ar.arsize)
            self.ar_count += 1
            self.addresses[addr] += 1
            self.attributes[attributes(ar, READ_ATTRIBUTES)] += 1
            self.ids[int(ar.arid)] += 1
            self.history.append((self.cycles.now, addr, int(ar.arid)))
            if int(ar.arburst) != 1:
                self.errors.append(f"{self.name}: burst type {int(ar.arburst)} at {addr:#x}")
            if self.check_addr is not None:
                problem = self.check_addr(addr, beats * size, beats, size)
                if problem:
                    self.errors.append(f"{self.name}: {problem}")
            due = self.cycles.now + self.latency.draw()
            self.pending.append((due, self.cycles.now, int(ar.arid), addr, beats, size))

    def _pick(self):
        now = self.cycles.now
        oldest = {}
        for entry in self.pending:
            if entry[2] not in oldest:
                oldest[entry[2]] = entry
        ready = [e for e in oldest.values() if e[0] <= now]
        if not ready:
            return None
        if self.latency.fixed is not None:
            return min(ready, key=lambda e: (e[0], e[1]))
        return self.rng.choice(ready)

    async def _respond(self):
        while True:
            await RisingEdge(self.clock)
            if self.r.count() >= 2 or not self.pending:
                continue
            entry = self._pick()
            if entry is None:
                continue
            self.pending.remove(entry)
            _, _, rid, addr, beats, size = entry
            for beat in range(beats):
                a = addr + beat * size
                lane = a % self.width
                base = a - lane
                fails = self.memory.read_fails(a, size)
                data = self.memory.read(base, self.width)
                self.r.send_nowait(AxiRTransaction(
                    rid=rid, rdata=int.from_bytes(data, "little"), rresp=SLVERR if fails else OKAY,
                    rlast=int(beat == beats - 1)))

    async def _watch_r(self):
        sink = self.r.bus
        while True:
            await RisingEdge(self.clock)
            if str(sink.rvalid.value) == "1" and str(sink.rready.value) == "1" and str(sink.rlast.value) == "1":
                self.r_bursts += 1


class WriteMemory:
    """AXI4 write subordinate: strobed writes into the shared image, an error response
    (fault_resp, SLVERR unless set) on fault lines, B responses after a random latency;
    every burst is logged for the monitors."""

    def __init__(self, dut, prefix, clock, reset, memory, cycles, latency, seed=0,
                 aw_pause=0.0, w_pause=0.0, b_pause=0.0):
        self.name = prefix
        self.memory = memory
        self.cycles = cycles
        self.latency = latency
        self.aw = AxiAWSink(AxiAWBus.from_prefix(dut, prefix), clock, reset, False)
        self.w = AxiWSink(AxiWBus.from_prefix(dut, prefix), clock, reset, False)
        self.b = AxiBSource(AxiBBus.from_prefix(dut, prefix), clock, reset, False)
        self.aw.set_pause_generator(pauses(aw_pause, seed * 7 + 3))
        self.w.set_pause_generator(pauses(w_pause, seed * 7 + 4))
        self.b.set_pause_generator(pauses(b_pause, seed * 7 + 5))
        self.width = len(self.w.bus.wdata) // 8
        self.fault_resp = SLVERR
        self.log = []
        self.attributes = Counter()
        self.written = Counter()
        self.pending_b = deque()
        self.answered = deque()
        self.aw_starts = []
        self.accepted = 0
        self.errors = []
        self.clock = clock
        self.accept_task = cocotb.start_soon(self._accept())
        cocotb.start_soon(self._respond())
        cocotb.start_soon(self._watch())

    def clear(self):
        # a burst cut by the reset must not take the W beats of the next one
        self.accept_task.cancel()
        self.accept_task = cocotb.start_soon(self._accept())
        self.pending_b.clear()
        self.answered.clear()
        self.aw_starts.clear()
        self.accepted = 0
        self.b.clear()

    @property
    def outstanding(self):
        return len(self.pending_b) + self.b.count() + (0 if self.b.idle() else 1)

    def started(self, entry):
        """Cycle in which AWVALID of the burst was first seen high."""
        return self.aw_starts[entry["seq"]]

    async def _accept(self):
        while True:
            aw = await self.aw.recv()
            seq = self.accepted
            self.accepted += 1
            addr = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            size = 1 << int(aw.awsize)
            self.attributes[attributes(aw, WRITE_ATTRIBUTES)] += 1
            if size != self.width or addr % self.width or beats > 16 or int(aw.awid) != 0:
                self.errors.append(f"{self.name}: burst at {addr:#x} breaks the port rules "
                                   f"(AWID {int(aw.awid)}, {beats} beats of {size} bytes)")
            if addr // 4096 != (addr + beats * size - 1) // 4096:
                self.errors.append(f"{self.name}: burst at {addr:#x} crosses 4 KB")
            lines = []
            fails = False
            for beat in range(beats):
                w = await self.w.recv()
                a = addr + beat * size
                last = int(w.wlast)
                if last != (beat == beats - 1):
                    self.errors.append(f"{self.name}: WLAST wrong at beat {beat} of {addr:#x}")
                lines.append((a, int(w.wdata).to_bytes(self.width, "little"), int(w.wstrb)))
                fails |= a // 64 * 64 in self.memory.write_fault_lines
            if not fails:
                for a, data, strobe in lines:
                    for i in range(self.width):
                        if strobe >> i & 1:
                            self.memory.data[a + i - self.memory.base] = data[i]
            for a, _, strobe in lines:
                for i in range(self.width):
                    if strobe >> i & 1:
                        self.written[a + i] += 1
            entry = {"id": int(aw.awid), "addr": addr, "lines": lines, "resp": self.fault_resp if fails else OKAY,
                     "seq": seq}
            self.log.append(entry)
            self.pending_b.append((self.cycles.now + self.latency.draw(), entry))

    async def _respond(self):
        while True:
            await RisingEdge(self.clock)
            if self.pending_b and self.pending_b[0][0] <= self.cycles.now:
                _, entry = self.pending_b.popleft()
                self.answered.append(entry)
                self.b.send_nowait(AxiBTransaction(bid=entry["id"], bresp=entry["resp"]))

    async def _watch(self):
        # AW start is the first cycle of AWVALID, B answer the cycle of the B handshake
        bus_aw, bus_b = self.aw.bus, self.b.bus
        since = None
        while True:
            await RisingEdge(self.clock)
            if str(bus_aw.awvalid.value) == "1":
                if since is None:
                    since = self.cycles.now
                if str(bus_aw.awready.value) == "1":
                    self.aw_starts.append(since)
                    since = None
            else:
                since = None
            if str(bus_b.bvalid.value) == "1" and str(bus_b.bready.value) == "1" and self.answered:
                self.answered.popleft()["answered"] = self.cycles.now


class CycleCounter:
    def __init__(self, clock):
        self.now = 0
        self.clock = clock
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            self.now += 1


class ReadyMonitor:
    """RREADY (and BREADY) of a manager port must never fall while the block is out of reset."""

    def __init__(self, signal, reset, errors):
        self.signal = signal
        self.reset = reset
        self.errors = errors
        cocotb.start_soon(self._run())

    async def _run(self):
        # the state before the first reset is random and not checked
        if str(self.reset.value) != "0":
            await FallingEdge(self.reset)
        while True:
            await FallingEdge(self.signal)
            if str(self.reset.value) == "1":
                self.errors.append(f"{self.signal._name} fell out of reset")


class ResetMonitor:
    """No ready or valid output of the block may be high while rst_n is low."""

    def __init__(self, dut, clock, errors):
        self.dut = dut
        self.clock = clock
        self.errors = errors
        self.outputs = [getattr(dut, n) for n in (
            "s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
            "m_axi_desc_arvalid", "m_axi_desc_rready", "m_axi_feat0_arvalid", "m_axi_feat0_rready",
            "m_axi_feat1_arvalid", "m_axi_feat1_rready", "m_axi_out_awvalid", "m_axi_out_wvalid",
            "m_axi_out_bready")]
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.rst_n)
            await FallingEdge(self.clock)
            while str(self.dut.rst_n.value) == "0":
                for signal in self.outputs:
                    if str(signal.value) == "1":
                        self.errors.append(f"{signal._name} high in reset")
                await FallingEdge(self.clock)
