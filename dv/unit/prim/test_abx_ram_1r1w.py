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
    random.seed(2)
    depth = int(dut.Depth.value)
    width = len(dut.wr_data_i)
    await start(dut, ["wr_en_i", "rd_en_i", "wr_addr_i", "rd_addr_i", "wr_data_i"])

    model = {}
    expected = None
    reads = 0
    for cycle in range(depth + 3000):
        filling = cycle < depth
        wr_en = filling or random.random() < 0.5
        wr_addr = cycle if filling else random.randrange(depth)
        wr_data = random.getrandbits(width)
        rd_en = not filling and random.random() < 0.6
        if rd_en and random.random() < 0.2:
            rd_addr = wr_addr
        else:
            rd_addr = random.randrange(depth)

        dut.wr_en_i.value = wr_en
        dut.wr_addr_i.value = wr_addr
        dut.wr_data_i.value = wr_data
        dut.rd_en_i.value = rd_en
        dut.rd_addr_i.value = rd_addr
        await ReadOnly()

        if expected is not None:
            got = int(dut.rd_data_o.value)
            assert got == expected[1], f"read of {expected[0]}: got {got:#x}, want {expected[1]:#x}"
            reads += 1
        expected = (rd_addr, model[rd_addr]) if rd_en else None
        if wr_en:
            model[wr_addr] = wr_data
        await RisingEdge(dut.clk_i)
    assert reads > 1000
