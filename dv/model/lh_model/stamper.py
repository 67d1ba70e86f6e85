"""Receive timestamp units, SOF tables and message stamps."""

from dataclasses import dataclass

from .tod import BYTE_TIME_DEFAULT, IVAL_PER_SEC, SEC_MOD, Ts, bytes_to_ival, ival_to_rlat

TAG_BITS = 16
SOF_DEPTH = 64
SOF_IDX_BITS = 6
STAMP_LATENCY = 4
# a first beat in cycle c writes the table in c+3, and reads from c+4 on return the new entry
SOF_WRITE_DELAY = 3
N_FEED_PORTS = 4
N_PORTS = 5
# times in 2^-16 ns wrap with the seconds at 2^48, as in the shared adder
TIME_MOD = SEC_MOD * IVAL_PER_SEC


@dataclass
class SofEntry:
    time: Ts | None  # None when the SOF time could not be formed
    epoch: int
    tag_hi: int
    ok: bool


@dataclass
class StampResult:
    tag: int
    seq: int
    time: Ts | None  # None where the SOF time could not be formed
    epoch: int
    sof_bad: bool
    stale: bool
    epoch_cross: bool
    latency: int  # decision latency as a record latency (2^-8 ns), 0 when invalid
    lat_valid: bool

    @property
    def flags(self):
        return int(self.sof_bad) | (int(self.stale) << 1) | (int(self.epoch_cross) << 2)


class ReceivePort:
    """One feed receive unit: frame tags, SOF times and the port's SOF table."""

    def __init__(self, port, byte_time=BYTE_TIME_DEFAULT, rx_latency=0):
        self.port = port
        self.byte_time = byte_time
        self.rx_latency = rx_latency
        self.reset()

    def reset(self):
        self.next_tag = 0
        # per index, the entries written with their write cycles, newest last
        self.table = [[] for _ in range(SOF_DEPTH)]
        self.frames = 0
        self.no_sideband = 0
        self.stray_sideband = 0
        self.mac_err = 0
        self.last_tag = 0

    def sof_time(self, bus_time, lane):
        """SOF time of a frame whose first beat saw `bus_time` with the SFD in `lane`."""
        units = bus_time.units() + bytes_to_ival(lane, self.byte_time) - self.rx_latency
        if units < 0:
            return None
        return Ts.from_units(units % TIME_MOD)

    def first_beat(self, bus_time, epoch, sideband, lane=0, cycle=0):
        """A frame's first beat in `cycle`. Returns the frame tag and the table entry written for it.

        Without the sideband the SOF time is taken with lane 0 and is not ok.
        """
        tag = self.next_tag
        self.next_tag = (tag + 1) & ((1 << TAG_BITS) - 1)
        self.frames = (self.frames + 1) & 0xFFFF_FFFF
        self.last_tag = tag
        if not sideband:
            self.no_sideband = (self.no_sideband + 1) & 0xFFFF_FFFF
        time = self.sof_time(bus_time, lane if sideband else 0)
        entry = SofEntry(time, epoch, tag >> SOF_IDX_BITS, bool(sideband) and time is not None)
        slot = self.table[tag & (SOF_DEPTH - 1)]
        slot.append((cycle + SOF_WRITE_DELAY, entry))
        del slot[:-3]
        return tag, entry

    def lookup(self, tag, read_cycle=None):
        """The entry a read request in `read_cycle` returns (None when its valid bit is clear)."""
        slot = self.table[tag & (SOF_DEPTH - 1)]
        for write_cycle, entry in reversed(slot):
            if read_cycle is None or write_cycle < read_cycle:
                return entry
        return None


def stamp_event(entry, tag, seq, end_off, decision_time, decision_epoch, byte_time=BYTE_TIME_DEFAULT):
    """The stamp of one event against the SOF entry its tag selects.

    `entry` is None when the slot's valid bit is clear. Such an entry reads as SOF time 0 in the decision epoch,
    so the stamp is the end offset alone. The decision time is the bus time of the acceptance cycle.
    """
    if entry is None:
        time = Ts.from_units(bytes_to_ival(end_off, byte_time) % TIME_MOD)
        return StampResult(tag, seq, time, decision_epoch, True, False, False, 0, False)
    stale = entry.tag_hi != (tag >> SOF_IDX_BITS)
    sof_bad = not entry.ok and not stale
    epoch_cross = entry.epoch != decision_epoch and not stale
    time = None
    if entry.time is not None:
        time = Ts.from_units((entry.time.units() + bytes_to_ival(end_off, byte_time)) % TIME_MOD)
    lat_valid = time is not None and not (sof_bad or stale or epoch_cross)
    latency = 0
    if lat_valid:
        if abs(decision_time.sec - time.sec) > 1:
            lat_valid = False
        else:
            latency = ival_to_rlat(decision_time - time)
    return StampResult(tag, seq, time, entry.epoch, sof_bad, stale, epoch_cross, latency, lat_valid)
