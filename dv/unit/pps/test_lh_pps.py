"""Unit tests of lh_pps behind its register group, against the cycle model in every cycle."""

import os
import random
from dataclasses import fields

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from lh_model.regs import RegisterMap
from pps_model import (ADDEND_NOMINAL, FRAC_ONE, NS_PER_SEC, SEC_UNITS, SUBNS_ONE, Bus, BusGen, Cfg, PpsModel,
                       ts_to_units)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Offsets and fields from the C register header
REGS = RegisterMap().values
BASE = REGS["LH_PPS_CTRL"]
PPS_CTRL = REGS["LH_PPS_CTRL"]
PPS_LEAD = REGS["LH_PPS_LEAD"]
PPS_WIDTH = REGS["LH_PPS_WIDTH"]
PPS_STATUS = REGS["LH_PPS_STATUS"]
PPS_LAST_SEC_LO = REGS["LH_PPS_LAST_SEC_LO"]
PPS_LAST_SEC_HI = REGS["LH_PPS_LAST_SEC_HI"]
PPS_EVT_NS = REGS["LH_PPS_EVT_NS"]
PPS_EVT_SEC_LO = REGS["LH_PPS_EVT_SEC_LO"]
PPS_EVT_SEC_HI = REGS["LH_PPS_EVT_SEC_HI"]
PPS_EVT_SUBNS = REGS["LH_PPS_EVT_SUBNS"]
PPS_CNT_PULSES = REGS["LH_PPS_CNT_PULSES"]
PPS_CNT_EVENTS = REGS["LH_PPS_CNT_EVENTS"]
PPS_CNT_OVERFLOW = REGS["LH_PPS_CNT_OVERFLOW"]
CTRL_ENABLE = REGS["LH_PPS_CTRL_ENABLE_MASK"]
CTRL_LOCK_GATE = REGS["LH_PPS_CTRL_LOCK_GATE_MASK"]
CTRL_EVT_ENABLE = REGS["LH_PPS_CTRL_EVT_ENABLE_MASK"]
WIDTH_RESET = REGS["LH_PPS_WIDTH_RESET"]

REGISTER_RESET = {
    PPS_CTRL: 0, PPS_LEAD: 0, PPS_WIDTH: WIDTH_RESET, PPS_STATUS: 0, PPS_LAST_SEC_LO: 0, PPS_LAST_SEC_HI: 0,
    PPS_EVT_NS: 0, PPS_EVT_SEC_LO: 0, PPS_EVT_SEC_HI: 0, PPS_EVT_SUBNS: 0, PPS_CNT_PULSES: 0, PPS_CNT_EVENTS: 0,
    PPS_CNT_OVERFLOW: 0,
}
CFG_RESET = Cfg(width=WIDTH_RESET)

OUT_SIGNALS = {
    "pulse": "sts_pulse", "locked": "sts_locked", "last_sec": "sts_last_sec", "evt_valid": "sts_evt_valid",
    "evt_level": "sts_evt_level", "evt_sec": "sts_evt_sec", "evt_ns": "sts_evt_ns", "evt_subns": "sts_evt_subns",
    "evt_epoch": "sts_evt_epoch", "cnt_pulses": "sts_cnt_pulses", "cnt_events": "sts_cnt_events",
    "cnt_overflow": "sts_cnt_overflow", "evt_event": "sts_evt_event", "evt_overflow": "sts_evt_overflow",
}


def ns_to_addend(value_ns):
    return round(value_ns * FRAC_ONE)


