"""Target 2 in peer-to-peer mode from +50 ppm, with target 4 at every update."""

import cocotb

from p2p_env import p2p_run
from sync_env import TARGET2_SYNCS, check_target2


@cocotb.test()
async def test_p2p_target2_plus_50ppm(dut):
    """From +50 ppm through a two-step peer that also sends its own Pdelay_Req: the true offset within 2 ns from the
    64th Sync interval on, and every sample, answer and counter of the peer delay group as the model has them."""
    bench, first = await p2p_run(dut, TARGET2_SYNCS, 50_000.0)
    await check_target2(bench, first, "p2p +50 ppm")
    await bench.finish_p2p("p2p_target2_plus_50ppm")
    bench.env.finish()
