"""The servo twice (bit-exact and in real numbers) and a master/slave plant to close the loop around it."""

import random
from dataclasses import dataclass, field, replace
from fractions import Fraction

from .tod import ADDEND_MAX_DEFAULT, ADDEND_MIN_DEFAULT, ADDEND_NOMINAL, IVAL_PER_SEC, NS_PER_SEC, SUBNS_BITS

# Phase to rate: an error e (2^-16 ns) removed over 2^L s is an addend change of -e * K / 2^(24 + L) (2^-48 ns)
K = 216172782
K_REAL = 3 * 2**56 / 10**9
RECIP_SHIFT = 24
RECIP = [0] + [((1 << RECIP_SHIFT) + n // 2) // n for n in range(1, 17)]
FREQ_SPAN_MAX = 16
LOG_INTERVAL_MIN = -16
LOG_INTERVAL_MAX = 3
GAIN_SHIFT = 16
DEV_SHIFT = 4
OFFSET_SAT_BITS = 48
DEV_MAX = (1 << 32) - 1
FBASE_SHIFT = 16
SEQ_MOD = 1 << 16
CYCLE_UNITS = 3 << SUBNS_BITS
CYCLE_NS = 3

START, FREQ, DELAY, TRACK, HOLDOVER = range(5)
STATE_NAMES = ("START", "FREQ", "DELAY", "TRACK", "HOLDOVER")

COUNTERS = ("cnt_update", "cnt_drop_epoch", "cnt_drop_interval", "cnt_drop_busy", "cnt_freq_skip", "cnt_outlier",
            "cnt_clamp", "cnt_step", "cnt_step_refused", "cnt_extern_step", "cnt_holdover")
# SERVO_CNT_LINK and SERVO_CNT_LINK_DROP, kept apart from the update counters above
LINK_COUNTERS = ("cnt_link", "cnt_link_drop")


@dataclass
class ServoCfg:
    """Servo settings; the defaults are the gains and thresholds tuned for targets 2 and 3."""

    enable: int = 1
    kp_acq: int = 0x6000
    ki_acq: int = 0x1000
    kp_trk: int = 0x0C00
    ki_trk: int = 0x0060
    delay_shift: int = 4
    favg_shift: int = 4
    step_thresh: int = 1000
    lock_window: int = 30
    lock_count: int = 32
    outlier_mult: int = 0x40
    outlier_floor: int = 50
    outlier_max: int = 4
    holdover_timeout: int = 0


@dataclass
class Meas:
    """One measurement as the engine gives it (ptp_meas_t)."""

    coarse: int = 0
    ms: int = 0
    sm: int = 0
    sm_fresh: int = 0
    seq_id: int = 0
    sm_seq_id: int = 0
    log_interval: int = 0
    epoch: int = 0
    coarse_sec: int = 0
    coarse_ns: int = 0
    coarse_subns: int = 0


@dataclass
class Result:
    """What one measurement did: drop reason or None, commands in order, and the TRACK trace."""

    drop: str = None
    addends: list = field(default_factory=list)
    steps: list = field(default_factory=list)
    upd: tuple = None
    outlier: bool = False
    evt_step: bool = False
    evt_lock: bool = False


def sat_signed(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def wrap_signed(value, bits=64):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat48(value):
    return sat_signed(value, OFFSET_SAT_BITS)


def clamp(value, low, high):
    # the counter's rule: below the minimum gives the minimum, otherwise above the maximum gives the maximum
    if value < low:
        return low
    if value > high:
        return high
    return value


def negate_normalized(sec, ns, subns):
    """-(sec + ns/10^9 + subns/2^16 ns) in the same normalized form, seconds modulo 2^48 and ns modulo 2^32."""
    if ns == 0 and subns == 0:
        value = (-sec, 0, 0)
    elif subns == 0:
        value = (-sec - 1, NS_PER_SEC - ns, 0)
    else:
        value = (-sec - 1, NS_PER_SEC - 1 - ns, (1 << SUBNS_BITS) - subns)
    return wrap_signed(value[0], 48), value[1] % (1 << 32), value[2]


def split_step(value):
    """Step fields (sec signed, ns, subns) of a signed interval in 2^-16 ns, the seconds found by comparisons."""
    subns = value & 0xFFFF
    sec = -3 + sum(1 for k in (-2, -1, 0, 1, 2) if value >= k * IVAL_PER_SEC)
    ns = ((value - sec * IVAL_PER_SEC) >> SUBNS_BITS) % (1 << 32)
    return sec, ns, subns


def normalized_units(sec, ns, subns):
    return sec * IVAL_PER_SEC + (ns << SUBNS_BITS) + subns


def cycles_per_interval(log_interval):
    return Fraction(NS_PER_SEC, CYCLE_NS) * Fraction(2) ** log_interval


class Servo:
    """The servo algorithm, bit-exact when exact=True, otherwise in real numbers (K and 1/n exact, no floor,
    no wrap or saturation; only the clamps apply).

    measure() takes one measurement with the bus epoch of its cycle and returns a Result. The caller reports
    the fate of a commanded step with step_done(), a bus step the servo did not command with extern_step(), a
    silence of holdover_timeout * 1024 cycles with holdover_expire(), a restart or a rising enable with
    restart(), and enable going low with disable(). Every value is an integer in the exact servo and a float in
    the other.

    With ``p2p`` set (the peer-to-peer mode in force) a measurement's sm is never used. Each link delay sample
    enters the delay filter through link() instead, and the offset is ms less the filtered link delay.
    """

    def __init__(self, cfg=None, addend=ADDEND_NOMINAL, addend_min=ADDEND_MIN_DEFAULT, addend_max=ADDEND_MAX_DEFAULT,
                 exact=True, p2p=False):
        self.cfg = cfg or ServoCfg()
        self.exact = exact
        self.p2p = p2p
        self.addend_min = addend_min
        self.addend_max = addend_max
        for name in COUNTERS + LINK_COUNTERS:
            setattr(self, name, 0)
        self.freq = addend
        self.freq_out = addend << FBASE_SHIFT
        self.restart(addend)

    def restart(self, addend):
        self.state = START
        self.fbase = addend << FBASE_SHIFT
        self.integ = 0
        self.favg = self.fbase
        self.d = 0
        self.d_valid = False
        self.dev = 0
        self.locked = False
        self.lock_cnt = 0
        self.out_cnt = 0
        self.ms_a = 0
        self.seq_a = 0
        self.trig_seq = 0
        self.trig_valid = False
        self.step_wait = False
        self.after_step = False
        self.holdover = False
        self.last_offset = 0
        self.link_seen = False
        self.link_clean = False

    # Arithmetic: floor shifts, wraps and table reciprocals, or plain real numbers
    def _shr(self, value, bits):
        return value >> bits if self.exact else value / 2**bits

    def _wrap(self, value):
        return wrap_signed(value) if self.exact else value

    def _sat(self, value):
        return sat48(value) if self.exact else value

    def _rate(self, phase, log_interval):
        if self.exact:
            return sat48((-(phase * K)) >> (RECIP_SHIFT + log_interval))
        return -phase * K_REAL / 2 ** (RECIP_SHIFT + log_interval)

    def _clamp(self, value):
        return clamp(value, self.addend_min << FBASE_SHIFT, (self.addend_max << FBASE_SHIFT) + 0xFFFF)

    def _write(self, result, value):
        """Write the addend of frequency value (2^-48 ns per cycle): clamp(value) >> 16."""
        self.freq_out = self._clamp(value)
        self.freq = self._shr(self.freq_out, FBASE_SHIFT)
        result.addends.append(self.freq)

    # Commands
    def _step_actions(self, result, fields_):
        result.steps.append(fields_)
        result.evt_step = True
        self._write(result, self.fbase)
        self.integ = 0
        self.locked = False
        self.lock_cnt = 0
        self.out_cnt = 0
        self.dev = 0
        self.holdover = False
        self.state = START
        self.step_wait = True
        self.after_step = True
        self.cnt_step += 1

    def _step(self, result, e):
        v = self._wrap(-e)
        self._step_actions(result, split_step(v) if self.exact else v)

    def step_done(self, taken):
        self.step_wait = False
        if not taken:
            self.cnt_step_refused += 1

    def disable(self):
        """enable went low. The state is kept, but a step wait ends, because the counter's answers are ignored
        from then on."""
        self.step_wait = False

    def extern_step(self):
        self.state = START
        self.integ = 0
        self.locked = False
        self.lock_cnt = 0
        self.out_cnt = 0
        self.dev = 0
        self.holdover = False
        self.cnt_extern_step += 1

    def holdover_expire(self):
        """The quiet timer reached its limit. Returns the Result, or None when holdover is not entered."""
        if self.cfg.holdover_timeout == 0 or self.state not in (FREQ, DELAY, TRACK):
            return None
        result = Result()
        self.fbase = self.favg
        self.integ = 0
        self.locked = False
        self._write(result, self.favg)
        self.holdover = True
        self.state = HOLDOVER
        self.cnt_holdover += 1
        return result

    # One measurement
    def measure(self, m, tod_epoch, busy=False):
        cfg = self.cfg
        result = Result()
        if m.epoch != tod_epoch or self.step_wait:
            self.cnt_drop_epoch += 1
            result.drop = "epoch"
            return result
        if not LOG_INTERVAL_MIN <= m.log_interval <= LOG_INTERVAL_MAX:
            self.cnt_drop_interval += 1
            result.drop = "interval"
            return result
        if busy:
            self.cnt_drop_busy += 1
            result.drop = "busy"
            return result
        self.cnt_update += 1

        if m.coarse:
            self._step_actions(result, negate_normalized(m.coarse_sec, m.coarse_ns, m.coarse_subns))
            return result

        # Delay average, from exchanges sent after the frequency correction
        fresh = m.sm_fresh and self.trig_valid and 1 <= (m.sm_seq_id - self.trig_seq) % SEQ_MOD <= 0x7FFF
        if fresh and not self.p2p:
            sample = self._shr(m.ms + m.sm, 1)
            if self.d_valid:
                self.d = self._wrap(self.d + self._shr(sample - self.d, cfg.delay_shift))
            else:
                self.d = sample
            self.d_valid = True

        e = self._wrap(m.ms - self.d) if self.d_valid else self._wrap(m.ms)
        ae = abs(e)
        self.last_offset = e
        step_limit = cfg.step_thresh << SUBNS_BITS
        L = m.log_interval

        # After a step the next sample anchors whatever its size: at a 1 s interval and 50 ppm the drift of
        # one interval is beyond any useful step threshold.
        if self.state == START:
            if not self.after_step and ae > step_limit:
                self._step(result, e)
            else:
                self.ms_a = m.ms
                self.seq_a = m.seq_id
                self.after_step = False
                self.state = FREQ
            return result
        if self.state == FREQ:
            n = (m.seq_id - self.seq_a) % SEQ_MOD
            if n == 0 or n > FREQ_SPAN_MAX:
                self.ms_a = m.ms
                self.seq_a = m.seq_id
                self.cnt_freq_skip += 1
                return result
            if self.exact:
                q = (sat48(m.ms - self.ms_a) * RECIP[n]) >> RECIP_SHIFT
            else:
                q = (m.ms - self.ms_a) / n
            self.fbase = self._wrap(self.fbase + self._rate(q, L))
            self.favg = self.fbase
            self._write(result, self.fbase)
            self.trig_seq = m.seq_id
            self.trig_valid = True
            self.state = TRACK if self.d_valid else DELAY
            return result
        if self.state == DELAY:
            if not self.d_valid:
                return result
            self.state = TRACK
        if self.state == HOLDOVER:
            self.holdover = False
            self.lock_cnt = 0
            self.state = TRACK
        self._track(result, e, ae, L)
        return result

    def link(self, sample):
        """One link delay sample (2^-16 ns) taken into the delay filter. The filter starts again at the second
        sample taken after the first frequency estimate, because samples from before it carry our frequency error
        times half the peer's turnaround."""
        start = not self.d_valid
        if self.trig_valid and self.link_seen and not self.link_clean:
            start = True
            self.link_clean = True
        if self.trig_valid:
            self.link_seen = True
        if start:
            self.d = sample
        else:
            self.d = self._wrap(self.d + self._shr(sample - self.d, self.cfg.delay_shift))
        self.d_valid = True
        self.cnt_link += 1

    @property
    def link_wait(self):
        return self.p2p and not self.d_valid

    def _track(self, result, e, ae, L):
        cfg = self.cfg

        # Outlier
        if (self.locked and cfg.outlier_mult != 0 and ae > cfg.outlier_floor << SUBNS_BITS
                and ae * 16 > self.dev * cfg.outlier_mult and self.out_cnt < cfg.outlier_max):
            self.out_cnt += 1
            self.cnt_outlier += 1
            result.outlier = True
            return
        self.out_cnt = 0

        if ae > cfg.step_thresh << SUBNS_BITS:
            self._step(result, e)
            return

        # Deviation and rate
        if self.exact:
            self.dev = self.dev + ((min(ae, DEV_MAX) - self.dev) >> DEV_SHIFT)
        else:
            self.dev = self.dev + (ae - self.dev) / 2**DEV_SHIFT
        u = self._rate(self._sat(e), L)
        kp, ki = (cfg.kp_trk, cfg.ki_trk) if self.locked else (cfg.kp_acq, cfg.ki_acq)
        p = self._shr(u * kp, GAIN_SHIFT)
        i = self._shr(u * ki, GAIN_SHIFT)
        x = self.fbase + self.integ + i
        s = self._clamp(x)
        self.integ = self._wrap(s - self.fbase)
        y = s + p
        f = self._clamp(y)
        self._write(result, f)
        if s != x or f != y:
            self.cnt_clamp += 1
        self.favg = self._wrap(self.favg + self._shr(self.fbase + self.integ - self.favg, cfg.favg_shift))
        result.upd = (e, f)

        # Lock
        if not self.locked:
            if ae <= cfg.lock_window << SUBNS_BITS:
                self.lock_cnt += 1
                if self.lock_cnt >= cfg.lock_count:
                    self.locked = True
                    result.evt_lock = True
            else:
                self.lock_cnt = 0

    def status(self):
        values = {name: getattr(self, name) for name in COUNTERS}
        values.update(state=self.state, locked=int(self.locked), holdover=int(self.holdover),
                      step_wait=int(self.step_wait), last_offset=self.last_offset, delay=self.d,
                      delay_valid=int(self.d_valid), freq=self.freq, fbase=self.fbase, favg=self.favg,
                      integ=self.integ, dev=self.dev)
        return values


# an update of a measurement in cycle a commits in cycle a + 159 and shows from a + 160
UPDATE_COMMIT = 159
STATE_FIELDS = ("state", "fbase", "integ", "favg", "d", "d_valid", "dev", "locked", "lock_cnt", "out_cnt", "ms_a",
                "seq_a", "trig_seq", "trig_valid", "step_wait", "after_step", "holdover", "last_offset", "freq",
                "freq_out")
# fields that only link samples change, which a discarded update leaves as they are
LINK_FIELDS = ("d", "d_valid", "link_seen", "link_clean")
# a link sample seen in cycle x waits from x + 2, and a run that starts in cycle s commits in s + 6
LINK_WAIT = 2
LINK_RUN = 6


@dataclass
class Flight:
    """An accepted measurement whose update has not committed yet: its cycle, and per servo its Result, the state
    before it and what it added to each counter."""

    cycle: int
    meas: Meas
    results: list
    before: list
    deltas: list


class ServoOrder:
    """Feeds servo models (the bit-exact one and any others, with the same measurements) in the order that the
    servo section gives the events of a cycle, where Servo applies an update at once.

    Call ``cycle(c, ...)`` once for every cycle in order, with the servo's enable, the restart pulse, ``stepped``
    of the bus and the counter's answers of that cycle, then ``measure(c, m, epoch)`` when a measurement arrives
    in it. ``cycle`` returns the update that commits in c as (Flight, sent), where sent is False when ``enable``
    fell in its commit cycle. ``discarded`` collects the updates that a bus step the servo did not command threw
    away, and ``abandoned`` those that a restart or ``enable`` low ended.
    """

    def __init__(self, servos, p2p=False):
        self.servos = list(servos)
        self.p2p = p2p  # i_p2p as the servo takes it at a re-initialization
        self.waiting = None  # (sample, first cycle it may run)
        self.run = None  # (sample, start cycle)
        self.enable = False
        self.live = False
        self.taken = False
        self.flight = None
        self.busy_until = None
        self.discarded = []
        self.abandoned = []
        self.extern = []  # cycles of the bus steps the servo did not command

    def reset(self):
        """A block reset: the servo models are set up again by their owner."""
        self.enable = self.live = self.taken = False
        self.flight = self.busy_until = None
        self.waiting = self.run = None

    @property
    def step_wait(self):
        return self.servos[0].step_wait

    def _revert(self, flight, state=True):
        for servo, before, delta in zip(self.servos, flight.before, flight.deltas):
            for name in COUNTERS:
                setattr(servo, name, getattr(servo, name) - delta[name])
            if state:
                for name in STATE_FIELDS:
                    # an update in peer-to-peer mode never changes the link delay filter, which samples may have
                    # moved since
                    if not (servo.p2p and name in LINK_FIELDS):
                        setattr(servo, name, before[name])

    def _commit(self, flight, sent):
        if sent:
            for servo, result in zip(self.servos, flight.results):
                if result.steps:
                    servo.step_wait = True
        self.flight = None
        return (flight, sent)

    def cycle(self, c, enable, restart=False, stepped=False, taken=False, refused=False, addend=ADDEND_NOMINAL):
        was = self.enable
        self.enable = enable
        self.live = was and enable and not restart
        flight = self.flight
        self._link_commit(c)
        if restart or (enable and not was):
            if flight is not None:
                self._revert(flight, state=False)
                self.abandoned.append(flight)
            self.flight = None
            self.busy_until = None
            self.taken = False
            self._link_drop_all()
            for servo in self.servos:
                servo.restart(addend)
                servo.p2p = self.p2p
            return None
        if was and not enable:
            self._link_drop_all()
            committed = None
            if flight is not None:
                if c == flight.cycle + UPDATE_COMMIT:
                    committed = self._commit(flight, False)
                else:
                    self._revert(flight)
                    self.abandoned.append(flight)
            self.flight = None
            self.busy_until = None
            self.taken = False
            for servo in self.servos:
                servo.disable()
            return committed
        if not self.live:
            return None

        # A bus step comes before the update that commits in its cycle
        if stepped:
            if self.taken and self.step_wait:
                for servo in self.servos:
                    servo.step_wait = False
                self.taken = False
            else:
                if flight is not None:
                    self._revert(flight)
                    for servo in self.servos:
                        servo.cnt_drop_epoch += 1
                    self.discarded.append(flight)
                    self.flight = flight = None
                self.extern.append(c)
                for servo in self.servos:
                    servo.extern_step()
        if refused and self.step_wait:
            for servo in self.servos:
                servo.step_done(False)
            self.taken = False
        elif taken and self.step_wait:
            self.taken = True

        committed = None
        if flight is not None and c == flight.cycle + UPDATE_COMMIT:
            committed = self._commit(flight, True)
        self._link_start(c)
        return committed

    # Link delay samples: one waiting slot and short runs of the datapath between updates
    def _count_drop(self):
        for servo in self.servos:
            servo.cnt_link_drop += 1

    def _link_drop_all(self):
        for held in (self.waiting, self.run):
            if held is not None:
                self._count_drop()
        self.waiting = self.run = None

    def _link_commit(self, c):
        if self.run is not None and c >= self.run[1] + LINK_RUN:
            for servo in self.servos:
                servo.link(self.run[0])
            self.run = None

    def _link_start(self, c):
        idle = self.busy_until is None or c > self.busy_until
        if self.waiting is not None and self.run is None and idle and c >= self.waiting[1]:
            self.run = (self.waiting[0], c)
            self.waiting = None

    def _link_end(self, c):
        """An update that starts in cycle c ends a run that started in c - 5 to c - 1, and the sample waits again
        unless a newer one waits."""
        if self.run is None or not 1 <= c - self.run[1] <= LINK_RUN - 1:
            return
        if self.waiting is not None:
            self._count_drop()
        else:
            self.waiting = (self.run[0], c)
        self.run = None

    def link(self, c, sample):
        """A link delay sample on the servo's input in cycle c, after ``cycle(c, ...)``. Returns False when the
        servo does not see it, and counts it as dropped when it is seen in end-to-end mode or replaces a waiting
        sample."""
        if not self.live:
            return False
        if not self.servos[0].p2p:
            self._count_drop()
            return True
        if self.waiting is not None:
            self._count_drop()
        self.waiting = (sample, c + LINK_WAIT)
        return True

    def measure(self, c, m, epoch):
        """A measurement in cycle c: the Result of each servo, or None when the servo does not see it. An
        accepted one's commands go out only if ``cycle`` later returns it as sent."""
        if not self.live:
            return None
        if self.busy_until is not None and c <= self.busy_until:
            results = []
            for servo in self.servos:
                result = Result()
                if m.epoch != epoch or servo.step_wait:
                    servo.cnt_drop_epoch += 1
                    result.drop = "epoch"
                elif not LOG_INTERVAL_MIN <= m.log_interval <= LOG_INTERVAL_MAX:
                    servo.cnt_drop_interval += 1
                    result.drop = "interval"
                else:
                    servo.cnt_drop_busy += 1
                    result.drop = "busy"
                results.append(result)
            return results
        # the update reads d in its second cycle, after a run that commits in its first
        if self.run is not None and self.run[1] + LINK_RUN == c + 1:
            self._link_commit(c + 1)
        before = [({name: getattr(servo, name) for name in STATE_FIELDS},
                   {name: getattr(servo, name) for name in COUNTERS}) for servo in self.servos]
        results = [servo.measure(m, epoch) for servo in self.servos]
        if results[0].drop:
            return results
        self._link_end(c + 1)
        deltas = [{name: getattr(servo, name) - counts[name] for name in COUNTERS}
                  for servo, (_, counts) in zip(self.servos, before)]
        self.flight = Flight(c, m, results, [state for state, _ in before], deltas)
        self.busy_until = c + UPDATE_COMMIT
        # the wait starts only when the step goes out with the update
        for servo in self.servos:
            servo.step_wait = False
        return results


def phase_correction_ns(freq_before, freq_after, log_interval):
    """The change of the frequency output (2^-48 ns per cycle) integrated over one Sync interval, in ns."""
    return float(freq_after - freq_before) * float(cycles_per_interval(log_interval)) / 2**48


# Plant: a master with a frequency error and a slave counter driven by the addend, in true time

@dataclass
class SyncEvent:
    seq: int
    arrival: int  # true time of the Sync's arrival, 2^-16 ns
    cycle: int  # cycle of the arrival
    t1: int
    t2: int
    meas: Meas
    lost: bool = False


class Plant:
    """Master and slave clocks over true time (2^-16 ns units; cycle n starts at n * 3 ns).

    The master reads master_start + t * (1 + ppm / 10^6) at true time t. The slave is the counter: it adds the
    addend in use (2^-32 ns) once per cycle, linearly between cycles, and a step adds to it at a cycle
    boundary. Syncs leave the master every 2^log_interval s of true time and arrive after the master-to-slave
    delay (plus a uniform variation of +-var_ms); a Delay_Req leaves the slave dreq_fraction of an interval
    after each received Sync and arrives after the slave-to-master delay (+-var_sm). sync() gives the next
    Sync with the measurement that the engine would give for it; commands must be applied (set_addend,
    apply_step) in time order before asking for a Sync that arrives after them.
    """

    def __init__(self, ppm=50, master_start_ns=1_000_000, slave_start_ns=0, delay_ms_ns=500.0, delay_sm_ns=500.0,
                 var_ms_ns=0.0, var_sm_ns=0.0, log_interval=0, dreq_fraction=0.5, seed=1, addend=ADDEND_NOMINAL,
                 first_sync_ns=10_000, seq_start=0, epoch=0):
        self.ppm = Fraction(ppm).limit_denominator(10**9)
        self.master_start = int(Fraction(master_start_ns) * 65536)
        self.delay_ms = int(delay_ms_ns * 65536)
        self.delay_sm = int(delay_sm_ns * 65536)
        self.var_ms = int(var_ms_ns * 65536)
        self.var_sm = int(var_sm_ns * 65536)
        self.log_interval = log_interval
        self.dreq_fraction = Fraction(dreq_fraction).limit_denominator(1 << 20)
        self.rng = random.Random(seed)
        # slave segments: (start cycle, value at start in 2^-32 ns, addend)
        self.segments = [(0, int(Fraction(slave_start_ns) * 2**32), addend)]
        self.steps = []  # cycles at which a step took effect
        self.epoch0 = epoch
        self.next_send = int(Fraction(first_sync_ns) * 65536)
        self.seq = seq_start
        self.pending_dreq = None  # (sync seq, true send time)
        self.sm = 0
        self.sm_seq = 0

    @property
    def interval(self):
        return int(Fraction(IVAL_PER_SEC) * Fraction(2) ** self.log_interval)

    def master_at(self, t):
        return self.master_start + t + int(Fraction(t) * self.ppm / 10**6)

    def _segment(self, cycle):
        for segment in reversed(self.segments):
            if segment[0] <= cycle:
                return segment
        raise ValueError("time before the plant's start")

    def slave_frac_at(self, t):
        """Slave counter at true time t, 2^-32 ns, linear within a cycle."""
        cycle, within = divmod(t, CYCLE_UNITS)
        start, value, addend = self._segment(cycle)
        return value + (cycle - start) * addend + (within * addend) // CYCLE_UNITS

    def slave_at(self, t):
        return self.slave_frac_at(t) >> 16

    def offset_at(self, t):
        """True offset, slave minus master, 2^-16 ns."""
        return self.slave_at(t) - self.master_at(t)

    def epoch_at(self, t):
        cycle = t // CYCLE_UNITS
        return (self.epoch0 + sum(1 for step in self.steps if step <= cycle)) % 16

    def _check_order(self, cycle):
        if cycle < self.segments[-1][0]:
            raise ValueError(f"command at cycle {cycle} before the last one at {self.segments[-1][0]}")

    def set_addend(self, cycle, addend):
        """The addend in use from cycle on."""
        self._check_order(cycle)
        value = self.slave_frac_at(cycle * CYCLE_UNITS)
        self.segments.append((cycle, value, addend))

    def addend_at(self, cycle):
        return self._segment(cycle)[2]

    def apply_step(self, cycle, amount):
        """A step of amount (2^-16 ns) in effect from cycle on."""
        self._check_order(cycle)
        value = self.slave_frac_at(cycle * CYCLE_UNITS) + (amount << 16)
        self.segments.append((cycle, value, self.addend_at(cycle)))
        self.steps.append(cycle)

    def _vary(self, spread):
        return self.rng.randint(-spread, spread) if spread else 0

    def peek_arrival(self):
        return self.next_send + self.delay_ms

    def sync(self, lost=False):
        """The next Sync. A lost Sync gives no measurement and no Delay_Req."""
        seq = self.seq
        send = self.next_send
        self.seq = (self.seq + 1) % SEQ_MOD
        self.next_send += self.interval
        arrival = send + self.delay_ms + self._vary(self.var_ms)
        t1 = self.master_at(send)
        event = SyncEvent(seq=seq, arrival=arrival, cycle=arrival // CYCLE_UNITS, t1=t1, t2=0, meas=None, lost=lost)
        if lost:
            return event
        t2 = self.slave_at(arrival)
        event.t2 = t2
        epoch = self.epoch_at(arrival)

        # Newest completed delay exchange
        fresh = 0
        if self.pending_dreq is not None:
            dreq_seq, dreq_time = self.pending_dreq
            t3 = self.slave_at(dreq_time)
            t4 = self.master_at(dreq_time + self.delay_sm + self._vary(self.var_sm))
            self.sm = t4 - t3
            self.sm_seq = dreq_seq
            fresh = int(self.epoch_at(dreq_time) == epoch)
            self.pending_dreq = None
        self.pending_dreq = (seq, arrival + int(self.interval * self.dreq_fraction))

        meas = Meas(ms=t2 - t1, sm=self.sm, sm_fresh=fresh, seq_id=seq, sm_seq_id=self.sm_seq,
                    log_interval=self.log_interval, epoch=epoch)
        if abs(t2 // IVAL_PER_SEC - t1 // IVAL_PER_SEC) > 1:
            value = t2 - t1
            sec, rest = divmod(value, IVAL_PER_SEC)
            meas = replace(meas, coarse=1, ms=0, sm=0, sm_fresh=0, coarse_sec=sec, coarse_ns=rest >> SUBNS_BITS,
                           coarse_subns=rest & 0xFFFF)
        event.meas = meas
        return event

    def link_exchange(self, turnaround_ns=10_000):
        """A peer delay exchange that the slave starts half an interval before the next Sync arrives: the link
        delay sample it gives, ((t4 - t1) - (t3 - t2)) >> 1, with the turnaround timed by the master's clock."""
        start = self.next_send + self.delay_ms - self.interval // 2
        receipt = start + self.delay_sm + self._vary(self.var_sm)
        reply = receipt + int(Fraction(turnaround_ns) * 65536)
        t1, t2 = self.slave_at(start), self.master_at(receipt)
        t3, t4 = self.master_at(reply), self.slave_at(reply + self.delay_ms + self._vary(self.var_ms))
        return ((t4 - t1) - (t3 - t2)) >> 1

    def true_delay(self):
        """Mean path delay, 2^-16 ns, in master time units as the servo sees it."""
        return (self.delay_ms + self.delay_sm) / 2


@dataclass
class LoopRecord:
    seq: int
    offset: int  # true offset at the Sync's arrival, 2^-16 ns
    result: Result
    real: Result
    status: dict
    meas: Meas


def run_loop(cfg, plant, syncs, lost=(), cmd_latency=200, step_latency=7, addend_latency=8, meas_latency=40,
             addend_min=ADDEND_MIN_DEFAULT, addend_max=ADDEND_MAX_DEFAULT, real=True, p2p=False):
    """Close the loop: the bit-exact servo drives the plant, and the real-number servo is fed the same
    measurements alongside. Commands reach the counter cmd_latency cycles after the measurement. With `p2p`
    both servos run in peer-to-peer mode and take one link delay sample ahead of every Sync."""
    addend = plant.addend_at(0)
    servo = Servo(cfg, addend, addend_min, addend_max, exact=True, p2p=p2p)
    shadow = Servo(cfg, addend, addend_min, addend_max, exact=False, p2p=p2p) if real else None
    records = []
    for _ in range(syncs):
        if p2p:
            sample = plant.link_exchange()
            servo.link(sample)
            if real:
                shadow.link(sample)
        event = plant.sync(lost=(plant.seq in lost))
        if event.lost:
            continue
        offset = plant.offset_at(event.arrival)
        meas_cycle = event.cycle + meas_latency
        result = servo.measure(event.meas, plant.epoch_at(meas_cycle * CYCLE_UNITS))
        shadow_result = shadow.measure(event.meas, plant.epoch_at(meas_cycle * CYCLE_UNITS)) if real else None
        cmd_cycle = meas_cycle + cmd_latency
        for sec, ns, subns in result.steps:
            plant.apply_step(cmd_cycle + step_latency, normalized_units(sec, ns, subns))
            servo.step_done(True)
            if real:
                shadow.step_done(True)
        for value in result.addends:
            plant.set_addend(cmd_cycle + addend_latency, clamp(value, addend_min, addend_max))
        records.append(LoopRecord(event.seq, offset, result, shadow_result, servo.status(), event.meas))
    return records, servo, shadow
