"""Reference model of one A/B matcher, written from the matcher specification.

The model works at two levels. Issue is cycle by cycle (which operation enters the pipeline, and
when the scrubber pauses). Each operation is then resolved on its own, in issue order, as the
specification promises; the record it makes is due on the output a fixed latency after issue.
"""

from collections import deque
from dataclasses import dataclass, field

WINDOW = 4096
SEQ_MASK = (1 << 32) - 1
SEC_MASK = (1 << 48) - 1
NS_PER_SEC = 1_000_000_000
IVAL_PER_SEC = NS_PER_SEC << 16

EMPTY, PENDING, PAIRED = 0, 1, 2
LINE_A, LINE_B = 0, 1

REC_PAIR, REC_SOLO = 1, 2
REASON_NONE, REASON_LATE, REASON_DUPLICATE, REASON_AGED_SEQ, REASON_AGED = 0, 1, 2, 3, 4

RF_STAMP_VALID, RF_SKEW_VALID, RF_LAT_A_VALID, RF_LAT_B_VALID = 0, 1, 2, 3
RF_WIN_A, RF_WIN_B, RF_LINE_B, RF_FLAGS_A, RF_FLAGS_B = 4, 5, 6, 7, 10

REC_LATENCY = 7
SCRUB_GATE = 8
READ_TO_RESOLVE = 2
INSTALL_LEAD = 1
REBUILD_TOD_LEAD = 2

SLOT_LO = 10
SLOT_W = 12
SLOTS = 1 << SLOT_W
AGE_CLAMP_NS = (1 << 21) - 1
MARK_SLOTS_MASK = (1 << (64 - SLOT_LO)) - 1
NS_STORED_MASK = (1 << 30) - 1


@dataclass(frozen=True)
class Msg:
    line: int
    seq: int
    sec: int
    ns: int
    subns: int
    epoch: int
    latency: int
    lat_valid: int
    winner: int
    flags: int
    feed: int = 0


@dataclass(frozen=True)
class Tod:
    sec: int
    ns: int
    subns: int = 0
    epoch: int = 0


@dataclass(frozen=True)
class Elapsed:
    count: int = 0
    mark_valid: int = 0
    mark: int = 0


def slot_of(count):
    return (count >> SLOT_LO) % SLOTS


def age_threshold(age_out_ns):
    """Age-out time in whole slots, clamped to 2^21 - 1 ns."""
    return min(age_out_ns, AGE_CLAMP_NS) >> SLOT_LO


def mark_age_slots(elapsed: Elapsed):
    return min(((elapsed.count >> SLOT_LO) - (elapsed.mark >> SLOT_LO)) & MARK_SLOTS_MASK, SLOTS)


@dataclass
class Status:
    high_valid: int = 0
    high_seq: int = 0
    pending: int = 0
    cnt_lookups: int = 0
    cnt_installs: int = 0
    cnt_pairs: int = 0
    cnt_late: int = 0
    cnt_dup: int = 0
    cnt_aged_seq: int = 0
    cnt_aged: int = 0
    cnt_flushed: int = 0
    cnt_stamp_invalid: int = 0
    cnt_scrub_pause: int = 0

    def copy(self):
        return Status(**self.__dict__)


@dataclass
class Expected:
    cycle: int
    rec: int
    smp: int | None
    kind: str
    msgs: list = field(default_factory=list)


def pack(fields):
    """Pack (value, width) pairs, most significant first."""
    value = 0
    for item, width in fields:
        value = (value << width) | (item & ((1 << width) - 1))
    return value


def pack_msg(msg: Msg) -> int:
    return pack([(msg.feed, 1), (msg.line, 1), (msg.seq, 32), (msg.sec, 48), (msg.ns, 32),
                 (msg.subns, 16), (msg.epoch, 4), (msg.latency, 32), (msg.lat_valid, 1),
                 (msg.winner, 1), (msg.flags, 3)])


