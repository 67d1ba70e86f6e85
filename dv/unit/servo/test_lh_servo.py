"""Unit tests of lh_servo: every update compared with the bit-exact servo, the loop closed through the plant."""

import copy
import os
from fractions import Fraction

import cocotb
from cocotb.triggers import FallingEdge

from lh_model.servo import (CYCLE_UNITS, DELAY, FREQ, HOLDOVER, START, TRACK, Meas, Plant, Servo, ServoCfg, clamp,
                            normalized_units, wrap_signed)
from lh_model.tod import ADDEND_MIN_DEFAULT, ADDEND_MAX_DEFAULT, ADDEND_NOMINAL, IVAL_PER_SEC, NS_PER_SEC
from servo_p2p import LinkSchedule, P2pServo

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Timing of the servo and of the counter it drives
LATENCY = 160
DROP_LATENCY = 2
HOLD_LATENCY = 16
TAKEN_DELAY = 3
STEPPED_DELAY = 7
ADDEND_STS_DELAY = 2
ADDEND_BUS_DELAY = 8
# measurement after the Sync's arrival, and cycles between measurements when time is compressed
MEAS_LATENCY = 40
GAP = 200

CFG_SIGNALS = {
    "enable": 1, "kp_acq": 16, "ki_acq": 16, "kp_trk": 16, "ki_trk": 16, "delay_shift": 4, "favg_shift": 4,
    "step_thresh": 32, "lock_window": 32, "lock_count": 8, "outlier_mult": 8, "outlier_floor": 32,
    "outlier_max": 8, "holdover_timeout": 32,
}
STATUS_SIGNALS = {
    "state": 0, "locked": 0, "holdover": 0, "step_wait": 0, "last_offset": 64, "delay": 64, "delay_valid": 0,
    "freq": 0, "fbase": 64, "favg": 64, "integ": 64, "dev": 0, "cnt_update": 0, "cnt_drop_epoch": 0,
    "cnt_drop_interval": 0, "cnt_drop_busy": 0, "cnt_freq_skip": 0, "cnt_outlier": 0, "cnt_clamp": 0,
    "cnt_step": 0, "cnt_step_refused": 0, "cnt_extern_step": 0, "cnt_holdover": 0, "link_wait": 0, "cnt_link": 0,
    "cnt_link_drop": 0,
}
MEAS_SIGNALS = {
    "coarse": 1, "ms": 64, "sm": 64, "sm_fresh": 1, "seq_id": 16, "sm_seq_id": 16, "log_interval": 8, "epoch": 4,
    "coarse_sec": 48, "coarse_ns": 32, "coarse_subns": 16,
}
CNT_MOD = 1 << 32


def ns(value):
    return int(round(value * 65536))


