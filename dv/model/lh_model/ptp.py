"""PTPv2 messages, their frames on the timing port, and the parser and engine models."""

import struct
from dataclasses import dataclass

from scapy.layers.inet import IP, UDP, IPOption
from scapy.layers.inet6 import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

from .tod import IVAL_PER_SEC, NS_PER_SEC, SUBNS_BITS, Ts, wrap_signed

# Message types
SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
DELAY_RESP = 0x9
PDELAY_RESP_FU = 0xA
ANNOUNCE = 0xB
SIGNALING = 0xC
MANAGEMENT = 0xD

TYPE_NAMES = {
    SYNC: "Sync", DELAY_REQ: "Delay_Req", PDELAY_REQ: "Pdelay_Req", PDELAY_RESP: "Pdelay_Resp",
    FOLLOW_UP: "Follow_Up", DELAY_RESP: "Delay_Resp", PDELAY_RESP_FU: "Pdelay_Resp_Follow_Up",
    ANNOUNCE: "Announce", SIGNALING: "Signaling", MANAGEMENT: "Management",
}
EVENT_TYPES = {SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP}
PDELAY_TYPES = {PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU}

# Message length of each type without TLVs (the body the parser needs)
HEADER_LEN = 34
BODY_LEN = {
    SYNC: 44, DELAY_REQ: 44, FOLLOW_UP: 44, DELAY_RESP: 54, PDELAY_REQ: 54, PDELAY_RESP: 54,
    PDELAY_RESP_FU: 54, ANNOUNCE: 64, SIGNALING: 44, MANAGEMENT: 48,
}
CONTROL = {SYNC: 0, DELAY_REQ: 1, FOLLOW_UP: 2, DELAY_RESP: 3, MANAGEMENT: 4}
CONTROL_OTHER = 5
TWO_STEP_FLAG = 0x0200
LOG_INTERVAL_UNSPECIFIED = 0x7F

# Header and body field offsets inside the message
OFF_TYPE = 0
OFF_VERSION = 1
OFF_LENGTH = 2
OFF_DOMAIN = 4
OFF_MINOR_SDO = 5
OFF_FLAGS = 6
OFF_CORRECTION = 8
OFF_TYPE_SPECIFIC = 16
OFF_SRC_PORT = 20
OFF_SEQ = 30
OFF_CONTROL = 32
OFF_LOG_INTERVAL = 33
OFF_BODY_TS = 34
OFF_REQ_PORT = 44
# every boundary between fields the parser extracts, for truncation tests
FIELD_BOUNDARIES = (1, 2, 4, 5, 6, 8, 16, 20, 28, 30, 32, 33, 34, 40, 44, 52, 54)

ETH_PTP = 0x88F7
ETH_IPV4 = 0x0800
ETH_IPV6 = 0x86DD
TPID_CTAG = 0x8100
TPID_STAG = 0x88A8
UDP_EVENT = 319
UDP_GENERAL = 320
MIN_FRAME = 60
PORT_ID_BITS = 80


def port_id(clock_identity, port_number):
    """An 80-bit port identity: clockIdentity in bits 79:16, portNumber in bits 15:0."""
    return ((clock_identity & (1 << 64) - 1) << 16) | (port_number & 0xFFFF)


def split_port_id(value):
    return value >> 16, value & 0xFFFF


@dataclass
class PtpMsg:
    """One PTPv2 message. Fields left at None take the value the standard gives the type."""

    msg_type: int
    seq_id: int = 0
    domain: int = 0
    src_port: int = 0
    flags: int = 0
    correction: int = 0  # signed, 2^-16 ns
    log_interval: int = 0
    body_sec: int = 0
    body_ns: int = 0
    req_port: int = 0
    version: int = 2
    minor_version: int = 0
    transport_specific: int = 0
    length: int | None = None
    control: int | None = None
    tlv: bytes = b""

    @property
    def two_step(self):
        return bool(self.flags & TWO_STEP_FLAG)

    @property
    def body_ts(self):
        return Ts(self.body_sec, self.body_ns, 0)

    def body_len(self):
        return BODY_LEN.get(self.msg_type, HEADER_LEN)

    def encode(self):
        """The message bytes (header, body, then any TLV bytes)."""
        length = self.body_len() + len(self.tlv) if self.length is None else self.length
        control = CONTROL.get(self.msg_type, CONTROL_OTHER) if self.control is None else self.control
        clock, number = split_port_id(self.src_port)
        header = struct.pack(
            ">BBHBBHqIQHHBb",
            (self.transport_specific & 0xF) << 4 | (self.msg_type & 0xF),
            (self.minor_version & 0xF) << 4 | (self.version & 0xF),
            length & 0xFFFF,
            self.domain & 0xFF,
            0,
            self.flags & 0xFFFF,
            wrap_signed(self.correction, 64),
            0,
            clock,
            number,
            self.seq_id & 0xFFFF,
            control & 0xFF,
            wrap_signed(self.log_interval, 8),
        )
        body = bytearray(self.body_len() - HEADER_LEN)
        if len(body) >= 10:
            body[0:6] = (self.body_sec & (1 << 48) - 1).to_bytes(6, "big")
            body[6:10] = (self.body_ns & 0xFFFF_FFFF).to_bytes(4, "big")
        if len(body) >= 20 and self.msg_type in (DELAY_RESP, PDELAY_RESP, PDELAY_RESP_FU):
            body[10:20] = self.req_port.to_bytes(10, "big")
        if self.msg_type == SIGNALING:
            body[0:10] = self.req_port.to_bytes(10, "big")  # targetPortIdentity
        return header + bytes(body) + self.tlv


