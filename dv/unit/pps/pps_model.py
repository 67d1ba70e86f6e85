"""Cycle model of lh_pps and a time bus to drive it, written from the lh_pps section of the interface
specification."""

from dataclasses import dataclass

NS_PER_SEC = 1_000_000_000
SUBNS_ONE = 1 << 16          # 1 ns in 2^-16 ns
FRAC_ONE = 1 << 32           # 1 ns in 2^-32 ns
SEC_UNITS = NS_PER_SEC * SUBNS_ONE
SEC_MOD = 1 << 48
CNT_MOD = 1 << 32
ADDEND_NOMINAL = 3 << 32

LOOK_DEPTH = 4               # bus copy, compare, claim, pulse register
WINDOW_DELAY = 4             # lead and addend of cycle x - 4 set the window of bus cycle x
SYNC_STAGES = 2              # cycles between the pin's cycle and the bus the capture reads
FIFO_DEPTH = 16
PUSH_DELAY = 5               # pin cycle to push cycle


def units_to_ts(units):
    """Non-negative count of 2^-16 ns to (sec, ns, subns)."""
    sec, tail = divmod(units, SEC_UNITS)
    return (sec % SEC_MOD, tail >> 16, tail & 0xFFFF)


def ts_to_units(sec, ns, subns):
    return sec * SEC_UNITS + ns * SUBNS_ONE + subns


@dataclass
class Bus:
    """One cycle of the time bus."""
    sec: int = 0
    ns: int = 0
    subns: int = 0
    epoch: int = 0
    sec_edge: int = 0
    stepped: int = 0

    def units(self):
        return ts_to_units(self.sec, self.ns, self.subns)


class BusGen:
    """A counter in 2^-32 ns that advances by its increment each cycle, with steps and sets that show with
    stepped set and the epoch moved on, the way lh_tod publishes them."""

    def __init__(self, time32=0, incr=ADDEND_NOMINAL, hold=0):
        self.time32 = time32
        self.hold = hold
        self.incr = incr
        self.epoch = 0
        self.prev_sec = None
        self.jump = None

    def step(self, units):
        self.jump = ("step", units)

    def set(self, sec, ns, subns=0):
        self.jump = ("set", ts_to_units(sec, ns, subns))

    def next(self):
        """Bus of this cycle, then advance."""
        stepped = 0
        if self.jump is not None:
            kind, value = self.jump
            if kind == "step":
                self.time32 += value << 16
            else:
                self.time32 = value << 16
            self.jump = None
            stepped = 1
            self.epoch = (self.epoch + 1) % 16
        units = self.time32 >> 16
        sec, ns, subns = units_to_ts(units)
        sec_edge = 1 if (self.prev_sec is not None and sec != self.prev_sec and not stepped) else 0
        self.prev_sec = sec
        bus = Bus(sec, ns, subns, self.epoch, sec_edge, stepped)
        if self.hold:
            self.hold -= 1
        else:
            self.time32 += self.incr
        return bus


@dataclass
class Cfg:
    enable: int = 0
    lock_gate: int = 0
    lead: int = 0
    width: int = 0
    evt_enable: int = 0
    evt_pop: int = 0


@dataclass
class Outputs:
    pulse: int
    locked: int
    last_sec: int
    evt_valid: int
    evt_level: int
    evt_sec: int
    evt_ns: int
    evt_subns: int
    evt_epoch: int
    cnt_pulses: int
    cnt_events: int
    cnt_overflow: int
    evt_event: int
    evt_overflow: int


def window_start(lead, addend):
    """Position in the second from which a bus cycle is a hit."""
    return SEC_UNITS - (((lead + LOOK_DEPTH) * addend) >> 16)


def capture_value(bus, addend):
    """Stamp of an edge whose capture reads this bus copy and addend."""
    value = bus.units() - ((SYNC_STAGES * addend) >> 16)
    return units_to_ts(max(value, 0))


