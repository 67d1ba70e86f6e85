"""Cycle model of lh_tod, written from the lh_tod section of the interface specification."""

from dataclasses import dataclass, field

NS_PER_SEC = 1_000_000_000
FRAC_ONE = 1 << 32          # 1 ns in 2^-32 ns
SUBNS_ONE = 1 << 16         # 1 ns in 2^-16 ns
SEC_MOD = 1 << 48
CNT_MOD = 1 << 32

ADDEND_NOMINAL = 3 << 32
ADDEND_MIN_RESET = round(2.9 * FRAC_ONE)
ADDEND_MAX_RESET = round(3.1 * FRAC_ONE)

BUSY_CYCLES = 6
STEP_SHOW = 7    # cycles from a step pulse to the first bus cycle showing it
SET_SHOW = 5     # the same for a set
APPLY = 3        # cycles from a pulse to the offset change or counter load
BUS_DELAY = 4    # the bus shows P(m - 4)
ELAPSED_DELAY = 3   # the elapsed count shows E(m - 3)
ELAPSED_MOD = 1 << 96


def ts_to_units(sec, ns, subns):
    """Timestamp fields to an integer count of 2^-16 ns."""
    return (sec * NS_PER_SEC + ns) * SUBNS_ONE + subns


def units32_to_ts(value):
    """Non-negative count of 2^-32 ns to (sec, ns, subns) with subns truncated."""
    ns_total, frac = divmod(value, FRAC_ONE)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return (sec % SEC_MOD, ns, frac >> 16)


SLEW_LIMIT_SHIFT = 9


def limit_of(addend):
    """Largest slew step for an addend."""
    return addend >> SLEW_LIMIT_SHIFT


def clamp(value, low, high):
    if value < low:
        return low
    if value > high:
        return high
    return value


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Cfg:
    """Inputs of one cycle; pulses default low."""
    addend: int = 0
    addend_wr: int = 0
    addend_min: int = 0
    addend_max: int = 0
    clamp_wr: int = 0
    step_sec: int = 0        # signed
    step_ns: int = 0
    step_subns: int = 0
    step_wr: int = 0
    set_sec: int = 0
    set_ns: int = 0
    set_subns: int = 0
    set_wr: int = 0
    slew_amt: int = 0        # signed, 2^-16 ns
    slew_wr: int = 0
    slew_rate: int = 0       # level, 2^-32 ns per cycle
    utc_pending: int = 0     # signed
    utc_apply_sec: int = 0
    utc_wr: int = 0
    snap_req: int = 0
    srv_own: int = 0         # level: the servo owns the counter
    srv_addend_wr: int = 0
    srv_addend: int = 0
    srv_step_wr: int = 0
    srv_step_sec: int = 0    # signed
    srv_step_ns: int = 0
    srv_step_subns: int = 0


@dataclass
class Outputs:
    sec: int
    ns: int
    subns: int
    epoch: int
    sec_edge: int
    stepped: int
    addend: int
    utc_offset: int
    utc_sec: int
    utc_pending: int
    slew_active: int
    slew_remain: int
    snap_sec: int
    snap_ns: int
    snap_subns: int
    snap_epoch: int
    snap_utc_sec: int
    snap_valid: int
    cnt_step: int
    cnt_set: int
    cnt_refused: int
    cnt_clamp: int
    evt_refused: int
    evt_snap: int
    addend_min: int
    addend_max: int
    evt_servo_taken: int
    evt_servo_refused: int
    elapsed_count: int
    elapsed_mark_valid: int
    elapsed_mark: int


