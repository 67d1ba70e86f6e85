"""Cycle model of the receive units, stampers and lane router, written from their specifications."""

NS_PER_SEC = 10**9
SUBNS = 1 << 16
IVAL_PER_SEC = NS_PER_SEC * SUBNS
TAG_MOD = 1 << 16
SOF_DEPTH = 64
LANE_FIFO_DEPTH = 16
STAMP_LATENCY = 4
PUSH_LATENCY = 6
RLAT_MAX = (1 << 32) - 1


# Time arithmetic on plain integers of 2^-16 ns


def ts_to_int(ts):
    sec, ns, subns = ts
    return (sec * NS_PER_SEC + ns) * SUBNS + subns


def int_to_ts(value):
    sec, rest = divmod(value, IVAL_PER_SEC)
    ns, subns = divmod(rest, SUBNS)
    return (sec, ns, subns)


def lane_interval(lane, byte_time, rx_latency):
    return ((lane * byte_time + 128) >> 8) - rx_latency


def offset_interval(end_off, byte_time):
    return (end_off * byte_time + 128) >> 8


def to_rlat(interval):
    value = interval >> 8
    if value < 0:
        return 0
    return min(value, RLAT_MAX)


# Packed struct layouts, most significant field first

TS_FIELDS = [("sec", 48), ("ns", 32), ("subns", 16)]
INFO_FIELDS = [("sof", TS_FIELDS), ("epoch", 4), ("ok", 1), ("tag", 16)]
STAMP_FIELDS = [("tag", 16), ("seq", 32), ("stamp", TS_FIELDS), ("epoch", 4), ("flags", 3)]
SMSG_FIELDS = [
    ("feed", 1),
    ("line", 1),
    ("seq", 32),
    ("stamp", TS_FIELDS),
    ("epoch", 4),
    ("latency", 32),
    ("lat_valid", 1),
    ("winner", 1),
    ("flags", 3),
]
RX_STS_FIELDS = [
    ("last_tag", 16),
    ("cnt_frames", 32),
    ("cnt_no_sideband", 32),
    ("cnt_stray_sideband", 32),
    ("cnt_mac_err", 32),
    ("evt_err", 1),
]
STAMP_STS_FIELDS = [
    ("fifo_level", 5),
    ("cnt_events", 32),
    ("cnt_stale", 32),
    ("cnt_sof_bad", 32),
    ("cnt_epoch", 32),
    ("evt_flag", 1),
]

FLAG_SOF_BAD = 1
FLAG_STALE = 2
FLAG_EPOCH = 4


def layout_width(fields):
    return sum(layout_width(w) if isinstance(w, list) else w for _, w in fields)


def decode(bits, fields):
    """Decode a binary string (MSB first). A field holding X or Z decodes to None."""
    out = {}
    pos = 0
    for name, width in fields:
        if isinstance(width, list):
            size = layout_width(width)
            sub = decode(bits[pos : pos + size], width)
            out[name] = None if None in sub.values() else tuple(sub[n] for n, _ in width)
        else:
            size = width
            chunk = bits[pos : pos + size]
            out[name] = int(chunk, 2) if set(chunk) <= {"0", "1"} else None
        pos += size
    return out


def split_vector(bits, count, width):
    """Split a packed array [count-1:0][width-1:0] given MSB first into elements 0..count-1."""
    assert len(bits) == count * width
    return [bits[(count - 1 - i) * width : (count - i) * width] for i in range(count)]


class RxPortModel:
    """One receive unit. Registers are held as their value during the current cycle."""

    def __init__(self, feed=True):
        self.feed = feed
        self.entries = [None] * SOF_DEPTH
        self.valid = [False] * SOF_DEPTH
        self.negatives = 0
        self.reset()

    def reset(self):
        self.in_frame = False
        self.next_tag = 0
        self.capture = None
        self.add_1 = None
        self.add_2 = None
        self.last_tag = 0
        self.valid = [False] * SOF_DEPTH
        self.counters = dict(cnt_frames=0, cnt_no_sideband=0, cnt_stray_sideband=0, cnt_mac_err=0)

    def outputs(self):
        """Tag output and SOF info of the current cycle."""
        tag = self.capture["tag"] if (self.capture and self.feed) else None
        return tag, self.add_2

    def read(self, index):
        return self.valid[index], self.entries[index]

    def step(self, rst_n, beat, bus, epoch, byte_time, rx_latency):
        """Advance one cycle. beat = (tvalid, tlast, tuser, sof_valid, sof_lane); bus, byte_time and
        rx_latency are the registered copies seen in this cycle."""
        if self.add_2 is not None:
            entry = self.add_2
            index = entry["tag"] % SOF_DEPTH
            self.entries[index] = entry
            if rst_n:
                self.valid[index] = True
        if not rst_n:
            self.reset()
            return
        tvalid, tlast, tuser, sof_valid, sof_lane = beat
        first = tvalid and not self.in_frame
        if tvalid:
            self.in_frame = not tlast
        c = self.counters
        c["cnt_frames"] += int(first)
        c["cnt_no_sideband"] += int(first and not sof_valid)
        c["cnt_stray_sideband"] += int(sof_valid and not first)
        c["cnt_mac_err"] += int(tvalid and tlast and tuser)
        self.add_2 = self.add_1
        self.add_1 = self.capture
        if first:
            lane = sof_lane if sof_valid else 0
            value = ts_to_int(bus) + lane_interval(lane, byte_time, rx_latency)
            ok = bool(sof_valid) and value >= 0
            self.negatives += int(value < 0)
            self.capture = dict(
                tag=self.next_tag,
                sof=int_to_ts(value) if value >= 0 else None,
                epoch=epoch,
                ok=ok,
            )
            self.last_tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % TAG_MOD
        else:
            self.capture = None


