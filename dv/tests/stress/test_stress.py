"""Random top-level stress: all four feed ports with random frames, skew, loss, duplicates, late copies and
sequence jumps, random register traffic (steps, slews, addend, snapshots, flush and resync, counter and time
reads), a record writer with random memory latency and ready, a ring that runs dry, AXI errors and ring resets,
and hard resets at random moments in some seeds. Every run checks the three invariants and, where the models
allow it, every record against the matcher model."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles
from stress_env import (DMA_ERROR, DMA_RUNNING, ID_VALUE, LooseRecord, StressBench, command_split,
                        hist_config_random, run_model_stress)

from lh_model import records as r
from lh_model.frames import MSG_BYTES
from lh_model.hist import DUMP_RECORDS, HistConfig
from lh_model.matcher import LINE_A, LINE_B
from lh_model.tod import Ts

# hard resets in mid-traffic per seed; other seeds draw one
HARD_RESETS = {1: 0, 2: 1, 3: 2}
TRAFFIC_CYCLES = 60_000
WATCHDOG_CYCLES = 200_000
HEADER_BYTES = 42
LINE_BYTES_PER_CYCLE = 9.375
FRAME_GAP = 6
MAX_COMMANDS = 2  # flushes and resyncs per feed and era
# the step epoch is 4 bits, so stamps and entries of one epoch value stay comparable only below 16 steps
MAX_STEPS = 10


class Stop:
    def __init__(self):
        self.flag = False


def frame_cycles(messages):
    return (HEADER_BYTES + MSG_BYTES * messages) / LINE_BYTES_PER_CYCLE + FRAME_GAP


class FeedTraffic:
    """Both lines of one feed. The lead line sends each frame at once; the other line sends the same frame after
    the feed's current skew. Loss bursts, duplicates, late copies and jumps are drawn per frame."""

    def __init__(self, bench, feed, rng, base):
        self.bench = bench
        self.feed = feed
        self.rng = rng
        self.cursor = base
        self.lead = rng.choice([LINE_A, LINE_B])
        self.skew = rng.randint(20, 900)
        self.loss = {LINE_A: 0, LINE_B: 0}
        self.lag_queue = deque()
        self.stats = {"frames": 0, "lost": 0, "dups": 0, "late": 0, "jumps": 0, "skew_changes": 0}
        self.stop = Stop()

    def _send(self, line, seqs):
        if self.loss[line] > 0:
            self.loss[line] -= 1
            self.stats["lost"] += 1
            return
        self.bench.send(self.feed, line, seqs, per_frame=len(seqs), lanes=range(16))
        if self.rng.random() < 0.02:
            self.bench.send(self.feed, line, seqs, per_frame=len(seqs), lanes=range(16))
            self.stats["dups"] += 1

    async def lead_line(self, until):
        rng = self.rng
        while self.bench.cycle() < until and not self.stop.flag:
            count = 32 if rng.random() < 0.6 else rng.randint(1, 32)
            seqs = [(self.cursor + k) % (1 << 32) for k in range(count)]
            self.cursor = (self.cursor + count) % (1 << 32)
            self._send(self.lead, seqs)
            self.lag_queue.append((self.bench.cycle() + self.skew, seqs))
            self.stats["frames"] += 1
            draw = rng.random()
            if draw < 0.03:
                self.loss[rng.choice([LINE_A, LINE_B])] += rng.randint(1, 6)
            elif draw < 0.05:
                self.skew = rng.randint(0, 2500)
                self.stats["skew_changes"] += 1
            elif draw < 0.06:
                # a jump, past the window one time in two
                self.cursor = (self.cursor + rng.choice([rng.randint(1, 300), rng.randint(4200, 9000)])) % (1 << 32)
                self.stats["jumps"] += 1
            elif draw < 0.07:
                # copies from well behind the window on the lagging line
                old = (self.cursor - rng.randint(4200, 6000)) % (1 << 32)
                late = [(old + k) % (1 << 32) for k in range(rng.randint(1, 8))]
                self.lag_queue.append((self.bench.cycle() + rng.randint(0, 50), late))
                self.stats["late"] += 1
            gap = frame_cycles(count) * rng.choice([1.0, 1.0, 1.05, 1.3, 2.0])
            await ClockCycles(self.bench.dut.clk, int(gap) + 1)

    async def lag_line(self):
        lag = 1 - self.lead
        while not (self.stop.flag and not self.lag_queue):
            if self.lag_queue and self.lag_queue[0][0] <= self.bench.cycle():
                _, seqs = self.lag_queue.popleft()
                self._send(lag, seqs)
                continue
            await ClockCycles(self.bench.dut.clk, 8)


