"""Snapshot time of every histogram dump header at the top level, against the time model: register requests on an
idle unit, a period request at a second boundary, requests that meet a running dump, and a phase step between them."""

import cocotb
from hist_snap import SnapTimes
from rec_env import RecBench, conclude, samples_of

from lh_model.matcher import LINE_A, LINE_B

SEED = 41
LANES = range(16)
# a dump of 23 records takes a few hundred cycles behind line-rate pair records; requests this far apart meet an
# idle unit
SPACING = 1_500


async def block(bench, base, frames, skew=120):
    for feed in range(2):
        for k in range(frames):
            seqs = range(base[feed] + 32 * k, base[feed] + 32 * k + 32)
            bench.send(feed, LINE_A, seqs, lanes=LANES)
    await bench.wait_cycles(skew)
    for feed in range(2):
        for k in range(frames):
            seqs = range(base[feed] + 32 * k, base[feed] + 32 * k + 32)
            bench.send(feed, LINE_B, seqs, lanes=LANES)


@cocotb.test()
async def test_snapshot_times(dut):
    bench = RecBench(dut, SEED, write_latency=100, read_latency=100)
    await bench.start(400_000)
    snaps = SnapTimes(bench)
    # feed 0 dumps at every second boundary, and the next one is 18 us away
    await bench.set_time(11, 999_982_000)
    await bench.write(bench.hist_reg(0, "SNAP_PERIOD"), 1)
    await bench.setup_ring(log2=6, buf_timeout=1500)
    bench.line_rate()
    await block(bench, [0x4000, 0x9000_0000], 60)
    pending = set()
    for index in range(6):
        await bench.wait_cycles(SPACING)
        if index == 3:
            # two requests behind the one that starts a dump: the first waits for the dump, the second merges into it
            feed = 1
            for _ in range(3):
                await bench.write(bench.hist_reg(feed, "CTRL"), 0x101)
            pending.update(c for c, _ in snaps.requests[feed][-2:])
        else:
            await bench.hist_snapshot(feeds=(index % 2,))
    await bench.wait_traffic()
    # a phase step forward with the feeds quiet, then traffic and requests in the new epoch
    await bench.env.step((3 << 16) * 1_000 + 0x1234)
    await bench.wait_cycles(50)
    await block(bench, [0x4000 + 32 * 60, 0x9000_0000 + 32 * 60], 20)
    await bench.wait_cycles(SPACING)
    await bench.hist_snapshot()
    await bench.wait_traffic()
    out, _ = await conclude(bench, snapshot=True)
    for feed in range(2):
        samples = samples_of(out[feed][1])
        bench.check_hist(feed, samples)
    exact_total = 0
    periods = 0
    for feed in range(2):
        exact = {c for c, _ in snaps.requests[feed]} - pending
        problems, checked = snaps.check(feed, exact=exact)
        for text in problems:
            bench.problem(text)
        exact_total += len(checked)
        kinds = dict(snaps.requests[feed])
        for cycle, seen, _ in checked:
            if kinds[cycle] == "period":
                periods += 1
                if (seen.sec, seen.ns // 3) != (12, 0):
                    bench.problem(f"period snapshot at {seen}, expected the first bus time of second 12")
        dut._log.info(f"histogram {feed}: {len(snaps.requests[feed])} requests, {len(checked)} headers checked "
                      f"exactly: {[(c, str(t)) for c, t, _ in checked]}")
    if periods != 1:
        bench.problem(f"{periods} period snapshots checked, expected 1")
    if exact_total < 8:
        bench.problem(f"test set-up: only {exact_total} headers checked exactly")
    bench.finish()
