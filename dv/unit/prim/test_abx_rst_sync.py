import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer


async def out_after_edges(dut, edges):
    values = []
    for _ in range(edges):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        values.append(int(dut.rst_no.value))
    return values


@cocotb.test()
async def assert_and_release(dut):
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    assert await out_after_edges(dut, 2) == [0, 0]
    await Timer(2, unit="ns")
    dut.rst_ni.value = 1
    assert await out_after_edges(dut, 3) == [0, 1, 1]

    # assertion between edges reaches the output at once
    await Timer(3, unit="ns")
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    assert int(dut.rst_no.value) == 0

    assert await out_after_edges(dut, 3) == [0, 0, 0]
    await Timer(2, unit="ns")
    dut.rst_ni.value = 1
    assert await out_after_edges(dut, 4) == [0, 1, 1, 1]

    # a short pulse still resets for two edges after release
    await Timer(2, unit="ns")
    dut.rst_ni.value = 0
    await Timer(2, unit="ns")
    assert int(dut.rst_no.value) == 0
    dut.rst_ni.value = 1
    assert await out_after_edges(dut, 3) == [0, 1, 1]
