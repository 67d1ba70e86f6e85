"""Cycle model of lh_hist, written from the histogram specification."""

from collections import deque
from dataclasses import dataclass, field

BINS = 64
BINS_PER_REC = 6
RECS_PER_HIST = 11
TOTAL_W = 40
MERGED_MAX = 0xFFFF
COUNTER_MASK = 0xFFFF_FFFF
WRITE_DELAY = 4
DRAIN_CYCLES = 4
REC_HIST_HDR = 4
REC_HIST_BINS = 5
SRC_HIST0 = 2
HIST_LAT = 0
HIST_SKEW = 1


def to_signed32(word):
    word &= 0xFFFF_FFFF
    return word - (1 << 32) if word & (1 << 31) else word


def bin_of(value, base, shift, signed):
    """Bin of one sample: clamp((value - base) >> shift, 0, 63)."""
    if signed:
        diff = to_signed32(value) - to_signed32(base)
    else:
        diff = (value & 0xFFFF_FFFF) - (base & 0xFFFF_FFFF)
    if diff < 0:
        return 0
    return min(diff >> shift, BINS - 1)


@dataclass
class Inputs:
    """Inputs of one cycle."""

    rst_n: int = 0
    tod_sec: int = 0
    tod_ns: int = 0
    tod_subns: int = 0
    tod_epoch: int = 0
    tod_sec_edge: int = 0
    tod_stepped: int = 0
    enable: int = 1
    snap_req: int = 0
    snap_period: int = 0
    lat_base: int = 0
    lat_shift: int = 8
    skew_base: int = (-8192) & 0xFFFF_FFFF
    skew_shift: int = 10
    smp_valid: int = 0
    lat_valid: int = 0
    latency: int = 0
    skew_valid: int = 0
    skew: int = 0
    rec_ready: int = 1


@dataclass
class Status:
    dump_busy: int = 0
    snap_pending: int = 0
    active_bank: int = 0
    lat_sat: int = 0
    skew_sat: int = 0
    cnt_snapshots: int = 0
    cnt_merged: int = 0
    cnt_lat_samples: int = 0
    cnt_skew_samples: int = 0
    evt_done: int = 0