def pack_tod(tod: Tod) -> int:
    return pack([(tod.sec, 48), (tod.ns, 32), (tod.subns, 16), (tod.epoch, 4), (0, 1), (0, 1)])


def pack_elapsed(elapsed: Elapsed) -> int:
    return pack([(elapsed.count, 64), (elapsed.mark_valid, 1), (elapsed.mark, 64)])


STATUS_FIELDS = [("high_valid", 1), ("high_seq", 32), ("pending", 13), ("cnt_lookups", 32),
                 ("cnt_installs", 32), ("cnt_pairs", 32), ("cnt_late", 32), ("cnt_dup", 32),
                 ("cnt_aged_seq", 32), ("cnt_aged", 32), ("cnt_flushed", 32),
                 ("cnt_stamp_invalid", 32), ("cnt_scrub_pause", 32)]


def unpack_status(value: int) -> Status:
    total = sum(width for _, width in STATUS_FIELDS)
    out = {}
    for name, width in STATUS_FIELDS:
        total -= width
        out[name] = (value >> total) & ((1 << width) - 1)
    return Status(**out)


def rec_ts(sec, ns, subns):
    return pack([(sec >> 32, 16), (subns, 16), (sec & 0xFFFFFFFF, 32), (ns, 32)])


def ival_to_rival(value):
    shifted = value >> 8
    return max(-(1 << 31), min((1 << 31) - 1, shifted))


@dataclass
class View:
    line: int
    seq: int
    sec: int
    ns: int
    subns: int
    epoch: int
    latency: int
    lat_valid: int
    winner: int
    flags: int
    exact: int


