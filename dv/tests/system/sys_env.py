"""The whole block at the top level: the record bench (feeds, memory, ring, matcher and histogram models), the PTP
bench (grandmaster, parser and engine models) and, around them, the servo's commands fed into the time model, the
servo model, and the invariant checks on the time bus."""

import bisect
import json
import os
import sys
from array import array
from collections import deque

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "top"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "rec"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "ptp"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from lh_model.matcher import MatcherModel, ScrubFollower, age_threshold, note_mark  # noqa: E402
from lh_model.servo import Meas, Servo, ServoCfg, ServoOrder  # noqa: E402
from lh_model.tod import Ts  # noqa: E402

from env import TestbenchError  # noqa: E402
from probes import ELAPSED, MEAS, SERVO_CMD, TOD_BUS, TOD_STS, ServoInputs, read_int  # noqa: E402
from rec_env import ACCEPT_TO_LOOKUP, NS_PER_CYCLE, RecBench  # noqa: E402

# the counter shows a step taken in cycle k on the bus from k + 7
STEP_TO_BUS = 7

# bit positions in the packed command and bus
CMD_STROBES = 1 << SERVO_CMD.slices["addend_wr"][0] | 1 << SERVO_CMD.slices["step_wr"][0]
BUS_STEPPED = TOD_BUS.slices["stepped"][0]
BUS_SEC_EDGE = TOD_BUS.slices["sec_edge"][0]
BUS_EPOCH, EPOCH_BITS, _ = TOD_BUS.slices["epoch"]
EPOCH_MASK = (1 << EPOCH_BITS) - 1
BUS_TIME = TOD_BUS.slices["subns"][0]
BUS_NS, NS_BITS, _ = TOD_BUS.slices["ns"]
NS_MASK = (1 << NS_BITS) - 1
COUNT_LOW = ELAPSED.slices["count"][0]
MARK_VALID = ELAPSED.slices["mark_valid"][0]
COUNT_MASK = (1 << ELAPSED.slices["count"][1]) - 1

# Cycles around an operation in which the matcher may take the elapsed count: the lookup cycles of the record
# bench's router model can be a few cycles off under load, and the matcher registers the count.
ELAPSED_MARGIN = 6


_int = read_int


