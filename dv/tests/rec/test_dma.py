"""Record writer at the top level: quiet feeds, a full ring, ring resets, AXI errors and bad descriptors. Every test
reads the records back through the descriptor ring, compares them with the matcher model and checks that records
delivered plus records reported lost equal records produced."""

import cocotb
from rec_env import RecBench, conclude, ring_reset, traffic

from lh_model.hist import DUMP_RECORDS, parse_dump
from lh_model.matcher import LINE_A, LINE_B
from lh_model.recwriter import ST_BAD, ST_DONE, ST_ERROR, ST_LOSS, ST_RESET, ST_TIMEOUT, RingModel

SEED = 21


@cocotb.test()
async def test_quiet_feed(dut):
    """Four pairs on one feed: they reach memory in a buffer completed by the buffer timeout within the stated
    bound of being offered (DR-03)."""
    latency = 40
    bench = RecBench(dut, SEED, write_latency=latency, read_latency=latency)
    await bench.start(100_000)
    flush_time, buf_timeout = 64, 1500
    await bench.setup_ring(log2=3, flush_time=flush_time, buf_timeout=buf_timeout, poll=8)
    bench.line_rate()
    bench.send(0, LINE_A, range(500, 504))
    await bench.wait_cycles(30)
    bench.send(0, LINE_B, range(500, 504))
    await bench.wait_traffic()
    sent = bench.cycle()
    bound = 2 * flush_time + buf_timeout + 2 * latency + 20
    while not bench.completions and bench.cycle() < sent + 3 * bound:
        await bench.wait_cycles(8)
    seen = bench.cycle()
    # the last record is offered 7 cycles after its lookup; the harvest polls every 8 cycles and a read takes 4
    if not bench.completions or seen - sent > bound + 8 + 12:
        bench.problem(f"records visible {seen - sent} cycles after the last event, bound {bound}")
    elif bench.completions[0].status != ST_DONE | ST_TIMEOUT or bench.completions[0].byte_count != 4 * 32:
        comp = bench.completions[0]
        bench.problem(f"quiet buffer status {comp.status:#x} byte count {comp.byte_count}")
    dut._log.info(f"quiet feed: records visible {seen - sent} cycles after the last event (bound {bound})")
    await conclude(bench, drain=False)
    bench.finish()


@cocotb.test()
async def test_full_ring_with_snapshot(dut):
    """Two buffers for a long burst of traffic: the ring runs dry, matcher records are dropped and reported by
    loss records, and histogram snapshots requested while the ring is full wait and lose nothing (DR-03, DR-10)."""
    bench = RecBench(dut, SEED + 1, write_latency=100, read_latency=100)
    await bench.start(400_000)
    await bench.setup_ring(log2=5, post=2, buf_timeout=1500)
    bench.harvesting = False
    await traffic(bench, 20)
    # wait until records are being dropped, then snapshot both histograms
    for _ in range(400):
        if await bench.read("LH_DMA_CNT_DROP0") > 0:
            break
        await bench.wait_cycles(10)
    else:
        bench.problem("no drop while the ring was full")
    await bench.hist_snapshot()
    await bench.wait_cycles(600)
    await bench.hist_snapshot()
    await bench.wait_traffic()
    await bench.wait_cycles(300)
    bench.harvesting = True
    await bench.harvest_once()
    out, counts = await conclude(bench, allow_lost=True, snapshot=True)
    if not any(counts["drop"]) or not counts["CNT_LOSS_RECORDS"]:
        bench.problem(f"test set-up: no drops ({counts['drop']}) or loss records")
    for feed in range(2):
        if counts["drop"][feed] != bench.acc.reported[feed]:
            bench.problem(f"feed {feed}: cnt_drop {counts['drop'][feed]} != reported {bench.acc.reported[feed]}")
        dumps = bench.check_samples_in_dumps(feed, out[feed][0])
        if len(dumps) != 3:
            bench.problem(f"feed {feed}: {len(dumps)} dumps, expected 3")
    with_loss = [c for c in bench.completions if c.status & ST_LOSS]
    if not with_loss:
        bench.problem("no buffer has LOSS set")
    bench.finish()


