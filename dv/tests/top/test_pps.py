"""Pulse per second and event capture at the top level.

A recorder keeps the time bus and the addend that lh_pps receives in every cycle (probed on tod_bus and tod_sts),
the pin and the configuration levels from the register writes. At the end the PPS model runs over the record and
the pin trace must equal its pulses cycle for cycle. Besides, each pulse is placed against the bus itself: it rises
``lead`` cycles before the first bus cycle of the second it marks, and stays high for ``width`` cycles. Captures are
read through the registers and compared exactly with the model.
"""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from env import bring_up
from probes import TOD_BUS, TOD_STS, read_int

from lh_model.pps import Bus, PpsCfg, PpsModel
from lh_model.regs import regs
from lh_model.tod import Ts

R = regs()
CSR_TO_UNIT = 2  # a write's configuration reaches the unit in h + 2
READ_TO_POP = 2  # a read of EVT_SUBNS accepted in cycle a pops the entry in a + 2


class Recorder:
    def __init__(self, env):
        self.env = env
        top = env.dut.dut
        self.bus_sig = top.tod_bus
        self.sts_sig = top.tod_sts
        self.first = None
        self.buses = []
        self.addends = []
        self.pps = []
        self.pins = []
        self.cfg_points = [(0, PpsCfg())]
        self.pops = []
        self.errors = []
        env.cycle_hooks.append(self._on_cycle)
        env.csr_write_hooks.append(self._on_write)
        env.csr_read_hooks.append(self._on_read)

    def restart(self, first):
        """A hard reset: the record starts again at its first cycle."""
        self.first = first
        self.buses, self.addends, self.pps, self.pins, self.pops = [], [], [], [], []
        self.cfg_points = [(0, PpsCfg())]

    def x(self, cycle):
        return cycle - self.first

    def _on_cycle(self, edge):
        cycle = edge - 1
        if self.first is None or cycle < self.first:
            return
        bus = read_int(self.bus_sig)
        sts = read_int(self.sts_sig)
        if bus is None or sts is None:
            self.errors.append(f"X on the bus or status in cycle {cycle}")
            bus, sts = bus or 0, sts or 0
        fields = TOD_BUS.decode(bus)
        self.buses.append(Bus(Ts(fields["sec"], fields["ns"] % 10**9, fields["subns"]), fields["epoch"],
                              bool(fields["stepped"])))
        self.addends.append(TOD_STS.decode(sts, ("addend",))["addend"])
        self.pps.append(read_int(self.env.dut.pps) == 1)
        self.pins.append(read_int(self.env.dut.ext_event) == 1)

    def _on_write(self, wr):
        addr = wr.addr & 0xFFFC
        if self.first is None or addr not in (R.LH_PPS_CTRL, R.LH_PPS_LEAD, R.LH_PPS_WIDTH):
            return
        at = self.x(wr.cycle + CSR_TO_UNIT)
        cfg = self.cfg_points[-1][1]
        if addr == R.LH_PPS_CTRL:
            cfg = PpsCfg(bool(wr.data & R.LH_PPS_CTRL_ENABLE_MASK), bool(wr.data & R.LH_PPS_CTRL_LOCK_GATE_MASK),
                         cfg.lead, cfg.width, bool(wr.data & R.LH_PPS_CTRL_EVT_ENABLE_MASK))
        elif addr == R.LH_PPS_LEAD:
            cfg = PpsCfg(cfg.enable, cfg.lock_gate, wr.data & R.LH_PPS_LEAD_MASK, cfg.width, cfg.evt_enable)
        else:
            cfg = PpsCfg(cfg.enable, cfg.lock_gate, cfg.lead, wr.data, cfg.evt_enable)
        self.cfg_points.append((at, cfg))

    def _on_read(self, rd):
        if self.first is not None and rd.addr & 0xFFFC == R.LH_PPS_EVT_SUBNS:
            self.pops.append(self.x(rd.ar_cycle + READ_TO_POP))

    def cfg(self, x):
        value = self.cfg_points[0][1]
        for start, cfg in self.cfg_points:
            if start <= x:
                value = cfg
        return value

    def model(self):
        n = len(self.buses)

        def at(table, x):
            return table[min(x, n - 1)]

        return PpsModel(lambda x: at(self.buses, x), lambda x: at(self.addends, x), self.cfg,
                        lambda x: False, lambda x: at(self.pins, x))

    def seen_pulses(self):
        out = []
        start = None
        for x, high in enumerate(self.pps):
            if high and start is None:
                start = x
            elif not high and start is not None:
                out.append((start, x - start))
                start = None
        if start is not None:
            out.append((start, None))
        return out

    def second_starts(self):
        """Bus cycles that start a second (sec_edge on the bus copy's source), by the seconds they start."""
        return {self.buses[x].time.sec: x for x in range(1, len(self.buses))
                if self.buses[x].time.sec != self.buses[x - 1].time.sec and not self.buses[x].stepped}