class PpsModel:
    """State as held in the current cycle. Call outputs(), then advance() with that cycle's inputs."""

    def __init__(self):
        self.cycle = 0
        self.history = {}        # cycle -> (bus, addend, cfg, locked, pin)
        self.last_sec = 0
        self.pps = 0
        self.start_req = False
        self.remain = 0
        self.cnt_pulses = 0
        self.locked = 0
        self.fifo = []
        self.cnt_events = 0
        self.cnt_overflow = 0
        self.evt_event = 0
        self.evt_overflow = 0
        self.pulses = []         # (first high cycle, claimed second)
        self.last_claim = None
        self.claims = []         # (cycle of effect, claimed second, started)
        self.captures = []       # (pin cycle, stamp, epoch, stored)

    def _get(self, cycle):
        if cycle < 0 or cycle not in self.history:
            return (Bus(), ADDEND_NOMINAL, Cfg(), 0, 0)
        return self.history[cycle]

    def outputs(self):
        head = self.fifo[0] if self.fifo else ((0, 0, 0), 0)
        return Outputs(
            pulse=self.pps, locked=self.locked, last_sec=self.last_sec,
            evt_valid=1 if self.fifo else 0, evt_level=len(self.fifo),
            evt_sec=head[0][0], evt_ns=head[0][1], evt_subns=head[0][2], evt_epoch=head[1],
            cnt_pulses=self.cnt_pulses, cnt_events=self.cnt_events, cnt_overflow=self.cnt_overflow,
            evt_event=self.evt_event, evt_overflow=self.evt_overflow)

    def hit(self, x):
        bus = self._get(x)[0]
        _, addend, cfg, _, _ = self._get(x - WINDOW_DELAY)
        return bus.ns * SUBNS_ONE + bus.subns >= window_start(cfg.lead, addend)

    def forward(self, x):
        bus = self._get(x)[0]
        return bool(bus.stepped) and bus.sec > self._get(x - 1)[0].sec

    def advance(self, bus, addend, cfg, locked, pin):
        n = self.cycle
        self.history[n] = (bus, addend, cfg, locked, pin)
        self.history.pop(n - 8, None)

        # Pulse: a claim of the cycle before starts a pulse now unless one is high, with the width of that cycle
        pps, remain, cnt_pulses = self.pps, self.remain, self.cnt_pulses
        if self.start_req and not self.pps:
            pps, remain = 1, max(self._get(n - 1)[2].width, 1) - 1
            cnt_pulses = (cnt_pulses + 1) % CNT_MOD
            self.pulses.append((n + 1, self.last_claim))
        elif self.pps:
            if self.remain == 0:
                pps = 0
            else:
                remain = self.remain - 1
        self.pps, self.remain, self.cnt_pulses = pps, remain, cnt_pulses

        # Claim of bus cycle n - 2, made now with the levels of cycle n - 1
        x = n - 2
        bus_x = self._get(x)[0]
        _, _, cfg_1, locked_1, _ = self._get(n - 1)
        claimed = None
        if self.hit(x) and (bus_x.sec + 1) % SEC_MOD != self.last_sec:
            claimed = (bus_x.sec + 1) % SEC_MOD
        elif self.forward(x) and bus_x.sec != self.last_sec:
            claimed = bus_x.sec
        self.start_req = False
        if claimed is not None:
            self.start_req = bool(cfg_1.enable and (not cfg_1.lock_gate or locked_1))
            self.claims.append((n + 1, claimed, self.start_req))
            self.last_sec = claimed
            self.last_claim = claimed

        # Capture of a pin that rose in cycle n - 5, pushed now
        c0 = n - PUSH_DELAY
        push = None
        if c0 >= 0:
            pin_now = self._get(c0)[4]
            pin_before = self._get(c0 - 1)[4] if c0 > 0 else 0
            if pin_now and not pin_before and self._get(c0 + 1)[2].evt_enable:
                bus_c, addend_c = self._get(c0 + 2)[0], self._get(c0 + 2)[1]
                push = (capture_value(bus_c, addend_c), bus_c.epoch)
        self.evt_event = 0
        self.evt_overflow = 0
        full = len(self.fifo) == FIFO_DEPTH
        if cfg.evt_pop and self.fifo:
            self.fifo.pop(0)
        if push is not None:
            if full:
                self.cnt_overflow = (self.cnt_overflow + 1) % CNT_MOD
                self.evt_overflow = 1
            else:
                self.fifo.append(push)
                self.cnt_events = (self.cnt_events + 1) % CNT_MOD
                self.evt_event = 1
            self.captures.append((c0, push[0], push[1], not full))

        self.locked = locked
        self.cycle = n + 1
