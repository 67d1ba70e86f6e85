"""A/B matcher: pairing table, high-water sequence, scrubber retirement, records and histogram samples.

The model handles operations one at a time in the order the matcher accepted them, which is what the pipeline's
forwarding guarantees. Each operation returns the records it makes as ``ExpRecord`` objects, which know which fields
the specification fixes and can be compared with a record read from memory.
"""

from dataclasses import dataclass, field

from . import records as r
from .tod import IVAL_PER_SEC, SEC_MOD, Ts, ival_to_rival

WINDOW = 4096
SEQ_MOD = 1 << 32
HALF = 1 << 31
NS_PER_SEC = 1_000_000_000
RESYNC = 32  # records the follower looks ahead after an order error

# Age-out on the step-free elapsed count. An entry keeps bits [21:10] of the count, so its install time is
# known to a slot of 1.024 us and ages up to 4,096 slots are compared exactly.
SLOT_SHIFT = 10
SLOT_BITS = 12
SLOT_MOD = 1 << SLOT_BITS
AGE_OUT_LIMIT_NS = 2_097_151
AGE_OUT_DEFAULT_NS = 100_000
# A table entry keeps the low 8 bits of its stamp's seconds
ENTRY_SEC_MOD = 256

EMPTY = 0
PENDING = 1
PAIRED = 2

LINE_A = 0
LINE_B = 1


@dataclass
class MatchMsg:
    """A stamped message as it reaches the matcher (``smsg_t``)."""

    feed: int
    line: int
    seq: int
    stamp: Ts | None  # None when the stamp is undefined (no SOF time)
    epoch: int
    latency: int
    lat_valid: bool
    winner: bool
    flags: int  # stamp_flags_t: bit 0 sof_bad, 1 stale, 2 epoch_cross
    key: object = None  # the test's handle on the message

    def ns_total(self):
        return self.stamp.sec * 1_000_000_000 + self.stamp.ns


@dataclass
class ExpRecord:
    """An expected record: fields that must match, with ``None`` where the specification leaves a field open."""

    rtype: int
    source: int
    seq: int
    fields: dict
    reasons: tuple = ()  # allowed reasons of a one-sided record
    messages: tuple = ()  # the MatchMsg objects the record reports
    sample: tuple = (False, 0, False, 0)  # histogram sample: lat_valid, latency, skew_valid, skew
    line_b_free: bool = False  # RF_LINE_B of a pair is open (the two copies met too close to order them)
    free_flags: int = 0  # other flag bits the specification leaves open
    installed: tuple = None  # install slot (low, high) of the record's table entry, if known

    def key(self):
        return (self.source, self.rtype, self.seq)

    def compare(self, rec):
        """List of differences between this expectation and a decoded record (``records.Record``)."""
        diffs = []
        if rec.rtype != self.rtype:
            return [f"type {rec.rtype} != {self.rtype}"]
        hdr = rec["hdr"]
        if hdr["source"] != self.source:
            diffs.append(f"source {hdr['source']} != {self.source}")
        if self.rtype == r.REC_SOLO:
            if hdr["reason"] not in self.reasons:
                diffs.append(f"reason {hdr['reason']} not in {self.reasons}")
        elif hdr["reason"] != 0:
            diffs.append(f"reason {hdr['reason']} != 0")
        for name, want in self.fields.items():
            if want is None:
                continue
            if name == "epoch":
                got = hdr["epoch"]
            elif name == "flags":
                got = hdr["flags"]
                mask = 0xFFFF & ~self.free_flags
                if self.line_b_free:
                    mask &= ~(1 << r.RF_LINE_B)
                if (got ^ want) & mask:
                    diffs.append(f"flags {got:#06x} != {want:#06x}")
                continue
            elif name in ("stamp_a", "stamp"):
                got_ts = rec[name]
                sec, ns, subns = want
                if sec is not None and not _allowed(got_ts.sec, sec):
                    diffs.append(f"{name} seconds {got_ts.sec} != {_show(sec)}")
                if (got_ts.ns, got_ts.subns) != (ns, subns):
                    diffs.append(f"{name} {got_ts.ns}+{got_ts.subns:#06x} != {ns}+{subns:#06x}")
                continue
            else:
                got = rec[name]
            if not _allowed(got, want):
                diffs.append(f"{name} {got} != {_show(want)}")
        return diffs