async def register_traffic(bench, rng, stop, era):
    """Random register traffic until stopped. Returns nothing; problems go to the bench."""
    regs = bench.csr.r
    commands = [0, 0]
    while not stop.flag:
        await ClockCycles(bench.dut.clk, rng.randint(40, 700))
        if stop.flag:
            break
        op = rng.choices(["time", "step", "slew", "addend", "snap", "command", "counters", "irq", "tod_snap"],
                         weights=[5, 2, 2, 1, 2, 1, 3, 1, 1])[0]
        if op == "time":
            await bench.read_time()
        elif op == "step" and era["steps"] < MAX_STEPS:
            sign = rng.choice([1, -1])
            await bench.step(sign * rng.randint(1, 2_000 << 16))
            era["steps"] += 1
        elif op == "slew":
            amount = rng.choice([1, -1]) * rng.randint(0, 3_000 << 16)
            rate = rng.choice([0x0010_0000, 0x0064_0000, 0x0180_0000, 0xFFFF_FFFF])
            await bench.slew(amount, rate)
            era["slews"] += 1
        elif op == "addend":
            value = int(rng.uniform(2.85, 3.15) * (1 << 32))
            await bench.write("LH_TOD_ADDEND_FRAC", value & 0xFFFF_FFFF)
            await bench.write("LH_TOD_ADDEND_NS", value >> 32)
            era["addends"] += 1
        elif op == "snap":
            await bench.hist_snapshot(rng.choice([(0,), (1,), (0, 1)]))
            era["snapshots"] += 1
        elif op == "command":
            feed = rng.randint(0, 1)
            if commands[feed] < MAX_COMMANDS:
                commands[feed] += 1
                await bench.matcher_command(feed, rng.choice(["flush", "resync"]))
                era["commands"] += 1
        elif op == "counters":
            await bench.read_counters_some(rng.randint(4, 16))
        elif op == "irq":
            status = await bench.read("LH_GLOBAL_IRQ_STATUS")
            await bench.write("LH_GLOBAL_IRQ_STATUS", status)
        elif op == "tod_snap":
            await bench.write("LH_TOD_CTRL", regs.LH_TOD_CTRL_SNAP_REQ_MASK)
            pulse, bus = bench.env.snapshots[-1]
            ns = await bench.read("LH_TOD_SNAP_NS")
            lo = await bench.read("LH_TOD_SNAP_SEC_LO")
            if (ns, lo) != (bus.time.ns, bus.time.sec & 0xFFFF_FFFF):
                bench.problem(f"time snapshot of cycle {pulse}: {lo}.{ns:09d}, model {bus.time}")


async def dma_software(bench, rng, stop, era):
    """The software side of the record writer: error recovery, ring resets, dry spells and memory changes."""
    mem = bench.mem
    while not stop.flag:
        await ClockCycles(bench.dut.clk, rng.randint(200, 1500))
        if stop.flag:
            break
        state = await bench.dma_state()
        if state == DMA_ERROR:
            await bench.ring_restart("an error response")
            continue
        if state != DMA_RUNNING:
            continue
        draw = rng.random()
        if draw < 0.08 and era["b_errors"] < 2:
            mem.b_error_indices.add(mem.aw_count + rng.randint(1, 10))
            era["b_errors"] += 1
        elif draw < 0.12 and era["r_errors"] < 1:
            mem.r_error_indices.add(mem.ar_count + rng.randint(0, 2))
            era["r_errors"] += 1
        elif draw < 0.20 and era["ring_resets"] < 2:
            era["ring_resets"] += 1
            await bench.ring_restart("a software ring reset")
        elif draw < 0.35:
            bench.repost_hold_until = bench.cycle() + rng.randint(1_000, 6_000)
            era["dry"] += 1
        elif draw < 0.55:
            mem.write_latency = rng.choice([0, 5, 40, 150, 334])
            mem.read_latency = rng.choice([0, 5, 40, 150, 334])
            mem.aw_ready_prob = rng.choice([1.0, 0.9, 0.5])
            mem.w_ready_prob = rng.choice([1.0, 0.95, 0.7])
            mem.ar_ready_prob = rng.choice([1.0, 0.5])


