"""Bench for the random top-level stress test: the record bench plus exact bus time per cycle, one lock for the
register port, software ring handling with errors and dry spells, time reads and counter reads, and the three
invariants (time order, one stamp and at most one record per message, no record lost without a count)."""

import os
import sys
from collections import Counter, deque

from cocotb.triggers import ClockCycles, Lock

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "rec"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "top"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from rec_env import ACCEPT_TO_LOOKUP, NS_PER_CYCLE, SCRUB_SWEEP, RecBench  # noqa: E402
from lh_model import records as r  # noqa: E402
from lh_model.hist import HistConfig, HistModel  # noqa: E402
from lh_model.matcher import ExpRecord, MatcherModel, compare_records  # noqa: E402
from lh_model.recwriter import check_completion  # noqa: E402
from lh_model.tod import Ts  # noqa: E402

DMA_STOPPED = 0
DMA_RUNNING = 1
DMA_ERROR = 3
ID_VALUE = 0x4C48_5453
# records whose rebuild epoch lies this close to a step are compared without the exactness bits
EPOCH_MARGIN = 12
# The matcher marks an entry installed in the 1.024 us slot of a step as not exact even after the step when the
# step before it fell in the same slot, and this bench does not read the elapsed count, so a record is loose when
# a step came up to one slot before its first message.
MARK_SLOT_CYCLES = 342

COUNTER_NAMES = {
    "rx": ("CNT_FRAMES", "CNT_NO_SIDEBAND", "CNT_STRAY_SIDEBAND", "CNT_MAC_ERR"),
    "stamp": ("CNT_EVENTS", "CNT_STALE", "CNT_SOF_BAD", "CNT_EPOCH"),
    "match": ("CNT_LOOKUPS", "CNT_PAIRS", "CNT_LATE", "CNT_DUP", "CNT_AGED_SEQ", "CNT_AGED", "CNT_FLUSHED",
              "CNT_INSTALLS", "CNT_STAMP_INVALID", "CNT_SCRUB_PAUSE"),
    "hist": ("CNT_SNAPSHOTS", "CNT_MERGED", "CNT_LAT_SAMPLES", "CNT_SKEW_SAMPLES"),
    "dma": ("CNT_RECORDS", "CNT_LOSS_RECORDS", "CNT_DROP0", "CNT_DROP1", "CNT_LOST_SRC0", "CNT_LOST_SRC1",
            "CNT_LOST_SRC2", "CNT_LOST_SRC3", "CNT_BURSTS", "CNT_BAD_DESC", "CNT_COMPLETIONS", "CNT_BRESP_ERR",
            "CNT_RRESP_ERR"),
}
STATUS_NAMES = ("LH_DMA_STATUS", "LH_DMA_RING_HEAD", "LH_TOD_STATUS", "LH_GLOBAL_IRQ_STATUS")


class LooseRecord(ExpRecord):
    """An expected record whose entry's rebuild epoch is not known to the cycle: the stamp-valid and skew-valid
    flags may take either value, every other field must match. The rebuilt seconds and the skew do not depend on
    the flags, since the model rebuilds them on the bus seconds."""

    def compare(self, rec):
        diffs = super().compare(rec)
        if not diffs:
            return diffs
        saved = dict(self.fields)
        try:
            want = self.fields["flags"]
            got = rec["hdr"]["flags"]
            loose_bits = (1 << r.RF_STAMP_VALID) | (1 << r.RF_SKEW_VALID)
            self.fields["flags"] = (want & ~loose_bits) | (got & loose_bits)
            return super().compare(rec)
        finally:
            self.fields = saved


