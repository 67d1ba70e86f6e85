"""Top-level bench for the pairing, histogram and record writer tests.

It builds on the common environment (clock, reset, register master, feed ports, feed handler and stamp checker) and
adds the AXI memory model, a software ring driver that reads records through the descriptor ring, the matcher and
histogram models fed from the stamp model, and the end-of-test checks.
"""

import bisect
import itertools
import os
import sys
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "top"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from env import Env, TestbenchError, sample  # noqa: E402
from lh_model import records as r  # noqa: E402
from lh_model.axi_mem import AxiMemory  # noqa: E402
from lh_model.frames import build_frame  # noqa: E402
from lh_model.hist import DUMP_RECORDS, HistConfig, HistModel, parse_dump  # noqa: E402
from lh_model.matcher import LINE_A, LINE_B, MatcherModel, MatchMsg, compare_records, note_mark  # noqa: E402
from lh_model.recwriter import Accounting, BusHistory, RingModel, check_completion  # noqa: E402
from lh_model.tod import Ts  # noqa: E402

NS_PER_CYCLE = 3
# Cycles from an event's acceptance to its lookup in the matcher with empty queues: a + 6 into the lane FIFO,
# a + 7 at its head, one cycle in the router
ACCEPT_TO_LOOKUP = 8
SCRUB_SWEEP = 4096

LANES = range(16)

RING_BASE = 0x0001_0000
BUF_BASE = 0x0010_0000
LINE_SEL_DEFAULT = 0xA


_value = sample


@dataclass
class Command:
    """A matcher command (flush or resync) for the model, placed between lookups."""

    feed: int
    kind: str  # "flush" or "resync"
    first: int  # the command acts between lookups of these cycles: the specification puts it before the
    last: int  # lookup of the pulse cycle, and the model tries the neighbours to report a miss by one


