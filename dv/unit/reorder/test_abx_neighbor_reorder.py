import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

LANES = 8
ALLOC_LANES = 4
CACHE_BANKS = 8
RETIRE_BYTES = 128
LINE_BITS = 512
ENT_DATA = 0
ENT_MARKER = 1

# packed struct layouts, first field in the high bits
META_FIELDS = [
    ("kind", 2), ("slot", 7), ("pos", 32), ("byte_lo", 6), ("byte_len", 7),
    ("row_off", 13), ("weight", 32), ("edge_first", 1), ("edge_last", 1),
    ("slot_last", 1), ("edge_num", 32), ("err", 8),
]
INFO_FIELDS = [
    ("kind", 2), ("tag", 2), ("node", 32), ("degree", 32), ("zero_run", 32),
    ("seg_first", 1), ("seg_last", 1), ("err", 8),
]
META_W = sum(w for _, w in META_FIELDS)
INFO_W = sum(w for _, w in INFO_FIELDS)
WRITE_W = 10 + LINE_BITS + 1
RETIRE_W = META_W + INFO_W + LINE_BITS + 1


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values[name]
        assert 0 <= value < (1 << width), name
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_write(entry, data, err):
    return (entry << (LINE_BITS + 1)) | (data << 1) | err


def known(bits, what):
    """Integer of a binary string that must hold no X or Z."""
    assert set(bits) <= {"0", "1"}, f"{what} not known: {bits}"
    return int(bits, 2)


def unpack_retire(bits):
    """One lane of retire_o as a binary string, MSB first; data stays a string."""
    meta = unpack(META_FIELDS, known(bits[:META_W], "meta"))
    info = unpack(INFO_FIELDS, known(bits[META_W:META_W + INFO_W], "info"))
    data = bits[META_W + INFO_W:META_W + INFO_W + LINE_BITS]
    return meta, info, data, bits[-1]


def lane_bits(value, lane, width):
    """Binary string of one lane of a packed array, lane 0 in the low bits."""
    text = str(value)
    end = len(text) - lane * width
    return text[end - width:end]


class Entry:
    def __init__(self, meta, data, err):
        self.meta = meta
        self.data = data
        self.err = err
        self.index = None
        self.due = None