class StressBench(RecBench):
    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.lock = Lock()
        self.ring_lock = Lock()
        self.bus_exact = {}
        self.epoch_changes = []  # cycles whose bus epoch differs from the cycle before
        self.repost_hold_until = 0
        self.ring_setup = {}
        self.ring_restarts = 0
        self.time_reads = 0
        self.last_time = None  # (epoch, Ts, ar cycle) of the last full time read
        self.latched = None
        self.counter_last = {}
        self.counter_reads = 0
        self.errors_injected = {"b": 0, "r": 0}
        self.env.cycle_hooks.append(self._log_bus)
        self.env.csr_read_hooks.append(self._on_read)

    # exact bus per cycle

    def _log_bus(self, edge):
        if self.env.rst_low(edge):
            return
        time, epoch = self.env.tod.bus(edge)
        prev = self.bus_exact.get(edge - 1)
        if prev is not None and prev[1] != epoch:
            self.epoch_changes.append(edge)
        self.bus_exact[edge] = (time.sec * 1_000_000_000 + time.ns, epoch)

    def _bus(self, cycle):
        # the matcher rebuilds an entry's seconds from i_tod of cycle c + 2 for the operation of cycle c, which
        # is the consumer copy of cycle c + 3; every caller passes the operation's cycle
        value = self.bus_exact.get(cycle + 3)
        if value is None:
            return super()._bus(cycle)
        return value

    def epoch_changed(self, first, last):
        return any(first <= c <= last for c in self.epoch_changes)

    # register port, one access at a time

    async def write(self, reg, value):
        async with self.lock:
            await self.csr.write(reg, value)

    async def read(self, reg):
        async with self.lock:
            return await self.csr.read(reg)

    async def step(self, units):
        async with self.lock:
            await self.env.step(units)

    async def slew(self, units, rate):
        async with self.lock:
            await self.env.slew(units, rate)

    # time reads: the value of the model, and never backward within an epoch

    def _on_read(self, rec):
        addr = rec.addr & 0xFFFC
        regs = self.csr.r
        if addr == regs.LH_TOD_TIME_NS:
            time, epoch = self.env.tod.bus(rec.ar_cycle + 1)
            self.latched = (time, epoch, rec.ar_cycle)
            if rec.data != time.ns:
                self.problem(f"TIME_NS read in cycle {rec.ar_cycle}: {rec.data}, model {time.ns}")
        elif self.latched is not None and addr in (regs.LH_TOD_TIME_SEC_LO, regs.LH_TOD_TIME_SEC_HI,
                                                   regs.LH_TOD_TIME_SUBNS):
            time, epoch, _ = self.latched
            want = {regs.LH_TOD_TIME_SEC_LO: time.sec & 0xFFFF_FFFF, regs.LH_TOD_TIME_SEC_HI: time.sec >> 32,
                    regs.LH_TOD_TIME_SUBNS: (epoch << 16) | time.subns}[addr]
            if rec.data != want:
                self.problem(f"time word {addr:#x} read in cycle {rec.ar_cycle}: {rec.data:#x}, model {want:#x}")

    async def read_time(self):
        """Full time read through the registers, checked against the model and against the previous read."""
        regs = self.csr.r
        async with self.lock:
            ns = await self.csr.read(regs.LH_TOD_TIME_NS)
            lo = await self.csr.read(regs.LH_TOD_TIME_SEC_LO)
            hi = await self.csr.read(regs.LH_TOD_TIME_SEC_HI)
            word = await self.csr.read(regs.LH_TOD_TIME_SUBNS)
        cycle = self.latched[2] if self.latched else self.cycle()
        seen = (word >> 16 & 0xF, Ts((hi << 32) | lo, ns, word & 0xFFFF), cycle)
        self.time_reads += 1
        if self.last_time is not None:
            epoch0, time0, cycle0 = self.last_time
            if seen[0] == epoch0 and seen[1] < time0:
                self.problem(f"bus time read in cycle {cycle} ({seen[1]}) is before the read in cycle {cycle0} "
                             f"({time0}) in epoch {epoch0}")
            if seen[0] != epoch0:
                commanded = [c for c in self.env.checker.step_cycles if cycle0 - 8 <= c <= cycle + 8]
                if not commanded:
                    self.problem(f"epoch changed from {epoch0} to {seen[0]} between cycles {cycle0} and {cycle} "
                                 f"without a step or set")
        self.last_time = seen
        return seen

    # counters: every counter read now and then, and none goes down within a hard-reset era

    def counter_regs(self):
        regs = self.csr.r
        out = []
        for port in range(5):
            out += [(f"rx{port}.{n}", regs.LH_RX_REG(port, getattr(regs, f"LH_RX_{n}"))) for n in COUNTER_NAMES["rx"]]
        for lane in range(4):
            out += [(f"stamp{lane}.{n}", regs.LH_STAMP_REG(lane, getattr(regs, f"LH_STAMP_{n}")))
                    for n in COUNTER_NAMES["stamp"]]
        for feed in range(2):
            out += [(f"match{feed}.{n}", self.match_reg(feed, n)) for n in COUNTER_NAMES["match"]]
            out += [(f"hist{feed}.{n}", self.hist_reg(feed, n)) for n in COUNTER_NAMES["hist"]]
        out += [(f"dma.{n}", getattr(regs, f"LH_DMA_{n}")) for n in COUNTER_NAMES["dma"]]
        return out

    async def read_counters_some(self, count):
        table = self.counter_regs()
        for name, addr in self.rng.sample(table, min(count, len(table))):
            value = await self.read(addr)
            self.counter_reads += 1
            last = self.counter_last.get(name)
            if last is not None and value < last:
                self.problem(f"counter {name} went down from {last} to {value}")
            self.counter_last[name] = value
        for name in STATUS_NAMES:
            await self.read(name)

    # software ring handling

    async def setup_ring(self, **setup):
        self.ring_setup = dict(setup)
        await super().setup_ring(**setup)

    async def harvest_once(self, repost=True):
        async with self.ring_lock:
            if self.ring is None:
                return
            head = await self.read("LH_DMA_RING_HEAD")
            self._collect(head)
            if repost and self.harvesting and self.cycle() >= self.repost_hold_until and self.ring.free_slots() > 0:
                count = self.rng.randint(1, self.ring.free_slots())
                tail = self.ring.post(count)
                await self.write("LH_DMA_RING_TAIL", tail)
                self.tail_writes += 1

    def _collect(self, head):
        for comp in self.ring.collect(head):
            self.completions.append(comp)
            for text in check_completion(comp):
                self.problem(text)
            self.acc.add(comp)

    async def ring_restart(self, why):
        """Ring reset, wait for STOPPED, take every posted descriptor (written back or not), set up again."""
        async with self.ring_lock:
            self.ring_restarts += 1
            await self.write("LH_DMA_CTRL", 0x2)
            for _ in range(2000):
                state = await self.read("LH_DMA_STATUS") & 3
                if state == DMA_STOPPED:
                    break
                await ClockCycles(self.dut.clk, 20)
            else:
                self.problem(f"ring reset after {why} did not reach STOPPED")
            # RING_HEAD is cleared by the reset, so every posted descriptor is looked at; one never written back
            # keeps status 0 and adds no record
            self._collect(self.ring.tail)
            self.mem.b_error_indices = set()
            self.mem.r_error_indices = set()
            self.mem.clear(self.ring.ring_base, 32 * self.ring.size)
            self.dut._log.info(f"ring restarted after {why} in cycle {self.cycle()}")
            await super().setup_ring(**self.ring_setup)

    async def dma_state(self):
        return await self.read("LH_DMA_STATUS") & 3

    # checks

    def loosen(self, expected, end_cycle):
        """Mark the records whose rebuild epoch or mark is uncertain (a step near the lookup or up to a slot
        before it, or an entry retired at a time the test does not know with a step in between)."""
        loose = 0
        for exp in expected:
            msgs = exp.messages
            first = min(m.accept_cycle for m in msgs)
            last = max(m.lookup_cycle for m in msgs) + 3
            aged = exp.rtype == r.REC_SOLO and (r.REASON_AGED in exp.reasons or r.REASON_AGED_SEQ in exp.reasons)
            if aged:
                last = end_cycle
            if self.epoch_changed(first - EPOCH_MARGIN - MARK_SLOT_CYCLES, last + EPOCH_MARGIN):
                exp.__class__ = LooseRecord
                loose += 1
        return loose

    def one_record_per_message(self, feed, msgs):
        """Invariant 2: no message reported by more records than copies of it were accepted."""
        copies = Counter((m.seq, m.line) for m in msgs)
        reported = Counter()
        for rec in self.delivered(feed):
            seq = rec["seq"]
            if rec.rtype == r.REC_PAIR:
                reported[(seq, 0)] += 1
                reported[(seq, 1)] += 1
            elif rec.rtype == r.REC_SOLO:
                reported[(seq, rec["hdr"]["flags"] >> r.RF_LINE_B & 1)] += 1
        over = [(k, n, copies.get(k, 0)) for k, n in reported.items() if n > copies.get(k, 0)]
        for (seq, line), n, have in over[:10]:
            self.problem(f"feed {feed}: sequence {seq:#x} line {'AB'[line]} in {n} records, {have} copies accepted")
        return len(over)

    def check_hist_sums(self, feed, expected, config, loose):
        """Every sample of the era lands in the dumps: bin sums equal the model's histogram of the samples."""
        dumps = self.hist_dumps(feed)
        model = HistModel(feed, config)
        for exp in expected:
            model.sample(*exp.sample)
        for n, dump in enumerate(dumps):
            if dump["snap_index"] != n & 0xFFFF:
                self.problem(f"histogram {feed} dump {n}: snapshot index {dump['snap_index']}")
            if sum(dump["lat"]) != dump["lat_total"] or sum(dump["skew"]) != dump["skew_total"]:
                self.problem(f"histogram {feed} dump {n}: totals differ from the bins")
        lat = [sum(d["lat"][b] for d in dumps) for b in range(64)]
        skew = [sum(d["skew"][b] for d in dumps) for b in range(64)]
        if lat != model.lat.counts:
            self.problem(f"histogram {feed}: latency bins of {len(dumps)} dumps {sum(lat)} samples, model "
                         f"{sum(model.lat.counts)}")
        if loose:
            # a loose pair may or may not carry a skew sample
            if not sum(model.skew.counts) - loose <= sum(skew) <= sum(model.skew.counts) + loose:
                self.problem(f"histogram {feed}: {sum(skew)} skew samples, model {sum(model.skew.counts)} "
                             f"give or take {loose}")
        elif skew != model.skew.counts:
            self.problem(f"histogram {feed}: skew bins of {len(dumps)} dumps differ from the model "
                         f"({sum(skew)} against {sum(model.skew.counts)} samples)")
        return len(dumps)

    def compare_exact(self, feed, expected, allow_missing):
        seen = self.delivered(feed)
        result = compare_records(expected, seen)
        for text in result.errors[:20]:
            self.problem(f"feed {feed}: {text}")
        for rec in result.unexpected[:10]:
            self.problem(f"feed {feed}: unexpected record type {rec.rtype} seq {rec['seq']:#x} "
                         f"reason {rec['hdr']['reason']} flags {rec['hdr']['flags']:#x}")
        if len(result.missing) > allow_missing:
            for exp in result.missing[:10]:
                self.problem(f"feed {feed}: missing record type {exp.rtype} seq {exp.seq:#x} reasons {exp.reasons}")
            self.problem(f"feed {feed}: {len(result.missing)} records missing, {allow_missing} accounted for")
        return result


