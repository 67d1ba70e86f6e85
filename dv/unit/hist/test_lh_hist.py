"""Unit tests of lh_hist against the cycle model in hist_model.py."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from hist_model import (
    BINS,
    BINS_PER_REC,
    RECS_PER_HIST,
    REC_HIST_BINS,
    REC_HIST_HDR,
    SRC_HIST0,
    HistModel,
    Inputs,
    Status,
    bin_of,
    decode_bins,
    decode_header,
)

NARROW_CNT_W = 5
UNITS = ("wide", "narrow")
NS_PER_SEC = 1_000_000_000
NS_PER_CYCLE = 3
TEST_TIMEOUT_US = 2000


def seed_for(offset):
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + offset


def signal_int(signal, what):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{what} is not a known value: {signal.value}") from error


def decode_status(word):
    return Status(
        evt_done=word & 1,
        cnt_skew_samples=(word >> 1) & 0xFFFF_FFFF,
        cnt_lat_samples=(word >> 33) & 0xFFFF_FFFF,
        cnt_merged=(word >> 65) & 0xFFFF_FFFF,
        cnt_snapshots=(word >> 97) & 0xFFFF_FFFF,
        skew_sat=(word >> 129) & 1,
        lat_sat=(word >> 130) & 1,
        active_bank=(word >> 131) & 1,
        snap_pending=(word >> 132) & 1,
        dump_busy=(word >> 133) & 1,
    )


class Bench:
    """Drives both units every cycle, steps their models and compares every output."""

    def __init__(self, dut):
        self.dut = dut
        self.inp = Inputs()
        self.models = {
            "wide": HistModel(cnt_w=40, source=SRC_HIST0),
            "narrow": HistModel(cnt_w=NARROW_CNT_W, source=SRC_HIST0 + 1),
        }
        self.ready = {"wide": 1, "narrow": 1}
        self.records = {name: [] for name in UNITS}
        self.outputs = {}
        self.lat_sent = 0
        self.skew_sent = 0
        self.requests = 0
        self.cycle_count = 0
        self.second_cycles = None
        self.until_second = 0

    # Time bus

    def advance_tod(self):
        inp = self.inp
        inp.tod_sec_edge = 0
        if self.second_cycles is not None:
            self.until_second -= 1
            if self.until_second <= 0:
                self.until_second = self.second_cycles
                inp.tod_sec += 1
                inp.tod_ns = 0
                inp.tod_sec_edge = 1
                return
        inp.tod_ns += NS_PER_CYCLE
        if inp.tod_ns >= NS_PER_SEC:
            inp.tod_ns -= NS_PER_SEC
            inp.tod_sec += 1
            inp.tod_sec_edge = 1

    # Pin access

    def drive(self):
        inp, dut = self.inp, self.dut
        dut.i_rst_n.value = inp.rst_n
        dut.tod.value = (
            (inp.tod_sec << 54)
            | (inp.tod_ns << 22)
            | (inp.tod_subns << 6)
            | (inp.tod_epoch << 2)
            | (inp.tod_sec_edge << 1)
            | inp.tod_stepped
        )
        dut.cfg.value = (
            (inp.enable << 83)
            | (inp.snap_req << 82)
            | (inp.snap_period << 74)
            | ((inp.lat_base & 0xFFFF_FFFF) << 42)
            | (inp.lat_shift << 37)
            | ((inp.skew_base & 0xFFFF_FFFF) << 5)
            | inp.skew_shift
        )
        dut.smp_valid.value = inp.smp_valid
        dut.smp.value = (
            (inp.lat_valid << 65)
            | ((inp.latency & 0xFFFF_FFFF) << 33)
            | (inp.skew_valid << 32)
            | (inp.skew & 0xFFFF_FFFF)
        )
        dut.wide_rec_ready.value = self.ready["wide"]
        dut.narrow_rec_ready.value = self.ready["narrow"]

    def check(self):
        dut = self.dut
        for name in UNITS:
            model = self.models[name]
            valid = signal_int(getattr(dut, f"{name}_rec_valid"), f"{name} o_rec_valid")
            status = decode_status(signal_int(getattr(dut, f"{name}_sts"), f"{name} o_sts"))
            expected = model.status()
            assert valid == model.out_valid, (
                f"cycle {self.cycle_count} {name}: o_rec_valid {valid}, model {model.out_valid}"
            )
            assert status == expected, f"cycle {self.cycle_count} {name}: status {status}, model {expected}"
            rec = None
            if valid:
                rec = signal_int(getattr(dut, f"{name}_rec"), f"{name} o_rec")
                assert rec == model.out_rec, (
                    f"cycle {self.cycle_count} {name}: record {rec:064x}, model {model.out_rec:064x}"
                )
            self.outputs[name] = (valid, rec, status)

    async def cycle(self):
        """One clock cycle: compare this cycle's outputs, apply this cycle's inputs, step the models."""
        await FallingEdge(self.dut.i_clk)
        if self.cycle_count:
            self.check()
        else:
            for name in UNITS:
                self.outputs[name] = (0, None, Status())
        inp = self.inp
        self.drive()
        if inp.rst_n:
            taken = inp.smp_valid and inp.enable
            self.lat_sent += int(bool(taken and inp.lat_valid))
            self.skew_sent += int(bool(taken and inp.skew_valid))
            self.requests += inp.snap_req
        for name in UNITS:
            valid, rec, _ = self.outputs[name]
            if inp.rst_n and valid and self.ready[name]:
                self.records[name].append(rec)
            inp.rec_ready = self.ready[name]
            self.models[name].step(inp)
        inp.snap_req = 0
        self.advance_tod()
        self.cycle_count += 1

    # Sequences

    async def reset(self, cycles=5):
        self.inp.rst_n = 0
        for _ in range(cycles):
            await self.cycle()
        self.inp.rst_n = 1
        self.lat_sent = 0
        self.skew_sent = 0
        self.requests = 0
        for name in UNITS:
            self.records[name].clear()

    def status(self, name):
        return self.outputs[name][2]

    def random_sample(self, rng, p_valid=0.8):
        inp = self.inp
        inp.smp_valid = int(rng.random() < p_valid)
        inp.lat_valid = int(rng.random() < 0.85)
        inp.skew_valid = int(rng.random() < 0.6)
        choice = rng.random()
        if choice < 0.05:
            inp.latency = rng.choice([0, 0xFFFF_FFFF, inp.lat_base, inp.lat_base - 1])
        else:
            inp.latency = rng.randrange(0, 70 << 8)
        choice = rng.random()
        if choice < 0.05:
            inp.skew = rng.choice([-(1 << 31), (1 << 31) - 1, 0, inp.skew_base])
        else:
            inp.skew = rng.randrange(-40 << 8, 240 << 8)
        inp.latency &= 0xFFFF_FFFF
        inp.skew &= 0xFFFF_FFFF

    def idle_samples(self):
        self.inp.smp_valid = 0

    async def wait_idle(self, limit=20000):
        """Accept every record and run until both units have no dump running and none pending."""
        for name in UNITS:
            self.ready[name] = 1
        for _ in range(limit):
            await self.cycle()
            if all(
                not self.status(name).dump_busy and not self.status(name).snap_pending for name in UNITS
            ):
                return
        raise AssertionError("units did not go idle")

    async def flush(self):
        """Stop samples, let every unit go idle, and dump what is left in the active banks."""
        self.idle_samples()
        await self.wait_idle()
        self.inp.snap_req = 1
        await self.cycle()
        await self.wait_idle()

    def check_dumps(self, name):
        """Independent checks on every collected dump: sequence, totals against samples sent, bin sums."""
        records = self.records[name]
        per_dump = 1 + 2 * RECS_PER_HIST
        assert len(records) % per_dump == 0, f"{name}: {len(records)} records is not whole dumps"
        lat_total = skew_total = 0
        headers = []
        source = SRC_HIST0 + UNITS.index(name)
        for start in range(0, len(records), per_dump):
            header = decode_header(records[start])
            assert header["rtype"] == REC_HIST_HDR and header["source"] == source, f"{name}: bad header {header}"
            lat_bins, skew_bins = [], []
            for index in range(2 * RECS_PER_HIST):
                fields = decode_bins(records[start + 1 + index])
                skew = index >= RECS_PER_HIST
                group = index % RECS_PER_HIST
                assert fields["rtype"] == REC_HIST_BINS and fields["source"] == source, f"{name}: bad {fields}"
                assert fields["skew_hist"] == int(skew) and fields["first_bin"] == group * BINS_PER_REC
                counts = fields["counts"][: min(BINS_PER_REC, BINS - group * BINS_PER_REC)]
                assert all(count == 0 for count in fields["counts"][len(counts):])
                (skew_bins if skew else lat_bins).extend(counts)
            if name == "wide":
                assert sum(lat_bins) == header["lat_total"], f"wide: latency bins {sum(lat_bins)} vs {header}"
                assert sum(skew_bins) == header["skew_total"], f"wide: skew bins {sum(skew_bins)} vs {header}"
            lat_total += header["lat_total"]
            skew_total += header["skew_total"]
            headers.append(header)
        assert lat_total == self.lat_sent, f"{name}: latency totals {lat_total}, sent {self.lat_sent}"
        assert skew_total == self.skew_sent, f"{name}: skew totals {skew_total}, sent {self.skew_sent}"
        return headers


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_random_traffic(dut):
    """Random samples every cycle, random backpressure, random snapshot requests."""
    rng = random.Random(seed_for(1))
    bench = await start(dut)
    for _ in range(8000):
        bench.random_sample(rng)
        bench.inp.snap_req = int(rng.random() < 0.01)
        for name in UNITS:
            bench.ready[name] = int(rng.random() < 0.6)
        await bench.cycle()
    await bench.flush()
    for name in UNITS:
        headers = bench.check_dumps(name)
        merged = sum(header["merged"] for header in headers)
        assert len(headers) + merged == bench.requests, f"{name}: {len(headers)} + {merged} != {bench.requests}"
        assert len(headers) > 10


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_swap_under_traffic(dut):
    """A sample in every cycle and a snapshot as soon as each dump ends, so traffic runs through every swap."""
    rng = random.Random(seed_for(2))
    bench = await start(dut)
    for index in range(6000):
        bench.random_sample(rng, p_valid=1.0)
        bench.inp.lat_valid = 1
        bench.inp.skew_valid = 1
        bench.inp.snap_req = int(not any(bench.status(name).dump_busy for name in UNITS) or rng.random() < 0.02)
        for name in UNITS:
            bench.ready[name] = 1 if index < 3000 else int(rng.random() < 0.5)
        await bench.cycle()
    await bench.flush()
    for name in UNITS:
        headers = bench.check_dumps(name)
        assert len(headers) > 50
        assert [header["snap_index"] for header in headers] == list(range(len(headers)))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_merge_during_dump(dut):
    """Requests during a stalled dump: one is held, later ones merge into it."""
    bench = await start(dut)
    rng = random.Random(seed_for(3))
    for name in UNITS:
        bench.ready[name] = 0
    for _ in range(50):
        bench.random_sample(rng)
        await bench.cycle()
    bench.inp.snap_req = 1
    await bench.cycle()
    for _ in range(20):
        bench.random_sample(rng)
        await bench.cycle()
    for gap in (1, 0, 3, 1):
        bench.inp.snap_req = 1
        await bench.cycle()
        for _ in range(gap):
            await bench.cycle()
    for name in UNITS:
        status = bench.status(name)
        assert status.dump_busy and status.snap_pending and status.cnt_merged == 3, f"{name}: {status}"
    for name in UNITS:
        bench.ready[name] = 1
    await bench.wait_idle()
    await bench.flush()
    for name in UNITS:
        headers = bench.check_dumps(name)
        assert [header["merged"] for header in headers] == [0, 3, 0], f"{name}: {headers}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_periodic_snapshots(dut):
    """Periodic snapshots at second boundaries, with the period changed and a register request on a boundary."""
    rng = random.Random(seed_for(4))
    bench = await start(dut)
    bench.second_cycles = 200
    bench.until_second = 37
    headers_seen = {name: 0 for name in UNITS}

    async def run(cycles):
        for _ in range(cycles):
            bench.random_sample(rng)
            for name in UNITS:
                bench.ready[name] = int(rng.random() < 0.7)
            await bench.cycle()

    bench.inp.snap_period = 1
    await run(1000)
    bench.inp.snap_period = 3
    await run(1400)
    bench.inp.snap_period = 0
    await run(600)
    for name in UNITS:
        headers_seen[name] = bench.status(name).cnt_snapshots
    await run(600)
    for name in UNITS:
        assert bench.status(name).cnt_snapshots == headers_seen[name], f"{name}: snapshot with period 0"
    bench.inp.snap_period = 2
    await run(1200)
    bench.inp.snap_period = 1
    while not bench.inp.tod_sec_edge:
        await run(1)
    await run(1)
    bench.inp.snap_req = 1
    await run(1)
    await run(300)
    bench.inp.snap_period = 0
    await bench.flush()
    for name in UNITS:
        headers = bench.check_dumps(name)
        periodic = [header for header in headers if header["ns"] == 0]
        assert len(periodic) >= 8, f"{name}: {len(periodic)} periodic snapshots"
        assert any(header["merged"] == 1 and header["ns"] == 0 for header in headers), f"{name}: no merged request"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_saturation(dut):
    """The narrow unit saturates a bin, sets the sticky flag and still counts exact totals."""
    bench = await start(dut)
    inp = bench.inp
    inp.smp_valid = 1
    inp.lat_valid = 1
    inp.skew_valid = 1
    for index in range(100):
        inp.latency = (5 << 8) + index
        inp.skew = ((7 * 4 - 32) << 8) + index
        await bench.cycle()
    inp.latency = 20 << 8
    inp.skew = 0
    inp.skew_valid = 0
    for _ in range(10):
        await bench.cycle()
    bench.idle_samples()
    for _ in range(6):
        await bench.cycle()
    assert bench.status("narrow").lat_sat and bench.status("narrow").skew_sat
    assert not bench.status("wide").lat_sat and not bench.status("wide").skew_sat
    inp.snap_req = 1
    await bench.cycle()
    await bench.cycle()
    assert not bench.status("narrow").lat_sat, "saturation flag did not move with its bank"
    await bench.wait_idle()

    inp.smp_valid = 1
    inp.skew_valid = 1
    for _ in range(20):
        await bench.cycle()
    await bench.flush()
    headers = {name: bench.check_dumps(name) for name in UNITS}
    first = decode_bins(bench.records["narrow"][1])
    assert first["counts"][5] == (1 << NARROW_CNT_W) - 1
    assert headers["narrow"][0]["lat_sat"] and headers["narrow"][0]["skew_sat"]
    assert headers["narrow"][0]["lat_total"] == 110 and headers["narrow"][0]["skew_total"] == 100
    assert not headers["narrow"][1]["lat_sat"] and not headers["narrow"][1]["skew_sat"]
    assert not headers["wide"][0]["lat_sat"]
    assert decode_bins(bench.records["wide"][1])["counts"][5] == 100


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_dump(dut):
    """Reset during a stalled dump with traffic running, then a sample and a request in the first cycle after."""
    rng = random.Random(seed_for(6))
    bench = await start(dut)
    for _ in range(300):
        bench.random_sample(rng)
        await bench.cycle()
    bench.inp.snap_req = 1
    await bench.cycle()
    for index in range(40):
        bench.random_sample(rng)
        for name in UNITS:
            bench.ready[name] = int(index % 3 == 0)
        await bench.cycle()
    assert all(bench.status(name).dump_busy for name in UNITS)
    bench.inp.rst_n = 0
    for _ in range(3):
        bench.random_sample(rng)
        bench.inp.snap_req = 1
        await bench.cycle()
    for name in UNITS:
        assert not bench.outputs[name][0], f"{name}: record offered after reset"
    bench.inp.rst_n = 1
    bench.lat_sent = bench.skew_sent = bench.requests = 0
    for name in UNITS:
        bench.records[name].clear()
        bench.ready[name] = 1
    bench.inp.smp_valid = 1
    bench.inp.lat_valid = 1
    bench.inp.skew_valid = 1
    bench.inp.snap_req = 1
    await bench.cycle()
    for _ in range(200):
        bench.random_sample(rng)
        await bench.cycle()
    await bench.flush()
    for name in UNITS:
        headers = bench.check_dumps(name)
        assert headers[0]["lat_total"] == 1 and headers[0]["snap_index"] == 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_long_stall(dut):
    """The record writer holds ready low for a long time while samples and requests keep coming."""
    rng = random.Random(seed_for(7))
    bench = await start(dut)
    bench.second_cycles = 500
    bench.until_second = 100
    bench.inp.snap_period = 1
    for index in range(6000):
        bench.random_sample(rng, p_valid=0.95)
        bench.inp.snap_req = int(rng.random() < 0.003)
        stalled = 100 < index < 5000
        for name in UNITS:
            bench.ready[name] = 0 if stalled else int(rng.random() < 0.8)
        await bench.cycle()
    bench.inp.snap_period = 0
    await bench.flush()
    for name in UNITS:
        bench.check_dumps(name)
        assert bench.status(name).cnt_merged > 5


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_enable_and_config(dut):
    """Enable toggling and random bases and shifts, with edge values of every bin."""
    rng = random.Random(seed_for(8))
    bench = await start(dut)
    inp = bench.inp
    for _ in range(12):
        inp.lat_base = rng.choice([0, 1, 0x7FFF_FFFF, 0xFFFF_FF00, rng.randrange(1 << 32)])
        inp.lat_shift = rng.choice([0, 1, 8, 26, 31, rng.randrange(32)])
        inp.skew_base = rng.choice([-(1 << 31), -1, 0, (1 << 31) - 1, rng.randrange(-(1 << 31), 1 << 31)])
        inp.skew_base &= 0xFFFF_FFFF
        inp.skew_shift = rng.choice([0, 1, 10, 31, rng.randrange(32)])
        for _ in range(300):
            inp.enable = int(rng.random() < 0.8)
            inp.smp_valid = 1
            inp.lat_valid = int(rng.random() < 0.9)
            inp.skew_valid = int(rng.random() < 0.9)
            edge = rng.randrange(BINS + 1)
            inp.latency = (inp.lat_base + (edge << inp.lat_shift) + rng.choice([-1, 0, 1])) & 0xFFFF_FFFF
            skew_base = inp.skew_base - (1 << 32) if inp.skew_base >> 31 else inp.skew_base
            skew = skew_base + (edge << inp.skew_shift) + rng.choice([-1, 0, 1])
            inp.skew = min(max(skew, -(1 << 31)), (1 << 31) - 1) & 0xFFFF_FFFF
            if rng.random() < 0.1:
                inp.latency = rng.randrange(1 << 32)
                inp.skew = rng.randrange(1 << 32)
            for name in UNITS:
                bench.ready[name] = int(rng.random() < 0.7)
            await bench.cycle()
        inp.enable = 0
        inp.snap_req = 1
        inp.smp_valid = 1
        await bench.cycle()
        await bench.wait_idle()
        inp.enable = 1
    await bench.flush()
    for name in UNITS:
        headers = bench.check_dumps(name)
        assert len(headers) == 13


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_bin_map_reference(dut):
    """A check of the model's bin map against a few worked examples from the specification."""
    assert bin_of(0, 0, 8, False) == 0
    assert bin_of((63 << 8) + 255, 0, 8, False) == 63
    assert bin_of(64 << 8, 0, 8, False) == 63
    assert bin_of(5, 6, 0, False) == 0
    assert bin_of(0xFFFF_FFFF, 0, 31, False) == 1
    assert bin_of((-28 * 256 - 1) & 0xFFFF_FFFF, (-8192) & 0xFFFF_FFFF, 10, True) == 0
    assert bin_of((-28 * 256) & 0xFFFF_FFFF, (-8192) & 0xFFFF_FFFF, 10, True) == 1
    assert bin_of(220 * 256, (-8192) & 0xFFFF_FFFF, 10, True) == 63
    assert bin_of(220 * 256 - 1, (-8192) & 0xFFFF_FFFF, 10, True) == 62
    assert bin_of(0x7FFF_FFFF, 0x8000_0000, 31, True) == 1
    bench = await start(dut)
    inp = bench.inp
    inp.smp_valid = 1
    inp.lat_valid = 1
    inp.skew_valid = 1
    inp.latency = 3 << 8
    inp.skew = (-28 * 256) & 0xFFFF_FFFF
    await bench.cycle()
    bench.idle_samples()
    await bench.flush()
    records = bench.records["wide"]
    assert decode_bins(records[1])["counts"][3] == 1
    assert decode_bins(records[1 + RECS_PER_HIST])["counts"][1] == 1


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_short_reset_snapshot_time(dut):
    """One-cycle resets while the bus runs, each followed by a snapshot in the first or second cycle after it.

    The bus is either reset with the unit, as at the top level, or keeps running through the reset. A snapshot in
    the first cycle after reset must carry time 0 in epoch 0, never the time from before the reset, and one in the
    second cycle takes the bus of the first.
    """
    rng = random.Random(seed_for(9))
    bench = await start(dut)
    inp = bench.inp
    for bus_reset, delay in ((True, 0), (False, 0), (True, 1), (False, 1)):
        inp.tod_sec = rng.randrange(1000, 1 << 40)
        inp.tod_ns = rng.randrange(NS_PER_SEC - 1_000_000)
        inp.tod_subns = rng.randrange(1 << 16)
        inp.tod_epoch = rng.randrange(1, 16)
        for _ in range(50):
            bench.random_sample(rng)
            await bench.cycle()
        await bench.wait_idle()
        inp.rst_n = 0
        bench.random_sample(rng)
        before = (inp.tod_sec, inp.tod_ns, inp.tod_subns, inp.tod_epoch)
        await bench.cycle()
        inp.rst_n = 1
        bench.lat_sent = bench.skew_sent = bench.requests = 0
        for name in UNITS:
            bench.records[name].clear()
        if bus_reset:
            inp.tod_sec = inp.tod_ns = inp.tod_subns = inp.tod_epoch = 0
        first_bus = (inp.tod_sec, inp.tod_ns, inp.tod_subns, inp.tod_epoch)
        for cycle in range(delay + 1):
            bench.random_sample(rng)
            inp.snap_req = int(cycle == delay)
            await bench.cycle()
        bench.idle_samples()
        await bench.wait_idle()
        expected = first_bus if delay else (0, 0, 0, 0)
        for name in UNITS:
            headers = bench.check_dumps(name)
            assert len(headers) == 1 and headers[0]["snap_index"] == 0, f"{name}: dumps {headers}"
            taken = tuple(headers[0][field] for field in ("sec", "ns", "subns", "epoch"))
            assert taken == expected, (
                f"{name}: snapshot {delay + 1} cycles after reset took {taken}, expected {expected}, "
                f"bus before reset {before}"
            )