class TimingWatch:
    """Runs in every cycle after the edge, on the values of the cycle that just ended.

    * The servo's commands (``servo_cmd``) go into the time model as the counter's own commands, in the cycle the
      counter sees them, so the model follows the addend and the steps the servo actually commands.
    * The time bus (``u_tod``'s output) is compared in every cycle with the model, and checked never to go
      backward except in the cycle a commanded step or set shows on it with a new epoch.
    * Every measurement (``meas``) is given to the bit-exact servo model with the bus epoch of its cycle, and the
      addends and steps the servo commands are compared, in order, with the model's. The model follows the
      servo's ``enable`` and restart, ``stepped`` on the bus and the counter's answers to a servo step in every
      cycle, so a bus step the servo did not command discards an update up to its commit cycle.
    """

    def __init__(self, env, servo_cfg=None):
        self.env = env
        top = env.dut.dut
        self.cmd_sig = top.servo_cmd
        self.bus_sig = top.tod_bus
        self.sts_sig = top.tod_sts
        self.meas_valid = top.meas_valid
        self.meas_sig = top.meas
        for handle, packed in ((self.cmd_sig, SERVO_CMD), (self.bus_sig, TOD_BUS), (self.meas_sig, MEAS),
                               (self.sts_sig, TOD_STS)):
            if len(handle) != packed.width:
                raise AssertionError(f"{handle._name} is {len(handle)} bits, the package layout gives {packed.width}")
        self.servo = Servo(servo_cfg or ServoCfg(), exact=True)
        self.order = ServoOrder([self.servo])
        self.inputs = ServoInputs(env)
        self.errors = []
        self.bus_checked = 0
        self.prev = None
        self.commanded = set()  # cycles in which a commanded step or set may show on the bus
        self.cmd_seen = {"addend": deque(), "step": deque()}
        self.cmd_model = {"addend": deque(), "step": deque()}
        self.cmd_compared = {"addend": 0, "step": 0}
        self.steps = []  # (cycle, fields) of every servo step
        self.addends = []  # (cycle, addend) of every servo addend write
        self.meas_count = 0
        self.drops = 0
        self.lock_cycle = None
        self.second_edges = []  # bus cycles with sec_edge
        self.pps_rises = []  # (first high cycle, width) of every pulse on the pin
        self.pps_start = None
        env.cycle_hooks.append(self._on_cycle)
        env.csr_write_hooks.append(self._on_write)

    def error(self, text):
        if len(self.errors) < 40:
            self.env.dut._log.error(text)
        self.errors.append(text)

    def _on_write(self, wr):
        # register steps and sets show on the bus 5 to 7 cycles after their pulse
        mirror = self.env.mirror
        addr = wr.addr & 0xFFFC
        r = mirror.r
        if addr in (r.LH_TOD_STEP_SEC_HI, r.LH_TOD_SET_SEC_HI):
            pulse = wr.cycle + 2
            self.commanded.update(range(pulse + 5, pulse + 8))

    def _on_cycle(self, edge):
        env = self.env
        cycle = edge - 1
        if env.rst_low(cycle):
            self.prev = None
            self.inputs.reset(cycle)
            return
        self._servo_cycle(cycle)
        cmd = _int(self.cmd_sig)
        if cmd is None:
            self.error(f"servo_cmd has X bits in cycle {cycle}")
        elif cmd & CMD_STROBES:
            self._command(cycle, SERVO_CMD.decode(cmd))
        if _int(self.meas_valid) == 1:
            self._measurement(cycle)
        self._bus(cycle)
        pps = _int(env.dut.pps) == 1
        if pps and self.pps_start is None:
            self.pps_start = cycle
        elif not pps and self.pps_start is not None:
            self.pps_rises.append((self.pps_start, cycle - self.pps_start))
            self.pps_start = None

    def _servo_cycle(self, cycle):
        """The servo's inputs of the cycle into the model, in the servo's order. A committed update's commands join
        the model's list in its commit cycle, one cycle before they can be seen."""
        order = self.order
        enable = self.inputs.enable(cycle)
        restart = cycle in self.inputs.restarts
        raw = _int(self.bus_sig)
        stepped = raw is not None and bool(raw >> BUS_STEPPED & 1)
        taken = refused = False
        if order.step_wait:
            sts = _int(self.sts_sig)
            if sts is not None:
                flags = TOD_STS.decode(sts, ("evt_servo_taken", "evt_servo_refused"))
                taken, refused = bool(flags["evt_servo_taken"]), bool(flags["evt_servo_refused"])
        rising = restart or (enable and not order.enable)
        addend = self.env.tod.addend_in_use(cycle) if rising else 0
        committed = order.cycle(cycle, enable, restart, stepped, taken, refused, addend)
        if committed is not None and committed[1]:
            result = committed[0].results[0]
            self.cmd_model["addend"].extend(result.addends)
            self.cmd_model["step"].extend(tuple(value) for value in result.steps)

    def _command(self, cycle, fields):
        env = self.env
        if fields["addend_wr"]:
            env.tod.pulse(cycle, "addend", value=fields["addend"])
            self.addends.append((cycle, fields["addend"]))
            self.cmd_seen["addend"].append((cycle, fields["addend"]))
        if fields["step_wr"]:
            env.tod.pulse(cycle, "step", sec=fields["step_sec"], ns=fields["step_ns"], subns=fields["step_subns"])
            env.checker.step_cycles.append(cycle)
            self.commanded.add(cycle + STEP_TO_BUS)
            value = (fields["step_sec"], fields["step_ns"], fields["step_subns"])
            self.steps.append((cycle, value))
            self.cmd_seen["step"].append((cycle, value))
        if (fields["addend_wr"] or fields["step_wr"]) and not fields["own"]:
            self.error(f"servo command in cycle {cycle} with own low")
        self._compare_commands()

    def _measurement(self, cycle):
        value = _int(self.meas_sig)
        if value is None:
            self.error(f"meas has X bits in cycle {cycle}")
            return
        m = Meas(**MEAS.decode(value))
        self.meas_count += 1
        # the servo works from its registered copy of the bus
        _, epoch = self.env.tod.bus(cycle)
        results = self.order.measure(cycle, m, epoch)
        if results is None:
            return
        result = results[0]
        if result.drop:
            self.drops += 1
        if result.evt_lock and self.lock_cycle is None:
            self.lock_cycle = cycle

    def _compare_commands(self):
        for kind in ("addend", "step"):
            seen, model = self.cmd_seen[kind], self.cmd_model[kind]
            while seen and model:
                cycle, value = seen.popleft()
                want = model.popleft()
                self.cmd_compared[kind] += 1
                if value != want:
                    self.error(f"servo {kind} in cycle {cycle}: {value}, model {want}")
            # the model runs at the measurement and the command follows within 200 cycles, so a command the
            # model has not made yet is one it never makes
            if seen and not model:
                cycle, value = seen.popleft()
                self.error(f"servo {kind} in cycle {cycle} ({value}) that the model does not make")

    def _bus(self, cycle):
        # The time is compared as its 96 bits {sec, ns, subns}, which order as the timestamps do. Timestamp objects
        # are made only for a message.
        env = self.env
        raw = _int(self.bus_sig)
        if raw is None:
            self.error(f"time bus has X bits in cycle {cycle}")
            return
        stepped = bool(raw >> BUS_STEPPED & 1)
        sec_edge = bool(raw >> BUS_SEC_EDGE & 1)
        epoch = raw >> BUS_EPOCH & EPOCH_MASK
        bits = raw >> BUS_TIME
        valid = (raw >> BUS_NS & NS_MASK) < 10**9
        want = env.tod.now(cycle)
        self.bus_checked += 1
        if sec_edge:
            self.second_edges.append(cycle)
        if not valid or bits != want.time.to_bits() or epoch != want.epoch or stepped != want.stepped or \
                sec_edge != want.sec_edge:
            time = Ts.from_bits(bits) if valid else None
            self.error(f"bus in cycle {cycle}: {time} epoch {epoch} stepped {int(stepped)} sec_edge "
                       f"{int(sec_edge)}, model {want.time} epoch {want.epoch} stepped {want.stepped} "
                       f"sec_edge {want.sec_edge}")
        if self.prev is not None and valid:
            prev_bits, prev_epoch = self.prev
            if bits < prev_bits:
                if not (stepped and epoch != prev_epoch and cycle in self.commanded):
                    self.error(f"bus goes backward in cycle {cycle}: {Ts.from_bits(prev_bits)} to "
                               f"{Ts.from_bits(bits)} without a commanded step")
            elif stepped and cycle not in self.commanded:
                self.error(f"bus shows a step in cycle {cycle} that was not commanded")
        self.prev = (bits, epoch) if valid else None

    def pending_commands(self):
        return {kind: (len(self.cmd_seen[kind]), len(self.cmd_model[kind])) for kind in self.cmd_seen}