def hist_config_random(rng):
    return HistConfig(lat_base=rng.choice([0, 256 * 20]), lat_shift=rng.randint(6, 11),
                      skew_base=rng.choice([-8192, -256_000]), skew_shift=rng.randint(8, 14))




class FlushAwareModel(MatcherModel):
    """The matcher model, noting at each flush the pending entries that the scrubber may already have retired
    (out of the window, or past the age-out), whose one-sided records are then optional."""

    def __init__(self, feed, optional, age_ns, now_ns, seconds):
        super().__init__(feed)
        self.optional = optional
        self.age_ns = age_ns
        self.now_ns = now_ns
        self.seconds = seconds  # bus seconds that an entry retired before the flush may be rebuilt on

    def flush(self, resync=False):
        for _, entry in self.pending_entries():
            old = entry.stamp is not None and self.now_ns() - entry.ns_total() > self.age_ns - 50
            if self.out_of_window(entry.seq) or old:
                rec = self._solo(entry, r.REASON_AGED, incoming=False, bus_epoch=None, bus_sec=self.seconds(entry))
                rec.__class__ = LooseRecord
                self.optional.append(rec)
        super().flush(resync)


def run_model_stress(bench, feed, msgs, commands, split, final_retire=True, end_cycle=None):
    """The record bench's model run, with optional records at flushes. `end_cycle` is the last cycle in which the
    entries left pending can have been retired, such as the first cycle of a hard reset. Returns (expected,
    optional, model, ambiguous)."""
    optional = []
    age = bench.age_out_ns[feed]
    sweep_ns = 2 * SCRUB_SWEEP * NS_PER_CYCLE
    now = {"ns": 0, "cycle": 0}
    model = FlushAwareModel(feed, optional, age, lambda: now["ns"],
                            lambda entry: bench.bus_seconds(entry.lookup_cycle, now["cycle"],
                                                            floor=entry.accept_cycle + ACCEPT_TO_LOOKUP))
    out = []
    ambiguous = 0
    cmd_at = {}
    for k, cmd in enumerate(commands):
        cmd_at.setdefault(split[k], []).append(cmd)
    order = deque()
    for index, msg in enumerate(msgs):
        now["ns"] = bench._bus_ns(msg.lookup_cycle)
        now["cycle"] = msg.lookup_cycle
        for cmd in cmd_at.get(index, []):
            model.flush(resync=cmd.kind == "resync")
            order.clear()
        now_ns = now["ns"]
        while order:
            slot, entry = order[0]
            if model.state[slot] != 1 or model.entry[slot] is not entry:
                order.popleft()
                continue
            if entry.stamp is not None and now_ns - entry.ns_total() > age + sweep_ns:
                order.popleft()
                out.append(model.retire(slot, bus_epoch=bench._bus(msg.accept_cycle)[1],
                                        bus_sec=bench.bus_seconds(entry.lookup_cycle, msg.lookup_cycle,
                                                                  floor=entry.accept_cycle + ACCEPT_TO_LOOKUP)))
                continue
            break
        slot = msg.seq % 4096
        if model.state[slot] == 1 and model.entry[slot].stamp is not None:
            entry_age = now_ns - model.entry[slot].ns_total()
            if age - 50 <= entry_age <= age + sweep_ns:
                ambiguous += 1
        out.extend(model.lookup(msg, bus_epoch=bench._bus(msg.lookup_cycle)[1],
                                bus_sec=bench.bus_seconds(msg.lookup_cycle, msg.lookup_cycle,
                                                          floor=msg.accept_cycle + ACCEPT_TO_LOOKUP)))
        if model.state[slot] == 1 and model.entry[slot] is msg:
            order.append((slot, msg))
    for cmd in cmd_at.get(len(msgs), []):
        model.flush(resync=cmd.kind == "resync")
    if final_retire:
        end = bench.cycle() if end_cycle is None else end_cycle
        since = min(max((m.lookup_cycle for m in msgs), default=end), end)
        out.extend(model.retire_all(bus_epoch=bench._bus(bench.cycle() - 32)[1],
                                    bus_sec=bench.bus_seconds(since, end, margin=0, floor=since - 3)))
    return out, optional, model, ambiguous


def command_split(msgs, commands):
    """Per command, the index of the first message looked up in or after the command's pulse cycle."""
    return tuple(next((k for k, m in enumerate(msgs) if m.lookup_cycle >= c.first + 2), len(msgs))
                 for c in commands)
