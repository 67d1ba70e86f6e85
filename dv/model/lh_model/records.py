"""Packing of records, descriptors and port structures into bit vectors and 32-byte words."""

from dataclasses import dataclass

from .tod import Ts

REC_BYTES = 32

# Record types
REC_NONE = 0
REC_PAIR = 1
REC_SOLO = 2
REC_LOSS = 3
REC_HIST_HDR = 4
REC_HIST_BINS = 5

# One-sided reasons
REASON_NONE = 0
REASON_LATE = 1
REASON_DUPLICATE = 2
REASON_AGED_SEQ = 3
REASON_AGED = 4

# Record sources
SRC_MATCH0 = 0
SRC_MATCH1 = 1
SRC_HIST0 = 2
SRC_HIST1 = 3

# Pair and one-sided header flag bits
RF_STAMP_VALID = 0
RF_SKEW_VALID = 1
RF_LAT_A_VALID = 2
RF_LAT_B_VALID = 3
RF_WIN_A = 4
RF_WIN_B = 5
RF_LINE_B = 6
RF_FLAGS_A = 7
RF_FLAGS_B = 10
# Histogram header flag bits
RF_LAT_SAT = 0
RF_SKEW_SAT = 1

# Stamp flag bits
SF_SOF_BAD = 0
SF_STALE = 1
SF_EPOCH_CROSS = 2

# Descriptor control and status bits
DESC_CTRL_IRQ = 0
DESC_ST_DONE = 0
DESC_ST_ERROR = 1
DESC_ST_LOSS = 2
DESC_ST_BAD = 3
DESC_ST_TIMEOUT = 4
DESC_ST_RESET = 5

HIST_BINS_PER_REC = 6
HIST_CNT_W = 40


class Layout:
    """A packed structure given as (name, width) pairs from the least significant field upward.

    A field whose width is a Layout is a nested structure and packs from or unpacks to a dict.
    """

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        offset = 0
        for field_name, width in fields:
            bits = width.width if isinstance(width, Layout) else width
            self.fields.append((field_name, offset, bits, width))
            offset += bits
        self.width = offset

    def field(self, name):
        for field_name, offset, bits, kind in self.fields:
            if field_name == name:
                return offset, bits
        raise KeyError(name)

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        unknown = set(values) - {f[0] for f in self.fields}
        if unknown:
            raise KeyError(f"{self.name}: unknown fields {sorted(unknown)}")
        word = 0
        for field_name, offset, bits, kind in self.fields:
            value = values.get(field_name, 0)
            if isinstance(kind, Layout):
                value = kind.pack(value) if isinstance(value, dict) else int(value)
            elif isinstance(value, Ts):
                value = value.to_bits()
            value = int(value)
            if value < 0:
                if value < -(1 << (bits - 1)):
                    raise ValueError(f"{self.name}.{field_name}: {value} does not fit {bits} bits")
                value &= (1 << bits) - 1
            if value >> bits:
                raise ValueError(f"{self.name}.{field_name}: {value:#x} does not fit {bits} bits")
            word |= value << offset
        return word

    def unpack(self, word):
        word = int(word)
        if word >> self.width:
            raise ValueError(f"{self.name}: value wider than {self.width} bits")
        result = {}
        for field_name, offset, bits, kind in self.fields:
            value = (word >> offset) & ((1 << bits) - 1)
            result[field_name] = kind.unpack(value) if isinstance(kind, Layout) else value
        return result


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Port structures, as the package declares them (listed from bit 0 upward)
TS = Layout("ts_t", [("subns", 16), ("ns", 32), ("sec", 48)])
STAMP_FLAGS = Layout("stamp_flags_t", [("sof_bad", 1), ("stale", 1), ("epoch_cross", 1)])
EVT = Layout("evt_t", [("winner", 1), ("seq", 32), ("feed", 1), ("end_off", 14), ("tag", 16)])
STAMP = Layout("stamp_t", [("flags", STAMP_FLAGS), ("epoch", 4), ("stamp", TS), ("seq", 32), ("tag", 16)])
SOF_ENTRY = Layout("sof_entry_t", [("ok", 1), ("tag_hi", 10), ("epoch", 4), ("sof", TS)])
SOF_INFO = Layout("sof_info_t", [("tag", 16), ("ok", 1), ("epoch", 4), ("sof", TS)])
SMSG = Layout(
    "smsg_t",
    [
        ("flags", STAMP_FLAGS),
        ("winner", 1),
        ("lat_valid", 1),
        ("latency", 32),
        ("epoch", 4),
        ("stamp", TS),
        ("seq", 32),
        ("line", 1),
        ("feed", 1),
    ],
)
HIST_SMP = Layout("hist_smp_t", [("skew", 32), ("skew_valid", 1), ("latency", 32), ("lat_valid", 1)])