class PpsEnv:
    """Drives one cycle at a time on the falling edge and checks the cycle's outputs against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = None
        self.gen = BusGen()
        self.addend = None       # None: the bus's own increment
        self.locked = 0
        self.pin = 0
        self.checked = 0
        self.cycle = 0
        self.buses = {}          # cycle -> bus as driven, with the exact counter value
        self.pps_trace = {}      # cycle -> o_pps

    def read_outputs(self):
        return {name: int(getattr(self.dut, signal).value) for name, signal in OUT_SIGNALS.items()}

    def read_cfg(self):
        dut = self.dut
        return Cfg(enable=int(dut.cfg_enable.value), lock_gate=int(dut.cfg_lock_gate.value),
                   lead=int(dut.cfg_lead.value), width=int(dut.cfg_width.value),
                   evt_enable=int(dut.cfg_evt_enable.value), evt_pop=int(dut.cfg_evt_pop.value))

    def check(self):
        got = self.read_outputs()
        expected = self.model.outputs()
        wrong = [(f.name, got[f.name], getattr(expected, f.name)) for f in fields(expected)
                 if got[f.name] != getattr(expected, f.name)]
        assert not wrong, f"cycle {self.model.cycle}: (field, rtl, model) {wrong}"
        assert int(self.dut.pps.value) == got["pulse"]
        self.checked += 1
        return got

    def drive_bus(self, bus):
        dut = self.dut
        dut.bus_sec.value = bus.sec
        dut.bus_ns.value = bus.ns
        dut.bus_subns.value = bus.subns
        dut.bus_epoch.value = bus.epoch
        dut.bus_sec_edge.value = bus.sec_edge
        dut.bus_stepped.value = bus.stepped

    def drive_reset_inputs(self):
        """i_rst_n low, the register port idle, the pin and the lock input held."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.wr_en.value = 0
        dut.rd_en.value = 0
        dut.wr_addr.value = 0
        dut.wr_data.value = 0
        dut.wr_strb.value = 0
        dut.rd_addr.value = 0
        dut.ext_event.value = self.pin
        dut.locked.value = self.locked

    async def reset(self, cycles=3, restart_bus=False, at_rising_edge=False, bus_in_reset=False):
        """With at_rising_edge the reset changes just after rising edges, as a synchronizer flop drives it. With
        bus_in_reset the bus runs on through the reset cycles, as the counter's output does until the reset edge
        reaches it, instead of reading zero."""
        dut = self.dut
        edge = RisingEdge if at_rising_edge else FallingEdge
        if at_rising_edge:
            await RisingEdge(dut.clk)
        self.drive_reset_inputs()
        running = self.gen
        if restart_bus:
            self.gen = BusGen(hold=4)
        for _ in range(cycles):
            self.drive_bus(running.next() if bus_in_reset else Bus())
            dut.addend.value = ADDEND_NOMINAL
            await edge(dut.clk)
        dut.rst_n.value = 1
        if at_rising_edge:
            await FallingEdge(dut.clk)
        self.model = PpsModel()
        self.cycle = 0
        self.buses = {}
        self.pps_trace = {}

    async def tick(self, wr=None, rd=None, strb=0xF):
        """Check this cycle, apply its inputs and move to the next falling edge. Returns the checked outputs."""
        dut = self.dut
        got = self.check()
        cfg = self.read_cfg()
        bus = self.gen.next()
        addend = self.gen.incr if self.addend is None else self.addend
        self.drive_bus(bus)
        dut.addend.value = addend
        dut.locked.value = self.locked
        dut.ext_event.value = self.pin
        dut.wr_en.value = 1 if wr else 0
        dut.rd_en.value = 1 if rd is not None else 0
        if wr:
            dut.wr_addr.value, dut.wr_data.value = wr
            dut.wr_strb.value = strb
        if rd is not None:
            dut.rd_addr.value = rd
        self.model.advance(bus, addend, cfg, self.locked, self.pin)
        self.buses[self.cycle] = bus
        self.pps_trace[self.cycle] = got["pulse"]
        self.cycle += 1
        await FallingEdge(dut.clk)
        return got

    async def idle(self, cycles):
        outs = []
        for _ in range(cycles):
            outs.append(await self.tick())
        return outs

    async def write(self, addr, data, strb=0xF):
        await self.tick(wr=(addr, data), strb=strb)

    async def read(self, addr):
        await self.tick(rd=addr)
        return int(self.dut.rd_data.value)

    async def read_event(self):
        """The four event words in order. Returns (valid, (sec, ns, subns), epoch)."""
        ns = await self.read(PPS_EVT_NS)
        sec_lo = await self.read(PPS_EVT_SEC_LO)
        sec_hi = await self.read(PPS_EVT_SEC_HI)
        last = await self.read(PPS_EVT_SUBNS)
        await self.tick()
        return last >> 31, ((sec_hi << 32) | sec_lo, ns, last & 0xFFFF), (last >> 16) & 0xF


def check_reset_outputs(env, read_data=True):
    """o_pps, every status field and every configuration output at its reset value, and with read_data the read
    word as well (zero, with no read in the cycle before)."""
    dut = env.dut
    wrong = {name: value for name, value in env.read_outputs().items() if value != 0}
    assert not wrong, f"cycle {env.cycle}: status fields off their reset value {wrong}"
    assert int(dut.pps.value) == 0, f"cycle {env.cycle}: o_pps high"
    assert env.read_cfg() == CFG_RESET, f"cycle {env.cycle}: configuration {env.read_cfg()}"
    if read_data:
        assert int(dut.rd_data.value) == 0, f"cycle {env.cycle}: read word {int(dut.rd_data.value):#x}"


async def check_register_reset(env):
    for addr, value in REGISTER_RESET.items():
        seen = await env.read(addr)
        assert seen == value, f"{addr:#x} reads {seen:#x}, reset value {value:#x}"
        check_reset_outputs(env, read_data=False)


async def start(dut):
    env = PpsEnv(dut)
    await env.reset(4)
    return env


def rises(trace, first, last):
    """Cycles in [first, last) where o_pps goes from 0 to 1."""
    return [c for c in range(first, last) if trace.get(c, 0) and not trace.get(c - 1, 0)]


def pulse_lengths(trace, first, last):
    lengths = []
    for cycle in rises(trace, first, last):
        length = 0
        while trace.get(cycle + length, 0):
            length += 1
        lengths.append(length)
    return lengths


def first_cycle_of(env, sec, first):
    """First cycle from 'first' whose bus shows 'sec'."""
    return min(c for c, bus in env.buses.items() if c >= first and bus.sec == sec)