def new_era_counts():
    return dict(steps=0, slews=0, addends=0, snapshots=0, commands=0, b_errors=0, r_errors=0, ring_resets=0,
                dry=0)


async def start_era(bench, rng, first, first_era, randomize):
    """Configure an era right after reset: time, lines, histograms, ring."""
    # a register access in the first cycle after reset
    ident = await bench.read("LH_GLOBAL_ID")
    if ident != ID_VALUE:
        bench.problem(f"ID read right after reset: {ident:#x}")
    # the time is set only before the first traffic: a set in mid-traffic ages pending entries at once, at a
    # moment the matcher model cannot place
    when = None
    if first_era:
        when = rng.choice([(5, 999_950_000), (0xFFFF_FFFF, 999_900_000),
                           (rng.randint(1, 1 << 40), rng.randint(0, 999_999_999))])
        async with bench.lock:
            await bench.env.set_time(Ts(when[0], when[1], 0))
    config = HistConfig()
    if randomize:
        bench.line_sel = rng.choice([0xA, 0x5, 0x9, 0x6])
        await bench.write("LH_GLOBAL_LINE_SEL", bench.line_sel)
        config = hist_config_random(rng)
        for feed in range(2):
            await bench.write(bench.hist_reg(feed, "LAT_BASE"), config.lat_base)
            await bench.write(bench.hist_reg(feed, "LAT_SHIFT"), config.lat_shift)
            await bench.write(bench.hist_reg(feed, "SKEW_BASE"), config.skew_base & 0xFFFF_FFFF)
            await bench.write(bench.hist_reg(feed, "SKEW_SHIFT"), config.skew_shift)
    setup = dict(log2=rng.choice([3, 4, 5]), buf_len=rng.choice([4096, 4096, 8192]),
                 flush_time=rng.choice([16, 64, 256]), buf_timeout=rng.choice([500, 1500, 3000]),
                 post=rng.choice([None, 2]), poll=rng.choice([30, 80, 200]))
    await bench.setup_ring(**setup)
    bench.dut._log.info(f"era from cycle {first}: time {when}, LINE_SEL {bench.line_sel:#x}, ring {setup}, "
                        f"histograms {config}")
    return config


def era_messages(bench, first, last):
    per_feed = bench.messages(first)
    return [[m for m in msgs if m.accept_cycle < last] for msgs in per_feed]