def decode(data):
    """A PtpMsg from message bytes (at least the header; the body fields read as zero where missing)."""
    data = bytes(data)
    if len(data) < HEADER_LEN:
        raise ValueError(f"{len(data)} bytes is shorter than a PTP header")
    (b0, b1, length, domain, _, flags, correction, _, clock, number, seq, control, log_interval) = struct.unpack(
        ">BBHBBHqIQHHBb", data[:HEADER_LEN])
    msg = PtpMsg(b0 & 0xF, seq, domain, port_id(clock, number), flags, correction, log_interval,
                 version=b1 & 0xF, minor_version=b1 >> 4, transport_specific=b0 >> 4, length=length, control=control)
    body = data[HEADER_LEN:] + bytes(20)
    if msg.msg_type != SIGNALING:
        msg.body_sec = int.from_bytes(body[0:6], "big")
        msg.body_ns = int.from_bytes(body[6:10], "big")
    if msg.msg_type in (DELAY_RESP, PDELAY_RESP, PDELAY_RESP_FU):
        msg.req_port = int.from_bytes(body[10:20], "big")
    if msg.msg_type == SIGNALING:
        msg.req_port = int.from_bytes(body[0:10], "big")
    return msg


# Frames


@dataclass
class Transport:
    """How a message is carried: L2, IPv4 or IPv6, with VLAN tags given as (TPID, VID, PCP) outermost first.

    ``ihl`` sets the IPv4 header length (options are NOPs). ``fragment`` makes an IPv4 fragment: "first" sets
    more-fragments with offset 0, "later" gives an offset of 8 bytes. ``ext_header`` puts an IPv6 extension header
    (hop-by-hop or destination options) ahead of UDP. ``dport`` overrides the UDP port the message type selects.
    """

    kind: str = "l2"
    tags: tuple = ()
    ihl: int = 5
    fragment: str | None = None
    ext_header: str | None = None
    dport: int | None = None
    sport: int = UDP_EVENT
    src_mac: str = "02:00:00:00:01:01"
    dst_mac: str = "01:1b:19:00:00:00"
    src_ip: str = "192.168.10.1"
    dst_ip: str = "224.0.1.129"
    src_ip6: str = "fe80::1"
    dst_ip6: str = "ff02::181"
    ethertype: int | None = None  # override of the L2 ethertype (non-PTP frames)
    udp_checksum: bool = True

    def label(self):
        tags = "+".join(f"{tpid:04x}" for tpid, _, _ in self.tags) or "untagged"
        extra = f" ihl{self.ihl}" if self.kind == "ipv4" else ""
        return f"{self.kind}{extra} {tags}"

    def header_len(self):
        """Byte offset of the PTP header in the frame."""
        length = 14 + 4 * len(self.tags)
        if self.kind == "ipv4":
            length += 4 * self.ihl + 8
        elif self.kind == "ipv6":
            length += 40 + (8 if self.ext_header else 0) + 8
        return length


def _vlan_layer(tpid, vid, pcp, next_type):
    cls = Dot1AD if tpid == TPID_STAG else Dot1Q
    return cls(vlan=vid, prio=pcp, type=next_type)