async def approach(env, sec, cycles_before, settle=6):
    """Set the bus so that it reaches sec + 1 after about cycles_before increments, with pulses disabled
    across the set so it claims but does not pulse."""
    ctrl = await env.read(PPS_CTRL)
    await env.write(PPS_CTRL, ctrl & (7 ^ CTRL_ENABLE))
    # A lead written just before takes four cycles to reach the window
    await env.idle(4)
    increment_ns = env.gen.incr / FRAC_ONE
    env.gen.set(sec, NS_PER_SEC - int(cycles_before * increment_ns), 0)
    await env.idle(settle)
    await env.write(PPS_CTRL, ctrl)


@cocotb.test()
async def test_register_reset_and_access(dut):
    """Reset values of every register, read-back of the control registers and the lead field width."""
    env = await start(dut)
    for addr, value in REGISTER_RESET.items():
        assert await env.read(addr) == value, f"{addr:#x}"
    await env.write(PPS_CTRL, 0xFFFF_FFFF)
    await env.write(PPS_LEAD, 0xFFFF_FFFF)
    await env.write(PPS_WIDTH, 0x1234_5678)
    assert await env.read(PPS_CTRL) == 7
    assert await env.read(PPS_LEAD) == 0xFFF
    assert await env.read(PPS_WIDTH) == 0x1234_5678
    cfg = env.read_cfg()
    assert (cfg.enable, cfg.lock_gate, cfg.evt_enable, cfg.lead, cfg.width) == (1, 1, 1, 0xFFF, 0x1234_5678)
    # Read-only words ignore writes, and addresses outside the group read zero
    await env.write(PPS_CNT_PULSES, 5)
    await env.write(PPS_STATUS, 0xFFFF_FFFF)
    assert await env.read(PPS_CNT_PULSES) == 0
    assert await env.read(BASE + 0x3C) == 0
    assert await env.read(0x0100) == 0
    await env.write(PPS_CTRL, 0)



@cocotb.test()
async def test_register_byte_strobes(dut):
    """Byte lanes with a low strobe keep their value in every control register, bits above a field are dropped,
    and a write with no strobe changes nothing."""
    rng = random.Random(SEED * 71 + 4)
    env = await start(dut)
    registers = {PPS_CTRL: 0x7, PPS_LEAD: 0xFFF, PPS_WIDTH: 0xFFFF_FFFF}
    shadow = {PPS_CTRL: 0, PPS_LEAD: 0, PPS_WIDTH: WIDTH_RESET}
    for _ in range(60):
        addr = rng.choice(list(registers))
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await env.write(addr, data, strb)
        lanes = sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)
        shadow[addr] = (shadow[addr] & ~lanes | data & lanes) & registers[addr]
        for other, value in shadow.items():
            assert await env.read(other) == value, (hex(other), hex(data), strb)
        cfg = env.read_cfg()
        assert (cfg.enable | cfg.lock_gate << 1 | cfg.evt_enable << 2, cfg.lead, cfg.width) == \
            (shadow[PPS_CTRL], shadow[PPS_LEAD], shadow[PPS_WIDTH])
    await env.write(PPS_CTRL, 0)


@cocotb.test()
async def test_pulse_position_nominal(dut):
    """At the nominal addend the pulse rises exactly lead cycles before the bus shows the new second."""
    env = await start(dut)
    await env.write(PPS_WIDTH, 4)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    for index, lead in enumerate([0, 1, 2, 3, 5, 17, 300, 4095]):
        await env.write(PPS_LEAD, lead)
        sec = 10 + 2 * index
        first = env.cycle
        await approach(env, sec, lead + 60)
        await env.idle(lead + 80)
        boundary = first_cycle_of(env, sec + 1, first)
        assert env.buses[boundary].sec_edge == 1
        seen = rises(env.pps_trace, first, env.cycle)
        assert seen == [boundary - lead], f"lead {lead}: rises {seen}, boundary {boundary}"
        assert env.model.last_sec == sec + 1


@cocotb.test()
async def test_pulse_position_addends(dut):
    """Other addends: the pulse rises lead cycles before the bus second, or one cycle later exactly when the
    remaining time lies within the bus's truncated low bits above the threshold."""
    rng = random.Random(SEED * 71 + 1)
    env = await start(dut)
    await env.write(PPS_WIDTH, 2)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    addends = [ns_to_addend(2.9), ns_to_addend(3.1), ADDEND_NOMINAL + 1, ADDEND_NOMINAL - 1]
    addends += [rng.randint(ns_to_addend(2.9), ns_to_addend(3.1)) for _ in range(8)]
    late = 0
    for index, addend in enumerate(addends):
        lead = rng.choice([0, 1, 4, 9, 33, 250])
        env.gen.incr = addend
        await env.write(PPS_LEAD, lead)
        sec = 100 + index
        first = env.cycle
        await approach(env, sec, lead + 40)
        # Start at a random position below 2^-16 ns, which the bus does not show
        env.gen.time32 += rng.randint(0, 0xFFFF)
        await env.idle(lead + 60)
        boundary = first_cycle_of(env, sec + 1, first)
        seen = rises(env.pps_trace, first, env.cycle)
        # Expected from the exact counter: the first cycle whose bus remainder is within N addends
        look = lead + 4
        threshold = (look * addend) >> 16
        hits = [c for c in range(first, boundary) if env.buses[c].sec == sec
                and SEC_UNITS - (env.buses[c].ns * SUBNS_ONE + env.buses[c].subns) <= threshold
                and c >= first + 12]
        assert seen == [hits[0] + 4], f"addend {addend:#x} lead {lead}: {seen} vs {hits[0] + 4}"
        assert seen[0] in (boundary - lead, boundary - lead + 1)
        late += seen[0] == boundary - lead + 1
    dut._log.info("one cycle late in %d of %d", late, len(addends))
    env.gen.incr = ADDEND_NOMINAL