@dataclass
class TodModel:
    """State as held in the current cycle. Call outputs(), then advance(cfg) with that cycle's inputs."""

    cycle: int = 0
    # addend
    addend_req: int = ADDEND_NOMINAL
    addend_min: int = ADDEND_MIN_RESET
    addend_max: int = ADDEND_MAX_RESET
    addend_upd: int = 0
    addend_cur: int = ADDEND_NOMINAL
    addend_prev: int = ADDEND_NOMINAL
    cnt_clamp: int = 0
    # slew
    rate: int = 0
    slew_amt: int = 0
    slew_load: int = 0
    mag: int = 0
    neg: int = 0
    slew_step: int = 0
    slew_remain: int = 0
    slew_active: int = 0
    # time, in 2^-32 ns
    incr: int = ADDEND_NOMINAL
    acc: int = 0
    offset: int = 0
    history: list = field(default_factory=lambda: [0] * BUS_DELAY)
    # step and set commands
    busy: int = 0
    pending: list = field(default_factory=list)
    show: list = field(default_factory=list)
    cnt_step: int = 0
    cnt_set: int = 0
    cnt_refused: int = 0
    evt_refused: int = 0
    evt_servo_taken: int = 0
    evt_servo_refused: int = 0
    refusals: list = field(default_factory=list)
    # bus
    bus: tuple = (0, 0, 0)
    epoch: int = 0
    sec_edge: int = 0
    stepped: int = 0
    # utc
    utc_pend_val: int = 0
    utc_apply_sec: int = 0
    utc_pend: int = 0
    utc_off: int = 0
    utc_sec: int = 0
    # snapshot
    snap: tuple = (0, 0, 0)
    snap_epoch: int = 0
    snap_utc_sec: int = 0
    snap_valid: int = 0
    evt_snap: int = 0
    # elapsed count in 2^-32 ns: the addend of the cycle before is added every cycle, and the count shows the
    # sum of ELAPSED_DELAY cycles before
    elapsed: int = 0
    elapsed_history: list = field(default_factory=lambda: [0] * ELAPSED_DELAY)
    elapsed_count: int = 0
    elapsed_mark_valid: int = 0
    elapsed_mark: int = 0

    def outputs(self):
        return Outputs(
            sec=self.bus[0], ns=self.bus[1], subns=self.bus[2], epoch=self.epoch,
            sec_edge=self.sec_edge, stepped=self.stepped, addend=self.addend_cur,
            utc_offset=self.utc_off, utc_sec=self.utc_sec, utc_pending=self.utc_pend,
            slew_active=self.slew_active, slew_remain=self.slew_remain,
            snap_sec=self.snap[0], snap_ns=self.snap[1], snap_subns=self.snap[2],
            snap_epoch=self.snap_epoch, snap_utc_sec=self.snap_utc_sec, snap_valid=self.snap_valid,
            cnt_step=self.cnt_step, cnt_set=self.cnt_set, cnt_refused=self.cnt_refused,
            cnt_clamp=self.cnt_clamp, evt_refused=self.evt_refused, evt_snap=self.evt_snap,
            addend_min=self.addend_min, addend_max=self.addend_max, evt_servo_taken=self.evt_servo_taken,
            evt_servo_refused=self.evt_servo_refused, elapsed_count=self.elapsed_count,
            elapsed_mark_valid=self.elapsed_mark_valid, elapsed_mark=self.elapsed_mark)

    def bus_units(self):
        return ts_to_units(*self.bus)

    def advance(self, cfg):
        """Move to the next cycle, given the inputs of the current one."""
        nxt = self.cycle + 1

        # Commands: taken when not busy; a step meeting a set loses, and a servo step loses to either. The
        # servo's commands count only while it owns the counter, and then register addend writes are refused.
        srv_step = cfg.srv_own and cfg.srv_step_wr
        reg_cmd = cfg.step_wr or cfg.set_wr
        refused_reg = 1 if (cfg.addend_wr and cfg.srv_own) else 0
        refused_srv = 0
        if self.busy:
            refused_reg += cfg.step_wr + cfg.set_wr
            refused_srv += 1 if srv_step else 0
        elif reg_cmd or srv_step:
            refused_reg += 1 if (cfg.step_wr and cfg.set_wr) else 0
            refused_srv += 1 if (srv_step and reg_cmd) else 0
            if cfg.set_wr:
                bad = cfg.set_ns >= NS_PER_SEC
                target = (cfg.set_sec * NS_PER_SEC + cfg.set_ns) * FRAC_ONE + (cfg.set_subns << 16)
                self.pending.append(dict(at=self.cycle + APPLY, kind="set", refuse=bad, target=target, servo=0))
            else:
                if cfg.step_wr:
                    sec, ns, subns, servo = cfg.step_sec, cfg.step_ns, cfg.step_subns, 0
                else:
                    sec, ns, subns, servo = cfg.srv_step_sec, cfg.srv_step_ns, cfg.srv_step_subns, 1
                amount = ts_to_units(sec, ns, subns)
                bad = ns >= NS_PER_SEC or self.bus_units() + amount < 0
                self.pending.append(dict(at=self.cycle + APPLY, kind="step", refuse=bad, amount=amount,
                                         servo=servo))
        new_busy = BUSY_CYCLES if ((reg_cmd or srv_step) and not self.busy) else max(self.busy - 1, 0)
        if refused_reg or refused_srv:
            self.refusals.append((self.cycle + 1, refused_reg, refused_srv))

        due = [c for c in self.pending if c["at"] == nxt]
        self.pending = [c for c in self.pending if c["at"] != nxt]
        apply_set = None
        apply_step = None
        for command in due:
            if command["refuse"]:
                self.refusals.append((nxt, 1 - command["servo"], command["servo"]))
            elif command["kind"] == "set":
                apply_set = command
            else:
                apply_step = command

        # Refusal counter and pulses
        hits = [(reg, srv) for (at, reg, srv) in self.refusals if at == nxt]
        self.refusals = [entry for entry in self.refusals if entry[0] != nxt]
        evt_refused = 1 if sum(reg for reg, _ in hits) else 0
        evt_servo_refused = 1 if sum(srv for _, srv in hits) else 0
        cnt_refused = (self.cnt_refused + sum(reg + srv for reg, srv in hits)) % CNT_MOD
        evt_servo_taken = 1 if (apply_step is not None and apply_step["servo"]) else 0

        # Addend capture and clamp
        addend_req, addend_min, addend_max = self.addend_req, self.addend_min, self.addend_max
        if cfg.srv_own and cfg.srv_addend_wr:
            addend_req = cfg.srv_addend
        elif cfg.addend_wr and not cfg.srv_own:
            addend_req = cfg.addend
        if cfg.clamp_wr:
            addend_min, addend_max = cfg.addend_min, cfg.addend_max
        addend_cur = self.addend_cur
        cnt_clamp = self.cnt_clamp
        if self.addend_upd:
            addend_cur = clamp(self.addend_req, self.addend_min, self.addend_max)
            if addend_cur != self.addend_req:
                cnt_clamp = (cnt_clamp + 1) % CNT_MOD

        # Slew countdown
        if apply_set is not None:
            mag, neg, slew_step = 0, self.neg, 0
        elif self.slew_load:
            mag = abs(self.slew_amt) << 16
            neg = 1 if self.slew_amt < 0 else 0
            slew_step = 0
        else:
            slew_step = min(self.mag, self.rate, limit_of(self.addend_cur))
            mag = self.mag - slew_step
            neg = self.neg
        slew_remain = -(self.mag >> 16) if self.neg else (self.mag >> 16)
        slew_active = 1 if self.mag else 0

        # Increment of the next cycle
        if apply_set is not None:
            incr = self.addend_prev
        else:
            incr = self.addend_prev - self.slew_step if self.neg else self.addend_prev + self.slew_step

        # Counter and offset
        acc = self.acc + self.incr
        offset = self.offset
        history = self.history
        if apply_step is not None:
            offset = self.offset + (apply_step["amount"] << 16)
        if apply_set is not None:
            acc = apply_set["target"]
            offset = 0
            # the set value stands in for the last three cycles of the bus delay
            history = history[:-2] + [acc, acc]
        history = history + [acc + offset]
        published = history[-1 - BUS_DELAY]
        history = history[-BUS_DELAY - 1:]

        # Stepped flag
        show = list(self.show)
        if apply_step is not None:
            show.append(nxt + STEP_SHOW - APPLY)
        if apply_set is not None:
            show.append(nxt + SET_SHOW - APPLY)
        stepped = 1 if (nxt in show) else 0
        show = [c for c in show if c > nxt]

        bus = units32_to_ts(published)
        sec_edge = 1 if (bus[0] != self.bus[0] and not stepped) else 0
        epoch = (self.epoch + stepped) % 16

        # Elapsed count: the rate addend alone, marked in the first bus cycle of a step or set
        elapsed = (self.elapsed + self.addend_prev) % ELAPSED_MOD
        elapsed_history = (self.elapsed_history + [elapsed])[-ELAPSED_DELAY - 1:]
        elapsed_count = elapsed_history[0] >> 32
        if stepped:
            self.elapsed_mark = elapsed_count
            self.elapsed_mark_valid = 1

        # UTC offset
        utc_pend_val, utc_apply_sec, utc_pend, utc_off = (
            self.utc_pend_val, self.utc_apply_sec, self.utc_pend, self.utc_off)
        apply_now = self.utc_pend and not cfg.utc_wr and bus[0] >= self.utc_apply_sec
        if cfg.utc_wr:
            utc_pend_val, utc_apply_sec, utc_pend = cfg.utc_pending, cfg.utc_apply_sec, 1
        elif apply_now:
            utc_off, utc_pend = self.utc_pend_val, 0
        utc_sec = (bus[0] - (self.utc_pend_val if apply_now else self.utc_off)) % SEC_MOD

        # Snapshot
        if cfg.snap_req:
            self.snap = self.bus
            self.snap_epoch = self.epoch
            self.snap_utc_sec = self.utc_sec
            self.snap_valid = 1
        self.evt_snap = cfg.snap_req

        # Commit
        if apply_step is not None:
            self.cnt_step = (self.cnt_step + 1) % CNT_MOD
        if apply_set is not None:
            self.cnt_set = (self.cnt_set + 1) % CNT_MOD
        self.cycle = nxt
        self.addend_req, self.addend_min, self.addend_max = addend_req, addend_min, addend_max
        self.addend_upd = (cfg.srv_own and cfg.srv_addend_wr) or (cfg.addend_wr and not cfg.srv_own) or cfg.clamp_wr
        self.addend_prev = self.addend_cur
        self.addend_cur = addend_cur
        self.cnt_clamp = cnt_clamp
        self.rate = cfg.slew_rate
        if cfg.slew_wr:
            self.slew_amt = cfg.slew_amt
        self.slew_load = cfg.slew_wr
        self.mag, self.neg, self.slew_step = mag, neg, slew_step
        self.slew_remain, self.slew_active = slew_remain, slew_active
        self.incr = incr
        self.acc = acc
        self.offset = offset
        self.history = history
        self.busy = new_busy
        self.show = show
        self.evt_refused = evt_refused
        self.evt_servo_refused = evt_servo_refused
        self.evt_servo_taken = evt_servo_taken
        self.cnt_refused = cnt_refused
        self.bus = bus
        self.sec_edge = sec_edge
        self.stepped = stepped
        self.epoch = epoch
        self.utc_pend_val, self.utc_apply_sec, self.utc_pend, self.utc_off = (
            utc_pend_val, utc_apply_sec, utc_pend, utc_off)
        self.utc_sec = utc_sec
        self.elapsed = elapsed
        self.elapsed_history = elapsed_history
        self.elapsed_count = elapsed_count