def _allowed(got, want):
    """A field matches one value, or any of a frozenset of values where the bench knows the time only that well."""
    return got in want if isinstance(want, frozenset) else got == want


def _show(want):
    return "{" + ", ".join(str(value) for value in sorted(want)) + "}" if isinstance(want, frozenset) else str(want)


def _one_or_set(values):
    values = frozenset(values)
    return next(iter(values)) if len(values) == 1 else values


def _all(*conditions):
    """And of conditions that may be unknown (None): False if any is False, else None if any is unknown."""
    if any(condition is False for condition in conditions):
        return False
    if any(condition is None for condition in conditions):
        return None
    return True


def serial_diff(high, seq):
    return (high - seq) % SEQ_MOD


def age_threshold(age_out_ns):
    """Threshold in slots: bits [20:10] of the age-out time, held to its largest value."""
    return min(age_out_ns, AGE_OUT_LIMIT_NS) >> SLOT_SHIFT


def elapsed_slot(count_ns):
    """The slot of an elapsed count, unwrapped (the table keeps its low 12 bits)."""
    return count_ns >> SLOT_SHIFT


def aged_out(installed, now, threshold):
    """The scrubber's age test on slots: the wait since the install, modulo 2^12, above the threshold."""
    return (now - installed) % SLOT_MOD > threshold


def _span(value):
    """(low, high) of a value that may be known only to a range."""
    if isinstance(value, tuple):
        return value
    return (value, value)


def _slots(count):
    low, high = _span(count)
    return (elapsed_slot(low), elapsed_slot(high))


def _decide(outcomes):
    """True or False when every outcome agrees, None when they differ."""
    outcomes = set(outcomes)
    return outcomes.pop() if len(outcomes) == 1 else None


def aged_range(installed, now, threshold):
    """The age test where the install slot, the current count and the threshold are known only to ranges:
    True when every combination ages the entry, False when none does, None otherwise."""
    inst_low, inst_high = installed
    now_low, now_high = _slots(now)
    thr_low, thr_high = _span(threshold)
    # the visit comes after the install, so a wait below zero is only the ranges overlapping
    waits = range(max(0, now_low - inst_high), max(0, now_high - inst_low) + 1)
    if len(waits) > SLOT_MOD:
        return None
    return _decide(aged_out(0, wait, thr) for wait in waits for thr in (thr_low, thr_high))


def next_mark(previous, count):
    """The mark in force after the counter marks `count` (None: no mark is valid), as (count, crowded). Crowded
    means the mark before it fell in the same slot, so an entry installed in that slot may have seen 16 steps."""
    if count is None:
        return None
    crowded = previous is not None and elapsed_slot(previous[0]) == elapsed_slot(count)
    return (count, crowded)


def note_mark(marks, cycle, count):
    """Follow the counter's mark into `marks`, a list of (first cycle, mark in force). A new entry is added in
    `cycle` when the raw mark `count` (None while no mark is valid) differs from the mark in force, or when the
    list is empty."""
    current = marks[-1][1] if marks else None
    if not marks or count != (current[0] if current else None):
        marks.append((cycle, next_mark(current, count)))


def _mark_key(mark):
    """A sort key for a mark given as None, a bare count or (count, crowded)."""
    if mark is None:
        return (-1, False)
    return mark if isinstance(mark, tuple) else (mark, False)


def older_than_mark(installed, mark_slot, now, crowded):
    """The mark rule on slots: the entry's age A = (now - installed) mod 4,096 against the mark's age
    M = min(now - mark_slot, 4,096). The entry is older than the last step or set when A > M, or A = M with the
    mark crowded."""
    age = (now - installed) % SLOT_MOD
    mark_age = min(now - mark_slot, SLOT_MOD)
    return age > mark_age or (age == mark_age and crowded)


# install slots times judging slots above which an open range is not worth walking
MARK_RANGE_LIMIT = 1 << 16


