"""Pairing at the top level: every record read back through the descriptor ring is compared with the matcher model."""

import cocotb
from rec_env import RecBench, conclude

from lh_model import records as r
from lh_model.matcher import LINE_A, LINE_B

SEED = 1
LANES = range(16)


def frames_of(start, count, per_frame=32):
    return [list(range(start + k * per_frame, start + (k + 1) * per_frame)) for k in range(count)]


@cocotb.test()
async def test_pairing_skew_gaps_duplicates(dut):
    """Both lines with skew inside the window, either line first, gaps on each line, duplicates, a third copy
    after a pair, and late copies once line A has moved on by more than the window."""
    bench = RecBench(dut, SEED)
    await bench.start(400_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    base = [0x1000, 0x7FFF_F000]
    frames = [frames_of(base[0], 24), frames_of(base[1], 24)]
    # feed 0: A leads by 6 frames; frames 5 and 6 missing on B, frame 12 missing on A; frame 3 twice on A
    a0 = [f for k, f in enumerate(frames[0]) if k != 12]
    a0.insert(4, frames[0][3])
    b0 = [f for k, f in enumerate(frames[0]) if k not in (5, 6)]
    # feed 1: B leads by 3 frames; frame 20 missing on B; frame 2 twice on B
    a1 = list(frames[1])
    b1 = [f for k, f in enumerate(frames[1]) if k != 20]
    b1.insert(3, frames[1][2])
    for chunk in a0:
        bench.send(0, LINE_A, chunk, lanes=LANES)
    for chunk in b1:
        bench.send(1, LINE_B, chunk, lanes=LANES)
    await bench.wait_cycles(3 * 116)
    for chunk in a1:
        bench.send(1, LINE_A, chunk, lanes=LANES)
    await bench.wait_cycles(3 * 116)
    for chunk in b0:
        bench.send(0, LINE_B, chunk, lanes=LANES)
    await bench.wait_traffic()
    # third copies of paired sequences, then line A jumps ahead by more than the window and B sends old copies
    bench.send(0, LINE_A, frames[0][1], lanes=LANES)
    bench.send(1, LINE_B, frames[1][4], lanes=LANES)
    await bench.wait_traffic()
    for feed in range(2):
        bench.send(feed, LINE_A, range(base[feed] + 0x2000, base[feed] + 0x2000 + 64), lanes=LANES)
    await bench.wait_traffic()
    bench.send(0, LINE_B, frames[0][2], lanes=LANES)
    bench.send(1, LINE_B, list(range(base[1] + 0x2000 - 4096 - 8, base[1] + 0x2000 - 4096 + 8)), lanes=LANES)
    await bench.wait_traffic()
    await conclude(bench)
    bench.finish()


@cocotb.test()
async def test_wrap_with_b_after_age_out(dut):
    """Feed 0 wraps its sequence while line B arrives after the age-out time, so every copy is retired alone.
    Feed 1 wraps with B inside the age-out time and pairs."""
    bench = RecBench(dut, SEED + 1)
    await bench.start(400_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    bench.age_out_ns = [3_000, 3_000]
    for feed in range(2):
        await bench.write(bench.match_reg(feed, "AGE_OUT_NS"), 3_000)
    seqs = [(0xFFFF_FF00 + k) % (1 << 32) for k in range(512)]
    for start in range(0, len(seqs), 32):
        bench.send(0, LINE_A, seqs[start : start + 32], lanes=LANES)
        bench.send(1, LINE_A, seqs[start : start + 32], lanes=LANES)
    await bench.wait_cycles(200)
    for start in range(0, len(seqs), 32):
        bench.send(1, LINE_B, seqs[start : start + 32], lanes=LANES)
    await bench.wait_traffic()
    # past the age-out and two full scrubber sweeps
    await bench.wait_cycles(3_000 // 3 + 2 * 4096 + 500)
    for start in range(0, len(seqs), 32):
        bench.send(0, LINE_B, seqs[start : start + 32], lanes=LANES)
    await bench.wait_traffic()
    out, _ = await conclude(bench)
    expected0 = out[0][0]
    pairs = sum(1 for e in expected0 if e.rtype == 1)
    if pairs:
        bench.problem(f"test set-up: feed 0 expected no pairs, model gives {pairs}")
    bench.finish()


async def start_high(bench, starts, count=256):
    for feed in range(2):
        seqs = [(starts[feed] + k) % (1 << 32) for k in range(count)]
        for start in range(0, count, 32):
            bench.send(feed, LINE_A, seqs[start : start + 32], lanes=LANES)
    await bench.wait_cycles(150)
    for feed in range(2):
        seqs = [(starts[feed] + k) % (1 << 32) for k in range(count)]
        for start in range(0, count, 32):
            bench.send(feed, LINE_B, seqs[start : start + 32], lanes=LANES)
    await bench.wait_traffic()


@cocotb.test()
async def test_high_start_after_reset_and_resync(dut):
    """Feeds that start at 0x9000_0000 and 0xFFFF_F000 right after reset, and again after a resync, pair every
    message (DR-01)."""
    bench = RecBench(dut, SEED + 2)
    await bench.start(400_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    await start_high(bench, [0x9000_0000, 0xFFFF_F000])
    for feed in range(2):
        await bench.matcher_command(feed, "resync")
    await bench.wait_cycles(20)
    await start_high(bench, [0xFFFF_F000, 0x9000_0000])
    out, _ = await conclude(bench)
    for feed in range(2):
        solos = [e for e in out[feed][0] if e.rtype != 1]
        if solos:
            bench.problem(f"feed {feed}: the model expects {len(solos)} one-sided records (test set-up)")
    bench.finish()


@cocotb.test()
async def test_flush_and_resync_mid_traffic(dut):
    """Flush feed 0 and resync feed 1 while all four ports run at line rate with A/B skew. The events never stall,
    stamps stay correct, and the records match the model with the command between two lookups (DR-05)."""
    bench = RecBench(dut, SEED + 3)
    await bench.start(600_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    base = [0x100, 0x5000_0000]
    for feed in range(2):
        for chunk in frames_of(base[feed], 30):
            bench.send(feed, LINE_A, chunk, lanes=LANES)
    await bench.wait_cycles(2 * 116 + 17)
    for feed in range(2):
        for chunk in frames_of(base[feed], 30):
            bench.send(feed, LINE_B, chunk, lanes=LANES)
    await bench.wait_cycles(1200)
    await bench.matcher_command(0, "flush")
    await bench.wait_cycles(700)
    await bench.matcher_command(1, "resync")
    await bench.wait_cycles(500)
    await bench.matcher_command(0, "resync")
    await bench.wait_traffic()
    await conclude(bench)
    flushed = [await bench.read(bench.match_reg(f, "CNT_FLUSHED")) for f in range(2)]
    dut._log.info(f"flushed counters {flushed}")
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A hard reset while all ports run: no record of a message accepted before it appears, and the traffic after
    it pairs as the model says (DR-06). Then events for tags without a frame since the reset, whose records
    carry stamps from invalid SOF entries."""
    bench = RecBench(dut, SEED + 4)
    await bench.start(600_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    base = [0x2000, 0x3000]
    for feed in range(2):
        for chunk in frames_of(base[feed], 24):
            bench.send(feed, LINE_A, chunk, lanes=LANES)
    await bench.wait_cycles(116 + 40)
    for feed in range(2):
        for chunk in frames_of(base[feed], 24):
            bench.send(feed, LINE_B, chunk, lanes=LANES)
    await bench.wait_cycles(1100)
    bench.harvesting = False
    first = await bench.env.reset(5)
    bench.era_first_cycle = first
    # time restarts at zero, so stamps after the reset are earlier than those before it
    bench.env.checker.last_good = [None] * 4
    bench.acc = type(bench.acc)()
    bench.completions = []
    bench.bus_log.clear()
    # the ring is set up again at once; records made before it runs are counted lost
    await bench.setup_ring(log2=6)
    await bench.wait_traffic()
    # events for tags that no frame has had since the reset find invalid SOF entries: two pairs and two one-sided
    # messages of each line per feed
    invalid_base = [b + 0x400 for b in base]
    for feed in range(2):
        for line, offsets in ((LINE_A, (0, 1, 2, 3)), (LINE_B, (0, 1, 8, 9))):
            for tag, offset in enumerate(offsets, start=50):
                bench.env.handler.inject(bench.port_of(feed, line), tag, invalid_base[feed] + offset, 40 + 60 * offset)
    await bench.wait_traffic()
    out, _ = await conclude(bench, allow_lost=True, since_cycle=first)
    invalid = [(feed, rec.rtype, rec["seq"] - invalid_base[feed]) for feed, (_, result, _) in enumerate(out)
               for rec, _ in result.pairs if 0 <= rec["seq"] - invalid_base[feed] < 16]
    dut._log.info(f"records (feed, type, sequence offset) of messages stamped from invalid SOF entries: "
                  f"{sorted(invalid)}")
    if len(invalid) != 12:
        bench.problem(f"test set-up: {len(invalid)} records of messages stamped from invalid SOF entries, not 12")
    bench.finish()


async def pairs_across_set(bench, sequence_base, frames_a, frames_b, sec, ns):
    """Line A's copies left pending with the scrubber off, the time set to sec s ns, then line B's copies and
    the scrubber on again. Returns the records the model expects, by feed."""
    await bench.start(400_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    for feed in range(2):
        await bench.write(bench.match_reg(feed, "CTRL"), 0)
    for feed in range(2):
        for chunk in frames_of(sequence_base + feed, frames_a):
            bench.send(feed, LINE_A, chunk, lanes=LANES)
    await bench.wait_traffic()
    await bench.wait_cycles(40)
    await bench.set_time(sec, ns)
    await bench.wait_cycles(40)
    for feed in range(2):
        for chunk in frames_of(sequence_base + feed, frames_b):
            bench.send(feed, LINE_B, chunk, lanes=LANES)
    await bench.wait_traffic()
    for feed in range(2):
        await bench.write(bench.match_reg(feed, "CTRL"), 0x100)
    out, _ = await conclude(bench, age_check=False)
    return out


@cocotb.test()
async def test_set_while_pending(dut):
    """A time set while line A's copies are pending: the pairs keep their records, with the stamp and the skew
    marked invalid, and entries retired after the set are marked too (DR-12). The scrubber is held off while B
    arrives, so that every pending copy of A meets its partner."""
    bench = RecBench(dut, SEED + 5)
    out = await pairs_across_set(bench, 0x4000, 4, 3, 7, 999_000_000)
    for feed in range(2):
        expected = out[feed][0]
        pairs = [e for e in expected if e.rtype == 1]
        invalid = [e for e in expected if not e.fields["flags"] & 1]
        if len(pairs) != 96 or len(invalid) != len(expected):
            bench.problem(f"test set-up: feed {feed} model gives {len(pairs)} pairs, {len(invalid)} of "
                          f"{len(expected)} records with the stamp invalid")
    bench.finish()


@cocotb.test()
async def test_far_set_rebuilds_pending_seconds(dut):
    """A set to 300.5 s while line A's copies are pending from second 0: each pair record carries A's seconds
    rebuilt on the bus, 256 (the latest second at or before 300 whose low 8 bits are A's 0), not A's own 0, and
    a skew saturated positive, since B's seconds are the later by more than one."""
    bench = RecBench(dut, SEED + 7)
    out = await pairs_across_set(bench, 0x5000, 2, 2, 300, 500_000_000)
    for feed in range(2):
        expected = out[feed][0]
        pairs = [e for e in expected if e.rtype == 1]
        rebuilt = [e for e in pairs if e.fields["stamp_a"][0] == 256 and e.fields["skew"] == 0x7FFF_FFFF]
        if len(pairs) != 64 or len(rebuilt) != len(pairs) or len(expected) != len(pairs):
            bench.problem(f"test set-up: feed {feed} model gives {len(pairs)} pairs, {len(rebuilt)} with A's "
                          f"seconds rebuilt to 256, {len(expected)} records")
    bench.finish()


async def one_sided_round(bench, line, bases):
    """One-sided records of every kind for messages of `line`, on both feeds: a duplicate of each pending message,
    entries aged by sequence when the other line jumps a window ahead on their slots, late copies behind that
    jump, and the first block retired as out of the window. The other line's jump is left pending to age out."""
    other = LINE_B if line == LINE_A else LINE_A

    async def on_both(sender, offset):
        for feed in range(2):
            bench.send(feed, sender, range(bases[feed] + offset, bases[feed] + offset + 32), lanes=LANES)
        await bench.wait_traffic()
        await bench.wait_cycles(20)

    await on_both(line, 0)
    await on_both(line, 0)
    await on_both(line, 64)
    await on_both(other, 64 + 4096)
    await on_both(line, 64)


@cocotb.test()
async def test_one_sided_flags(dut):
    """One-sided records of both lines on both feeds, late, duplicate, aged by sequence and aged. Every record
    matches the model, and each one-sided record carries its latency-valid flag in bit 2 and never in bit 3,
    with bit 6 set exactly for line B."""
    bench = RecBench(dut, SEED + 6)
    await bench.start(300_000)
    await bench.setup_ring(log2=6)
    bench.line_rate()
    await one_sided_round(bench, LINE_A, [0x0010_0000, 0x8000_0000])
    await one_sided_round(bench, LINE_B, [0x0020_0000, 0x8010_0000])
    out, _ = await conclude(bench)

    kinds = {r.REASON_LATE: "late", r.REASON_DUPLICATE: "duplicate", r.REASON_AGED_SEQ: "aged by sequence",
             r.REASON_AGED: "aged"}
    seen = set()
    for feed, (_, result, _) in enumerate(out):
        for rec, exp in result.pairs:
            if rec.rtype != r.REC_SOLO:
                continue
            msg = exp.messages[0]
            hdr = rec["hdr"]
            flags = hdr["flags"]
            got = (flags >> r.RF_LAT_A_VALID & 1, flags >> r.RF_LAT_B_VALID & 1, flags >> r.RF_LINE_B & 1)
            want = (int(msg.lat_valid), 0, msg.line)
            if got != want:
                bench.problem(f"feed {feed} line {'AB'[msg.line]} {kinds.get(hdr['reason'])} seq {rec['seq']:#x}: "
                              f"flag bits 2, 3 and 6 are {got}, expected {want}")
            if msg.lat_valid:
                seen.add((feed, msg.line, hdr["reason"]))
    missing = [(feed, "AB"[line], kinds[reason]) for feed in range(2) for line in (LINE_A, LINE_B)
               for reason in kinds if (feed, line, reason) not in seen]
    if missing:
        bench.problem(f"test set-up: no one-sided record with a valid latency for {missing}")
    bench.finish()
