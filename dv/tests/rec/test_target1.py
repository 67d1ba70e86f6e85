"""Target 1: all four feed ports at line rate with worst-case frames, 1 us memory latency and 4 KB buffers."""

import cocotb
from rec_env import RecBench, conclude, samples_of

from lh_model import records as r
from lh_model.hist import DUMP_RECORDS
from lh_model.matcher import LINE_A, LINE_B

SEED = 11
FRAMES = 150  # frames of 32 messages per port
MEM_LATENCY = 334  # cycles, 1.002 us
SNAP_EVERY = 3000  # cycles between register snapshots of both histogram units
WARMUP = 2500  # cycles from the first frame to the start of the bandwidth window


@cocotb.test()
async def test_target1_line_rate(dut):
    bench = RecBench(dut, SEED, write_latency=MEM_LATENCY, read_latency=MEM_LATENCY)
    await bench.start(300_000)
    # a second boundary 9 us into the traffic, with the period timer of both histogram units at one second
    await bench.set_time(0, 999_988_000)
    for feed in range(2):
        await bench.write(bench.hist_reg(feed, "SNAP_PERIOD"), 1)
    await bench.setup_ring(log2=6, buf_len=4096, buf_timeout=4000, poll=60)
    # software starts the feeds once the ring has fetched its first descriptors, which takes the 1 us read latency
    await bench.wait_cycles(3 * MEM_LATENCY)
    bench.line_rate()
    base = [0x0100_0000, 0xFFFF_F800]
    skew = [bench.rng.randint(40, 300), bench.rng.randint(40, 300)]
    for feed in range(2):
        seqs = [(base[feed] + k) % (1 << 32) for k in range(32 * FRAMES)]
        for k in range(FRAMES):
            bench.send(feed, LINE_A, seqs[32 * k : 32 * k + 32], lanes=range(16))
    start = bench.cycle()
    # line B trails line A by a random skew per feed
    order = sorted(range(2), key=lambda f: skew[f])
    waited = 0
    for feed in order:
        await bench.wait_cycles(skew[feed] - waited)
        waited = skew[feed]
        seqs = [(base[feed] + k) % (1 << 32) for k in range(32 * FRAMES)]
        for k in range(FRAMES):
            bench.send(feed, LINE_B, seqs[32 * k : 32 * k + 32], lanes=range(16))
    await bench.wait_cycles(WARMUP - waited)
    w0, c0 = bench.mem.stats["w_beats"], bench.cycle()
    snaps = 0
    end_of_traffic = start + FRAMES * 110
    while bench.cycle() + SNAP_EVERY < end_of_traffic:
        await bench.wait_cycles(SNAP_EVERY)
        await bench.hist_snapshot()
        snaps += 1
    await bench.wait_cycles(max(0, end_of_traffic - bench.cycle()))
    w1, c1 = bench.mem.stats["w_beats"], bench.cycle()
    await bench.wait_traffic()
    out, counts = await conclude(bench, snapshot=True)
    # histograms: each dump holds a contiguous run of the records' samples
    dumps = []
    for feed in range(2):
        samples = samples_of(out[feed][1])
        dumps.append(bench.check_hist(feed, samples)[0])
    messages = sum(len(o[2]) for o in out)
    pairs = sum(1 for o in out for e in o[0] if e.rtype == r.REC_PAIR)
    solos = sum(1 for o in out for e in o[0] if e.rtype != r.REC_PAIR)
    delivered_pairs = sum(1 for f in range(2) for rec in bench.delivered(f) if rec.rtype == r.REC_PAIR)
    share = (w1 - w0) / (c1 - c0)
    line = (f"target1: {messages} messages on 4 ports, {pairs} pairs expected, {delivered_pairs} pair records "
            f"read back, {solos} one-sided, drops {counts['drop']}, loss records {counts['CNT_LOSS_RECORDS']}, "
            f"lost {counts['lost']}, W beats {100 * share:.1f}% of cycles over {c1 - c0} steady-state cycles, "
            f"outstanding max {bench.mem.max_seen_data} data + {bench.mem.max_seen_wb} write-backs, "
            f"{sum(len(d) for d in dumps)} histogram dumps ({snaps} register requests per feed and one period "
            f"boundary), event lane stalls {sum(bench.stalls)}")
    dut._log.info(line)
    print(line)
    if solos or pairs * 2 != messages:
        bench.problem(f"not every message paired: {solos} one-sided records expected")
    if delivered_pairs != pairs:
        bench.problem(f"{delivered_pairs} pair records read back, {pairs} expected")
    if any(counts["drop"]) or counts["CNT_LOSS_RECORDS"] or any(counts["lost"]):
        bench.problem("records dropped or lost")
    if share >= 0.60:
        bench.problem(f"record traffic {100 * share:.1f}% of the write bandwidth, target below 60%")
    for feed in range(2):
        if len(bench.acc.by_source[2 + feed]) < (snaps + 2) * DUMP_RECORDS:
            bench.problem(f"histogram {feed}: {len(bench.acc.by_source[2 + feed]) // DUMP_RECORDS} dumps, "
                          f"expected at least {snaps + 2}")
    bench.finish()
