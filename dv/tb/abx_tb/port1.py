import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from .env import REG_CTRL, REG_STATUS, TestFailure


def high(signal):
    return str(signal.value) == "1"


class PortWatch:
    """Register-port and feature-port events, all sampled by one coroutine on its own cycle
    count, so that a BVALID and an AR handshake of the same edge get the same number."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.lite = {name: (getattr(dut, f"s_axil_{name}valid"), getattr(dut, f"s_axil_{name}ready"))
                     for name in ("aw", "w", "b")}
        self.feat = [{name: getattr(dut, f"m_axi_feat{p}_{name}")
                      for name in ("arvalid", "arready", "rvalid", "rready", "rlast")}
                     for p in (0, 1)]
        self.cycle = 0
        self.aw = []
        self.w = []
        self.b_first = []
        self.ar = ([], [])
        self.presented = ([], [])
        self.r = ([], [])
        self.armed = None
        self.actions = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        b_waiting = False
        since = [None, None]
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            now = self.cycle
            if str(dut.rst_n.value) != "1":
                b_waiting = False
                since = [None, None]
                continue

            # register port
            aw_valid, aw_ready = self.lite["aw"]
            w_valid, w_ready = self.lite["w"]
            b_valid, b_ready = self.lite["b"]
            if high(aw_valid) and high(aw_ready):
                self.aw.append(now)
            if high(w_valid) and high(w_ready):
                self.w.append(now)
            if high(b_valid):
                if not b_waiting:
                    self.b_first.append(now)
                b_waiting = not high(b_ready)
            else:
                b_waiting = False

            # feature ports
            for port, sig in enumerate(self.feat):
                if high(sig["arvalid"]):
                    if since[port] is None:
                        since[port] = now
                    if high(sig["arready"]):
                        self.ar[port].append(now)
                        self.presented[port].append(since[port])
                        since[port] = None
                else:
                    since[port] = None
                if high(sig["rvalid"]) and high(sig["rready"]) and high(sig["rlast"]):
                    self.r[port].append(now)

            # actions tied to the next register write handshake
            if self.armed is not None:
                offset, action, aw_seen, w_seen = self.armed
                if len(self.aw) > aw_seen and len(self.w) > w_seen:
                    self.armed = None
                    self.actions.append((max(self.aw[aw_seen], self.w[w_seen]) + offset, action))
            due = [a for a in self.actions if a[0] <= now]
            for entry in due:
                self.actions.remove(entry)
                entry[1]()

    def arm(self, offset, action):
        """Run action offset cycles after the edge at which the next register write has
        completed both its AW and W handshakes."""
        self.armed = (offset, action, len(self.aw), len(self.w))

    def write_cycles(self, mark):
        """Handshake edge (the later of AW and W) and first BVALID edge of the first write
        after cycle mark."""
        aw = next((c for c in self.aw if c > mark), None)
        w = next((c for c in self.w if c > mark), None)
        if aw is None or w is None:
            raise TestFailure(f"register write after cycle {mark} has no AW or W handshake")
        handshake = max(aw, w)
        b = next((c for c in self.b_first if c >= handshake), None)
        if b is None:
            raise TestFailure(f"register write with handshake at cycle {handshake} has no BVALID")
        return handshake, b

    @staticmethod
    def within(cycles, first, last=None):
        return [c for c in cycles if c >= first and (last is None or c <= last)]


async def write_ctrl(env, watch, value):
    """Write CTRL and return the handshake and first BVALID cycles on the watch's count."""
    mark = watch.cycle
    await env.write(REG_CTRL, value)
    return watch.write_cycles(mark)


async def wait_status(env, enable, limit):
    """Poll STATUS until port1_active equals enable, within limit cycles."""
    end = env.cycles.now + limit
    while True:
        status = await env.read(REG_STATUS)
        if (status & 1) == enable:
            return
        if env.cycles.now > end:
            raise TestFailure(f"STATUS.port1_active not {enable} within {limit} cycles "
                              f"(STATUS {status:#x})")
        await ClockCycles(env.dut.clk, 4)


async def wait_presented(env, port, settle, limit):
    """Wait until a read is presented on the port's AR and settle cycles have passed."""
    valid = getattr(env.dut, f"m_axi_feat{port}_arvalid")
    start = env.cycles.now
    while True:
        await ClockCycles(env.dut.clk, 4)
        if high(valid) and env.cycles.now - start >= settle:
            return
        if env.cycles.now - start > limit:
            raise TestFailure(f"stimulus: no read presented on feature port {port} within "
                              f"{limit} cycles of holding its ARREADY low")
