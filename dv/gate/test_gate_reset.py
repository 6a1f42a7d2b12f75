# Netlist reset from unknown state

import cocotb

from gate_reset import BUS_INPUTS, BUS_OUTPUTS, reset_from_x


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known and low in reset, and known after it."""
    await reset_from_x(dut, BUS_OUTPUTS + ("o_emit",), BUS_INPUTS + ("i_adc_valid", "i_adc_data"))