class ServoBench:
    """Drives lh_servo cycle by cycle from the falling edge, stands in for lh_tod, and checks every pulse at its
    exact cycle and the whole status at each update against the bit-exact model."""

    def __init__(self, dut, cfg, budget):
        self.dut = dut
        self.cfg = cfg
        self.budget = budget
        self.cycle = 0
        self.start_cycle = 0
        self.epoch = 0
        self.addend = ADDEND_NOMINAL
        self.addend_min = ADDEND_MIN_DEFAULT
        self.addend_max = ADDEND_MAX_DEFAULT
        self.model = P2pServo(copy.copy(cfg), ADDEND_NOMINAL, self.addend_min, self.addend_max)
        self.enable_prev = None
        self.refuse = None
        self.actions = {}  # cycle -> list of stand-in actions
        self.expected = {}  # cycle -> list of expected pulses
        self.status_checks = {}  # cycle -> expected status
        self.last_accept = None
        self.hold_at = None
        self.hold_busy = None
        self.undo = None  # (commit cycle, model before the update)
        self.plant = None
        self.voffset = 0
        self.restart_pulse = 0
        self.steps_seen = []
        self.updates = []
        self.outputs_checked = 0
        self.written = {}
        self.drop_log = []  # (cycle the counter moves, counter)
        self.p2p = 0
        self.link_sample = None
        self.link = LinkSchedule(self)
        self.link_plan = {}  # cycle -> function that gives the link sample of that cycle, or None for none
        self.link_trace = None  # cycle -> (cnt_link, cnt_link_drop, delay), when a test asks for it

    # Signal access
    def put(self, name, value, width=1):
        value &= (1 << width) - 1
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def get(self, name, signed_bits=0):
        value = int(getattr(self.dut, name).value)
        return wrap_signed(value, signed_bits) if signed_bits else value

    def drive_cfg(self):
        for name, width in CFG_SIGNALS.items():
            self.put("cfg_" + name, getattr(self.cfg, name), width)

    def drive_limits(self):
        self.put("tsts_addend", self.addend, 40)
        self.put("tsts_addend_min", self.addend_min, 40)
        self.put("tsts_addend_max", self.addend_max, 40)

    async def start(self, reset_cycles=4):
        self.dut.rst_n.value = 0
        self.put("restart", 0)
        self.put("meas_valid", 0)
        for name, width in MEAS_SIGNALS.items():
            self.put("meas_" + name, 0, width)
        self.drive_cfg()
        self.drive_limits()
        self.put("tsts_evt_servo_taken", 0)
        self.put("tsts_evt_servo_refused", 0)
        self.put("tod_epoch", 0, 4)
        self.put("tod_stepped", 0)
        self.put("tod_sec_edge", 0)
        self.put("tod_sec", 0, 48)
        self.put("tod_ns", 0, 32)
        self.put("tod_subns", 0, 16)
        self.put("p2p", self.p2p)
        self.put("link_valid", 0)
        self.put("link_delay", 0, 64)
        self.put("link_seq_id", 0, 16)
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.start_cycle = self.cycle

    # Expectations
    def expect(self, cycle, kind, value=None):
        self.expected.setdefault(cycle, []).append((kind, value))

    def expect_status(self, cycle, only=None):
        status = self.model.status()
        if only is not None:
            status = {name: status[name] for name in only}
        self.status_checks[cycle] = status

    def model_epoch(self):
        return self.epoch

    # One cycle
    def _observe(self, c):
        seen = []
        if self.get("cmd_step_wr"):
            fields = (self.get("cmd_step_sec", 48), self.get("cmd_step_ns"), self.get("cmd_step_subns"))
            seen.append(("step", fields))
            self._stand_in_step(c, fields)
        if self.get("cmd_addend_wr"):
            value = self.get("cmd_addend")
            seen.append(("addend", value))
            self._stand_in_addend(c, value)
        for kind in ("evt_step", "evt_lock", "evt_holdover"):
            if self.get("sts_" + kind):
                seen.append((kind, None))
        if self.get("sts_upd_valid"):
            seen.append(("upd", (self.get("sts_upd_offset", 64), self.get("sts_upd_freq", 64))))
        expected = self.expected.pop(c, [])
        assert sorted(seen, key=repr) == sorted(expected, key=repr), \
            f"cycle {c}: pulses seen {seen}, expected {expected}"

        # own follows enable one cycle later, and no command goes out without it
        own = self.get("cmd_own")
        if self.enable_prev is not None:
            assert own == self.enable_prev, f"cycle {c}: own {own}, enable one cycle earlier {self.enable_prev}"
        if not own:
            assert not any(kind in ("step", "addend") for kind, _ in seen), f"cycle {c}: command without own"

        if c in self.status_checks:
            self.check_status(c, self.status_checks.pop(c))
        if self.link_trace is not None:
            self.link_trace[c] = (self.get("sts_cnt_link"), self.get("sts_cnt_link_drop"), self.get("sts_delay", 64))

    def check_status(self, c, expected):
        # drop counters move two cycles after their measurement, whenever the snapshot was taken
        expected = dict(expected)
        for name in ("cnt_drop_epoch", "cnt_drop_interval", "cnt_drop_busy"):
            if name in expected:
                expected[name] = getattr(self.model, name) - sum(1 for cycle, counter in self.drop_log
                                                                 if counter == name and cycle > c)
        # the link sample fields, and the filtered delay in peer-to-peer mode, from their own schedule
        if "delay" in expected:
            link = self.link.expected(c)
            expected.update(link_wait=int(bool(link["p2p"]) and not link["delay_valid"]), cnt_link=link["cnt_link"],
                            cnt_link_drop=link["cnt_link_drop"])
            if link["p2p"]:
                expected.update(delay=link["delay"], delay_valid=link["delay_valid"])
        got = {name: self.get("sts_" + name, bits) for name, bits in STATUS_SIGNALS.items()}
        wrong = [(name, got[name], expected[name]) for name in expected
                 if (expected[name] % CNT_MOD if name.startswith("cnt_") else expected[name]) != got[name]]
        assert not wrong, f"cycle {c}: (field, rtl, model) {wrong}"
        self.outputs_checked += 1

    def _stand_in_step(self, c, fields):
        self.steps_seen.append((c, fields))
        if self.refuse is not None:
            self.actions.setdefault(c + self.refuse, []).append(("refused", None))
            return
        self.actions.setdefault(c + TAKEN_DELAY, []).append(("taken", None))
        self.actions.setdefault(c + STEPPED_DELAY, []).append(("stepped", normalized_units(*fields)))
        if self.plant is not None:
            self.plant.apply_step(c + self.voffset + STEPPED_DELAY, normalized_units(*fields))

    def _stand_in_addend(self, c, value):
        used = clamp(value, self.addend_min, self.addend_max)
        self.actions.setdefault(c + ADDEND_STS_DELAY, []).append(("addend", used))
        if self.plant is not None:
            self.plant.set_addend(c + self.voffset + ADDEND_BUS_DELAY, used)

    def _seen(self):
        """Whether the servo sees a bus step or a counter answer in this cycle: enable is 1 in this cycle and the
        one before, and no restart pulse comes in it."""
        return bool(self.cfg.enable) and self.enable_prev != 0 and not self.restart_pulse

    def _act(self, c):
        taken = refused = stepped = 0
        for kind, value in self.actions.pop(c, []):
            if kind == "taken":
                taken = 1
            elif kind == "refused":
                refused = 1
                # an answer that finds no wait, after a restart or enable going low, is ignored
                if self._seen() and self.model.step_wait:
                    self.model.step_done(False)
            elif kind == "stepped":
                stepped = 1
                self.epoch = (self.epoch + 1) % 16
                if self._seen() and self.model.step_wait:
                    self.model.step_done(True)
                else:
                    self._extern_step(c)
            elif kind == "extern":
                stepped = 1
                self.epoch = (self.epoch + 1) % 16
                self._extern_step(c)
            elif kind == "addend":
                self.addend = value
        self.put("tsts_evt_servo_taken", taken)
        self.put("tsts_evt_servo_refused", refused)
        self.put("tod_stepped", stepped)
        self.put("tod_epoch", self.epoch, 4)
        self.drive_limits()
        now = (c - self.start_cycle) * 3
        self.put("tod_ns", now % NS_PER_SEC, 32)
        self.put("tod_sec", now // NS_PER_SEC, 48)

    def _extern_step(self, c):
        if not self._seen():
            return
        if self.undo is not None and self.undo[0] > c:
            # the update in progress is not committed and its measurement counts as dropped for its epoch
            commit, before = self.undo
            self.expected.pop(commit, None)
            self.status_checks.pop(commit, None)
            # measurements dropped while the update ran stay counted
            for name in ("cnt_drop_epoch", "cnt_drop_interval", "cnt_drop_busy"):
                setattr(before, name, getattr(self.model, name))
            self.model = before
            self.model.cnt_drop_epoch += 1
            self.undo = None
        self.model.extern_step()

    def _holdover(self, c):
        if self.hold_at is None or c != self.hold_at:
            return
        self.hold_at = None
        result = self.model.holdover_expire()
        if result is None:
            return
        for value in result.addends:
            self.expect(c + HOLD_LATENCY, "addend", value)
        self.expect(c + HOLD_LATENCY, "evt_holdover")
        self.expect_status(c + HOLD_LATENCY)
        self.hold_busy = (c, c + HOLD_LATENCY)
        self.link.hold_start(c)

    async def tick(self):
        c = self.cycle
        assert c - self.start_cycle < self.budget, f"cycle watchdog: {self.budget} cycles"
        self._observe(c)
        self._act(c)
        self._holdover(c)
        plan = self.link_plan.pop(c, None)
        value = plan() if plan is not None else None
        if value is not None:
            self.put("link_delay", value, 64)
            self.put("link_valid", 1)
            self.link_sample = value
        self.link.record_inputs(c, self.cfg.enable, self.enable_prev, self.restart_pulse, self.p2p, self.link_sample)
        self.link.step(c)
        self.put("p2p", self.p2p)
        if self.enable_prev and not self.cfg.enable:
            self.model.disable()
        self.enable_prev = self.cfg.enable
        self.put("restart", self.restart_pulse)
        self.restart_pulse = 0
        await FallingEdge(self.dut.clk)
        self.put("meas_valid", 0)
        self.put("link_valid", 0)
        self.link_sample = None
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def until(self, cycle):
        while self.cycle < cycle:
            await self.tick()

    # Measurements
    def busy(self, a):
        if self.last_accept is not None and a - self.last_accept < LATENCY:
            return True
        if a == self.hold_at and self.cfg.holdover_timeout and self.model.state in (FREQ, DELAY, TRACK):
            return True
        span = self.hold_busy
        return span is not None and span[0] <= a < span[1]

    async def send(self, meas):
        """Send one measurement in this cycle and set up every expectation of it. Returns the model's Result."""
        a = self.cycle
        for name, width in MEAS_SIGNALS.items():
            self.put("meas_" + name, getattr(meas, name), width)
        self.put("meas_valid", 1)
        if not self.cfg.enable:
            await self.tick()
            return None
        # the measurement meets the bus epoch of its own cycle, after a step in that cycle
        epoch = self.epoch + sum(1 for kind, _ in self.actions.get(a, []) if kind in ("stepped", "extern"))
        busy = self.busy(a)
        accepted = meas.epoch == epoch % 16 and not self.model.step_wait and not busy and \
            -16 <= meas.log_interval <= 3
        if accepted:
            self.link.apply_early(a)
        before = copy.deepcopy(self.model)
        result = self.model.measure(meas, epoch % 16, busy=busy)
        assert accepted == (result.drop is None)
        if result.drop:
            self.drop_log.append((a + DROP_LATENCY, "cnt_drop_" + result.drop))
            # with an update in flight, or a step of this cycle still to act, only the drop counter can be
            # compared yet
            in_flight = self.undo is not None and self.undo[0] > a
            span = self.hold_busy
            in_flight = in_flight or (span is not None and span[0] <= a < span[1]) or epoch != self.epoch
            self.expect_status(a + DROP_LATENCY, only=("cnt_drop_" + result.drop,) if in_flight else None)
        else:
            self.last_accept = a
            self.undo = (a + LATENCY, before)
            self.link.update_start(a + 1)
            commit = a + LATENCY
            for value in result.addends:
                self.expect(commit, "addend", value)
            for fields in result.steps:
                self.expect(commit, "step", fields)
            if result.evt_step:
                self.expect(commit, "evt_step")
            if result.evt_lock:
                self.expect(commit, "evt_lock")
            if result.upd is not None:
                self.expect(commit, "upd", result.upd)
                self.updates.append(result.upd)
            self.expect_status(commit)
            if self.cfg.holdover_timeout:
                self.hold_at = a + self.cfg.holdover_timeout * 1024
        await self.tick()
        return result

    async def settle(self):
        """Run past the last update and check the whole status once more."""
        if self.last_accept is not None:
            await self.until(self.last_accept + LATENCY + STEPPED_DELAY + 4)
        self.undo = None
        await self.idle(2)
        self.check_status(self.cycle, self.model.status())
        assert not self.expected or min(self.expected) >= self.cycle, f"pulses never seen: {self.expected}"

    # Closed loop through the plant
    async def run_plant(self, plant, syncs, lost=(), modify=None, real_time=False, on_update=None):
        """Feed syncs Syncs of the plant. Time is compressed (GAP cycles per measurement) unless real_time, in
        which case the simulation waits the plant's own interval."""
        self.plant = plant
        records = []
        for index in range(syncs):
            # the Sync is formed only once the commands before its arrival have reached the plant
            if plant.seq in lost:
                plant.sync(lost=True)
                continue
            if real_time:
                await self.until(plant.peek_arrival() // CYCLE_UNITS + MEAS_LATENCY - self.voffset)
            else:
                target = self.cycle if self.last_accept is None else max(self.cycle, self.last_accept + GAP)
                await self.until(target)
            event = plant.sync()
            if not real_time:
                self.voffset = event.cycle + MEAS_LATENCY - self.cycle
            meas = event.meas if modify is None else modify(index, event.meas)
            offset = plant.offset_at(event.arrival)
            result = await self.send(meas)
            if os.environ.get("SERVO_TRACE"):
                self.dut._log.info(f"seq {meas.seq_id} drop {result and result.drop} state {self.model.state} "
                                   f"e {self.model.last_offset / 65536:.2f} offset {offset / 65536:.2f} "
                                   f"addends {result and result.addends} steps {result and result.steps}")
            records.append((event, offset, result, meas))
            if on_update is not None:
                await on_update(index, event, result)
        await self.settle()
        return records

    async def send_link(self, delay, seq_id=0):
        """One link delay sample in this cycle."""
        self.put("link_delay", delay, 64)
        self.put("link_seq_id", seq_id, 16)
        self.put("link_valid", 1)
        self.link_sample = delay
        await self.tick()

    async def restart(self):
        """A restart pulse in this cycle, with the delay mechanism of self.p2p; the servo starts over with the
        addend in use."""
        self.restart_pulse = 1
        await self.tick()
        self.model.p2p = bool(self.p2p)
        self.model.restart(self.addend)
        self.last_accept = None
        self.undo = None
        await self.idle(4)
        self.check_status(self.cycle, self.model.status())

    def model_check_end(self):
        assert self.outputs_checked > 0


async def bench(dut, cfg=None, budget=400_000, **limits):
    env = ServoBench(dut, cfg or ServoCfg(), budget)
    for name, value in limits.items():
        setattr(env, name, value)
    env.model.addend_min = env.addend_min
    env.model.addend_max = env.addend_max
    await env.start()
    return env


def true_offsets(records):
    return [offset / 65536 for _, offset, _, _ in records]


@cocotb.test()
async def test_dr17_one_second(dut):
    """DR-17 at a real 1 s interval: 50 ppm, Delay_Req half an interval after the Sync; the filtered delay keeps
    no drift. The first interval after each step drifts 50 us, beyond the step threshold, and is anchored."""
    env = await bench(dut, ServoCfg())
    plant = Plant(ppm=50, master_start_ns=5_000_000, delay_ms_ns=600, delay_sm_ns=600, log_interval=0,
                  dreq_fraction=0.5, seed=SEED)
    records = await env.run_plant(plant, 200)
    model = env.model
    assert model.locked and model.state == TRACK
    true_delay = plant.true_delay() / 65536
    delay = model.d / 65536
    assert abs(delay - true_delay) < 3.0, f"filtered delay {delay} ns, true {true_delay} ns"
    # Delay_Reqs sent before the frequency correction carry tens of microseconds of drift
    first_fresh = [meas for _, _, result, meas in records if meas.sm_fresh]
    assert any(abs((m.ms + m.sm) / 2 / 65536 - true_delay) > 1000 for m in first_fresh[:3])
    offsets = true_offsets(records)
    assert max(abs(value) for value in offsets[64:]) < 2.0, max(abs(value) for value in offsets[64:])
    env.model_check_end()


@cocotb.test()
async def test_dr11_lost_sync(dut):
    """DR-11: the Sync after the anchor is lost, so the estimate spans two intervals; the loop still locks
    within target 2's limit. A gap of more than 16 Syncs replaces the anchor instead."""
    env = await bench(dut, ServoCfg())
    plant = Plant(ppm=50, master_start_ns=3_000, delay_ms_ns=400, delay_sm_ns=400, log_interval=-16, seed=SEED)
    # Sync 0 steps, Sync 1 anchors, Sync 2 is lost, Sync 3 gives the estimate over n = 2
    records = await env.run_plant(plant, 200, lost={2})
    states = [result.drop or result for _, _, result, _ in records]
    assert env.model.cnt_freq_skip == 0 and env.model.locked
    anchor_ms = records[1][3].ms
    estimate = records[2]
    assert estimate[0].seq == 3
    assert estimate[2].addends, "no frequency estimate at the Sync after the lost one"
    # the estimate removes the drift of one interval, not of two
    drift = abs(estimate[3].ms - anchor_ms) / 2
    per_interval = plant.interval * 50 / 1e6
    assert abs(drift - per_interval) < 0.05 * per_interval, (drift, per_interval, states[:4])
    offsets = true_offsets(records)
    assert max(abs(value) for value in offsets[64:]) < 2.0

    # A gap of 17 Syncs after a new anchor: the anchor is replaced and counted
    env.actions.setdefault(env.cycle + 5, []).append(("extern", None))
    plant.apply_step(env.cycle + env.voffset + 5, ns(200))
    await env.idle(20)
    seq0 = plant.seq
    await env.run_plant(plant, 40, lost=set(range(seq0 + 1, seq0 + 18)))
    assert env.model.cnt_freq_skip >= 1
    env.model_check_end()


@cocotb.test()
async def test_dr13_step_subns(dut):
    """DR-13: steps whose subns part is exact, over the whole range of the comparisons (-3 s to 3 s)."""
    env = await bench(dut, ServoCfg(step_thresh=0))
    cases = [
        # ms in 2^-16 ns, step fields the spec gives for -ms
        (ns(1.5), (-1, 999_999_998, 0x8000)),
        (-ns(1.5), (0, 1, 0x8000)),
        (5_000 * 65536 + 0x1235, (-1, 999_994_999, 0xEDCB)),
        (-(123_456_789 * 65536 + 0x0001), (0, 123_456_789, 0x0001)),
        (2 * IVAL_PER_SEC + 7 * 65536 + 0x00FF, (-3, 999_999_992, 0xFF01)),
        (-(2 * IVAL_PER_SEC + 999_999_999 * 65536 + 0xFFFF), (2, 999_999_999, 0xFFFF)),
        (-IVAL_PER_SEC, (1, 0, 0)),
    ]
    seq = 100
    for ms, fields in cases:
        # a restart before each, because the sample after a step is an anchor whatever its size
        await env.restart()
        result = await env.send(Meas(ms=ms, seq_id=seq, log_interval=-3, epoch=env.epoch))
        seq += 1
        assert result.steps == [fields], (ms, result.steps, fields)
        await env.settle()
    assert [fields for _, fields in env.steps_seen] == [fields for _, fields in cases]
    assert env.model.cnt_step == len(cases)
    env.model_check_end()


async def lock_up(env, plant, syncs=120, **kwargs):
    records = await env.run_plant(plant, syncs, **kwargs)
    assert env.model.locked, "no lock"
    return records


@cocotb.test()
async def test_outlier_bursts(dut):
    """Bursts of outliers shorter than, equal to and longer than outlier_max: the first outlier_max are dropped and
    counted, the next one is used."""
    cfg = ServoCfg(outlier_max=3)
    env = await bench(dut, cfg)
    plant = Plant(ppm=-20, master_start_ns=2_000, delay_ms_ns=300, delay_sm_ns=300, var_ms_ns=2, var_sm_ns=2,
                  log_interval=-12, seed=SEED)
    await lock_up(env, plant)
    # a burst of 6 loses 5: three dropped, the fourth used, and the fifth and sixth are outliers again
    for length, lost in ((1, 1), (2, 2), (3, 3), (4, 3), (6, 5)):
        before = env.model.cnt_outlier
        start = plant.seq

        def bump(index, meas, start=start, length=length):
            if start <= meas.seq_id < start + length:
                return Meas(**{**meas.__dict__, "ms": meas.ms + ns(400)})
            return meas
        records = await env.run_plant(plant, length + 12, modify=bump)
        dropped = env.model.cnt_outlier - before
        assert dropped == lost, (length, dropped)
        if length > cfg.outlier_max:
            used = [result for _, _, result, meas in records if meas.seq_id == start + cfg.outlier_max]
            assert used and used[0].upd is not None
    env.model_check_end()


@cocotb.test()
async def test_holdover_and_reacquire(dut):
    """Holdover after holdover_timeout * 1024 quiet cycles at the averaged frequency, then re-acquisition without a
    step. Real time at logSyncInterval -16 (5,086 cycles per Sync), timeout 8 (8,192 cycles)."""
    cfg = ServoCfg(holdover_timeout=8)
    env = await bench(dut, cfg, budget=900_000)
    plant = Plant(ppm=30, master_start_ns=2_000, delay_ms_ns=250, delay_sm_ns=250, log_interval=-16, seed=SEED)
    await lock_up(env, plant, syncs=90, real_time=True)
    steps = env.model.cnt_step
    seq0 = plant.seq
    await env.run_plant(plant, 30, lost=set(range(seq0, seq0 + 6)), real_time=True)
    assert env.model.cnt_holdover == 1
    assert env.model.cnt_step == steps, "re-acquisition stepped"
    assert env.model.state == TRACK and not env.model.holdover
    env.model_check_end()


@cocotb.test()
async def test_frequency_clamp(dut):
    """A clamp range narrower than the frequency error: the written addend stays at the bound and clamps count."""
    addend_max = ADDEND_NOMINAL + (ADDEND_NOMINAL >> 20)  # about +1 ppm
    env = await bench(dut, ServoCfg(), addend_min=ADDEND_NOMINAL - (ADDEND_NOMINAL >> 20), addend_max=addend_max)
    plant = Plant(ppm=40, master_start_ns=2_000, delay_ms_ns=300, delay_sm_ns=300, log_interval=-10, seed=SEED)
    await env.run_plant(plant, 40)
    assert env.model.cnt_clamp > 0
    assert env.model.freq == addend_max and env.addend == addend_max
    env.model_check_end()


@cocotb.test()
async def test_log_intervals(dut):
    """logSyncInterval -7 to +1 each locking, the bounds -16 and 3 accepted, and intervals outside dropped."""
    env = await bench(dut, ServoCfg(), budget=1_500_000)
    for log_interval in range(-7, 2):
        await env.restart()
        plant = Plant(ppm=5, master_start_ns=4_000, delay_ms_ns=350, delay_sm_ns=350, log_interval=log_interval,
                      seed=SEED + log_interval, epoch=env.epoch)
        records = await env.run_plant(plant, 70)
        assert env.model.locked, f"L {log_interval}: no lock"
        offsets = true_offsets(records)
        assert abs(offsets[-1]) < 2.0, (log_interval, offsets[-1])
    for log_interval in (-16, 3):
        await env.restart()
        plant = Plant(ppm=1, master_start_ns=4_000, delay_ms_ns=350, delay_sm_ns=350, log_interval=log_interval,
                      seed=SEED, epoch=env.epoch)
        await env.run_plant(plant, 12)
        assert env.model.state in (DELAY, TRACK), log_interval
    dropped = env.model.cnt_drop_interval
    for log_interval in (4, -17, 127, -128):
        await env.until(env.cycle + GAP)
        await env.send(Meas(ms=ns(10), seq_id=1, log_interval=log_interval, epoch=env.epoch))
    await env.settle()
    assert env.model.cnt_drop_interval == dropped + 4
    env.model_check_end()


@cocotb.test()
async def test_coarse_from_2026(dut):
    """A counter at zero against a grandmaster at 2026-01-01 (TAI): a coarse step, then a lock."""
    env = await bench(dut, ServoCfg())
    tai_2026 = 1_767_225_600 + 37
    plant = Plant(ppm=50, master_start_ns=Fraction(2 * (tai_2026 * NS_PER_SEC + 123_456_789) + 1, 2),
                  delay_ms_ns=400, delay_sm_ns=400,
                  log_interval=-14, seed=SEED)
    records = await env.run_plant(plant, 150)
    first = records[0][3]
    assert first.coarse == 1
    assert env.steps_seen[0][1][0] == tai_2026 or env.steps_seen[0][1][0] == tai_2026 - 1
    assert env.model.locked
    offsets = true_offsets(records)
    assert max(abs(value) for value in offsets[64:]) < 2.0
    env.model_check_end()


@cocotb.test()
async def test_register_step(dut):
    """An epoch change the servo did not command: START, integrator and lock cleared, counted; an update in progress
    is not committed; measurements of the old epoch are dropped; the loop locks again."""
    env = await bench(dut, ServoCfg())
    plant = Plant(ppm=15, master_start_ns=2_000, delay_ms_ns=300, delay_sm_ns=300, log_interval=-13, seed=SEED)
    await lock_up(env, plant)
    # register step well between updates
    env.actions.setdefault(env.cycle + 10, []).append(("extern", None))
    plant.apply_step(env.cycle + env.voffset + 10, ns(-300))
    await env.idle(30)
    assert env.model.cnt_extern_step == 1 and env.model.state == START and not env.model.locked
    await env.settle()
    # a register step during an update
    event = plant.sync()
    env.voffset = event.cycle + MEAS_LATENCY - env.cycle
    await env.send(event.meas)
    env.actions.setdefault(env.cycle + 60, []).append(("extern", None))
    plant.apply_step(env.cycle + env.voffset + 60, ns(120))
    await env.idle(LATENCY + 20)
    assert env.model.cnt_extern_step == 2
    await env.settle()
    # a measurement of the old epoch
    stale = Meas(ms=ns(5), seq_id=7, log_interval=-13, epoch=(env.epoch - 1) % 16)
    dropped = env.model.cnt_drop_epoch
    await env.send(stale)
    await env.settle()
    assert env.model.cnt_drop_epoch == dropped + 1
    await lock_up(env, plant, syncs=150)
    env.model_check_end()


@cocotb.test()
async def test_restart_and_enable(dut):
    """A restart pulse re-initializes the servo with the addend in use and keeps the counters; an update in
    progress is abandoned. Disabled, the servo ignores measurements and sends nothing; enabling re-initializes."""
    env = await bench(dut, ServoCfg())
    plant = Plant(ppm=25, master_start_ns=2_000, delay_ms_ns=300, delay_sm_ns=300, log_interval=-13, seed=SEED)
    await lock_up(env, plant)
    counters = env.model.cnt_update
    # restart in the middle of an update
    event = plant.sync()
    env.voffset = event.cycle + MEAS_LATENCY - env.cycle
    await env.send(event.meas)
    commit, before = env.undo
    await env.idle(50)
    env.expected.pop(commit, None)
    env.status_checks.pop(commit, None)
    env.model = before
    env.restart_pulse = 1
    await env.tick()
    env.model.restart(env.addend)
    env.undo = None
    env.last_accept = None
    await env.idle(LATENCY)
    env.check_status(env.cycle, env.model.status())
    assert env.model.cnt_update == counters and env.model.state == START
    await lock_up(env, plant, syncs=140)

    # disabled: nothing counted, nothing sent
    env.cfg.enable = 0
    env.drive_cfg()
    await env.idle(3)
    status = env.model.status()
    for _ in range(3):
        event = plant.sync()
        await env.send(event.meas)
        await env.idle(GAP)
    env.check_status(env.cycle, status)
    env.cfg.enable = 1
    env.drive_cfg()
    await env.tick()
    env.model.restart(env.addend)
    env.last_accept = None
    await env.idle(4)
    env.check_status(env.cycle, env.model.status())
    await lock_up(env, plant, syncs=140)
    env.model_check_end()


@cocotb.test()
async def test_step_refused(dut):
    """Steps the counter refuses, at one and at three cycles: step_wait clears and the refusal counts."""
    env = await bench(dut, ServoCfg())
    for delay in (1, 3):
        env.refuse = delay
        await env.restart()
        result = await env.send(Meas(ms=ns(50_000), seq_id=1, log_interval=-10, epoch=env.epoch))
        assert result.steps
        await env.settle()
        assert not env.model.step_wait
    assert env.model.cnt_step_refused == 2
    env.refuse = None
    env.model_check_end()


@cocotb.test()
async def test_busy_drop(dut):
    """A measurement less than 160 cycles after an accepted one is dropped as busy; at 160 it is accepted."""
    env = await bench(dut, ServoCfg())
    await env.send(Meas(ms=ns(10), seq_id=1, log_interval=-10, epoch=env.epoch))
    await env.send(Meas(ms=ns(11), seq_id=2, log_interval=-10, epoch=env.epoch))
    await env.until(env.last_accept + LATENCY - 1)
    await env.send(Meas(ms=ns(12), seq_id=3, log_interval=-10, epoch=env.epoch))
    await env.send(Meas(ms=ns(13), seq_id=4, log_interval=-10, epoch=env.epoch))
    await env.settle()
    assert env.model.cnt_drop_busy == 2 and env.model.cnt_update == 2
    env.model_check_end()


@cocotb.test()
async def test_reset_while_locked(dut):
    """A reset while locked (one cycle, then eight), with a measurement in the first cycle after it."""
    env = await bench(dut, ServoCfg())
    plant = Plant(ppm=-35, master_start_ns=2_000, delay_ms_ns=300, delay_sm_ns=300, log_interval=-13, seed=SEED)
    await lock_up(env, plant)
    for length in (1, 8):
        await env.idle(7)
        dut.rst_n.value = 0
        for _ in range(length):
            await FallingEdge(dut.clk)
            env.cycle += 1
        dut.rst_n.value = 1
        env.expected.clear()
        env.status_checks.clear()
        env.actions.clear()
        env.model = Servo(copy.copy(env.cfg), ADDEND_NOMINAL, env.addend_min, env.addend_max)
        env.last_accept = None
        env.hold_at = None
        env.undo = None
        env.enable_prev = None
        event = plant.sync()
        env.voffset = event.cycle + MEAS_LATENCY - env.cycle
        result = await env.send(event.meas)
        assert result.drop is None
        await env.settle()
        assert env.model.cnt_update == 1
    await lock_up(env, plant, syncs=140)
    env.model_check_end()


@cocotb.test()
async def test_holdover_boundaries(dut):
    """With holdover_timeout 1 (1,024 cycles): a measurement in the cycle before holdover starts is accepted and holds
    it off; measurements in the 16 cycles from the start on are dropped as busy; holdover shows 16 cycles after its
    start, once, and the next measurement leaves it."""
    env = await bench(dut, ServoCfg(holdover_timeout=1))
    await env.send(Meas(ms=ns(20), seq_id=1, log_interval=-8, epoch=env.epoch))
    await env.until(env.last_accept + LATENCY)
    await env.send(Meas(ms=ns(21), seq_id=2, log_interval=-8, epoch=env.epoch))
    assert env.model.state == DELAY
    await env.until(env.hold_at - 1)
    await env.send(Meas(ms=ns(22), seq_id=3, log_interval=-8, epoch=env.epoch))
    assert env.model.cnt_holdover == 0
    start = env.hold_at
    for offset in (0, 7, 15):
        await env.until(start + offset)
        await env.send(Meas(ms=ns(23), seq_id=4, log_interval=-8, epoch=env.epoch))
    await env.until(start + HOLD_LATENCY + 1)
    assert env.model.cnt_holdover == 1 and env.model.state == HOLDOVER and env.model.cnt_drop_busy == 3
    await env.idle(3000)
    assert env.model.cnt_holdover == 1
    await env.send(Meas(ms=ns(24), seq_id=5, log_interval=-8, epoch=env.epoch))
    await env.settle()
    assert env.model.state == TRACK and not env.model.holdover
    env.model_check_end()