# Memory formats
REC_TS = Layout("rec_ts_t", [("ns", 32), ("sec_lo", 32), ("subns", 16), ("sec_hi", 16)])
REC_HDR = Layout("rec_hdr_t", [("rtype", 4), ("source", 4), ("epoch", 4), ("reason", 4), ("flags", 16)])
REC_PAIR_L = Layout(
    "rec_pair_t",
    [("hdr", REC_HDR), ("seq", 32), ("stamp_a", REC_TS), ("skew", 32), ("lat_a", 32), ("lat_b", 32)],
)
REC_SOLO_L = Layout(
    "rec_solo_t",
    [
        ("hdr", REC_HDR),
        ("seq", 32),
        ("stamp", REC_TS),
        ("reserved_w5", 32),
        ("latency", 32),
        ("reserved_w7", 32),
    ],
)
REC_LOSS_L = Layout(
    "rec_loss_t", [("hdr", REC_HDR), ("count", 32), ("first_drop", REC_TS), ("last_drop", REC_TS)]
)
REC_HIST_HDR_L = Layout(
    "rec_hist_hdr_t",
    [
        ("hdr", REC_HDR),
        ("snap_time", REC_TS),
        ("lat_total_lo", 32),
        ("skew_total_lo", 32),
        ("reserved_w6", 16),
        ("lat_total_hi", 8),
        ("skew_total_hi", 8),
        ("snap_index", 16),
        ("merged", 16),
    ],
)
REC_HIST_BINS_L = Layout(
    "rec_hist_bins_t",
    [("rtype", 4), ("source", 4), ("skew_hist", 1), ("reserved", 1), ("first_bin", 6)]
    + [(f"count{i}", HIST_CNT_W) for i in range(HIST_BINS_PER_REC)],
)
DESC = Layout(
    "desc_t",
    [
        ("addr", 64),
        ("length", 32),
        ("control", 32),
        ("byte_count", 32),
        ("status", 32),
        ("reserved_w6", 32),
        ("reserved_w7", 32),
    ],
)

LAYOUTS = {
    layout.name: layout
    for layout in (
        TS,
        STAMP_FLAGS,
        EVT,
        STAMP,
        SOF_ENTRY,
        SOF_INFO,
        SMSG,
        HIST_SMP,
        REC_TS,
        REC_HDR,
        REC_PAIR_L,
        REC_SOLO_L,
        REC_LOSS_L,
        REC_HIST_HDR_L,
        REC_HIST_BINS_L,
        DESC,
    )
}


def ts_to_rec(ts):
    return {"ns": ts.ns, "sec_lo": ts.sec & 0xFFFF_FFFF, "subns": ts.subns, "sec_hi": ts.sec >> 32}


def rec_to_ts(fields):
    return Ts((fields["sec_hi"] << 32) | fields["sec_lo"], fields["ns"], fields["subns"])


def to_bytes(word, size=REC_BYTES):
    return int(word).to_bytes(size, "little")


def from_bytes(data):
    return int.from_bytes(bytes(data), "little")


