"""Histograms at the top level: several snapshots with traffic running through each swap, and random
ready on the memory's address and data channels. Every dump must hold
exactly the samples of a contiguous run of its feed's records, binned as the model bins them."""

import cocotb
from rec_env import RecBench, conclude, samples_of

from lh_model.hist import HistConfig
from lh_model.matcher import LINE_A, LINE_B

SEED = 31
LANES = range(16)


@cocotb.test()
async def test_hist_snapshots_through_traffic(dut):
    bench = RecBench(dut, SEED, write_latency=100, read_latency=100, aw_ready=0.6, w_ready=0.7, ar_ready=0.5,
                     handler_delay=(1, 60))
    await bench.start(600_000)
    # feed 1 bins latency from 20 ns in 2 ns steps and skew from -1 us in 64 ns steps
    configs = [HistConfig(), HistConfig(lat_base=20 * 256, lat_shift=9, skew_base=-256_000, skew_shift=14)]
    cfg = configs[1]
    await bench.write(bench.hist_reg(1, "LAT_BASE"), cfg.lat_base)
    await bench.write(bench.hist_reg(1, "LAT_SHIFT"), cfg.lat_shift)
    await bench.write(bench.hist_reg(1, "SKEW_BASE"), cfg.skew_base & 0xFFFF_FFFF)
    await bench.write(bench.hist_reg(1, "SKEW_SHIFT"), cfg.skew_shift)
    await bench.setup_ring(log2=6, buf_timeout=1500)
    bench.line_rate()
    frames = 40
    for feed in range(2):
        for k in range(frames):
            bench.send(feed, LINE_A, range(0x7000 + 32 * k, 0x7000 + 32 * k + 32), lanes=LANES)
    # line B follows one frame at a time with a varying delay, so the skew wanders over many bins
    async def line_b(feed):
        await bench.wait_cycles(20 + 40 * feed)
        for k in range(frames):
            bench.send(feed, LINE_B, range(0x7000 + 32 * k, 0x7000 + 32 * k + 32), lanes=LANES)
            await bench.wait_cycles(bench.rng.randint(100, 180))

    tasks = [cocotb.start_soon(line_b(feed)) for feed in range(2)]
    for _ in range(5):
        await bench.wait_cycles(bench.rng.randint(500, 900))
        await bench.hist_snapshot()
    for task in tasks:
        await task
    await bench.wait_traffic()
    out, counts = await conclude(bench, snapshot=True)
    for feed in range(2):
        samples = samples_of(out[feed][1])
        dumps, rest = bench.check_hist(feed, samples, configs[feed])
        if rest:
            bench.problem(f"histogram {feed}: {len(rest)} samples in no dump")
        if len(dumps) != 6:
            bench.problem(f"histogram {feed}: {len(dumps)} dumps, expected 6")
        used = sum(1 for b in range(64) if any(d["skew"][b] for d in dumps))
        dut._log.info(f"histogram {feed}: {len(dumps)} dumps, totals {[d['lat_total'] for d in dumps]}, "
                      f"{used} skew bins used")
        if used < 3:
            bench.problem(f"test set-up: feed {feed} skew samples fall in {used} bins")
    bench.finish()