@cocotb.test()
async def test_ring_reset_mid_traffic(dut):
    """A ring reset with bursts in flight and, first, with the ring full and a loss record waiting: the records
    discarded are counted lost by source, and the ring works again afterwards (DR-03, DR-10)."""
    bench = RecBench(dut, SEED + 2, write_latency=200, read_latency=200)
    await bench.start(600_000)
    await bench.setup_ring(log2=4, post=1, buf_timeout=1500)
    bench.harvesting = False
    await traffic(bench, 30)
    for _ in range(400):
        if await bench.read("LH_DMA_CNT_DROP1") > 0:
            break
        await bench.wait_cycles(10)
    await bench.hist_snapshot()
    await ring_reset(bench, log2=4, buf_timeout=1500)
    await bench.wait_cycles(1500)
    await ring_reset(bench, log2=4, buf_timeout=1500)
    await bench.wait_traffic()
    out, counts = await conclude(bench, allow_lost=True, snapshot=True)
    resets = [c for c in bench.completions if c.status & ST_RESET]
    if not resets or not any(counts["lost"]):
        bench.problem(f"test set-up: {len(resets)} buffers completed by a reset, lost {counts['lost']}")
    bench.finish()


@cocotb.test()
async def test_bresp_error(dut):
    """A data burst answered with SLVERR while its buffer is full and the next one is open, at line rate with
    1 us latency: the ring stops, the buffers complete in order with ERROR, and the accounting holds. The ring is
    then reset and used again."""
    bench = RecBench(dut, SEED + 3, write_latency=334, read_latency=334)
    await bench.start(600_000)
    # the data burst at the middle of the ninth buffer fails
    fail_at = 0x10_0000 + 8 * 4096 + 2048
    bench.mem.b_error_ranges = [(fail_at, fail_at + 256)]
    await bench.setup_ring(log2=5, buf_timeout=2000)
    await bench.wait_cycles(1000)
    await traffic(bench, 40)
    for _ in range(1000):
        if (await bench.read("LH_DMA_STATUS")) & 3 == 3:
            break
        await bench.wait_cycles(20)
    status = await bench.read("LH_DMA_STATUS")
    err = (await bench.read("LH_DMA_ERR_ADDR_LO")) | (await bench.read("LH_DMA_ERR_ADDR_HI")) << 32
    if status & 3 != 3 or (status >> 8) & 0xF0 != 0x10:
        bench.problem(f"status {status:#x} after a data B error, expected the error state and code 0x1r")
    await bench.wait_cycles(1200)
    await bench.harvest_once()
    errored = [c for c in bench.completions if c.status & ST_ERROR]
    if not errored:
        bench.problem("no buffer completed with ERROR")
    else:
        first = errored[0]
        if not first.addr <= err < first.addr + first.length:
            bench.problem(f"error address {err:#x} outside the first ERROR buffer at {first.addr:#x}")
        if first.byte_count != err - first.addr:
            bench.problem(f"first ERROR buffer holds {first.byte_count} bytes, the failed burst starts at "
                          f"{err - first.addr}")
        for comp in errored[1:]:
            if comp.byte_count:
                bench.problem(f"later ERROR buffer {comp.index} has {comp.byte_count} bytes")
    bench.mem.b_error_ranges = []
    await ring_reset(bench, log2=5, buf_timeout=2000)
    await bench.wait_traffic()
    await conclude(bench, allow_lost=True)
    dut._log.info(f"errored buffers {[(c.index, hex(c.status), c.byte_count) for c in errored]}")
    bench.finish()