class ElapsedWatch:
    """Reads the counter's step-free elapsed count (``u_tod.o_elapsed``) in every cycle from a reset on and compares
    it with the time model, which follows the addend in use and the steps and sets on the bus. Steps and sets must
    not move the count, and the mark must take the count of the cycle that shows each of them."""

    def __init__(self, env):
        self.env = env
        self.sig = env.dut.dut.u_tod.o_elapsed
        if len(self.sig) != ELAPSED.width:
            raise AssertionError(f"o_elapsed is {len(self.sig)} bits, the package layout gives {ELAPSED.width}")
        self.armed = False
        self.first = None
        self.counts = array("q")
        self.marks = []  # (first cycle, mark or None) at every change
        self.errors = []
        self.checked = 0
        env.cycle_hooks.append(self._on_cycle)

    def error(self, text):
        if len(self.errors) < 40:
            self.env.dut._log.error(text)
        self.errors.append(text)

    def _on_cycle(self, edge):
        env = self.env
        cycle = edge - 1
        if env.rst_low(cycle):
            self.armed = True
            self.first = None
            return
        if not self.armed:
            return
        raw = _int(self.sig)
        if raw is None:
            self.error(f"o_elapsed has X bits in cycle {cycle}")
            return
        count = raw >> COUNT_LOW & COUNT_MASK
        mark_valid = raw >> MARK_VALID & 1
        mark_raw = raw & COUNT_MASK
        want = env.tod.elapsed(cycle)
        self.checked += 1
        if (count, mark_valid, mark_raw) != (want.count, int(want.mark_valid), want.mark):
            self.error(f"elapsed in cycle {cycle}: count {count} mark {mark_raw} valid {mark_valid}, model count "
                       f"{want.count} mark {want.mark} valid {int(want.mark_valid)}")
        if self.first is None:
            self.first = cycle
            self.counts = array("q")
            self.marks = []
        note_mark(self.marks, cycle, mark_raw if mark_valid else None)
        self.counts.append(count)

    def count_at(self, cycle):
        """The count of a cycle, held at the ends of what has been read."""
        if self.first is None or not self.counts:
            raise TestbenchError("no elapsed count has been read")
        index = min(max(cycle - self.first, 0), len(self.counts) - 1)
        return self.counts[index]

    def marks_between(self, first, last):
        """Every mark in force in some cycle from first to last."""
        starts = [start for start, _ in self.marks]
        low = max(bisect.bisect_right(starts, first) - 1, 0)
        high = bisect.bisect_right(starts, last)
        return {mark for _, mark in self.marks[low:max(high, low + 1)]}