def build_frame(payload, transport=Transport(), msg_type=None, pad=True):
    """The frame carrying `payload` (message bytes), padded with zeros to 60 bytes when `pad` is set."""
    t = transport
    if t.kind == "l2":
        inner_type = ETH_PTP if t.ethertype is None else t.ethertype
    elif t.kind == "ipv4":
        inner_type = ETH_IPV4 if t.ethertype is None else t.ethertype
    elif t.kind == "ipv6":
        inner_type = ETH_IPV6 if t.ethertype is None else t.ethertype
    else:
        raise ValueError(f"unknown transport {t.kind}")
    types = [tpid for tpid, _, _ in t.tags] + [inner_type]
    packet = Ether(src=t.src_mac, dst=t.dst_mac, type=types[0])
    for index, (tpid, vid, pcp) in enumerate(t.tags):
        packet = packet / _vlan_layer(tpid, vid, pcp, types[index + 1])
    if t.kind != "l2":
        if t.dport is not None:
            dport = t.dport
        elif msg_type is None:
            dport = UDP_EVENT
        else:
            dport = UDP_EVENT if msg_type in EVENT_TYPES else UDP_GENERAL
        udp = UDP(sport=t.sport, dport=dport)
        if t.kind == "ipv4":
            if not 5 <= t.ihl <= 15:
                raise ValueError(f"IHL {t.ihl}")
            options = [IPOption(b"\x01" * (4 * (t.ihl - 5)))] if t.ihl > 5 else []
            ip = IP(src=t.src_ip, dst=t.dst_ip, ttl=1, options=options)
            if t.fragment == "first":
                ip.flags = "MF"
            elif t.fragment == "later":
                ip.frag = 1
            elif t.fragment == "df":
                ip.flags = "DF"
            if not t.udp_checksum:
                udp.chksum = 0
            packet = packet / ip / udp
        else:
            ip6 = IPv6(src=t.src_ip6, dst=t.dst_ip6, hlim=1)
            if t.ext_header == "hop":
                packet = packet / ip6 / IPv6ExtHdrHopByHop() / udp
            elif t.ext_header == "dest":
                packet = packet / ip6 / IPv6ExtHdrDestOpt() / udp
            else:
                packet = packet / ip6 / udp
    data = bytes(packet / Raw(bytes(payload)))
    if t.kind == "ipv4" and t.ihl != (data[14 + 4 * len(t.tags)] & 0xF):
        raise AssertionError("IPv4 header length not as asked")
    if pad and len(data) < MIN_FRAME:
        data += bytes(MIN_FRAME - len(data))
    return data


def frame_for(msg, transport=Transport(), pad=True):
    return build_frame(msg.encode(), transport, msg.msg_type, pad)


# Parser model


@dataclass
class Descriptor:
    """What the parser hands the engine for one accepted frame (ptp_msg_t)."""

    msg: PtpMsg
    sof: Ts | None
    sof_epoch: int
    sof_ok: bool


# Parser outcomes, named as their counters
ACCEPTED = "descriptor"
MAC_ERROR = "CNT_MAC_ERR"
NON_PTP = "CNT_NON_PTP"
FRAGMENT = "CNT_FRAGMENT"
IPV6_EXT = "CNT_IPV6_EXT"
TRUNCATED = "CNT_TRUNCATED"
BAD_VERSION = "CNT_VERSION"
BAD_NS = "CNT_BAD_NS"
CLASS_ANNOUNCE = "CNT_ANNOUNCE"
CLASS_SIGNALING = "CNT_SIGNALING"
CLASS_MANAGEMENT = "CNT_MANAGEMENT"
CLASS_PDELAY = "CNT_PDELAY"
CLASS_OTHER = "CNT_OTHER_TYPE"
DESCRIPTOR_COUNTERS = {SYNC: "CNT_SYNC", FOLLOW_UP: "CNT_FOLLOW_UP", DELAY_RESP: "CNT_DELAY_RESP",
                       PDELAY_REQ: "CNT_PDELAY", PDELAY_RESP: "CNT_PDELAY", PDELAY_RESP_FU: "CNT_PDELAY"}
PARSE_COUNTERS = ("CNT_FRAMES", "CNT_SYNC", "CNT_FOLLOW_UP", "CNT_DELAY_RESP", "CNT_MAC_ERR", "CNT_TRUNCATED",
                  "CNT_VERSION", "CNT_BAD_NS", "CNT_FRAGMENT", "CNT_IPV6_EXT", "CNT_NON_PTP", "CNT_ANNOUNCE",
                  "CNT_SIGNALING", "CNT_MANAGEMENT", "CNT_PDELAY", "CNT_OTHER_TYPE")
# register offsets from the group base, in the order above
PARSE_COUNTER_OFFSETS = {name: 0x04 + 4 * index for index, name in enumerate(PARSE_COUNTERS)}
# cycles from a frame's last beat to its descriptor pulse and to its count in the counters
PARSE_MSG_DELAY = 4
PARSE_COUNT_DELAY = 5
# the timing receive unit's SOF report comes this many cycles after the first beat
SOF_INFO_DELAY = 3

IPV6_EXT_HEADERS = {0, 43, 44, 50, 51, 60, 135, 139, 140, 253, 254}
IP_PROTO_UDP = 17
ENGINE_TYPES = {SYNC, FOLLOW_UP, DELAY_RESP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU}
REQ_PORT_TYPES = {DELAY_RESP, PDELAY_RESP, PDELAY_RESP_FU}


@dataclass
class ParseResult:
    outcome: str
    header_offset: int | None = None
    descriptor: Descriptor | None = None

    @property
    def counter(self):
        if self.descriptor is not None:
            return DESCRIPTOR_COUNTERS[self.descriptor.msg.msg_type]
        return self.outcome


def _field(data, pos, size):
    """Bytes pos..pos+size-1 as a big-endian number, with missing bytes read as zero."""
    chunk = bytes(data[pos:pos + size])
    return int.from_bytes(chunk.ljust(size, b"\0"), "big")


