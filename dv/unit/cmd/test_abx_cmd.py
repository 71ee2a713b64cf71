import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from cmd_bench import (BAD, MARK_WORD, REG, RING_BASE_HI, RING_BASE_LO, RING_CTRL, RING_HEAD,
                       RING_SIZE, RING_TAIL, Bench, compare_ctx, counter_reg, default_desc,
                       default_ext, encode_desc, encode_ext, expected_bad, expected_ctx,
                       expected_job_ctx, ring_reference, ring_reg)

# reset values of the specification's register table, two feature ports built
RESET = {
    REG["ID"]: 0x41425847, REG["VERSION"]: 0x00010100, REG["CTRL"]: 0x1, REG["SPLIT"]: 2048,
    REG["ABORT"]: 0, REG["IRQ_STATUS"]: 0, REG["IRQ_ENABLE"]: 0, REG["ERR_INFO"]: 0,
    REG["ERR_RING_INDEX"]: 0, REG["ERR_NODE"]: 0, REG["ERR_EDGE"]: 0, REG["CPL_BASE_LO"]: 0,
    REG["CPL_BASE_HI"]: 0, REG["CPL_SIZE"]: 0, REG["CPL_PROD"]: 0, REG["CPL_CONS"]: 0,
    REG["CPL_ERR"]: 0,
}


@cocotb.test()
async def reset_values(dut):
    bench = Bench(dut, seed=1)
    await bench.start()
    dut.port1_active_i.value = 1
    for addr, value in RESET.items():
        assert await bench.read(addr) == value, hex(addr)
    for ring in range(4):
        for offset in (RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_CTRL, RING_TAIL, RING_HEAD):
            assert await bench.read(ring_reg(ring, offset)) == 0
    # port1_active and idle
    assert await bench.read(REG["STATUS"]) == 0x3
    assert int(dut.split_threshold_o.value) == 2048
    assert int(dut.port1_enable_o.value) == 1
    assert int(dut.irq_o.value) == 0


@cocotb.test()
async def read_write_random_order(dut):
    bench = Bench(dut, seed=2, lite_pause=0.5)
    await bench.start()
    rng = random.Random(2)
    # implemented bits of each read-write register
    # RING_TAIL and CPL_CONS are stored modulo the ring size, checked below
    fields = {
        REG["SPLIT"]: 0xFFFFFFC0, REG["IRQ_ENABLE"]: 0xF, REG["CPL_BASE_LO"]: 0xFFFFFFC0,
        REG["CPL_BASE_HI"]: 0xFFFF,
    }
    for ring in range(4):
        fields[ring_reg(ring, RING_BASE_LO)] = 0xFFFFFFC0
        fields[ring_reg(ring, RING_BASE_HI)] = 0xFFFF
    shadow = {addr: (RESET.get(addr, 0)) for addr in fields}
    for _ in range(60):
        addr = rng.choice(list(fields))
        value = rng.getrandbits(32)
        strb = rng.choice([0xF, 0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC])
        mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        await bench.write(addr, value, strb)
        shadow[addr] = ((shadow[addr] & ~mask) | (value & mask)) & fields[addr]
        probe = rng.choice(list(fields))
        assert await bench.read(probe) == shadow[probe], hex(probe)
    for addr, value in shadow.items():
        assert await bench.read(addr) == value, hex(addr)
    # ring size within the specified range, priority and enable
    await bench.write(ring_reg(1, RING_SIZE), 16)
    assert await bench.read(ring_reg(1, RING_SIZE)) == 16
    await bench.write(ring_reg(2, RING_CTRL), 0x30)
    assert await bench.read(ring_reg(2, RING_CTRL)) == 0x30
    # split threshold: low bits read 0, zero is treated as 64
    await bench.write(REG["SPLIT"], 4100)
    assert await bench.read(REG["SPLIT"]) == 4096
    assert int(dut.split_threshold_o.value) == 4096
    await bench.write(REG["SPLIT"], 0)
    assert int(dut.split_threshold_o.value) == 64
    # read-only registers ignore writes
    await bench.write(REG["ID"], 0)
    await bench.write(REG["CPL_PROD"], 5)
    assert await bench.read(REG["ID"]) == 0x41425847
    assert await bench.read(REG["CPL_PROD"]) == 0
    # port 1 enable
    await bench.write(REG["CTRL"], 0)
    assert int(dut.port1_enable_o.value) == 0
    assert await bench.read(REG["CTRL"]) == 0
    # tail and consumer index modulo the ring sizes
    await bench.write(ring_reg(3, RING_TAIL), 0xABCD)
    assert await bench.read(ring_reg(3, RING_TAIL)) == 0
    await bench.write(ring_reg(3, RING_SIZE), 5)
    await bench.write(ring_reg(3, RING_TAIL), 0xABCD)
    assert await bench.read(ring_reg(3, RING_TAIL)) == 0xD
    await bench.write(ring_reg(1, RING_SIZE), 16)
    await bench.write(ring_reg(1, RING_TAIL), 0xABCD)
    assert await bench.read(ring_reg(1, RING_TAIL)) == 0xABCD
    await bench.write(REG["CPL_SIZE"], 5)
    await bench.write(REG["CPL_CONS"], 0xABCD)
    assert await bench.read(REG["CPL_CONS"]) == 0xD
    # an accepted completion ring write restarts CPL_CONS
    await bench.write(REG["CPL_SIZE"], 16)
    assert await bench.read(REG["CPL_CONS"]) == 0
    await bench.write(REG["CPL_CONS"], 0xABCD)
    assert await bench.read(REG["CPL_CONS"]) == 0xABCD
    # completion ring writes are ignored while a ring is enabled
    base = await bench.read(REG["CPL_BASE_LO"])
    await bench.write(ring_reg(0, RING_CTRL), 1)
    await bench.write(REG["CPL_BASE_LO"], base ^ 0x40)
    await bench.write(REG["CPL_SIZE"], 3)
    assert await bench.read(REG["CPL_BASE_LO"]) == base
    assert await bench.read(REG["CPL_SIZE"]) == 16
    assert await bench.read(REG["CPL_CONS"]) == 0xABCD


@cocotb.test()
async def tail_and_head_reset(dut):
    bench = Bench(dut, seed=3)
    await bench.start()
    await bench.write(ring_reg(3, RING_SIZE), 4)
    await bench.write(ring_reg(3, RING_TAIL), 5)
    assert await bench.read(ring_reg(3, RING_TAIL)) == 5
    await bench.write(ring_reg(3, RING_SIZE), 4)
    assert await bench.read(ring_reg(3, RING_TAIL)) == 0
    await bench.write(ring_reg(3, RING_TAIL), 7)
    await bench.write(ring_reg(3, RING_BASE_HI), 1)
    assert await bench.read(ring_reg(3, RING_TAIL)) == 0
    assert await bench.read(ring_reg(3, RING_HEAD)) == 0


