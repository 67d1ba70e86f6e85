"""Target 2 at the top level: from +50 ppm and from -50 ppm, the true offset within 2 ns from the 64th Sync
interval on, with target 4 checked at every update."""

import cocotb

from sync_env import target2


@cocotb.test()
async def test_target2_plus_50ppm(dut):
    """Target 2 from +50 ppm: the true offset within 2 ns from the 64th Sync interval on, through 132 intervals."""
    await target2(dut, 50_000.0, "+50 ppm", "target2_plus_50ppm")


@cocotb.test()
async def test_target2_minus_50ppm(dut):
    """Target 2 from -50 ppm."""
    await target2(dut, -50_000.0, "-50 ppm", "target2_minus_50ppm")
