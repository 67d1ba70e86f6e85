"""Target 2 in peer-to-peer mode from -50 ppm, with target 4 at every update."""

import cocotb

from p2p_env import p2p_run
from sync_env import TARGET2_SYNCS, check_target2


@cocotb.test()
async def test_p2p_target2_minus_50ppm(dut):
    """From -50 ppm through a two-step peer, as the +50 ppm case."""
    bench, first = await p2p_run(dut, TARGET2_SYNCS, -50_000.0)
    await check_target2(bench, first, "p2p -50 ppm")
    await bench.finish_p2p("p2p_target2_minus_50ppm")
    bench.env.finish()