def words(data):
    """Split 32 bytes into eight little-endian 32-bit words."""
    data = bytes(data)
    return [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(len(data) // 4)]


def flags_word(bits):
    word = 0
    for bit in bits:
        word |= 1 << bit
    return word


def stamp_flags_value(sof_bad=False, stale=False, epoch_cross=False):
    return (int(bool(epoch_cross)) << SF_EPOCH_CROSS) | (int(bool(stale)) << SF_STALE) | int(bool(sof_bad))


@dataclass
class Record:
    """A decoded record. `fields` holds the layout fields, with times as Ts and signed fields signed."""

    rtype: int
    source: int
    fields: dict

    def __getitem__(self, key):
        return self.fields[key]


def pack_pair(source, seq, stamp_a, skew, lat_a, lat_b, flags=0, epoch=0):
    return to_bytes(
        REC_PAIR_L.pack(
            hdr={"rtype": REC_PAIR, "source": source, "epoch": epoch, "flags": flags},
            seq=seq,
            stamp_a=ts_to_rec(stamp_a),
            skew=skew,
            lat_a=lat_a,
            lat_b=lat_b,
        )
    )


def pack_solo(source, seq, stamp, latency, reason, flags=0, epoch=0):
    return to_bytes(
        REC_SOLO_L.pack(
            hdr={"rtype": REC_SOLO, "source": source, "epoch": epoch, "reason": reason, "flags": flags},
            seq=seq,
            stamp=ts_to_rec(stamp),
            latency=latency,
        )
    )


def pack_loss(source, count, first_drop, last_drop, epoch=0, flags=0):
    return to_bytes(
        REC_LOSS_L.pack(
            hdr={"rtype": REC_LOSS, "source": source, "epoch": epoch, "flags": flags},
            count=count,
            first_drop=ts_to_rec(first_drop),
            last_drop=ts_to_rec(last_drop),
        )
    )


def pack_hist_hdr(source, snap_time, lat_total, skew_total, snap_index, merged, flags=0, epoch=0):
    return to_bytes(
        REC_HIST_HDR_L.pack(
            hdr={"rtype": REC_HIST_HDR, "source": source, "epoch": epoch, "flags": flags},
            snap_time=ts_to_rec(snap_time),
            lat_total_lo=lat_total & 0xFFFF_FFFF,
            lat_total_hi=lat_total >> 32,
            skew_total_lo=skew_total & 0xFFFF_FFFF,
            skew_total_hi=skew_total >> 32,
            snap_index=snap_index,
            merged=merged,
        )
    )


def pack_hist_bins(source, skew_hist, first_bin, counts):
    if len(counts) > HIST_BINS_PER_REC:
        raise ValueError("at most six bins per record")
    values = {f"count{i}": count for i, count in enumerate(counts)}
    return to_bytes(
        REC_HIST_BINS_L.pack(
            values, rtype=REC_HIST_BINS, source=source, skew_hist=int(skew_hist), first_bin=first_bin
        )
    )


def pack_desc(addr, length, control=0, byte_count=0, status=0):
    return to_bytes(
        DESC.pack(addr=addr, length=length, control=control, byte_count=byte_count, status=status)
    )


def unpack_desc(data):
    return DESC.unpack(from_bytes(data))


def unpack_record(data):
    """Decode 32 bytes of a record into a Record, by its type field."""
    word = from_bytes(data)
    rtype = word & 0xF
    if rtype == REC_HIST_BINS:
        fields = REC_HIST_BINS_L.unpack(word)
        fields["counts"] = [fields.pop(f"count{i}") for i in range(HIST_BINS_PER_REC)]
        return Record(rtype, fields["source"], fields)
    layout = {
        REC_PAIR: REC_PAIR_L,
        REC_SOLO: REC_SOLO_L,
        REC_LOSS: REC_LOSS_L,
        REC_HIST_HDR: REC_HIST_HDR_L,
    }.get(rtype)
    if layout is None:
        raise ValueError(f"unknown record type {rtype} in {bytes(data).hex()}")
    fields = layout.unpack(word)
    for name, _, _, kind in layout.fields:
        if kind is REC_TS:
            fields[name] = rec_to_ts(fields[name])
    if rtype == REC_PAIR:
        fields["skew"] = signed(fields["skew"], 32)
    if rtype == REC_HIST_HDR:
        fields["lat_total"] = (fields["lat_total_hi"] << 32) | fields["lat_total_lo"]
        fields["skew_total"] = (fields["skew_total_hi"] << 32) | fields["skew_total_lo"]
    hdr = fields["hdr"]
    return Record(rtype, hdr["source"], fields)
