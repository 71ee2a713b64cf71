"""A return on an ID that is not outstanding. The run is registered as expecting the
manager's ReturnWasOutstanding assertion, and it passes only if that assertion, and
no other, fires."""

import cocotb
from cocotb.triggers import ReadOnly

from test_abx_axi_rd_mgr import Directed, reset


@cocotb.test()
async def return_not_outstanding(dut):
    """C12: a second return on an ID already returned, with other reads outstanding."""
    await reset(dut)
    bench = Directed(dut)
    owner = {}
    for n in range(3):
        await bench.request(0x2000 + 64 * n, n)
        _, ident, _ = await bench.next_ar()
        owner[ident] = n
    first = min(owner)
    await bench.return_burst(first, owner[first])
    await ReadOnly()
    assert not int(dut.idle_o.value), "idle with two reads outstanding"
    await bench.tick()

    # the stray return; its response may go anywhere, the assertion must fire
    dut.m_axi_rvalid_i.value = 1
    dut.m_axi_rid_i.value = first
    dut.m_axi_rlast_i.value = 1
    await bench.tick()
    dut.m_axi_rvalid_i.value = 0
    dut.m_axi_rlast_i.value = 0
    for _ in range(3):
        await bench.tick()
