"""Target 3 at the top level: uniform +-8 ns delay variation per direction, RMS of the true offset in
steady state, with target 4 checked at every update."""

import cocotb

from sync_env import TARGET3_STEADY_FROM, TARGET3_UPDATES, check_delay_reqs, check_target3, closed_loop, gm_settings


@cocotb.test()
async def test_target3_delay_variation(dut):
    """Target 3: uniform +-8 ns per direction, RMS of the true offset over 260 steady-state updates (Sync intervals
    128 to 387) under 1.5 ns, at +50 ppm."""
    bench, first = await closed_loop(dut, TARGET3_STEADY_FROM + TARGET3_UPDATES,
                                     **gm_settings(50_000.0, variation_ns=8))
    check_target3(bench, first, "")
    check_delay_reqs(bench, "target3_delay_variation")
    bench.env.finish()
