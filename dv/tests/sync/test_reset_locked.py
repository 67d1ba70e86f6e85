"""A block reset while the servo is locked, and a register access in the first cycle after it."""

import cocotb

from lh_model.grandmaster import clock_cycles
from sync_env import INTERVAL_CYCLES, SERVO, check_delay_reqs, check_trace, closed_loop, gm_settings


@cocotb.test()
async def test_reset_while_locked(dut):
    """A block reset while locked, a register access in the first cycle after it (the servo reads back reset), then
    a coarse step and a new lock."""
    syncs = 110
    bench, first = await closed_loop(dut, syncs, total_syncs=syncs + 100, **gm_settings(20_000.0))
    status = await bench.read(SERVO["STATUS"])
    assert status & 0x10, f"not locked before the reset, status {status:#x}"
    bench.gm.stop_syncs()
    await clock_cycles(dut.clk, INTERVAL_CYCLES // 3)
    await bench.env.reset(1)
    # the access starts in the first cycle after reset
    status = await bench.read(SERVO["STATUS"])
    count = await bench.read(SERVO["CNT_UPDATE"])
    ctrl = await bench.read(SERVO["CTRL"])
    assert (status, count, ctrl) == (0, 0, 0), (status, count, ctrl)
    # the settings come back at their reset values, the tuned defaults
    cfg = bench.cfg
    for name, value in (("KP_ACQ", cfg.kp_acq), ("KI_ACQ", cfg.ki_acq), ("KP_TRK", cfg.kp_trk),
                        ("KI_TRK", cfg.ki_trk), ("FILTER", cfg.delay_shift | cfg.favg_shift << 8),
                        ("STEP_THRESH", cfg.step_thresh), ("LOCK_WINDOW", cfg.lock_window),
                        ("LOCK_COUNT", cfg.lock_count), ("OUTLIER", cfg.outlier_mult | cfg.outlier_max << 8),
                        ("OUTLIER_FLOOR", cfg.outlier_floor), ("HOLDOVER_TIMEOUT", cfg.holdover_timeout)):
        read = await bench.read(SERVO[name])
        assert read == value, f"{name} reads {read:#x} after reset, expected {value:#x}"
    await bench.program()
    updates = len(bench.updates)
    bench.fixed.__init__(bench.cfg)
    bench.real.__init__(bench.cfg, exact=False)
    bench.gm.start_syncs(count=100, first_cycle=bench.env.cycle() + 4)
    await clock_cycles(dut.clk, 100 * INTERVAL_CYCLES + 400)
    status = await bench.read(SERVO["STATUS"])
    steps = await bench.read(SERVO["CNT_STEP"])
    assert status & 0x10, f"no lock after the reset, status {status:#x}"
    assert steps >= 1
    assert len(bench.updates) > updates
    check_trace(bench)
    check_delay_reqs(bench, "reset_while_locked")
    bench.env.finish()
