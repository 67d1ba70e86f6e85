"""Target 3 in peer-to-peer mode: uniform +-8 ns delay variation in each direction of the link."""

import cocotb

from p2p_env import p2p_run
from sync_env import TARGET3_STEADY_FROM, TARGET3_UPDATES, check_target3


@cocotb.test()
async def test_p2p_target3_delay_variation(dut):
    """Uniform +-8 ns per direction at +50 ppm through a one-step peer, on the Syncs, our Pdelay_Req and the
    answers alike: the RMS of the true offset over 260 steady-state updates under 1.5 ns."""
    bench, first = await p2p_run(dut, TARGET3_STEADY_FROM + TARGET3_UPDATES, 50_000.0, variation_ns=8,
                                 two_step=False)
    check_target3(bench, first, " p2p")
    await bench.finish_p2p("p2p_target3_delay_variation")
    bench.env.finish()
