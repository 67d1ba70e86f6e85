"""Peer-to-peer mode of the servo for its unit bench: the link sample rules, their cycle schedule, and exchanges."""

from dataclasses import dataclass, replace

from lh_model.servo import Servo, wrap_signed

# A link run starts in cycle s and commits in s + 6
LINK_RUN = 6
# Cycles that an update (from its start, the cycle after its measurement) and a holdover entry hold the datapath
UPDATE_SPAN = 159
HOLD_SPAN = 16


class P2pServo(Servo):
    """The bit-exact servo with the peer-to-peer mode of the servo section: link samples feed the delay filter,
    and sm_fresh is ignored."""

    def restart(self, addend):
        super().restart(addend)
        self.link_seen = False
        self.link_clean = False
        if not hasattr(self, "p2p"):
            self.p2p = False

    def take_link(self, sample):
        fresh = not self.d_valid or (self.trig_valid and self.link_seen and not self.link_clean)
        if fresh:
            self.d = wrap_signed(sample)
        else:
            self.d = wrap_signed(self.d + ((sample - self.d) >> self.cfg.delay_shift))
        self.d_valid = True
        if self.trig_valid:
            if self.link_seen:
                self.link_clean = True
            self.link_seen = True
        return fresh

    def measure(self, m, tod_epoch, busy=False):
        if self.p2p:
            m = replace(m, sm_fresh=0)
        return super().measure(m, tod_epoch, busy)


@dataclass
class LinkRun:
    value: int
    start: int
    applied: bool = False
    before: tuple = None


class LinkSchedule:
    """Where each link sample goes, cycle by cycle, as the servo section gives it: the waiting slot, the run on
    the idle datapath, an update or holdover entry ending a run, and the drops. step(c) takes the decisions of
    cycle c, which show from c + 1, and drops from c + 2."""

    def __init__(self, bench):
        self.bench = bench
        self.reset()

    def reset(self):
        self.mode = 0
        self.wait = None
        self.run = None
        self.cnt_link = 0
        self.cnt_link_drop = 0
        self.drops_pending = 0
        self.inputs = {}  # cycle -> (enable, enable before, restart, p2p, sample or None)
        self.update_starts = set()
        self.hold_starts = set()
        self.spans = []  # (first, last) cycles that an update or holdover entry holds the datapath
        self.history = [(0, self.snapshot())]
        self.taken = []  # (commit cycle, sample, started the filter)
        self.dropped = []  # (cycle, count)

    def snapshot(self, model=None):
        model = model or self.bench.model
        d, d_valid = model.d, int(model.d_valid)
        if self.run is not None and self.run.applied:
            d, d_valid = self.run.before
        return dict(p2p=self.mode, delay=d, delay_valid=d_valid, cnt_link=self.cnt_link,
                    cnt_link_drop=self.cnt_link_drop)

    def expected(self, cycle):
        for visible, values in reversed(self.history):
            if visible <= cycle:
                return values
        raise AssertionError("no link history")

    def record_inputs(self, c, enable, enable_prev, restart, p2p, sample):
        self.inputs[c] = (enable, enable if enable_prev is None else enable_prev, restart, p2p, sample)

    def update_start(self, start):
        self.update_starts.add(start)
        self.spans.append((start, start + UPDATE_SPAN - 1))

    def hold_start(self, start):
        self.hold_starts.add(start)
        self.spans.append((start, start + HOLD_SPAN - 1))

    def occupied(self, c):
        return any(first <= c <= last for first, last in self.spans)

    def apply_early(self, a):
        """A measurement of cycle a is accepted and its update starts in cycle a + 1. A run that commits in cycle a
        or a + 1 is used by it, so the model takes the sample now, before the update is computed."""
        run = self.run
        if run is not None and not run.applied and run.start + LINK_RUN in (a, a + 1):
            model = self.bench.model
            run.before = (model.d, int(model.d_valid))
            run.applied = True
            self.taken.append((run.start + LINK_RUN, run.value, model.take_link(run.value)))

    def _drop(self, c, count):
        if count:
            self.drops_pending += count
            self.dropped.append((c, count))

    def step(self, c):
        self.cnt_link_drop += self.drops_pending
        self.drops_pending = 0
        enable, enable_prev, restart, _, sample = self.inputs.get(c - 1, (0, 0, 0, 0, None))
        init = bool(restart) or (enable and not enable_prev)
        if init or not enable:
            self._drop(c, int(self.wait is not None) + int(self.run is not None))
            self.wait = self.run = None
            if init:
                # the mode of the cycle in which the servo acts on the restart pulse or the rising enable
                self.mode = self.inputs[c][3]
            self.spans = [(first, min(last, c)) for first, last in self.spans if first <= c]
            self.history.append((c + 1, self.snapshot()))
            return
        run = self.run
        # a run holds the datapath up to and including its commit cycle
        run_active = run is not None
        if run is not None and c == run.start + LINK_RUN:
            if not run.applied:
                self.taken.append((c, run.value, self.bench.model.take_link(run.value)))
            run.applied = False
            self.cnt_link += 1
            self.run = run = None
        starting = c in self.update_starts or c in self.hold_starts
        preempt = run is not None and starting
        arrive = sample is not None and self.mode
        if sample is not None and not self.mode:
            self._drop(c, 1)
        start = self.wait is not None and not run_active and not self.occupied(c)
        waiting = self.wait
        if arrive:
            if waiting is not None and not start:
                self._drop(c, 1)
            new_wait = sample
        elif start:
            new_wait = None
        elif preempt and waiting is None:
            new_wait = run.value
        else:
            new_wait = waiting
        if preempt:
            if waiting is not None or arrive:
                self._drop(c, 1)
            self.run = None
        if start:
            self.run = LinkRun(waiting, c)
        self.wait = new_wait
        self.history.append((c + 1, self.snapshot()))


def link_sample(plant, start, turnaround, var_req=0, var_resp=0):
    """The link delay sample of one exchange that starts at true time start (2^-16 ns): Pdelay_Req from the slave
    to the master's port, answered after turnaround with exact t2 and t3, as ((t4 - t1) - (t3 - t2)) >> 1.
    Returns None for an exchange across a step of the slave."""
    t1 = plant.slave_at(start)
    receipt = start + plant.delay_sm + var_req
    t2 = plant.master_at(receipt)
    t3 = plant.master_at(receipt + turnaround)
    back = receipt + turnaround + plant.delay_ms + var_resp
    t4 = plant.slave_at(back)
    if plant.epoch_at(start) != plant.epoch_at(back):
        return None
    return ((t4 - t1) - (t3 - t2)) >> 1