class Bench:
    """Gather, walker, feature ports, cache banks and unpack around the buffer.

    The expected stream is the allocation order itself, kept in a Python list.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.entries = int(dut.RobEntries.value)
        self.slots = int(dut.DestSlots.value)
        self.ports = int(dut.FeatPorts.value)
        self.cycle = 0

        self.expected = deque()
        self.allocated = 0
        self.retired_reported = 0
        self.next_index = 0
        self.retired = 0

        self.slot_info = {}
        self.slot_busy = set()
        self.slot_order = deque()
        self.pending_free = []
        self.next_slot = 0
        self.current = deque()
        self.current_slot = None
        self.node = 0

        self.port_pending = [[] for _ in range(2)]
        self.cache_pending = [[] for _ in range(CACHE_BANKS)]
        self.cache_held = [None] * CACHE_BANKS
        self.unwritten = set()

        self.alloc_rate = 0.8
        self.ready_rate = 0.8
        self.port_share = 0.7
        self.latency = (1, 60)
        self.marker_rate = 0.15
        self.byte_lens = (1, 64)
        self.slot_entries = (1, 6)
        self.most_in_use = 0
        self.stop_alloc = False

        self.beats = 0
        self.beat_lanes = 0

    # stimulus
    def new_slot_items(self, slot):
        rng = self.rng
        info = {
            "kind": rng.choice([0, 0, 0, 1, 2]), "tag": rng.randrange(4),
            "node": self.node, "degree": rng.randrange(1 << 32),
            "zero_run": rng.randrange(1 << 32), "seg_first": rng.randrange(2),
            "seg_last": rng.randrange(2), "err": rng.randrange(256),
        }
        self.node += 1
        items = []
        if rng.random() < self.marker_rate:
            count = 0
        else:
            count = rng.randint(*self.slot_entries)
        for k in range(count):
            length = rng.randint(*self.byte_lens)
            low = rng.randint(0, 64 - length)
            items.append(self.meta(ENT_DATA, slot, low, length))
        if count == 0 or rng.random() < 0.1:
            items.append(self.meta(ENT_MARKER, slot, 0, rng.randrange(65)))
        items[-1].meta["slot_last"] = 1
        return info, items

    def meta(self, kind, slot, low, length):
        rng = self.rng
        meta = {
            "kind": kind, "slot": slot, "pos": rng.randrange(1 << 32),
            "byte_lo": low, "byte_len": length, "row_off": rng.randrange(1 << 13),
            "weight": rng.randrange(1 << 32), "edge_first": rng.randrange(2),
            "edge_last": rng.randrange(2), "slot_last": 0,
            "edge_num": rng.randrange(1 << 32), "err": rng.randrange(256),
        }
        err = int(rng.random() < 0.05) if kind == ENT_DATA else 0
        return Entry(meta, rng.getrandbits(LINE_BITS), err)

    def drive_slot_info(self):
        """Open the next slot when it is free, one table write per cycle."""
        dut = self.dut
        dut.slot_info_valid_i.value = 0
        if self.stop_alloc or self.current or len(self.slot_order) >= self.slots:
            return
        slot = self.next_slot
        if slot in self.slot_busy:
            return
        info, items = self.new_slot_items(slot)
        self.slot_info[slot] = info
        self.slot_busy.add(slot)
        self.slot_order.append(slot)
        self.next_slot = (slot + 1) % self.slots
        self.current.extend(items)
        dut.slot_info_valid_i.value = 1
        dut.slot_info_slot_i.value = slot
        dut.slot_info_i.value = pack(INFO_FIELDS, info)

    def drive_alloc(self):
        dut = self.dut
        free = self.entries - (self.allocated - self.retired_reported)
        want = 0
        if self.rng.random() < self.alloc_rate:
            want = self.rng.randint(1, ALLOC_LANES)
        count = min(want, free, len(self.current))
        valid = 0
        word = 0
        for lane in range(count):
            item = self.current.popleft()
            item.index = self.next_index
            self.next_index = (self.next_index + 1) % self.entries
            valid |= 1 << lane
            word |= pack(META_FIELDS, item.meta) << (lane * META_W)
            self.expected.append(item)
            if item.meta["kind"] == ENT_DATA:
                item.due = self.cycle + self.rng.randint(*self.latency)
                self.unwritten.add(id(item))
                if self.rng.random() < self.port_share:
                    port = item.index & 1 if self.ports > 1 else 0
                    self.port_pending[port].append(item)
                else:
                    self.cache_pending[item.index % CACHE_BANKS].append(item)
        self.allocated += count
        self.most_in_use = max(self.most_in_use, self.allocated - self.retired_reported)
        dut.alloc_valid_i.value = valid
        dut.alloc_meta_i.value = word

    def drive_writes(self):
        dut = self.dut
        valid = 0
        word = 0
        for port in range(2):
            ready = [e for e in self.port_pending[port] if e.due <= self.cycle]
            if ready and self.rng.random() < 0.9:
                item = self.rng.choice(ready)
                self.port_pending[port].remove(item)
                self.unwritten.discard(id(item))
                valid |= 1 << port
                word |= pack_write(item.index, item.data, item.err) << (port * WRITE_W)
        dut.port_wr_valid_i.value = valid
        dut.port_wr_i.value = word

        valid = 0
        word = 0
        for bank in range(CACHE_BANKS):
            if self.cache_held[bank] is None:
                ready = [e for e in self.cache_pending[bank] if e.due <= self.cycle]
                if ready and self.rng.random() < 0.8:
                    item = self.rng.choice(ready)
                    self.cache_pending[bank].remove(item)
                    self.cache_held[bank] = item
            item = self.cache_held[bank]
            if item is not None:
                valid |= 1 << bank
                word |= pack_write(item.index, item.data, item.err) << (bank * WRITE_W)
        dut.cache_wr_valid_i.value = valid
        dut.cache_wr_i.value = word

    # checks on the sampled outputs
    def sample(self, ready):
        dut = self.dut
        self.retired_reported += int(dut.retired_count_o.value)

        taken = int(dut.cache_wr_ready_o.value) & int(dut.cache_wr_valid_i.value)
        for bank in range(CACHE_BANKS):
            if taken >> bank & 1:
                self.unwritten.discard(id(self.cache_held[bank]))
                self.cache_held[bank] = None

        # slots of the last handshake close now
        free_valid = int(dut.slot_free_valid_o.value)
        free_slots = dut.slot_free_o.value
        want_free = 0
        for lane, slot in self.pending_free:
            want_free |= 1 << lane
            got = known(lane_bits(free_slots, lane, 7), "slot_free_o")
            assert got == slot, f"cycle {self.cycle}: lane {lane} frees slot {got}, expected {slot}"
            assert self.slot_order and self.slot_order[0] == slot, "slot freed out of order"
            self.slot_order.popleft()
            self.slot_busy.discard(slot)
        assert free_valid == want_free, f"cycle {self.cycle}: slot_free_valid {free_valid:#x}"
        self.pending_free = []

        valid = int(dut.retire_valid_o.value)
        fired = valid != 0 and ready
        if not fired:
            return
        lanes = bin(valid).count("1")
        assert valid == (1 << lanes) - 1, f"retire lanes {valid:#x} not from lane 0 upward"
        word = dut.retire_o.value
        useful = 0
        freed = []
        for lane in range(lanes):
            meta, info, data, data_err = unpack_retire(lane_bits(word, lane, RETIRE_W))
            assert self.expected, f"cycle {self.cycle}: retire with nothing allocated"
            item = self.expected.popleft()
            tag = f"cycle {self.cycle} entry {item.index} lane {lane}"
            assert id(item) not in self.unwritten, f"{tag}: retired before its write"
            assert meta == item.meta, f"{tag}: metadata {meta} expected {item.meta}"
            want_info = self.slot_info[item.meta["slot"]]
            assert info == want_info, f"{tag}: slot info {info} expected {want_info}"
            if item.meta["kind"] == ENT_DATA:
                assert known(data, "data") == item.data, f"{tag}: data differs"
                assert known(data_err, "data_err") == item.err, f"{tag}: data_err {data_err}"
                useful += item.meta["byte_len"]
            if item.meta["slot_last"]:
                freed.append((lane, item.meta["slot"]))
            self.retired += 1
        assert useful <= RETIRE_BYTES, f"cycle {self.cycle}: {useful} useful bytes in one beat"
        self.pending_free = freed
        self.beats += 1
        self.beat_lanes += lanes

    async def step(self):
        dut = self.dut
        self.drive_slot_info()
        self.drive_alloc()
        self.drive_writes()
        ready = int(self.rng.random() < self.ready_rate)
        dut.retire_ready_i.value = ready
        await ReadOnly()
        self.sample(ready)
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    async def drain(self, limit):
        self.stop_alloc = True
        for _ in range(limit):
            if (not self.expected and not self.current and not self.pending_free
                    and self.retired_reported == self.allocated):
                break
            await self.step()
        assert not self.expected, f"{len(self.expected)} entries never retired"
        assert not self.current
        assert self.retired_reported == self.allocated, (
            f"retired_count_o sums to {self.retired_reported}, allocated {self.allocated}")
        assert not self.slot_order, f"slots never freed: {list(self.slot_order)}"
        self.stop_alloc = False


async def reset(dut, start_clock=True):
    dut.alloc_valid_i.value = 0
    dut.alloc_meta_i.value = 0
    dut.port_wr_valid_i.value = 0
    dut.port_wr_i.value = 0
    dut.cache_wr_valid_i.value = 0
    dut.cache_wr_i.value = 0
    dut.slot_info_valid_i.value = 0
    dut.slot_info_slot_i.value = 0
    dut.slot_info_i.value = 0
    dut.retire_ready_i.value = 0
    dut.rst_ni.value = 0
    if start_clock:
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_traffic(dut):
    """Random bursts, out-of-order returns on both ports and the cache, random backpressure."""
    await reset(dut)
    bench = Bench(dut, seed=11)
    phases = [
        dict(alloc_rate=0.9, ready_rate=0.9, port_share=0.7, latency=(1, 60)),
        dict(alloc_rate=0.9, ready_rate=0.3, port_share=0.5, latency=(1, 200)),
        dict(alloc_rate=0.4, ready_rate=1.0, port_share=0.9, latency=(1, 8)),
        dict(alloc_rate=1.0, ready_rate=0.7, port_share=0.0, latency=(5, 40)),
        dict(alloc_rate=1.0, ready_rate=1.0, port_share=1.0, latency=(1, 3)),
    ]
    for settings in phases:
        for name, value in settings.items():
            setattr(bench, name, value)
        for _ in range(1500):
            await bench.step()
    await bench.drain(20000)
    dut._log.info(f"{bench.retired} entries retired in {bench.beats} beats")
    assert bench.retired > 5000


@cocotb.test()
async def full_buffer(dut):
    """Allocation up to the last free entry, with the oldest entry returned last."""
    await reset(dut)
    bench = Bench(dut, seed=23)
    bench.latency = (bench.entries // 2, bench.entries)
    bench.slot_entries = (1, 40)
    bench.ready_rate = 1.0
    for _ in range(4000):
        await bench.step()
    await bench.drain(20000)
    assert bench.most_in_use == bench.entries, f"buffer peaked at {bench.most_in_use} entries"
    assert bench.retired > 500


async def rate_run(dut, byte_len, seed):
    """Everything written before retire opens: count entries per beat."""
    bench = Bench(dut, seed=seed)
    bench.marker_rate = 0.0
    bench.byte_lens = (byte_len, byte_len)
    bench.latency = (1, 1)
    bench.ready_rate = 0.0
    bench.port_share = 1.0
    for _ in range(300):
        await bench.step()
    bench.stop_alloc = True
    # the rest of the open slot may not fit while nothing retires
    for _ in range(bench.entries):
        if not bench.current:
            break
        await bench.step()
    for _ in range(40):
        await bench.step()
    start = bench.cycle
    retired = bench.retired
    bench.ready_rate = 1.0
    bench.alloc_rate = 0.0
    while bench.expected:
        await bench.step()
        assert bench.cycle - start < 4 * bench.entries, "retire stalled"
    cycles = bench.cycle - start
    bench.alloc_rate = 1.0
    return bench.retired - retired, cycles, bench


@cocotb.test()
async def retire_rate(dut):
    """Full rate: eight 16-byte entries or two 64-byte entries per cycle, without bubbles."""
    await reset(dut)
    for byte_len, per_beat in [(16, 8), (64, 2), (32, 4)]:
        await reset(dut, start_clock=False)
        entries, cycles, bench = await rate_run(dut, byte_len, seed=byte_len)
        rate = entries / cycles
        dut._log.info(f"{byte_len}-byte entries: {entries} in {cycles} cycles")
        # two cycles of pipeline fill, then one beat per cycle
        assert entries >= per_beat * (cycles - 3), (
            f"{byte_len}-byte entries retired at {rate:.2f} per cycle, expected {per_beat}")
        await bench.drain(20000)
