"""Record writer as software sees it: descriptors, completed buffers, status rules and record accounting."""

from dataclasses import dataclass, field

from . import records as r

DESC_BYTES = 32
BUF_ALIGN = 256
BUF_MIN_BYTES = 4096
N_SOURCES = 4
MATCH_SOURCES = (r.SRC_MATCH0, r.SRC_MATCH1)
HIST_SOURCES = (r.SRC_HIST0, r.SRC_HIST1)
WB_STRB = 0x00FF_0000

ST_DONE = 1 << r.DESC_ST_DONE
ST_ERROR = 1 << r.DESC_ST_ERROR
ST_LOSS = 1 << r.DESC_ST_LOSS
ST_BAD = 1 << r.DESC_ST_BAD
ST_TIMEOUT = 1 << r.DESC_ST_TIMEOUT
ST_RESET = 1 << r.DESC_ST_RESET
ST_KNOWN = ST_DONE | ST_ERROR | ST_LOSS | ST_BAD | ST_TIMEOUT | ST_RESET
DESC_CTRL_IRQ = 1
IRQ_PENDING_MAX = 255

# descriptors that break the address or length rule, made from a good buffer's address and length
BAD_SHAPES = {
    "misaligned": lambda addr, length: (addr + 0x40, length),
    "short": lambda addr, length: (addr, length // 2),
    "ragged": lambda addr, length: (addr, length + 32),
    "empty": lambda addr, length: (addr, 0),
}


def descriptor_ok(addr, length):
    """The address and length rules of a descriptor."""
    return addr % BUF_ALIGN == 0 and length % BUF_ALIGN == 0 and length >= BUF_MIN_BYTES


@dataclass
class Completion:
    """One descriptor as software finds it after RING_HEAD moved past it."""

    index: int  # ring index
    serial: int  # completions since the ring was set up
    addr: int
    length: int
    control: int
    status: int
    byte_count: int
    records: list = field(default_factory=list)  # decoded records of the first byte_count bytes
    written_back: bool = True  # the status word shows DONE

    def flag(self, bit):
        return bool(self.status & bit)


def parse_buffer(data):
    """Decode every 32-byte record of a buffer's valid bytes."""
    out = []
    for offset in range(0, len(data) - len(data) % r.REC_BYTES, r.REC_BYTES):
        out.append(r.unpack_record(data[offset : offset + r.REC_BYTES]))
    return out


def check_completion(comp, expect_bad=None):
    """Rules every completed descriptor follows. Returns a list of problems."""
    problems = []
    where = f"descriptor {comp.index} (completion {comp.serial})"
    if not comp.written_back:
        return problems
    if comp.status & ~ST_KNOWN:
        problems.append(f"{where}: unknown status bits {comp.status:#x}")
    if not comp.flag(ST_DONE):
        problems.append(f"{where}: status {comp.status:#x} without DONE")
    bad = not descriptor_ok(comp.addr, comp.length)
    if comp.flag(ST_BAD) != bad:
        problems.append(f"{where}: BAD is {comp.flag(ST_BAD)} for address {comp.addr:#x} length {comp.length}")
    if expect_bad is not None and expect_bad != bad:
        problems.append(f"{where}: the test expected BAD {expect_bad}")
    if comp.flag(ST_BAD) and comp.byte_count:
        problems.append(f"{where}: bad descriptor with byte count {comp.byte_count}")
    if comp.byte_count % r.REC_BYTES:
        problems.append(f"{where}: byte count {comp.byte_count} is not whole records")
    if not bad and comp.byte_count > comp.length:
        problems.append(f"{where}: byte count {comp.byte_count} beyond length {comp.length}")
    closed_early = comp.status & (ST_ERROR | ST_TIMEOUT | ST_RESET | ST_BAD)
    if not bad and not closed_early and comp.byte_count != comp.length:
        problems.append(f"{where}: status {comp.status:#x} (full) with {comp.byte_count} of {comp.length} bytes")
    has_loss = any(rec.rtype == r.REC_LOSS for rec in comp.records)
    if comp.flag(ST_LOSS) != has_loss:
        problems.append(f"{where}: LOSS is {comp.flag(ST_LOSS)} but the buffer has loss records: {has_loss}")
    return problems


class Accounting:
    """Per-source totals of what reached memory, for the identity produced = delivered + reported + lost."""

    def __init__(self):
        self.delivered = [0] * N_SOURCES  # records other than loss records
        self.reported = [0] * N_SOURCES  # counts of loss records
        self.loss_records = [0] * N_SOURCES
        self.by_source = [[] for _ in range(N_SOURCES)]  # records in memory order

    def add(self, comp):
        for rec in comp.records:
            src = rec.source
            if src >= N_SOURCES:
                continue
            if rec.rtype == r.REC_LOSS:
                self.reported[src] += rec["count"]
                self.loss_records[src] += 1
            else:
                self.delivered[src] += 1
            self.by_source[src].append(rec)

    def identity(self, produced, cnt_lost):
        """Problems with produced[s] = delivered[s] + reported[s] + cnt_lost[s] (mod 2^32) for each source."""
        problems = []
        for s in range(N_SOURCES):
            lhs = produced[s] & 0xFFFF_FFFF
            rhs = (self.delivered[s] + self.reported[s] + cnt_lost[s]) & 0xFFFF_FFFF
            if lhs != rhs:
                problems.append(
                    f"source {s}: produced {produced[s]} != delivered {self.delivered[s]} + reported "
                    f"{self.reported[s]} + lost {cnt_lost[s]}"
                )
        return problems

    def loss_record_checks(self, bus, cnt_drop=None):
        """Loss records come from matcher sources with a count of at least one. Their drop times are times that
        the record writer's copy of the bus held in cycles c1 <= c2, with the record's epoch in c2, and the loss
        records of a source take their cycles in memory order. `bus` is the BusHistory of the run."""
        problems = []
        for s in range(N_SOURCES):
            last_cycle = None
            for rec in self.by_source[s]:
                if rec.rtype != r.REC_LOSS:
                    continue
                if s not in MATCH_SOURCES:
                    problems.append(f"loss record from source {s}")
                if rec["count"] < 1:
                    problems.append(f"source {s}: loss record with count {rec['count']}")
                first, last, epoch = rec["first_drop"], rec["last_drop"], rec["hdr"]["epoch"]
                placed = bus.place_interval(first, last, epoch, after=last_cycle)
                if placed is None:
                    after = "" if last_cycle is None else f" after cycle {last_cycle}"
                    problems.append(f"source {s}: loss record of {rec['count']} drops from {first} to {last} in "
                                    f"epoch {epoch} matches no two bus cycles in that order{after}")
                    continue
                last_cycle = placed[1]
        if cnt_drop is not None:
            for f, s in enumerate(MATCH_SOURCES):
                if self.reported[s] > cnt_drop[f]:
                    problems.append(f"source {s}: loss records report {self.reported[s]} > cnt_drop {cnt_drop[f]}")
        return problems


class BusHistory:
    """The time and epoch that a unit's registered copy of the time bus held in each cycle. A step or set moves
    the time backward or forward, so the same time can be held in several cycles of different epochs."""

    def __init__(self):
        self.cycles = {}  # (sec, ns, subns) -> [(cycle, epoch)] in cycle order

    def add(self, cycle, time, epoch):
        self.cycles.setdefault((time.sec, time.ns, time.subns), []).append((cycle, epoch))

    def forget_before(self, cycle):
        self.cycles = {key: kept for key, seen in self.cycles.items()
                       if (kept := [(c, e) for c, e in seen if c >= cycle])}

    def find(self, time):
        return self.cycles.get((time.sec, time.ns, time.subns), [])

    def place_interval(self, first, last, epoch, after=None):
        """The earliest cycles (c1, c2) with c1 <= c2, c1 after `after`, the time `first` in c1, and the time
        `last` in epoch `epoch` in c2. None when there are none."""
        starts = [c for c, _ in self.find(first) if after is None or c > after]
        if not starts:
            return None
        ends = [c for c, e in self.find(last) if e == epoch and c >= starts[0]]
        if not ends:
            return None
        return starts[0], ends[0]


class RingModel:
    """Software's view of the descriptor ring: which buffer each index holds, and parsing of completions."""

    def __init__(self, memory, ring_base, log2, buf_base, buf_len):
        self.memory = memory
        self.ring_base = ring_base
        self.log2 = log2
        self.size = 1 << log2
        self.buf_base = buf_base
        self.buf_len = buf_len
        self.tail = 0  # next index software posts
        self.head = 0  # next index software expects to complete
        self.serial = 0
        self.posted = {}  # index -> (addr, length, control)
        self.override = {}  # index -> (addr, length) for the next posting of that index (bad descriptors)
        self.posts = 0  # descriptors posted since the ring was set up
        self.shapes = {}  # post number -> name in BAD_SHAPES
        self.controls = {}  # post number -> control word

    def desc_addr(self, index):
        return self.ring_base + DESC_BYTES * (index % self.size)

    def buffer_addr(self, index):
        return self.buf_base + self.buf_len * (index % self.size)

    def free_slots(self):
        return self.size - 1 - ((self.tail - self.head) % self.size)

    def post(self, count=None, control=0):
        """Write descriptors for up to `count` free slots (all if None) and return the new tail."""
        n = self.free_slots() if count is None else min(count, self.free_slots())
        for _ in range(n):
            index = self.tail
            addr, length = self.override.pop(index, (self.buffer_addr(index), self.buf_len))
            if self.posts in self.shapes:
                addr, length = BAD_SHAPES[self.shapes[self.posts]](addr, length)
            word = self.controls.get(self.posts, control)
            self.posts += 1
            self.memory.write(self.desc_addr(index), r.pack_desc(addr, length, word))
            if descriptor_ok(addr, length) and addr + length <= self.memory.size:
                self.memory.clear(addr, length)
            self.posted[index] = (addr, length, word)
            self.tail = (self.tail + 1) % self.size
        return self.tail

    def control_of(self, addr):
        """Control word of the posted descriptor at a descriptor address (0 when none is posted there)."""
        index = (addr - self.ring_base) // DESC_BYTES % self.size
        return self.posted.get(index, (None, 0, 0))[2]

    def collect(self, new_head):
        """Completions for every index from the current head up to `new_head`."""
        out = []
        while self.head != new_head % self.size:
            index = self.head
            addr, length, control = self.posted.pop(index, (None, 0, 0))
            desc = r.unpack_desc(self.memory.read(self.desc_addr(index), DESC_BYTES))
            status = desc["status"]
            byte_count = desc["byte_count"]
            comp = Completion(index, self.serial, desc["addr"], desc["length"], desc["control"], status, byte_count,
                              written_back=bool(status & ST_DONE))
            if addr is None:
                comp.written_back = False
            elif (desc["addr"], desc["length"], desc["control"]) != (addr, length, control):
                comp.written_back = False
            if comp.written_back and not comp.flag(ST_BAD) and byte_count <= length:
                comp.records = parse_buffer(self.memory.read(addr, byte_count))
            out.append(comp)
            self.serial += 1
            self.head = (self.head + 1) % self.size
        return out


def done_pulses(responses, irq_count, irq_time, end_cycle):
    """Cycles of the completion interrupt pulse up to `end_cycle`, from the write-back responses as (cycle, flag),
    where flag is the descriptor's DESC_CTRL_IRQ bit. `irq_count` is the IRQ_COUNT setting, or a list of
    (first cycle, setting) in the order they reach the unit. Returns (cycle, reason, completions covered) per
    pulse."""
    flags = {}
    for cycle, flag in responses:
        if cycle in flags:
            raise ValueError(f"two write-back responses in cycle {cycle}")
        flags[cycle] = flag
    settings = [(None, irq_count)] if isinstance(irq_count, int) else list(irq_count)
    setting = 0
    pending = 0
    timer = 0
    pulses = []
    for cycle in range(min(flags, default=end_cycle), end_cycle):
        while setting + 1 < len(settings) and settings[setting + 1][0] <= cycle:
            setting += 1
        threshold = max(settings[setting][1], 1)
        response = cycle in flags
        count = min(pending + int(response), IRQ_PENDING_MAX)
        reason = None
        if response and flags[cycle]:
            reason = "flag"
        elif count and count >= threshold:
            reason = "count"
        elif pending and irq_time and timer >= irq_time:
            reason = "time"
        if reason:
            pulses.append((cycle + 1, reason, count))
            pending = 0
            timer = 0
        else:
            if pending:
                timer += 1
            pending = count
    return pulses


def status_and_line(pulses, clears, enabled_from, first, last):
    """One interrupt source's IRQ_STATUS bit and o_irq in each cycle from `first` to `last`, both 0 in `first`.
    A pulse in cycle c sets the bit for cycle c + 1, a W1C write whose later handshake is in cycle h clears it for
    cycle h + 2 unless a pulse came in h + 1, and o_irq in cycle c + 1 is the bit of cycle c while enabled."""
    pulse_cycles = set(pulses)
    clear_cycles = {h + 1 for h in clears}
    status = {first: 0}
    line = {first: 0}
    for cycle in range(first, last):
        if cycle in pulse_cycles:
            status[cycle + 1] = 1
        elif cycle in clear_cycles:
            status[cycle + 1] = 0
        else:
            status[cycle + 1] = status[cycle]
        line[cycle + 1] = status[cycle] if cycle >= enabled_from else 0
    return status, line