def marked(installed, mark, now=None):
    """Whether a table entry is taken as older than the last step or set (mark None while no mark is valid). The
    rule compares the entry's 12-bit age with the mark's age held to 4,096 slots, both at the elapsed count `now`
    of the judging cycle (a count or a (low, high) range). Without a count, the install slot is compared with the
    slot of the mark at full width, which is the same rule while both ages are below 4,096 slots. None when the
    ranges allow both outcomes. A mark given as a bare count is not crowded."""
    if mark is None:
        return False
    if installed is None:
        return None
    count, crowded = mark if isinstance(mark, tuple) else (mark, False)
    slot = elapsed_slot(count)
    low, high = installed
    if now is None:
        outcomes = set()
        if low < slot:
            outcomes.add(True)
        if low <= slot <= high:
            outcomes.add(crowded)
        if high > slot:
            outcomes.add(False)
        return _decide(outcomes)
    now_low, now_high = _slots(now)
    # the judging cycle comes after the install and shows the mark, so slots below both are only range overlap
    now_low = max(now_low, low, slot)
    now_high = max(now_high, now_low)
    if (high - low + 1) * (now_high - now_low + 1) > MARK_RANGE_LIMIT:
        return None
    return _decide(older_than_mark(installed_slot, slot, now_slot, crowded)
                   for installed_slot in range(low, high + 1)
                   for now_slot in range(now_low, now_high + 1) if now_slot >= installed_slot)


def rebuilt_seconds(sec, bus_sec):
    """Seconds that the matcher rebuilds from the low 8 bits of `sec` on the bus seconds S: the one value from
    S - 254 to S + 1 with those low bits. The second value is below zero when that value lies before time zero
    (S below 254), where the 48-bit field wraps."""
    raw = bus_sec + 1 - (bus_sec + 1 - sec) % ENTRY_SEC_MOD
    return raw % SEC_MOD, raw


def _seconds_set(bus_sec):
    if bus_sec is None:
        return None
    return (bus_sec,) if isinstance(bus_sec, int) else tuple(sorted(bus_sec))


