import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

ADDR_W = 48


class Bench:
    """Clients and an AXI subordinate with random delays and interleaved bursts."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.data_w = int(dut.DataW.value)
        self.id_w = int(dut.IdW.value)
        self.ids = int(dut.NumIds.value)
        self.clients = int(dut.NumClients.value)
        self.dest_w = int(dut.DestW.value)
        self.beats = int(dut.BeatsPerReq.value)
        self.cycle = 0

        self.held = [None] * self.clients
        self.accepted = deque()
        self.bursts = {}
        self.expected = deque()
        self.delivered = 0
        self.requested = 0
        self.taken_by = [0] * self.clients
        self.requesters = set(range(self.clients))
        self.ar_count = 0

        self.req_rate = 0.7
        self.ar_ready_rate = 0.7
        self.r_rate = 0.7
        self.err_rate = 0.05

    def drive(self):
        dut = self.dut
        rng = self.rng
        valid = 0
        addr = 0
        dest = 0
        for client in range(self.clients):
            if (self.held[client] is None and client in self.requesters
                    and rng.random() < self.req_rate):
                line = rng.getrandbits(ADDR_W) & ~0x3F
                self.held[client] = (line, rng.getrandbits(self.dest_w))
            if self.held[client] is not None:
                valid |= 1 << client
                addr |= self.held[client][0] << (client * ADDR_W)
                dest |= self.held[client][1] << (client * self.dest_w)
        dut.req_valid_i.value = valid
        dut.req_addr_i.value = addr
        dut.req_dest_i.value = dest
        dut.m_axi_arready_i.value = int(rng.random() < self.ar_ready_rate)

        # any outstanding burst may send its next beat
        self.beat = None
        dut.m_axi_rvalid_i.value = 0
        if self.bursts and rng.random() < self.r_rate:
            ident = rng.choice(list(self.bursts))
            burst = self.bursts[ident]
            index = burst["sent"]
            data = rng.getrandbits(self.data_w)
            err = rng.random() < self.err_rate
            resp = rng.choice([2, 3]) if err else 0
            last = index == self.beats - 1
            dut.m_axi_rvalid_i.value = 1
            dut.m_axi_rid_i.value = ident
            dut.m_axi_rdata_i.value = data
            dut.m_axi_rresp_i.value = resp
            dut.m_axi_rlast_i.value = int(last)
            self.beat = (ident, burst, index, data, err, last)
        else:
            dut.m_axi_rid_i.value = rng.getrandbits(self.id_w)
            dut.m_axi_rlast_i.value = 0
            dut.m_axi_rresp_i.value = 0

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        busy = bool(self.bursts or self.accepted)
        ready = int(dut.req_ready_o.value)
        assert bin(ready).count("1") <= 1, f"cycle {cycle}: two clients ready"
        taken = ready & int(dut.req_valid_i.value)
        for client in range(self.clients):
            if taken >> client & 1:
                self.accepted.append((client, *self.held[client]))
                self.held[client] = None
                self.requested += 1
                self.taken_by[client] += 1

        assert int(dut.m_axi_rready_o.value) == 1, f"cycle {cycle}: RREADY low"

        # address channel
        if int(dut.m_axi_arvalid_o.value) and int(dut.m_axi_arready_i.value):
            ident = int(dut.m_axi_arid_o.value)
            assert ident < self.ids, f"cycle {cycle}: ARID {ident} out of range"
            assert ident not in self.bursts, f"cycle {cycle}: ARID {ident} already outstanding"
            # requests leave in the order they were taken
            assert self.accepted, f"cycle {cycle}: AR without a request"
            client, line, dest = self.accepted.popleft()
            assert int(dut.m_axi_araddr_o.value) == line, f"cycle {cycle}: ARADDR"
            assert int(dut.m_axi_arlen_o.value) == self.beats - 1, "ARLEN"
            assert 1 << int(dut.m_axi_arsize_o.value) == self.data_w // 8, "ARSIZE"
            assert int(dut.m_axi_arburst_o.value) == 1, "ARBURST not INCR"
            assert int(dut.m_axi_arlock_o.value) == 0, "ARLOCK"
            self.bursts[ident] = {"client": client, "dest": dest, "sent": 0, "err": False}
            self.ar_count += 1

        # reads taken and not yet on AR, counted at the end of the cycle
        assert len(self.accepted) <= 2, \
            f"cycle {cycle}: {len(self.accepted)} requests taken and not yet on AR"

        # the response of last cycle's beat
        rsp_valid = int(dut.rsp_valid_o.value)
        assert rsp_valid == int(dut.beat_o.value), "beat_o differs from rsp_valid_o"
        if self.expected and self.expected[0][0] == cycle:
            _, client, dest, index, data, err = self.expected.popleft()
            assert rsp_valid, f"cycle {cycle}: no response for the beat of the last cycle"
            assert int(dut.rsp_client_o.value) == client, f"cycle {cycle}: client"
            assert int(dut.rsp_dest_o.value) == dest, f"cycle {cycle}: dest"
            assert int(dut.rsp_data_o.value) == data, f"cycle {cycle}: data"
            assert int(dut.rsp_err_o.value) == err, f"cycle {cycle}: err"
            if self.beats > 1:
                assert int(dut.rsp_beat_o.value) == index, f"cycle {cycle}: beat index"
            self.delivered += 1
        else:
            assert not rsp_valid, f"cycle {cycle}: response without a beat"

        if self.beat is not None:
            ident, burst, index, data, err, last = self.beat
            burst["err"] = burst["err"] or err
            burst["sent"] += 1
            self.expected.append((cycle + 1, burst["client"], burst["dest"], index, data,
                                  int(burst["err"])))
            if last:
                del self.bursts[ident]

        if busy:
            assert not int(dut.idle_o.value), f"cycle {cycle}: idle with reads outstanding"

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1

    async def drain(self):
        self.req_rate = 0.0
        for _ in range(5000):
            if not (self.bursts or self.accepted or self.expected or any(self.held)):
                break
            await self.step()
        for _ in range(3):
            await self.step()
        assert not self.bursts and not self.accepted and not self.expected
        assert int(self.dut.idle_o.value), "not idle after every read returned"


async def reset(dut):
    dut.req_valid_i.value = 0
    dut.req_addr_i.value = 0
    dut.req_dest_i.value = 0
    dut.m_axi_arready_i.value = 0
    dut.m_axi_rvalid_i.value = 0
    dut.m_axi_rid_i.value = 0
    dut.m_axi_rdata_i.value = 0
    dut.m_axi_rresp_i.value = 0
    dut.m_axi_rlast_i.value = 0
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_traffic(dut):
    """Every request issued once, every beat routed to its client and destination."""
    await reset(dut)
    bench = Bench(dut, seed=3)
    phases = [(0.7, 0.7, 0.7), (1.0, 0.2, 0.9), (1.0, 1.0, 0.2), (0.3, 1.0, 1.0),
              (1.0, 1.0, 1.0)]
    for req_rate, ar_rate, r_rate in phases:
        bench.req_rate, bench.ar_ready_rate, bench.r_rate = req_rate, ar_rate, r_rate
        for _ in range(2000):
            await bench.step()
    await bench.drain()
    assert bench.ar_count == bench.requested
    assert bench.delivered == bench.requested * bench.beats
    assert bench.requested > 2000


@cocotb.test()
async def issue_rate(dut):
    """All clients busy, memory always ready: one AR per cycle."""
    await reset(dut)
    bench = Bench(dut, seed=4)
    bench.req_rate = bench.ar_ready_rate = bench.r_rate = 1.0
    bench.err_rate = 0.0
    for _ in range(50):
        await bench.step()
    start, count = bench.cycle, bench.ar_count
    for _ in range(1000):
        await bench.step()
    rate = (bench.ar_count - count) / (bench.cycle - start)
    dut._log.info(f"{rate:.3f} AR per cycle")
    # with single-beat reads the ids recycle at the R rate, with two beats at half of it
    assert rate >= (0.95 if bench.beats == 1 else 0.47), f"{rate:.3f} AR per cycle"
    await bench.drain()


@cocotb.test()
async def lone_and_shared_rate(dut):
    """A lone client takes one request per cycle, two clients share that rate."""
    await reset(dut)
    bench = Bench(dut, seed=5)
    bench.req_rate = bench.ar_ready_rate = bench.r_rate = 1.0
    bench.err_rate = 0.0
    floor = 0.95 if bench.beats == 1 else 0.47
    pairs = sorted({tuple(sorted((client, (client + 1) % bench.clients)))
                    for client in range(bench.clients)})
    for requesters in [{client} for client in range(bench.clients)] + [set(p) for p in pairs]:
        bench.requesters = requesters
        for _ in range(50):
            await bench.step()
        before = list(bench.taken_by)
        start = bench.cycle
        for _ in range(1000):
            await bench.step()
        cycles = bench.cycle - start
        rates = [(bench.taken_by[c] - before[c]) / cycles for c in range(bench.clients)]
        dut._log.info(f"clients {sorted(requesters)}: {[f'{r:.3f}' for r in rates]} per cycle")
        total = sum(rates)
        assert total >= floor, f"clients {sorted(requesters)}: {total:.3f} requests per cycle"
        for client in range(bench.clients):
            if client not in requesters:
                assert rates[client] == 0, f"client {client} taken without a request"
            elif len(requesters) == 2:
                share = rates[client] / total
                assert abs(share - 0.5) <= 0.05, \
                    f"client {client}: {share:.3f} of the requests with {sorted(requesters)}"
    await bench.drain()


class Directed:
    """One client and a subordinate that answers only when told to."""

    def __init__(self, dut):
        self.dut = dut
        self.ids = int(dut.NumIds.value)
        self.beats = int(dut.BeatsPerReq.value)
        self.data_w = int(dut.DataW.value)
        self.clients = int(dut.NumClients.value)
        self.rng = random.Random(12)
        self.cycle = 0

    async def tick(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1

    async def request(self, addr, dest, limit=200):
        """Present a request on client 0 and return the cycle it is taken."""
        dut = self.dut
        dut.req_valid_i.value = 1
        dut.req_addr_i.value = addr
        dut.req_dest_i.value = dest
        for _ in range(limit):
            await ReadOnly()
            taken = int(dut.req_ready_o.value) & 1
            await self.tick()
            if taken:
                dut.req_valid_i.value = 0
                return self.cycle - 1
        raise AssertionError(f"request for dest {dest} not taken in {limit} cycles")

    async def next_ar(self, limit=50):
        """Accept the next AR and return (cycle, id, address)."""
        dut = self.dut
        dut.m_axi_arready_i.value = 1
        for _ in range(limit):
            await ReadOnly()
            if int(dut.m_axi_arvalid_o.value):
                found = (self.cycle, int(dut.m_axi_arid_o.value), int(dut.m_axi_araddr_o.value))
                await self.tick()
                dut.m_axi_arready_i.value = 0
                return found
            await self.tick()
        raise AssertionError("no AR")

    async def return_burst(self, ident, dest):
        """Send every beat of one burst on ID ident and check that each beat comes
        out one cycle later for dest."""
        dut = self.dut
        previous = None
        for index in range(self.beats + 1):
            if index < self.beats:
                data = self.rng.getrandbits(self.data_w)
                dut.m_axi_rvalid_i.value = 1
                dut.m_axi_rid_i.value = ident
                dut.m_axi_rdata_i.value = data
                dut.m_axi_rresp_i.value = 0
                dut.m_axi_rlast_i.value = int(index == self.beats - 1)
            else:
                dut.m_axi_rvalid_i.value = 0
                dut.m_axi_rlast_i.value = 0
            await ReadOnly()
            if previous is not None:
                got = int(dut.rsp_dest_o.value)
                assert int(dut.rsp_valid_o.value), f"ID {ident} beat {index - 1}: no response"
                assert got == dest, f"ID {ident} beat {index - 1}: dest {got}, want {dest}"
                assert int(dut.rsp_client_o.value) == 0, "response for another client"
                assert int(dut.rsp_data_o.value) == previous, f"ID {ident}: data"
                assert not int(dut.rsp_err_o.value), f"ID {ident}: error"
            previous = data if index < self.beats else None
            await self.tick()
        return self.cycle - 2


@cocotb.test()
async def id_reissued_at_once(dut):
    """C12: a returned ID reissued at once to a new destination.

    Every ID is taken, one is returned and a waiting request takes it in the
    cycles that follow. A return on that ID right after the new AR must land at
    the new destination, not at the one of the earlier read.
    """
    await reset(dut)
    bench = Directed(dut)
    owner = {}
    for n in range(bench.ids):
        await bench.request(0x1000 + 64 * n, n)
        _, ident, addr = await bench.next_ar()
        assert addr == 0x1000 + 64 * n, f"AR address for request {n}"
        assert ident not in owner, f"ID {ident} issued twice"
        owner[ident] = n
    assert sorted(owner) == list(range(bench.ids))

    # every ID is in use, so the next request waits
    fresh_dest = bench.ids
    dut.req_valid_i.value = 1
    dut.req_addr_i.value = 0x9000
    dut.req_dest_i.value = fresh_dest
    for _ in range(5):
        await ReadOnly()
        assert not int(dut.req_ready_o.value), "request taken with no ID free"
        await bench.tick()

    victim = bench.ids // 2
    last_beat = await bench.return_burst(victim, owner[victim])

    # the waiting request takes the returned ID within a few cycles of RLAST
    dut.m_axi_arready_i.value = 1
    for _ in range(10):
        await ReadOnly()
        if int(dut.req_ready_o.value) & 1:
            break
        await bench.tick()
    else:
        raise AssertionError("waiting request not taken after the ID returned")
    taken = bench.cycle
    await bench.tick()
    dut.req_valid_i.value = 0
    ar_cycle, ident, addr = await bench.next_ar()
    assert ident == victim, f"reissued ID {ident}, want {victim}"
    assert addr == 0x9000
    assert taken - last_beat <= 3, f"ID reissued {taken - last_beat} cycles after RLAST"
    dut._log.info("ID %d returned at cycle %d, taken again at %d, AR at %d", victim, last_beat,
                  taken, ar_cycle)

    # the second return on the ID goes to the new destination
    await bench.return_burst(victim, fresh_dest)

    # the others still reach their own destinations
    for ident in sorted(owner):
        if ident == victim:
            continue
        await bench.return_burst(ident, owner[ident])
    for _ in range(3):
        await bench.tick()
    await ReadOnly()
    assert int(dut.idle_o.value), "not idle after every read returned"


@cocotb.test()
async def ready_before_valid(dut):
    """req_ready_o follows the manager's own room, never req_valid_i."""
    await reset(dut)
    bench = Directed(dut)
    await ReadOnly()
    assert int(dut.req_ready_o.value) == 1, "client 0 not offered ready with nothing requested"
    await bench.tick()

    # with AR stalled, client 0 fills the address queue, presenting a request
    # only once ready is seen high
    sent = 0
    while sent < 8:
        await ReadOnly()
        if not int(dut.req_ready_o.value) & 1:
            break
        await bench.tick()
        dut.req_valid_i.value = 1
        dut.req_addr_i.value = 0x4000 + 64 * sent
        dut.req_dest_i.value = sent
        await ReadOnly()
        assert int(dut.req_ready_o.value) & 1, "ready fell with nothing taken"
        await bench.tick()
        dut.req_valid_i.value = 0
        sent += 1
    assert sent == 2, f"{sent} requests taken with AR stalled"
    await bench.tick()
    for _ in range(3):
        await ReadOnly()
        assert not int(dut.req_ready_o.value), "ready with the address queue full"
        await bench.tick()

    # one AR makes room again, with valid still low
    _, _, addr = await bench.next_ar()
    assert addr == 0x4000, f"first AR to {addr:#x}"
    for _ in range(3):
        await ReadOnly()
        if int(dut.req_ready_o.value) & 1:
            break
        await bench.tick()
    else:
        raise AssertionError("ready stayed low after an AR made room")
    await bench.tick()
    for n in range(1, sent):
        _, _, addr = await bench.next_ar()
        assert addr == 0x4000 + 64 * n, f"AR {n} to {addr:#x}"