class RecBench:
    def __init__(self, dut, seed=1, write_latency=0, read_latency=0, aw_ready=1.0, w_ready=1.0, ar_ready=1.0,
                 handler_delay=(1, 24), mem_size=1 << 24):
        self.dut = dut
        # each test has its own seed, varied by the run's fixed seed
        self.seed = seed + 1000 * int(cocotb.RANDOM_SEED or 0)
        self.env = Env(dut, self.seed, handler_delay)
        self.rng = self.env.rng
        self.csr = self.env.csr
        self.mem = AxiMemory(dut, "axi", size=mem_size, rng=self.rng, write_latency=write_latency,
                             read_latency=read_latency, aw_ready=aw_ready, w_ready=w_ready, ar_ready=ar_ready)
        self.env.memory = self.mem
        self.ring = None
        self.acc = Accounting()
        self.completions = []
        self.problems = []
        self.commands = []
        self.harvesting = False
        self.harvest_task = None
        self.tail_noise = False
        self.hist_requests = []  # (feed, first cycle, last cycle) of register snapshot requests
        self.line_sel = LINE_SEL_DEFAULT
        self.tail_writes = 0
        self.age_out_ns = [100_000, 100_000]
        self.era_first_cycle = 0  # first cycle after the last hard reset
        self.bus_log = {}  # cycle -> (bus time in whole ns, epoch), every 16 cycles
        self.count_log = {}  # cycle -> elapsed count of the time model, every 16 cycles
        self.mark_log = [(0, None)]  # (first cycle, mark or None) of the time model's elapsed mark
        self.sec_edges = []  # cycles in which the bus seconds changed, with the seconds from then on
        self.sec_values = []
        self.bus_history = BusHistory()
        self.bvalid_rises = []
        self.csr_bvalid_prev = 0
        self.evt_ready = [getattr(dut, f"evt{lane}_ready") for lane in range(4)]
        self.stalls = [0] * 4  # cycles out of reset with an event lane not ready
        self.env.cycle_hooks.append(self._note_time)
        self.ctrl_addr = self.csr.addr("LH_DMA_CTRL")
        self.env.csr_write_hooks.append(self._note_ctrl)

    def _note_ctrl(self, write):
        if write.addr == self.ctrl_addr and write.strb & 1 and write.data & 1:
            self.mem.ring_started()

    def problem(self, text):
        if len(self.problems) < 60:
            self.dut._log.error(text)
        self.problems.append(text)

    def cycle(self):
        return self.env.cycle()

    async def start(self, watchdog_cycles):
        await self.env.start()
        self.mem.start()
        self.env.watchdog(watchdog_cycles)
        self.era_first_cycle = await self.env.reset(8)

    # register helpers

    async def write(self, reg, value):
        await self.csr.write(reg, value)

    async def read(self, reg):
        return await self.csr.read(reg)

    def match_reg(self, feed, name):
        return self.csr.r.LH_MATCH_REG(feed, getattr(self.csr.r, f"LH_MATCH_{name}"))

    def hist_reg(self, feed, name):
        return self.csr.r.LH_HIST_REG(feed, getattr(self.csr.r, f"LH_HIST_{name}"))

    # ring

    async def setup_ring(self, log2=6, buf_len=4096, flush_time=None, buf_timeout=2000, ring_base=RING_BASE,
                         buf_base=BUF_BASE, post=None, enable=True, poll=40, write_log2=True, shapes=None,
                         controls=None):
        """Program the ring, post buffers and start harvesting completions. With `write_log2` false the ring
        size register is left as it is, and `log2` is the size that software expects the block to use. `shapes`
        and `controls` map post numbers to bad descriptor shapes and control words."""
        self.ring = RingModel(self.mem, ring_base, log2, buf_base, buf_len)
        self.ring.shapes.update(shapes or {})
        self.ring.controls.update(controls or {})
        self.mem.wb_region = (ring_base, ring_base + 32 * (1 << log2))
        await self.write("LH_DMA_RING_BASE_LO", ring_base & 0xFFFF_FFFF)
        await self.write("LH_DMA_RING_BASE_HI", ring_base >> 32)
        if write_log2:
            await self.write("LH_DMA_RING_LOG2", log2)
        if flush_time is not None:
            await self.write("LH_DMA_FLUSH_TIME", flush_time)
        if buf_timeout is not None:
            await self.write("LH_DMA_BUF_TIMEOUT", buf_timeout)
        tail = self.ring.post(post)
        await self.write("LH_DMA_RING_TAIL", self.tail_value(tail))
        if enable:
            await self.write("LH_DMA_CTRL", 1)
        self.start_harvest(poll)

    def start_harvest(self, poll=40):
        self.harvesting = True
        if self.harvest_task is None:
            self.harvest_task = cocotb.start_soon(self._harvest(poll))

    async def _harvest(self, poll):
        while True:
            await ClockCycles(self.dut.clk, poll)
            if not self.harvesting or self.ring is None:
                continue
            await self.harvest_once()

    async def harvest_once(self, repost=True):
        head = await self.read("LH_DMA_RING_HEAD")
        for comp in self.ring.collect(head):
            self.completions.append(comp)
            for text in check_completion(comp):
                self.problem(text)
            self.acc.add(comp)
        if repost and self.harvesting and self.ring.free_slots() > 0:
            tail = self.ring.post()
            await self.write("LH_DMA_RING_TAIL", self.tail_value(tail))
            self.tail_writes += 1

    def tail_value(self, tail):
        """The tail as written to RING_TAIL. With `tail_noise` the bits above the ring's index are random,
        because the block masks the tail to the ring size."""
        if not self.tail_noise:
            return tail
        return tail | self.rng.randrange(1 << 16) & ~(self.ring.size - 1) & 0xFFFF

    # traffic

    def port_of(self, feed, line):
        for port in range(4):
            if (port // 2) == feed and ((self.line_sel >> port) & 1) == line:
                return port
        raise ValueError("no port for that feed and line")

    def send(self, feed, line, seqs, per_frame=32, lanes=None):
        """Queue frames of `per_frame` messages with the given sequences on the port of a feed's line."""
        port = self.port_of(feed, line)
        seqs = [s % (1 << 32) for s in seqs]
        frames = []
        for start in range(0, len(seqs), per_frame):
            chunk = seqs[start : start + per_frame]
            lane = self.rng.choice(lanes) if lanes else 0
            frame = build_frame(chunk, feed, line, port)
            frames.append(self.env.feeds[port].send(frame.data, lane=lane))
        return frames

    def line_rate(self, ports=range(4)):
        for port in ports:
            self.env.feeds[port].line_rate()

    async def wait_cycles(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    async def wait_traffic(self, limit=200_000):
        await self.env.wait_idle(limit)

    async def drain_matchers(self, age_out_ns=600):
        """Age out every pending entry: a short age-out and one full scrubber sweep, then restore the setting."""
        for feed in range(2):
            await self.write(self.match_reg(feed, "AGE_OUT_NS"), age_out_ns)
        await self.wait_cycles(age_out_ns // NS_PER_CYCLE + 2 * SCRUB_SWEEP + 200)
        for feed in range(2):
            await self.write(self.match_reg(feed, "AGE_OUT_NS"), self.age_out_ns[feed])

    async def flush_dma(self, extra=0):
        """Wait until records have reached memory and their buffers were completed by the buffer timeout."""
        timeout = await self.read("LH_DMA_BUF_TIMEOUT")
        flush = await self.read("LH_DMA_FLUSH_TIME")
        await self.wait_cycles(2 * flush + timeout + 2 * self.mem.write_latency + 200 + extra)
        await self.harvest_once()
        await self.wait_cycles(2 * self.mem.write_latency + 60)
        await self.harvest_once()

    async def matcher_command(self, feed, kind):
        """Flush or resync one matcher through its control register, noting the window for the model."""
        value = 0x100 | (1 if kind == "flush" else 2)
        await self.write(self.match_reg(feed, "CTRL"), value)
        pulse = self.bvalid_rises[-1]
        # the matcher sees the pulse in the cycle BVALID rises; an event accepted in cycle a is looked up in
        # cycle a + 8 or, behind another lane's message, a little later
        self.commands.append(Command(feed, kind, pulse - 2, pulse + 2))
        return pulse

    def split_candidates(self, msgs, cmd):
        """Indices of the first message after the command that the timing allows."""
        lo = next((k for k, m in enumerate(msgs) if m.lookup_cycle >= cmd.first), len(msgs))
        hi = next((k for k, m in enumerate(msgs) if m.lookup_cycle >= cmd.last), len(msgs))
        return list(range(lo, hi + 1))

    def model_feed(self, feed, msgs, allow_missing=0, **kwargs):
        """Run the model of one feed, trying every command position the timing allows, and compare with memory.
        Returns (expected records, comparison, model, ambiguous count)."""
        commands = [c for c in self.commands if c.feed == feed]
        options = [self.split_candidates(msgs, c) for c in commands]
        # the specification's position first: before the first lookup in or after the pulse cycle
        exact = tuple(next((k for k, m in enumerate(msgs) if m.lookup_cycle >= c.first + 2), len(msgs))
                      for c in commands)
        best = None
        for split in [exact] + list(itertools.product(*options)) if commands else [()]:
            if list(split) != sorted(split):
                continue
            expected, model, ambiguous = self.run_model(feed, msgs, commands, split, **kwargs)
            self.mark_line_b_free(expected, msgs)
            result = compare_records(expected, self.delivered(feed))
            score = len(result.errors) + len(result.unexpected) + max(0, len(result.missing) - allow_missing)
            if best is None or score < best[0]:
                best = (score, expected, model, ambiguous, split)
            if score == 0:
                break
        _, expected, model, ambiguous, split = best
        if commands and split != exact:
            self.problem(f"feed {feed}: the records fit the commands before messages {split}, not {exact} as the "
                         f"pulse cycles give")
        if commands:
            self.dut._log.info(f"feed {feed}: commands placed before messages {split} of {len(msgs)}")
            for cmd, options_k in zip(commands, options):
                window = [(m.seq, m.line, m.accept_cycle, m.lookup_cycle) for m in msgs[max(0, options_k[0] - 4):options_k[-1] + 4]]
                self.dut._log.info(f"feed {feed}: {cmd}, split options {options_k}, messages around: {window}")
        result = self.compare_feed(feed, expected, allow_missing)
        return expected, result, model, ambiguous

    async def hist_snapshot(self, feeds=(0, 1)):
        for feed in feeds:
            first = self.cycle()
            await self.write(self.hist_reg(feed, "CTRL"), 0x101)
            self.hist_requests.append((feed, first, self.cycle()))

    # model

    def messages(self, since_cycle=None):
        """Stamped messages per feed, in acceptance order, from the stamp model's results."""
        since = self.era_first_cycle if since_cycle is None else since_cycle
        env = self.env
        per_feed = [[], []]
        for lane in range(4):
            line = (self.line_sel >> lane) & 1
            for exp in env.handler.accepted[lane]:
                if exp.accept_cycle < since:
                    continue
                res = exp.result
                feed = exp.event.message.feed
                msg = MatchMsg(feed, line, res.seq, res.time, res.epoch, res.latency, res.lat_valid,
                               bool(exp.event.winner), res.flags, key=(lane, exp.accept_cycle))
                msg.accept_cycle = exp.accept_cycle
                msg.lane = lane
                per_feed[feed].append(msg)
        for feed, msgs in enumerate(per_feed):
            per_feed[feed] = self._route(msgs)
        return per_feed

    @staticmethod
    def _route(msgs):
        """Order one feed's messages as the lane router hands them to the matcher. A message is at its lane
        FIFO's head from a + 7 (or after the one ahead of it leaves), the feed's round-robin arbiter pops one head
        per cycle starting after the lane it popped last, and the lookup is in the next cycle."""
        lanes = {}
        for m in sorted(msgs, key=lambda m: m.accept_cycle):
            lanes.setdefault(m.lane, deque()).append(m)
        ready = {lane: q[0].accept_cycle + ACCEPT_TO_LOOKUP - 1 for lane, q in lanes.items()}
        rank = 0
        out = []
        t = min(ready.values()) if ready else 0
        while lanes:
            waiting = [lane for lane in lanes if ready[lane] <= t]
            if not waiting:
                t = min(ready[lane] for lane in lanes)
                continue
            lane = min(waiting, key=lambda g: (g - rank) % 4)
            m = lanes[lane].popleft()
            m.lookup_cycle = t + 1
            out.append(m)
            rank = (lane + 1) % 4
            if lanes[lane]:
                ready[lane] = max(lanes[lane][0].accept_cycle + ACCEPT_TO_LOOKUP - 1, t + 1)
            else:
                del lanes[lane]
                del ready[lane]
            t += 1
        return out

    def run_model(self, feed, msgs, commands=(), split=None, age_out_ns=None, final_retire=True, age_check=True):
        """Records of one feed's matcher for `msgs` in order. `split` gives, per command, the index of the first
        message that sees the command's effect. Entries whose age at a lookup is beyond the age-out plus a full
        sweep are retired first; entries in between make the case ambiguous, which is counted."""
        model = MatcherModel(feed)
        out = []
        ambiguous = 0
        cmd_at = {}
        for k, cmd in enumerate(commands):
            cmd_at.setdefault(split[k], []).append(cmd)
        age = age_out_ns if age_out_ns is not None else self.age_out_ns[feed]
        sweep_ns = 2 * SCRUB_SWEEP * NS_PER_CYCLE
        order = deque()
        for index, msg in enumerate(msgs):
            for cmd in cmd_at.get(index, []):
                model.flush(resync=cmd.kind == "resync")
                order.clear()
            now_ns = self._bus_ns(msg.lookup_cycle)
            while order and age_check:
                slot, entry = order[0]
                if model.state[slot] != 1 or model.entry[slot] is not entry:
                    order.popleft()
                    continue
                if entry.stamp is not None and now_ns - entry.ns_total() > age + sweep_ns:
                    order.popleft()
                    out.append(model.retire(slot, bus_epoch=self._bus(msg.accept_cycle)[1],
                                            mark=self.mark_at(msg.accept_cycle),
                                            bus_sec=self.bus_seconds(entry.lookup_cycle, msg.lookup_cycle,
                                                                     floor=entry.accept_cycle + ACCEPT_TO_LOOKUP)))
                    continue
                break
            slot = msg.seq % 4096
            if age_check and model.state[slot] == 1 and model.entry[slot].stamp is not None:
                entry_age = now_ns - model.entry[slot].ns_total()
                if age - 50 <= entry_age <= age + sweep_ns:
                    ambiguous += 1
            recs = model.lookup(msg, bus_epoch=self._bus(msg.lookup_cycle)[1],
                                now=self.elapsed_span(msg.lookup_cycle + 1), mark=self.mark_at(msg.lookup_cycle + 2),
                                bus_sec=self.bus_seconds(msg.lookup_cycle, msg.lookup_cycle,
                                                         floor=msg.accept_cycle + ACCEPT_TO_LOOKUP))
            out.extend(recs)
            if model.state[slot] == 1 and model.entry[slot] is msg:
                order.append((slot, msg))
        for cmd in cmd_at.get(len(msgs), []):
            model.flush(resync=cmd.kind == "resync")
        if final_retire:
            since = max((m.lookup_cycle for m in msgs), default=self.cycle())
            out.extend(model.retire_all(bus_epoch=self._bus(self.cycle() - 32)[1], mark=self.mark_at(self.cycle() - 32),
                                        bus_sec=self.bus_seconds(since, self.cycle(), floor=since)))
        return out, model, ambiguous

    def _note_time(self, edge):
        if not self.env.rst_low(edge):
            time, epoch = self.env.tod.bus(edge)
            self.bus_history.add(edge, time, epoch)
            if not self.sec_values or self.sec_values[-1] != time.sec:
                self.sec_edges.append(edge)
                self.sec_values.append(time.sec)
            if edge % 16 == 0:
                self.bus_log[edge] = (time.sec * 1_000_000_000 + time.ns, epoch)
            # the counter's elapsed count and mark of the cycle before, as the matcher's registered copy
            elapsed = self.env.tod.elapsed(edge - 1)
            if edge % 16 == 0:
                self.count_log[edge] = elapsed.count
            note_mark(self.mark_log, edge, elapsed.mark if elapsed.mark_valid else None)
            if self.csr_bvalid_prev == 0 and _value(self.dut.csr_bvalid) == 1:
                self.bvalid_rises.append(edge - 1)
        else:
            note_mark(self.mark_log, edge, None)
        self.csr_bvalid_prev = _value(self.dut.csr_bvalid)
        for lane in range(4):
            if not self.env.rst_low(edge - 1) and not self.env.rst_low(edge - 2) and \
                    _value(self.evt_ready[lane]) == 0:
                self.stalls[lane] += 1

    def _bus(self, cycle):
        """Bus time in whole ns and epoch of a cycle, from the time model's log."""
        base = cycle - cycle % 16
        while base not in self.bus_log and base > cycle - 4096:
            base -= 16
        if base not in self.bus_log:
            return cycle * NS_PER_CYCLE, 0
        ns, epoch = self.bus_log[base]
        return ns + (cycle - base) * NS_PER_CYCLE, epoch

    def _bus_ns(self, cycle):
        return self._bus(cycle)[0]

    def elapsed_span(self, cycle, margin=6):
        """Lowest and highest elapsed count that the install of a lookup in `cycle` may take, from the log of every
        16th cycle at no more than 4 ns per cycle."""
        counts = []
        for end in (cycle - margin, cycle + margin):
            base = end - end % 16
            while base not in self.count_log and base > end - 4096:
                base -= 16
            counts.append(self.count_log.get(base, 0))
            counts.append(counts[-1] + 4 * (end - base))
        return counts[0], counts[3]

    def bus_seconds(self, first, last, margin=6, floor=None):
        """Every bus seconds value that the table stamps of operations started in cycles first to last may be
        rebuilt on (the bus two cycles later), with `margin` cycles either side for the router model. `floor` is
        the earliest cycle the operation can have started in, such as a message's acceptance plus the shortest
        path to its lookup. Without it, a lookup just after a second boundary would also be taken on the
        second before, which rebuilds a stamp of the new second 256 s early."""
        start = first + 1 - margin
        if floor is not None:
            start = max(start, floor + 3)
        low = bisect.bisect_right(self.sec_edges, start)
        high = bisect.bisect_right(self.sec_edges, last + 3 + margin)
        values = set(self.sec_values[max(0, low - 1):max(high, low, 1)])
        return values or {0}

    def mark_at(self, cycle):
        """The mark in force in `cycle` (None while no mark is valid)."""
        mark = None
        for start, value in self.mark_log:
            if start > cycle:
                break
            mark = value
        return mark

    async def set_time(self, sec, ns=0):
        """Set the time of day; the environment follows the write into the time model. Keep the feeds quiet."""
        await self.env.set_time(Ts(sec, ns, 0))

    def mark_line_b_free(self, expected, msgs, margin=0):
        """A pair whose copies were looked up within `margin` cycles may be made by either lookup (none with the
        router modelled)."""
        for exp in expected:
            if exp.rtype == r.REC_PAIR:
                a, b = exp.messages
                if abs(a.lookup_cycle - b.lookup_cycle) < margin:
                    exp.line_b_free = True

    # checks

    def delivered(self, source):
        return [rec for rec in self.acc.by_source[source] if rec.rtype != r.REC_LOSS]

    def compare_feed(self, feed, expected, allow_missing=0):
        seen = self.delivered(feed)
        result = compare_records(expected, seen)
        for text in result.errors:
            self.problem(f"feed {feed}: {text}")
        for rec in result.unexpected[:10]:
            self.problem(f"feed {feed}: unexpected record type {rec.rtype} seq {rec['seq']:#x} "
                         f"reason {rec['hdr']['reason']}")
        if len(result.unexpected) > 10:
            self.problem(f"feed {feed}: {len(result.unexpected)} unexpected records")
        if len(result.missing) > allow_missing:
            for exp in result.missing[:10]:
                self.problem(f"feed {feed}: missing record type {exp.rtype} seq {exp.seq:#x} reasons {exp.reasons}")
            self.problem(f"feed {feed}: {len(result.missing)} records missing, {allow_missing} accounted for")
        return result

    def check_one_pair_per_sequence(self, feed):
        seen = set()
        for rec in self.delivered(feed):
            if rec.rtype == r.REC_PAIR:
                if rec["seq"] in seen:
                    self.problem(f"feed {feed}: two pair records for sequence {rec['seq']:#x}")
                seen.add(rec["seq"])

    async def read_counters(self):
        counts = {}
        counts["lost"] = [await self.read(self.csr.r.LH_DMA_CNT_LOST_SRC(s)) for s in range(4)]
        counts["drop"] = [await self.read("LH_DMA_CNT_DROP0"), await self.read("LH_DMA_CNT_DROP1")]
        for name in ("CNT_RECORDS", "CNT_LOSS_RECORDS", "CNT_BURSTS", "CNT_COMPLETIONS", "CNT_BAD_DESC",
                     "CNT_BRESP_ERR", "CNT_RRESP_ERR", "STATUS", "RING_HEAD"):
            counts[name] = await self.read(f"LH_DMA_{name}")
        return counts

    async def check_accounting(self, produced):
        counts = await self.read_counters()
        for text in self.acc.identity(produced, counts["lost"]):
            self.problem(text)
        for text in self.acc.loss_record_checks(self.bus_history, counts["drop"]):
            self.problem(text)
        return counts

    def hist_dumps(self, feed):
        recs = self.acc.by_source[r.SRC_HIST0 + feed]
        dumps = []
        if len(recs) % DUMP_RECORDS:
            self.problem(f"histogram {feed}: {len(recs)} records is not whole dumps")
        for k in range(0, len(recs) - len(recs) % DUMP_RECORDS, DUMP_RECORDS):
            try:
                dumps.append(parse_dump(recs[k : k + DUMP_RECORDS]))
            except ValueError as err:
                self.problem(f"histogram {feed} dump {k // DUMP_RECORDS}: {err}")
        return dumps

    def check_samples_in_dumps(self, feed, expected):
        """Every sample of the expected records lands in one of the feed's dumps, whatever happened to the records.
        Returns the dumps."""
        model = HistModel(feed)
        for exp in expected:
            model.sample(*exp.sample)
        dumps = self.hist_dumps(feed)
        lat = [sum(d["lat"][b] for d in dumps) for b in range(64)]
        skew = [sum(d["skew"][b] for d in dumps) for b in range(64)]
        if lat != model.lat.counts or skew != model.skew.counts:
            self.problem(f"feed {feed}: histogram dumps differ from the model's samples")
        return dumps

    def check_hist(self, feed, samples, config=None, first_index=0):
        """Every dump must hold exactly the samples of a contiguous run of the feed's records, in order, and
        all dumps together every sample. `samples` lists the histogram samples in the order the records left."""
        dumps = self.hist_dumps(feed)
        config = config or HistConfig()
        pos = 0
        for n, dump in enumerate(dumps):
            where = f"histogram {feed} dump {n}"
            if dump["snap_index"] != (first_index + n) & 0xFFFF:
                self.problem(f"{where}: snapshot index {dump['snap_index']}, expected {first_index + n}")
            if dump["reserved_w6"] or dump["other_flags"] or dump["reason"]:
                self.problem(f"{where}: reserved header bits set")
            if sum(dump["lat"]) != dump["lat_total"] or sum(dump["skew"]) != dump["skew_total"]:
                self.problem(f"{where}: totals {dump['lat_total']}/{dump['skew_total']} differ from the bins")
            # the cut is where the model's latency and skew totals reach the header's
            model = HistModel(feed, config)
            start = pos
            while pos < len(samples) and (model.lat.total < dump["lat_total"] or
                                          model.skew.total < dump["skew_total"]):
                model.sample(*samples[pos])
                pos += 1
            if (model.lat.total, model.skew.total) != (dump["lat_total"], dump["skew_total"]):
                self.problem(f"{where}: totals {dump['lat_total']}/{dump['skew_total']} not reached by the "
                             f"samples from {start} ({model.lat.total}/{model.skew.total})")
                return dumps
            if model.lat.counts != dump["lat"]:
                self.problem(f"{where}: latency bins differ: model {model.lat.counts} dump {dump['lat']}")
            if model.skew.counts != dump["skew"]:
                self.problem(f"{where}: skew bins differ: model {model.skew.counts} dump {dump['skew']}")
            if model.lat.saturated != dump["lat_sat"] or model.skew.saturated != dump["skew_sat"]:
                self.problem(f"{where}: saturation flags differ")
            # samples with neither half valid do not move the totals, so skip them before the next cut
            while pos < len(samples) and not samples[pos][0] and not samples[pos][2]:
                pos += 1
        rest = [s for s in samples[pos:] if s[0] or s[2]]
        return dumps, rest

    def finish(self, extra=()):
        problems = list(self.problems) + list(extra)
        problems += self.mem.violations
        try:
            self.env.finish()
        except TestbenchError as err:
            problems.append(str(err))
        if problems:
            raise TestbenchError(f"{len(problems)} problems; first: " + " | ".join(problems[:25]))


class Clumps:
    """Small groups of pairs on both feeds at line rate. A group followed by a gap longer than the flush and
    buffer timeouts ends up in a buffer of its own."""

    def __init__(self, bench, bases=(0x10_0000, 0x20_0000), skew=40):
        self.bench = bench
        self.next = list(bases)
        self.skew = skew
        bench.line_rate()

    async def send(self, count, gap=0):
        bench = self.bench
        seqs = []
        for feed in range(2):
            seqs.append(range(self.next[feed], self.next[feed] + count))
            self.next[feed] += count
            bench.send(feed, LINE_A, seqs[feed], lanes=LANES)
        await bench.wait_cycles(self.skew)
        for feed in range(2):
            bench.send(feed, LINE_B, seqs[feed], lanes=LANES)
        await bench.wait_traffic()
        await bench.wait_cycles(gap)


async def traffic(bench, frames, bases=(0x10_0000, 0x20_0000), skew=150):
    """Both feeds at line rate, B trailing A by `skew` cycles."""
    bench.line_rate()
    for feed in range(2):
        seqs = [(bases[feed] + k) % (1 << 32) for k in range(32 * frames)]
        for k in range(frames):
            bench.send(feed, LINE_A, seqs[32 * k : 32 * k + 32], lanes=LANES)
    await bench.wait_cycles(skew)
    for feed in range(2):
        seqs = [(bases[feed] + k) % (1 << 32) for k in range(32 * frames)]
        for k in range(frames):
            bench.send(feed, LINE_B, seqs[32 * k : 32 * k + 32], lanes=LANES)


def sample_of(rec, exp):
    """The histogram sample of a record. Where the model leaves the skew's validity open, the record decides."""
    lat_valid, latency, skew_valid, skew = exp.sample
    if skew_valid is None:
        skew_valid = bool(rec["hdr"]["flags"] >> r.RF_SKEW_VALID & 1)
        skew = rec["skew"] if skew_valid else 0
    return lat_valid, latency, skew_valid, skew


def samples_of(result):
    """The histogram samples of a feed's records in the order they left, from a Comparison."""
    return [sample_of(rec, exp) for rec, exp in result.pairs]


async def conclude(bench, drain=True, hist_records=None, allow_lost=False, since_cycle=None, check_stalls=True,
                   snapshot=False, **model_kwargs):
    """End of a test: age out what is pending, flush the record writer, compare every record with the model and
    check the accounting identity. Returns per-feed (expected, comparison)."""
    if drain:
        await bench.drain_matchers()
    if snapshot:
        await bench.hist_snapshot()
    await bench.flush_dma()
    msgs = bench.messages(since_cycle)
    counts = await bench.read_counters()
    out = []
    if hist_records is None:
        # histogram records are lossless: count whole dumps, whose form and order check_hist verifies
        hist_records = [len(bench.acc.by_source[2 + f]) for f in range(2)]
    produced = [0, 0, hist_records[0], hist_records[1]]
    for feed in range(2):
        allow = 0
        if allow_lost:
            allow = counts["lost"][feed] + bench.acc.reported[feed]
        expected, result, model, ambiguous = bench.model_feed(feed, msgs[feed], allow_missing=allow, **model_kwargs)
        if ambiguous:
            bench.problem(f"feed {feed}: {ambiguous} lookups met an entry near its age-out (test set-up)")
        produced[feed] = len(expected)
        bench.check_one_pair_per_sequence(feed)
        bench.dut._log.info(
            f"feed {feed}: {len(msgs[feed])} messages, {len(expected)} records expected, {result.matched} matched, "
            f"{len(result.missing)} missing, model counts {model.counts}")
        out.append((expected, result, msgs[feed]))
    for text in bench.acc.identity(produced, counts["lost"]):
        bench.problem(text)
    for text in bench.acc.loss_record_checks(bench.bus_history, counts["drop"]):
        bench.problem(text)
    if check_stalls and any(bench.stalls):
        bench.problem(f"event lanes not ready outside reset: {bench.stalls} cycles")
    bench.dut._log.info(f"record writer: {counts}, completions {len(bench.completions)}, "
                        f"AXI {bench.mem.stats}, outstanding max {bench.mem.max_seen_data}/{bench.mem.max_seen_wb}")
    return out, counts


async def collect_written_back(bench):
    """After a ring reset has ended, take every descriptor from software's head on whose status shows DONE."""
    ring = bench.ring
    index = ring.head
    while index in ring.posted:
        status = int.from_bytes(bench.mem.read(ring.desc_addr(index) + 20, 4), "little")
        if not status & 1:
            break
        index = (index + 1) % ring.size
    for comp in ring.collect(index):
        bench.completions.append(comp)
        for text in check_completion(comp):
            bench.problem(text)
        bench.acc.add(comp)


async def ring_reset(bench, restart=True, limit=20_000, while_resetting=None, **setup):
    """Ring reset through the control register, wait for STOPPED, collect the buffers it completed, and set the
    ring up again. `while_resetting` is awaited right after the pulse. Returns the cycle of the reset pulse."""
    bench.harvesting = False
    await bench.write("LH_DMA_CTRL", 0x2)
    pulse = bench.bvalid_rises[-1]
    if while_resetting is not None:
        await while_resetting()
    for _ in range(limit // 20):
        state = await bench.read("LH_DMA_STATUS") & 3
        if state == 0:
            break
        await bench.wait_cycles(20)
    else:
        bench.problem("the ring reset did not reach STOPPED")
    await collect_written_back(bench)
    leftovers = [i for i in bench.ring.posted]
    bench.dut._log.info(f"ring reset in cycle {pulse}: {len(leftovers)} posted descriptors not completed")
    if restart:
        ring_base = bench.ring.ring_base
        bench.mem.clear(ring_base, 32 * bench.ring.size)
        await bench.setup_ring(**setup)
    return pulse