def _locate(data, enables):
    """(outcome or None, offset H of the PTP header) by the format walk of the parser."""
    size = len(data)
    tags = 0
    if _field(data, 12, 2) in (TPID_CTAG, TPID_STAG):
        tags = 1
        if _field(data, 16, 2) in (TPID_CTAG, TPID_STAG):
            tags = 2
    ethertype = _field(data, 12 + 4 * tags, 2)
    start = 14 + 4 * tags
    if ethertype == ETH_PTP:
        kind, offset = "l2", start
    elif ethertype == ETH_IPV4 and _field(data, start, 1) >> 4 == 4 and _field(data, start, 1) & 0xF >= 5:
        ihl = _field(data, start, 1) & 0xF
        if _field(data, start + 9, 1) != IP_PROTO_UDP:
            return NON_PTP, None
        fragment = _field(data, start + 6, 1) & 0x20 or _field(data, start + 6, 2) & 0x1FFF
        if fragment:
            return (FRAGMENT if size >= start + 20 else NON_PTP), None
        kind, udp = "ipv4", start + 4 * ihl
        if _field(data, udp + 2, 2) not in (UDP_EVENT, UDP_GENERAL):
            return NON_PTP, None
        offset = udp + 8
    elif ethertype == ETH_IPV6 and _field(data, start, 1) >> 4 == 6:
        next_header = _field(data, start + 6, 1)
        if next_header in IPV6_EXT_HEADERS:
            return (IPV6_EXT if size >= start + 40 else NON_PTP), None
        if next_header != IP_PROTO_UDP:
            return NON_PTP, None
        kind, udp = "ipv6", start + 40
        if _field(data, udp + 2, 2) not in (UDP_EVENT, UDP_GENERAL):
            return NON_PTP, None
        offset = udp + 8
    else:
        return NON_PTP, None
    if size < offset:
        return NON_PTP, None
    if not enables.get(kind, True):
        return NON_PTP, None
    return None, offset


def type_class(msg_type):
    if msg_type in ENGINE_TYPES:
        return None
    if msg_type == ANNOUNCE:
        return CLASS_ANNOUNCE
    if msg_type == SIGNALING:
        return CLASS_SIGNALING
    if msg_type == MANAGEMENT:
        return CLASS_MANAGEMENT
    return CLASS_OTHER


def parse_frame(data, mac_err=False, sof=None, sof_epoch=0, sof_ok=True, enables=None):
    """The parser's outcome for one frame (its bytes as the stream delivered them, padding included)."""
    data = bytes(data)
    if mac_err:
        return ParseResult(MAC_ERROR)
    outcome, offset = _locate(data, enables or {})
    if outcome is not None:
        return ParseResult(outcome, offset)
    avail = len(data) - offset
    if avail < HEADER_LEN:
        return ParseResult(TRUNCATED, offset)
    message = data[offset:]
    msg_type = message[OFF_TYPE] & 0xF
    if message[OFF_VERSION] & 0xF != 2:
        return ParseResult(BAD_VERSION, offset)
    cls = type_class(msg_type)
    if cls is not None:
        return ParseResult(cls, offset)
    length = int.from_bytes(message[OFF_LENGTH:OFF_LENGTH + 2], "big")
    if length < BODY_LEN[msg_type] or avail < length:
        return ParseResult(TRUNCATED, offset)
    msg = decode(message[:BODY_LEN[msg_type]])
    # nothing uses a Pdelay_Req's originTimestamp, which 802.1AS peers send as reserved bytes
    if msg.body_ns >= NS_PER_SEC and msg_type != PDELAY_REQ:
        return ParseResult(BAD_NS, offset)
    if msg.msg_type not in REQ_PORT_TYPES:
        msg.req_port = 0
    return ParseResult(ACCEPTED, offset, Descriptor(msg, sof, sof_epoch, sof_ok))


