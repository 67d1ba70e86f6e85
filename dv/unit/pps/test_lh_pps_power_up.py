"""Power-up of lh_pps from the simulator's random start state. This module must come first in the suite's list,
because only the first test of a run sees that state."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from pps_model import ADDEND_NOMINAL, Bus, BusGen, PpsModel
from test_lh_pps import PpsEnv, check_register_reset, check_reset_outputs

IDLE_CYCLES = 64


async def record_reset(dut, levels):
    """i_rst_n as sampled at every rising edge."""
    while True:
        await RisingEdge(dut.clk)
        levels.append(int(dut.rst_n.value))


@cocotb.test()
async def test_one_cycle_power_up_reset(dut):
    """i_rst_n low at the first clock edge only, rising just after it as the top level's reset does, every other
    input idle and the counter restarting from zero: from cycle 0 every output holds its reset value for 64 cycles
    against the model, no assertion fires, and then every register reads its reset value."""
    assert int(dut.cycles.value) == 0, "a clock edge came before this test, so the start state is not random"
    levels = []
    cocotb.start_soon(record_reset(dut, levels))

    # Idle inputs and reset before the first edge
    env = PpsEnv(dut)
    env.drive_reset_inputs()
    dut.addend.value = ADDEND_NOMINAL
    env.drive_bus(Bus())
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    env.gen = BusGen(hold=4)
    env.model = PpsModel()

    for _ in range(IDLE_CYCLES):
        check_reset_outputs(env)
        await env.tick()
    check_reset_outputs(env)
    assert levels[0] == 0 and all(levels[1:]) and len(levels) >= IDLE_CYCLES, f"i_rst_n at the edges: {levels}"

    await check_register_reset(env)