class MatcherModel:
    """One feed's matcher. ``lookup``, ``visit`` and ``scrub`` return lists of ExpRecord.

    The operations take the bus epoch that an entry is rebuilt with (None: the entry's own), the elapsed count in
    ns (a number, or a (low, high) range where the caller knows it only that well), the mark in force (a count,
    or None while no mark is valid) and the bus seconds that a table stamp's seconds are rebuilt on (a number or
    a set, None to leave the rebuild to the stamp's own seconds). An entry installed without a count ages only by
    sequence.
    """

    def __init__(self, feed, window=WINDOW, age_out_ns=AGE_OUT_DEFAULT_NS):
        self.feed = feed
        self.window = window
        self.threshold = age_threshold(age_out_ns)
        self.reset()

    def reset(self):
        self.state = [EMPTY] * self.window
        self.entry = [None] * self.window  # MatchMsg pending, or the paired sequence
        self.installed = [None] * self.window  # (low, high) install slot of a pending entry
        self.high = 0
        self.high_valid = False
        self.pending = 0
        self.pointer = 0
        self.counts = dict(lookups=0, installs=0, pairs=0, late=0, dup=0, aged_seq=0, aged=0, flushed=0,
                           stamp_invalid=0)

    def set_age_out(self, age_out_ns):
        self.threshold = age_threshold(age_out_ns)

    # high-water sequence

    def is_late(self, seq):
        if not self.high_valid:
            return False
        d = serial_diff(self.high, seq)
        return self.window <= d < HALF

    def is_ahead(self, seq):
        if not self.high_valid:
            return True
        return serial_diff(self.high, seq) >= HALF

    def out_of_window(self, seq):
        return self.high_valid and serial_diff(self.high, seq) >= self.window

    # commands

    def flush(self, resync=False):
        self.counts["flushed"] += self.pending
        self.state = [EMPTY] * self.window
        self.entry = [None] * self.window
        self.installed = [None] * self.window
        self.pending = 0
        if resync:
            self.high_valid = False

    # operations

    def lookup(self, msg, bus_epoch=None, now=None, mark=None, bus_sec=None):
        """Look up one message. `now` is the elapsed count when the lookup resolves, kept if it installs and used to
        judge the stamp of the entry it meets."""
        self.counts["lookups"] += 1
        seq = msg.seq % SEQ_MOD
        slot = seq % self.window
        if self.is_late(seq):
            self.counts["late"] += 1
            return [self._solo(msg, r.REASON_LATE, incoming=True, bus_epoch=bus_epoch)]
        before = (self.high, self.high_valid)
        if self.is_ahead(seq):
            self.high = seq
            self.high_valid = True
        state = self.state[slot]
        out = []
        if state == EMPTY:
            self._install(slot, msg, now)
        elif state == PENDING:
            entry = self.entry[slot]
            installed = self.installed[slot]
            if entry.seq % SEQ_MOD == seq:
                if entry.line != msg.line:
                    self.counts["pairs"] += 1
                    self.state[slot] = PAIRED
                    self.entry[slot] = seq
                    self.installed[slot] = None
                    self.pending -= 1
                    out.append(self._pair(entry, msg, bus_epoch, mark, installed, now, bus_sec))
                else:
                    self.counts["dup"] += 1
                    out.append(self._solo(msg, r.REASON_DUPLICATE, incoming=True, bus_epoch=bus_epoch))
            else:
                self.counts["aged_seq"] += 1
                self.pending -= 1
                rec = self._solo(entry, r.REASON_AGED_SEQ, incoming=False, bus_epoch=bus_epoch, mark=mark,
                                 installed=installed, now=now, bus_sec=bus_sec)
                # an entry already out of the window before this lookup may have met the scrubber first
                if before[1] and serial_diff(before[0], entry.seq) >= self.window:
                    rec.reasons = (r.REASON_AGED_SEQ, r.REASON_AGED)
                out.append(rec)
                self._install(slot, msg, now)
        else:
            if self.entry[slot] == seq:
                self.counts["dup"] += 1
                out.append(self._solo(msg, r.REASON_DUPLICATE, incoming=True, bus_epoch=bus_epoch))
            else:
                self._install(slot, msg, now)
        return out

    def _install(self, slot, msg, now):
        self.counts["installs"] += 1
        self.state[slot] = PENDING
        self.entry[slot] = msg
        self.installed[slot] = None if now is None else _slots(now)
        self.pending += 1

    def retireable(self, slot, now=None, threshold=None, possible=False):
        """A visit to `slot` at the elapsed count `now` retires its entry. Where the count, the threshold or the
        install slot is known only to a range, `possible` asks whether some value in them retires it, and
        otherwise whether every value does."""
        if self.state[slot] != PENDING:
            return False
        if self.out_of_window(self.entry[slot].seq):
            return True
        installed = self.installed[slot]
        if now is None or installed is None:
            return False
        aged = aged_range(installed, now, self.threshold if threshold is None else threshold)
        return possible if aged is None else aged

    def scrub(self, slot, now=None, bus_epoch=None, mark=None, threshold=None, bus_sec=None):
        """One scrubber visit to `slot` at the elapsed count `now`."""
        if not self.retireable(slot, now, threshold):
            return []
        return [self.retire(slot, bus_epoch, mark, now, bus_sec)]

    def visit(self, now=None, bus_epoch=None, mark=None, threshold=None, bus_sec=None):
        """One scrubber visit at the pointer, which then moves on by one."""
        slot = self.pointer
        self.pointer = (slot + 1) % self.window
        return self.scrub(slot, now, bus_epoch, mark, threshold, bus_sec)

    def retire(self, slot, bus_epoch=None, mark=None, now=None, bus_sec=None):
        entry = self.entry[slot]
        installed = self.installed[slot]
        self.counts["aged"] += 1
        self.state[slot] = EMPTY
        self.entry[slot] = None
        self.installed[slot] = None
        self.pending -= 1
        return self._solo(entry, r.REASON_AGED, incoming=False, bus_epoch=bus_epoch, mark=mark, installed=installed,
                          now=now, bus_sec=bus_sec)

    def pending_entries(self):
        return [(slot, self.entry[slot]) for slot in range(self.window) if self.state[slot] == PENDING]

    def retire_all(self, older_than_ns=None, bus_epoch=None, mark=None, now=None, bus_sec=None):
        """Retire every pending entry (stamped before a time, if given) as the scrubber would, in slot order."""
        out = []
        for slot, entry in self.pending_entries():
            if older_than_ns is None or self.out_of_window(entry.seq) or (
                entry.stamp is not None and entry.ns_total() < older_than_ns
            ):
                out.append(self.retire(slot, bus_epoch, mark, now, bus_sec))
        return out

    # records

    @staticmethod
    def _stamp(msg, incoming, exact, bus_sec):
        """The stamp a record carries for `msg` as (seconds, ns, subns), and the set of its values in 2^-16 ns for
        the skew. A table stamp's seconds are rebuilt on the bus seconds, and where those are known only to a set,
        the seconds are the frozenset of their rebuilds. Without bus seconds a table stamp keeps its own seconds when
        it is exact and leaves them open otherwise (None)."""
        if msg.stamp is None:
            return None, None
        stamp = msg.stamp
        rest = (stamp.ns << 16) + stamp.subns
        if incoming:
            return (stamp.sec, stamp.ns, stamp.subns), {stamp.units()}
        if bus_sec is None:
            return (stamp.sec if exact else None, stamp.ns, stamp.subns), ({stamp.units()} if exact else None)
        fields, units = set(), set()
        for seconds in _seconds_set(bus_sec):
            field, raw = rebuilt_seconds(stamp.sec, seconds)
            fields.add(field)
            # below zero the 48-bit seconds wrap, and which stamp is the later is open
            units.update({field * IVAL_PER_SEC + rest, raw * IVAL_PER_SEC + rest})
        return (_one_or_set(fields), stamp.ns, stamp.subns), units

    @staticmethod
    def _exact(msg, incoming, bus_epoch, installed=None, mark=None, now=None):
        """An incoming message keeps its own stamp. A table stamp is exact when the entry's epoch is the bus
        epoch and the mark rule does not take the entry as older than the last step or set."""
        if incoming or bus_epoch is None:
            return True
        if msg.epoch != bus_epoch:
            return False
        older = marked(installed, mark, now)
        return None if older is None else not older

    def _pair(self, entry, msg, bus_epoch, mark=None, installed=None, now=None, bus_sec=None):
        a, b = (entry, msg) if entry.line == LINE_A else (msg, entry)
        a_exact = self._exact(a, a is msg, bus_epoch, installed, mark, now)
        b_exact = self._exact(b, b is msg, bus_epoch, installed, mark, now)
        same_epoch = a.epoch == b.epoch
        stamp_valid = a_exact
        skew_valid = _all(a_exact, b_exact, same_epoch, a.flags == 0 and b.flags == 0)
        free = int(stamp_valid is None) << r.RF_STAMP_VALID | int(skew_valid is None) << r.RF_SKEW_VALID
        flags = 0
        flags |= int(bool(stamp_valid)) << r.RF_STAMP_VALID
        flags |= int(bool(skew_valid)) << r.RF_SKEW_VALID
        flags |= int(a.lat_valid) << r.RF_LAT_A_VALID
        flags |= int(b.lat_valid) << r.RF_LAT_B_VALID
        flags |= int(a.winner) << r.RF_WIN_A
        flags |= int(b.winner) << r.RF_WIN_B
        flags |= int(msg.line == LINE_B) << r.RF_LINE_B
        flags |= (a.flags & 7) << r.RF_FLAGS_A
        flags |= (b.flags & 7) << r.RF_FLAGS_B
        if stamp_valid is False:
            self.counts["stamp_invalid"] += 1
        stamp_a, a_units = self._stamp(a, a is msg, a_exact, bus_sec)
        _, b_units = self._stamp(b, b is msg, b_exact, bus_sec)
        skew = None
        if a_units is not None and b_units is not None:
            skew = _one_or_set(ival_to_rival(b_value - a_value) for a_value in a_units for b_value in b_units)
        fields = {
            "epoch": a.epoch,
            "flags": flags,
            "seq": a.seq % SEQ_MOD,
            "stamp_a": stamp_a,
            "skew": skew,
            "lat_a": a.latency,
            "lat_b": b.latency,
        }
        lat_sample = (False, 0)
        if a.winner:
            lat_sample = (a.lat_valid, a.latency if a.lat_valid else 0)
        elif b.winner:
            lat_sample = (b.lat_valid, b.latency if b.lat_valid else 0)
        skew_sample = (skew_valid, skew if skew_valid else 0)
        if skew_valid and isinstance(skew, frozenset):
            # the bench knows the rebuild only to a set, so the record's own skew decides the sample
            skew_sample = (None, 0)
        return ExpRecord(r.REC_PAIR, self.feed, a.seq % SEQ_MOD, fields, (), (a, b), lat_sample + skew_sample,
                         free_flags=free, installed=installed)

    def _solo(self, msg, reason, incoming, bus_epoch, mark=None, installed=None, now=None, bus_sec=None):
        exact = self._exact(msg, incoming, bus_epoch, installed, mark, now)
        line_b = msg.line == LINE_B
        flags = int(bool(exact)) << r.RF_STAMP_VALID
        # the only latency sits in bit 2 for either line, the rest follows the message's line
        flags |= int(msg.lat_valid) << r.RF_LAT_A_VALID
        flags |= int(msg.winner) << (r.RF_WIN_B if line_b else r.RF_WIN_A)
        flags |= int(line_b) << r.RF_LINE_B
        flags |= (msg.flags & 7) << (r.RF_FLAGS_B if line_b else r.RF_FLAGS_A)
        if exact is False:
            self.counts["stamp_invalid"] += 1
        fields = {
            "epoch": msg.epoch,
            "flags": flags,
            "seq": msg.seq % SEQ_MOD,
            "stamp": self._stamp(msg, incoming, exact, bus_sec)[0],
            "latency": msg.latency,
            "reserved_w5": 0,
            "reserved_w7": 0,
        }
        reasons = (reason,)
        lat_sample = (False, 0)
        if msg.winner:
            lat_sample = (msg.lat_valid, msg.latency if msg.lat_valid else 0)
        return ExpRecord(r.REC_SOLO, self.feed, msg.seq % SEQ_MOD, fields, reasons, (msg,), lat_sample + (False, 0),
                         free_flags=int(exact is None) << r.RF_STAMP_VALID, installed=installed)