@dataclass
class HistModel:
    """Registered state of one unit; step() advances it by one cycle."""

    cnt_w: int
    source: int = SRC_HIST0
    counts: list = field(default_factory=list)
    totals: list = field(default_factory=list)
    sat: list = field(default_factory=list)

    def __post_init__(self):
        self.cnt_max = (1 << self.cnt_w) - 1
        self.bus = (0, 0, 0)
        self.bus_epoch = 0
        self.sec_edge = 0
        self.reset()

    def reset(self):
        self.counts = [[[0] * BINS for _ in range(2)] for _ in range(2)]
        self.totals = [[0, 0] for _ in range(2)]
        self.sat = [[0, 0] for _ in range(2)]
        self.writes = deque()
        self.active = 0
        self.state = "idle"
        self.drain = 0
        self.group = 0
        self.pending = 0
        self.pend_merged = 0
        self.snap_merged = 0
        self.snap_index = 0
        self.snap_time = (0, 0, 0)
        self.snap_epoch = 0
        self.sec_count = 0
        self.cnt_snapshots = 0
        self.cnt_merged = 0
        self.cnt_lat = 0
        self.cnt_skew = 0
        self.done = 0
        self.out_valid = 0
        self.out_rec = 0
        self.sec_edge = 0

    # Outputs of the current cycle

    def status(self):
        return Status(
            dump_busy=int(self.state != "idle"),
            snap_pending=self.pending,
            active_bank=self.active,
            lat_sat=self.sat[HIST_LAT][self.active],
            skew_sat=self.sat[HIST_SKEW][self.active],
            cnt_snapshots=self.cnt_snapshots,
            cnt_merged=self.cnt_merged,
            cnt_lat_samples=self.cnt_lat,
            cnt_skew_samples=self.cnt_skew,
            evt_done=self.done,
        )

    # Records

    def header_record(self):
        frozen = 1 - self.active
        lat_total = self.totals[HIST_LAT][frozen]
        skew_total = self.totals[HIST_SKEW][frozen]
        flags = self.sat[HIST_LAT][frozen] | (self.sat[HIST_SKEW][frozen] << 1)
        sec, ns, subns = self.snap_time
        words = [
            REC_HIST_HDR | (self.source << 4) | (self.snap_epoch << 8) | (flags << 16),
            ns,
            sec & 0xFFFF_FFFF,
            subns | ((sec >> 32) << 16),
            lat_total & 0xFFFF_FFFF,
            skew_total & 0xFFFF_FFFF,
            ((lat_total >> 32) << 16) | ((skew_total >> 32) << 24),
            self.snap_index | (self.snap_merged << 16),
        ]
        return sum(word << (32 * index) for index, word in enumerate(words))

    def bins_record(self, hist, group):
        frozen = 1 - self.active
        first = group * BINS_PER_REC
        rec = REC_HIST_BINS | (self.source << 4) | (hist << 8) | (first << 10)
        for slot in range(BINS_PER_REC):
            if first + slot < BINS:
                rec |= self.counts[hist][frozen][first + slot] << (16 + 40 * slot)
        return rec

    def clear_group(self, hist, group):
        frozen = 1 - self.active
        for bin_index in range(group * BINS_PER_REC, min((group + 1) * BINS_PER_REC, BINS)):
            self.counts[hist][frozen][bin_index] = 0

    # One cycle

    def step(self, inp):
        bus_next = (inp.tod_sec, inp.tod_ns, inp.tod_subns)
        if not inp.rst_n:
            # Reset clears the bus copy, so the first cycle after reset sees time 0 in epoch 0
            self.reset()
            self.bus, self.bus_epoch = (0, 0, 0), 0
            return

        # Requests
        periodic = int(bool(self.sec_edge and inp.snap_period and self.sec_count + 1 >= inp.snap_period))
        if inp.snap_period == 0 or periodic:
            sec_count_next = 0
        elif self.sec_edge:
            sec_count_next = self.sec_count + 1
        else:
            sec_count_next = self.sec_count
        requests = inp.snap_req + periodic
        busy = self.state != "idle"
        out_free = (not self.out_valid) or inp.rec_ready
        swap = (not busy) and (self.pending or requests)

        # Pending and merged requests
        if swap:
            if self.pending:
                merged = requests
                self.snap_merged = min(self.pend_merged + requests, MERGED_MAX)
            else:
                merged = requests - 1
                self.snap_merged = merged
            self.pending = 0
            self.pend_merged = 0
        elif busy and requests:
            merged = requests if self.pending else requests - 1
            self.pend_merged = min(self.pend_merged + merged, MERGED_MAX)
            self.pending = 1
        else:
            merged = 0
        self.cnt_merged = (self.cnt_merged + merged) & COUNTER_MASK

        # Dump sequence
        load = None
        done = 0
        swapped_from = self.active
        if self.state == "idle":
            if swap:
                self.state = "drain"
                self.drain = 0
        elif self.state == "drain":
            if self.drain == DRAIN_CYCLES - 1:
                self.state = "hdr"
            self.drain += 1
        elif out_free:
            if self.state == "hdr":
                load = self.header_record()
                frozen = 1 - self.active
                for hist in (HIST_LAT, HIST_SKEW):
                    self.totals[hist][frozen] = 0
                    self.sat[hist][frozen] = 0
                self.group = 0
                self.state = "lat"
            elif self.state in ("lat", "skew"):
                hist = HIST_LAT if self.state == "lat" else HIST_SKEW
                load = self.bins_record(hist, self.group)
                self.clear_group(hist, self.group)
                if self.group == RECS_PER_HIST - 1:
                    self.group = 0
                    self.state = "skew" if self.state == "lat" else "last"
                else:
                    self.group += 1
            elif self.state == "last":
                self.state = "idle"
                done = 1

        if load is not None:
            self.out_valid, self.out_rec = 1, load
        elif inp.rec_ready:
            self.out_valid = 0

        if swap:
            self.active = 1 - self.active
            self.snap_time = self.bus
            self.snap_epoch = self.bus_epoch
            self.snap_index = self.cnt_snapshots & 0xFFFF
            self.cnt_snapshots = (self.cnt_snapshots + 1) & COUNTER_MASK

        # Samples, counted in the bank active in this cycle and written four cycles later
        entry = []
        if inp.smp_valid and inp.enable and inp.lat_valid:
            entry.append((HIST_LAT, swapped_from, bin_of(inp.latency, inp.lat_base, inp.lat_shift, False)))
            self.cnt_lat = (self.cnt_lat + 1) & COUNTER_MASK
        if inp.smp_valid and inp.enable and inp.skew_valid:
            entry.append((HIST_SKEW, swapped_from, bin_of(inp.skew, inp.skew_base, inp.skew_shift, True)))
            self.cnt_skew = (self.cnt_skew + 1) & COUNTER_MASK
        if len(self.writes) == WRITE_DELAY:
            for hist, bank, bin_index in self.writes.popleft():
                count = min(self.counts[hist][bank][bin_index] + 1, self.cnt_max)
                self.counts[hist][bank][bin_index] = count
                self.totals[hist][bank] = min(self.totals[hist][bank] + 1, (1 << TOTAL_W) - 1)
                if count == self.cnt_max:
                    self.sat[hist][bank] = 1
        self.writes.append(entry)

        self.done = done
        self.sec_count = sec_count_next
        self.bus, self.bus_epoch = bus_next, inp.tod_epoch
        self.sec_edge = inp.tod_sec_edge


def decode_header(rec):
    """Fields of a header record, for test checks."""
    words = [(rec >> (32 * index)) & 0xFFFF_FFFF for index in range(8)]
    return {
        "rtype": words[0] & 0xF,
        "source": (words[0] >> 4) & 0xF,
        "epoch": (words[0] >> 8) & 0xF,
        "lat_sat": (words[0] >> 16) & 1,
        "skew_sat": (words[0] >> 17) & 1,
        "ns": words[1],
        "sec": words[2] | ((words[3] >> 16) << 32),
        "subns": words[3] & 0xFFFF,
        "lat_total": words[4] | (((words[6] >> 16) & 0xFF) << 32),
        "skew_total": words[5] | (((words[6] >> 24) & 0xFF) << 32),
        "snap_index": words[7] & 0xFFFF,
        "merged": words[7] >> 16,
    }


def decode_bins(rec):
    """Fields of a bin record, for test checks."""
    return {
        "rtype": rec & 0xF,
        "source": (rec >> 4) & 0xF,
        "skew_hist": (rec >> 8) & 1,
        "first_bin": (rec >> 10) & 0x3F,
        "counts": [(rec >> (16 + 40 * slot)) & ((1 << 40) - 1) for slot in range(BINS_PER_REC)],
    }