@cocotb.test()
async def test_rresp_error(dut):
    """The fourth descriptor read is answered with SLVERR: that descriptor and later ones are not used, the ring
    stops with code 0x3r, and the records are delivered or counted lost."""
    bench = RecBench(dut, SEED + 4, write_latency=60, read_latency=60)
    await bench.start(400_000)
    bench.mem.r_error_indices = {3}
    await bench.setup_ring(log2=4, buf_timeout=1500)
    await bench.wait_cycles(300)
    await traffic(bench, 16)
    await bench.wait_traffic()
    status = await bench.read("LH_DMA_STATUS")
    if status & 3 != 3 or (status >> 8) & 0xF0 != 0x30:
        bench.problem(f"status {status:#x} after a descriptor read error, expected the error state and 0x3r")
    used = {c.addr for c in bench.completions}
    bench.mem.r_error_indices = set()
    await ring_reset(bench, log2=4, buf_timeout=1500)
    await bench.wait_cycles(200)
    await traffic(bench, 4, bases=(0x50_0000, 0x60_0000))
    await bench.wait_traffic()
    await conclude(bench, allow_lost=True)
    dut._log.info(f"buffers used before the reset: {len(used)}")
    bench.finish()


@cocotb.test()
async def test_bad_descriptors(dut):
    """Misaligned, short and ragged buffers between good ones complete at once with BAD and no bytes, and every
    record lands in the good buffers (DR-08)."""
    bench = RecBench(dut, SEED + 5, write_latency=100, read_latency=100)
    await bench.start(300_000)
    ring_base, buf_base = 0x1_0000, 0x10_0000
    probe = RingModel(bench.mem, ring_base, 4, buf_base, 4096)
    # misaligned, short and ragged buffers at ring indices 1, 3 and 4
    bad = {
        1: (probe.buffer_addr(1) + 0x10, 4096),
        3: (probe.buffer_addr(3), 2048),
        4: (probe.buffer_addr(4), 4096 + 32),
    }
    await bench.setup_ring(log2=4, buf_timeout=1500, post=0)
    bench.ring.override.update(bad)
    tail = bench.ring.post()
    await bench.write("LH_DMA_RING_TAIL", tail)
    await bench.wait_cycles(400)
    await traffic(bench, 16)
    await bench.wait_traffic()
    out, counts = await conclude(bench)
    marked = sorted(c.index for c in bench.completions if c.status & ST_BAD)
    if marked[:3] != [1, 3, 4] or counts["CNT_BAD_DESC"] < 3:
        bench.problem(f"BAD on descriptors {marked}, CNT_BAD_DESC {counts['CNT_BAD_DESC']}")
    bench.finish()


@cocotb.test()
async def test_ring_reset_in_dump(dut):
    """A ring reset while both histogram dumps are being written under line-rate traffic: every dump record is
    delivered or counted lost by its source, and the dump after the restart arrives whole (DR-10)."""
    bench = RecBench(dut, SEED + 6, write_latency=300, read_latency=300)
    await bench.start(400_000)
    await bench.setup_ring(log2=4, buf_timeout=1500)
    await bench.wait_cycles(700)
    await traffic(bench, 16)
    await bench.wait_cycles(900)
    await bench.hist_snapshot()
    await bench.wait_cycles(bench.rng.randint(0, 20))
    await ring_reset(bench, log2=4, buf_timeout=1500)
    before_restart = len(bench.completions)
    await bench.wait_traffic()

    # one dump from the request above and one from the snapshot in conclude
    out, counts = await conclude(bench, allow_lost=True, snapshot=True, hist_records=[2 * DUMP_RECORDS] * 2)
    cut = 0
    for feed in range(2):
        source = 2 + feed
        early = sum(1 for comp in bench.completions[:before_restart] for rec in comp.records
                    if rec.source == source)
        lost = counts["lost"][source]
        delivered = bench.acc.delivered[source]
        dut._log.info(f"histogram {feed}: {early} records before the restart, {delivered} delivered, {lost} lost")
        if 0 < early < DUMP_RECORDS or lost:
            cut += 1
        last = bench.acc.by_source[source][-DUMP_RECORDS:]
        try:
            parse_dump(last)
        except ValueError as err:
            bench.problem(f"histogram {feed}: the dump after the restart is not whole: {err}")
    if not cut:
        bench.problem("test set-up: the ring reset did not fall inside either dump")
    bench.finish()