@dataclass
class Comparison:
    matched: int = 0
    errors: list = field(default_factory=list)
    missing: list = field(default_factory=list)
    unexpected: list = field(default_factory=list)
    pairs: list = field(default_factory=list)  # (record seen, its expectation) in the order seen


def compare_records(expected, seen, limit=40):
    """Match expected records with decoded records of the same source, type and sequence.

    Records with the same key are matched in order, so a sequence reported twice (a duplicate after a pair) is
    compared with its expectations in the order they were produced. Returns a Comparison.
    """
    result = Comparison()
    by_key = {}
    for exp in expected:
        by_key.setdefault(exp.key(), []).append(exp)
    used = {}
    for rec in seen:
        hdr = rec["hdr"]
        key = (hdr["source"], rec.rtype, rec["seq"])
        candidates = by_key.get(key, [])
        index = used.get(key, 0)
        if index >= len(candidates):
            result.unexpected.append(rec)
            continue
        # among several expectations of one key, take the first that matches, else the next in order
        chosen = None
        for k in range(index, len(candidates)):
            if not candidates[k].compare(rec):
                chosen = k
                break
        if chosen is None:
            chosen = index
            diffs = candidates[index].compare(rec)
            if len(result.errors) < limit:
                result.errors.append(f"source {key[0]} type {key[1]} seq {key[2]:#x}: " + ", ".join(diffs))
            else:
                result.errors.append("...")
        candidates[index], candidates[chosen] = candidates[chosen], candidates[index]
        used[key] = index + 1
        result.matched += 1
        result.pairs.append((rec, candidates[index]))
    for key, candidates in by_key.items():
        for exp in candidates[used.get(key, 0):]:
            result.missing.append(exp)
    return result


