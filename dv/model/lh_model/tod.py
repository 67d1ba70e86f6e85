"""Time formats and the time-of-day counter model."""

from dataclasses import dataclass

NS_PER_SEC = 1_000_000_000
SUBNS_BITS = 16
FRAC_BITS = 32
# interval units (2^-16 ns) per second
IVAL_PER_SEC = NS_PER_SEC << SUBNS_BITS
SEC_BITS = 48
IVAL_BITS = 64
BYTE_TIME_DEFAULT = 5_368_709
ADDEND_NOMINAL = 3 << FRAC_BITS


@dataclass(frozen=True, order=True)
class Ts:
    """A timestamp: seconds, ns below 10^9, subns in 2^-16 ns."""

    sec: int
    ns: int
    subns: int

    def __post_init__(self):
        if not 0 <= self.ns < NS_PER_SEC:
            raise ValueError(f"ns out of range: {self.ns}")
        if not 0 <= self.subns < (1 << SUBNS_BITS):
            raise ValueError(f"subns out of range: {self.subns}")
        if not 0 <= self.sec < (1 << SEC_BITS):
            raise ValueError(f"seconds out of range: {self.sec}")

    @classmethod
    def from_units(cls, units):
        """From a count of 2^-16 ns since time zero."""
        if units < 0:
            raise ValueError(f"negative time {units}")
        sec, rest = divmod(units, IVAL_PER_SEC)
        ns, subns = divmod(rest, 1 << SUBNS_BITS)
        return cls(sec, ns, subns)

    @classmethod
    def from_bits(cls, value):
        """From the 96-bit bus format {sec[47:0], ns[31:0], subns[15:0]}."""
        value = int(value)
        return cls(value >> 48, (value >> 16) & 0xFFFF_FFFF, value & 0xFFFF)

    @classmethod
    def from_ns(cls, ns_value):
        return cls.from_units(int(round(ns_value * (1 << SUBNS_BITS))))

    def units(self):
        return self.sec * IVAL_PER_SEC + (self.ns << SUBNS_BITS) + self.subns

    def to_bits(self):
        return (self.sec << 48) | (self.ns << 16) | self.subns

    def ns_float(self):
        return self.sec * 1e9 + self.ns + self.subns / 65536.0

    def __add__(self, ival):
        return Ts.from_units(self.units() + int(ival))

    def __sub__(self, other):
        if isinstance(other, Ts):
            return self.units() - other.units()
        return Ts.from_units(self.units() - int(other))

    def __str__(self):
        return f"{self.sec}.{self.ns:09d}+{self.subns:#06x}"


def bytes_to_ival(count, byte_time=BYTE_TIME_DEFAULT):
    """A byte count as an interval, rounded half up to 2^-16 ns."""
    return (count * byte_time + 128) >> 8


def ival_to_rival(ival):
    """Interval to signed record interval (2^-8 ns), floor then saturate."""
    shifted = ival >> 8
    return max(-(1 << 31), min((1 << 31) - 1, shifted))


def ival_to_rlat(ival):
    """Interval to unsigned record latency, zero below zero, saturating."""
    shifted = ival >> 8
    return max(0, min((1 << 32) - 1, shifted))


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


ADDEND_MIN_DEFAULT = 0x2_E666_6666
ADDEND_MAX_DEFAULT = 0x3_1999_999A
SEC_MOD = 1 << SEC_BITS
# cycles from a counter value to the bus that shows it
BUS_DELAY = 4
# a consuming unit registers the bus once more
CONSUMER_DELAY = 1
# the elapsed count in cycle m is E(m - 3) in whole ns, modulo 2^64
ELAPSED_DELAY = 3
ELAPSED_BITS = 64
# a step or set taken in cycle j keeps the step pipeline busy in cycles j+1 to j+BUSY_CYCLES
BUSY_CYCLES = 6
# the slew step is limited to 1/512 of the addend in use, which keeps message stamps in order
SLEW_LIMIT_SHIFT = 9


def bus_format(value):
    """A counter value in 2^-32 ns as a bus timestamp (subns truncated, seconds modulo 2^48)."""
    units = value >> 16
    sec, rest = divmod(units, IVAL_PER_SEC)
    ns, subns = divmod(rest, 1 << SUBNS_BITS)
    return Ts(sec % SEC_MOD, ns, subns)