@cocotb.test()
async def test_pulse_late_by_truncation(dut):
    """A remaining time just above the truncated threshold makes the pulse one cycle late, by construction."""
    env = await start(dut)
    await env.write(PPS_WIDTH, 1)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    addend = ADDEND_NOMINAL + 0x2000          # four addends leave 0x8000 below 2^-16 ns
    env.gen.incr = addend
    look = 4
    threshold32 = ((look * addend) >> 16) << 16
    gap = look * addend - threshold32
    for index, (offset, late) in enumerate([(0, False), (-0x7FFF, False), (gap, True), (1, True)]):
        sec = 40 + 2 * index
        boundary32 = (sec + 1) * SEC_UNITS << 16
        first = env.cycle
        await approach(env, sec, 50)
        # Place the counter so that the cycle four increments ahead of the boundary has its remaining time
        # at or just below the truncated threshold, or above it by no more than the gap
        cycles_left = -(-(boundary32 - env.gen.time32) // addend)
        env.gen.time32 = boundary32 - (threshold32 + offset) - (cycles_left - look) * addend
        await env.idle(80)
        boundary = first_cycle_of(env, sec + 1, first)
        seen = rises(env.pps_trace, first, env.cycle)
        assert len(seen) == 1
        assert seen[0] == boundary + (1 if late else 0), f"offset {offset:#x}: {seen[0]} vs {boundary}"
    env.gen.incr = ADDEND_NOMINAL


@cocotb.test()
async def test_widths(dut):
    """Pulse widths 0 and 1 give one cycle; others give exactly the width."""
    env = await start(dut)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    await env.write(PPS_LEAD, 3)
    for index, width in enumerate([0, 1, 2, 7, 1000, 2999]):
        await env.write(PPS_WIDTH, width)
        first = env.cycle
        await approach(env, 200 + index, 30)
        await env.idle(width + 60)
        assert pulse_lengths(env.pps_trace, first, env.cycle) == [max(width, 1)], f"width {width}"


@cocotb.test()
async def test_enable_and_lock_gating(dut):
    """No pulse while disabled or while gated by lock; claims go on; a pulse once started runs its width."""
    env = await start(dut)
    await env.write(PPS_WIDTH, 20)
    await env.write(PPS_LEAD, 8)

    # Disabled: no pulse, the second is claimed
    first = env.cycle
    await approach(env, 300, 40)
    await env.idle(60)
    assert rises(env.pps_trace, first, env.cycle) == [] and env.model.last_sec == 301

    # Lock gate without lock, then with lock
    await env.write(PPS_CTRL, CTRL_ENABLE | CTRL_LOCK_GATE)
    first = env.cycle
    await approach(env, 310, 40)
    await env.idle(60)
    assert rises(env.pps_trace, first, env.cycle) == []
    env.locked = 1
    first = env.cycle
    await approach(env, 320, 40)
    await env.idle(60)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1

    # Lock lost in the middle of a pulse: it still runs its width
    first = env.cycle
    await approach(env, 330, 20)
    while not env.pps_trace.get(env.cycle - 1, 0):
        await env.tick()
    await env.idle(3)
    env.locked = 0
    await env.idle(40)
    assert pulse_lengths(env.pps_trace, first, env.cycle) == [20]

    # Enabled inside the window, after the claim: no late pulse for that second
    await env.write(PPS_CTRL, 0)
    env.locked = 1
    first = env.cycle
    await approach(env, 340, 14)
    await env.write(PPS_CTRL, 0)
    for _ in range(40):
        if env.model.last_sec == 341:
            break
        await env.tick()
    await env.write(PPS_CTRL, CTRL_ENABLE)
    await env.idle(40)
    assert rises(env.pps_trace, first, env.cycle) == []

    # Disabled in the middle of a pulse: it still runs its width
    await env.write(PPS_CTRL, CTRL_ENABLE)
    first = env.cycle
    await approach(env, 350, 20)
    while not env.pps_trace.get(env.cycle - 1, 0):
        await env.tick()
    await env.write(PPS_CTRL, 0)
    await env.idle(40)
    assert pulse_lengths(env.pps_trace, first, env.cycle) == [20]


@cocotb.test()
async def test_steps_across_boundary(dut):
    """Steps landing around a boundary from either side: one clean pulse per second, never two or a runt."""
    env = await start(dut)
    width = 6
    await env.write(PPS_WIDTH, width)
    await env.write(PPS_LEAD, 5)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    sec = 400
    cases = []
    for landing in range(-14, 10):
        for before in (40, 6):
            cases.append((landing, before))
    for landing, before in cases:
        sec += 3
        first = env.cycle
        await approach(env, sec, 200)
        # Wait until the bus is 'before' increments short of the boundary, then step to land 'landing'
        # increments from it (negative: still in the old second)
        while ((sec + 1) * SEC_UNITS - env.gen.time32 // SUBNS_ONE) > before * 3 * SUBNS_ONE:
            await env.tick()
        remaining = (sec + 1) * SEC_UNITS - (env.gen.time32 >> 16)
        env.gen.step(remaining + landing * 3 * SUBNS_ONE)
        await env.idle(60)
        seen = rises(env.pps_trace, first, env.cycle)
        lengths = pulse_lengths(env.pps_trace, first, env.cycle)
        claimed = [s for (c, s) in env.model.pulses if c >= first]
        assert len(seen) == len(claimed) and len(set(claimed)) == len(claimed), f"{landing} {before}: {claimed}"
        assert all(length == width for length in lengths)
        assert len(seen) == 1, f"landing {landing} before {before}: {seen}"

    # Backward step just after the pulse and the boundary: no second pulse when the boundary comes again
    for back in (2, 3, 10, 30):
        sec += 3
        first = env.cycle
        await approach(env, sec, 30)
        boundary_seen = False
        while not boundary_seen:
            await env.tick()
            boundary_seen = env.buses[env.cycle - 1].sec == sec + 1
        env.gen.step(-back * 3 * SUBNS_ONE - 7)
        await env.idle(60)
        assert len(rises(env.pps_trace, first, env.cycle)) == 1, f"back {back}"
        assert env.buses[env.cycle - 1].sec == sec + 1

    # Backward by more than a second: the repeated seconds pulse again
    sec += 3
    first = env.cycle
    await approach(env, sec, 30)
    await env.idle(40)
    env.gen.step(-2 * SEC_UNITS)
    await approach(env, sec - 1, 30)
    await env.idle(40)
    assert len(rises(env.pps_trace, first, env.cycle)) == 2


@cocotb.test()
async def test_sets_across_boundary(dut):
    """Sets forward over many seconds, into a window, and backward."""
    env = await start(dut)
    await env.write(PPS_WIDTH, 5)
    await env.write(PPS_LEAD, 2)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    await env.idle(20)

    # From zero to a calendar date: one pulse for the date's second
    first = env.cycle
    env.gen.set(1_777_000_000, 123_456_789, 0x1234)
    await env.idle(40)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1 and env.model.last_sec == 1_777_000_000
    stepped_cycle = [c for c in range(first, env.cycle) if env.buses[c].stepped][0]
    assert rises(env.pps_trace, first, env.cycle) == [stepped_cycle + 4]

    # Into the window of the next second: one pulse, for the next second
    first = env.cycle
    env.gen.set(1_777_000_005, NS_PER_SEC - 9, 0)
    await env.idle(40)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1 and env.model.last_sec == 1_777_000_006

    # Backward: no pulse, then the next boundary pulses
    first = env.cycle
    env.gen.set(1_000, 500, 0)
    await env.idle(40)
    assert rises(env.pps_trace, first, env.cycle) == []
    await approach(env, 1_000, 30)
    await env.idle(40)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1

    # A set that lands while a pulse is high: the claim is used up, no merge
    await env.write(PPS_WIDTH, 30)
    first = env.cycle
    await approach(env, 2_000, 20)
    while not env.pps_trace.get(env.cycle - 1, 0):
        await env.tick()
    env.gen.set(2_010, 5, 0)
    await env.idle(60)
    assert pulse_lengths(env.pps_trace, first, env.cycle) == [30] and env.model.last_sec == 2_010




@cocotb.test()
async def test_window_follows_addend(dut):
    """An addend in use of 12 ns from cycle y widens the window of the bus cycles from y + 4 on to 16 increments of
    the 3.0 ns bus, so the pulse rises at the first of those cycles inside it, four cycles later."""
    env = await start(dut)
    await env.write(PPS_WIDTH, 1)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    wide = 12 * FRAC_ONE
    for index, shift in enumerate(range(-3, 8)):
        sec = 60 + 2 * index
        first = env.cycle
        await approach(env, sec, 40)
        boundary32 = (sec + 1) * SEC_UNITS << 16
        boundary = env.cycle + -(-(boundary32 - env.gen.time32) // env.gen.incr)
        switch = boundary - 16 - 4 + shift
        await env.idle(switch - env.cycle)
        env.addend = wide
        await env.idle(boundary + 4 - env.cycle)
        env.addend = None
        await env.idle(20)
        assert first_cycle_of(env, sec + 1, first) == boundary
        seen = rises(env.pps_trace, first, env.cycle)
        assert seen == [boundary - 12 + max(shift, 0)], f"switch {shift}: rises {seen}, boundary {boundary}"


@cocotb.test()
async def test_seconds_wrap(dut):
    """The seconds wrap at 2^48: the boundary from the last second to 0 pulses once, a set from 0 to the last
    second is forward, and a step across the wrap is backward and gives no pulse."""
    env = await start(dut)
    await env.write(PPS_WIDTH, 3)
    await env.write(PPS_LEAD, 2)
    await env.write(PPS_CTRL, CTRL_ENABLE)
    await env.idle(20)
    last = (1 << 48) - 1

    # A set to the last second claims it, and the boundary into second 0 pulses lead cycles ahead
    first = env.cycle
    env.gen.set(last, 500_000_000, 0)
    await env.idle(40)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1 and env.model.last_sec == last
    first = env.cycle
    await approach(env, last, 30)
    await env.idle(60)
    boundary = first_cycle_of(env, 0, first)
    assert rises(env.pps_trace, first, env.cycle) == [boundary - 2]
    assert env.model.last_sec == 0 and await env.read(PPS_LAST_SEC_HI) == 0

    # From second 0 a set to the last second is forward, so it pulses
    first = env.cycle
    env.gen.set(last, 500_000_000, 0)
    await env.idle(40)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1 and env.model.last_sec == last
    await env.read(PPS_LAST_SEC_LO)
    assert await env.read(PPS_LAST_SEC_HI) == 0xFFFF

    # A step of one second from there lands in second 0, which counts as backward: no pulse
    first = env.cycle
    env.gen.step(SEC_UNITS)
    await env.idle(40)
    assert env.buses[env.cycle - 1].sec == 0
    assert rises(env.pps_trace, first, env.cycle) == [] and env.model.last_sec == last

    # The next boundary pulses as usual
    await approach(env, 0, 30)
    await env.idle(60)
    assert len(rises(env.pps_trace, first, env.cycle)) == 1 and env.model.last_sec == 1



@cocotb.test()
async def test_short_reset_in_window(dut):
    """A one-cycle reset while the bus is inside a long lead's window, after its claim, and again while that
    pulse is high: the pulse drops, and with the window of the reset lead and addend the next boundary is claimed
    only four increments ahead of it, with no pulse since the registers are back at their reset values."""
    await short_reset_in_window(dut, at_rising_edge=False)


@cocotb.test()
async def test_short_reset_in_window_at_rising_edge(dut):
    """The same one-cycle resets, changing just after the rising edges as the top level's reset does. The one
    that finds the pulse high must not leave the pulse checks expecting it to run on."""
    await short_reset_in_window(dut, at_rising_edge=True)


async def short_reset_in_window(dut, at_rising_edge):
    env = await start(dut)
    for index, (width, before) in enumerate(((50, 60), (20_000, 60))):
        sec = 700 + 2 * index
        await env.write(PPS_WIDTH, width)
        await env.write(PPS_LEAD, 4095)
        await env.write(PPS_CTRL, CTRL_ENABLE)
        first = env.cycle
        await approach(env, sec, 4_200)
        boundary32 = (sec + 1) * SEC_UNITS << 16
        await env.idle(-(-(boundary32 - env.gen.time32) // env.gen.incr) - before)
        assert len(rises(env.pps_trace, first, env.cycle)) == 1 and env.model.last_sec == sec + 1
        assert env.pps_trace[env.cycle - 1] == (1 if width > 4_000 else 0)
        await env.reset(1, at_rising_edge=at_rising_edge)
        assert env.model.last_sec == 0
        outs = await env.idle(before + 10)
        assert not any(out["pulse"] for out in outs)
        assert env.model.last_sec == sec + 1 and len(env.model.claims) == 1
        claim_cycle = env.model.claims[0][0]
        boundary = first_cycle_of(env, sec + 1, 0)
        assert claim_cycle == boundary - 4 + 3, (claim_cycle, boundary)


async def pin_edge(env, high=1, low=1):
    env.pin = 1
    await env.idle(high)
    env.pin = 0
    await env.idle(low)


@cocotb.test()
async def test_capture_values(dut):
    """Edges at random cycles, read through the registers and compared with the model and with the bus of the
    cycle in which the pin rose (the two-cycle synchronizer delay taken off at the addend)."""
    rng = random.Random(SEED * 71 + 2)
    env = await start(dut)
    await env.write(PPS_CTRL, CTRL_EVT_ENABLE)
    env.gen.set(77, NS_PER_SEC - 20_000, 0)
    await env.idle(10)
    read_back = 0
    for round_index in range(6):
        env.gen.incr = rng.choice([ADDEND_NOMINAL, ns_to_addend(2.95), ns_to_addend(3.07),
                                   rng.randint(ns_to_addend(2.9), ns_to_addend(3.1))])
        await env.idle(12)
        rose = []
        for _ in range(rng.randint(3, 10)):
            await env.idle(rng.randint(0, 30))
            rose.append(env.cycle)
            await pin_edge(env, rng.randint(1, 3), rng.randint(1, 3))
        await env.idle(8)
        stored = [c for c in env.model.captures if c[3]][read_back:]
        assert [c[0] for c in stored] == rose
        for pin_cycle, stamp, epoch, _ in stored:
            valid, value, got_epoch = await env.read_event()
            assert valid == 1 and value == stamp and got_epoch == epoch
            # The bus of the pin's cycle, or one 2^-16 ns above it from the truncated low bits
            delta = ts_to_units(*value) - env.buses[pin_cycle].units()
            assert delta in (0, 1), f"round {round_index}: stamp {value} bus {env.buses[pin_cycle]}"
        read_back += len(stored)
        if round_index == 2:
            env.gen.step(rng.randint(-10**6, 10**6) * SUBNS_ONE)
    # An empty FIFO reads not valid and pops nothing
    valid, value, _ = await env.read_event()
    assert valid == 0 and value == (0, 0, 0)
    assert await env.read(PPS_CNT_EVENTS) == read_back
    env.gen.incr = ADDEND_NOMINAL


@cocotb.test()
async def test_capture_around_second(dut):
    """Edges whose capture reads the first cycles of a second: the delay borrows from the seconds."""
    env = await start(dut)
    await env.write(PPS_CTRL, CTRL_EVT_ENABLE)
    for offset in range(-3, 4):
        env.gen.set(500, NS_PER_SEC - 30, 0x4321)
        await env.idle(10 + offset)
        rose = env.cycle
        await pin_edge(env)
        await env.idle(8)
        valid, value, _ = await env.read_event()
        assert valid == 1
        assert ts_to_units(*value) - env.buses[rose].units() in (0, 1)


@cocotb.test()
async def test_capture_burst_overflow(dut):
    """Twenty edges two cycles apart: sixteen stored, four counted as overflow, the stored ones in order."""
    env = await start(dut)
    await env.write(PPS_CTRL, CTRL_EVT_ENABLE)
    env.gen.set(900, 1000, 0)
    await env.idle(10)
    overflow_pulses = 0
    event_pulses = 0
    rose = []
    for _ in range(20):
        rose.append(env.cycle)
        env.pin = 1
        out = await env.tick()
        event_pulses += out["evt_event"]
        overflow_pulses += out["evt_overflow"]
        env.pin = 0
        out = await env.tick()
        event_pulses += out["evt_event"]
        overflow_pulses += out["evt_overflow"]
    for out in await env.idle(10):
        event_pulses += out["evt_event"]
        overflow_pulses += out["evt_overflow"]
    assert (event_pulses, overflow_pulses) == (16, 4)
    assert await env.read(PPS_CNT_OVERFLOW) == 4
    assert await env.read(PPS_CNT_EVENTS) == 16
    status = await env.read(PPS_STATUS)
    assert (status >> 8) & 0x1F == 16 and status & 4
    for index in range(16):
        valid, value, _ = await env.read_event()
        assert valid == 1
        assert ts_to_units(*value) - env.buses[rose[index]].units() in (0, 1)
    valid, _, _ = await env.read_event()
    assert valid == 0

    # A full FIFO with a pop in the capture's push cycle still drops it
    for _ in range(16):
        await pin_edge(env)
    await env.idle(8)
    await env.read(PPS_EVT_NS)
    await env.read(PPS_EVT_SEC_LO)
    await env.read(PPS_EVT_SEC_HI)
    env.pin = 1
    await env.tick()
    env.pin = 0
    await env.idle(3)
    await env.read(PPS_EVT_SUBNS)
    await env.idle(8)
    assert env.model.cnt_overflow == 5


@cocotb.test()
async def test_event_first_cycle_after_reset(dut):
    """An edge in the first cycle after reset, taken because the event enable is written in that cycle too:
    with the counter restarted with the block (the stamp is held at zero) and with a running bus. A pin held
    high through reset counts as an edge in cycle 0, and without the enable the edge is ignored."""
    env = await start(dut)
    await env.idle(4)
    for restart, held in [(True, False), (False, False), (True, True), (False, True)]:
        env.pin = 1 if held else 0
        if not restart:
            env.gen.set(600, 250, 0x77)
            await env.idle(6)
        await env.reset(1, restart_bus=restart)
        env.pin = 1
        await env.write(PPS_CTRL, CTRL_EVT_ENABLE)
        env.pin = 0
        await env.idle(10)
        assert env.model.cnt_events == 1 and env.model.captures[0][0] == 0
        valid, value, epoch = await env.read_event()
        assert valid == 1
        if restart:
            assert value == (0, 0, 0) and epoch == 0
        else:
            assert ts_to_units(*value) - env.buses[0].units() in (0, 1)

    # Without the enable in cycle 0 the edge is not taken
    await env.reset(1)
    env.pin = 1
    await env.tick()
    await env.write(PPS_CTRL, CTRL_EVT_ENABLE)
    env.pin = 0
    await env.idle(10)
    assert env.model.cnt_events == 0 and await env.read(PPS_CNT_EVENTS) == 0


@cocotb.test()
async def test_one_cycle_reset_mid_operation(dut):
    """A one-cycle reset with seven entries in the event FIFO, edges in the synchronizer and the capture, the pulse
    high under lock, an entry in the EVT_* latch and seconds above 2^32 in the LAST_SEC_HI latch, while the bus
    runs on through the reset cycle. From cycle 0 every output is at its reset value for 64 cycles, the reads of
    EVT_SUBNS in cycle 0 and LAST_SEC_HI in cycle 1 find both latches empty and pop nothing, and every register
    then reads its reset value."""
    await one_cycle_reset_mid_operation(dut, at_rising_edge=False)


@cocotb.test()
async def test_one_cycle_reset_mid_operation_at_rising_edge(dut):
    """The same one-cycle reset in mid-operation, changing just after the rising edges as the top level's reset
    does."""
    await one_cycle_reset_mid_operation(dut, at_rising_edge=True)


async def one_cycle_reset_mid_operation(dut, at_rising_edge):
    env = await start(dut)
    env.locked = 1
    await env.write(PPS_WIDTH, 400)
    await env.write(PPS_LEAD, 20)
    await env.write(PPS_CTRL, CTRL_EVT_ENABLE)
    sec = 0x1234_0000_0100
    env.gen.set(sec, 500_000_000, 0)
    await env.idle(10)
    for _ in range(6):
        await pin_edge(env, 1, 2)

    # Pulse of the next second, then both latches loaded
    await env.write(PPS_CTRL, CTRL_ENABLE | CTRL_LOCK_GATE | CTRL_EVT_ENABLE)
    await approach(env, sec, 60)
    while not env.pps_trace.get(env.cycle - 1, 0):
        await env.tick()
    assert await env.read(PPS_LAST_SEC_LO) == 0x101
    assert await env.read(PPS_EVT_NS) != 0

    # Edges in cycles -7, -5, -3 and -1 of the reset: one stored, the others in flight
    for level in (0, 1, 0, 1, 0, 1, 0):
        env.pin = level
        await env.tick()
    env.pin = 1
    assert env.model.last_sec == sec + 1 and env.pps_trace[env.cycle - 1] == 1
    assert len(env.model.fifo) == 7 and env.model.cnt_pulses == 1

    await env.reset(1, restart_bus=True, at_rising_edge=at_rising_edge, bus_in_reset=True)
    env.pin = 0
    env.locked = 0

    # Accesses from the first cycle after the reset
    check_reset_outputs(env)
    assert await env.read(PPS_EVT_SUBNS) == 0
    check_reset_outputs(env, read_data=False)
    assert await env.read(PPS_LAST_SEC_HI) == 0
    for _ in range(64):
        check_reset_outputs(env)
        await env.tick()
    check_reset_outputs(env)
    await check_register_reset(env)


@cocotb.test()
async def test_random_mix(dut):
    """Random steps, sets, enables, lock, leads, widths, edges and reads, checked every cycle."""
    rng = random.Random(SEED * 71 + 3)
    env = await start(dut)
    await env.write(PPS_CTRL, CTRL_ENABLE | CTRL_EVT_ENABLE)
    env.gen.set(3_000, NS_PER_SEC - 3_000, 0)
    for _ in range(30000):
        roll = rng.random()
        if roll < 0.003:
            await env.write(PPS_CTRL, rng.randint(0, 7))
        elif roll < 0.006:
            await env.write(PPS_LEAD, rng.choice([0, 1, 2, 5, 40, rng.randint(0, 4095)]))
        elif roll < 0.008:
            await env.write(PPS_WIDTH, rng.choice([0, 1, 3, 50, 400]))
        elif roll < 0.05:
            await env.read(rng.choice([PPS_EVT_NS, PPS_EVT_SEC_LO, PPS_EVT_SEC_HI, PPS_EVT_SUBNS, PPS_STATUS]))
        else:
            if rng.random() < 0.004:
                env.gen.step(rng.choice([rng.randint(-300, 300) * SUBNS_ONE,
                                         rng.randint(-2, 2) * SEC_UNITS + rng.randint(-99, 99)]))
            if rng.random() < 0.001:
                env.gen.set(rng.randint(2_000, 4_000), rng.randint(NS_PER_SEC - 2_000, NS_PER_SEC - 1), 0)
            if rng.random() < 0.002:
                env.locked ^= 1
            if rng.random() < 0.02:
                env.pin ^= 1
            if rng.random() < 0.0005:
                env.gen.set(env.gen.time32 // SEC_UNITS // SUBNS_ONE + 1, NS_PER_SEC - 600, 0)
            await env.tick()
    dut._log.info("pulses %d events %d overflow %d claims %d", env.model.cnt_pulses, env.model.cnt_events,
                  env.model.cnt_overflow, len(env.model.claims))
    assert env.checked >= 30000