class MatchModel:
    """One matcher. Call cycle() once per clock with that cycle's inputs."""

    def __init__(self, feed: int):
        self.feed = feed
        self.cycle_no = -1
        self.tods = {}
        self.elapsed = {}
        self.ages = {}
        self.crowded = {}
        self.last_mark = (0, 0)
        self.before_mark = (0, 0)
        self.expected = deque()
        self.stamp_invalid_due = deque()
        self.snapshots = {}
        self.lookups_total = 0
        self._hard_reset()

    # Reset and commands

    def _hard_reset(self):
        self.state = [EMPTY] * WINDOW
        self.entry = [None] * WINDOW
        self.sts = Status()
        self.high = 0
        self.high_valid = False
        self.scrub_ptr = 0
        self.issued = {}
        self.made_record = {}
        self.slots = deque()
        self.ready_r = False

    def _clear_table(self, resync: bool):
        self.sts.cnt_flushed = (self.sts.cnt_flushed + self.sts.pending) & SEQ_MASK
        self.sts.pending = 0
        self.state = [EMPTY] * WINDOW
        if resync:
            self.high_valid = False

    # Cycle

    def cycle(self, rst_n, msg, rec_level, flush, resync, scrub_en, age_out_ns, tod: Tod,
              elapsed: Elapsed):
        """Inputs of one cycle; msg is a Msg or None. Returns (accepted, scrubbed)."""
        self.cycle_no += 1
        now = self.cycle_no
        # Reset clears the matcher's copies of the bus and the elapsed count, so a reset cycle counts as
        # time 0 in epoch 0, with no step or set
        self.tods[now] = tod if rst_n else Tod(0, 0)
        self.elapsed[now] = elapsed if rst_n else Elapsed()
        self.ages[now] = age_out_ns
        self._follow_marks(now, self.elapsed[now], rst_n)

        if not rst_n:
            # Records already on the output stay; later ones are lost with the pipeline
            while self.expected and self.expected[-1].cycle > now:
                self.expected.pop()
            self.stamp_invalid_due.clear()
            self._hard_reset()
            self.snapshots[now] = (self.sts.copy(), True)
            return False, False

        ready = self.ready_r
        self.ready_r = True
        accepted = ready and msg is not None
        scrubbed = False
        if ready and msg is None and scrub_en:
            level = rec_level
            level += sum(1 for back in (1, 2) if self.issued.get(now - back))
            level += sum(1 for back in range(3, 10) if self.made_record.get(now - back))
            if level < SCRUB_GATE:
                scrubbed = True
            else:
                self.sts.cnt_scrub_pause = (self.sts.cnt_scrub_pause + 1) & SEQ_MASK

        if accepted:
            op = ("lookup", msg)
            self.lookups_total += 1
        elif scrubbed:
            op = ("scrub", self.scrub_ptr)
            self.scrub_ptr = (self.scrub_ptr + 1) % WINDOW
        else:
            op = None
        self.issued[now] = op is not None
        self.slots.append((now, op, flush, resync))

        # Resolve the operation that reached the resolve stage, then any command queued behind it
        while self.slots and self.slots[0][0] <= now - READ_TO_RESOLVE:
            cyc, op_done, _, _ = self.slots.popleft()
            self.made_record[cyc] = False
            if op_done is not None:
                self._resolve(cyc, op_done)
            if self.slots:
                _, _, next_flush, next_resync = self.slots[0]
                if next_flush or next_resync:
                    self._clear_table(next_resync)

        while self.stamp_invalid_due and self.stamp_invalid_due[0] <= now:
            self.stamp_invalid_due.popleft()
            self.sts.cnt_stamp_invalid = (self.sts.cnt_stamp_invalid + 1) & SEQ_MASK
        self.sts.high_valid = int(self.high_valid)
        self.sts.high_seq = self.high
        self.snapshots[now] = (self.sts.copy(), False)
        self.snapshots.pop(now - 64, None)
        self.tods.pop(now - 64, None)
        self.elapsed.pop(now - 64, None)
        self.ages.pop(now - 64, None)
        self.crowded.pop(now - 64, None)
        for old in [key for key in self.issued if key < now - 16]:
            self.issued.pop(old, None)
            self.made_record.pop(old, None)
        return accepted, scrubbed

    def _follow_marks(self, now, elapsed: Elapsed, rst_n):
        """Keep the mark of the step or set before the last. A new mark shows as a change of the mark, or
        as mark_valid rising, and reset forgets both."""
        if not rst_n:
            self.last_mark = self.before_mark = (0, 0)
        elif elapsed.mark_valid and (not self.last_mark[0] or elapsed.mark != self.last_mark[1]):
            self.before_mark = self.last_mark
        self.last_mark = (elapsed.mark_valid, elapsed.mark)
        before_valid, before = self.before_mark
        self.crowded[now] = bool(elapsed.mark_valid and before_valid and
                                 before >> SLOT_LO == elapsed.mark >> SLOT_LO)

    def status_seen(self, cycle):
        """Status the design shows in a cycle. H shows the state after the cycle before, the counters
        one cycle later, and the stamp-invalid count one cycle after the record."""
        last = self.snapshots.get(cycle - 1, (Status(), True))
        if last[1]:
            return last[0].copy()
        seen = self.snapshots.get(cycle - 2, (Status(), True))[0].copy()
        seen.high_valid = last[0].high_valid
        seen.high_seq = last[0].high_seq
        seen.cnt_stamp_invalid = last[0].cnt_stamp_invalid
        return seen

    # Resolve

    def _resolve(self, cyc, op):
        kind, arg = op
        if kind == "lookup":
            self._lookup(cyc, arg)
        else:
            self._scrub(cyc, arg)

    def _lookup(self, cyc, msg: Msg):
        self.sts.cnt_lookups = (self.sts.cnt_lookups + 1) & SEQ_MASK
        seq = msg.seq
        idx = seq % WINDOW
        if self.high_valid:
            dist = (self.high - seq) & SEQ_MASK
            late = WINDOW <= dist < (1 << 31)
            ahead = dist >= (1 << 31)
        else:
            late = False
            ahead = True
        if late:
            self.sts.cnt_late += 1
            self._record_solo(cyc, self._msg_view(msg), REASON_LATE, [msg])
            return
        state = self.state[idx]
        entry = self.entry[idx]
        same = entry is not None and entry["seq_hi"] == seq >> 12
        if state == PENDING and not same:
            self.sts.cnt_aged_seq += 1
            self._record_solo(cyc, self._entry_view(cyc, idx, entry), REASON_AGED_SEQ,
                              [entry["msg"]])
            self._install(cyc, idx, msg, counted_pending=False)
        elif state == PENDING and entry["line"] != msg.line:
            self.sts.cnt_pairs += 1
            self.sts.pending -= 1
            self.state[idx] = PAIRED
            self.entry[idx] = self._entry_of(cyc, msg)
            self._record_pair(cyc, idx, entry, msg)
        elif state in (PENDING, PAIRED) and same:
            self.sts.cnt_dup += 1
            self._record_solo(cyc, self._msg_view(msg), REASON_DUPLICATE, [msg])
        else:
            self._install(cyc, idx, msg, counted_pending=True)
        if ahead:
            self.high = seq
            self.high_valid = True

    def _install(self, cyc, idx, msg, counted_pending):
        self.sts.cnt_installs += 1
        if counted_pending:
            self.sts.pending += 1
        self.state[idx] = PENDING
        self.entry[idx] = self._entry_of(cyc, msg)

    def _scrub(self, cyc, idx):
        if self.state[idx] != PENDING:
            return
        entry = self.entry[idx]
        seq = (entry["seq_hi"] << 12) | idx
        in_window = (not self.high_valid) or ((self.high - seq) & SEQ_MASK) < WINDOW
        aged = self.aged(cyc, entry)
        if in_window and not aged:
            return
        self.sts.cnt_aged += 1
        self.sts.pending -= 1
        self.state[idx] = EMPTY
        self._record_solo(cyc, self._entry_view(cyc, idx, entry), REASON_AGED, [entry["msg"]])

    def aged(self, cyc, entry):
        """A visit of cycle cyc ages on the elapsed count and the age-out time of that cycle."""
        age = (slot_of(self.elapsed[cyc].count) - entry["installed"]) % SLOTS
        return age > age_threshold(self.ages[cyc])

    # Entries and views

    def _entry_of(self, cyc, msg: Msg):
        installed = slot_of(self.elapsed[cyc + INSTALL_LEAD].count)
        return {"seq_hi": msg.seq >> 12, "line": msg.line, "sec_lo": msg.sec % 256,
                "ns": msg.ns & NS_STORED_MASK, "subns": msg.subns, "epoch": msg.epoch,
                "latency": msg.latency, "lat_valid": msg.lat_valid, "winner": msg.winner,
                "flags": msg.flags, "installed": installed, "msg": msg}

    @staticmethod
    def _msg_view(msg: Msg) -> View:
        return View(msg.line, msg.seq, msg.sec, msg.ns, msg.subns, msg.epoch, msg.latency,
                    msg.lat_valid, msg.winner, msg.flags, 1)

    def entry_exact(self, cyc, entry):
        """Same epoch as the bus, and installed after the slot of the last step or set, or in that slot
        when the step or set before the last fell in another one."""
        tod = self.tods[cyc + REBUILD_TOD_LEAD]
        elapsed = self.elapsed[cyc + REBUILD_TOD_LEAD]
        if entry["epoch"] != tod.epoch:
            return False
        if elapsed.mark_valid:
            age = (slot_of(elapsed.count) - entry["installed"]) % SLOTS
            mark_age = mark_age_slots(elapsed)
            if age > mark_age or (age == mark_age and self.crowded[cyc + REBUILD_TOD_LEAD]):
                return False
        return True

    def _entry_view(self, cyc, idx, entry) -> View:
        tod = self.tods[cyc + REBUILD_TOD_LEAD]
        # the one value from 254 s behind the bus to 1 s ahead of it with the stored low bits
        ahead = (entry["sec_lo"] - tod.sec + 254) % 256 - 254
        sec = (tod.sec + ahead) & SEC_MASK
        return View(entry["line"], (entry["seq_hi"] << 12) | idx, sec, entry["ns"], entry["subns"],
                    entry["epoch"], entry["latency"], entry["lat_valid"], entry["winner"],
                    entry["flags"], int(self.entry_exact(cyc, entry)))

    # Records

    def _hdr(self, flags, reason, epoch, rtype):
        return pack([(flags, 16), (reason, 4), (epoch, 4), (self.feed, 4), (rtype, 4)])

    def _emit(self, cyc, rec, smp, kind, msgs, stamp_valid):
        out = cyc + REC_LATENCY
        self.made_record[cyc] = True
        self.expected.append(Expected(out, rec, smp, kind, msgs))
        if not stamp_valid:
            self.stamp_invalid_due.append(out)

    def _record_solo(self, cyc, view: View, reason, msgs):
        # the record's one latency has its valid flag in bit 2 whatever the line
        flags = (view.exact << RF_STAMP_VALID) | (view.line << RF_LINE_B) | (view.lat_valid << RF_LAT_A_VALID)
        if view.line == LINE_A:
            flags |= (view.winner << RF_WIN_A) | (view.flags << RF_FLAGS_A)
        else:
            flags |= (view.winner << RF_WIN_B) | (view.flags << RF_FLAGS_B)
        rec = pack([(0, 32), (view.latency, 32), (0, 32),
                    (rec_ts(view.sec, view.ns, view.subns), 96), (view.seq, 32),
                    (self._hdr(flags, reason, view.epoch, REC_SOLO), 32)])
        smp = None
        if view.winner and view.lat_valid:
            smp = pack([(1, 1), (view.latency, 32), (0, 1), (0, 32)])
        self._emit(cyc, rec, smp, ("solo", reason), msgs, view.exact)

    def _record_pair(self, cyc, idx, entry, msg: Msg):
        entry_view = self._entry_view(cyc, idx, entry)
        msg_view = self._msg_view(msg)
        if entry["line"] == LINE_A:
            first, second = entry_view, msg_view
        else:
            first, second = msg_view, entry_view
        sec_diff = second.sec - first.sec
        if sec_diff in (-1, 0, 1):
            ival = sec_diff * IVAL_PER_SEC + ((second.ns << 16) | second.subns) - \
                ((first.ns << 16) | first.subns)
            skew = ival_to_rival(ival)
        else:
            skew = (1 << 31) - 1 if second.sec > first.sec else -(1 << 31)
        # Only a table stamp can lose exactness. The skew also needs one epoch and no stamp flag.
        stamp_valid = int(first.exact)
        skew_valid = int(first.exact and second.exact and first.epoch == second.epoch and
                         first.flags == 0 and second.flags == 0)
        flags = (stamp_valid << RF_STAMP_VALID) | (skew_valid << RF_SKEW_VALID)
        flags |= (first.lat_valid << RF_LAT_A_VALID) | (second.lat_valid << RF_LAT_B_VALID)
        flags |= (first.winner << RF_WIN_A) | (second.winner << RF_WIN_B)
        flags |= (msg.line << RF_LINE_B) | (first.flags << RF_FLAGS_A) | (second.flags << RF_FLAGS_B)
        rec = pack([(second.latency, 32), (first.latency, 32), (skew, 32),
                    (rec_ts(first.sec, first.ns, first.subns), 96), (first.seq, 32),
                    (self._hdr(flags, REASON_NONE, first.epoch, REC_PAIR), 32)])
        if first.winner:
            lat_valid, latency = first.lat_valid, first.latency
        else:
            lat_valid, latency = int(second.winner and second.lat_valid), second.latency
        smp = None
        if lat_valid or skew_valid:
            smp = pack([(lat_valid, 1), (latency if lat_valid else 0, 32), (skew_valid, 1),
                        (skew if skew_valid else 0, 32)])
        self._emit(cyc, rec, smp, ("pair",), [entry["msg"], msg], stamp_valid)