class ParserModel:
    """The parser's counters."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.counts = dict.fromkeys(PARSE_COUNTERS, 0)
        self.results = []

    def frame(self, data, mac_err=False, sof=None, sof_epoch=0, sof_ok=True, enables=None):
        result = parse_frame(data, mac_err, sof, sof_epoch, sof_ok, enables)
        self.counts["CNT_FRAMES"] = (self.counts["CNT_FRAMES"] + 1) & 0xFFFF_FFFF
        self.counts[result.counter] = (self.counts[result.counter] + 1) & 0xFFFF_FFFF
        self.results.append(result)
        return result


# Engine model

SEC_MOD = 1 << 48
ONE_SEC = IVAL_PER_SEC
LFSR_RESET = 0x1F2E3D4C
LFSR_TAPS = 0x80200003
# engine timing with an empty queue, from the descriptor pulse in cycle m
DECIDE_DELAY = 3
MEAS_DELAY = 13
DECIDE_SPACING = 2

# Engine counters in register order (index i at 0x840 + 4i)
ENGINE_COUNTERS = ("SYNC", "FOLLOW_UP", "DELAY_RESP", "MEAS", "COARSE", "DREQ", "DREQ_LOST", "DREQ_ABANDONED",
                   "DOMAIN", "MASTER", "DUPLICATE", "STALE", "SOF_BAD", "FUP_NO_SYNC", "SYNC_NO_FUP",
                   "RESP_PORT", "RESP_UNKNOWN", "EPOCH_SYNC", "EPOCH_DELAY", "RANGE")

REQ_IDLE, REQ_ASKED, REQ_SENT, REQ_TIMED = 0, 1, 2, 3


@dataclass
class Measurement:
    """One measurement to the servo (ptp_meas_t), with the times it was made of (t3, t4 None when it carries
    no exchange)."""

    coarse: bool
    ms: int
    sm: int
    sm_fresh: bool
    seq_id: int
    sm_seq_id: int
    log_interval: int
    epoch: int
    coarse_sec: int = 0
    coarse_ns: int = 0
    coarse_subns: int = 0
    t1: Ts | None = None
    t2: Ts | None = None
    t3: Ts | None = None
    t4: Ts | None = None
    cycle: int | None = None  # cycle of o_meas_valid


def normalized(units):
    """A signed interval as (sec signed, ns 0..10^9-1, subns 0..2^16-1)."""
    sec, rest = divmod(units, IVAL_PER_SEC)
    ns, subns = divmod(rest, 1 << SUBNS_BITS)
    return sec, ns, subns


def ts_add(ts, ival):
    """lh_ts_add: (result or None on a range error)."""
    if abs(ival) >= ONE_SEC or ts.ns >= NS_PER_SEC:
        return None
    units = ts.units() + ival
    if units < 0:
        return None
    sec, rest = divmod(units, IVAL_PER_SEC)
    ns, subns = divmod(rest, 1 << SUBNS_BITS)
    return Ts(sec % SEC_MOD, ns, subns)


def ts_sub(a, b):
    """lh_ts_sub: a - b, or None when the seconds differ by more than one."""
    if abs(a.sec - b.sec) > 1:
        return None
    return a.units() - b.units()


def seq_diff(a, b):
    return (a - b) & 0xFFFF


def lfsr_step(state):
    return (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)


def dreq_mask(log_interval):
    k = max(0, min(32, 28 + log_interval))
    return (1 << k) - 1


@dataclass
class EngineConfig:
    enable: bool = True
    domain: int = 0
    own_port: int = 0
    learn: bool = True
    master_port: int = 0
    dreq_every: int = 1
    dreq_timeout: int = 0
    dreq_seed: int = 0


class EngineModel:
    """Model of the end-to-end slave engine, cycle-aware where its specification gives cycles.

    The test feeds it in cycle order: ``message(desc, m, bus_epoch)`` for a parser descriptor pulsed in cycle m,
    with the bus epoch the engine holds in its decision cycle; ``tx_sent(seq, cycle)`` and
    ``tx_done(seq, t3, epoch, ok, cycle)`` for the transmitter's reports; ``restart(cycle)``;
    ``configure(cycle, changes)`` for register values that reach the engine in `cycle`. ``advance(cycle)``
    runs the Delay_Req timer, due time, timeout and request up to and including that cycle, given the
    transmitter's busy state through ``tx_busy_until`` (the last busy cycle, None while a report is awaited).
    Within one cycle a restart comes first, then a decision, then the transmitter's reports, then ``advance``.
    ``set_own_port(value, cycle)`` gives a new port identity on ``i_own_port`` from `cycle` on, and may be called
    ahead of the model. ``requests`` lists the predicted request cycles, ``measurements`` the measurements,
    ``counts`` the counters by register name, and ``status`` the last-measurement group.
    """

    def __init__(self, cfg=None):
        self.cfg = cfg or EngineConfig()
        self.counts = dict.fromkeys(ENGINE_COUNTERS, 0)
        self.measurements = []
        self.requests = []
        self.last = None
        self.lfsr = LFSR_RESET
        self.log = []
        self.tx_busy_until = -1  # last cycle the transmitter is busy, None while a report is awaited
        self.own_ports = [(-(1 << 62), self.cfg.own_port)]  # (first cycle, identity) on i_own_port
        self.timeout_from = 0  # first cycle of the timeout value in force
        self._clear(reload=False)

    def _clear(self, reload=True):
        self.master = None
        self.pending = None
        self.last_seq = {}
        self.sync_count = 0
        self.timer_at = None  # due cycle of the armed timer
        self.due = False
        self.due_cycle = None
        self.req_state = REQ_IDLE
        self.req = None  # dict(cycle, trigger, seq, t3, epoch, port)
        self.req_ended = None  # (last cycle outstanding, stored identity) of the request that ended last
        self.exch_pending = None
        self.exch_current = None
        self.last_decide = None
        self.cleared_at = None
        if reload:
            self.lfsr = self.cfg.dreq_seed or LFSR_RESET

    def reset(self):
        self.__init__(self.cfg)

    def set_own_port(self, value, cycle):
        self.own_ports = [entry for entry in self.own_ports if entry[0] < cycle] + [(cycle, value)]

    def own_port_at(self, cycle):
        value = self.own_ports[0][1]
        for start, port in self.own_ports:
            if start > cycle:
                break
            value = port
        return value

    def _end_request(self, cycle):
        """The outstanding request ends in `cycle`, in which it still counts as outstanding."""
        if self.req is not None:
            self.req_ended = (cycle, self.req["port"])
        self.req_state = REQ_IDLE
        self.req = None

    def compare_port(self, cycle):
        """The identity step 3 compares a Delay_Resp with in compare cycle `cycle`, once every event up to that
        cycle is known. A request made in `cycle` stored the identity of that cycle, so it serves either way."""
        if self.req is not None:
            return self.req["port"]
        if self.req_ended is not None and self.req_ended[0] >= cycle:
            return self.req_ended[1]
        return self.own_port_at(cycle)

    def restart(self, cycle):
        """Restart pulse (or enable low) in `cycle`: the clear wins over everything else of that cycle, and no
        measurement comes out after it."""
        self.advance(cycle - 1)
        self._end_request(cycle)
        self._clear()
        self.cleared_at = cycle
        self.measurements = [meas for meas in self.measurements if meas.cycle <= cycle]

    def configure(self, cycle, changes):
        """Register values that reach the engine's configuration in `cycle`. Enabling starts the engine as a
        restart does."""
        self.advance(cycle - 1)
        for key, value in changes.items():
            if key == "enable" and value and not self.cfg.enable:
                self.restart(cycle)
            if key == "own_port":
                self.set_own_port(value, cycle)
            setattr(self.cfg, key, value)
            if key == "dreq_timeout":
                self.timeout_from = cycle

    def count(self, name):
        self.counts[name] = (self.counts[name] + 1) & 0xFFFF_FFFF

    @property
    def master_known(self):
        return (not self.cfg.learn) or self.master is not None

    @property
    def master_in_use(self):
        return self.cfg.master_port if not self.cfg.learn else (self.master or 0)

    # Timer, due time, timeout and requests
    def advance(self, cycle):
        while True:
            events = []
            if self.timer_at is not None:
                events.append((self.timer_at, 0))
            timeout = self._timeout_cycle()
            if timeout is not None:
                events.append((timeout, 1))
            if self.due:
                request = self._request_cycle()
                if request is not None:
                    events.append((request, 2))
            events = [e for e in events if e[0] <= cycle]
            if not events:
                return
            at, kind = min(events)
            if kind == 0:
                self.timer_at = None
                self._lose(at)
                if not self.due:
                    self.due = True
                    self.due_cycle = at
            elif kind == 1:
                self._lose(at)
            else:
                self._make_request(at)

    def _lose(self, at):
        if self.req_state != REQ_IDLE:
            self.count("DREQ_LOST")
            self.log.append((at, "lost", self.req))
            self._end_request(at)

    def _timeout_cycle(self):
        """The cycle in which the outstanding request reaches the timeout in force, None without one. A value
        that reaches the engine at or below the request's age ends it in that cycle."""
        if self.req_state == REQ_IDLE or not self.cfg.dreq_timeout:
            return None
        return max(self.req["cycle"] + self.cfg.dreq_timeout, self.timeout_from)

    def _request_cycle(self):
        """First cycle after the due time with the transmitter not busy, None while that is not known."""
        if self.tx_busy_until is None:
            return None
        return max(self.due_cycle + 1, self.tx_busy_until + 1)

    def _make_request(self, at):
        self.due = False
        self.count("DREQ")
        self.req_state = REQ_ASKED
        self.req = dict(cycle=at, trigger=self.last_seq.get(SYNC, 0), seq=None, t3=None, epoch=None,
                        port=self.own_port_at(at))
        self.requests.append(at)
        self.tx_busy_until = None

    def tx_sent(self, seq, cycle):
        self.advance(cycle - 1)
        if self.req_state == REQ_ASKED and (self.cleared_at is None or self.req["cycle"] >= self.cleared_at):
            self.req_state = REQ_SENT
            self.req["seq"] = seq

    def tx_done(self, seq, t3, epoch, ok, cycle, free_from=None):
        """The transmitter's report in `cycle`; it is not busy from `free_from` (default cycle + 1)."""
        self.advance(cycle - 1)
        self.tx_busy_until = (cycle if free_from is None else free_from - 1)
        if self.req_state == REQ_SENT and self.req["seq"] == seq:
            if ok:
                self.req_state = REQ_TIMED
                self.req["t3"], self.req["epoch"] = t3, epoch
            else:
                self.count("DREQ_ABANDONED")
                self.log.append((cycle, "abandoned", self.req))
                self._end_request(cycle)

    # Messages
    def decide_cycle(self, m):
        d = m + DECIDE_DELAY
        if self.last_decide is not None:
            d = max(d, self.last_decide + DECIDE_SPACING)
        return d

    def message(self, desc, m, bus_epoch=None):
        """A descriptor pulsed in cycle m. Returns (outcome counter, measurement or None). The peer delay messages
        belong to the peer delay unit (PdelayModel) and leave this model alone."""
        if not self.cfg.enable or desc.msg.msg_type in PDELAY_TYPES:
            return None, None
        d = self.decide_cycle(m)
        self.advance(d - 1)
        self.last_decide = d
        if self.cleared_at is not None and m <= self.cleared_at <= d:
            # in the queue or being decided at a restart: dropped without a count
            return None, None
        outcome, meas = self._decide(desc, d, bus_epoch)
        self.log.append((d, outcome, desc.msg.msg_type, desc.msg.seq_id))
        return outcome, meas

    def _seq_bad(self, msg):
        last = self.last_seq.get(msg.msg_type)
        if last is None:
            return None
        diff = seq_diff(msg.seq_id, last)
        if diff == 0:
            return "DUPLICATE"
        if diff >= 0x8000:
            return "STALE"
        return None

    def _decide(self, desc, d, bus_epoch):
        msg = desc.msg
        if msg.msg_type not in (SYNC, FOLLOW_UP, DELAY_RESP):
            raise ValueError(f"message type {msg.msg_type} never reaches the end-to-end engine")
        if msg.domain != self.cfg.domain:
            self.count("DOMAIN")
            return "DOMAIN", None
        if msg.msg_type == SYNC and self.cfg.learn and self.master is None:
            self.master = msg.src_port
        elif not self.master_known or msg.src_port != self.master_in_use:
            self.count("MASTER")
            return "MASTER", None
        if msg.msg_type == SYNC:
            if not desc.sof_ok:
                self.count("SOF_BAD")
                return "SOF_BAD", None
            bad = self._seq_bad(msg)
            if bad:
                self.count(bad)
                return bad, None
            self.count("SYNC")
            self.last_seq[SYNC] = msg.seq_id
            if self.pending is not None:
                self.count("SYNC_NO_FUP")
                self.pending = None
            self._schedule(msg, d)
            if msg.two_step:
                self.pending = desc
                return "SYNC", None
            sum_corr = msg.correction
            return "SYNC", self._measure(desc, msg.body_sec, msg.body_ns, sum_corr, d, bus_epoch)
        if msg.msg_type == FOLLOW_UP:
            bad = self._seq_bad(msg)
            if bad:
                self.count(bad)
                return bad, None
            pending = self.pending
            if pending is None or pending.msg.seq_id != msg.seq_id or pending.msg.src_port != msg.src_port:
                self.count("FUP_NO_SYNC")
                return "FUP_NO_SYNC", None
            self.count("FOLLOW_UP")
            self.last_seq[FOLLOW_UP] = msg.seq_id
            self.pending = None
            sum_corr = pending.msg.correction + msg.correction
            return "FOLLOW_UP", self._measure(pending, msg.body_sec, msg.body_ns, sum_corr, d, bus_epoch)
        # Delay_Resp, against the identity of the compare cycle, the one before the decision
        if msg.req_port != self.compare_port(d - 1):
            self.count("RESP_PORT")
            return "RESP_PORT", None
        bad = self._seq_bad(msg)
        if bad:
            self.count(bad)
            return bad, None
        if self.req_state != REQ_TIMED or self.req["seq"] != msg.seq_id:
            self.count("RESP_UNKNOWN")
            return "RESP_UNKNOWN", None
        self.count("DELAY_RESP")
        self.last_seq[DELAY_RESP] = msg.seq_id
        req = self.req
        self._end_request(d)
        t4 = self._time(msg.body_sec, msg.body_ns, -msg.correction)
        sm = None if t4 is None else ts_sub(t4, req["t3"])
        if sm is None:
            self.count("RANGE")
            return "DELAY_RESP", None
        self.exch_pending = dict(sm=sm, t3=req["t3"], t4=t4, epoch=req["epoch"], trigger=req["trigger"])
        return "DELAY_RESP", None

    def _schedule(self, msg, d):
        self.sync_count += 1
        if self.cfg.dreq_every == 0 or self.sync_count < self.cfg.dreq_every:
            return
        self.sync_count = 0
        if self.timer_at is not None:
            return
        delay = self.lfsr & dreq_mask(msg.log_interval)
        self.lfsr = lfsr_step(self.lfsr)
        self.timer_at = d + 1 + delay

    def _time(self, sec, ns, corr):
        """body + correction sum, None on a range error (sum overflow, a second or more, before zero)."""
        if not -(1 << 63) <= corr < (1 << 63) or ns >= NS_PER_SEC:
            return None
        return ts_add(Ts(sec % SEC_MOD, ns, 0), corr)

    def _measure(self, sync_desc, sec, ns, corr, d, bus_epoch):
        t2 = sync_desc.sof
        epoch = sync_desc.sof_epoch
        msg = sync_desc.msg
        if bus_epoch is not None and bus_epoch != epoch:
            self.count("EPOCH_SYNC")
            return None
        t1 = self._time(sec, ns, corr)
        if t1 is None:
            self.count("RANGE")
            return None
        ms = ts_sub(t2, t1)
        meas = Measurement(ms is None, 0, 0, False, msg.seq_id, 0, msg.log_interval, epoch, t1=t1, t2=t2,
                           cycle=None)
        if ms is None:
            units = t2.units() - t1.units()
            meas.coarse_sec, meas.coarse_ns, meas.coarse_subns = normalized(units)
            meas.coarse_sec = wrap_signed(meas.coarse_sec, 48)
            self.count("COARSE")
        else:
            meas.ms = ms
            if self.exch_pending is not None:
                if self.exch_pending["epoch"] == epoch:
                    self.exch_current = self.exch_pending
                    meas.sm_fresh = True
                else:
                    self.count("EPOCH_DELAY")
                self.exch_pending = None
            if self.exch_current is not None:
                meas.sm = self.exch_current["sm"]
                meas.sm_seq_id = self.exch_current["trigger"]
                meas.t3, meas.t4 = self.exch_current["t3"], self.exch_current["t4"]
        self.count("MEAS")
        meas.cycle = d - DECIDE_DELAY + MEAS_DELAY
        self.measurements.append(meas)
        self.last = meas
        return meas


