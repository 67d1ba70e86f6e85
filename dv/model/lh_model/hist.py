"""Histogram unit: binning, saturating counts and totals, and the records of one dump."""

from dataclasses import dataclass, field

from . import records as r

HIST_BINS = 64
HIST_CNT_W = 40
TOTAL_MAX = (1 << 40) - 1
RECS_PER_HIST = (HIST_BINS + r.HIST_BINS_PER_REC - 1) // r.HIST_BINS_PER_REC
DUMP_RECORDS = 1 + 2 * RECS_PER_HIST

LAT_BASE_DEFAULT = 0
LAT_SHIFT_DEFAULT = 8
SKEW_BASE_DEFAULT = -8192
SKEW_SHIFT_DEFAULT = 10


def to_signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


def bin_of(value, base, shift, signed):
    """Bin of a sample: d = value - base formed exactly, below zero to bin 0, above 63 to bin 63."""
    if signed:
        d = to_signed32(value) - to_signed32(base)
    else:
        d = (value & 0xFFFF_FFFF) - (base & 0xFFFF_FFFF)
    if d < 0:
        return 0
    return min(HIST_BINS - 1, d >> shift)


@dataclass
class Histogram:
    cnt_w: int = HIST_CNT_W
    counts: list = field(default_factory=lambda: [0] * HIST_BINS)
    total: int = 0
    saturated: bool = False

    def add(self, bin_index):
        top = (1 << self.cnt_w) - 1
        if self.counts[bin_index] < top:
            self.counts[bin_index] += 1
        if self.counts[bin_index] == top:
            self.saturated = True
        self.total = min(TOTAL_MAX, self.total + 1)

    def merge(self, other):
        top = (1 << self.cnt_w) - 1
        for i in range(HIST_BINS):
            self.counts[i] = min(top, self.counts[i] + other.counts[i])
            if self.counts[i] == top and other.counts[i]:
                self.saturated = True
        self.total = min(TOTAL_MAX, self.total + other.total)


@dataclass
class HistConfig:
    lat_base: int = LAT_BASE_DEFAULT
    lat_shift: int = LAT_SHIFT_DEFAULT
    skew_base: int = SKEW_BASE_DEFAULT
    skew_shift: int = SKEW_SHIFT_DEFAULT
    enable: bool = True


class HistModel:
    """One feed's latency and skew histograms over one bank, fed sample by sample."""

    def __init__(self, feed, config=None, cnt_w=HIST_CNT_W):
        self.feed = feed
        self.config = config or HistConfig()
        self.cnt_w = cnt_w
        self.clear()

    def clear(self):
        self.lat = Histogram(self.cnt_w)
        self.skew = Histogram(self.cnt_w)

    def sample(self, lat_valid, latency, skew_valid, skew):
        cfg = self.config
        if not cfg.enable:
            return
        if lat_valid:
            self.lat.add(bin_of(latency, cfg.lat_base, cfg.lat_shift, signed=False))
        if skew_valid:
            self.skew.add(bin_of(skew, cfg.skew_base, cfg.skew_shift, signed=True))


def source_of(feed):
    return r.SRC_HIST0 + feed


def parse_dump(records_list):
    """Split one dump (a header and 22 bin records, in order) into a dict; raises ValueError when malformed."""
    if len(records_list) != DUMP_RECORDS:
        raise ValueError(f"dump of {len(records_list)} records, expected {DUMP_RECORDS}")
    hdr = records_list[0]
    if hdr.rtype != r.REC_HIST_HDR:
        raise ValueError(f"dump starts with record type {hdr.rtype}")
    source = hdr.source
    lat = [None] * HIST_BINS
    skew = [None] * HIST_BINS
    for k, rec in enumerate(records_list[1:]):
        if rec.rtype != r.REC_HIST_BINS or rec.source != source:
            raise ValueError(f"record {k + 1} of the dump is type {rec.rtype} source {rec.source}")
        is_skew = k >= RECS_PER_HIST
        first = (k % RECS_PER_HIST) * r.HIST_BINS_PER_REC
        if rec["skew_hist"] != int(is_skew) or rec["first_bin"] != first or rec["reserved"] != 0:
            raise ValueError(f"bin record {k + 1}: skew {rec['skew_hist']} first bin {rec['first_bin']}")
        target = skew if is_skew else lat
        for j, count in enumerate(rec["counts"]):
            b = first + j
            if b < HIST_BINS:
                target[b] = count
            elif count:
                raise ValueError(f"bin record {k + 1} has a count past bin 63")
    flags = hdr["hdr"]["flags"]
    return {
        "source": source,
        "epoch": hdr["hdr"]["epoch"],
        "reason": hdr["hdr"]["reason"],
        "lat_sat": bool(flags >> r.RF_LAT_SAT & 1),
        "skew_sat": bool(flags >> r.RF_SKEW_SAT & 1),
        "other_flags": flags & ~3,
        "snap_time": hdr["snap_time"],
        "lat_total": hdr["lat_total"],
        "skew_total": hdr["skew_total"],
        "reserved_w6": hdr["reserved_w6"],
        "snap_index": hdr["snap_index"],
        "merged": hdr["merged"],
        "lat": lat,
        "skew": skew,
    }


def expected_dump_records(feed, model, snap_time, snap_index, merged, epoch=0):
    """The 23 records of a dump of `model` as byte strings (header first)."""
    flags = int(model.lat.saturated) << r.RF_LAT_SAT | int(model.skew.saturated) << r.RF_SKEW_SAT
    out = [r.pack_hist_hdr(source_of(feed), snap_time, model.lat.total, model.skew.total, snap_index, merged,
                           flags=flags, epoch=epoch)]
    for is_skew, hist in ((False, model.lat), (True, model.skew)):
        for k in range(RECS_PER_HIST):
            first = k * r.HIST_BINS_PER_REC
            counts = hist.counts[first : first + r.HIST_BINS_PER_REC]
            out.append(r.pack_hist_bins(source_of(feed), is_skew, first, counts))
    return out
