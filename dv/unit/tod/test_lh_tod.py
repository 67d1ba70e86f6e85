"""Unit tests of lh_tod against the cycle model, checked in every cycle."""

import os
import random
from dataclasses import fields

import cocotb
from cocotb.triggers import FallingEdge

from tod_model import (ADDEND_MAX_RESET, ADDEND_MIN_RESET, ADDEND_NOMINAL, FRAC_ONE, NS_PER_SEC, SUBNS_ONE, Cfg,
                       TodModel, sext, ts_to_units)

# Fixed seed unless the run gives one
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

CFG_SIGNALS = {
    "addend": 40, "addend_wr": 1, "addend_min": 40, "addend_max": 40, "clamp_wr": 1,
    "step_sec": 48, "step_ns": 32, "step_subns": 16, "step_wr": 1,
    "set_sec": 48, "set_ns": 32, "set_subns": 16, "set_wr": 1,
    "slew_amt": 64, "slew_wr": 1, "slew_rate": 32,
    "utc_pending": 16, "utc_apply_sec": 48, "utc_wr": 1, "snap_req": 1,
}

SERVO_SIGNALS = {
    "own": 1, "addend_wr": 1, "addend": 40, "step_wr": 1, "step_sec": 48, "step_ns": 32, "step_subns": 16,
}

OUT_SIGNALS = {
    "sec": "tod_sec", "ns": "tod_ns", "subns": "tod_subns", "epoch": "tod_epoch",
    "sec_edge": "tod_sec_edge", "stepped": "tod_stepped", "addend": "sts_addend",
    "utc_offset": "sts_utc_offset", "utc_sec": "sts_utc_sec", "utc_pending": "sts_utc_pending",
    "slew_active": "sts_slew_active", "slew_remain": "sts_slew_remain",
    "snap_sec": "sts_snap_sec", "snap_ns": "sts_snap_ns", "snap_subns": "sts_snap_subns",
    "snap_epoch": "sts_snap_epoch", "snap_utc_sec": "sts_snap_utc_sec", "snap_valid": "sts_snap_valid",
    "cnt_step": "sts_cnt_step", "cnt_set": "sts_cnt_set", "cnt_refused": "sts_cnt_refused",
    "cnt_clamp": "sts_cnt_clamp", "evt_refused": "sts_evt_refused", "evt_snap": "sts_evt_snap",
    "addend_min": "sts_addend_min", "addend_max": "sts_addend_max",
    "evt_servo_taken": "sts_evt_servo_taken", "evt_servo_refused": "sts_evt_servo_refused",
    "elapsed_count": "elapsed_count", "elapsed_mark_valid": "elapsed_mark_valid", "elapsed_mark": "elapsed_mark",
}
RATE_FIELDS = ("addend", "addend_wr", "addend_min", "addend_max", "clamp_wr", "srv_own", "srv_addend_wr",
               "srv_addend")
SIGNED_OUT = {"utc_offset": 16, "slew_remain": 64}


def ns_to_addend(value_ns):
    return round(value_ns * FRAC_ONE)


def split_step(amount_units):
    """Signed amount in 2^-16 ns to (sec signed, ns, subns)."""
    per_sec = NS_PER_SEC * SUBNS_ONE
    sec, rest = divmod(amount_units, per_sec)
    ns, subns = divmod(rest, SUBNS_ONE)
    return sec, ns, subns


