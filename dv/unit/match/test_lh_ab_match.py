"""Unit tests of the A/B matcher against its reference model, record by record and cycle by cycle."""

import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge

from match_model import (LINE_A, LINE_B, NS_PER_SEC, REASON_AGED, REASON_AGED_SEQ,
                         REASON_DUPLICATE, REASON_LATE, RF_SKEW_VALID, RF_STAMP_VALID, SLOT_LO, SLOTS,
                         Elapsed, MatchModel, Msg, Tod, age_threshold, pack_elapsed, pack_msg,
                         pack_tod, unpack_status)

FEED = 1
CYCLE_NS = 3
REC_LATENCY = 7
WINDOW = 4096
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
        self.count_extra = 0
        self.mark_valid = 0
        self.mark = 0
        self.mark_due = False
        self.count_hist = {}
        self.sent_at = {}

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
        self.count = (self.count + (total >> 32) + self.count_extra) & ((1 << 64) - 1)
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
            self.sent_at[(msg.seq, msg.line)] = self.cycle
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


def check_age_out_wait(bench, cycle, rec):
    """An aged record's entry waited more than the threshold in whole slots, and was retired within a
    slot and a scrubber round of the age-out, both on the elapsed count."""
    seq = (rec >> 32) & SEQ_MASK
    line = (rec >> (16 + 6)) & 1
    install = bench.count_hist[bench.sent_at[(seq, line)] + 1]
    wait = bench.count_hist[cycle - REC_LATENCY] - install
    floor = age_threshold(bench.age_out) << SLOT_LO
    assert wait > floor, f"cycle {cycle}: {seq:#x} retired after {wait} ns"
    assert wait < floor + (1 << SLOT_LO) + 4200 * CYCLE_NS, f"cycle {cycle}: {seq:#x} late after {wait} ns"


