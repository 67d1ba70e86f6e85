"""Unit tests of the A/B matcher against its reference model, record by record and cycle by cycle."""

import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge

from match_model import (LINE_A, LINE_B, NS_PER_SEC, REASON_AGED, REASON_AGED_SEQ,
                         REASON_DUPLICATE, REASON_LATE, RF_STAMP_VALID, Elapsed, MatchModel, Msg,
                         Tod, pack_elapsed, pack_msg, pack_tod, unpack_status)

FEED = 1
CYCLE_NS = 3
SEQ_MASK = (1 << 32) - 1


@dataclass
class Spec:
    """A message to offer; its stamp is taken from the bus when it is offered."""
    line: int
    seq: int
    delay_ns: int = 200
    winner: int = 0
    lat_valid: int = 1
    flags: int = 0
    epoch_back: int = 0


class Bench:
    """Drives the harness one cycle at a time and checks every output against the model."""

    def __init__(self, dut, name, max_cycles):
        self.dut = dut
        self.rng = random.Random(f"{name}-{cocotb.RANDOM_SEED}")
        self.model = MatchModel(FEED)
        self.max_cycles = max_cycles
        self.cycle = -1
        self.sec = 0x0000_0012_34FE
        self.ns = 999_000_000
        self.epoch = 3
        self.rst_n = 0
        self.scrub_en = 1
        self.age_out = 100_000
        self.rec_level = 0
        self.offered = 0
        self.records = []
        self.sent = Counter()
        self.reported = Counter()
        self.stamps = []
        self.accepted_base = None
        self.checking = False
        self.fifo = 0
        self.fifo_max = 0
        self.fifo_model = False
        self.drain_rate = 1.0
        self.check_status = True
        self.bus_hist = {}
        # Elapsed count as the counter gives it: integer ns advanced by a rate addend in 2^-32 ns
        # (3 ns within 60 ppm), a step or set marking the count of the first cycle that shows it. It
        # draws from its own stream, so the traffic of each test stays as it was.
        count_rng = random.Random(f"{name}-elapsed-{cocotb.RANDOM_SEED}")
        self.count = count_rng.getrandbits(40)
        self.count_frac = 0
        spread = (CYCLE_NS << 32) * 60 // 10**6
        self.addend = (CYCLE_NS << 32) + count_rng.randint(-spread, spread)
        self.mark_valid = 0
        self.mark = 0
        self.mark_due = False
        self.count_hist = {}

    # Bus time

    def advance_time(self, ns):
        total = self.ns + ns
        self.sec = (self.sec + total // NS_PER_SEC) & ((1 << 48) - 1)
        self.ns = total % NS_PER_SEC

    def step_time(self, ns):
        """A commanded step: time jumps and the epoch moves on."""
        self.advance_time(ns)
        self.epoch = (self.epoch + 1) % 16
        self.mark_due = True

    def set_time(self, sec, ns, epoch=None):
        """An absolute set, which moves the epoch on like a step."""
        self.sec, self.ns = sec, ns
        self.epoch = (self.epoch + 1) % 16 if epoch is None else epoch
        self.mark_due = True

    def reset_clock(self):
        """The counter's own reset: time 0 in epoch 0, elapsed count 0 and no step."""
        self.sec, self.ns, self.epoch = 0, 0, 0
        self.count, self.count_frac = 0, 0
        self.mark_valid, self.mark, self.mark_due = 0, 0, False

    def advance_count(self):
        total = self.count_frac + self.addend
        self.count = (self.count + (total >> 32)) & ((1 << 64) - 1)
        self.count_frac = total & 0xFFFF_FFFF

    def jump_count(self, count):
        """Move the elapsed count, which the unit sees only at its port, as if time had passed."""
        assert count >= self.count, "the elapsed count never goes back"
        self.count = count

    def make_msg(self, spec: Spec) -> Msg:
        total = self.sec * NS_PER_SEC + self.ns - spec.delay_ns
        sec, ns = divmod(total, NS_PER_SEC)
        return Msg(line=spec.line, seq=spec.seq & SEQ_MASK, sec=sec, ns=ns,
                   subns=self.rng.getrandbits(16), epoch=(self.epoch - spec.epoch_back) % 16,
                   latency=self.rng.getrandbits(20), lat_valid=spec.lat_valid,
                   winner=spec.winner, flags=spec.flags, feed=FEED)

    # One cycle

    async def step(self, spec=None, flush=0, resync=0):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, f"watchdog: {self.max_cycles} cycles"
        # Outputs are ours to check once our own reset has cleared what an earlier test left
        if self.checking:
            self.check_outputs()
        elif not self.rst_n and self.cycle > 0:
            self.checking = True

        msg = self.make_msg(spec) if spec is not None else None
        if self.fifo_model:
            self.rec_level = min(self.fifo, 31)
        tod = Tod(self.sec, self.ns, 0, self.epoch)
        self.bus_hist[self.cycle] = self.sec * NS_PER_SEC + self.ns
        if self.mark_due:
            self.mark_valid, self.mark, self.mark_due = 1, self.count, False
        elapsed = Elapsed(self.count, self.mark_valid, self.mark)
        self.count_hist[self.cycle] = self.count
        dut = self.dut
        dut.i_rst_n.value = self.rst_n
        dut.tod.value = pack_tod(tod)
        dut.elapsed.value = pack_elapsed(elapsed)
        dut.flush.value = flush
        dut.resync.value = resync
        dut.scrub_en.value = self.scrub_en
        dut.age_out_ns.value = self.age_out
        dut.rec_level.value = self.rec_level
        dut.msg_valid.value = int(msg is not None)
        dut.msg.value = pack_msg(msg) if msg is not None else self.rng.getrandbits(171)
        accepted, _ = self.model.cycle(self.rst_n, msg, self.rec_level, flush, resync,
                                       self.scrub_en, self.age_out, tod, elapsed)
        if msg is not None:
            self.offered += 1
        if accepted:
            self.sent[(msg.seq, msg.line)] += 1
            self.stamps.append((msg.seq, (((msg.sec >> 32) & 0xFFFF) << 80) | (msg.subns << 64) |
                                ((msg.sec & 0xFFFFFFFF) << 32) | msg.ns))
        self.advance_time(CYCLE_NS)
        self.advance_count()
        return accepted

    def check_outputs(self):
        dut = self.dut
        now = self.cycle
        expected = self.model.expected
        while expected and expected[0].cycle < now:
            exp = expected.popleft()
            raise AssertionError(f"cycle {now}: record due in cycle {exp.cycle} never came: {exp.kind}")
        rec_valid = int(dut.rec_valid.value)
        smp_valid = int(dut.smp_valid.value)
        if self.fifo_model:
            if rec_valid:
                self.fifo += 1
                self.fifo_max = max(self.fifo_max, self.fifo)
                assert self.fifo <= 16, f"cycle {now}: record FIFO overflow"
            if self.fifo and self.rng.random() < self.drain_rate:
                self.fifo -= 1
        if rec_valid:
            assert expected and expected[0].cycle == now, \
                f"cycle {now}: unexpected record {int(dut.rec.value):064x}"
            exp = expected.popleft()
            seen = int(dut.rec.value)
            assert seen == exp.rec, (f"cycle {now}: {exp.kind} record\n  seen     {seen:064x}\n"
                                     f"  expected {exp.rec:064x}")
            if exp.smp is None:
                assert not smp_valid, f"cycle {now}: unexpected sample"
            else:
                assert smp_valid, f"cycle {now}: missing sample"
                assert int(dut.smp.value) == exp.smp, f"cycle {now}: sample differs"
            for msg in exp.msgs:
                key = (msg.seq, msg.line)
                self.reported[key] += 1
                assert self.reported[key] <= self.sent[key], \
                    f"cycle {now}: message {key} reported more often than it was sent"
            self.records.append((now, exp.kind, seen))
        else:
            assert not smp_valid, f"cycle {now}: sample without record"
            assert not (expected and expected[0].cycle == now), \
                f"cycle {now}: missing {expected[0].kind} record"
        if self.check_status and self.rst_n:
            seen_sts = unpack_status(int(dut.sts.value))
            want = self.model.status_seen(now)
            assert seen_sts == want, f"cycle {now}: status\n  seen     {seen_sts}\n  expected {want}"

    # Sequences of cycles

    async def reset(self, cycles=4):
        self.rst_n = 0
        for index in range(cycles):
            await self.step()
            # The harness clears its counter in an initial block, which some simulators run after time 0
            if index == 0 and self.accepted_base is None:
                self.accepted_base = int(self.dut.accepted.value)
        self.rst_n = 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def send(self, spec):
        """Offer one message until it is taken."""
        while not await self.step(spec):
            pass

    async def send_all(self, specs, gap_prob=0.0):
        for spec in specs:
            while self.rng.random() < gap_prob:
                await self.step()
            await self.send(spec)

    async def drain(self):
        """Let every record in flight come out."""
        await self.idle(12)
        assert not self.model.expected, "records still due after the drain"

    def status(self):
        return self.model.status_seen(self.cycle)

    async def finish(self):
        await self.drain()
        accepted = int(self.dut.accepted.value) - self.accepted_base
        assert accepted == self.model.lookups_total, \
            f"handshakes {accepted} differ from the model's {self.model.lookups_total}"
        self.dut._log.info("cycles %d, records %d, status %s", self.cycle, len(self.records),
                           self.status())


def rec_stamp_ns(rec):
    """Whole ns of the stamp in a record."""
    ns = (rec >> 64) & 0xFFFFFFFF
    sec = ((rec >> 96) & 0xFFFFFFFF) | (((rec >> 144) & 0xFFFF) << 32)
    return sec * NS_PER_SEC + ns


def kinds(bench, since=0):
    return Counter(kind for cycle, kind, _ in bench.records if cycle >= since)


def pair_specs(rng, base, count, skew_max=6, loss=0.0, dup=0.0, late=0.0):
    """A and B copies of count sequences from base, B trailing or leading by up to skew_max slots.
    With probability late per sequence, a copy of a sequence a window or more behind is mixed in."""
    events = []
    for offset in range(count):
        seq = (base + offset) & SEQ_MASK
        first = rng.choice((LINE_A, LINE_B))
        place = offset * 2
        if rng.random() >= loss:
            events.append((place, Spec(first, seq, winner=1, delay_ns=rng.randint(50, 900))))
        if rng.random() >= loss:
            events.append((place + rng.randint(1, skew_max),
                           Spec(1 - first, seq, winner=0, delay_ns=rng.randint(50, 900))))
        if rng.random() < dup:
            events.append((place + rng.randint(1, 3 * skew_max),
                           Spec(rng.choice((LINE_A, LINE_B)), seq, delay_ns=40)))
        if rng.random() < late:
            events.append((place, Spec(rng.choice((LINE_A, LINE_B)),
                                       seq - 4096 - rng.randint(0, 3000), delay_ns=60)))
    events.sort(key=lambda item: item[0])
    return [spec for _, spec in events]


@cocotb.test()
async def test_gap_sweep(dut):
    """A(s) then B(s) 0 to 8 cycles apart, with lookups and scrub visits of the same slot between."""
    bench = Bench(dut, "gap", 60_000)
    bench.age_out = 400
    await bench.reset()
    seq = 0x4000_0000
    for gap in range(9):
        for round_no in range(24):
            bench.age_out = 400 if round_no % 3 else 5
            # Put the slot just ahead of the scrubber so its visits land in the gap
            ptr = bench.model.scrub_ptr
            seq = (seq & ~0xFFF) + 0x1000 + ((ptr + bench.rng.randint(0, 2)) & 0xFFF)
            first = bench.rng.choice((LINE_A, LINE_B))
            await bench.send(Spec(first, seq, winner=1))
            for slot in range(gap):
                pick = bench.rng.random()
                if round_no % 2 == 0 or pick < 0.3:
                    await bench.step()
                elif pick < 0.5:
                    await bench.send(Spec(first, seq + 0x1000 * bench.rng.randint(1, 2)))
                elif pick < 0.7:
                    await bench.send(Spec(first, seq))
                else:
                    await bench.send(Spec(bench.rng.choice((LINE_A, LINE_B)),
                                          seq + bench.rng.randint(1, 3)))
            await bench.send(Spec(1 - first, seq))
        await bench.idle(bench.rng.randint(0, 20))
    await bench.finish()
    sts = bench.status()
    assert sts.cnt_pairs > 0 and sts.cnt_aged > 0 and sts.cnt_aged_seq > 0 and sts.cnt_dup > 0, sts


@cocotb.test()
async def test_random_traffic(dut):
    """Random A/B traffic with loss, duplicates, skew, record-level pressure and wrap."""
    bench = Bench(dut, "random", 80_000)
    await bench.reset()
    base = 0xFFFF_F800
    for burst in range(12):
        bench.age_out = bench.rng.choice((600, 3_000, 100_000))
        bench.rec_level = bench.rng.choice((0, 0, 3, 6, 9))
        specs = pair_specs(bench.rng, base, 300, skew_max=bench.rng.randint(1, 40),
                           loss=bench.rng.choice((0.0, 0.05, 0.3)), dup=0.05, late=0.02)
        for index, spec in enumerate(specs):
            if bench.rng.random() < 0.4:
                await bench.idle(bench.rng.randint(1, 3))
            if index == 200 and burst % 4 == 3:
                await bench.step(flush=1)
            await bench.send(spec)
        base = (base + 300 + bench.rng.choice((0, 0, 5000))) & SEQ_MASK
        await bench.idle(bench.rng.randint(0, 300))
    await bench.finish()
    sts = bench.status()
    assert sts.cnt_late > 0 and sts.cnt_pairs > 2000, sts


async def run_start(bench, base, count):
    before = bench.status()
    specs = pair_specs(bench.rng, base, count, skew_max=8)
    await bench.send_all(specs, gap_prob=0.3)
    await bench.drain()
    after = bench.status()
    assert after.cnt_pairs - before.cnt_pairs == count, f"from {base:#x}: {after}"
    assert after.cnt_late == before.cnt_late, f"from {base:#x}: late messages"
    assert after.high_valid == 1 and after.high_seq == (base + count - 1) & SEQ_MASK


@cocotb.test()
async def test_start_after_reset_and_resync(dut):
    """Feeds starting at 0x9000_0000 and 0xFFFF_F000 after reset and after resync pair every message."""
    bench = Bench(dut, "start", 40_000)
    for first, second in ((0x9000_0000, 0xFFFF_F000), (0xFFFF_F000, 0x9000_0000)):
        await bench.reset()
        assert bench.status().high_valid == 0
        await run_start(bench, first, 2000)
        await bench.step(resync=1)
        await bench.idle(3)
        assert bench.status().high_valid == 0
        await run_start(bench, second, 2000)
    await bench.finish()


@cocotb.test()
async def test_late_and_duplicates(dut):
    """Late copies, a duplicate of a pending same-line entry, and third and fourth copies after a pair."""
    bench = Bench(dut, "dup", 20_000)
    bench.scrub_en = 0
    await bench.reset()
    base = 0x0000_1000
    await bench.send(Spec(LINE_A, base, winner=1))
    await bench.send(Spec(LINE_A, base))
    await bench.send(Spec(LINE_B, base))
    await bench.send(Spec(LINE_A, base))
    await bench.send(Spec(LINE_B, base))
    await bench.send(Spec(LINE_B, base + 1, winner=1))
    await bench.send(Spec(LINE_B, base + 1))
    await bench.drain()
    sts = bench.status()
    assert (sts.cnt_pairs, sts.cnt_dup, sts.cnt_installs, sts.pending) == (1, 4, 2, 1), sts
    # Move H so that base falls out of the window, then offer copies of it and of base + 1
    await bench.send(Spec(LINE_A, base + 4096 + 1))
    await bench.send(Spec(LINE_A, base))
    await bench.send(Spec(LINE_B, base + 1))
    await bench.send(Spec(LINE_B, base))
    await bench.drain()
    sts = bench.status()
    assert sts.cnt_late == 3 and sts.cnt_aged_seq == 1, sts
    late = [rec for _, kind, rec in bench.records if kind == ("solo", REASON_LATE)]
    assert len(late) == 3
    dups = [rec for _, kind, rec in bench.records if kind == ("solo", REASON_DUPLICATE)]
    assert len(dups) == 4
    await bench.finish()


@cocotb.test()
async def test_aged_by_sequence_and_window(dut):
    """A newer sequence evicts an older pending one, and the scrubber retires entries out of the window."""
    bench = Bench(dut, "window", 30_000)
    bench.scrub_en = 0
    await bench.reset()
    base = 0x7FFF_FF00
    for offset in range(64):
        await bench.send(Spec(LINE_A, base + offset))
    for offset in range(32):
        await bench.send(Spec(LINE_B, base + offset + 4096))
    await bench.drain()
    sts = bench.status()
    assert sts.cnt_aged_seq == 32 and sts.pending == 64, sts
    for offset in range(32):
        await bench.send(Spec(LINE_A, base + offset + 4096))
    await bench.drain()
    assert bench.status().cnt_pairs == 32
    # One newer message moves H so that base + 32 .. base + 63 leave the window; the scrubber
    # then retires exactly those
    await bench.send(Spec(LINE_A, base + 4096 + 164))
    bench.scrub_en = 1
    await bench.idle(4200)
    sts = bench.status()
    assert sts.cnt_aged == 32 and sts.pending == 1, sts
    await bench.finish()


@cocotb.test()
async def test_age_out_across_wrap(dut):
    """Line A across the sequence wrap ages out by time, and line B arriving later gets no pair."""
    bench = Bench(dut, "ageout", 40_000)
    bench.age_out = 3_000
    await bench.reset()
    seqs = [(0xFFFF_FFC0 + offset) & SEQ_MASK for offset in range(128)]
    for seq in seqs:
        await bench.send(Spec(LINE_A, seq, winner=1))
    await bench.idle(1000 + 4096)
    aged = [(cycle, rec) for cycle, kind, rec in bench.records if kind == ("solo", REASON_AGED)]
    assert len(aged) == 128, len(aged)
    for cycle, rec in aged:
        stamp = rec_stamp_ns(rec)
        assert bench.bus_hist[cycle] - stamp > bench.age_out, f"cycle {cycle}: retired too early"
        assert bench.bus_hist[cycle] - stamp < bench.age_out + 4200 * CYCLE_NS, f"cycle {cycle}: late"
    for seq in seqs:
        await bench.send(Spec(LINE_B, seq))
    await bench.idle(1000 + 4096)
    sts = bench.status()
    assert sts.cnt_pairs == 0 and sts.cnt_aged == 256 and sts.pending == 0, sts
    await bench.finish()


@cocotb.test()
async def test_flush_and_resync_in_traffic(dut):
    """Flush and resync in the middle of back-to-back traffic never stall a lookup."""
    bench = Bench(dut, "flush", 40_000)
    await bench.reset()
    await bench.idle(1)
    base = 0x1234_0000
    for round_no in range(6):
        specs = pair_specs(bench.rng, base, 400, skew_max=30, loss=0.1)
        cut = bench.rng.randint(100, len(specs) - 100)
        for index, spec in enumerate(specs):
            command = {}
            if index == cut:
                command = {"resync": 1} if round_no % 2 else {"flush": 1}
            accepted = await bench.step(spec, **command)
            assert accepted, f"cycle {bench.cycle}: lookup not accepted"
        base = (base + (400 if round_no % 2 == 0 else 0x1000_0000)) & SEQ_MASK
        await bench.idle(50)
    await bench.finish()
    sts = bench.status()
    assert sts.cnt_flushed > 0, sts


@cocotb.test()
async def test_step_while_pending(dut):
    """A step with entries pending marks their rebuilt stamps and the skews invalid."""
    bench = Bench(dut, "step", 30_000)
    bench.age_out = 50_000
    await bench.reset()
    base = 0x0100_0000
    for offset in range(20):
        await bench.send(Spec(LINE_A, base + offset, winner=1))
    for offset in range(20, 40):
        await bench.send(Spec(LINE_B, base + offset, winner=1))
    await bench.idle(5)
    bench.step_time(-2 * NS_PER_SEC + 12345)
    await bench.idle(5)
    # Line B stamped after the step against pending line A: the stamp A cannot be rebuilt.
    # Line A stamped before the step against pending line B: stamp A is exact, the skew is not.
    for offset in range(20):
        await bench.send(Spec(LINE_B, base + offset))
    for offset in range(20, 40):
        await bench.send(Spec(LINE_A, base + offset, epoch_back=1))
    await bench.drain()
    pairs = [rec for _, kind, rec in bench.records if kind == ("pair",)]
    assert len(pairs) == 40
    invalid = [rec for rec in pairs if not (rec >> (16 + RF_STAMP_VALID)) & 1]
    assert len(invalid) == 20, len(invalid)
    skew_invalid = [rec for rec in pairs if not (rec >> 17) & 1]
    assert len(skew_invalid) == 40
    assert bench.status().cnt_stamp_invalid == 20
    # Entries pending across a forward step retire with invalid stamps
    for offset in range(100, 120):
        await bench.send(Spec(LINE_A, base + offset, winner=1))
    bench.step_time(70_000)
    await bench.idle(4200)
    assert bench.status().cnt_stamp_invalid == 40
    await bench.finish()


@cocotb.test()
async def test_scrub_pause(dut):
    """The scrubber pauses while the record FIFO and the pipeline hold eight records."""
    bench = Bench(dut, "pause", 40_000)
    bench.age_out = 30
    await bench.reset()
    bench.rec_level = 8
    base = 0x5555_0000
    for offset in range(600):
        await bench.send(Spec(LINE_A, base + offset))
        await bench.idle(bench.rng.randint(0, 3))
    await bench.idle(200)
    sts = bench.status()
    assert sts.cnt_aged == 0 and sts.cnt_scrub_pause > 500, sts
    # A record writer FIFO drained slower than the scrubber can fill it never overflows
    bench.fifo_model = True
    bench.drain_rate = 0.3
    base += 600
    for offset in range(2000):
        await bench.send(Spec(LINE_A, base + offset))
        await bench.idle(bench.rng.randint(1, 4))
    await bench.idle(5000)
    sts = bench.status()
    assert sts.cnt_aged == 2600 and sts.pending == 0, sts
    assert bench.fifo_max <= 8, bench.fifo_max
    await bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic forgets every message before it, and the first cycle after is refused."""
    bench = Bench(dut, "reset", 40_000)
    await bench.reset()
    base = 0x2222_0000
    for round_no in range(4):
        specs = pair_specs(bench.rng, base, 300, skew_max=20, loss=0.1)
        cut = bench.rng.randint(50, len(specs) - 50)
        for spec in specs[:cut]:
            await bench.send(spec)
        await bench.idle(bench.rng.randint(0, 3))
        reset_at = bench.cycle
        stamps_before = set(bench.stamps)
        await bench.reset(bench.rng.randint(1, 4))
        # The first cycle out of reset refuses the offer; the next takes it
        assert not await bench.step(specs[cut])
        assert await bench.step(specs[cut])
        for spec in specs[cut + 1:]:
            await bench.send(spec)
        await bench.drain()
        for cycle, kind, rec in bench.records:
            # The output of the first reset cycle still shows what was registered before it
            if cycle > reset_at + 1:
                key = (rec >> 32) & SEQ_MASK, (rec >> 64) & ((1 << 96) - 1)
                assert key not in stamps_before, f"cycle {cycle}: {kind} record of a message from before the reset"
        base += 0x10000
    await bench.finish()


@cocotb.test()
async def test_age_out_boundary(dut):
    """Scrub visits whose cutoff lands one ns before, exactly on and one ns after the entry's stamp."""
    bench = Bench(dut, "boundary", 40_000)
    bench.age_out = 1_000
    bench.scrub_en = 0
    await bench.reset()
    await bench.idle(3)
    cases = []
    for round_no in range(4):
        # Entries for slots ahead of the scrubber; the visit of slot ptr + ahead comes ahead + 1 cycles
        # after the last send, and its cutoff is the bus two cycles before the visit less age_out_ns
        ptr = bench.model.scrub_ptr
        base = 0x3000_0000 + round_no * 0x1_0000
        plan = []
        for place, offset in enumerate((-1, 0, 1, 0)):
            ahead = 20 + 7 * place + bench.rng.randint(0, 3)
            idx = (ptr + ahead) % 4096
            plan.append((idx, ahead, offset, (base & ~0xFFF) | idx))
        for place, (idx, ahead, offset, seq) in enumerate(plan):
            send_cycle = bench.cycle + 1
            visit_cycle = send_cycle + (len(plan) - place) + ahead
            delay = bench.age_out - CYCLE_NS * (visit_cycle - 2 - send_cycle) - offset
            assert await bench.step(Spec(LINE_A, seq, delay_ns=delay)), "message not taken"
            cases.append((visit_cycle, bench.stamps[-1], offset, seq))
        bench.scrub_en = 1
        before = bench.status().cnt_aged
        await bench.idle(60)
        bench.scrub_en = 0
        await bench.idle(12)
        retired = bench.status().cnt_aged - before
        # Only the entry one ns older than the cutoff is retired on this visit
        assert retired == 1, f"round {round_no}: {retired} entries retired at the boundary"
        # Pair the rest so the table is clean for the next round
        for idx, ahead, offset, seq in plan:
            if offset != -1:
                await bench.send(Spec(LINE_B, seq))
        await bench.drain()
    # The test's own timing: each visit's cutoff sits where the case wanted it
    for visit_cycle, (_, stamp), offset, seq in cases:
        sec = (((stamp >> 80) & 0xFFFF) << 32) | ((stamp >> 32) & 0xFFFF_FFFF)
        stamp_ns = sec * NS_PER_SEC + (stamp & 0xFFFF_FFFF)
        cutoff = bench.bus_hist[visit_cycle - 2] - bench.age_out
        assert stamp_ns - cutoff == offset, f"{seq:#x}: stamp {stamp_ns} against cutoff {cutoff}"
    await bench.finish()
    sts = bench.status()
    assert sts.cnt_aged == 4 and sts.cnt_pairs == 12, sts


@cocotb.test()
async def test_scrub_after_high_moves(dut):
    """A scrub visit right behind the lookup that moved H judges the window against the new H."""
    bench = Bench(dut, "highmove", 40_000)
    bench.age_out = 1_000_000
    bench.scrub_en = 0
    await bench.reset()
    await bench.idle(3)
    kept = retired = 0
    for round_no in range(16):
        ptr = bench.model.scrub_ptr
        idx = (ptr + 30) % 4096
        new_hi = 0x100 + 2 * round_no
        # The new H sits below or above the visited slot in its low bits
        above = round_no % 2 == 0
        out_idx = (idx + 1) % 4096
        choices = [low for low in (range(idx) if above else range(idx + 1, 4096)) if low != out_idx]
        if not choices:
            continue
        low = bench.rng.choice(choices)
        # The entry is one window-hi below H when the slot lies above H's low bits, else level with it,
        # and so in the window; a second entry at the next slot is one step further back, and out of it
        in_seq = (((new_hi - 1) if idx > low else new_hi) << 12) | idx
        out_seq = (((new_hi - 2) if out_idx > low else (new_hi - 1)) << 12) | out_idx
        await bench.send(Spec(LINE_A, in_seq))
        await bench.send(Spec(LINE_A, out_seq))
        # Run the scrubber up to the slot, then offer the lookup that moves H just ahead of the visit
        bench.scrub_en = 1
        while bench.model.scrub_ptr != idx:
            await bench.step()
        before = bench.status()
        assert await bench.step(Spec(LINE_B, (new_hi << 12) | low)), "lookup not taken"
        await bench.step()
        await bench.step()
        bench.scrub_en = 0
        await bench.drain()
        after = bench.status()
        assert after.high_seq == (new_hi << 12) | low, after
        gone = after.cnt_aged - before.cnt_aged
        assert gone == 1, f"round {round_no}: {gone} entries retired, expected only the one out of the window"
        kept += 1
        retired += gone
        # Pair the entry still in the window and the message that moved H
        await bench.send(Spec(LINE_B, in_seq))
        await bench.send(Spec(LINE_A, (new_hi << 12) | low))
        await bench.drain()
    await bench.finish()
    assert kept >= 12 and retired == kept, (kept, retired)


@cocotb.test()
async def test_short_reset_bus_copy(dut):
    """One-cycle resets while the bus runs, with a message offered in the first cycle after each.

    The bus is either reset with the matcher, as at the top level, or keeps running. The message pairs with its
    partner as a pending entry whose seconds are rebuilt from the bus, and the scrubber visits from the first
    cycle it may, so every record after the reset must carry a time from after it.
    """
    bench = Bench(dut, "short_reset", 40_000)
    bench.age_out = 50
    await bench.reset()
    base = 0x4444_0000
    for round_no, bus_reset in enumerate((True, False, True, False)):
        bench.sec = 0x0000_00AB_CD00 + 0x100 * round_no + bench.rng.randrange(0x80)
        bench.ns = bench.rng.randrange(NS_PER_SEC)
        bench.epoch = 5 + round_no
        for spec in pair_specs(bench.rng, base, 100, skew_max=10, loss=0.3):
            await bench.send(spec)
        assert bench.status().pending > 0, "no entry pending before the reset"
        await bench.reset(1)
        reset_at = bench.cycle
        if bus_reset:
            bench.sec, bench.ns, bench.epoch = 0, 0, 0
        after_ns = bench.sec * NS_PER_SEC + bench.ns
        seq = base + 0x8000
        # The first cycle out of reset refuses the offer, the next takes it
        assert not await bench.step(Spec(LINE_A, seq, delay_ns=0))
        assert await bench.step(Spec(LINE_A, seq, delay_ns=0))
        assert await bench.step(Spec(LINE_B, seq, delay_ns=0))
        await bench.drain()
        late = [(cycle, kind, rec) for cycle, kind, rec in bench.records if cycle > reset_at]
        assert [kind for _, kind, _ in late] == [("pair",)], f"round {round_no}: records after reset {late}"
        for cycle, kind, rec in late:
            stamp = rec_stamp_ns(rec)
            assert after_ns <= stamp <= after_ns + 10 * CYCLE_NS, (
                f"round {round_no}, cycle {cycle}: stamp {stamp} ns, bus after the reset {after_ns} ns")
            assert (rec >> (16 + RF_STAMP_VALID)) & 1 == 1, f"round {round_no}: stamp not exact"
        base += 0x10000
    await bench.finish()