async def close_clean(bench, config, era):
    """End of the last era: drain everything, then compare exactly and check the three invariants."""
    bench.mem.b_error_indices = set()
    bench.mem.r_error_indices = set()
    bench.repost_hold_until = 0
    if await bench.dma_state() != DMA_RUNNING:
        await bench.ring_restart("the end of traffic")
    await bench.wait_traffic()
    await bench.drain_matchers()
    await bench.hist_snapshot()
    await bench.wait_cycles(200)
    seen = -1
    for _ in range(8):
        await bench.flush_dma()
        if len(bench.completions) == seen and await bench.read("LH_DMA_STATUS") & 3 == DMA_RUNNING:
            break
        seen = len(bench.completions)
    counts = await bench.read_counters()
    regs = bench.csr.r
    msgs = era_messages(bench, bench.era_first_cycle, bench.cycle())
    produced = [0, 0, 0, 0]
    for feed in range(2):
        commands = [c for c in bench.commands if c.feed == feed]
        split = command_split(msgs[feed], commands)
        expected, optional, model, ambiguous = run_model_stress(bench, feed, msgs[feed], commands, split)
        loose = bench.loosen(expected, bench.cycle())
        result = bench.compare_exact(feed, expected + optional, allow_missing=1 << 30)
        optional_keys = {id(o) for o in optional}
        optional_hit = [exp for _, exp in result.pairs if id(exp) in optional_keys]
        optional_seen = len(optional_hit)
        missing = [e for e in result.missing if id(e) not in optional_keys]
        produced[feed] = len(expected) + optional_seen
        lost_or_reported = counts["lost"][feed] + bench.acc.reported[feed]
        if len(missing) != lost_or_reported:
            bench.problem(f"feed {feed}: {len(missing)} expected records not delivered, loss records and "
                          f"CNT_LOST account for {lost_or_reported}")
        bench.one_record_per_message(feed, msgs[feed])
        # matcher counters against the model
        got = {n: await bench.read(bench.match_reg(feed, n)) for n in
               ("CNT_LOOKUPS", "CNT_PAIRS", "CNT_LATE", "CNT_DUP", "CNT_INSTALLS", "CNT_AGED_SEQ", "CNT_AGED",
                "CNT_FLUSHED", "PENDING")}
        mc = model.counts
        want = {"CNT_LOOKUPS": mc["lookups"], "CNT_PAIRS": mc["pairs"], "CNT_LATE": mc["late"],
                "CNT_DUP": mc["dup"], "CNT_INSTALLS": mc["installs"], "PENDING": 0}
        for name, value in want.items():
            if got[name] != value:
                bench.problem(f"feed {feed}: {name} {got[name]}, model {value}")
        if got["CNT_AGED_SEQ"] + got["CNT_AGED"] != mc["aged_seq"] + mc["aged"] + optional_seen:
            bench.problem(f"feed {feed}: aged {got['CNT_AGED_SEQ']} + {got['CNT_AGED']}, model "
                          f"{mc['aged_seq']} + {mc['aged']} with {optional_seen} retired before a flush")
        if got["CNT_FLUSHED"] != mc["flushed"] - optional_seen:
            bench.problem(f"feed {feed}: CNT_FLUSHED {got['CNT_FLUSHED']}, model {mc['flushed']} less "
                          f"{optional_seen} retired before a flush")
        hist_lost = counts["lost"][2 + feed]
        snaps = await bench.read(bench.hist_reg(feed, "CNT_SNAPSHOTS"))
        produced[2 + feed] = snaps * DUMP_RECORDS
        if hist_lost == 0:
            dumps = bench.check_hist_sums(feed, expected + optional_hit, config, loose)
            if dumps != snaps:
                bench.problem(f"histogram {feed}: {dumps} dumps in memory, CNT_SNAPSHOTS {snaps}")
        bench.dut._log.info(
            f"feed {feed}: {len(msgs[feed])} messages, {len(expected)} records expected ({loose} loose, "
            f"{len(optional)} optional, {optional_seen} of them seen), {result.matched} matched, {len(missing)} "
            f"missing, model counts {mc}, ambiguous lookups {ambiguous}, commands at {split}")
    for text in bench.acc.identity(produced, counts["lost"]):
        bench.problem(text)
    for text in bench.acc.loss_record_checks(bench.bus_history, counts["drop"]):
        bench.problem(text)
    # stamp lanes and receive ports against the model
    for lane in range(4):
        accepted = [e for e in bench.env.handler.accepted[lane] if e.accept_cycle >= bench.era_first_cycle]
        want = {"CNT_EVENTS": len(accepted), "CNT_STALE": sum(e.result.stale for e in accepted),
                "CNT_SOF_BAD": sum(e.result.sof_bad for e in accepted),
                "CNT_EPOCH": sum(e.result.epoch_cross for e in accepted)}
        for name, value in want.items():
            got = await bench.read(regs.LH_STAMP_REG(lane, getattr(regs, f"LH_STAMP_{name}")))
            if got != value:
                bench.problem(f"lane {lane}: {name} {got}, model {value}")
        frames = await bench.read(regs.LH_RX_REG(lane, regs.LH_RX_CNT_FRAMES))
        if frames != bench.env.ports[lane].frames:
            bench.problem(f"port {lane}: CNT_FRAMES {frames}, model {bench.env.ports[lane].frames}")
    era["records"] = counts
    return counts


def close_cut(bench, first, reset_cycle):
    """An era ended by a hard reset: every record that reached memory is one the model predicts, no message is
    reported twice, and memory holds no more than was produced."""
    msgs = era_messages(bench, first, reset_cycle)
    for feed in range(2):
        commands = [c for c in bench.commands if c.feed == feed]
        split = command_split(msgs[feed], commands)
        # a record leaves seven cycles after its operation, and one due in the reset's first cycle is still shown
        expected, optional, _, ambiguous = run_model_stress(bench, feed, msgs[feed], commands, split,
                                                            end_cycle=reset_cycle - 7)
        loose = bench.loosen(expected, reset_cycle)
        # entries retired before the reset were rebuilt with an epoch the test no longer has
        for exp in expected:
            if exp.rtype == r.REC_SOLO and r.REASON_AGED in exp.reasons:
                exp.__class__ = LooseRecord
        result = bench.compare_exact(feed, expected + optional, allow_missing=1 << 30)
        bench.one_record_per_message(feed, msgs[feed])
        delivered = len(bench.delivered(feed)) + bench.acc.reported[feed]
        if delivered > len(expected) + len(optional):
            bench.problem(f"feed {feed}: {delivered} records delivered or reported before the reset, at most "
                          f"{len(expected) + len(optional)} produced")
        bench.dut._log.info(f"feed {feed} before the reset in cycle {reset_cycle}: {len(msgs[feed])} messages, "
                            f"{result.matched} records delivered and matched ({loose} loose), "
                            f"{bench.acc.reported[feed]} reported lost, ambiguous lookups {ambiguous}")


