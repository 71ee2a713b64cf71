import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from abx_model import Memory, run_job
from abx_model.desc import LINE

from .env import FILL, MEM_BASE, MEM_SIZE, TestFailure


async def poll(env, addr, done, limit, what):
    """Read a register until done(value) holds, within limit cycles."""
    end = env.cycles.now + limit
    while True:
        value = await env.read(addr)
        if done(value):
            return value
        if env.cycles.now > end:
            raise TestFailure(f"{what} not seen within {limit} cycles (last {value:#x})")
        await ClockCycles(env.dut.clk, 8)


def image_with_rows(env, jobs):
    """Copy of the memory image with the model's rows of jobs written, to predict later readers."""
    image = Memory(MEM_SIZE, MEM_BASE)
    image.data[:] = env.memory.data
    image.read_fault_lines = set(env.memory.read_fault_lines)
    for job in jobs:
        for node, payload in job.result.rows.items():
            image.write(job.result.row_address(node), payload)
    return image


def repredict(job, image):
    reads = job.result.slot_reads
    job.result = run_job(image, job.desc, job.ring, job.index)
    job.result.slot_reads = reads
    return job


def output_table(env, rows, stride=LINE):
    """Line-aligned output region that a later job can gather from as its feature table."""
    base = env.alloc.take(rows * stride, LINE)
    env.memory.write(base, bytes([FILL]) * (rows * stride))
    env.output_regions.append((base, base + rows * stride))
    return base


def read_from(env, desc, base, rows, stride=LINE):
    """Point a descriptor at a table that another job writes."""
    env.tables.append((base, base + rows * stride))
    return desc.copy(feat_base=base, feat_rows=rows, feat_stride=stride,
                     feat_lines=(rows * stride + LINE - 1) // LINE)


def record_answer(env, slot):
    """Cycle of the B handshake of the completion record written to slot."""
    base, size_log2 = env.cpl
    addr = base + LINE * (slot % (1 << size_log2))
    answers = [e["answered"] for e in env.out_mem.log if e["addr"] == addr and "answered" in e]
    if not answers:
        raise TestFailure(f"no answered record write seen at slot {slot}")
    return answers[-1]


def reads_of(port, lines):
    """(cycle, address) of the AR handshakes on a read port that hit the given lines."""
    lines = set(lines)
    return [(cycle, addr) for cycle, addr, _ in port.history if addr in lines]


def feature_reads(env, lines):
    return sorted(reads_of(env.feat_mem[0], lines) + reads_of(env.feat_mem[1], lines))


class ArStarts:
    """First cycle of ARVALID for every AR accepted on one port, as the port rules are
    stated from the cycle a request is presented rather than accepted. An AR that is
    withdrawn or changes its address before it is accepted is logged in errors."""

    def __init__(self, env, prefix):
        self.env = env
        self.name = prefix
        self.valid = getattr(env.dut, f"{prefix}_arvalid")
        self.ready = getattr(env.dut, f"{prefix}_arready")
        self.addr = getattr(env.dut, f"{prefix}_araddr")
        self.starts = []
        self.accepted = []
        self.errors = []
        cocotb.start_soon(self._run())

    async def _run(self):
        since = None
        held = None
        while True:
            await RisingEdge(self.env.dut.clk)
            if str(self.env.dut.rst_n.value) != "1":
                since = held = None
                continue
            if str(self.valid.value) == "1":
                addr = int(self.addr.value)
                if held is not None and addr != held:
                    self.errors.append(f"{self.name}: AR address changed from {held:#x} to "
                                       f"{addr:#x} before acceptance at cycle {self.env.cycles.now}")
                if since is None:
                    since = self.env.cycles.now
                if str(self.ready.value) == "1":
                    self.starts.append(since)
                    self.accepted.append(self.env.cycles.now)
                    since = held = None
                else:
                    held = addr
            else:
                if held is not None:
                    self.errors.append(f"{self.name}: AR of {held:#x} withdrawn before acceptance "
                                       f"at cycle {self.env.cycles.now}")
                since = held = None

    def between(self, first, last):
        return [c for c in self.starts if first < c < last]

    def transfers(self, first, last):
        """AR handshakes in the cycles first to last, both included."""
        return [c for c in self.accepted if first <= c <= last]

    def check(self):
        if self.errors:
            raise TestFailure("; ".join(self.errors[:6]))


class ReadArrivals:
    """Cycle of the last R beat of every read on one port, by address. Bursts of one ID
    return in order, so the n-th last beat of an ID answers its n-th AR."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.bus = port.r.bus
        self.matched = {}
        self.arrived = {}
        cocotb.start_soon(self._run())

    def _answer(self, rid):
        start = self.matched.get(rid, 0)
        for i in range(start, len(self.port.history)):
            _, addr, arid = self.port.history[i]
            if arid == rid:
                self.matched[rid] = i + 1
                return addr
        return None

    async def _run(self):
        bus = self.bus
        while True:
            await RisingEdge(self.env.dut.clk)
            if (str(bus.rvalid.value) == "1" and str(bus.rready.value) == "1"
                    and str(bus.rlast.value) == "1"):
                addr = self._answer(int(bus.rid.value))
                if addr is None:
                    self.port.errors.append(f"{self.port.name}: last beat of ID {int(bus.rid.value)} "
                                            "answers no request")
                else:
                    self.arrived.setdefault(addr, self.env.cycles.now)


async def first_bvalid(env):
    """Cycle in which BVALID of the register port is next seen high."""
    while True:
        await RisingEdge(env.dut.clk)
        if str(env.dut.s_axil_bvalid.value) == "1":
            return env.cycles.now