# Packed structs of the shared package, for probes of the nets between the units

def _unpack(value, widths):
    """Fields of a packed struct, first field in the most significant bits."""
    total = sum(width for _, width in widths)
    out = {}
    pos = total
    for name, width in widths:
        pos -= width
        out[name] = (value >> pos) & ((1 << width) - 1)
    return out


PTP_MSG_FIELDS = (("msg_type", 4), ("version", 4), ("msg_len", 16), ("domain", 8), ("flags", 16),
                  ("correction", 64), ("src_port", 80), ("seq_id", 16), ("log_interval", 8), ("body_sec", 48),
                  ("body_ns", 32), ("req_port", 80), ("sof", 96), ("sof_epoch", 4), ("sof_ok", 1))
PTP_MEAS_FIELDS = (("coarse", 1), ("ms", 64), ("sm", 64), ("sm_fresh", 1), ("seq_id", 16), ("sm_seq_id", 16),
                   ("log_interval", 8), ("epoch", 4), ("coarse_sec", 48), ("coarse_ns", 32), ("coarse_subns", 16))
DREQ_DONE_FIELDS = (("seq_id", 16), ("t3", 96), ("epoch", 4), ("ok", 1))


def unpack_msg(value):
    """ptp_msg_t as a dict, signed fields as signed ints and the SOF time as a Ts."""
    fields = _unpack(value, PTP_MSG_FIELDS)
    fields["correction"] = wrap_signed(fields["correction"], 64)
    fields["log_interval"] = wrap_signed(fields["log_interval"], 8)
    fields["sof"] = Ts.from_bits(fields["sof"])
    return fields


