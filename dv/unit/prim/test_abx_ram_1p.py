import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer


async def start(dut, inputs):
    for name in inputs:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_traffic(dut):
    random.seed(3)
    depth = int(dut.Depth.value)
    width = len(dut.wdata_i)
    await start(dut, ["en_i", "we_i", "addr_i", "wdata_i"])

    model = {}
    expected = None
    reads = 0
    for cycle in range(depth + 3000):
        filling = cycle < depth
        en = filling or random.random() < 0.8
        we = filling or random.random() < 0.4
        addr = cycle if filling else random.randrange(depth)
        wdata = random.getrandbits(width)

        dut.en_i.value = en
        dut.we_i.value = we
        dut.addr_i.value = addr
        dut.wdata_i.value = wdata
        await ReadOnly()

        if expected is not None:
            got = int(dut.rdata_o.value)
            assert got == expected[1], f"access of {expected[0]}: got {got:#x}, want {expected[1]:#x}"
            reads += 1
        # a write returns the old word
        expected = (addr, model[addr]) if en and addr in model else None
        if en and we:
            model[addr] = wdata
        await RisingEdge(dut.clk_i)
    assert reads > 1000