def aged_seqs(bench, since):
    return [(rec >> 32) & SEQ_MASK for cycle, kind, rec in bench.records
            if kind == ("solo", REASON_AGED) and cycle > since]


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
            # Every third round the elapsed count runs a slot per cycle on an age-out under a slot, so
            # visits in the gap retire the entry
            bench.age_out = 400 if round_no % 3 else 5
            bench.count_extra = 0 if round_no % 3 else 1 << SLOT_LO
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
    bench.count_extra = 0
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
    """Line A across the sequence wrap ages out on the elapsed count, and line B arriving later gets no pair."""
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
        check_age_out_wait(bench, cycle, rec)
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
    bench = Bench(dut, "step", 50_000)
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
    # Entries pending across a forward step larger than the age-out stay until they have waited the
    # age-out on the elapsed count, and then retire with stamps not exact
    for offset in range(100, 120):
        await bench.send(Spec(LINE_A, base + offset, winner=1))
    bench.step_time(70_000)
    await bench.idle(4200)
    sts = bench.status()
    assert sts.cnt_aged == 0 and sts.pending == 20 and sts.cnt_stamp_invalid == 20, sts
    await bench.idle(bench.age_out // CYCLE_NS + 4400)
    sts = bench.status()
    assert sts.cnt_aged == 20 and sts.pending == 0 and sts.cnt_stamp_invalid == 40, sts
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


async def visit_at_ages(bench, plan, install_count, changes=None):
    """Run the scrubber over the slots of plan, a list of (idx, age in slots, last) in visit order with
    ages that do not fall, moving the elapsed count before each visit so that the entry installed
    at install_count is found that many slots old, in the last ns of that slot or as early in it as
    the count allows. changes maps a slot to a call made just before its visit, for example a step.
    Returns the cycles of the visits."""
    targets = {idx: (last, age) for idx, age, last in plan}
    visits = {}
    bench.scrub_en = 1
    for _ in range(WINDOW + 100):
        if len(visits) == len(plan):
            break
        idx = bench.model.scrub_ptr
        if idx in targets:
            last, age = targets[idx]
            slot = (install_count >> SLOT_LO) + age
            want = (slot << SLOT_LO) + ((1 << SLOT_LO) - 1 if last else 0)
            bench.jump_count(max(want, bench.count))
            assert bench.count >> SLOT_LO == slot, "visit ages out of order"
            if changes and idx in changes:
                changes[idx]()
        await bench.step()
        if idx in targets:
            assert bench.model.scrub_ptr != idx, f"cycle {bench.cycle}: the visit of slot {idx} paused"
            visits[idx] = bench.cycle
    assert len(visits) == len(plan), "visits never came"
    bench.scrub_en = 0
    await bench.idle(12)
    return visits


async def install_in_one_slot(bench, specs, slot_count=None, at_end=True):
    """Send specs in consecutive cycles near the end (or the start) of one slot, so that every entry
    takes the same install slot. Returns the elapsed count of the installs' slot start."""
    if slot_count is None:
        slot_count = ((bench.count >> SLOT_LO) + 1) << SLOT_LO
    bench.jump_count(slot_count + ((1 << SLOT_LO) - CYCLE_NS * (len(specs) + 3) if at_end else 0))
    for spec in specs:
        assert await bench.step(spec), "message not taken"
    await bench.step()
    installs = {bench.count_hist[bench.sent_at[(spec.seq, spec.line)] + 1] >> SLOT_LO for spec in specs}
    assert installs == {slot_count >> SLOT_LO}, installs
    return slot_count


@cocotb.test()
async def test_age_out_boundary(dut):
    """Scrub visits that find an entry one slot younger than, at and one slot past the age-out threshold.

    The installs sit in the last ns of a slot, and the visits in the first or the last ns of theirs, so
    the true wait at a retirement can be as short as the threshold in whole slots plus a few ns.
    """
    bench = Bench(dut, "boundary", 40_000)
    bench.scrub_en = 0
    await bench.reset()
    await bench.idle(3)
    for round_no, age_out in enumerate((1_000, 5_000, 100_000, 1_500_000)):
        bench.age_out = age_out
        threshold = age_threshold(age_out)
        ptr = bench.model.scrub_ptr
        base = 0x3000_0000 + round_no * 0x1_0000
        ages = ((max(threshold - 1, 0), False), (threshold, False), (threshold, True), (threshold + 1, False))
        plan = []
        for place, (age, last) in enumerate(ages):
            idx = (ptr + 20 + 7 * place + bench.rng.randint(0, 3)) % 4096
            plan.append((idx, age, last))
        specs = [Spec(LINE_A, (base & ~0xFFF) | idx) for idx, _, _ in reversed(plan)]
        # A visit at age 0 comes tens of cycles after the installs, so they then open their slot
        install = await install_in_one_slot(bench, specs, at_end=threshold > 0)
        before = bench.status().cnt_aged
        since = bench.cycle
        await visit_at_ages(bench, plan, install)
        retired = aged_seqs(bench, since)
        # Only the entry one slot past the threshold is retired on its visit
        assert bench.status().cnt_aged - before == 1, f"round {round_no}: {retired}"
        assert retired == [(base & ~0xFFF) | plan[-1][0]], f"round {round_no}: {retired}"
        # Pair the rest so the table is clean for the next round
        for idx, _, _ in plan[:-1]:
            await bench.send(Spec(LINE_B, (base & ~0xFFF) | idx))
        await bench.drain()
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
        bench.set_time(0x0000_00AB_CD00 + 0x100 * round_no + bench.rng.randrange(0x80),
                       bench.rng.randrange(NS_PER_SEC), 5 + round_no)
        # An entry installed in the slot of a set is reported not exact, so the pair after the reset
        # keeps a slot clear of it
        await bench.idle(400)
        for spec in pair_specs(bench.rng, base, 100, skew_max=10, loss=0.3):
            await bench.send(spec)
        assert bench.status().pending > 0, "no entry pending before the reset"
        await bench.reset(1)
        reset_at = bench.cycle
        if bus_reset:
            bench.reset_clock()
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



def rec_flag(rec, bit):
    return (rec >> (16 + bit)) & 1


def records_since(bench, since, kind=None):
    return [(cycle, rec) for cycle, rec_kind, rec in bench.records
            if cycle > since and (kind is None or rec_kind == kind)]


def record_of(bench, seq, since=0):
    found = [rec for cycle, _, rec in bench.records if cycle > since and (rec >> 32) & SEQ_MASK == seq]
    assert len(found) == 1, f"{seq:#x}: {len(found)} records"
    return found[0]


async def clear_of_mark(bench, slots=2):
    """Let the elapsed count move on by whole slots, as if that much time had passed."""
    bench.jump_count(bench.count + (slots << SLOT_LO))
    await bench.idle(2)


@cocotb.test()
async def test_step_meets_operations(dut):
    """A step or set in the cycle of a lookup, an install and a scrub visit, and the cycles around it.

    A pair's table stamp is judged on the bus and the elapsed count of cycle c + 2 for the lookup of cycle c, an
    install takes the count of cycle c + 1, and a visit ages on the count of its own cycle, so the step shows only
    through the epoch and the mark.
    """
    bench = Bench(dut, "step_meets", 40_000)
    bench.scrub_en = 0
    await bench.reset()
    await bench.idle(3)

    # Lookups that pair with an entry installed before the step, from 4 cycles before it to 1 after
    base = 0x0600_0000
    for place, offset in enumerate(range(-4, 2)):
        seq = base + place
        await clear_of_mark(bench)
        await bench.send(Spec(LINE_A, seq, winner=1))
        await bench.idle(5)
        if offset < 0:
            assert await bench.step(Spec(LINE_B, seq))
            await bench.idle(-offset - 1)
        if place % 2 == 0:
            bench.step_time(bench.rng.choice((1, -1)) * bench.rng.randint(1_000, 3 * NS_PER_SEC))
        else:
            bench.set_time(bench.sec + bench.rng.randint(-100, 100), bench.rng.randrange(NS_PER_SEC))
        if offset >= 0:
            await bench.idle(offset)
            assert await bench.step(Spec(LINE_B, seq))
        await bench.drain()
        rec = record_of(bench, seq)
        exact = offset <= -3
        assert rec_flag(rec, RF_STAMP_VALID) == exact and rec_flag(rec, RF_SKEW_VALID) == exact, \
            f"lookup {offset} cycles from the step: flags {rec >> 16 & 0xFFFF:#x}"

    # Installs from 3 cycles before a step to 2 after it share the step's slot. The step is the only one
    # in its slot, so the epoch alone decides them: those stamped before it are not exact, those after it
    # are, and so is an install in the next slot.
    await clear_of_mark(bench, 3)
    bench.jump_count((((bench.count >> SLOT_LO) + 1) << SLOT_LO) + 500)
    seqs = [base + 0x100 + offset for offset in range(7)]
    for seq in seqs[:3]:
        assert await bench.step(Spec(LINE_A, seq))
    bench.step_time(-bench.rng.randint(1_000, 500_000))
    mark = bench.count
    for seq in seqs[3:6]:
        assert await bench.step(Spec(LINE_A, seq))
    assert bench.mark == mark
    # The last of them takes the count of the cycle after it
    await bench.step()
    bench.jump_count(((mark >> SLOT_LO) + 1) << SLOT_LO)
    await bench.send(Spec(LINE_A, seqs[6]))
    await clear_of_mark(bench, 3)
    since = bench.cycle
    for seq in seqs:
        await bench.send(Spec(LINE_B, seq))
    await bench.drain()
    flags = [rec_flag(record_of(bench, seq, since), RF_STAMP_VALID) for seq in seqs]
    assert flags == [0, 0, 0, 1, 1, 1, 1], flags

    # Visits in the cycle of a step or set age exactly as without it: at the threshold kept, one slot past
    # it retired, with the retired stamp judged after the step
    bench.age_out = 100_000
    threshold = age_threshold(bench.age_out)
    ptr = bench.model.scrub_ptr
    plan = []
    for place, age in enumerate((threshold, threshold, threshold + 1, threshold + 1)):
        plan.append(((ptr + 20 + 6 * place) % 4096, age, place == 1))
    seq_of = {idx: ((base + 0x10_000) & ~0xFFF) | idx for idx, _, _ in plan}
    changes = {plan[0][0]: lambda: bench.step_time(10 * NS_PER_SEC),
               plan[1][0]: lambda: bench.set_time(bench.sec - 3600, bench.ns),
               plan[2][0]: lambda: bench.step_time(-10 * NS_PER_SEC),
               plan[3][0]: lambda: bench.set_time(bench.sec + 7200, 0)}
    install = await install_in_one_slot(bench, [Spec(LINE_A, seq_of[idx]) for idx, _, _ in plan])
    since = bench.cycle
    await visit_at_ages(bench, plan, install, changes)
    retired = aged_seqs(bench, since)
    assert retired == [seq_of[plan[2][0]], seq_of[plan[3][0]]], retired
    for seq in retired:
        assert rec_flag(record_of(bench, seq, since), RF_STAMP_VALID) == 0
    for idx, _, _ in plan[:2]:
        await bench.send(Spec(LINE_B, seq_of[idx]))
    await bench.finish()


@cocotb.test()
async def test_clear_meets_pending(dut):
    """Flush, resync and reset with entries pending: the entries go without a record, the copies that come
    after install as new entries, and those age out on their own install times."""
    bench = Bench(dut, "clear_meets", 60_000)
    bench.age_out = 3_000
    await bench.reset()
    base = 0x0700_0000
    for round_no, command in enumerate(("flush", "resync", "reset")):
        # After a resync the first lookup loads H whatever its sequence, so the one in the resync's cycle is
        # from far behind, and would be late against the old H
        seqs = [base + offset for offset in range(40)]
        if command == "resync":
            seqs[-1] = base - 0x10_0000
        before = bench.status()
        for seq in seqs[:-2]:
            await bench.send(Spec(LINE_A, seq, winner=1))
        # The last two installs meet the command: one a cycle before it, still counted, one in its cycle,
        # which installs into the emptied table
        assert await bench.step(Spec(LINE_A, seqs[-2]))
        if command == "reset":
            await bench.reset(2)
            await bench.idle(1)
            assert await bench.step(Spec(LINE_A, seqs[-1]))
        else:
            assert await bench.step(Spec(LINE_A, seqs[-1]), **{command: 1})
        await bench.idle(6)
        sts = bench.status()
        assert sts.pending == 1 and sts.high_seq == seqs[-1] and sts.cnt_late == before.cnt_late, sts
        if command == "reset":
            assert sts.cnt_installs == 1 and sts.cnt_flushed == 0, sts
        else:
            assert sts.cnt_flushed - before.cnt_flushed == len(seqs) - 1, sts
        if command == "resync":
            seqs = seqs[-1:] + seqs[:-1]
        since = bench.cycle
        for seq in seqs:
            await bench.send(Spec(LINE_B, seq))
        await bench.drain()
        after = bench.status()
        assert after.cnt_pairs - sts.cnt_pairs == 1, after
        assert after.pending == len(seqs) - 1, after
        assert not records_since(bench, since, ("solo", REASON_AGED)), "an entry from before the command aged"
        # The line B entries age out as one-sided records on their own install times
        await bench.idle(4096 + 3 * 1024 // CYCLE_NS + 200)
        aged = records_since(bench, since, ("solo", REASON_AGED))
        assert len(aged) == len(seqs) - 1, len(aged)
        for cycle, rec in aged:
            assert rec_flag(rec, 6) == LINE_B, f"cycle {cycle}: line A aged"
            check_age_out_wait(bench, cycle, rec)
        base += 0x1000
    await bench.finish()


@cocotb.test()
async def test_forward_step_keeps_pairs(dut):
    """A forward step far larger than the age-out with entries pending: no entry ages early and every B
    copy pairs. A backward step with entries pending does not hold their age-out back."""
    bench = Bench(dut, "big_step", 60_000)
    bench.age_out = 30_000
    await bench.reset()
    await bench.idle(3)
    base = 0x0800_0000
    count = 2000
    lag = 3000
    schedule = {}
    for offset in range(count):
        schedule[4 * offset] = Spec(LINE_A, base + offset, winner=1)
        schedule[4 * offset + lag + 2] = Spec(LINE_B, base + offset)
    since = bench.cycle
    step_at = 4000
    for cycle in range(4 * count + lag + 3):
        if cycle == step_at:
            bench.step_time(400_000)
            pending = bench.status().pending
        assert await bench.step(schedule.get(cycle)) or cycle not in schedule
    await bench.drain()
    assert pending > 600, pending
    sts = bench.status()
    assert sts.cnt_pairs == count and sts.cnt_aged == 0 and sts.cnt_aged_seq == 0, sts
    assert kinds(bench, since) == Counter({("pair",): count}), kinds(bench, since)
    straddle = [rec for _, rec in records_since(bench, since) if not rec_flag(rec, RF_STAMP_VALID)]
    assert len(straddle) >= pending, (len(straddle), pending)

    # Line A alone, with a backward step of the same size half-way
    since = bench.cycle
    base += 0x10_000
    for offset in range(300):
        if offset == 150:
            bench.step_time(-400_000)
        await bench.send(Spec(LINE_A, base + offset, winner=1))
        await bench.idle(3)
    await bench.idle(bench.age_out // CYCLE_NS + 4096 + 800)
    aged = records_since(bench, since, ("solo", REASON_AGED))
    assert len(aged) == 300, len(aged)
    for cycle, rec in aged:
        check_age_out_wait(bench, cycle, rec)
    await bench.finish()


@cocotb.test()
async def test_age_out_clamp_and_wrap(dut):
    """The largest age-out, with AGE_OUT_NS at and above the clamp, and ages across the wrap of the slot count.

    Each round installs entries in one slot and visits them at chosen ages: one slot inside the threshold
    kept, one past it retired, 4,095 slots (the largest exact age) retired, and 4,096 and 6,144 slots, which
    read as 0 and 2,048 again, as the limit of the slot count.
    """
    bench = Bench(dut, "clamp", 60_000)
    bench.scrub_en = 0
    await bench.reset()
    await bench.idle(3)
    # Install slots: the last before the count's 2^22 ns boundary, others, and any
    rounds = ((2_097_151, 4095), (2_097_152, 3000), (5_000_000, None), (0xFFFF_FFFF, 4095),
              (2_096_127, 2500), (2_096_128, None))
    expected_retired = 0
    for round_no, (age_out, install_at) in enumerate(rounds):
        bench.age_out = age_out
        threshold = age_threshold(age_out)
        assert threshold == (2047 if age_out >= 2_096_128 else 2046)
        ages = ((threshold, True), (threshold + 1, False), (SLOTS - 1, False), (SLOTS, False),
                (SLOTS + threshold + 1, False))
        retire = [False, True, True, False, True]
        ptr = bench.model.scrub_ptr
        base = 0x0900_0000 + round_no * 0x1_0000
        plan = [((ptr + 20 + 6 * place) % 4096, age, last) for place, (age, last) in enumerate(ages)]
        seq_of = {idx: (base & ~0xFFF) | idx for idx, _, _ in plan}
        slot_count = None
        if install_at is not None:
            start = ((bench.count >> SLOT_LO) + 1) << SLOT_LO
            slot_count = start + ((install_at - (start >> SLOT_LO)) % SLOTS << SLOT_LO)
        install = await install_in_one_slot(bench, [Spec(LINE_A, seq_of[idx]) for idx, _, _ in plan],
                                            slot_count)
        since = bench.cycle
        await visit_at_ages(bench, plan, install)
        retired = aged_seqs(bench, since)
        want = [seq_of[idx] for (idx, _, _), gone in zip(plan, retire) if gone]
        assert retired == want, f"round {round_no}: slot {install >> SLOT_LO & 0xFFF}, retired {retired}"
        expected_retired += len(want)
        for (idx, _, _), gone in zip(plan, retire):
            if not gone:
                await bench.send(Spec(LINE_B, seq_of[idx]))
        await bench.drain()
    await bench.finish()
    assert bench.status().cnt_aged == expected_retired


@cocotb.test()
async def test_sixteen_sets(dut):
    """Sixteen sets and steps while entries are pending bring the epoch round again, and the entries' stamps are
    still marked not exact. An entry installed a slot after the last one is exact."""
    bench = Bench(dut, "sixteen", 40_000)
    bench.age_out = 2_000_000
    await bench.reset()
    await bench.idle(3)
    base = 0x0A00_0000
    await clear_of_mark(bench)
    await bench.send(Spec(LINE_A, base, winner=1))
    await bench.send(Spec(LINE_B, base + 1, winner=1))
    await bench.send(Spec(LINE_A, base + 2, winner=1))
    epoch = bench.epoch
    # The sets come within about 200 ns of the installs, so they fall in the entries' install slot or a later
    # one. In the install slot the entries stay not exact only because the set before the last shares it.
    for index in range(16):
        await bench.idle(3)
        if index % 2:
            bench.step_time(bench.rng.randint(-NS_PER_SEC, NS_PER_SEC))
        else:
            bench.set_time(bench.rng.getrandbits(40), bench.rng.randrange(NS_PER_SEC))
    assert bench.epoch == epoch
    await bench.idle(3)
    await clear_of_mark(bench)
    await bench.send(Spec(LINE_A, base + 3, winner=1))
    await clear_of_mark(bench)
    since = bench.cycle
    await bench.send(Spec(LINE_B, base))
    await bench.send(Spec(LINE_A, base + 1))
    await bench.send(Spec(LINE_B, base + 3))
    await bench.drain()
    a_first = record_of(bench, base, since)
    b_first = record_of(bench, base + 1, since)
    control = record_of(bench, base + 3, since)
    assert not rec_flag(a_first, RF_STAMP_VALID) and not rec_flag(a_first, RF_SKEW_VALID), hex(a_first)
    assert rec_flag(b_first, RF_STAMP_VALID) and not rec_flag(b_first, RF_SKEW_VALID), hex(b_first)
    assert rec_flag(control, RF_STAMP_VALID) and rec_flag(control, RF_SKEW_VALID), hex(control)
    # The third entry ages out with its stamp not exact
    bench.jump_count(bench.count + ((age_threshold(bench.age_out) + 2) << SLOT_LO))
    await bench.idle(4200)
    aged = records_since(bench, since, ("solo", REASON_AGED))
    assert [(rec >> 32) & SEQ_MASK for _, rec in aged] == [base + 2], aged
    assert not rec_flag(aged[0][1], RF_STAMP_VALID)
    await bench.finish()
    assert bench.status().cnt_stamp_invalid == 2


@cocotb.test()
async def test_pairs_across_step(dut):
    """A B-first pair across a step keeps A's own exact stamp with only the skew invalid, and an A-first pair
    across a step reports A's stamp not exact."""
    bench = Bench(dut, "across", 30_000)
    await bench.reset()
    await bench.idle(3)
    base = 0x0B00_0000
    await clear_of_mark(bench)
    for offset in range(20):
        await bench.send(Spec(LINE_B, base + offset, winner=1))
        await bench.send(Spec(LINE_A, base + 0x100 + offset, winner=1))
    await bench.idle(4)
    bench.step_time(bench.rng.choice((1, -1)) * bench.rng.randint(10_000, 2 * NS_PER_SEC))
    await bench.idle(4)
    since = bench.cycle
    stamps_before = len(bench.stamps)
    for offset in range(20):
        # Half of the line A copies were stamped before the step and arrive after it
        await bench.send(Spec(LINE_A, base + offset, epoch_back=offset % 2))
        await bench.send(Spec(LINE_B, base + 0x100 + offset))
    await bench.drain()
    own = dict(bench.stamps[stamps_before:])
    for offset in range(20):
        b_first = record_of(bench, base + offset, since)
        assert rec_flag(b_first, RF_STAMP_VALID) and not rec_flag(b_first, RF_SKEW_VALID), hex(b_first)
        assert (b_first >> 64) & ((1 << 96) - 1) == own[base + offset], "A's stamp not its own"
        assert (b_first >> 8) & 0xF == (bench.epoch - offset % 2) % 16, "header epoch not A's"
        a_first = record_of(bench, base + 0x100 + offset, since)
        assert not rec_flag(a_first, RF_STAMP_VALID) and not rec_flag(a_first, RF_SKEW_VALID), hex(a_first)
    assert kinds(bench, since) == Counter({("pair",): 40})
    await bench.finish()
    assert bench.status().cnt_stamp_invalid == 20


def into_next_slot(bench, offset=30):
    """Move the elapsed count to offset ns into the next slot."""
    bench.jump_count((((bench.count >> SLOT_LO) + 1) << SLOT_LO) + offset)


def install_slot(bench, spec):
    return bench.count_hist[bench.sent_at[(spec.seq, spec.line)] + 1] >> SLOT_LO


@cocotb.test()
async def test_one_set_keeps_slot_exact(dut):
    """A set or a step alone in its slot, then installs in the rest of that slot: the epoch decides them, so
    every entry stamped after it pairs later with an exact stamp and a valid skew."""
    bench = Bench(dut, "one_set", 40_000)
    await bench.reset()
    await bench.idle(3)
    base = 0x0C00_0000
    for round_no in range(2):
        await clear_of_mark(bench)
        into_next_slot(bench, bench.rng.randrange(10, 60))
        # One entry just ahead of the change, in its slot, keeps the old epoch
        early = Spec(LINE_A, base, winner=1)
        await bench.send(early)
        await bench.idle(2)
        if round_no == 0:
            bench.set_time(bench.rng.getrandbits(40), bench.rng.randrange(NS_PER_SEC))
        else:
            bench.step_time(bench.rng.choice((1, -1)) * bench.rng.randint(1_000, NS_PER_SEC))
        mark = bench.count
        specs = [Spec(LINE_A if offset % 2 else LINE_B, base + 1 + offset, winner=1)
                 for offset in range(200)]
        for spec in specs:
            assert await bench.step(spec), "message not taken"
        await bench.step()
        assert bench.mark == mark
        slots = {install_slot(bench, spec) for spec in specs + [early]}
        assert slots == {mark >> SLOT_LO}, slots
        await clear_of_mark(bench, 3)
        since = bench.cycle
        invalid_before = bench.status().cnt_stamp_invalid
        await bench.send(Spec(LINE_B, early.seq))
        for spec in specs:
            await bench.send(Spec(LINE_B if spec.line == LINE_A else LINE_A, spec.seq))
        await bench.drain()
        rec = record_of(bench, early.seq, since)
        assert not rec_flag(rec, RF_STAMP_VALID) and not rec_flag(rec, RF_SKEW_VALID), hex(rec)
        for spec in specs:
            rec = record_of(bench, spec.seq, since)
            assert rec_flag(rec, RF_STAMP_VALID) and rec_flag(rec, RF_SKEW_VALID), \
                f"{spec.seq:#x}: flags {rec >> 16 & 0xFFFF:#x}"
        assert bench.status().cnt_stamp_invalid - invalid_before == 1
        base += 0x1000
    await bench.finish()


@cocotb.test()
async def test_two_changes_in_one_slot(dut):
    """Two steps or sets within one slot, then installs in that slot: their stamps are not exact, because the
    epoch alone cannot tell them from entries 16 changes old. A third change alone in a later slot leaves
    the installs after it in its slot exact again."""
    bench = Bench(dut, "two_in_slot", 40_000)
    await bench.reset()
    await bench.idle(3)
    base = 0x0D00_0000
    await clear_of_mark(bench)
    into_next_slot(bench, bench.rng.randrange(10, 60))
    slot = bench.count >> SLOT_LO
    bench.step_time(bench.rng.randint(1_000, NS_PER_SEC))
    await bench.idle(bench.rng.randint(1, 20))
    bench.set_time(bench.rng.getrandbits(40), bench.rng.randrange(NS_PER_SEC))
    await bench.idle(1)
    crowded = [Spec(LINE_A if offset % 2 else LINE_B, base + offset, winner=1) for offset in range(20)]
    for spec in crowded:
        await bench.send(spec)
    await bench.idle(1)
    assert bench.mark >> SLOT_LO == slot
    assert {install_slot(bench, spec) for spec in crowded} == {slot}
    await clear_of_mark(bench, 3)
    since = bench.cycle
    for spec in crowded:
        await bench.send(Spec(LINE_B if spec.line == LINE_A else LINE_A, spec.seq))
    await bench.drain()
    for spec in crowded:
        rec = record_of(bench, spec.seq, since)
        assert rec_flag(rec, RF_STAMP_VALID) == (spec.line == LINE_B), f"{spec.seq:#x}: {rec >> 16 & 0xFFFF:#x}"
        assert not rec_flag(rec, RF_SKEW_VALID), f"{spec.seq:#x}: {rec >> 16 & 0xFFFF:#x}"

    # A third change alone in its slot
    await clear_of_mark(bench)
    into_next_slot(bench, bench.rng.randrange(10, 60))
    bench.step_time(-bench.rng.randint(1_000, NS_PER_SEC))
    await bench.idle(1)
    alone = [Spec(LINE_A if offset % 2 else LINE_B, base + 0x100 + offset, winner=1) for offset in range(20)]
    for spec in alone:
        await bench.send(spec)
    await bench.idle(1)
    assert {install_slot(bench, spec) for spec in alone} == {bench.mark >> SLOT_LO}
    await clear_of_mark(bench, 3)
    since = bench.cycle
    for spec in alone:
        await bench.send(Spec(LINE_B if spec.line == LINE_A else LINE_A, spec.seq))
    await bench.drain()
    for spec in alone:
        rec = record_of(bench, spec.seq, since)
        assert rec_flag(rec, RF_STAMP_VALID) and rec_flag(rec, RF_SKEW_VALID), \
            f"{spec.seq:#x}: {rec >> 16 & 0xFFFF:#x}"
    await bench.finish()


@cocotb.test()
async def test_sixteen_sets_in_sixteen_slots(dut):
    """Sixteen sets and steps, each alone in its slot, with entries pending from before them: the epoch comes
    round again and the entries are still not exact. An install after the last one, in its slot, is exact."""
    bench = Bench(dut, "sixteen_slots", 60_000)
    bench.age_out = 2_000_000
    await bench.reset()
    await bench.idle(3)
    base = 0x0E00_0000
    await clear_of_mark(bench)
    old = [Spec(LINE_A, base, winner=1), Spec(LINE_B, base + 1, winner=1)]
    for spec in old:
        await bench.send(spec)
    epoch = bench.epoch
    fresh = Spec(LINE_A, base + 2, winner=1)
    slots = set()
    for index in range(16):
        await clear_of_mark(bench, 1)
        into_next_slot(bench, bench.rng.randrange(0, 900))
        slots.add(bench.count >> SLOT_LO)
        if index % 2:
            bench.step_time(bench.rng.randint(-NS_PER_SEC, NS_PER_SEC))
        else:
            bench.set_time(bench.rng.getrandbits(40), bench.rng.randrange(NS_PER_SEC))
        await bench.step()
    await bench.send(fresh)
    await bench.idle(1)
    assert bench.epoch == epoch and len(slots) == 16
    assert install_slot(bench, fresh) == bench.mark >> SLOT_LO
    await clear_of_mark(bench)
    since = bench.cycle
    await bench.send(Spec(LINE_B, base))
    await bench.send(Spec(LINE_A, base + 1))
    await bench.send(Spec(LINE_B, base + 2))
    await bench.drain()
    a_first = record_of(bench, base, since)
    b_first = record_of(bench, base + 1, since)
    control = record_of(bench, base + 2, since)
    assert not rec_flag(a_first, RF_STAMP_VALID) and not rec_flag(a_first, RF_SKEW_VALID), hex(a_first)
    assert rec_flag(b_first, RF_STAMP_VALID) and not rec_flag(b_first, RF_SKEW_VALID), hex(b_first)
    assert rec_flag(control, RF_STAMP_VALID) and rec_flag(control, RF_SKEW_VALID), hex(control)
    await bench.finish()


@cocotb.test()
async def test_stamp_ahead_of_bus(dut):
    """Table stamps just past a second boundary that the bus has not reached, and stamps 254 s behind the bus,
    keep their own seconds in pair and one-sided records. A one-sided record of either line carries its
    latency-valid flag in bit 2."""
    bench = Bench(dut, "stamp_ahead", 5_000)
    bench.scrub_en = 0
    bench.ns = NS_PER_SEC - 2_000
    await bench.reset()
    base = 0x0300_0000
    specs = []
    for offset in range(8):
        first = (LINE_A, LINE_B)[offset % 2]
        specs.append(Spec(first, base + offset, winner=1, delay_ns=-(3_000 + 700 * offset)))
        specs.append(Spec(1 - first, base + offset, delay_ns=300))
    behind = [Spec(LINE_B, base + 100, winner=1, delay_ns=254 * NS_PER_SEC - 3_000),
              Spec(LINE_A, base + 101, winner=1, delay_ns=-4_000),
              Spec(LINE_B, base + 102, winner=1, delay_ns=-5_000)]
    await bench.send_all(specs + behind)
    start_sec = bench.sec
    # Evict the three entries by sequence, before the bus reaches the next second
    for spec in behind:
        await bench.send(Spec(LINE_A, spec.seq + WINDOW, delay_ns=100))
    await bench.drain()
    assert bench.sec == start_sec, "the bus crossed the second boundary"

    stamps = {}
    for seq, packed in bench.stamps:
        stamps.setdefault(seq, set()).add(packed)
    ahead = 0
    for _, kind, rec in bench.records:
        seq = (rec >> 32) & SEQ_MASK
        stamp = (rec >> 64) & ((1 << 96) - 1)
        assert stamp in stamps[seq], f"{seq:#x}: record stamp {stamp:#026x} was never sent"
        assert rec_flag(rec, RF_STAMP_VALID), f"{seq:#x}: {rec >> 16 & 0xFFFF:#x}"
        sec = ((stamp >> 32) & 0xFFFF_FFFF) | ((stamp >> 80) << 32)
        ahead += int(sec == start_sec + 1)
        if kind == ("solo", REASON_AGED_SEQ):
            assert rec_flag(rec, 2) and not rec_flag(rec, 3), f"{seq:#x}: {rec >> 16 & 0xFFFF:#x}"
    assert kinds(bench) == Counter({("pair",): 8, ("solo", REASON_AGED_SEQ): 3}), kinds(bench)
    assert ahead == 6, f"{ahead} records with a stamp ahead of the bus's second"
    await bench.finish()
