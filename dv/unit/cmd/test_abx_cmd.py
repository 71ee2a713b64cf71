import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from cmd_bench import (BAD, REG, RING_BASE_HI, RING_BASE_LO, RING_CTRL, RING_HEAD, RING_SIZE,
                       RING_TAIL, Bench, counter_reg, default_desc, encode_desc, expected_bad,
                       expected_ctx, ring_reg)

# reset values of the specification's register table, two feature ports built
RESET = {
    REG["ID"]: 0x41425847, REG["VERSION"]: 0x00010000, REG["CTRL"]: 0x1, REG["SPLIT"]: 2048,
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
