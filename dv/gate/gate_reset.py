# Netlist reset check shared by both blocks

import logging

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10
RESET_CYCLES = 8
IDLE_CYCLES = 32

# Register ports of both blocks: ready and valid outputs, and inputs held idle
BUS_OUTPUTS = (
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_arready",
    "s_axil_bvalid",
    "s_axil_rvalid",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "o_irq",
)
BUS_INPUTS = (
    "s_axil_awvalid",
    "s_axil_awaddr",
    "s_axil_awprot",
    "s_axil_wvalid",
    "s_axil_wdata",
    "s_axil_wstrb",
    "s_axil_bready",
    "s_axil_arvalid",
    "s_axil_araddr",
    "s_axil_arprot",
    "s_axil_rready",
    "m_axi_awready",
    "m_axi_wready",
    "m_axi_bvalid",
    "m_axi_bid",
    "m_axi_bresp",
)


async def reset_from_x(dut, outputs, inputs):
    """Every control output is known and low in reset, and known after it."""
    log = logging.getLogger("cocotb.gate")

    def unknown():
        return [name for name in outputs if not getattr(dut, name).value.is_resolvable]

    # Drive known inputs and hold the reset before the first edge
    dut.i_clk.value = 0
    dut.i_rst_n.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")

    # Check that the start state is unknown, or the test proves nothing
    start_unknown = unknown()
    log.info("before the first edge, unknown: %s", ", ".join(start_unknown) or "none")
    assert start_unknown, "no control output starts unknown"

    Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)

    # Check the outputs in every cycle of reset after the first edge
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.i_clk)
        missing = unknown()
        assert not missing, f"reset cycle {cycle}: unknown {', '.join(missing)}"
        high = [name for name in outputs if int(getattr(dut, name).value) != 0]
        assert not high, f"reset cycle {cycle}: high in reset {', '.join(high)}"
    log.info("%d reset cycles: every control output known and low", RESET_CYCLES)

    # Release the reset and check the idle block
    dut.i_rst_n.value = 1
    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.i_clk)
        missing = unknown()
        assert not missing, f"cycle {cycle} after reset: unknown {', '.join(missing)}"
    log.info("%d cycles after reset: every control output known", IDLE_CYCLES)