class StepRecBench(RecBench):
    """The record bench with a matcher model that follows the scrubber's pointer, for traffic across steps.

    The bus is kept for every cycle in which its epoch changes, on top of the record bench's log of every 16th
    cycle, so that the rebuild epoch of any cycle can be found after the run. The matcher model ages entries on
    the elapsed count, which the bench reads from the reset on.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.epoch_edges = []  # cycles in which the bus epoch changed
        self.epoch_at = {}  # such a cycle -> (bus time in whole ns, epoch)
        self.last_epoch = None
        self.age_writes = [[], []]  # per feed: (first cycle, last cycle, old value, new value)
        self.age_setting = list(self.age_out_ns)
        self.followers = []
        self.elapsed = ElapsedWatch(self.env)
        self.env.cycle_hooks.append(self._note_epoch)

    async def set_age_out(self, value):
        """AGE_OUT_NS of both matchers, kept as the setting that the end-of-test drain restores."""
        for feed in range(2):
            await self.write(self.match_reg(feed, "AGE_OUT_NS"), value)
            self.age_out_ns[feed] = value

    def _note_epoch(self, edge):
        if self.env.rst_low(edge):
            return
        time, epoch = self.env.tod.bus(edge)
        if epoch != self.last_epoch:
            if self.last_epoch is not None:
                self.epoch_edges.append(edge)
                self.epoch_at[edge] = (time.sec * 1_000_000_000 + time.ns, epoch)
            self.last_epoch = epoch

    async def write(self, reg, value):
        first = self.cycle()
        await super().write(reg, value)
        for feed in range(2):
            if reg == self.match_reg(feed, "AGE_OUT_NS"):
                # the setting reaches the matcher within a few cycles of the write response
                self.age_writes[feed].append((first, self.cycle() + 4, self.age_setting[feed], value))
                self.age_setting[feed] = value

    def bus_at(self, cycle):
        """(bus time in whole ns, epoch) of a cycle, exact in epoch and within a ns in time."""
        k = bisect.bisect_right(self.epoch_edges, cycle)
        if k:
            edge = self.epoch_edges[k - 1]
            if cycle - edge < 16 and edge > cycle - cycle % 16:
                ns, epoch = self.epoch_at[edge]
                return ns + (cycle - edge) * NS_PER_CYCLE, epoch
        return self._bus(cycle)

    def _points(self, first, last):
        points = {first, last}
        lo = bisect.bisect_left(self.epoch_edges, first)
        hi = bisect.bisect_right(self.epoch_edges, last)
        for edge in self.epoch_edges[lo:hi]:
            points.update((edge - 1, edge))
        return [p for p in points if first <= p <= last]

    def age_values(self, feed, first, last):
        values = set()
        current = self.age_out_ns[feed]
        for start, end, old, new in self.age_writes[feed]:
            if end < first:
                current = new
            elif start <= last:
                values.update((old, new))
        values.add(current)
        return values

    def elapsed_span(self, first, last):
        """Lowest and highest elapsed count that operations started in cycles first to last may take."""
        watch = self.elapsed
        return watch.count_at(first - ELAPSED_MARGIN), watch.count_at(last + ELAPSED_MARGIN)

    def thresholds(self, feed, first, last):
        """Lowest and highest threshold of visits started in cycles first to last, from the setting three cycles
        earlier, with two cycles of margin."""
        values = [age_threshold(age) for age in self.age_values(feed, first - 5, last - 1)]
        return min(values), max(values)

    def views(self, first, last):
        """(bus epoch, mark) that a record of an operation started in cycles first to last may be made with (the
        bus two cycles later), with a cycle of margin, and the marks of a few cycles more."""
        epochs = {self.bus_at(c)[1] for c in self._points(first + 1, last + 3)}
        marks = self.elapsed.marks_between(first - 2, last + ELAPSED_MARGIN)
        return {(epoch, mark) for epoch in epochs for mark in marks}

    def rebuild_seconds(self, first, last, msg):
        """Bus seconds that a record of an operation started in cycles first to last may be rebuilt on. The
        operation comes after the lookup of `msg`, which is at least eight cycles after its event."""
        return self.bus_seconds(first, last, margin=ELAPSED_MARGIN, floor=msg.accept_cycle + ACCEPT_TO_LOOKUP)

    def model_feed(self, feed, msgs, allow_missing=0, **kwargs):
        if any(c.feed == feed for c in self.commands):
            raise TestbenchError("the step bench does not place matcher commands")
        follower = ScrubFollower(MatcherModel(feed, age_out_ns=self.age_out_ns[feed]), self.elapsed_span,
                                 lambda first, last: self.thresholds(feed, first, last), self.views,
                                 seconds=self.rebuild_seconds)
        expected = follower.run(msgs, self.delivered(feed), self.cycle())
        self.followers.append(follower)
        for text in follower.errors:
            self.problem(f"feed {feed}: {text}")
        self.dump_feed(feed, msgs)
        self.dut._log.info(f"feed {feed}: scrubber followed through {follower.visits} visits, "
                           f"{len(follower.retired)} retirements")
        result = self.compare_feed(feed, expected, allow_missing)
        return expected, result, follower.model, 0

    def dump_feed(self, feed, msgs):
        """The feed's lookups and records, and the bus at the steps, written beside the results for study."""
        folder = os.path.dirname(os.environ.get("COCOTB_RESULTS_FILE", "results.xml"))
        lookups = [(m.seq, m.line, m.lookup_cycle, m.accept_cycle, m.epoch,
                    None if m.stamp is None else (m.stamp.sec, m.stamp.ns, m.stamp.subns)) for m in msgs]
        records = [(rec.rtype, rec["seq"], rec["hdr"]["reason"], rec["hdr"]["flags"]) for rec in self.delivered(feed)]
        steps = [(edge, self.epoch_at[edge]) for edge in self.epoch_edges]
        with open(os.path.join(folder, f"step_feed{feed}.json"), "w") as out:
            # dumps, not dump: dump streams through the pure-Python encoder, dumps through the C one
            out.write(json.dumps(dict(lookups=lookups, records=records, steps=steps, end=self.cycle())))