class ScrubFollower:
    """Runs a matcher model through its lookups and the scrubber's visits in the order the matcher started them.

    The scrubber's pointer and the gate cannot be seen from the ports, so the visits are placed by the records:
    records leave in the order their operations started, and an aged record between the records of two lookups
    tells that the pointer reached that slot between them. Everything else is checked against the
    specification. The pointer only moves forward, one slot per visit, so every slot it passed on the way must
    have held nothing it would retire; each visit takes a cycle without a lookup; and an entry retired must be
    old enough at some cycle in which that visit could have started.

    The callbacks describe operations started in cycles first to last. `elapsed(first, last)` gives the lowest and
    highest elapsed count (ns) that they work with, `thresholds(first, last)` the lowest and highest age-out
    threshold (slots) of visits, `views(first, last)` the set of (bus epoch, mark) pairs that their records
    may be made with, the mark being None while none is valid, and `seconds(first, last, msg)` the set of bus
    seconds that their table stamps may be rebuilt on (None leaves the rebuild to each stamp's own seconds), where
    `msg` is the message looked up or retired, whose acceptance bounds the cycles from below. Lookups need
    `lookup_cycle` on each message.
    """

    def __init__(self, model, elapsed, thresholds, views, limit=40, seconds=None):
        self.model = model
        self.elapsed = elapsed
        self.thresholds = thresholds
        self.views = views
        self.seconds = seconds or (lambda first, last, msg: None)
        self.limit = limit
        self.expected = []
        self.errors = []
        self.anchored = False
        self.budget = 0  # free cycles that visits have not yet used
        self.visits = 0
        self.retired = []  # (slot, sequence) of every retirement, in order
        self.retired_between = 0  # retirements placed before the last lookup
        self.ops = 0  # lookups so far
        self.installed_op = {}  # slot -> lookups before the one that installed its entry
        self.anchor_ops = 0
        self.anchor_high = (0, False)
        self.span_low = 0  # lowest count since the last retirement
        self.span_threshold = 0  # highest threshold since the last retirement

    def error(self, text):
        if len(self.errors) < self.limit:
            self.errors.append(text)

    def _views(self, first, last):
        return sorted(self.views(first, last), key=lambda view: (view[0], _mark_key(view[1])))

    def run(self, msgs, seen, end_cycle):
        """Expected records of `msgs` (in lookup order), with the visits placed by `seen` (this feed's records in
        the order they left). Visits after the last lookup run to `end_cycle`. Returns the expected records."""
        index = 0
        prev_cycle = None
        for msg in msgs:
            if prev_cycle is not None:
                index = self._visits(seen, index, prev_cycle + 1, msg.lookup_cycle - 1, msg)
            index = self._lookup(msg, seen, index)
            prev_cycle = msg.lookup_cycle
        self.retired_between = len(self.retired)
        if prev_cycle is not None:
            index = self._visits(seen, index, prev_cycle + 1, end_cycle)
        for rec in seen[index:]:
            self.error(f"record type {rec.rtype} seq {rec['seq']:#x} reason {rec['hdr']['reason']} left after "
                       f"every operation the model placed")
        return self.expected

    def _either(self, rec, msg, views, entry=None, now=None, bus_sec=None):
        """The bus epoch and the mark may change while the record is made: the record may be made with any of
        `views`."""
        model = self.model
        counts = dict(model.counts)
        options = [rec]
        for epoch, mark in views[1:]:
            if rec.rtype == r.REC_PAIR:
                stored = next(m for m in rec.messages if m is not msg)
                options.append(model._pair(stored, msg, epoch, mark, rec.installed, now, bus_sec))
            elif entry is not None:
                options.append(model._solo(entry, rec.reasons[0], incoming=False, bus_epoch=epoch, mark=mark,
                                           installed=rec.installed, now=now, bus_sec=bus_sec))
            else:
                incoming = rec.messages[0] is msg
                options.append(model._solo(rec.messages[0], rec.reasons[0], incoming=incoming, bus_epoch=epoch,
                                           mark=mark, installed=rec.installed, now=now, bus_sec=bus_sec))
        model.counts = counts
        return EitherRecord(options)

    def _lookup(self, msg, seen, index):
        model = self.model
        cycle = msg.lookup_cycle
        views = self._views(cycle, cycle)
        epoch, mark = views[0]
        now = self.elapsed(cycle, cycle)
        bus_sec = self.seconds(cycle, cycle, msg)
        recs = model.lookup(msg, bus_epoch=epoch, now=now, mark=mark, bus_sec=bus_sec)
        if len(views) > 1:
            recs = [self._either(rec, msg, views, now=now, bus_sec=bus_sec) for rec in recs]
        slot = msg.seq % model.window
        if model.state[slot] == PENDING and model.entry[slot] is msg:
            self.installed_op[slot] = self.ops
        self.ops += 1
        for rec in recs:
            if r.REASON_AGED_SEQ in rec.reasons:
                rec.reasons = (r.REASON_AGED_SEQ,)
            self.expected.append(rec)
            if index < len(seen) and _key(seen[index]) == rec.key():
                index += 1
                continue
            got = [_key(x) for x in seen[index:index + 4]]
            self.error(f"lookup of seq {msg.seq:#x} line {msg.line} in cycle {cycle}: record "
                       f"{rec.key()} expected next, {got} seen")
            # take up the order again from the record, if it comes soon
            ahead = [k for k in range(index, min(index + RESYNC, len(seen))) if _key(seen[k]) == rec.key()]
            if ahead:
                index = ahead[0] + 1
        return index

    def _visits(self, seen, index, first, last, next_msg=None):
        model = self.model
        free = max(0, last - first + 1)
        last = max(first, last)
        now = self.elapsed(first, last)
        threshold = self.thresholds(first, last)
        if self.anchored:
            self.budget += free
            if free:
                self.span_low = min(self.span_low, now[0])
                self.span_threshold = max(self.span_threshold, threshold[1])
        while index < len(seen):
            rec = seen[index]
            if rec.rtype != r.REC_SOLO or rec["hdr"]["reason"] != r.REASON_AGED:
                break
            slot = rec["seq"] % model.window
            if model.state[slot] != PENDING or model.entry[slot].seq % SEQ_MOD != rec["seq"]:
                break
            if not self.anchored:
                # the first retirement fixes the pointer, which has moved freely since reset
                self.anchored = True
                model.pointer = slot
                self.budget = free
                self.span_low = now[0]
                self.span_threshold = threshold[1]
            steps = (slot - model.pointer) % model.window + 1
            old_enough = model.retireable(slot, now, threshold, possible=True)
            # A lookup that makes no record does not show where it fell among the visits. So a visit that needs
            # more free cycles, or a later count, waits for the next gap, unless that lookup is of its own slot.
            movable = next_msg is not None and next_msg.seq % model.window != slot
            if movable and (self.budget < steps or not old_enough):
                break
            for k in range(steps - 1):
                self._check_passed((model.pointer + k) % model.window, slot, first, last)
            if not old_enough:
                self.error(f"seq {rec['seq']:#x} retired in cycles {first} to {last} at elapsed counts {now[0]} to "
                           f"{now[1]} ns, installed in slots {model.installed[slot]}, threshold {threshold}")
            self.budget -= steps
            if self.budget < 0:
                self.error(f"the scrubber made {steps} visits up to slot {slot:#x} with only {steps + self.budget} "
                           f"cycles free of lookups (cycles {first} to {last})")
                self.budget = 0
            views = self._views(first, last)
            entry = model.entry[slot]
            bus_sec = self.seconds(first, last, entry)
            model.pointer = (slot + 1) % model.window
            exp = model.retire(slot, bus_epoch=views[0][0], mark=views[0][1], now=now, bus_sec=bus_sec)
            if len(views) > 1:
                exp = self._either(exp, None, views, entry, now, bus_sec)
            self.visits += steps
            self.retired.append((slot, rec["seq"]))
            self.expected.append(exp)
            index += 1
            # passes from here on happen after this retirement
            self.anchor_ops = self.ops
            self.anchor_high = (model.high, model.high_valid)
            self.span_low = now[0]
            self.span_threshold = threshold[1]
        return index

    def _check_passed(self, passed, slot, first, last):
        """The pointer went past `passed` at some time since the last retirement. An entry that was there and
        old enough all that time should have been retired."""
        model = self.model
        if model.state[passed] != PENDING or self.installed_op.get(passed, self.ops) >= self.anchor_ops:
            return
        entry = model.entry[passed]
        high, valid = self.anchor_high
        out = valid and serial_diff(high, entry.seq) >= model.window
        installed = model.installed[passed]
        aged = installed is not None and aged_range(installed, self.span_low, self.span_threshold) is True
        if out or aged:
            why = "out of the window" if out else "aged"
            self.error(f"scrubber passed slot {passed:#x} (seq {entry.seq:#x}, {why}) "
                       f"on its way to slot {slot:#x} by cycles {first} to {last} without retiring it")


class EitherRecord:
    """An expectation met by any of its options. It takes the sample of the option that matched."""

    def __init__(self, options):
        self.options = options
        first = options[0]
        self.rtype, self.source, self.seq = first.rtype, first.source, first.seq
        self.reasons, self.messages, self.sample = first.reasons, first.messages, first.sample
        self.fields = first.fields

    def key(self):
        return self.options[0].key()

    def compare(self, rec):
        diffs = None
        for option in self.options:
            found = option.compare(rec)
            if not found:
                self.sample, self.fields = option.sample, option.fields
                return []
            diffs = diffs or found
        return diffs


def _key(rec):
    return (rec["hdr"]["source"], rec.rtype, rec["seq"])