def expected_msg(desc):
    """The ptp_msg_t fields the parser must give for a descriptor of the model."""
    msg = desc.msg
    sof = desc.sof if desc.sof is not None else Ts(0, 0, 0)
    return dict(msg_type=msg.msg_type, version=msg.version, msg_len=msg.length, domain=msg.domain,
                flags=msg.flags, correction=msg.correction, src_port=msg.src_port, seq_id=msg.seq_id,
                log_interval=msg.log_interval, body_sec=msg.body_sec, body_ns=msg.body_ns,
                req_port=msg.req_port if msg.msg_type in REQ_PORT_TYPES else 0, sof=sof,
                sof_epoch=desc.sof_epoch if desc.sof is not None else 0, sof_ok=int(desc.sof_ok))


def unpack_meas(value):
    fields = _unpack(value, PTP_MEAS_FIELDS)
    for name, width in (("ms", 64), ("sm", 64), ("log_interval", 8), ("coarse_sec", 48)):
        fields[name] = wrap_signed(fields[name], width)
    return fields


def expected_meas(meas):
    return dict(coarse=int(meas.coarse), ms=meas.ms, sm=meas.sm, sm_fresh=int(meas.sm_fresh), seq_id=meas.seq_id,
                sm_seq_id=meas.sm_seq_id, log_interval=meas.log_interval, epoch=meas.epoch,
                coarse_sec=meas.coarse_sec, coarse_ns=meas.coarse_ns, coarse_subns=meas.coarse_subns)


def unpack_done(value):
    fields = _unpack(value, DREQ_DONE_FIELDS)
    fields["t3"] = Ts.from_bits(fields["t3"]) if (fields["t3"] >> 16) & 0xFFFF_FFFF < NS_PER_SEC else None
    return fields