@cocotb.test()
async def counter_reads(dut):
    bench = Bench(dut, seed=4, lite_pause=0.4)
    await bench.start()
    rng = random.Random(4)
    for _ in range(12):
        index = rng.randrange(24)
        value = rng.getrandbits(64)
        bench.counters[index] = value
        assert await bench.read(counter_reg(index, False)) == value & 0xFFFFFFFF
        # the high word is the one latched by the low read, whichever HI is read
        bench.counters[index] = rng.getrandbits(64)
        assert await bench.read(counter_reg(index, True)) == value >> 32
        assert await bench.read(counter_reg(rng.randrange(24), True)) == value >> 32
    # counter clear pulses and reads 0
    before = bench.clear_pulses
    await bench.write(REG["CTRL"], 0x5)
    await ClockCycles(dut.clk_i, 2)
    assert bench.clear_pulses == before + 1
    assert await bench.read(REG["CTRL"]) & 0x4 == 0
    # the clear also empties the latch
    assert await bench.read(counter_reg(3, True)) == 0


async def setup_rings(bench, cpl_size, rings):
    # the completion ring is set up while every ring is disabled, and CPL_CONS
    # one slot ahead makes it look full, so nothing is dispatched until every
    # ring's first descriptor has been read
    await bench.write(REG["CPL_BASE_LO"], 0x8000)
    await bench.write(REG["CPL_BASE_HI"], 0x1)
    await bench.write(REG["CPL_SIZE"], cpl_size)
    await bench.write(REG["CPL_CONS"], 1)
    for ring, (base, size, prio, descs) in rings.items():
        for index, d in enumerate(descs):
            bench.memory[base + 64 * index] = encode_desc(d)
        await bench.write(ring_reg(ring, RING_BASE_LO), base & 0xFFFFFFFF)
        await bench.write(ring_reg(ring, RING_BASE_HI), base >> 32)
        await bench.write(ring_reg(ring, RING_SIZE), size)
        await bench.write(ring_reg(ring, RING_TAIL), len(descs) % (1 << size))
        await bench.write(ring_reg(ring, RING_CTRL), 1 | (prio << 4))
    await ClockCycles(bench.dut.clk_i, 200)
    await bench.write(REG["CPL_CONS"], 0)


