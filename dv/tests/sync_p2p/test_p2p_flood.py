"""Target 2 in peer-to-peer mode from +50 ppm while a neighbour floods Pdelay_Req, with target 4 at every update."""

import cocotb

from p2p_env import FloodBench, p2p_run
from sync_env import TARGET2_SYNCS, check_target2


@cocotb.test()
async def test_p2p_target2_flood_plus_50ppm(dut):
    """DR-24 in closed loop: the +50 ppm case of test_p2p_plus while a neighbour sends a Pdelay_Req every ten
    cycles from its own port identity, from just before the restart that puts peer-to-peer in force to the end.
    Our Pdelay_Req taken once in every interval, the requests found with both slots full counted in RQ_FULL,
    samples taken by the servo, every sample, answer and counter of the peer delay group as the model has them,
    and the true offset within 2 ns from the 64th Sync interval on."""
    bench, first = await p2p_run(dut, TARGET2_SYNCS, 50_000.0, bench_class=FloodBench)
    await check_target2(bench, first, "p2p flood +50 ppm")
    await bench.finish_p2p("p2p_target2_flood_plus_50ppm")
    bench.env.finish()