@dataclass
class BusCycle:
    time: Ts
    epoch: int
    stepped: bool
    sec_edge: bool


@dataclass
class Elapsed:
    count: int
    mark_valid: bool
    mark: int


class TodModel:
    """Cycle model of lh_tod, from its specification.

    Cycles here are counted in the environment's numbering. ``reset(first)`` says which cycle is the counter's
    cycle 0 (the first with the reset released). Command pulses are given in the cycle they reach the counter
    (``pulse_*``); the register block's own latency is added by the caller. ``now(k)`` is the counter's bus in
    cycle k and ``bus(k)`` what a consuming unit works with in cycle k (the bus registered once more). ``elapsed(k)`` is
    the step-free elapsed count and its mark in cycle k.
    """

    def __init__(self):
        self.reset(0)

    def reset(self, first_cycle):
        self.first = first_cycle
        self.n = 0  # counter cycles computed: values for cycles < n are known
        self.A = {}
        self.O = {}
        self.P = {}
        self.c = {}
        self.s = {}
        self.R = {}
        self.sigma = {}
        self.req_addend = ADDEND_NOMINAL
        self.addend_min = ADDEND_MIN_DEFAULT
        self.addend_max = ADDEND_MAX_DEFAULT
        self.rate_level = [(-(1 << 40), 0x0064_0000)]  # (from counter cycle, slew_rate input), sorted
        self.pulses = {}  # counter cycle -> dict of pulses
        self.effects = {}  # counter cycle -> list of (kind, value)
        self.replace_p = {}
        self.stepped_p = set()
        self.busy_until = -1
        self.cnt_step = 0
        self.cnt_set = 0
        self.cnt_refused = 0
        self.cnt_clamp = 0
        self.refusals = []  # (counter cycle counted, kind)
        self.bus_cache = {}
        self.bus_next = BUS_DELAY
        self.set_loads = set()
        self.utc_writes = []  # (counter cycle, value, apply second)
        self.E = {0: 0, 1: ADDEND_NOMINAL}  # elapsed time in 2^-32 ns, E(n+1) = E(n) + c(n-1)
        self.elapsed_cache = {}
        self.elapsed_next = 0

    # Cycle conversions
    def counter_cycle(self, cycle):
        return cycle - self.first

    def env_cycle(self, counter_cycle):
        return counter_cycle + self.first

    # Inputs
    def set_rate_input(self, cycle, rate):
        """The slew_rate input level from environment cycle `cycle` on."""
        n = self.counter_cycle(cycle)
        self._require_future(n)
        self.rate_level.append((n, rate))
        self.rate_level.sort(key=lambda item: item[0])

    def _rate_input(self, n):
        value = self.rate_level[0][1]
        for start, rate in self.rate_level:
            if start <= n:
                value = rate
        return value

    def _require_future(self, n):
        if n < self.n:
            raise ValueError(f"command in counter cycle {n}, but cycles up to {self.n - 1} are already computed")

    def pulse(self, cycle, kind, **fields):
        """A command pulse in environment cycle `cycle`: addend, clamp, slew, step, set, utc, snap."""
        k = self.counter_cycle(cycle)
        if k < 0:
            return  # ignored in reset
        self._require_future(k)
        if kind == "step":
            fields["delta"] = fields["sec"] * IVAL_PER_SEC + (fields["ns"] << SUBNS_BITS) + fields["subns"]
        self.pulses.setdefault(k, {})[kind] = fields
        self._plan(k)

    def _effect(self, n, kind, value=None):
        self.effects.setdefault(n, []).append((kind, value))

    def _plan(self, k):
        cmds = self.pulses[k]
        # addend and clamp: recorded in k+1, c recomputed in k+2
        if "addend" in cmds or "clamp" in cmds:
            self._effect(k + 2, "recompute", (cmds.get("addend"), cmds.get("clamp")))
        if "slew" in cmds:
            self._effect(k + 2, "slew", cmds["slew"]["amount"])
        if "utc" in cmds:
            self.utc_writes.append((k, cmds["utc"]["value"], cmds["utc"]["apply_sec"]))
        # steps and sets share one pipeline
        step = cmds.get("step")
        set_cmd = cmds.get("set")
        busy = k <= self.busy_until
        if set_cmd is not None:
            if busy:
                self.refusals.append((k + 1, "set busy"))
            else:
                self.busy_until = k + BUSY_CYCLES
                if set_cmd["ns"] >= NS_PER_SEC:
                    self.refusals.append((k + 3, "set ns"))
                else:
                    self._effect(k + 3, "set", Ts(set_cmd["sec"], set_cmd["ns"], set_cmd["subns"]))
            if step is not None:
                self.refusals.append((k + 1, "step with set"))
        elif step is not None:
            if busy:
                self.refusals.append((k + 1, "step busy"))
            else:
                self.busy_until = k + BUSY_CYCLES
                self._effect(k, "step_check", step)

    # Counter evolution
    def _clamp(self):
        value = self.req_addend
        if value < self.addend_min:
            return self.addend_min
        if value > self.addend_max:
            return self.addend_max
        return value

    def _compute(self, n):
        """Compute the values held in counter cycle n from those of earlier cycles."""
        effects = self.effects.pop(n, [])
        kinds = {kind: value for kind, value in effects}
        c_prev = self._c(n - 1)
        c_now = c_prev
        if "recompute" in kinds:
            addend, clamp = kinds["recompute"]
            if addend is not None:
                self.req_addend = addend["value"]
            if clamp is not None:
                self.addend_min, self.addend_max = clamp["min"], clamp["max"]
            c_now = self._clamp()
            if c_now != self.req_addend:
                self.cnt_clamp = (self.cnt_clamp + 1) & 0xFFFF_FFFF
        self.c[n] = c_now
        self.E[n + 2] = self.E[n + 1] + c_now
        sigma = self.sigma.get(n - 1, 1)
        if "set" in kinds:
            self.R[n] = 0
            self.s[n] = 0
            self.sigma[n] = sigma
        elif "slew" in kinds:
            amount = kinds["slew"]
            self.R[n] = abs(amount) << 16
            self.s[n] = 0
            self.sigma[n] = -1 if amount < 0 else 1
        elif n == 0:
            self.R[n] = 0
            self.s[n] = 0
            self.sigma[n] = 1
        else:
            remain = self.R[n - 1]
            rate = self._rate_input(n - 2)
            limit = c_prev >> SLEW_LIMIT_SHIFT
            step = min(remain, rate, limit)
            self.s[n] = step
            self.R[n] = remain - step
            self.sigma[n] = sigma
        # counter and offset
        if n == 0:
            self.A[n] = 0
            self.O[n] = 0
        else:
            self.A[n] = self.A[n - 1] + self._e(n - 1)
            self.O[n] = self.O[n - 1]
        if "set" in kinds:
            time = kinds["set"]
            self.A[n] = time.units() << 16
            self.O[n] = 0
            self.cnt_set = (self.cnt_set + 1) & 0xFFFF_FFFF
            for earlier in (n - 2, n - 1):
                self.replace_p[earlier] = self.A[n]
            self.stepped_p.add(n - 2)
            self.set_loads.add(n)
        if "step_apply" in kinds:
            self.O[n] += kinds["step_apply"]
            self.cnt_step = (self.cnt_step + 1) & 0xFFFF_FFFF
            self.stepped_p.add(n)
        if "step_check" in kinds:
            step = kinds["step_check"]
            # Judge the step on the bus time, because the model's counter does not wrap its seconds at 2^48
            shown = self._now_units(n) % (SEC_MOD * IVAL_PER_SEC)
            delta = step["delta"]
            if step["ns"] >= NS_PER_SEC:
                self.refusals.append((n + 3, "step ns"))
            elif shown + delta < 0:
                self.refusals.append((n + 3, "step below zero"))
            else:
                self._effect(n + 3, "step_apply", delta)
        self.P[n] = self.A[n] + (self.O[n] << 16)

    def _c(self, n):
        if n < 0:
            return ADDEND_NOMINAL
        return self.c[n]

    def _e(self, n):
        """Increment of counter cycle n (A(n+1) = A(n) + e(n))."""
        if n == 0:
            return ADDEND_NOMINAL
        if n in self.set_loads:
            return self._c(n - 2)
        return self._c(n - 2) + self.sigma[n - 1] * self.s[n - 1]

    def _advance(self, n):
        while self.n <= n:
            self._compute(self.n)
            self.n += 1
            for table in (self.A, self.O, self.c, self.s, self.R, self.sigma, self.P, self.E):
                table.pop(self.n - 600, None)

    def _now_units(self, m):
        """o_tod.now of counter cycle m in 2^-16 ns."""
        if m < BUS_DELAY:
            return 0
        return self._p(m - BUS_DELAY) >> 16

    def _p(self, n):
        # a set loading in n+1 or n+2 replaces P(n), so compute that far
        self._advance(n + 2)
        return self.replace_p.get(n, self.P[n])

    # Outputs
    def now(self, cycle):
        """o_tod of lh_tod in environment cycle `cycle`."""
        return self.now_counter(self.counter_cycle(cycle))

    def now_counter(self, m):
        if m < BUS_DELAY:
            return BusCycle(Ts(0, 0, 0), 0, False, False)
        if m in self.bus_cache:
            return self.bus_cache[m]
        if m < self.bus_next:
            raise ValueError(f"bus of counter cycle {m} is no longer kept")
        while self.bus_next <= m:
            j = self.bus_next
            n = j - BUS_DELAY
            time = bus_format(self._p(n))
            stepped = n in self.stepped_p
            prev = self.now_counter(j - 1)
            epoch = (prev.epoch + int(stepped)) & 0xF
            sec_edge = time.sec != prev.time.sec and not stepped
            self.bus_cache[j] = BusCycle(time, epoch, stepped, sec_edge)
            self.bus_cache.pop(j - 4000, None)
            self.bus_next += 1
        return self.bus_cache[m]

    def elapsed(self, cycle):
        """o_elapsed of lh_tod in environment cycle `cycle`."""
        return self.elapsed_counter(self.counter_cycle(cycle))

    def elapsed_counter(self, m):
        if m < 0:
            return Elapsed(0, False, 0)
        if m in self.elapsed_cache:
            return self.elapsed_cache[m]
        if m < self.elapsed_next:
            raise ValueError(f"elapsed count of counter cycle {m} is no longer kept")
        while self.elapsed_next <= m:
            j = self.elapsed_next
            k = j - ELAPSED_DELAY
            count = 0
            if k > 0:
                self._advance(k - 2)
                count = (self.E[k] >> FRAC_BITS) % (1 << ELAPSED_BITS)
            prev = self.elapsed_counter(j - 1)
            if self.now_counter(j).stepped:
                value = Elapsed(count, True, count)
            else:
                value = Elapsed(count, prev.mark_valid, prev.mark)
            self.elapsed_cache[j] = value
            self.elapsed_cache.pop(j - 4000, None)
            self.elapsed_next += 1
        return self.elapsed_cache[m]

    def bus(self, cycle):
        """(time, epoch) that a consuming unit holds in environment cycle `cycle`."""
        value = self.now(cycle - CONSUMER_DELAY)
        return value.time, value.epoch

    def utc_state(self, cycle):
        """(utc_offset, utc_pending) of lh_tod's status in environment cycle `cycle`."""
        m = self.counter_cycle(cycle)
        offset = 0
        pending = False
        for index, (k, value, apply_sec) in enumerate(self.utc_writes):
            if k >= m:
                break
            pending = True
            next_k = self.utc_writes[index + 1][0] if index + 1 < len(self.utc_writes) else None
            last = m if next_k is None else min(m, next_k)
            for j in range(k + 2, last + 1):
                if self.now_counter(j).time.sec >= apply_sec:
                    offset = value
                    pending = False
                    break
        return offset, pending

    def utc_seconds(self, cycle):
        offset, _ = self.utc_state(cycle)
        return (self.now(cycle).time.sec - offset) % SEC_MOD

    def addend_in_use(self, cycle):
        n = self.counter_cycle(cycle)
        self._advance(n)
        return self._c(n)

    def slew_remaining(self, cycle):
        """o_sts.slew_remain in environment cycle `cycle` (2^-16 ns, signed)."""
        n = self.counter_cycle(cycle)
        self._advance(n)
        remain = self.R.get(n - 1, 0)
        return self.sigma.get(n - 1, 1) * (remain >> 16)


def step_fields(delta_units):
    """Register fields (sec signed, ns, subns) of a step of `delta_units` 2^-16 ns."""
    sec, rest = divmod(delta_units, IVAL_PER_SEC)
    ns, subns = divmod(rest, 1 << SUBNS_BITS)
    return sec, ns, subns