@cocotb.test()
async def test_stress(dut):
    # the run's fixed seed as given on the command line (cocotb.RANDOM_SEED is a value derived from it)
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    rng = random.Random(seed * 7919 + 17)
    hard_resets = HARD_RESETS.get(seed, rng.randint(0, 2))
    dut._log.info(f"stress seed {seed}: {hard_resets} hard resets")
    bench = StressBench(dut, 40 + seed, write_latency=rng.choice([0, 40, 150]),
                        read_latency=rng.choice([0, 40, 150]), aw_ready=rng.choice([1.0, 0.8]),
                        w_ready=rng.choice([1.0, 0.9]), ar_ready=rng.choice([1.0, 0.6]),
                        handler_delay=rng.choice([(1, 24), (1, 120), (20, 400)]))
    await bench.start(WATCHDOG_CYCLES)
    bench.line_rate()
    summary = []
    era_length = TRAFFIC_CYCLES // (hard_resets + 1)
    bases = [rng.choice([0x100, 0xFFFF_E800, rng.randint(0, 1 << 32)]) for _ in range(2)]
    feeds = [FeedTraffic(bench, feed, rng, bases[feed]) for feed in range(2)]
    tasks = []
    for era_index in range(hard_resets + 1):
        last = era_index == hard_resets
        first = bench.era_first_cycle
        bench.env.handler.batch = rng.random() < 0.4
        config = await start_era(bench, rng, first, era_index == 0, randomize=hard_resets == 0)
        era = new_era_counts()
        if not tasks:
            for ft in feeds:
                until = first + TRAFFIC_CYCLES + 2_000
                tasks.append(cocotb.start_soon(ft.lead_line(until)))
                tasks.append(cocotb.start_soon(ft.lag_line()))
        stop = Stop()
        workers = [cocotb.start_soon(register_traffic(bench, rng, stop, era)),
                   cocotb.start_soon(dma_software(bench, rng, stop, era))]
        length = era_length if last else rng.randint(era_length // 2, era_length)
        await bench.wait_cycles(length)
        stop.flag = True
        for worker in workers:
            await worker
        if last:
            for ft in feeds:
                ft.stop.flag = True
            for task in tasks:
                await task
            counts = await close_clean(bench, config, era)
            summary.append(f"era {era_index} (closed): {era}, DMA counters {counts}")
        else:
            bench.harvesting = False
            async with bench.ring_lock:
                reset_start = bench.cycle() + 1
                first_after = await bench.env.reset(rng.randint(1, 12))
            close_cut(bench, first, reset_start)
            summary.append(f"era {era_index} (hard reset in cycle {reset_start}): {era}")
            # a new era: software starts over
            bench.era_first_cycle = first_after
            bench.acc = type(bench.acc)()
            bench.completions = []
            bench.commands = []
            bench.ring = None
            bench.latched = None
            bench.last_time = None
            bench.counter_last = {}
            bench.epoch_changes = []
            bench.bus_exact = {c: v for c, v in bench.bus_exact.items() if c >= first_after}
            bench.bus_history.forget_before(first_after)
    for ft in feeds:
        summary.append(f"feed {ft.feed}: lead line {'AB'[ft.lead]}, {ft.stats}")
    summary.append(f"time reads {bench.time_reads}, counter reads {bench.counter_reads}, ring restarts "
                   f"{bench.ring_restarts}, stamps {bench.env.checker.checked}, lane stalls {bench.stalls}, "
                   f"AXI {bench.mem.stats}")
    for line in summary:
        dut._log.info(line)
    if bench.time_reads == 0 or bench.env.checker.checked == 0:
        bench.problem("test set-up: no time read or no stamp")
    bench.finish()