async def read_entry(env):
    ns = await env.csr.read("LH_PPS_EVT_NS")
    lo = await env.csr.read("LH_PPS_EVT_SEC_LO")
    hi = await env.csr.read("LH_PPS_EVT_SEC_HI")
    last = await env.csr.read("LH_PPS_EVT_SUBNS")
    valid = bool(last & R.LH_PPS_EVT_VALID_MASK)
    epoch = (last & R.LH_PPS_EVT_EPOCH_MASK) >> R.LH_PPS_EVT_EPOCH_SHIFT
    return valid, Ts(((hi & 0xFFFF) << 32) | lo, ns, last & R.LH_PPS_EVT_SUBNS_MASK), epoch


def compare_pulses(rec, problems, label):
    model = rec.model()
    claims, want = model.pulses(len(rec.buses) - 5)
    seen = [p for p in rec.seen_pulses() if p[0] <= len(rec.buses) - 5]
    want = [(start, width) if start + width <= len(rec.pps) else (start, None) for start, width in want]
    if seen != want:
        problems.append(f"{label}: pulses (first cycle, width) {seen}, model {want}")
    return claims, want


async def edges(env, cycles):
    """Drive the event pin high in each of `cycles` (absolute) for one cycle."""
    dut = env.dut
    for cycle in sorted(cycles):
        while env.cycle() < cycle:
            await RisingEdge(dut.clk)
        dut.ext_event.value = 1
        await RisingEdge(dut.clk)
        dut.ext_event.value = 0


@cocotb.test()
async def test_pps_position_gating_steps(dut):
    """Pulse position for leads 0, 1, 2, 9, 100 and 4,095 with widths 1, 0, 7, 300, 2 and 1,000, then enable and
    lock gating, a forward set and a forward step across boundaries, and a backward step from just after a boundary
to just before it (no second pulse for that boundary)."""
    env = await bring_up(dut, 400_000)
    rec = Recorder(env)
    rec.restart(env.reset_windows[-1][1])
    problems = []
    placed = []
    await env.csr.write("LH_GLOBAL_IRQ_ENABLE", 0)
    second = 10
    cases = [(0, 1), (1, 0), (2, 7), (9, 300), (100, 2), (4095, 1000)]
    for lead, width in cases:
        # disabled while the set lands, so that the landing second is claimed without a pulse
        await env.csr.write("LH_PPS_CTRL", 0)
        await env.set_time(Ts(second, 999_970_000, 0))
        await env.csr.write("LH_PPS_LEAD", lead)
        await env.csr.write("LH_PPS_WIDTH", width)
        await env.csr.write("LH_PPS_CTRL", R.LH_PPS_CTRL_ENABLE_MASK)
        await ClockCycles(dut.clk, 10_000 + width)
        placed.append((second + 1, lead, max(width, 1)))
        second += 2
    # enable gating, then lock gating with the servo off (never locked)
    for ctrl, label in ((0, "disabled"), (R.LH_PPS_CTRL_ENABLE_MASK | R.LH_PPS_CTRL_LOCK_GATE_MASK, "lock gate")):
        await env.csr.write("LH_PPS_CTRL", ctrl)
        await env.set_time(Ts(second, 999_990_000, 0))
        await ClockCycles(dut.clk, 4_000)
        last = await env.csr.read("LH_PPS_LAST_SEC_LO")
        if last != second + 1:
            problems.append(f"{label}: LAST_SEC {last}, expected the second {second + 1} claimed without a pulse")
        placed.append((second + 1, None, 0))
        second += 2
    status = await env.csr.read("LH_PPS_STATUS")
    if status & R.LH_PPS_STATUS_LOCKED_MASK:
        problems.append(f"PPS_STATUS {status:#x} shows a lock with the servo off")
    # a forward step across the boundary lands outside the window: one pulse four cycles after the bus shows it
    await env.csr.write("LH_PPS_CTRL", R.LH_PPS_CTRL_ENABLE_MASK)
    await env.csr.write("LH_PPS_LEAD", 0)
    await env.csr.write("LH_PPS_WIDTH", 50)
    await env.set_time(Ts(second, 999_990_000, 0))
    await ClockCycles(dut.clk, 100)
    await env.step(20_000 << 16)
    await ClockCycles(dut.clk, 4_000)
    # the boundary after it pulses as usual; a step back from just after it to just before it does not pulse again
    await env.set_time(Ts(second + 1, 999_999_700, 0))
    await ClockCycles(dut.clk, 200)
    await env.step(-(400 << 16) + 3)
    await ClockCycles(dut.clk, 400)
    cnt = await env.csr.read("LH_PPS_CNT_PULSES")
    await ClockCycles(dut.clk, 20)
    claims, want = compare_pulses(rec, problems, "position run")
    if cnt != len(want):
        problems.append(f"CNT_PULSES {cnt}, model {len(want)}")
    # each pulse against the bus: the first cycle of the second it marks, less the lead
    starts = rec.second_starts()
    seen = dict(rec.seen_pulses())
    for sec, lead, width in placed:
        m = starts.get(sec)
        if m is None:
            problems.append(f"the bus never started second {sec}")
            continue
        near = [(x, w) for x, w in seen.items() if m - 5000 <= x <= m + 10]
        if lead is None:
            if near:
                problems.append(f"second {sec}: pulse {near} while gated")
        elif near != [(m - lead, width)]:
            problems.append(f"second {sec}: pulses {near}, expected one at {m - lead} (bus second starts in {m}, "
                            f"lead {lead}) of width {width}")
    stepped = [x for x in range(1, len(rec.buses)) if rec.buses[x].stepped and
               rec.buses[x].time.sec > rec.buses[x - 1].time.sec and rec.buses[x].time.ns > 1_000]
    jump = [x for x in stepped if rec.buses[x].time.sec == second + 1]
    if not jump or jump[0] + 4 not in seen:
        problems.append(f"no pulse four cycles after the forward step across second {second + 1} ({jump})")
    dut._log.info(f"pulses {rec.seen_pulses()}, model claims {len(claims)}, {len(want)} pulses")
    assert not problems and not rec.errors, " | ".join((problems + rec.errors)[:10])
    env.finish()