@cocotb.test()
async def dispatch_order_and_contexts(dut):
    bench = Bench(dut, seed=5)
    await bench.start()
    high = [default_desc(job_id=0x200 + i, row_len=[1, 8, 9, 16][i]) for i in range(3)]
    mid0 = [default_desc(job_id=0x100 + i, row_len=[33, 64, 65, 200][i], in_fmt=1)
            for i in range(4)]
    mid1 = [default_desc(job_id=0x110 + i, row_len=[500, 1024, 17, 32][i], out_fmt=1)
            for i in range(4)]
    low = [
        default_desc(job_id=0x300, row_len=0),
        default_desc(job_id=0x301, op=5),
        default_desc(job_id=0x302, feat_base=0x4000_0020),
        default_desc(job_id=0x303, feat_rows=1000, feat_lines=(999 * 512 + 400) // 64),
    ]
    rings = {0: (0x1_0000_0000, 3, 1, mid0), 1: (0x2_0000, 3, 1, mid1),
             2: (0x3_0000, 2, 3, high), 3: (0x4_0000, 4, 0, low)}
    await setup_rings(bench, 4, rings)
    await bench.wait_until(lambda: len(bench.starts) == 15 and not bench.done_queue)
    order = [(j["ctx"]["ring"], j["ctx"]["ring_index"]) for j in bench.starts]
    expected_order = ([(2, i) for i in range(3)]
                      + [x for i in range(4) for x in ((0, i), (1, i))]
                      + [(3, i) for i in range(4)])
    assert order == expected_order, order
    for n, job in enumerate(bench.starts):
        ring, index = order[n]
        want = expected_ctx(rings[ring][3][index], ring, index, n % 16)
        got = job["ctx"]
        diff = {k: (got[k], v) for k, v in want.items() if got[k] != v and
                not (want["invalid"] and k not in ("invalid", "bad", "ring", "ring_index",
                                                   "cpl_index", "job_id"))}
        assert not diff, (ring, index, diff)
    assert bench.starts[-1]["ctx"]["bad"] == 1 << BAD["FEAT_FIT"]
    assert await bench.read(REG["CPL_PROD"]) == 15
    for ring in range(4):
        assert await bench.read(ring_reg(ring, RING_HEAD)) == len(rings[ring][3])
    assert await bench.read(REG["STATUS"]) & 0xF2 == 0x2


@cocotb.test()
async def descriptor_check_faults(dut):
    bench = Bench(dut, seed=6)
    await bench.start()
    faults = [
        dict(row_len=1025), dict(op=7), dict(in_fmt=3), dict(out_fmt=2),
        dict(out_fmt=2, in_fmt=2, op=2), dict(feat_base=0x4000_0004),
        dict(feat_rows=0), dict(feat_stride=398), dict(feat_stride=396),
        dict(out_stride=398), dict(out_base=0x5000_0002), dict(rowptr_base=0x1000_0002),
        dict(col_base=0x2000_0001), dict(op=1, weight_base=0x3000_0003),
        dict(wfrac=3), dict(rsvd=1), dict(in_fmt=2, op=1, wfrac=3, out_fmt=2),
        dict(feat_rows=0xFFFF_FFFF, feat_stride=0xFFFF, feat_lines=0xFFFF_FFFF),
        dict(feat_rows=2, feat_stride=0x8000, feat_lines=(0x8000 + 400) // 64 + 1),
        dict(node_count=0, feat_rows=1, feat_base=0xFFFF_FFFF_FFC0, feat_lines=2),
        dict(node_count=0, feat_base=0xFFFF_FFFF_0000, feat_lines=0x800),
        dict(node_count=0, feat_base=0xFFFF_0000_0000, feat_lines=0x10000),
        dict(node_count=0, feat_base=0x8000_0000_0000, feat_lines=0x8000_0000),
        dict(feat_rows=1, feat_base=0xFFFF_FFFF_FE00, feat_lines=8),
        dict(in_fmt=3, feat_rows=0), dict(in_fmt=3, feat_lines=1), dict(in_fmt=3, feat_stride=3),
        dict(out_fmt=3, out_stride=3), dict(out_fmt=3, out_base=0x5000_0001),
        dict(out_fmt=3, out_stride=3, out_base=0x5000_0001),
    ]
    descs = [default_desc(job_id=i, **f) for i, f in enumerate(faults)]
    await setup_rings(bench, 6, {1: (0x7_0000, 5, 2, descs)})
    await bench.wait_until(lambda: len(bench.starts) == len(descs) and not bench.done_queue)
    for job, d in zip(bench.starts, descs):
        got = job["ctx"]
        assert got["bad"] == expected_bad(d), (d["job_id"], hex(got["bad"]), hex(expected_bad(d)))
        assert got["invalid"] == int(expected_bad(d) != 0)
        assert got["job_id"] == d["job_id"]


@cocotb.test()
async def output_stride_multiples(dut):
    # odd multiples of the output element size are legal strides
    bench = Bench(dut, seed=7)
    await bench.start()
    cases = [dict(out_stride=s) for s in (404, 412, 420, 406, 401, 396)]
    cases += [dict(out_fmt=1, out_stride=s) for s in (202, 206, 203, 198)]
    descs = [default_desc(job_id=0x40 + i, **c) for i, c in enumerate(cases)]
    await setup_rings(bench, 4, {2: (0x8_0000, 4, 1, descs)})
    await bench.wait_until(lambda: len(bench.starts) == len(descs) and not bench.done_queue)
    for job, d in zip(bench.starts, descs):
        got = job["ctx"]
        assert got["bad"] == expected_bad(d), (d["out_fmt"], d["out_stride"], hex(got["bad"]))
        assert got["invalid"] == int(expected_bad(d) != 0)


@cocotb.test()
async def fetch_error_and_error_record(dut):
    bench = Bench(dut, seed=7)
    await bench.start()
    descs = [default_desc(job_id=0x40 + i) for i in range(4)]
    base = 0x9_0000
    bench.fetch_errors.add(base + 64)
    # the third job completes with an error reported by writeback
    bench.done_override[0x42] = dict(status=2, err=9, err_node=77, err_edge=0, rows_written=5)
    await bench.write(REG["IRQ_ENABLE"], 0xF)
    await setup_rings(bench, 3, {2: (base, 3, 0, descs)})
    await bench.wait_until(lambda: len(bench.starts) == 4 and not bench.done_queue)
    ctx = bench.starts[1]["ctx"]
    assert ctx["fetch_error"] == 1 and ctx["ring"] == 2 and ctx["ring_index"] == 1
    assert ctx["job_id"] == 0
    await ClockCycles(dut.clk_i, 3)
    # done (irq_en), error (fetch error job and the failed job), fetch error
    assert await bench.read(REG["IRQ_STATUS"]) == 0b1011
    assert int(dut.irq_o.value) == 1
    # the bench completes the fetch error job as OK, so the first error is job 0x42
    info = await bench.read(REG["ERR_INFO"])
    assert info & 1 and (info >> 1) & 3 == 2 and (info >> 4) & 0xF == 2
    assert (info >> 8) & 0xFF == 9 and info >> 16 == 0x42
    assert await bench.read(REG["ERR_RING_INDEX"]) == 2
    assert await bench.read(REG["ERR_NODE"]) == 77
    # write one to clear
    await bench.write(REG["IRQ_STATUS"], 0b0011)
    assert await bench.read(REG["IRQ_STATUS"]) == 0b1000
    await bench.write(REG["ERR_INFO"], 1)
    assert await bench.read(REG["ERR_INFO"]) & 1 == 0
    await bench.write(REG["IRQ_STATUS"], 0b1000)
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.irq_o.value) == 0


@cocotb.test()
async def completion_ring_full(dut):
    bench = Bench(dut, seed=8)
    bench.auto_complete = False
    await bench.start()
    descs = [default_desc(job_id=i) for i in range(6)]
    # 4 entries: at most 3 records outstanding
    await setup_rings(bench, 2, {0: (0xA_0000, 3, 0, descs)})
    await ClockCycles(dut.clk_i, 100)
    assert len(bench.starts) == 3
    assert await bench.read(REG["STATUS"]) >> 4 & 0xF == 3
    assert int(dut.events_o.value) >> (len(dut.events_o) - 1) == 1
    for job in bench.starts[:2]:
        bench.done_queue.append((0, job["tag"]))
    await ClockCycles(dut.clk_i, 50)
    assert await bench.read(REG["CPL_PROD"]) == 2
    # still full: software has not consumed anything
    assert len(bench.starts) == 3
    await bench.write(REG["CPL_CONS"], 1)
    await bench.wait_until(lambda: len(bench.starts) == 4)
    assert bench.starts[3]["ctx"]["cpl_index"] == 3
    await ClockCycles(dut.clk_i, 50)
    assert len(bench.starts) == 4


@cocotb.test()
async def completion_record_error(dut):
    bench = Bench(dut, seed=11)
    bench.auto_complete = False
    await bench.start()
    descs = [default_desc(job_id=0x50 + i) for i in range(7)]
    await bench.write(REG["IRQ_ENABLE"], 0xF)
    # 8 slots, so only the four job tags limit dispatch
    await setup_rings(bench, 3, {1: (0xE_0000, 3, 0, descs)})
    await bench.wait_until(lambda: len(bench.starts) == 4)
    # the first record fails and the second is answered OKAY
    bench.done_override[0x50] = dict(record_ok=0)
    bench.done_queue.append((0, bench.starts[0]["tag"]))
    bench.done_queue.append((0, bench.starts[1]["tag"]))
    await ClockCycles(dut.clk_i, 10)
    cpl_err = await bench.read(REG["CPL_ERR"])
    assert cpl_err & 1 and (cpl_err >> 1) & 3 == 1 and cpl_err >> 16 == 0x50
    assert await bench.read(REG["IRQ_STATUS"]) == 0b0100
    # PROD stays on the failed slot, the OKAY record waits, and nothing is
    # dispatched although two tags and six slots are free
    assert await bench.read(REG["CPL_PROD"]) == 0
    await ClockCycles(dut.clk_i, 100)
    assert len(bench.starts) == 4
    # giving up the slot publishes the waiting record
    await bench.write(REG["CPL_ERR"], 1)
    await ClockCycles(dut.clk_i, 5)
    assert await bench.read(REG["CPL_PROD"]) == 2
    assert await bench.read(REG["CPL_ERR"]) & 1 == 0
    assert await bench.read(REG["IRQ_STATUS"]) == 0b0101
    await bench.wait_until(lambda: len(bench.starts) == 6)
    # two more answered OKAY, failed, OKAY: PROD stops at the failed one
    bench.done_override[0x53] = dict(record_ok=0)
    for job in bench.starts[2:5]:
        bench.done_queue.append((0, job["tag"]))
    await ClockCycles(dut.clk_i, 10)
    assert await bench.read(REG["CPL_PROD"]) == 3
    cpl_err = await bench.read(REG["CPL_ERR"])
    assert cpl_err & 1 and cpl_err >> 16 == 0x53
    await bench.write(REG["CPL_ERR"], 1)
    await ClockCycles(dut.clk_i, 5)
    assert await bench.read(REG["CPL_PROD"]) == 5
    await bench.wait_until(lambda: len(bench.starts) == 7)
    # a given-up slot sets neither done nor error
    await bench.write(REG["IRQ_STATUS"], 0xF)
    bench.done_override[0x55] = dict(record_ok=0)
    bench.done_queue.append((0, bench.starts[5]["tag"]))
    await ClockCycles(dut.clk_i, 10)
    await bench.write(REG["CPL_ERR"], 1)
    await ClockCycles(dut.clk_i, 5)
    assert await bench.read(REG["CPL_PROD"]) == 6
    assert await bench.read(REG["IRQ_STATUS"]) == 0b0100


@cocotb.test()
async def fence_waits_for_ring(dut):
    bench = Bench(dut, seed=9)
    await bench.start()
    descs = [default_desc(job_id=i, fence=int(i in (2, 5)), invalidate=int(i == 4))
             for i in range(7)]
    others = [default_desc(job_id=0x80 + i) for i in range(4)]
    await setup_rings(bench, 5, {0: (0xB_0000, 3, 1, descs), 1: (0xC_0000, 3, 1, others)})
    await bench.wait_until(lambda: len(bench.starts) == 11 and not bench.done_queue)
    for job in bench.starts:
        ctx = job["ctx"]
        if ctx["ring"] == 0 and ctx["job_id"] in (2, 4, 5):
            assert 0 not in job["busy_ring"], (ctx["job_id"], job["busy_ring"])


@cocotb.test()
async def abort_ring(dut):
    bench = Bench(dut, seed=10)
    bench.auto_complete = False
    await bench.start()
    descs = [default_desc(job_id=i) for i in range(5)]
    await setup_rings(bench, 4, {3: (0xD_0000, 3, 0, descs)})
    await bench.wait_until(lambda: len(bench.starts) == 4)
    await bench.write(REG["ABORT"], 0x8)
    await FallingEdge(dut.clk_i)
    assert int(dut.job_abort_o.value) == 0xF
    assert await bench.read(REG["ABORT"]) == 0x8
    assert await bench.read(ring_reg(3, RING_CTRL)) & 1 == 0
    for job in list(bench.starts):
        bench.done_queue.append((0, job["tag"]))
    await ClockCycles(dut.clk_i, 10)
    assert int(dut.job_abort_o.value) == 0
    assert await bench.read(REG["ABORT"]) == 0
    # the fifth descriptor stays behind HEAD and runs after the ring is enabled again
    assert await bench.read(ring_reg(3, RING_HEAD)) == 4
    await ClockCycles(dut.clk_i, 50)
    assert len(bench.starts) == 4
    bench.auto_complete = True
    await bench.write(ring_reg(3, RING_CTRL), 1)
    await bench.wait_until(lambda: len(bench.starts) == 5)
    assert bench.starts[4]["ctx"]["job_id"] == 4


class RingImage:
    """One ring's memory as the test writes it, and the jobs the reference expects of it."""

    def __init__(self, bench, ring, base, size_log2, prio):
        self.bench = bench
        self.ring = ring
        self.base = base
        self.size_log2 = size_log2
        self.prio = prio
        self.slots = {}
        self.descs = {}
        self.head = 0
        self.tail = 0
        self.expected = []
        self.consumed = {}

    def put(self, index, item, err=False):
        if isinstance(item, bytes):
            line = item
        elif "word0" in item:
            line = encode_ext(item)
        else:
            line = encode_desc(item)
            self.descs[index] = item
        addr = self.base + 64 * index
        self.bench.memory[addr] = line
        if err:
            self.bench.fetch_errors.add(addr)
        else:
            self.bench.fetch_errors.discard(addr)
        self.slots[index] = (line, err)

    def fill(self, start, items):
        for offset, item in enumerate(items):
            if isinstance(item, tuple):
                self.put(start + offset, item[0], err=item[1])
            else:
                self.put(start + offset, item)
        return start + len(items)

    async def program(self):
        bench = self.bench
        await bench.write(ring_reg(self.ring, RING_BASE_LO), self.base & 0xFFFFFFFF)
        await bench.write(ring_reg(self.ring, RING_BASE_HI), self.base >> 32)
        await bench.write(ring_reg(self.ring, RING_SIZE), self.size_log2)
        await bench.write(ring_reg(self.ring, RING_CTRL), 1 | (self.prio << 4))

    async def post(self, tail):
        """Write RING_TAIL and extend the expected jobs by the reference."""
        self.tail = tail % (1 << self.size_log2)
        jobs, head = ring_reference(self.slots, self.size_log2, self.head, self.tail)
        index = self.head
        while index != head:
            addr = self.base + 64 * index
            self.consumed[addr] = self.consumed.get(addr, 0) + 1
            index = (index + 1) % (1 << self.size_log2)
        self.head = head
        for job in jobs:
            job["desc"] = self.descs.get(job["ring_index"])
        self.expected += jobs
        await self.bench.write(ring_reg(self.ring, RING_TAIL), self.tail)


async def setup_completion(bench, cpl_size):
    await bench.write(REG["CPL_BASE_LO"], 0x8000)
    await bench.write(REG["CPL_BASE_HI"], 0x1)
    await bench.write(REG["CPL_SIZE"], cpl_size)


def fetch_error_rule(ctx):
    # writeback reports a fetch error job as ERROR, ERR_DESC_FETCH
    return dict(status=2, err=1) if ctx["fetch_error"] else {}


async def check_images(bench, images, cpl_size, reread=False):
    """Every ring's jobs in order with their contexts, RING_HEAD, reads and CPL_PROD.
    With reread, a disable or abort may have read a slot again."""
    total = sum(len(image.expected) for image in images)
    await bench.wait_until(lambda: len(bench.starts) == total and not bench.done_queue)
    await ClockCycles(bench.dut.clk_i, 100)
    assert len(bench.starts) == total
    for image in images:
        got = [(n, j["ctx"]) for n, j in enumerate(bench.starts)
               if j["ctx"]["ring"] == image.ring]
        assert len(got) == len(image.expected), (image.ring, len(got), len(image.expected))
        for (n, ctx), job in zip(got, image.expected):
            want = expected_job_ctx(job, job["desc"], image.ring, n % (1 << cpl_size))
            diff = compare_ctx(ctx, want)
            assert not diff, (image.ring, job["ring_index"], diff)
        assert await bench.read(ring_reg(image.ring, RING_HEAD)) == image.head, image.ring
        reads = {}
        for req in bench.requests:
            if image.base <= req["addr"] < image.base + (64 << image.size_log2):
                reads[req["addr"]] = reads.get(req["addr"], 0) + 1
        if reread:
            assert set(reads) == set(image.consumed), (image.ring, reads, image.consumed)
            assert all(reads[a] >= n for a, n in image.consumed.items()), image.ring
        else:
            assert reads == image.consumed, (image.ring, reads, image.consumed)
    assert await bench.read(REG["CPL_PROD"]) == total % (1 << cpl_size)
    # nothing left: idle
    assert await bench.read(REG["STATUS"]) & 0x2 == 0x2


@cocotb.test()
async def extended_pair_contexts(dut):
    bench = Bench(dut, seed=21)
    await bench.start()
    await setup_completion(bench, 5)
    image = RingImage(bench, 1, 0x12_0000, 4, 1)
    items = [
        default_desc(job_id=0x600),
        default_desc(job_id=0x601, ext=1, op=2, in_fmt=1, row_len=128, feat_stride=256),
        default_ext(sample=1, replace=0, fanout=10, seed=0x1111_2222_3333_4444),
        default_desc(job_id=0x602, ext=1, op=3, row_len=16, relu=1),
        default_ext(sample=1, replace=1, fanout=64, seed=0xFEDC_BA98_7654_3210),
        default_desc(job_id=0x603, ext=1, op=0),
        default_ext(sample=0, replace=1, fanout=99, seed=0x5555),
        default_desc(job_id=0x604, ext=1, op=1, in_fmt=2, out_fmt=2, wfrac=4),
        default_ext(sample=1, replace=0, fanout=1, seed=0xFFFF_FFFF_FFFF_FFFF),
        default_desc(job_id=0x605, bypass=0),
        default_desc(job_id=0x606, ext=1, op=4),
        default_ext(sample=1, replace=1, fanout=33, seed=0x8000_0000_0000_0001),
    ]
    tail = image.fill(0, items)
    await image.program()
    await image.post(tail)
    await check_images(bench, [image], 5)
    sampled = [j["ctx"]["job_id"] for j in bench.starts if j["ctx"]["sampled"]]
    assert sampled == [0x601, 0x602, 0x604, 0x606], sampled


@cocotb.test()
async def half_posted_pair_beside_lower_rings(dut):
    bench = Bench(dut, seed=22)
    await bench.start()
    await setup_completion(bench, 5)
    top = RingImage(bench, 0, 0x20_0000, 3, 3)
    top.fill(0, [default_desc(job_id=0x700, ext=1), default_ext(fanout=20, seed=0xABCDEF),
                 default_desc(job_id=0x701)])
    others = []
    for ring, prio in ((1, 2), (2, 1), (3, 0)):
        image = RingImage(bench, ring, 0x20_0000 + 0x1_0000 * ring, 3, prio)
        image.fill(0, [default_desc(job_id=0x710 + 0x10 * ring + i) for i in range(3)])
        others.append(image)
    await top.program()
    # only the descriptor line of the pair is posted
    await top.post(1)
    await ClockCycles(dut.clk_i, 150)
    assert not bench.starts
    assert await bench.read(ring_reg(0, RING_HEAD)) == 0
    for image in others:
        await image.program()
        await image.post(3)
    await bench.wait_until(lambda: len(bench.starts) == 9 and not bench.done_queue)
    await ClockCycles(dut.clk_i, 100)
    assert len(bench.starts) == 9
    assert all(j["ctx"]["ring"] != 0 for j in bench.starts)
    assert await bench.read(ring_reg(0, RING_HEAD)) == 0
    # the extension and one more descriptor are posted: the pair goes first
    await top.post(3)
    await check_images(bench, [top] + others, 5)
    assert [j["ctx"]["job_id"] for j in bench.starts[9:]] == [0x700, 0x701]
    assert bench.starts[9]["ctx"]["sampled"] == 1


@cocotb.test()
async def pair_across_wrap(dut):
    bench = Bench(dut, seed=23)
    await bench.start()
    await setup_completion(bench, 4)
    image = RingImage(bench, 2, 0x30_0000, 3, 1)
    tail = image.fill(0, [default_desc(job_id=0x800 + i) for i in range(7)])
    await image.program()
    await image.post(tail)
    await bench.wait_until(lambda: len(bench.starts) == 7 and not bench.done_queue)
    # descriptor in the last slot, extension in slot 0
    image.fill(7, [default_desc(job_id=0x807, ext=1, op=2)])
    image.fill(0, [default_ext(fanout=7, replace=1, seed=0x7777_0000_0000_7777),
                   default_desc(job_id=0x808, ext=1),
                   default_ext(fanout=64, seed=0x42),
                   default_desc(job_id=0x809)])
    await image.post(0)
    await ClockCycles(dut.clk_i, 150)
    assert len(bench.starts) == 7
    assert await bench.read(ring_reg(2, RING_HEAD)) == 7
    await image.post(4)
    await check_images(bench, [image], 4)
    assert [j["ctx"]["ring_index"] for j in bench.starts[7:]] == [7, 1, 3]


@cocotb.test()
async def pair_fetch_errors(dut):
    bench = Bench(dut, seed=24)
    bench.done_rule = fetch_error_rule
    await bench.start()
    await bench.write(REG["IRQ_ENABLE"], 0xF)
    await setup_completion(bench, 4)
    image = RingImage(bench, 3, 0x40_0000, 4, 2)
    items = [
        # first line fails: one record, the extension follows silently
        (default_desc(job_id=0x900, ext=1), True),
        default_ext(fanout=5),
        default_desc(job_id=0x901),
        # second line fails: one record for the pair
        default_desc(job_id=0x902, ext=1),
        (default_ext(fanout=6), True),
        default_desc(job_id=0x903, ext=1),
        default_ext(fanout=64),
        # both lines fail: each is a record of its own
        (default_desc(job_id=0x904, ext=1), True),
        (default_ext(fanout=7), True),
        default_desc(job_id=0x905),
    ]
    tail = image.fill(0, items)
    await image.program()
    await image.post(tail)
    await check_images(bench, [image], 4)
    fetch = [j["ctx"]["ring_index"] for j in bench.starts if j["ctx"]["fetch_error"]]
    assert fetch == [0, 3, 7, 8], fetch
    assert [j["ctx"]["job_id"] for j in bench.starts] == [0, 0x901, 0, 0x903, 0, 0, 0x905]
    assert await bench.read(ring_reg(3, RING_HEAD)) == 10
    # done, error and fetch error; the first error is the record of slot 0
    assert await bench.read(REG["IRQ_STATUS"]) == 0b1011
    info = await bench.read(REG["ERR_INFO"])
    assert info & 1 and (info >> 1) & 3 == 3 and (info >> 4) & 0xF == 2
    assert (info >> 8) & 0xFF == 1 and info >> 16 == 0
    assert await bench.read(REG["ERR_RING_INDEX"]) == 0


@cocotb.test()
async def two_entry_ring(dut):
    bench = Bench(dut, seed=25)
    await bench.start()
    await setup_completion(bench, 4)
    image = RingImage(bench, 0, 0x50_0000, 1, 0)
    await image.program()
    phases = [
        default_desc(job_id=0xA00, ext=1),
        default_desc(job_id=0xA01),
        default_desc(job_id=0xA02, ext=1, row_len=0),
        encode_ext(default_ext()),
        default_desc(job_id=0xA03, ext=1, fence=1),
        default_desc(job_id=0xA04),
    ]
    for n, item in enumerate(phases):
        image.put(n % 2, item)
        await image.post(n + 1)
        count = len(image.expected)
        await bench.wait_until(lambda: len(bench.starts) == count and not bench.done_queue)
        await ClockCycles(dut.clk_i, 60)
        assert await bench.read(ring_reg(0, RING_HEAD)) == (n + 1) % 2
    await check_images(bench, [image], 4)
    bad = [j["ctx"]["bad"] for j in bench.starts]
    ring_bit = 1 << BAD["EXT_RING"]
    assert bad == [ring_bit, 0, ring_bit | 1 << BAD["ROW_LEN"], ring_bit, 0], bad


@cocotb.test()
async def extension_check_bits(dut):
    bench = Bench(dut, seed=26)
    await bench.start()
    await setup_completion(bench, 6)
    extensions = [
        default_ext(fanout=0), default_ext(fanout=65), default_ext(fanout=127),
        default_ext(fanout=64), default_ext(fanout=1), default_ext(sample=0, fanout=0),
        default_ext(sample=0, fanout=100, replace=1),
        default_ext(word0=MARK_WORD | 1), default_ext(word0=MARK_WORD | (1 << 19)),
        default_ext(word0=MARK_WORD | (1 << 30)), default_ext(word0=0),
        default_ext(word0=1 << 31), default_ext(word0=(6 << 16) | (1 << 31)),
        default_ext(word0=7 << 16),
        default_ext(extra={1: 1 << 2}), default_ext(extra={1: 1 << 7}),
        default_ext(extra={1: 1 << 15}), default_ext(extra={1: 1 << 31}),
        default_ext(extra={4: 1}), default_ext(extra={7: 1 << 31}),
        default_ext(extra={8: 1}), default_ext(extra={15: 1 << 31}),
        default_ext(fanout=0, extra={12: 0x100}),
    ]
    descs = [default_desc(job_id=0xB00 + i, ext=1) for i in range(len(extensions))]
    # descriptor faults beside the extension's, and op 5 with R not K
    descs.append(default_desc(job_id=0xB80, ext=1, row_len=0))
    extensions.append(default_ext(fanout=65))
    descs.append(default_desc(job_id=0xB81, ext=1, op=5))
    extensions.append(default_ext(fanout=10))
    descs.append(default_desc(job_id=0xB82, ext=1, op=5, in_fmt=2, out_fmt=2))
    extensions.append(default_ext(fanout=10))
    descs.append(default_desc(job_id=0xB83, ext=1, rsvd=1))
    extensions.append(default_ext())
    # a plain descriptor where the extension belongs
    descs.append(default_desc(job_id=0xB84, ext=1))
    extensions.append(encode_desc(default_desc(job_id=0xB85)))
    image = RingImage(bench, 1, 0x60_0000, 6, 2)
    items = [x for pair in zip(descs, extensions) for x in pair]
    tail = image.fill(0, items)
    await image.program()
    await image.post(tail)
    await check_images(bench, [image], 6)
    bad = [j["ctx"]["bad"] for j in bench.starts]
    fanout = 1 << BAD["FANOUT"]
    ext_rsvd = 1 << BAD["EXT_RESERVED"]
    # the reference's bits, restated for the cases read directly from the table
    assert bad[:7] == [fanout, fanout, fanout, 0, 0, 0, 0], bad[:7]
    assert all(b == ext_rsvd for b in bad[7:22]), bad[7:22]
    assert bad[22] == fanout | ext_rsvd
    assert bad[23] == 1 << BAD["ROW_LEN"] | fanout
    assert bad[24] == 1 << BAD["SAMPLE_OP"]
    assert bad[25] == 1 << BAD["SAMPLE_OP"]
    assert bad[26] == 1 << BAD["RESERVED"]
    assert bad[27] & ext_rsvd
    assert not any(b >> BAD["SAMPLE_OP"] & 1 for b in bad[:24] + bad[26:])
    assert [j["ctx"]["sampled"] for j in bench.starts[:7]] == [0, 0, 0, 1, 1, 0, 0]
    assert not any(j["ctx"]["sampled"] for j in bench.starts[7:])


@cocotb.test()
async def sample_job_check(dut):
    bench = Bench(dut, seed=31)
    await bench.start()
    await setup_completion(bench, 6)
    op_bit = 1 << BAD["OP"]
    fmt_bit = 1 << BAD["OUT_FMT"]
    sample_bit = 1 << BAD["SAMPLE_OP"]
    fanout_bit = 1 << BAD["FANOUT"]
    sample = dict(op=5, row_len=16, out_fmt=2, out_stride=64)
    # descriptor fields, extension (None for a plain descriptor) and the mask of the record
    cases = [
        (sample, default_ext(fanout=16), 0),
        (dict(sample, in_fmt=2), default_ext(fanout=16, replace=1), 0),
        (dict(sample, in_fmt=1, row_len=64, out_stride=260), default_ext(fanout=64), 0),
        (sample, None, op_bit | fmt_bit),
        (dict(sample, out_fmt=0), None, op_bit),
        (sample, default_ext(sample=0, fanout=16), op_bit | fmt_bit),
        (dict(sample, out_fmt=0), default_ext(sample=0, fanout=16), op_bit),
        (sample, default_ext(fanout=15), sample_bit),
        (dict(sample, row_len=17, out_stride=68), default_ext(fanout=16), sample_bit),
        (dict(sample, out_fmt=0), default_ext(fanout=16), sample_bit),
        (dict(sample, out_fmt=1), default_ext(fanout=16), sample_bit),
        (dict(sample, out_fmt=1, row_len=8), default_ext(fanout=16), sample_bit),
        (dict(sample, op=6), default_ext(fanout=16), op_bit | fmt_bit),
        (dict(sample, op=6, out_fmt=0), default_ext(fanout=16), op_bit),
        (dict(sample, op=7), None, op_bit | fmt_bit),
        (dict(sample, op=7, out_fmt=0), None, op_bit),
        (sample, default_ext(fanout=0), fanout_bit | sample_bit),
        (dict(sample, row_len=65, out_stride=260), default_ext(fanout=65), fanout_bit),
        (sample, default_ext(fanout=100), fanout_bit | sample_bit),
        (dict(sample, feat_rows=0), default_ext(fanout=16), 1 << BAD["FEAT_FIT"]),
        (dict(sample, wfrac=2), default_ext(fanout=16), 1 << BAD["WFRAC"]),
        (dict(sample, out_stride=60), default_ext(fanout=16), 1 << BAD["OUT_STRIDE"]),
        (dict(sample, in_fmt=3), default_ext(fanout=16), 1 << BAD["IN_FMT"]),
    ]
    items = []
    for n, (fields, ext, _) in enumerate(cases):
        items.append(default_desc(job_id=0xF00 + n, ext=int(ext is not None), **fields))
        if ext is not None:
            items.append(ext)
    image = RingImage(bench, 3, 0xA0_0000, 6, 0)
    tail = image.fill(0, items)
    await image.program()
    await image.post(tail)
    await check_images(bench, [image], 6)
    assert [j["ctx"]["job_id"] for j in bench.starts] == [0xF00 + n for n in range(len(cases))]
    for n, (job, (_, _, mask)) in enumerate(zip(bench.starts, cases)):
        ctx = job["ctx"]
        assert ctx["bad"] == mask, (n, hex(ctx["bad"]), hex(mask))
        assert ctx["invalid"] == int(mask != 0), n
        assert ctx["sampled"] == int(mask == 0), n
    for job in bench.starts[:3]:
        ctx = job["ctx"]
        assert ctx["op"] == 5 and ctx["out_fmt"] == 2
        assert ctx["out_row_bytes"] == 4 * ctx["row_len"] == 4 * ctx["fanout"], ctx["row_len"]

    # a ring of two entries never reads the extension, so op 5 fails BAD_OP there
    bench.starts.clear()
    small = RingImage(bench, 0, 0xB0_0000, 1, 1)
    await small.program()
    phases = [(sample, op_bit | fmt_bit), (dict(sample, out_fmt=0), op_bit)]
    for n, (fields, mask) in enumerate(phases):
        small.put(n % 2, default_desc(job_id=0xF80 + n, ext=1, **fields))
        await small.post(n + 1)
        await bench.wait_until(lambda: len(bench.starts) == n + 1 and not bench.done_queue)
        ctx = bench.starts[-1]["ctx"]
        assert ctx["bad"] == mask | 1 << BAD["EXT_RING"], (n, hex(ctx["bad"]))
        assert ctx["sampled"] == 0
        diff = compare_ctx(ctx, expected_job_ctx(small.expected[n], small.expected[n]["desc"], 0,
                                                 (len(cases) + n) % 64))
        assert not diff, (n, diff)
    assert await bench.read(ring_reg(0, RING_HEAD)) == 0


@cocotb.test()
async def marked_slot_consumed_silently(dut):
    bench = Bench(dut, seed=27)
    await bench.start()
    await setup_completion(bench, 4)
    image = RingImage(bench, 2, 0x70_0000, 3, 0)
    mark = encode_ext(default_ext())
    items = [
        default_desc(job_id=0xC00), mark, default_desc(job_id=0xC01), mark,
        encode_ext(default_ext(word0=MARK_WORD | 0x1234, extra={9: 5})),
        default_desc(job_id=0xC02), mark,
    ]
    tail = image.fill(0, items)
    await image.program()
    await image.post(tail)
    await check_images(bench, [image], 4)
    assert [j["ctx"]["job_id"] for j in bench.starts] == [0xC00, 0xC01, 0xC02]
    assert [j["ctx"]["ring_index"] for j in bench.starts] == [0, 2, 5]
    assert await bench.read(ring_reg(2, RING_HEAD)) == 7


def random_desc(rng, job_id, ext=0):
    fault = rng.random() < 0.15
    return default_desc(
        job_id=job_id, ext=ext, op=rng.choice([0, 1, 2, 3, 4, 5]) if fault else rng.randrange(5),
        row_len=rng.choice([0, 1, 64, 1024, 1025]) if fault else rng.choice([8, 100, 256]),
        feat_stride=4096, out_stride=4096, feat_lines=100_000,
        bypass=rng.randrange(2), fence=int(rng.random() < 0.1),
        invalidate=int(rng.random() < 0.05), rsvd=int(fault and rng.random() < 0.3))


def random_ext(rng):
    e = default_ext(sample=int(rng.random() < 0.8), replace=rng.randrange(2),
                    fanout=rng.choice([1, 2, 10, 25, 63, 64]), seed=rng.getrandbits(64))
    fault = rng.random()
    if fault < 0.08:
        e["fanout"] = rng.choice([0, 65, 127])
    elif fault < 0.12:
        e["word0"] = rng.choice([0, 1 << 31, 7 << 16, MARK_WORD | (1 << rng.randrange(16))])
    elif fault < 0.18:
        word = rng.choice([1, 4, 9, 15])
        bit = rng.choice([2, 7, 15, 31]) if word == 1 else rng.randrange(32)
        e["extra"] = {word: 1 << bit}
    return e


@cocotb.test()
async def random_ring_mix(dut):
    rng = random.Random(28)
    bench = Bench(dut, seed=28)
    bench.done_rule = fetch_error_rule
    await bench.start()
    await setup_completion(bench, 4)
    images = []
    for ring, size_log2 in enumerate(rng.sample([1, 2, 3, 4], 4)):
        image = RingImage(bench, ring, 0x100_0000 * (ring + 1), size_log2, rng.randrange(4))
        image.write_at = 0
        await image.program()
        images.append(image)
    job_id = 0x1000
    kinds = ["plain", "plain", "plain_err", "pair", "pair", "pair", "pair_err1", "pair_err2",
             "pair_err_both", "pair_plain", "mark"]
    for phase in range(16):
        for image in images:
            size = 1 << image.size_log2
            free = size - 1 - (image.write_at - image.head) % size
            items = []
            while True:
                kind = rng.choice(kinds + (["ext_alone"] * 3 if size == 2 else []))
                job_id += 1
                if kind == "plain":
                    new = [random_desc(rng, job_id)]
                elif kind == "plain_err":
                    new = [(random_desc(rng, job_id), True)]
                elif kind == "mark":
                    new = [encode_ext(random_ext(rng))]
                elif kind == "ext_alone":
                    new = [random_desc(rng, job_id, ext=1)]
                elif kind == "pair_plain":
                    new = [random_desc(rng, job_id, ext=1),
                           encode_desc(random_desc(rng, job_id + 0x8000))]
                else:
                    new = [random_desc(rng, job_id, ext=1), random_ext(rng)]
                    if kind in ("pair_err1", "pair_err_both"):
                        new[0] = (new[0], True)
                    if kind in ("pair_err2", "pair_err_both"):
                        new[1] = (new[1], True)
                if len(items) + len(new) > free or rng.random() < 0.2:
                    break
                items += new
            for item in items:
                image.write_at = image.fill(image.write_at, [item]) % size
            # now and then the last line written waits for a later doorbell
            tail = image.write_at
            if items and rng.random() < 0.35:
                tail = (tail - 1) % size
            await image.post(tail)
            await ClockCycles(dut.clk_i, rng.randrange(30))
        total = sum(len(image.expected) for image in images)
        await bench.wait_until(lambda: len(bench.starts) == total and not bench.done_queue,
                               limit=20000)
        await bench.write(REG["CPL_CONS"], await bench.read(REG["CPL_PROD"]))
    for image in images:
        await image.post(image.write_at)
    total = sum(len(image.expected) for image in images)
    assert total > 100, total
    await bench.wait_until(lambda: len(bench.starts) == total and not bench.done_queue,
                           limit=20000)
    await bench.write(REG["CPL_CONS"], await bench.read(REG["CPL_PROD"]))
    await check_images(bench, images, 4)


@cocotb.test()
async def half_posted_pair_disabled_and_fenced(dut):
    bench = Bench(dut, seed=29)
    await bench.start()
    await setup_completion(bench, 4)
    image = RingImage(bench, 0, 0x80_0000, 3, 1)
    tail = image.fill(0, [default_desc(job_id=0xD00, ext=1),
                          default_ext(fanout=12, seed=0xD00D),
                          default_desc(job_id=0xD01), default_desc(job_id=0xD02),
                          default_desc(job_id=0xD03, ext=1, fence=1),
                          default_ext(fanout=3, replace=1, seed=0xF00D)])
    await image.program()
    await image.post(1)
    await ClockCycles(dut.clk_i, 100)
    # a disable and an abort each discard the waiting line, which is read again
    await bench.write(ring_reg(0, RING_CTRL), 0x10)
    await bench.write(ring_reg(0, RING_CTRL), 0x11)
    await ClockCycles(dut.clk_i, 100)
    await bench.write(REG["ABORT"], 0x1)
    await bench.write(ring_reg(0, RING_CTRL), 0x11)
    await ClockCycles(dut.clk_i, 100)
    assert not bench.starts
    assert await bench.read(ring_reg(0, RING_HEAD)) == 0
    first = image.base
    assert [r["addr"] for r in bench.requests] == [first] * 3
    await image.post(tail)
    await bench.wait_until(lambda: len(bench.starts) == 4 and not bench.done_queue)
    await ClockCycles(dut.clk_i, 100)
    assert [j["ctx"]["job_id"] for j in bench.starts] == [0xD00, 0xD01, 0xD02, 0xD03]
    for n, (job, want) in enumerate(zip(bench.starts, image.expected)):
        diff = compare_ctx(job["ctx"], expected_job_ctx(want, want["desc"], 0, n))
        assert not diff, (n, diff)
    # the fenced pair waits for the ring's earlier jobs
    assert 0 not in bench.starts[3]["busy_ring"]
    assert await bench.read(ring_reg(0, RING_HEAD)) == 6


@cocotb.test()
async def abort_and_disable_with_pairs_in_flight(dut):
    rng = random.Random(30)
    bench = Bench(dut, seed=30)
    bench.done_rule = fetch_error_rule
    await bench.start()
    await setup_completion(bench, 6)
    image = RingImage(bench, 2, 0x90_0000, 5, 1)
    items = []
    for n in range(12):
        items += [random_desc(rng, 0xE00 + n, ext=1), random_ext(rng)]
        if n % 4 == 1:
            items.append(encode_ext(random_ext(rng)))
        if n % 5 == 2:
            items.append(default_desc(job_id=0xE80 + n))
    tail = image.fill(0, items)
    await image.program()
    await image.post(tail)
    # every dispatched job stays dispatched, and the rest run after each restart
    for n in range(10):
        await ClockCycles(dut.clk_i, rng.randrange(5, 40))
        if n % 2:
            await bench.write(REG["ABORT"], 1 << 2)
        else:
            await bench.write(ring_reg(2, RING_CTRL), 0x10)
        await ClockCycles(dut.clk_i, rng.randrange(0, 20))
        await bench.write(ring_reg(2, RING_CTRL), 0x11)
    assert len(bench.starts) < len(image.expected)
    await check_images(bench, [image], 6, reread=True)
    # the restarts discarded lines that had been read
    assert len(bench.requests) > sum(image.consumed.values())


@cocotb.test()
async def ring_setup_locked_while_enabled(dut):
    bench = Bench(dut, seed=32)
    await bench.start()
    base = 0x12_0004_0000
    await bench.write(ring_reg(2, RING_BASE_LO), base & 0xFFFFFFFF)
    await bench.write(ring_reg(2, RING_BASE_HI), base >> 32)
    await bench.write(ring_reg(2, RING_SIZE), 3)
    await bench.write(ring_reg(2, RING_CTRL), 1)
    await bench.write(ring_reg(2, RING_SIZE), 5)
    await bench.write(ring_reg(2, RING_BASE_LO), 0x0008_0000)
    await bench.write(ring_reg(2, RING_BASE_HI), 0x77)
    assert await bench.read(ring_reg(2, RING_SIZE)) == 3
    assert await bench.read(ring_reg(2, RING_BASE_LO)) == 0x0004_0000
    assert await bench.read(ring_reg(2, RING_BASE_HI)) == 0x12
    # the descriptors are read from the base in force
    bench.latency = (2, 4)
    await bench.write(ring_reg(2, RING_TAIL), 2)
    await ClockCycles(dut.clk_i, 40)
    assert [r["addr"] for r in bench.requests] == [base, base + 64]
    # once disabled the ring takes the writes again
    await bench.write(ring_reg(2, RING_CTRL), 0)
    await bench.write(ring_reg(2, RING_SIZE), 5)
    await bench.write(ring_reg(2, RING_BASE_HI), 0x77)
    assert await bench.read(ring_reg(2, RING_SIZE)) == 5
    assert await bench.read(ring_reg(2, RING_BASE_HI)) == 0x77
    assert await bench.read(ring_reg(2, RING_TAIL)) == 0


async def status_idle(bench):
    return (await bench.read(REG["STATUS"]) >> 1) & 1


@cocotb.test()
async def idle_waits_for_reads(dut):
    bench = Bench(dut, seed=33, desc_pause=0.0)
    await bench.start()
    bench.latency = (400, 400)
    for stop in ("disable", "abort"):
        image = RingImage(bench, 0, 0x13_0000, 3, 1)
        image.fill(0, [default_desc(job_id=0xE40 + i) for i in range(3)])
        await image.program()
        await bench.write(ring_reg(0, RING_TAIL), 3)
        await bench.wait_until(lambda: bench.outstanding == 3, limit=40)
        if stop == "disable":
            await bench.write(ring_reg(0, RING_CTRL), 0x10)
        else:
            await bench.write(REG["ABORT"], 1)
        # no completion ring is set up, so no job runs: only the reads keep it busy
        while bench.outstanding:
            assert await status_idle(bench) == 0, (stop, bench.outstanding)
            await ClockCycles(dut.clk_i, 50)
        await ClockCycles(dut.clk_i, 2)
        assert await status_idle(bench) == 1, stop
        # restart the ring at slot 0 for the next round
        await bench.write(ring_reg(0, RING_SIZE), 3)
        bench.requests.clear()

    # a read outstanding on either feature port
    for feat_idle in (0x1, 0x2, 0x3):
        bench.feat_idle = feat_idle
        await ClockCycles(dut.clk_i, 2)
        assert await status_idle(bench) == int(feat_idle == 0x3), feat_idle


@cocotb.test()
async def invalid_descriptor_ignores_flags(dut):
    bench = Bench(dut, seed=34)
    bench.auto_complete = False
    await bench.start()
    await setup_completion(bench, 4)
    # per round: the flags of the second job of ring 0, and whether the check rejects it
    rounds = [(dict(fence=1), True), (dict(fence=1), False), (dict(invalidate=1), True),
              (dict(invalidate=1, fence=1, bypass=0), True), (dict(invalidate=1), False)]
    for n, (flags, invalid) in enumerate(rounds):
        bench.starts.clear()
        top = RingImage(bench, 0, 0x14_0000 + 0x1000 * n, 3, 3)
        top.fill(0, [default_desc(job_id=0xE60 + n), default_desc(job_id=0xE70 + n,
                                                                    rsvd=int(invalid), **flags)])
        low = RingImage(bench, 1, 0x15_0000 + 0x1000 * n, 3, 0)
        low.fill(0, [default_desc(job_id=0xE80 + n)])
        await top.program()
        await top.post(2)
        await bench.wait_until(lambda: len(bench.starts) >= 1)
        await ClockCycles(dut.clk_i, 60)
        await low.program()
        await low.post(1)
        pulses = bench.inval_pulses
        await ClockCycles(dut.clk_i, 100)
        # the first job stays in flight: only an INVALID second job runs beside it,
        # ahead of the lower ring, and without an invalidate
        ids = [j["ctx"]["job_id"] for j in bench.starts]
        if invalid:
            assert ids == [0xE60 + n, 0xE70 + n, 0xE80 + n], (n, ids)
            assert bench.starts[1]["ctx"]["invalid"] == 1
        else:
            assert ids == [0xE60 + n, 0xE80 + n], (n, ids)
        assert bench.inval_pulses == pulses, n
        for job in list(bench.starts):
            bench.done_queue.append((0, job["tag"]))
        await bench.wait_until(lambda: len(bench.starts) == 3)
        for job in bench.starts[len(ids):]:
            bench.done_queue.append((0, job["tag"]))
        await bench.wait_until(lambda: not bench.in_flight and not bench.done_queue)
        ids = [j["ctx"]["job_id"] for j in bench.starts]
        assert sorted(ids) == sorted([0xE60 + n, 0xE70 + n, 0xE80 + n]), (n, ids)
        want_pulses = int("invalidate" in flags and not invalid)
        assert bench.inval_pulses == pulses + want_pulses, (n, bench.inval_pulses - pulses)
        await bench.write(ring_reg(0, RING_CTRL), 0)
        await bench.write(ring_reg(1, RING_CTRL), 0)
        await bench.write(REG["CPL_CONS"], await bench.read(REG["CPL_PROD"]))
