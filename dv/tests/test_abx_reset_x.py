import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotb.types import Logic, LogicArray
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from abx_tb.env import REG_ID, REG_VERSION

# valid, ready and interrupt outputs of the block, with the value that the
# specification gives each once the block is idle after reset (None: either)
CONTROL_OUTPUTS = {
    "s_axil_awready": None,
    "s_axil_wready": None,
    "s_axil_bvalid": 0,
    "s_axil_arready": None,
    "s_axil_rvalid": 0,
    "m_axi_desc_arvalid": 0,
    "m_axi_desc_rready": 1,
    "m_axi_feat0_arvalid": 0,
    "m_axi_feat0_rready": 1,
    "m_axi_feat1_arvalid": 0,
    "m_axi_feat1_rready": 1,
    "m_axi_out_awvalid": 0,
    "m_axi_out_wvalid": 0,
    "m_axi_out_bready": 1,
    "irq": 0,
}

# inputs that qualify a transfer are held low, every other input is unknown
QUIET_INPUTS = [
    "s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
    "m_axi_desc_arready", "m_axi_desc_rvalid", "m_axi_feat0_arready", "m_axi_feat0_rvalid",
    "m_axi_feat1_arready", "m_axi_feat1_rvalid", "m_axi_out_awready", "m_axi_out_wready",
    "m_axi_out_bvalid",
]
UNKNOWN_INPUTS = [
    "s_axil_awaddr", "s_axil_awprot", "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr",
    "s_axil_arprot", "m_axi_desc_rid", "m_axi_desc_rdata", "m_axi_desc_rresp", "m_axi_desc_rlast",
    "m_axi_feat0_rid", "m_axi_feat0_rdata", "m_axi_feat0_rresp", "m_axi_feat0_rlast",
    "m_axi_feat1_rid", "m_axi_feat1_rdata", "m_axi_feat1_rresp", "m_axi_feat1_rlast",
    "m_axi_out_bid", "m_axi_out_bresp",
]

RESET_CYCLES = 10
IDLE_CYCLES = 64


def unknown(signal):
    width = len(signal)
    return Logic("X") if width == 1 and not isinstance(signal.value, LogicArray) \
        else LogicArray("X" * width)


def level(signal):
    return str(signal.value)


def known(text):
    return set(text) <= {"0", "1"}


def outputs(dut):
    """Every output port of the testbench top, by name."""
    names = []
    for handle in dut:
        name = handle._name
        if name.startswith(("s_axil_", "m_axi_")) or name == "irq":
            if name not in QUIET_INPUTS and name not in UNKNOWN_INPUTS:
                names.append(name)
    return sorted(names)


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Every flop starts unknown and reset is low from time 0; after its release every
    control output must be known."""
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    for name in QUIET_INPUTS:
        getattr(dut, name).value = 0
    for name in UNKNOWN_INPUTS:
        getattr(dut, name).value = unknown(getattr(dut, name))
    dut.rst_n.value = 0
    faults = []

    # reset asserted: every valid and ready output low
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        for name in CONTROL_OUTPUTS:
            text = level(getattr(dut, name))
            if text != "0" and (name != "irq" or not known(text)):
                faults.append(f"{name} is {text} in reset cycle {cycle}")
    dut.rst_n.value = 1

    # out of reset and idle: every control output known, and as specified once settled
    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.clk)
        for name, want in CONTROL_OUTPUTS.items():
            text = level(getattr(dut, name))
            if not known(text):
                faults.append(f"{name} is {text} in cycle {cycle} after reset")
            elif cycle >= 3 and want is not None and int(text) != want:
                faults.append(f"{name} is {text} in cycle {cycle} after reset, not {want}")

    unknown_outputs = [name for name in outputs(dut) if not known(level(getattr(dut, name)))]
    dut._log.info("control outputs checked: %s", " ".join(CONTROL_OUTPUTS))
    dut._log.info("outputs still holding X after %d idle cycles: %s", IDLE_CYCLES,
                  " ".join(unknown_outputs) or "none")
    assert not faults, "; ".join(faults[:20]) + (f" and {len(faults) - 20} more" if len(faults) > 20 else "")

    # the block answers its register port from the reset state
    lite = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                         reset_active_level=False)
    for address, value in ((REG_ID, 0x41425847), (REG_VERSION, 0x00010100)):
        response = await lite.read(address, 4)
        got = struct.unpack("<I", response.data)[0]
        assert int(response.resp) == 0 and got == value, \
            f"register {address:#x} read {got:#x} ({response.resp}), specification {value:#x}"
