# SPAD netlist reset from unknown state

import logging

import cocotb

from gate_reset import BUS_INPUTS, BUS_OUTPUTS, reset_from_x


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known and low in reset, and known after it."""
    logging.getLogger("cocotb.gate").info("netlist with %d channels", int(dut.o_channels.value))
    await reset_from_x(dut, BUS_OUTPUTS + ("o_shot",), BUS_INPUTS + ("i_res_valid", "i_res_tag", "i_res_hit", "i_res_code"))
