"""Histogram bins, snapshots and dumps at the top level, with every sample placed on a chosen value."""

import os
import sys

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "rec"))

from rec_env import RecBench, conclude  # noqa: E402

from lh_model import records as r  # noqa: E402
from lh_model.matcher import LINE_A, LINE_B  # noqa: E402

BINS = 64
EVENT_DELAY = 10
END_OFFSET = 60
# Latency samples sit about 512 ns above the calibration pair's latency. The skew of a pair is the difference of its
# two receive latencies, so this lift leaves room for skews of both signs.
LAT_LIFT = 1 << 17
RX_MAX_UNITS = (1 << 24) - 1
SETTLE = 80
SNAP = 0x1
ENABLE = 0x100


def signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


def spec_bin(value, base, shift, signed):
    if signed:
        d = signed32(value) - signed32(base)
    else:
        d = (value & 0xFFFF_FFFF) - (base & 0xFFFF_FFFF)
    if d < 0:
        return 0
    return min(BINS - 1, d >> shift)


def empty_bank():
    return {"lat": [0] * BINS, "skew": [0] * BINS}


class HistProbe:
    """Drives one pair per feed at a time from runts on all four feed ports, with the receive latencies chosen so
    that the winner's latency and the pair's skew take the values asked for, and keeps the expected banks."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.bench = RecBench(dut, seed)
        self.env = self.bench.env
        # receive latencies change between runts, so a port's stamps may go back in time
        self.env.checker.monotonic = False
        self.rng = self.bench.rng
        self.latency_floor = [None, None]
        self.rx = [0] * 4
        self.next_seq = [0x100, 0x8000_0100]
        self.intended = [{}, {}]
        self.config = [dict(lat_base=0, lat_shift=8, skew_base=0xFFFF_E000, skew_shift=10) for _ in range(2)]
        self.enabled = [True, True]
        self.bank = [empty_bank(), empty_bank()]
        self.dumps = [[], []]
        self.lat_samples = [0, 0]
        self.skew_samples = [0, 0]
        self.snapshots = [0, 0]
        self.merged = [0, 0]
        self.pending_merged = [None, None]

    def problem(self, text):
        self.bench.problem(text)

    def reg(self, feed, name):
        return self.bench.hist_reg(feed, name)

    async def start(self, watchdog_cycles, ring_enabled=True):
        bench = self.bench
        await bench.start(watchdog_cycles)
        # receive latencies of up to 65 us must not take a SOF time below zero
        await bench.set_time(100, 0)
        await bench.wait_cycles(20)
        await bench.setup_ring(log2=4, enable=ring_enabled)
        await bench.wait_cycles(200)

    # stimulus

    async def _round(self, rx_units, winners=None):
        """Runts on the ports of the feeds in `rx_units` (feed -> (A, B) receive latency in 2^-8 ns, B None for a
        message on line A alone) in one cycle, and the events of one sequence per feed. `winners` gives per feed
        the line whose event goes first and wins ("A" by default, "B", or None for no winner). Returns the
        sequences."""
        bench, env = self.bench, self.env
        winners = winners or {}
        ports = []
        for feed, (rx_a, rx_b) in rx_units.items():
            port_a, port_b = bench.port_of(feed, LINE_A), bench.port_of(feed, LINE_B)
            assert port_a < port_b, "an A event in the cycle of its B event must be on the lower lane to win"
            for port, units in ((port_a, rx_a), (port_b, rx_b)):
                if units is None:
                    continue
                if self.rx[port] != units:
                    await env.write_rx_latency(port, units << 8)
                    self.rx[port] = units
                ports.append(port)

        # a first beat uses a receive latency from six cycles after its write
        await ClockCycles(self.dut.clk, 8)
        tags = await env.runts(ports, 1, 0)
        earliest = env.cycle() + EVENT_DELAY
        seqs = {}
        for feed, (_, rx_b) in rx_units.items():
            seq = self.next_seq[feed]
            self.next_seq[feed] += 1
            port_a, port_b = bench.port_of(feed, LINE_A), bench.port_of(feed, LINE_B)
            winner = winners.get(feed, "A")
            if winner is None:
                # the feed handler marks as winner the first event of a sequence it has not decided yet
                env.handler.decided[feed].add(seq)
            env.handler.inject(port_a, tags[port_a][0], seq, END_OFFSET, earliest=earliest + (winner == "B"),
                               feed=feed)
            if rx_b is not None:
                env.handler.inject(port_b, tags[port_b][0], seq, END_OFFSET, earliest=earliest, feed=feed)
            seqs[feed] = seq
        return seqs

    async def calibrate(self):
        """One pair per feed with zero receive latencies gives the latency floor, with both histograms off."""
        for feed in range(2):
            await self.set_enable(feed, False)
        seqs = await self._round({0: (0, 0), 1: (0, 0)})
        await self.settle()
        for feed in range(2):
            port_a = self.bench.port_of(feed, LINE_A)
            exp = next(e for e in self.env.handler.accepted[port_a] if e.result.seq == seqs[feed])
            if not exp.result.lat_valid or exp.result.flags:
                self.problem(f"test set-up: calibration pair of feed {feed} has no valid latency")
            self.latency_floor[feed] = exp.result.latency
            self.intended[feed][seqs[feed]] = (r.REC_PAIR, (True, exp.result.latency, True, 0))
        self.dut._log.info(f"latency floor {self.latency_floor} (2^-8 ns)")
        for feed in range(2):
            await self.set_enable(feed, True)

    async def pairs(self, values, winners=None):
        """One pair per feed, values[feed] = (latency above the floor, skew) in 2^-8 ns. The latency is that of the
        winner, and a pair without a winner gives a skew sample alone. A skew of None sends line A alone, whose
        entry gives a latency sample when it ages out."""
        winners = winners or {}
        rx_units = {}
        for feed, (lift, skew) in values.items():
            if skew is None:
                rx_a, rx_b = lift, None
            elif winners.get(feed, "A") == "B":
                rx_a, rx_b = lift + skew, lift
            else:
                rx_a, rx_b = lift, lift - skew
            if not all(0 <= units <= RX_MAX_UNITS for units in (rx_a, rx_b) if units is not None):
                raise ValueError(f"feed {feed}: latency lift {lift} and skew {skew} do not fit the receive latency")
            rx_units[feed] = (rx_a, rx_b)
        seqs = await self._round(rx_units, winners)
        for feed, (lift, skew) in values.items():
            latency = self.latency_floor[feed] + lift
            if skew is None:
                rtype, sample = r.REC_SOLO, (True, latency, False, 0)
            elif feed in winners and winners[feed] is None:
                rtype, sample = r.REC_PAIR, (False, 0, True, skew)
            else:
                rtype, sample = r.REC_PAIR, (True, latency, True, skew)
            self.intended[feed][seqs[feed]] = (rtype, sample)
            if self.enabled[feed]:
                self.count(feed, sample)

    def count(self, feed, sample):
        lat_valid, latency, skew_valid, skew = sample
        cfg = self.config[feed]
        if lat_valid:
            self.bank[feed]["lat"][spec_bin(latency, cfg["lat_base"], cfg["lat_shift"], False)] += 1
            self.lat_samples[feed] += 1
        if skew_valid:
            self.bank[feed]["skew"][spec_bin(skew, cfg["skew_base"], cfg["skew_shift"], True)] += 1
            self.skew_samples[feed] += 1

    async def settle(self):
        await self.env.wait_idle()
        await self.bench.wait_cycles(SETTLE)

    # registers

    async def configure(self, feed, lat_base, lat_shift, skew_base, skew_shift):
        await self.bench.write(self.reg(feed, "LAT_BASE"), lat_base & 0xFFFF_FFFF)
        await self.bench.write(self.reg(feed, "LAT_SHIFT"), lat_shift)
        await self.bench.write(self.reg(feed, "SKEW_BASE"), skew_base & 0xFFFF_FFFF)
        await self.bench.write(self.reg(feed, "SKEW_SHIFT"), skew_shift)
        self.config[feed] = dict(lat_base=lat_base & 0xFFFF_FFFF, lat_shift=lat_shift,
                                 skew_base=skew_base & 0xFFFF_FFFF, skew_shift=skew_shift)

    async def set_enable(self, feed, on):
        await self.bench.write(self.reg(feed, "CTRL"), ENABLE if on else 0)
        self.enabled[feed] = on

    async def snapshot(self, feed, outcome):
        """A register request. `outcome` is what the histogram section gives for the unit's state: "taken" from
        idle, "pending" behind a running dump, or "merged" into the pending one."""
        await self.bench.write(self.reg(feed, "CTRL"), SNAP | (ENABLE if self.enabled[feed] else 0))
        if outcome == "taken":
            self.take(feed, 0)
        elif outcome == "pending":
            self.pending_merged[feed] = 0
        else:
            self.pending_merged[feed] += 1
            self.merged[feed] += 1

    def take(self, feed, merged):
        self.dumps[feed].append(dict(self.bank[feed], merged=merged))
        self.bank[feed] = empty_bank()
        self.snapshots[feed] += 1

    def take_pending(self, feed):
        self.take(feed, self.pending_merged[feed])
        self.pending_merged[feed] = None

    async def check_status(self, feed, busy, where):
        bench = self.bench
        status = await bench.read(self.reg(feed, "STATUS"))
        pending = self.pending_merged[feed] is not None
        want = int(busy) | int(pending) << 1 | (self.snapshots[feed] & 1) << 2
        if status != want:
            self.problem(f"{where}: histogram {feed} STATUS {status:#x}, expected {want:#x} (busy {int(busy)}, "
                         f"pending {int(pending)}, bank {self.snapshots[feed] & 1}, no saturation)")
        counters = {"CNT_SNAPSHOTS": self.snapshots[feed], "CNT_MERGED": self.merged[feed],
                    "CNT_LAT_SAMPLES": self.lat_samples[feed], "CNT_SKEW_SAMPLES": self.skew_samples[feed]}
        for name, want in counters.items():
            seen = await bench.read(self.reg(feed, name))
            if seen != want:
                self.problem(f"{where}: histogram {feed} {name} {seen}, expected {want}")

    async def wait_dumps(self, feeds=(0, 1), limit=20_000):
        for _ in range(limit // 25):
            busy = [await self.bench.read(self.reg(feed, "STATUS")) & 3 for feed in feeds]
            if not any(busy):
                return
            await self.bench.wait_cycles(25)
        self.problem(f"histogram dumps of feeds {feeds} still running after {limit} cycles")

    # checks

    def check_samples(self, out):
        """Every pair record of the model carries the latency and skew the stimulus aimed at, so the expected bins
        rest on the values the histograms really saw."""
        for feed in range(2):
            expected = out[feed][0]
            by_seq = {e.seq: e for e in expected}
            for seq, (rtype, sample) in self.intended[feed].items():
                exp = by_seq.get(seq)
                if exp is None or exp.rtype != rtype:
                    self.problem(f"test set-up: feed {feed} sequence {seq:#x} made no record of type {rtype} in "
                                 f"the model")
                    continue
                if exp.sample != sample:
                    self.problem(f"test set-up: feed {feed} sequence {seq:#x} sample {exp.sample}, aimed at "
                                 f"{sample}")
            extra = [e.seq for e in expected if e.seq not in self.intended[feed]]
            if extra:
                self.problem(f"feed {feed}: records of sequences never sent {extra[:5]}")

    def check_dumps(self):
        for feed in range(2):
            seen = self.bench.hist_dumps(feed)
            want = self.dumps[feed]
            if len(seen) != len(want):
                self.problem(f"histogram {feed}: {len(seen)} dumps in memory, expected {len(want)}")
            for index, (dump, exp) in enumerate(zip(seen, want)):
                where = f"histogram {feed} dump {index}"
                if dump["source"] != r.SRC_HIST0 + feed or dump["snap_index"] != index:
                    self.problem(f"{where}: source {dump['source']} index {dump['snap_index']}")
                if dump["merged"] != exp["merged"]:
                    self.problem(f"{where}: merged {dump['merged']}, expected {exp['merged']}")
                if dump["lat_sat"] or dump["skew_sat"] or dump["other_flags"] or dump["reserved_w6"]:
                    self.problem(f"{where}: flags or reserved bits set")
                for name in ("lat", "skew"):
                    if dump[name] != exp[name]:
                        diff = {b: (dump[name][b], exp[name][b]) for b in range(BINS) if dump[name][b] != exp[name][b]}
                        self.problem(f"{where}: {name} bins differ (bin: seen, expected) {diff}")
                    if dump[f"{name}_total"] != sum(exp[name]):
                        self.problem(f"{where}: {name} total {dump[f'{name}_total']}, expected {sum(exp[name])}")
            self.dut._log.info(f"histogram {feed}: {len(seen)} dumps, totals "
                               f"{[(d['lat_total'], d['skew_total']) for d in seen]}")

    def finish(self):
        self.bench.finish()


# Samples as (latency above the floor, expected latency bin, skew, expected skew bin). Latency bases are given
# above the floor ("lift") or as the register value ("abs").
EDGE_PHASES = [
    {
        0: dict(lat_base=("lift", LAT_LIFT), lat_shift=0, skew_base=-8192, skew_shift=10, samples=[
            (0, 0, -8193, 0),
            (LAT_LIFT - 1, 0, -8192, 0),
            (LAT_LIFT, 0, -7169, 0),
            (LAT_LIFT + 1, 1, -7168, 1),
            (LAT_LIFT + 2, 2, -1, 7),
            (LAT_LIFT + 62, 62, 0, 8),
            (LAT_LIFT + 63, 63, 56319, 62),
            (LAT_LIFT + 64, 63, 56320, 63),
            (LAT_LIFT + 1000, 63, 57344, 63),
        ]),
        1: dict(lat_base=("lift", LAT_LIFT), lat_shift=4, skew_base=1000, skew_shift=3, samples=[
            (LAT_LIFT - 16, 0, 999, 0),
            (LAT_LIFT - 1, 0, 1000, 0),
            (LAT_LIFT, 0, 1007, 0),
            (LAT_LIFT + 15, 0, 1008, 1),
            (LAT_LIFT + 16, 1, 1503, 62),
            (LAT_LIFT + 1007, 62, 1504, 63),
            (LAT_LIFT + 1008, 63, -5000, 0),
            (LAT_LIFT + 1023, 63, 1512, 63),
            (LAT_LIFT + 1024, 63, 1496, 62),
        ]),
    },
    {
        # bases at the far ends of the 32-bit range, where a wrapped difference lands in the wrong end bin
        0: dict(lat_base=("abs", 0x8000_0000), lat_shift=0, skew_base=0x7FFF_FFFF, skew_shift=0, samples=[
            (0, 0, -1000, 0),
            (LAT_LIFT, 0, 0, 0),
            (1_000_000, 0, 5, 0),
            (LAT_LIFT, 0, 100_000, 0),
        ]),
        1: dict(lat_base=("abs", 0xFFFF_FF00), lat_shift=2, skew_base=-(1 << 31), skew_shift=31, samples=[
            (0, 0, -1, 0),
            (5, 0, 0, 1),
            (LAT_LIFT, 0, 1000, 1),
            (2_000_000, 0, -100_000, 0),
        ]),
    },
    {
        0: dict(lat_base=("lift", LAT_LIFT), lat_shift=12, skew_base=-(1 << 31), skew_shift=26, samples=[
            (LAT_LIFT - 1, 0, -1, 31),
            (LAT_LIFT + 4095, 0, 0, 32),
            (LAT_LIFT + 4096, 1, 12345, 32),
            (LAT_LIFT + 258_047, 62, -16_000_000, 31),
            (LAT_LIFT + 258_048, 63, 100_000, 32),
            (LAT_LIFT + 1_000_000, 63, -5, 31),
        ]),
        1: dict(lat_base=("lift", LAT_LIFT), lat_shift=1, skew_base=-16, skew_shift=0, samples=[
            (LAT_LIFT - 2, 0, -17, 0),
            (LAT_LIFT - 1, 0, -16, 0),
            (LAT_LIFT, 0, -15, 1),
            (LAT_LIFT + 1, 0, -1, 15),
            (LAT_LIFT + 2, 1, 0, 16),
            (LAT_LIFT + 3, 1, 46, 62),
            (LAT_LIFT + 125, 62, 47, 63),
            (LAT_LIFT + 126, 63, 48, 63),
            (LAT_LIFT + 127, 63, 100_000, 63),
        ]),
    },
]


@cocotb.test()
async def test_bin_edges_both_feeds(dut):
    """Samples on both sides of bin edges, on the underflow and overflow bins, and against bases at both ends of
    the 32-bit range, on both feeds with different settings. A snapshot with the histograms disabled comes first
    and must dump empty banks. The last dump holds latency samples alone, skew samples alone and pairs won by
    line B."""
    probe = HistProbe(dut, 61)
    bench = probe.bench
    await probe.start(120_000)

    # calibration pair with enable low, then an empty dump
    await probe.calibrate()
    for feed in range(2):
        await probe.check_status(feed, False, "after the calibration pair")
        await probe.snapshot(feed, "taken")
    await probe.wait_dumps()

    for number, phase in enumerate(EDGE_PHASES):
        for feed, setting in phase.items():
            kind, value = setting["lat_base"]
            lat_base = probe.latency_floor[feed] + value if kind == "lift" else value
            await probe.configure(feed, lat_base, setting["lat_shift"], setting["skew_base"], setting["skew_shift"])
            # the table's bins must be the ones the histogram section gives
            for lift, lat_bin, skew, skew_bin in setting["samples"]:
                latency = probe.latency_floor[feed] + lift
                got = (spec_bin(latency, lat_base, setting["lat_shift"], False),
                       spec_bin(skew, setting["skew_base"], setting["skew_shift"], True))
                if got != (lat_bin, skew_bin):
                    probe.problem(f"test table: phase {number} feed {feed} sample {lift}/{skew} bins {got}, "
                                  f"table {lat_bin}/{skew_bin}")
        rounds = max(len(setting["samples"]) for setting in phase.values())
        for index in range(rounds):
            values = {feed: setting["samples"][index][0::2] for feed, setting in phase.items()
                      if index < len(setting["samples"])}
            await probe.pairs(values)
        await probe.settle()
        for feed in range(2):
            await probe.check_status(feed, False, f"end of phase {number}")
            await probe.snapshot(feed, "taken")
        await probe.wait_dumps()
        for feed in range(2):
            await probe.check_status(feed, False, f"after the dump of phase {number}")

    # latency alone (line A alone, aged out), skew alone (no winner) and B as the winner
    for feed in range(2):
        await probe.configure(feed, probe.latency_floor[feed] + LAT_LIFT, 6, -64, 2)
    for values, winner in (((LAT_LIFT + 100, 30), None), ((LAT_LIFT, -70), None), ((LAT_LIFT + 5000, 200), None),
                           ((LAT_LIFT + 64, None), "A"), ((LAT_LIFT + 640, None), "A"),
                           ((LAT_LIFT + 128, 12), "B"), ((LAT_LIFT - 1, -3), "B")):
        await probe.pairs({0: values, 1: values}, winners={0: winner, 1: winner})
    await probe.settle()
    await bench.drain_matchers()
    for feed in range(2):
        await probe.check_status(feed, False, "after the age-out")
        await probe.snapshot(feed, "taken")
    await probe.wait_dumps()

    out, _ = await conclude(bench, drain=False)
    probe.check_samples(out)
    probe.check_dumps()
    probe.finish()


def random_values(rng, count):
    values = []
    for _ in range(count):
        lift = rng.randint(LAT_LIFT - 3000, LAT_LIFT + 70_000)
        values.append((lift, rng.randint(-60_000, min(lift, 70_000))))
    return values


@cocotb.test()
async def test_held_dump_pending_and_merged(dut):
    """With the ring stopped a dump cannot leave, so a snapshot keeps its unit busy while samples go on into the
    other bank. A second request waits, two more merge into it, and feed 0 is disabled for a while. Once the ring
    runs, both dumps leave, the waiting snapshot is taken, and the banks are reused from empty. Counters and STATUS
    are read at every step and while samples are counted."""
    probe = HistProbe(dut, 62)
    bench = probe.bench
    rng = probe.rng
    await probe.start(150_000, ring_enabled=False)
    await probe.calibrate()
    await probe.configure(0, probe.latency_floor[0] + LAT_LIFT, 10, -8192, 10)
    await probe.configure(1, probe.latency_floor[1] + LAT_LIFT - 1000, 11, -20_000, 11)

    async def burst(count):
        for lifts in zip(random_values(rng, count), random_values(rng, count)):
            await probe.pairs(dict(enumerate(lifts)), winners={feed: rng.choice("AB") for feed in range(2)})
        await probe.settle()

    # bank 0, then a snapshot whose dump is held
    await burst(6)
    for feed in range(2):
        await probe.snapshot(feed, "taken")
    await bench.wait_cycles(20)
    for feed in range(2):
        await probe.check_status(feed, True, "dump held")

    # bank 1 while the dump waits, with the sample counters read as they move
    reads = []

    async def watch():
        for _ in range(30):
            reads.append(await bench.read(probe.reg(1, "CNT_LAT_SAMPLES")))
            await bench.wait_cycles(7)

    before = probe.lat_samples[1]
    watcher = cocotb.start_soon(watch())
    await burst(6)
    await watcher
    if reads != sorted(reads) or reads[0] < before or reads[-1] > probe.lat_samples[1]:
        probe.problem(f"histogram 1 CNT_LAT_SAMPLES read {reads} while counting from {before} to "
                      f"{probe.lat_samples[1]}")
    if len(set(reads)) < 3:
        probe.problem(f"test set-up: the counter reads {reads} saw too few samples go by")

    # a waiting snapshot and two merged requests
    for feed in range(2):
        await probe.snapshot(feed, "pending")
        await probe.check_status(feed, True, "snapshot waiting")
        await probe.snapshot(feed, "merged")
        await probe.snapshot(feed, "merged")
        await probe.check_status(feed, True, "two requests merged")

    # feed 0 disabled: its samples are not counted, feed 1 goes on into the waiting bank
    await probe.set_enable(0, False)
    await burst(4)
    for feed in range(2):
        await probe.check_status(feed, True, "feed 0 disabled")
    await probe.set_enable(0, True)

    # the ring runs: the held dump leaves, the waiting snapshot is taken and dumped
    await bench.write("LH_DMA_CTRL", 1)
    for feed in range(2):
        probe.take_pending(feed)
    await probe.wait_dumps()
    for feed in range(2):
        await probe.check_status(feed, False, "both dumps out")

    # bank 0 again, which the first dump must have left empty, then bank 1 with nothing in it
    await burst(5)
    for feed in range(2):
        await probe.snapshot(feed, "taken")
    await probe.wait_dumps()
    for feed in range(2):
        await probe.snapshot(feed, "taken")
    await probe.wait_dumps()
    for feed in range(2):
        await probe.check_status(feed, False, "end")

    out, counts = await conclude(bench, drain=False, allow_lost=True)
    probe.check_samples(out)
    probe.check_dumps()
    # the pair records of the stopped ring are counted lost, the histogram records never
    for feed in range(2):
        stopped = 1 + 6 + 6 + 4
        if counts["lost"][feed] != stopped or counts["lost"][r.SRC_HIST0 + feed]:
            probe.problem(f"feed {feed}: CNT_LOST {counts['lost'][feed]} (expected {stopped}), histogram "
                          f"{counts['lost'][r.SRC_HIST0 + feed]}")
    probe.finish()