@cocotb.test()
async def test_event_capture(dut):
    """An edge held through reset (cycle 0, not taken: capture is off after reset), a lone edge, a burst of twenty
    edges two cycles apart (sixteen stored, four dropped), every entry read back and compared with the model, the
    counters and the interrupt bits."""
    env = await bring_up(dut, 200_000)
    rec = Recorder(env)
    # the pin is high through a reset, so it rises in the first cycle after it
    dut.ext_event.value = 1
    first = await env.reset(4)
    rec.restart(first)
    await ClockCycles(dut.clk, 6)
    dut.ext_event.value = 0
    problems = []
    level = (await env.csr.read("LH_PPS_STATUS") & R.LH_PPS_STATUS_EVT_LEVEL_MASK) >> R.LH_PPS_STATUS_EVT_LEVEL_SHIFT
    if level or await env.csr.read("LH_PPS_CNT_EVENTS"):
        problems.append(f"an edge in the first cycle after reset was captured with capture off (level {level})")
    await env.csr.write("LH_GLOBAL_IRQ_ENABLE", R.LH_IRQ_PPS_EVENT_MASK | R.LH_IRQ_PPS_OVERFLOW_MASK)
    await env.set_time(Ts(5, 999_999_000, 0x8000))
    await env.csr.write("LH_PPS_CTRL", R.LH_PPS_CTRL_EVT_ENABLE_MASK)
    await ClockCycles(dut.clk, 20)
    await edges(env, [env.cycle() + 5])
    await ClockCycles(dut.clk, 20)
    entries = [await read_entry(env)]
    # twenty edges two cycles apart across the second boundary
    start = env.cycle() + 200
    await edges(env, [start + 2 * k for k in range(20)])
    await ClockCycles(dut.clk, 20)
    counts = [await env.csr.read(name) for name in ("LH_PPS_CNT_EVENTS", "LH_PPS_CNT_OVERFLOW")]
    irq = await env.csr.read("LH_GLOBAL_IRQ_STATUS")
    for _ in range(17):
        entries.append(await read_entry(env))
    await ClockCycles(dut.clk, 10)
    model = rec.model()
    captures = model.captures(len(rec.buses) - 8, rec.pops)
    stored = [c for c in captures if c.stored]
    expected = [(True, c.time, c.epoch) for c in stored] + [(False, Ts(0, 0, 0), 0)]
    if entries != expected:
        problems.append(f"entries {[(v, str(t), e) for v, t, e in entries]}, model "
                        f"{[(v, str(t), e) for v, t, e in expected]}")
    if counts != [len(stored), len(captures) - len(stored)] or counts != [17, 4]:
        problems.append(f"CNT_EVENTS, CNT_OVERFLOW {counts}, model {[len(stored), len(captures) - len(stored)]}")
    for bit in ("LH_IRQ_PPS_EVENT_MASK", "LH_IRQ_PPS_OVERFLOW_MASK"):
        if not irq & getattr(R, bit):
            problems.append(f"IRQ_STATUS {irq:#x} lacks {bit}")
    # at the nominal addend each stamp is the bus time of the pin's cycle
    for capture in stored:
        bus = rec.buses[capture.pin_cycle]
        if capture.time.units() - bus.time.units() not in (0, 1):
            problems.append(f"capture of cycle {capture.pin_cycle}: {capture.time}, bus {bus.time}")
    if any(c.pin_cycle == 0 for c in captures):
        problems.append("the model took the edge of cycle 0")
    dut._log.info(f"{len(captures)} edges, {len(stored)} stored, entries {[(v, str(t), e) for v, t, e in entries]}")
    assert not problems and not rec.errors, " | ".join((problems + rec.errors)[:10])
    env.finish()
