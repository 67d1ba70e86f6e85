"""Short case reduced from the stress test: a hard reset of a few cycles while frames arrive, after a set and a
step, then traffic straight on. Every stamp after the reset must be taken from time zero in epoch 0."""

import os
import sys

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "top"))

from env import bring_up  # noqa: E402
from lh_model.tod import Ts  # noqa: E402


async def short_reset_case(dut, cycles, slew=False, line_rate=True):
    env = await bring_up(dut, 40_000, seed=int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    # beats faster than the wire overlap in wire time, so stamps of one port may go backward there
    env.checker.monotonic = line_rate
    await env.set_time(Ts(1000, 900_000_000, 0))
    await env.step(5_000 << 16)
    if slew:
        await env.slew(-3_000 << 16, 0x0064_0000)
    await ClockCycles(dut.clk, 20)
    env.send_feed_traffic(frames=12, seq_base=0x100, ports=[1], line_rate=line_rate)
    await ClockCycles(dut.clk, 300)
    await env.reset(cycles)
    await env.wait_idle()
    env.finish()


@cocotb.test()
async def test_reset_2_cycles(dut):
    """Reset held for two cycles in mid-traffic."""
    await short_reset_case(dut, 2)


@cocotb.test()
async def test_reset_8_cycles(dut):
    """Reset held for eight cycles in mid-traffic."""
    await short_reset_case(dut, 8)


@cocotb.test()
async def test_reset_2_cycles_in_slew(dut):
    """Reset held for two cycles in mid-traffic while a slew runs."""
    await short_reset_case(dut, 2, slew=True)


@cocotb.test()
async def test_reset_8_cycles_in_slew(dut):
    """Reset held for eight cycles in mid-traffic while a slew runs."""
    await short_reset_case(dut, 8, slew=True)


@cocotb.test()
async def test_reset_2_cycles_full_rate(dut):
    """Reset held for two cycles while beats arrive in every cycle, so a beat falls in the first cycle after it."""
    await short_reset_case(dut, 2, line_rate=False)


@cocotb.test()
async def test_reset_8_cycles_full_rate(dut):
    """Reset held for eight cycles while beats arrive in every cycle."""
    await short_reset_case(dut, 8, line_rate=False)