class StampLaneModel:
    """One stamper and its lane FIFO."""

    def __init__(self):
        self.fifo = []
        self.reset()

    def reset(self):
        self.used = 0
        self.flight = []
        self.fifo = []
        self.counters = dict(cnt_events=0, cnt_stale=0, cnt_sof_bad=0, cnt_epoch=0)

    def ready(self, rst_n):
        return bool(rst_n) and self.used < LANE_FIFO_DEPTH

    def stamp_output(self, cycle):
        for item in self.flight:
            if item["accepted"] == cycle - STAMP_LATENCY:
                return item
        return None

    def head(self):
        return self.fifo[0] if self.fifo else None

    def step(self, cycle, rst_n, accept_evt, entry_read, bus, epoch, byte_time, line, pop):
        """accept_evt: the event accepted this cycle or None. entry_read: (valid, entry) of the
        table read this cycle. pop: the lane head leaves this cycle."""
        if not rst_n:
            self.reset()
            return
        stamped = self.stamp_output(cycle)
        if stamped is not None:
            c = self.counters
            c["cnt_events"] += 1
            c["cnt_stale"] += int(bool(stamped["flags"] & FLAG_STALE))
            c["cnt_sof_bad"] += int(bool(stamped["flags"] & FLAG_SOF_BAD))
            c["cnt_epoch"] += int(bool(stamped["flags"] & FLAG_EPOCH))
        if pop:
            assert self.fifo, "model: pop of an empty lane"
            self.fifo.pop(0)
        for item in list(self.flight):
            if item["accepted"] == cycle - PUSH_LATENCY:
                self.flight.remove(item)
                self.fifo.append(item["msg"])
        if accept_evt is not None:
            self.flight.append(self.stamp_event(cycle, accept_evt, entry_read, bus, epoch, byte_time, line))
        self.used += int(accept_evt is not None) - int(bool(pop))
        assert 0 <= self.used <= LANE_FIFO_DEPTH
        assert len(self.fifo) <= LANE_FIFO_DEPTH

    @staticmethod
    def stamp_event(cycle, evt, entry_read, bus, epoch, byte_time, line):
        valid, entry = entry_read
        flags = 0
        if not valid:
            flags = FLAG_SOF_BAD
        elif entry["tag"] // SOF_DEPTH != evt["tag"] // SOF_DEPTH:
            flags = FLAG_STALE
        else:
            if not entry["ok"]:
                flags |= FLAG_SOF_BAD
            if entry["epoch"] != epoch:
                flags |= FLAG_EPOCH
        stamp = None
        stamp_epoch = None
        if not valid:
            # an invalid entry reads as SOF time 0 in the decision epoch
            stamp = int_to_ts(offset_interval(evt["end_off"], byte_time))
            stamp_epoch = epoch
        elif entry is not None and entry["sof"] is not None:
            stamp = int_to_ts(ts_to_int(entry["sof"]) + offset_interval(evt["end_off"], byte_time))
            stamp_epoch = entry["epoch"]
        lat_valid = False
        latency = 0
        if flags == 0 and stamp is not None and abs(bus[0] - stamp[0]) <= 1:
            lat_valid = True
            latency = to_rlat(ts_to_int(bus) - ts_to_int(stamp))
        msg = dict(
            feed=evt["feed"],
            line=line,
            seq=evt["seq"],
            stamp=stamp,
            epoch=stamp_epoch,
            latency=latency,
            lat_valid=int(lat_valid),
            winner=evt["winner"],
            flags=flags,
        )
        return dict(accepted=cycle, tag=evt["tag"], seq=evt["seq"], stamp=stamp, epoch=stamp_epoch,
                    flags=flags, msg=msg)


class RouterModel:
    """Round robin per feed over the lane heads addressed to it, one output register per feed."""

    def __init__(self, lanes=4, feeds=2):
        self.lanes = lanes
        self.feeds = feeds
        self.reset()

    def reset(self):
        self.last = [self.lanes - 1] * self.feeds
        self.out = [None] * self.feeds

    def step(self, rst_n, heads, out_ready):
        """heads: per lane the head message dict or None. Returns the lanes popped this cycle and
        the messages that left on each feed this cycle."""
        pops = [False] * self.lanes
        left = [None] * self.feeds
        if not rst_n:
            self.reset()
            return pops, left
        for feed in range(self.feeds):
            if self.out[feed] is not None and out_ready[feed]:
                left[feed] = self.out[feed]
            load = self.out[feed] is None or out_ready[feed]
            if not load:
                continue
            chosen = None
            for step in range(1, self.lanes + 1):
                lane = (self.last[feed] + step) % self.lanes
                head = heads[lane]
                if head is not None and head["feed"] == feed:
                    chosen = lane
                    break
            if chosen is None:
                self.out[feed] = None
            else:
                pops[chosen] = True
                self.out[feed] = heads[chosen]
                self.last[feed] = chosen
        return pops, left
