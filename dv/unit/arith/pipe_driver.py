import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

CLOCK_NS = 2.5


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    dut.rst_ni.value = 0
    dut.valid_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


async def run_vectors(dut, vectors, latency, output, expect, seed, bubble_rate=0.3, late=()):
    """Drive vectors with random bubbles and check every result in order at a fixed latency.

    vectors: list of dicts of input name to integer value.
    expect: function of one vector returning the expected output bits.
    late: input names that the design samples one cycle after valid_i.
    """
    rng = random.Random(seed)
    await reset(dut)
    pending = deque()
    mismatches = []
    checked = 0
    cycle = 0
    index = 0
    previous = None

    while index < len(vectors) or pending:
        # outputs of the cycle that just ended, read before the inputs change
        if int(dut.valid_o.value):
            assert pending, f"valid_o with nothing in flight at cycle {cycle}"
            issued, vector = pending.popleft()
            assert cycle - issued == latency, f"latency {cycle - issued}, expected {latency}"
            got = int(getattr(dut, output).value)
            want = expect(vector)
            checked += 1
            if got != want:
                mismatches.append((vector, got, want))
        elif pending:
            assert cycle - pending[0][0] < latency, f"result missing at cycle {cycle}"

        if index < len(vectors) and rng.random() >= bubble_rate:
            for name, value in vectors[index].items():
                if name not in late:
                    getattr(dut, name).value = value
            dut.valid_i.value = 1
            pending.append((cycle, vectors[index]))
            current = vectors[index]
            index += 1
        else:
            dut.valid_i.value = 0
            current = None
            # garbage on idle operands to show they are ignored
            for name in vectors[0]:
                if name not in late:
                    handle = getattr(dut, name)
                    handle.value = rng.getrandbits(len(handle))
        for name in late:
            handle = getattr(dut, name)
            handle.value = previous[name] if previous is not None else rng.getrandbits(len(handle))
        previous = current
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        cycle += 1

    for vector, got, want in mismatches[:20]:
        dut._log.error("%s: got %08x, expected %08x", {k: hex(v) for k, v in vector.items()}, got, want)
    assert checked == len(vectors), f"checked {checked} of {len(vectors)}"
    assert not mismatches, f"{len(mismatches)} of {checked} results differ"
    return checked
