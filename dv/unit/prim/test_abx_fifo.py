import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge


async def reset(dut):
    dut.push_valid_i.value = 0
    dut.push_data_i.value = 0
    dut.pop_ready_i.value = 0
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


class Checker:
    def __init__(self, dut):
        self.dut = dut
        self.width = len(dut.push_data_i)
        self.depth = int(dut.Depth.value)
        self.model = deque()
        self.pushed = 0
        self.popped = 0
        self.pending = None

    def offer(self, want_push):
        """Keep an unaccepted push and its data, as the handshake rule asks."""
        if self.pending is None and want_push:
            self.pending = random.getrandbits(self.width)
        return self.pending

    async def cycle(self, want_push, pop_ready):
        dut = self.dut
        data = self.offer(want_push)
        push_valid = data is not None
        data = data or 0
        dut.push_valid_i.value = push_valid
        dut.push_data_i.value = data
        dut.pop_ready_i.value = pop_ready
        await ReadOnly()

        count = int(dut.count_o.value)
        assert count == len(self.model), f"count_o {count}, model {len(self.model)}"
        push_ready = int(dut.push_ready_o.value)
        assert push_ready == (len(self.model) < self.depth), "push_ready_o"
        pop_valid = int(dut.pop_valid_o.value)
        assert pop_valid == (len(self.model) > 0), "pop_valid_o"

        popped = pop_valid and pop_ready
        if popped:
            got = int(dut.pop_data_o.value)
            want = self.model.popleft()
            assert got == want, f"pop {self.popped}: got {got:#x}, want {want:#x}"
            self.popped += 1
        if push_valid and push_ready:
            self.model.append(data)
            self.pushed += 1
            self.pending = None
        await RisingEdge(dut.clk_i)
        return popped


@cocotb.test()
async def random_traffic(dut):
    random.seed(1)
    await reset(dut)
    check = Checker(dut)
    for phase in range(6):
        push_rate, pop_rate = [(0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 0.5), (0.5, 1.0), (1.0, 1.0)][phase]
        for _ in range(400):
            await check.cycle(
                random.random() < push_rate,
                random.random() < pop_rate,
            )
    assert check.popped > 1000


@cocotb.test()
async def fill_and_drain(dut):
    await reset(dut)
    check = Checker(dut)
    for _ in range(check.depth + 3):
        await check.cycle(1, 0)
    assert len(check.model) == check.depth
    # the push left waiting at full goes in once the drain starts
    for _ in range(check.depth + 3):
        await check.cycle(0, 1)
    assert check.popped == check.depth + 1
    assert not check.model


@cocotb.test()
async def full_rate(dut):
    await reset(dut)
    check = Checker(dut)
    await check.cycle(1, 0)
    streak = 0
    for _ in range(300):
        streak += await check.cycle(1, 1)
    assert streak == 300, f"{streak} pops in 300 cycles"