class TodEnv:
    """Drives one cycle at a time on the falling edge and checks the cycle's outputs against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = None
        self.rate = 0
        self.own = 0
        self.checked = 0
        self.rate_only = None

    def drive(self, cfg):
        for name, width in CFG_SIGNALS.items():
            getattr(self.dut, "cfg_" + name).value = getattr(cfg, name) & ((1 << width) - 1)
        for name, width in SERVO_SIGNALS.items():
            getattr(self.dut, "srv_" + name).value = getattr(cfg, "srv_" + name) & ((1 << width) - 1)

    def read(self):
        values = {}
        for name, signal in OUT_SIGNALS.items():
            value = int(getattr(self.dut, signal).value)
            if name in SIGNED_OUT:
                value = sext(value, SIGNED_OUT[name])
            values[name] = value
        return values

    def check(self):
        got = self.read()
        expected = self.model.outputs()
        wrong = [(f.name, got[f.name], getattr(expected, f.name)) for f in fields(expected)
                 if got[f.name] != getattr(expected, f.name)]
        assert not wrong, f"cycle {self.model.cycle}: (field, rtl, model) {wrong}"
        self.checked += 1
        return got

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.drive(Cfg(slew_rate=self.rate, srv_own=self.own))
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.rate = 0
        self.own = 0
        self.model = TodModel()
        if self.rate_only is not None:
            self.rate_only = TodModel()

    def follow_rate_only(self):
        """From the next reset, also check the elapsed count against a model that sees the addend and clamp
        writes alone, so that no other command may move it."""
        self.rate_only = TodModel()

    async def tick(self, **pulses):
        """Check this cycle, apply its inputs and move to the next falling edge. Returns the checked outputs."""
        got = self.check()
        cfg = Cfg(slew_rate=self.rate, srv_own=self.own, **pulses)
        self.drive(cfg)
        self.model.advance(cfg)
        if self.rate_only is not None:
            assert got["elapsed_count"] == self.rate_only.elapsed_count, f"cycle {self.model.cycle}: count moved"
            self.rate_only.advance(Cfg(**{name: getattr(cfg, name) for name in RATE_FIELDS}))
        await FallingEdge(self.dut.clk)
        return got

    async def idle(self, cycles):
        outs = []
        for _ in range(cycles):
            outs.append(await self.tick())
        return outs

    async def set_time(self, sec, ns, subns=0):
        return await self.tick(set_wr=1, set_sec=sec, set_ns=ns, set_subns=subns)

    async def step(self, units):
        sec, ns, subns = split_step(units)
        return await self.tick(step_wr=1, step_sec=sec, step_ns=ns, step_subns=subns)

    async def servo_step(self, units, **pulses):
        sec, ns, subns = split_step(units)
        command = dict(srv_step_wr=1, srv_step_sec=sec, srv_step_ns=ns, srv_step_subns=subns)
        command.update(pulses)
        return await self.tick(**command)


async def start(dut):
    env = TodEnv(dut)
    dut.rst_n.value = 0
    env.drive(Cfg())
    await FallingEdge(dut.clk)
    await env.reset(6)
    return env


def bus_units(out):
    return ts_to_units(out["sec"], out["ns"], out["subns"])


@cocotb.test()
async def test_reset_and_count(dut):
    """Time 0 after reset, then 3.0 ns per cycle from the fifth cycle, with every status field at its reset value."""
    env = await start(dut)
    outs = await env.idle(2000)
    for cycle, out in enumerate(outs):
        expected_ns = 3 * max(cycle - 4, 0)
        assert (out["sec"], out["ns"], out["subns"]) == (0, expected_ns, 0), f"cycle {cycle}: {out}"
        assert out["epoch"] == 0 and out["stepped"] == 0 and out["sec_edge"] == 0
    first = outs[0]
    assert first["addend"] == ADDEND_NOMINAL
    assert first["utc_offset"] == 0 and first["slew_active"] == 0 and first["snap_valid"] == 0
    assert first["cnt_step"] == first["cnt_set"] == first["cnt_refused"] == first["cnt_clamp"] == 0


@cocotb.test()
async def test_rollover_every_addend(dut):
    """Second rollover under the minimum, nominal, maximum and random addends within the clamp."""
    rng = random.Random(SEED * 101 + 1)
    addends = [ADDEND_MIN_RESET, ADDEND_NOMINAL, ADDEND_MAX_RESET]
    addends += [rng.randint(ADDEND_MIN_RESET, ADDEND_MAX_RESET) for _ in range(4)]
    env = await start(dut)
    for index, addend in enumerate(addends):
        await env.tick(addend_wr=1, addend=addend)
        await env.idle(8)
        sec = 7 + index
        await env.set_time(sec, NS_PER_SEC - 300 - rng.randint(0, 40), rng.randint(0, 0xFFFF))
        outs = await env.idle(180)
        edges = [out for out in outs if out["sec_edge"]]
        assert len(edges) == 1, f"addend {addend:#x}: {len(edges)} rollovers"
        assert edges[0]["sec"] == sec + 1 and edges[0]["ns"] < 4
        assert outs[-1]["addend"] == addend
        # After the rollover the step per cycle is the addend, within one subns of truncation
        tail = [bus_units(out) for out in outs[-20:]]
        for before, after in zip(tail, tail[1:]):
            assert abs((after - before) - (addend >> 16)) <= 1
    assert env.model.cnt_clamp == 0


@cocotb.test()
async def test_negative_slew_across_rollover(dut):
    """A negative slew spread over the ns-to-second rollover, once within the rate and once held by the limit."""
    env = await start(dut)
    limit = ADDEND_NOMINAL >> 9

    async def run_slew(start_sec, start_ns, amount, rate, cycles):
        env.rate = rate
        await env.idle(4)
        await env.set_time(start_sec, start_ns)
        set_cycle = env.model.cycle - 1
        await env.idle(3)
        await env.tick(slew_wr=1, slew_amt=amount)
        outs = await env.idle(cycles)
        assert sum(out["sec_edge"] for out in outs) == 1
        assert outs[-1]["sec"] == start_sec + 1
        assert outs[-1]["slew_active"] == 0 and outs[-1]["slew_remain"] == 0
        # One active cycle per step, each step the rate or the limit, whichever is lower
        per_cycle = min(rate, limit)
        assert sum(out["slew_active"] for out in outs) == -(-(abs(amount) << 16) // per_cycle)
        # The bus is the set time plus one addend per cycle from the set's third cycle, plus the whole slew
        last_cycle = env.model.cycle - 1
        expected = ts_to_units(start_sec, start_ns, 0) * SUBNS_ONE + (last_cycle - set_cycle - 7) * ADDEND_NOMINAL
        assert bus_units(outs[-1]) == (expected + (amount << 16)) >> 16
        return outs

    # Rate below the limit: -16 ns at 2^-8 ns per cycle
    await run_slew(3, NS_PER_SEC - 6000, -16 * SUBNS_ONE, 0x0100_0000, 4400)

    # Rate above the limit: -20 ns held to c >> 9 per cycle
    outs = await run_slew(5, NS_PER_SEC - 5000, -20 * SUBNS_ONE, 0xFFFF_FFFF, 3700)
    # The first three cycles still show the set time
    steps = [bus_units(b) - bus_units(a) for a, b in zip(outs[2:], outs[3:])]
    assert min(steps) >= ((ADDEND_NOMINAL - limit) >> 16) - 1


@cocotb.test()
async def test_step_and_set_at_rollover(dut):
    """Steps and sets whose first bus cycle falls on or near the counted second rollover."""
    env = await start(dut)
    amounts = [1, -1, SUBNS_ONE, -5 * SUBNS_ONE, 500_000_000 * SUBNS_ONE, -(NS_PER_SEC * SUBNS_ONE) // 2,
               NS_PER_SEC * SUBNS_ONE, -NS_PER_SEC * SUBNS_ONE - 1]
    for amount in amounts:
        for delta in range(-6, 7):
            await env.set_time(10, NS_PER_SEC - 60)
            # The bus reaches the rollover 20 increments after the set shows; the step shows 7 cycles after its pulse
            await env.idle(19 + delta)
            await env.step(amount)
            outs = await env.idle(30)
            assert all(not (out["sec_edge"] and out["stepped"]) for out in outs)
            assert sum(out["stepped"] for out in outs) == 1
    # A set landing on the rollover
    for delta in range(-4, 5):
        await env.set_time(20, NS_PER_SEC - 45)
        await env.idle(16 + delta)
        await env.set_time(21, NS_PER_SEC - 3, 0x8000)
        outs = await env.idle(20)
        # A set shown after the counted rollover leaves that rollover on the bus as well
        assert sum(out["sec_edge"] for out in outs) == (1 if delta <= 0 else 2), f"delta {delta}"
        assert sum(out["stepped"] for out in outs) == 1
    assert env.model.cnt_refused == 0


@cocotb.test()
async def test_step_refused_below_zero(dut):
    """A step to below zero is refused and counted; a step to exactly zero is taken."""
    env = await start(dut)
    await env.idle(100)
    await env.step(-NS_PER_SEC * SUBNS_ONE)
    outs = await env.idle(10)
    assert [o["evt_refused"] for o in outs[:4]] == [0, 0, 1, 0]
    assert outs[-1]["cnt_refused"] == 1 and outs[-1]["cnt_step"] == 0
    assert all(o["stepped"] == 0 for o in outs)

    # One subns below zero
    bus = env.model.bus_units()
    await env.step(-bus - 1)
    outs = await env.idle(10)
    assert outs[-1]["cnt_refused"] == 2 and outs[-1]["cnt_step"] == 0

    # Exactly to zero against the bus of the pulse cycle
    bus = env.model.bus_units()
    await env.step(-bus)
    outs = await env.idle(10)
    assert outs[-1]["cnt_refused"] == 2 and outs[-1]["cnt_step"] == 1
    shown = [o for o in outs if o["stepped"]]
    assert len(shown) == 1 and bus_units(shown[0]) == 7 * 3 * SUBNS_ONE

    # Invalid ns fields, a command while busy, a step meeting a set
    await env.tick(step_wr=1, step_sec=0, step_ns=NS_PER_SEC, step_subns=0)
    await env.idle(8)
    await env.tick(set_wr=1, set_sec=1, set_ns=NS_PER_SEC + 5)
    await env.idle(8)
    assert env.model.cnt_refused == 4
    await env.step(SUBNS_ONE)
    await env.idle(2)
    await env.step(SUBNS_ONE)
    await env.idle(8)
    await env.tick(step_wr=1, step_ns=1, set_wr=1, set_sec=2)
    outs = await env.idle(10)
    assert outs[-1]["cnt_refused"] == 6 and outs[-1]["cnt_step"] == 2 and outs[-1]["cnt_set"] == 1


@cocotb.test()
async def test_addend_write_during_slew(dut):
    """Addend writes while a slew runs move its limit but not the slewed total."""
    env = await start(dut)

    # Held by the limit, which follows the addend
    env.rate = 0xFFFF_FFFF
    await env.idle(4)
    await env.tick(slew_wr=1, slew_amt=10 * SUBNS_ONE)
    await env.idle(500)
    await env.tick(addend_wr=1, addend=ns_to_addend(2.95))
    await env.idle(500)
    await env.tick(addend_wr=1, addend=ns_to_addend(3.05))
    outs = await env.idle(300)
    assert outs[-1]["slew_active"] == 1 and outs[-1]["slew_remain"] > 0

    # A new write of the other sign replaces what is left
    await env.tick(slew_wr=1, slew_amt=-3 * SUBNS_ONE)
    await env.idle(3)
    await env.tick(addend_wr=1, addend=ADDEND_MIN_RESET)
    outs = await env.idle(1200)
    assert outs[-1]["slew_active"] == 0

    # A rate just under the nominal limit, then an addend write that brings the limit below the rate
    env.rate = 0x0179_0000
    await env.tick(addend_wr=1, addend=ADDEND_NOMINAL)
    await env.idle(4)
    await env.tick(slew_wr=1, slew_amt=8 * SUBNS_ONE)
    await env.idle(600)
    await env.tick(addend_wr=1, addend=ADDEND_MIN_RESET)
    outs = await env.idle(1000)
    assert outs[-1]["slew_active"] == 0
    assert env.model.cnt_clamp == 0


@cocotb.test()
async def test_slew_amount_bytes(dut):
    """Slew amounts whose magnitude has runs of zero or one bytes, up to the most negative, each replaced
    by the next while it runs, and a small slew run to its end after every large one."""
    rng = random.Random(SEED * 101 + 12)
    env = await start(dut)
    amounts = [-(1 << 63), (1 << 63) - 1, -1, 1]
    for shift in range(8, 64, 8):
        for offset in (-1, 0, 1):
            amounts += [(1 << shift) + offset, -(1 << shift) - offset]
    amounts += [rng.randint(-(1 << 63), (1 << 63) - 1) for _ in range(8)]
    for _ in range(8):
        shift = rng.choice(range(8, 64, 8))
        amounts.append(-(rng.randint(1, min(255, 1 << (63 - shift))) << shift))
    for index, amount in enumerate(amounts):
        env.rate = rng.choice([0xFFFF_FFFF, rng.randint(1, 0x0100_0000)])
        await env.tick(slew_wr=1, slew_amt=amount)
        outs = await env.idle(12)
        if abs(amount) >= 1 << 16:
            assert outs[-1]["slew_active"] == 1
            assert (outs[-1]["slew_remain"] < 0) == (amount < 0)
        if index % 4 == 3:
            env.rate = 0xFFFF_FFFF
            await env.tick(slew_wr=1, slew_amt=-rng.randint(1, SUBNS_ONE))
            outs = await env.idle(300)
            assert outs[-1]["slew_active"] == 0
    assert env.checked > 12 * len(amounts)


@cocotb.test()
async def test_addend_outside_clamp(dut):
    """Addends above and below the range are clamped and counted; a new range re-clamps the requested addend."""
    env = await start(dut)
    await env.tick(addend_wr=1, addend=ns_to_addend(3.5))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ADDEND_MAX_RESET and outs[-1]["cnt_clamp"] == 1
    await env.tick(addend_wr=1, addend=ns_to_addend(2.0))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ADDEND_MIN_RESET and outs[-1]["cnt_clamp"] == 2
    await env.tick(addend_wr=1, addend=ns_to_addend(3.0001))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(3.0001) and outs[-1]["cnt_clamp"] == 2
    await env.tick(addend_wr=1, addend=ns_to_addend(2.0))
    await env.tick(clamp_wr=1, addend_min=ns_to_addend(3.2), addend_max=ns_to_addend(3.3))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(3.2) and outs[-1]["cnt_clamp"] == 4
    # A range with its minimum above its maximum gives the minimum for low values and the maximum for high ones
    await env.tick(clamp_wr=1, addend_min=ns_to_addend(3.1), addend_max=ns_to_addend(2.9))
    await env.tick(addend_wr=1, addend=ns_to_addend(4.0))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(2.9)
    await env.tick(clamp_wr=1, addend_min=0, addend_max=(1 << 40) - 1)
    await env.tick(addend_wr=1, addend=(1 << 40) - 1)
    await env.idle(40)
    await env.tick(addend_wr=1, addend=0)
    await env.idle(40)
    await env.tick(addend_wr=1, addend=1)
    await env.idle(40)


@cocotb.test()
async def test_utc_change_at_boundary(dut):
    """A pending UTC offset takes effect in the first bus cycle of its apply second."""
    env = await start(dut)
    await env.set_time(5, NS_PER_SEC - 200)
    await env.tick(utc_wr=1, utc_pending=37, utc_apply_sec=6)
    outs = await env.idle(120)
    before = [o for o in outs if o["sec"] == 5 and o["utc_pending"] == 1]
    after = [o for o in outs if o["sec"] == 6]
    assert before and after
    assert all(o["utc_offset"] == 0 and o["utc_sec"] == 5 for o in before)
    assert all(o["utc_offset"] == 37 and o["utc_sec"] == (6 - 37) % (1 << 48) for o in after)
    assert after[0]["sec_edge"] == 1 and after[0]["utc_pending"] == 0

    # An apply second already passed takes effect at once; a negative offset
    await env.tick(utc_wr=1, utc_pending=-2, utc_apply_sec=3)
    outs = await env.idle(4)
    assert [o["utc_offset"] for o in outs] == [37, -2, -2, -2]
    assert outs[-1]["utc_sec"] == outs[-1]["sec"] + 2

    # A second write replaces the pending one
    await env.set_time(8, NS_PER_SEC - 100)
    await env.tick(utc_wr=1, utc_pending=10, utc_apply_sec=9)
    await env.idle(3)
    await env.tick(utc_wr=1, utc_pending=11, utc_apply_sec=9)
    outs = await env.idle(80)
    assert [o["utc_offset"] for o in outs if o["sec"] == 9][0] == 11


@cocotb.test()
async def test_snapshot(dut):
    """A snapshot holds the bus, epoch and UTC seconds of the request cycle."""
    rng = random.Random(SEED * 101 + 2)
    env = await start(dut)
    await env.tick(utc_wr=1, utc_pending=37, utc_apply_sec=0)
    await env.set_time(100, 123)
    for _ in range(20):
        await env.idle(rng.randint(0, 30))
        if rng.random() < 0.3:
            await env.step(rng.randint(1, 10**6))
            await env.idle(rng.randint(0, 12))
        requested = await env.tick(snap_req=1)
        out = (await env.idle(1))[0]
        assert out["evt_snap"] == 1 and out["snap_valid"] == 1
        assert (out["snap_sec"], out["snap_ns"], out["snap_subns"]) == (
            requested["sec"], requested["ns"], requested["subns"])
        assert out["snap_epoch"] == requested["epoch"] and out["snap_utc_sec"] == requested["utc_sec"]


@cocotb.test()
async def test_reset_mid_operation(dut):
    """Reset while a slew, a step, a set and a UTC change are in flight, then a command in the first cycle after."""
    rng = random.Random(SEED * 101 + 3)
    env = await start(dut)
    for position in range(8):
        env.rate = 0x8000_0000
        await env.tick(addend_wr=1, addend=ns_to_addend(3.05))
        await env.tick(slew_wr=1, slew_amt=-500 * SUBNS_ONE)
        await env.tick(utc_wr=1, utc_pending=5, utc_apply_sec=1)
        await env.idle(rng.randint(0, 40))
        if position % 2:
            await env.set_time(2, 5)
        else:
            await env.step(3 * SUBNS_ONE)
        await env.idle(position)
        await env.reset(rng.randint(1, 3))
        # Cycle 0 after reset: a step or set in the very first cycle is taken
        if position % 2:
            out = await env.step(7 * SUBNS_ONE)
        else:
            out = await env.set_time(1, 2, 3)
        assert (out["sec"], out["ns"], out["subns"], out["epoch"]) == (0, 0, 0, 0)
        assert out["addend"] == ADDEND_NOMINAL and out["slew_active"] == 0 and out["utc_pending"] == 0
        outs = await env.idle(20)
        assert outs[-1]["cnt_step"] + outs[-1]["cnt_set"] == 1


@cocotb.test()
async def test_short_resets(dut):
    """Resets of exactly one and two cycles at random points after a set, an addend write, a slew, a UTC change,
    a step and a snapshot, so that some land inside the step pipeline. Every cycle after the reset is checked
    against a fresh model, starting with time 0 in epoch 0, and a command in the first cycle after is taken."""
    rng = random.Random(SEED * 101 + 5)
    env = await start(dut)
    for round_index in range(16):
        env.rate = rng.choice([0x0100_0000, 0x8000_0000, 0xFFFF_FFFF])
        await env.set_time(rng.randint(1, 1 << 40), rng.randint(0, NS_PER_SEC - 1), rng.randint(0, 0xFFFF))
        await env.idle(8)
        await env.tick(addend_wr=1, addend=rng.randint(ADDEND_MIN_RESET, ADDEND_MAX_RESET))
        await env.tick(slew_wr=1, slew_amt=rng.randint(-3000, 3000) * SUBNS_ONE)
        await env.tick(utc_wr=1, utc_pending=rng.randint(-40, 40), utc_apply_sec=rng.randint(0, 1 << 40))
        await env.idle(rng.randint(0, 12))
        await env.step(rng.randint(-10**6, 10**6) * SUBNS_ONE)
        await env.tick(snap_req=1)
        await env.idle(rng.randint(0, 7))
        await env.reset(1 + round_index % 2)
        command = round_index % 4
        if command == 0:
            out = await env.step(rng.randint(1, 10**6) * SUBNS_ONE)
        elif command == 1:
            out = await env.set_time(rng.randint(1, 1000), rng.randint(0, NS_PER_SEC - 1))
        elif command == 2:
            out = await env.tick(slew_wr=1, slew_amt=-rng.randint(1, 3000) * SUBNS_ONE)
        else:
            out = await env.tick(addend_wr=1, addend=ns_to_addend(3.01))
        assert (out["sec"], out["ns"], out["subns"], out["epoch"]) == (0, 0, 0, 0)
        assert out["snap_valid"] == 0 and out["utc_pending"] == 0 and out["slew_active"] == 0
        assert out["cnt_step"] == out["cnt_set"] == out["cnt_refused"] == out["cnt_clamp"] == 0
        outs = await env.idle(40)
        assert outs[-1]["cnt_step"] + outs[-1]["cnt_set"] == int(command < 2)
        assert bus_units(outs[-1]) > 0


@cocotb.test()
async def test_random_mix(dut):
    """Random commands, including ones that meet in the same cycles, checked cycle by cycle."""
    rng = random.Random(SEED * 101 + 4)
    env = await start(dut)
    for _ in range(40000):
        pulses = {}
        roll = rng.random()
        if roll < 0.02:
            pulses.update(addend_wr=1, addend=rng.randint(ADDEND_MIN_RESET - 2**28, ADDEND_MAX_RESET + 2**28))
        if rng.random() < 0.005:
            low = rng.randint(ns_to_addend(1.0), ns_to_addend(3.0))
            pulses.update(clamp_wr=1, addend_min=low, addend_max=low + rng.randint(0, ns_to_addend(2.0)))
        if rng.random() < 0.02:
            units = rng.choice([rng.randint(-10**6, 10**6), rng.randint(-2 * 10**14, 2 * 10**14)])
            sec, ns, subns = split_step(units)
            pulses.update(step_wr=1, step_sec=sec, step_ns=ns, step_subns=subns)
        if rng.random() < 0.005:
            pulses.update(set_wr=1, set_sec=rng.randint(0, 50), set_ns=rng.randint(NS_PER_SEC - 3000, NS_PER_SEC - 1),
                          set_subns=rng.randint(0, 0xFFFF))
        if rng.random() < 0.01:
            span = rng.choice([2 * SUBNS_ONE, 100 * SUBNS_ONE])
            pulses.update(slew_wr=1, slew_amt=rng.randint(-span, span))
        if rng.random() < 0.005:
            env.rate = rng.choice([rng.randint(0, 0x0200_0000), rng.randint(0, 0xFFFF_FFFF)])
        if rng.random() < 0.01:
            pulses.update(utc_wr=1, utc_pending=rng.randint(-40, 40), utc_apply_sec=rng.randint(0, 52))
        if rng.random() < 0.02:
            pulses.update(snap_req=1)
        await env.tick(**pulses)
    assert env.checked >= 40000
    dut._log.info("steps %d sets %d refused %d clamps %d", env.model.cnt_step, env.model.cnt_set,
                  env.model.cnt_refused, env.model.cnt_clamp)


@cocotb.test()
async def test_seconds_halves(dut):
    """Carries, borrows and sign checks where the seconds cross 2^24 and wrap at 2^48."""
    half = 1 << 24
    env = await start(dut)

    # Rollover into the upper half, with a UTC offset that carries up and one that borrows down
    await env.set_time(half - 1, NS_PER_SEC - 300)
    await env.idle(8)
    await env.tick(utc_wr=1, utc_pending=-20, utc_apply_sec=0)
    await env.idle(4)
    await env.tick(utc_wr=1, utc_pending=20, utc_apply_sec=half)
    outs = await env.idle(120)
    crossed = [o for o in outs if o["sec"] == half]
    assert crossed and crossed[0]["sec_edge"] == 1
    assert crossed[0]["utc_sec"] == half - 20
    assert [o for o in outs if o["sec"] == half - 1][0]["utc_sec"] == half + 19

    # Offset sums that carry through subns, ns and the low seconds half
    await env.tick(step_wr=1, step_sec=half - 1, step_ns=NS_PER_SEC - 1, step_subns=0xFFFF)
    await env.idle(8)
    await env.step(1)
    outs = await env.idle(8)
    assert env.model.cnt_step == 2 and outs[-1]["sec"] >= 2 * half

    # Steps to exactly zero and one subns below it, against a bus above 2^24 seconds
    bus = env.model.bus_units()
    await env.step(-bus - 1)
    await env.idle(8)
    bus = env.model.bus_units()
    await env.step(-bus)
    await env.idle(8)
    assert env.model.cnt_refused == 1 and env.model.cnt_step == 3
    await env.tick(step_wr=1, step_sec=-(half + 1), step_ns=0, step_subns=0)
    await env.idle(8)
    assert env.model.cnt_refused == 2

    # The seconds wrap at 2^48
    await env.set_time((1 << 48) - 1, NS_PER_SEC - 100)
    outs = await env.idle(60)
    assert outs[-1]["sec"] == 0

    # Random steps and sets around both boundaries
    rng = random.Random(SEED * 131 + 7)
    for _ in range(6000):
        pulses = {}
        if rng.random() < 0.03:
            units = rng.randint(-(4 * half) * NS_PER_SEC * SUBNS_ONE, (4 * half) * NS_PER_SEC * SUBNS_ONE)
            sec, ns, subns = split_step(units)
            pulses.update(step_wr=1, step_sec=sec, step_ns=ns, step_subns=subns)
        if rng.random() < 0.01:
            sec = rng.choice([half - 1, half, 2 * half - 1, (1 << 48) - 1, rng.randint(0, (1 << 48) - 1)])
            pulses.update(set_wr=1, set_sec=sec, set_ns=rng.randint(NS_PER_SEC - 400, NS_PER_SEC - 1),
                          set_subns=rng.randint(0, 0xFFFF))
        if rng.random() < 0.01:
            pulses.update(utc_wr=1, utc_pending=rng.randint(-(1 << 15), (1 << 15) - 1),
                          utc_apply_sec=rng.randint(0, (1 << 48) - 1))
        await env.tick(**pulses)


def servo_step_fields(units):
    sec, ns, subns = split_step(units)
    return dict(srv_step_wr=1, srv_step_sec=sec, srv_step_ns=ns, srv_step_subns=subns)


def reg_step_fields(units):
    sec, ns, subns = split_step(units)
    return dict(step_wr=1, step_sec=sec, step_ns=ns, step_subns=subns)


@cocotb.test()
async def test_servo_addend_ownership(dut):
    """Servo addend writes count only while own is 1, and then register addend writes are refused and counted
    on evt_refused; both in one cycle; own toggling; the clamp range in force on the status."""
    env = await start(dut)
    outs = await env.idle(2)
    assert (outs[-1]["addend_min"], outs[-1]["addend_max"]) == (ADDEND_MIN_RESET, ADDEND_MAX_RESET)

    # Not owned: the servo's write is ignored, the register's taken
    await env.tick(srv_addend_wr=1, srv_addend=ns_to_addend(3.05))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ADDEND_NOMINAL and outs[-1]["cnt_refused"] == 0
    await env.tick(addend_wr=1, addend=ns_to_addend(3.01))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(3.01)

    # Owned: the servo's write is taken with the same latency, the register's refused
    env.own = 1
    await env.tick(srv_addend_wr=1, srv_addend=ns_to_addend(2.97))
    outs = await env.idle(3)
    assert [o["addend"] for o in outs] == [ns_to_addend(3.01), ns_to_addend(2.97), ns_to_addend(2.97)]
    await env.tick(addend_wr=1, addend=ns_to_addend(3.02))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(2.97) and outs[-1]["cnt_refused"] == 1
    assert [o["evt_refused"] for o in outs] == [1, 0, 0]
    assert all(o["evt_servo_refused"] == 0 for o in outs)

    # Both in one cycle: the servo's value, one refusal
    await env.tick(addend_wr=1, addend=ns_to_addend(3.03), srv_addend_wr=1, srv_addend=ns_to_addend(2.99))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(2.99) and outs[-1]["cnt_refused"] == 2

    # Servo values are clamped like any other, and a range write re-clamps the servo's request
    await env.tick(srv_addend_wr=1, srv_addend=ns_to_addend(3.5))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ADDEND_MAX_RESET and outs[-1]["cnt_clamp"] == 1
    await env.tick(clamp_wr=1, addend_min=ns_to_addend(2.8), addend_max=ns_to_addend(3.6))
    outs = await env.idle(3)
    assert outs[-1]["addend"] == ns_to_addend(3.5)
    assert (outs[0]["addend_min"], outs[0]["addend_max"]) == (ns_to_addend(2.8), ns_to_addend(3.6))

    # Own toggling: the register and servo writes around each edge of own, in every cycle
    rng = random.Random(SEED * 101 + 9)
    for _ in range(400):
        if rng.random() < 0.1:
            env.own ^= 1
        pulses = {}
        if rng.random() < 0.4:
            pulses.update(addend_wr=1, addend=rng.randint(ns_to_addend(2.85), ns_to_addend(3.15)))
        if rng.random() < 0.4:
            pulses.update(srv_addend_wr=1, srv_addend=rng.randint(ns_to_addend(2.85), ns_to_addend(3.15)))
        await env.tick(**pulses)
    env.own = 0
    await env.idle(10)


@cocotb.test()
async def test_servo_step_meetings(dut):
    """A servo step alone, against a register step and a register set in the same cycle, in busy cycles after
    either kind, refused by its checks, and ignored while not owned."""
    env = await start(dut)
    await env.set_time(50, 1000)
    await env.idle(10)
    env.own = 1

    # Alone: taken, evt_servo_taken in the cycle cnt_step counts it, shown in k+7 with the epoch moved on
    await env.servo_step(5 * SUBNS_ONE)
    outs = await env.idle(8)
    assert [o["evt_servo_taken"] for o in outs] == [0, 0, 1, 0, 0, 0, 0, 0]
    assert [o["cnt_step"] for o in outs][1:3] == [0, 1]
    assert outs[6]["stepped"] == 1 and outs[6]["epoch"] == (outs[5]["epoch"] + 1) % 16
    assert env.model.cnt_refused == 0

    # Meeting a register step: the register's is taken, the servo's refused in k+1 on its own pulse
    await env.tick(**reg_step_fields(SUBNS_ONE), **servo_step_fields(7 * SUBNS_ONE))
    outs = await env.idle(8)
    assert [o["evt_servo_refused"] for o in outs[:3]] == [1, 0, 0]
    assert all(o["evt_refused"] == 0 and o["evt_servo_taken"] == 0 for o in outs)
    assert outs[-1]["cnt_refused"] == 1 and outs[-1]["cnt_step"] == 2

    # Meeting a register set
    await env.tick(set_wr=1, set_sec=60, set_ns=0, **servo_step_fields(7 * SUBNS_ONE))
    outs = await env.idle(8)
    assert [o["evt_servo_refused"] for o in outs[:2]] == [1, 0]
    assert outs[-1]["cnt_refused"] == 2 and outs[-1]["cnt_set"] == 2 and outs[-1]["sec"] == 60

    # A servo step in each busy cycle after a register step, and a register step in each after a servo step
    for delay in range(0, 8):
        await env.step(SUBNS_ONE)
        await env.idle(delay)
        await env.servo_step(2 * SUBNS_ONE)
        await env.idle(10)
    for delay in range(0, 8):
        await env.servo_step(SUBNS_ONE)
        await env.idle(delay)
        await env.step(2 * SUBNS_ONE)
        await env.idle(10)
    # Busy covers the five cycles after a taken command, whichever side it came from
    assert env.model.cnt_refused == 2 + 6 + 6

    # Refused by the check: invalid ns, and below zero, in k+3
    await env.servo_step(0, srv_step_ns=NS_PER_SEC)
    outs = await env.idle(8)
    assert [o["evt_servo_refused"] for o in outs[:4]] == [0, 0, 1, 0]
    bus = env.model.bus_units()
    await env.servo_step(-bus - 1)
    outs = await env.idle(8)
    assert [o["evt_servo_refused"] for o in outs[:4]] == [0, 0, 1, 0]
    assert all(o["evt_refused"] == 0 for o in outs)

    # Not owned: ignored, neither taken nor counted
    env.own = 0
    before = env.model.cnt_refused, env.model.cnt_step
    await env.servo_step(SUBNS_ONE)
    await env.idle(10)
    assert (env.model.cnt_refused, env.model.cnt_step) == before


@cocotb.test()
async def test_servo_step_at_rollover(dut):
    """Servo steps whose first bus cycle falls on or near the counted rollover, each moving the epoch on."""
    env = await start(dut)
    env.own = 1
    amounts = [1, -1, -5 * SUBNS_ONE, 500_000_000 * SUBNS_ONE, -NS_PER_SEC * SUBNS_ONE - 1]
    for amount in amounts:
        for delta in range(-6, 7):
            await env.set_time(10, NS_PER_SEC - 60)
            await env.idle(19 + delta)
            epoch = env.model.epoch
            await env.servo_step(amount)
            outs = await env.idle(30)
            assert all(not (out["sec_edge"] and out["stepped"]) for out in outs)
            assert sum(out["stepped"] for out in outs) == 1
            assert sum(out["evt_servo_taken"] for out in outs) == 1
            assert outs[-1]["epoch"] == (epoch + 1) % 16
    assert env.model.cnt_refused == 0


@cocotb.test()
async def test_servo_random_mix(dut):
    """Random register and servo commands meeting in every combination, own toggling, checked every cycle."""
    rng = random.Random(SEED * 101 + 11)
    env = await start(dut)
    await env.set_time(5, 0)
    for _ in range(20000):
        pulses = {}
        if rng.random() < 0.003:
            env.own ^= 1
        if rng.random() < 0.03:
            pulses.update(addend_wr=1, addend=rng.randint(ADDEND_MIN_RESET - 2**28, ADDEND_MAX_RESET + 2**28))
        if rng.random() < 0.03:
            pulses.update(srv_addend_wr=1, srv_addend=rng.randint(ADDEND_MIN_RESET - 2**28, ADDEND_MAX_RESET + 2**28))
        if rng.random() < 0.03:
            pulses.update(**reg_step_fields(rng.randint(-10**9, 10**9)))
        if rng.random() < 0.03:
            pulses.update(**servo_step_fields(rng.choice([rng.randint(-10**9, 10**9),
                                                         rng.randint(-3 * 10**9, 3 * 10**9) * SUBNS_ONE])))
        if rng.random() < 0.005:
            pulses.update(srv_step_ns=NS_PER_SEC + rng.randint(0, 5))
        if rng.random() < 0.01:
            pulses.update(set_wr=1, set_sec=rng.randint(0, 50), set_ns=rng.randint(NS_PER_SEC - 3000, NS_PER_SEC - 1))
        if rng.random() < 0.005:
            low = rng.randint(ns_to_addend(2.5), ns_to_addend(3.0))
            pulses.update(clamp_wr=1, addend_min=low, addend_max=low + rng.randint(0, ns_to_addend(1.0)))
        if rng.random() < 0.01:
            pulses.update(slew_wr=1, slew_amt=rng.randint(-100 * SUBNS_ONE, 100 * SUBNS_ONE))
        await env.tick(**pulses)
    dut._log.info("steps %d sets %d refused %d", env.model.cnt_step, env.model.cnt_set, env.model.cnt_refused)


def count_steps(outs):
    """Increments of the elapsed count between consecutive checked cycles."""
    return [after["elapsed_count"] - before["elapsed_count"] for before, after in zip(outs, outs[1:])]


async def watch_mark(env, taken, **pulses):
    """Issue one command and follow the mark through the cycles after it. A taken step or set is marked with
    the count of the first cycle that shows it, and a refused one leaves the mark as it was."""
    before = await env.tick(**pulses)
    outs = await env.idle(12)
    shown = [index for index, out in enumerate(outs) if out["stepped"]]
    if not taken:
        assert not shown
        assert all((out["elapsed_mark_valid"], out["elapsed_mark"]) ==
                   (before["elapsed_mark_valid"], before["elapsed_mark"]) for out in outs)
        return outs
    assert len(shown) == 1, f"shown in {shown}"
    first = shown[0]
    for out in outs[:first]:
        assert (out["elapsed_mark_valid"], out["elapsed_mark"]) == (
            before["elapsed_mark_valid"], before["elapsed_mark"])
    for out in outs[first:]:
        assert out["elapsed_mark_valid"] == 1 and out["elapsed_mark"] == outs[first]["elapsed_count"]
    assert outs[first]["epoch"] != outs[first - 1]["epoch"]
    return outs


@cocotb.test()
async def test_elapsed_from_reset(dut):
    """The elapsed count is 0 up to cycle 3 after reset and then 3 ns more in every cycle, with no mark."""
    env = await start(dut)
    outs = await env.idle(400)
    for cycle, out in enumerate(outs):
        assert out["elapsed_count"] == 3 * max(cycle - 3, 0), f"cycle {cycle}: {out['elapsed_count']}"
        assert out["elapsed_mark_valid"] == 0 and out["elapsed_mark"] == 0


@cocotb.test()
async def test_elapsed_follows_addend(dut):
    """The count follows addend writes from the seventh cycle after the pulse, with the value clamped to the
    range in force, through range writes that re-clamp, servo writes, and addends of 0, 2^-32 ns and the
    largest value, which carries out of the fraction in every cycle."""
    env = await start(dut)
    await env.idle(10)

    async def write(expected, **pulses):
        previous = env.model.addend_cur
        await env.tick(**pulses)
        outs = await env.idle(300)
        steps = count_steps(outs)
        # steps[j] is the increment into cycle k+2+j
        for step in steps[:5]:
            assert step - (previous >> 32) in (0, 1)
        for step in steps[5:]:
            assert step - (expected >> 32) in (0, 1), f"addend {expected:#x}: step {step}"
        total = outs[-1]["elapsed_count"] - outs[5]["elapsed_count"]
        assert abs(total * FRAC_ONE - (len(outs) - 6) * expected) < FRAC_ONE
        assert outs[-1]["addend"] == expected

    await write(ns_to_addend(3.0001), addend_wr=1, addend=ns_to_addend(3.0001))
    await write(ADDEND_MAX_RESET, addend_wr=1, addend=ns_to_addend(3.5))
    await write(ADDEND_MIN_RESET, addend_wr=1, addend=ns_to_addend(2.0))
    await write(ns_to_addend(2.0), clamp_wr=1, addend_min=ns_to_addend(1.5), addend_max=ns_to_addend(7.5))
    await write(ns_to_addend(7.25), addend_wr=1, addend=ns_to_addend(7.25))
    await write(ns_to_addend(7.5), clamp_wr=1, addend_min=0, addend_max=ns_to_addend(7.5),
                addend_wr=1, addend=ns_to_addend(9.0))
    await write((1 << 40) - 1, clamp_wr=1, addend_min=0, addend_max=(1 << 40) - 1,
                addend_wr=1, addend=(1 << 40) - 1)
    await write(0, addend_wr=1, addend=0)
    await write(1, addend_wr=1, addend=1)
    env.own = 1
    await write(ns_to_addend(3.02), srv_addend_wr=1, srv_addend=ns_to_addend(3.02))
    # A register write refused while the servo owns the counter leaves the count's rate alone
    await write(ns_to_addend(3.02), addend_wr=1, addend=ns_to_addend(5.0))
    env.own = 0
    await write(ADDEND_NOMINAL, addend_wr=1, addend=ADDEND_NOMINAL)
    assert env.model.cnt_refused == 1


@cocotb.test()
async def test_elapsed_step_free(dut):
    """Steps of both signs, sets, slews, UTC changes, snapshots and servo steps leave the count as a model with
    the addend writes alone predicts, and each taken step or set marks it in its first bus cycle. Refused
    steps and sets, the first of them before any mark, leave the mark as it was."""
    env = await start(dut)
    env.follow_rate_only()

    # Refused before anything was marked: below zero, invalid ns, a set with invalid ns
    await env.idle(20)
    await watch_mark(env, False, **reg_step_fields(-SUBNS_ONE * 10**6))
    await watch_mark(env, False, step_wr=1, step_ns=NS_PER_SEC)
    await watch_mark(env, False, set_wr=1, set_sec=4, set_ns=NS_PER_SEC + 1)
    assert env.model.cnt_refused == 3 and env.model.elapsed_mark_valid == 0

    # Forward and backward steps, sets forward and back in time
    await watch_mark(env, True, **reg_step_fields(NS_PER_SEC * SUBNS_ONE))
    await watch_mark(env, True, **reg_step_fields(-(NS_PER_SEC // 2) * SUBNS_ONE))
    await watch_mark(env, True, set_wr=1, set_sec=1000, set_ns=5)
    await watch_mark(env, True, set_wr=1, set_sec=2, set_ns=NS_PER_SEC - 100)
    await watch_mark(env, True, **reg_step_fields(-SUBNS_ONE))

    # Refused after marks: below zero, and a step in the busy cycles of the one before
    bus = env.model.bus_units()
    await watch_mark(env, False, **reg_step_fields(-bus - 1))
    refused = env.model.cnt_refused
    await env.step(3 * SUBNS_ONE)
    await env.idle(1)
    await env.step(5 * SUBNS_ONE)
    outs = await env.idle(12)
    shown = [out for out in outs if out["stepped"]]
    assert len(shown) == 1 and env.model.cnt_refused == refused + 1
    assert outs[-1]["elapsed_mark"] == shown[0]["elapsed_count"]
    await watch_mark(env, True, **reg_step_fields(7 * SUBNS_ONE))

    # Slews both ways, at the limit and below it, a UTC change across a second, and snapshots
    env.rate = 0xFFFF_FFFF
    await watch_mark(env, False, slew_wr=1, slew_amt=-200 * SUBNS_ONE)
    await env.idle(600)
    env.rate = 0x0010_0000
    await watch_mark(env, False, slew_wr=1, slew_amt=90 * SUBNS_ONE)
    await watch_mark(env, False, utc_wr=1, utc_pending=37, utc_apply_sec=3)
    await env.idle(400)
    await watch_mark(env, False, snap_req=1)
    await watch_mark(env, True, set_wr=1, set_sec=9, set_ns=0)
    assert env.model.slew_active == 0

    # Servo steps while it owns the counter, meeting register commands, and one refused
    env.own = 1
    await watch_mark(env, True, **servo_step_fields(-40 * SUBNS_ONE))
    await watch_mark(env, True, **reg_step_fields(SUBNS_ONE), **servo_step_fields(5 * SUBNS_ONE))
    await watch_mark(env, False, srv_step_wr=1, srv_step_ns=NS_PER_SEC)
    env.own = 0
    await env.idle(20)
    assert env.model.cnt_step == 7 and env.model.cnt_set == 3


@cocotb.test()
async def test_elapsed_reset(dut):
    """A reset in the middle of steps, sets and addend writes clears the count, the mark and its valid flag,
    and a step, a set or an addend write in the first cycle after the reset is counted from zero."""
    rng = random.Random(SEED * 101 + 13)
    env = await start(dut)
    for round_index in range(12):
        await env.tick(addend_wr=1, addend=rng.randint(ADDEND_MIN_RESET, ADDEND_MAX_RESET))
        await env.idle(rng.randint(20, 60))
        await watch_mark(env, True, **reg_step_fields(rng.randint(1, 10**6) * SUBNS_ONE))
        if round_index % 2:
            await env.set_time(rng.randint(1, 100), 0)
        else:
            await env.step(-rng.randint(1, 1000) * SUBNS_ONE)
        # Reset from the pulse cycle to after the bus has shown it
        await env.idle(rng.randint(0, 8))
        assert env.model.elapsed_mark_valid == 1
        await env.reset(1 + round_index % 3)
        command = round_index % 3
        if command == 0:
            out = await env.step(5 * SUBNS_ONE)
        elif command == 1:
            out = await env.set_time(3, 0)
        else:
            out = await env.tick(addend_wr=1, addend=ns_to_addend(7.0), clamp_wr=1, addend_min=0,
                                 addend_max=ns_to_addend(8.0))
        assert (out["elapsed_count"], out["elapsed_mark_valid"], out["elapsed_mark"]) == (0, 0, 0)
        outs = [out] + await env.idle(20)
        counts = [out["elapsed_count"] for out in outs]
        if command == 2:
            # The new rate from cycle 7
            assert counts[:8] == [0, 0, 0, 0, 3, 6, 9, 16]
        else:
            assert counts == [3 * max(cycle - 3, 0) for cycle in range(21)]
        # A step shows in cycle 7, a set in cycle 5
        marks = [(out["elapsed_mark_valid"], out["elapsed_mark"]) for out in outs]
        if command == 0:
            assert marks[:7] == [(0, 0)] * 7 and marks[7:] == [(1, 12)] * 14
        elif command == 1:
            assert marks[:5] == [(0, 0)] * 5 and marks[5:] == [(1, 6)] * 16
        else:
            assert marks == [(0, 0)] * 21


@cocotb.test()
async def test_elapsed_random_mix(dut):
    """Random register and servo commands, with the count held to a model that sees the addend writes alone."""
    rng = random.Random(SEED * 101 + 14)
    env = await start(dut)
    env.follow_rate_only()
    marks = 0
    for _ in range(15000):
        pulses = {}
        if rng.random() < 0.003:
            env.own ^= 1
        if rng.random() < 0.005:
            env.rate = rng.choice([rng.randint(0, 0x0200_0000), 0xFFFF_FFFF])
        if rng.random() < 0.02:
            pulses.update(addend_wr=1, addend=rng.randint(ADDEND_MIN_RESET - 2**28, ADDEND_MAX_RESET + 2**28))
        if rng.random() < 0.02:
            pulses.update(srv_addend_wr=1, srv_addend=rng.randint(ADDEND_MIN_RESET - 2**28, ADDEND_MAX_RESET + 2**28))
        if rng.random() < 0.004:
            low = rng.randint(ns_to_addend(1.0), ns_to_addend(3.0))
            pulses.update(clamp_wr=1, addend_min=low, addend_max=low + rng.randint(0, ns_to_addend(2.0)))
        if rng.random() < 0.03:
            pulses.update(**reg_step_fields(rng.randint(-10**9, 10**9)))
        if rng.random() < 0.03:
            pulses.update(**servo_step_fields(rng.randint(-10**9, 10**9)))
        if rng.random() < 0.006:
            pulses.update(set_wr=1, set_sec=rng.randint(0, 50), set_ns=rng.randint(NS_PER_SEC - 3000, NS_PER_SEC + 10))
        if rng.random() < 0.01:
            pulses.update(slew_wr=1, slew_amt=rng.randint(-100 * SUBNS_ONE, 100 * SUBNS_ONE))
        if rng.random() < 0.005:
            pulses.update(utc_wr=1, utc_pending=rng.randint(-40, 40), utc_apply_sec=rng.randint(0, 52))
        if rng.random() < 0.01:
            pulses.update(snap_req=1)
        out = await env.tick(**pulses)
        if out["stepped"]:
            assert out["elapsed_mark_valid"] == 1 and out["elapsed_mark"] == out["elapsed_count"]
            marks += 1
    assert marks > 100
    dut._log.info("marks %d steps %d sets %d refused %d", marks, env.model.cnt_step, env.model.cnt_set,
                  env.model.cnt_refused)
