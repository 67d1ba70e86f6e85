"""Target 3 at the top level: uniform +-8 ns delay variation per direction, RMS of the true offset in
steady state, with target 4 checked at every update."""

import cocotb

from sync_env import (INTERVAL_CYCLES, LOG_INTERVAL, TARGET3_RMS_NS, check_delay_reqs, check_target4, check_trace,
                      closed_loop, gm_settings, rms)


@cocotb.test()
async def test_target3_delay_variation(dut):
    """Target 3: uniform +-8 ns per direction, RMS of the true offset over 260 steady-state updates (Sync intervals
    128 to 387) under 1.5 ns, at +50 ppm."""
    steady_from = 128
    updates = 260
    bench, first = await closed_loop(dut, steady_from + updates, **gm_settings(50_000.0, variation_ns=8))
    start = first + steady_from * INTERVAL_CYCLES
    tail = bench.offsets_from(start)
    value = rms(tail)
    steady = sum(1 for cycle, *_ in bench.updates if cycle >= start)
    print(f"FIGURE target 3: RMS true offset {value:.3f} ns over {steady} steady-state updates, max "
          f"{max(abs(v) for v in tail):.3f} ns, +-8 ns per direction at 2^{LOG_INTERVAL} s (limit {TARGET3_RMS_NS} ns)")
    check_target4(bench, "+-8 ns variation")
    check_trace(bench)
    assert steady >= 256
    assert value < TARGET3_RMS_NS, f"RMS {value:.3f} ns"
    check_delay_reqs(bench, "target3_delay_variation")
    bench.env.finish()
