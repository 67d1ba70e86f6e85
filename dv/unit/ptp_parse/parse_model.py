"""PTP message and frame building for the parser tests, and the parser's outcome rules as the spec gives them."""

import struct
from dataclasses import dataclass, field

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

NS_PER_SEC = 1_000_000_000

SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP = 0x0, 0x1, 0x2, 0x3
FOLLOW_UP, DELAY_RESP, PDELAY_RESP_FU = 0x8, 0x9, 0xA
ANNOUNCE, SIGNALING, MANAGEMENT = 0xB, 0xC, 0xD

TPID_CTAG, TPID_STAG = 0x8100, 0x88A8
ETH_PTP, ETH_IPV4, ETH_IPV6 = 0x88F7, 0x0800, 0x86DD
IPV6_EXT = {0, 43, 44, 50, 51, 60, 135, 139, 140, 253, 254}

# Length of each message type as built here (header plus body)
BUILD_LEN = {SYNC: 44, DELAY_REQ: 44, FOLLOW_UP: 44, DELAY_RESP: 54, PDELAY_REQ: 54, PDELAY_RESP: 54,
             PDELAY_RESP_FU: 54, ANNOUNCE: 64, SIGNALING: 44, MANAGEMENT: 48}
# Length the parser asks of a passed type
TYPE_LEN = {SYNC: 44, FOLLOW_UP: 44, DELAY_RESP: 54, PDELAY_REQ: 54, PDELAY_RESP: 54, PDELAY_RESP_FU: 54}
# Types whose descriptor carries requestingPortIdentity, and the type whose body nanoseconds go unchecked
REQ_PORT_TYPES = {DELAY_RESP, PDELAY_RESP, PDELAY_RESP_FU}
NS_UNCHECKED = {PDELAY_REQ}

# Outcomes, named as the counters
OUTCOMES = ["sync", "follow_up", "delay_resp", "mac_err", "truncated", "version", "bad_ns", "fragment",
            "ipv6_ext", "non_ptp", "announce", "signaling", "management", "pdelay", "other_type"]
DROPS = {"mac_err", "fragment", "ipv6_ext", "truncated", "version", "bad_ns"}
ACCEPT = {SYNC: "sync", FOLLOW_UP: "follow_up", DELAY_RESP: "delay_resp", PDELAY_REQ: "pdelay",
          PDELAY_RESP: "pdelay", PDELAY_RESP_FU: "pdelay"}

# Byte offsets of the PTP fields, for cuts at every field boundary
FIELD_STARTS = [0, 1, 2, 4, 5, 6, 8, 16, 20, 28, 30, 32, 33, 34, 40, 44, 54]


@dataclass
class PtpFields:
    msg_type: int = SYNC
    version: int = 2
    minor: int = 0
    sdo: int = 0
    msg_len: int | None = None
    domain: int = 0
    flags: int = 0
    correction: int = 0
    src_port: int = 0
    seq_id: int = 0
    control: int = 0
    log_interval: int = 0
    body_sec: int = 0
    body_ns: int = 0
    req_port: int = 0
    extra: bytes = b""


def ptp_bytes(f):
    """Raw PTP message. messageLength is the built length unless given."""
    body = struct.pack(">HI", f.body_sec >> 32, f.body_sec & 0xFFFF_FFFF) + struct.pack(">I", f.body_ns)
    length = BUILD_LEN.get(f.msg_type, 44)
    if f.msg_type in (DELAY_RESP, PDELAY_RESP, PDELAY_RESP_FU):
        body += f.req_port.to_bytes(10, "big")
    body = body.ljust(length - 34, b"\0") + f.extra
    msg_len = 34 + len(body) if f.msg_len is None else f.msg_len
    head = bytes([(f.sdo << 4) | f.msg_type, (f.minor << 4) | f.version]) + struct.pack(">H", msg_len)
    head += bytes([f.domain, 0]) + struct.pack(">H", f.flags) + struct.pack(">q", f.correction)
    head += bytes(4) + f.src_port.to_bytes(10, "big") + struct.pack(">H", f.seq_id)
    head += bytes([f.control, f.log_interval & 0xFF])
    assert len(head) == 34
    return head + body


def random_fields(rng, msg_type):
    return PtpFields(
        msg_type=msg_type, minor=rng.choice([0, 1]), sdo=rng.randrange(16), domain=rng.randrange(256),
        flags=rng.randrange(1 << 16), correction=rng.randrange(-(1 << 63), 1 << 63),
        src_port=rng.randrange(1 << 80), seq_id=rng.randrange(1 << 16), control=rng.randrange(256),
        log_interval=rng.randrange(-128, 128), body_sec=rng.randrange(1 << 48),
        body_ns=rng.randrange(NS_PER_SEC), req_port=rng.randrange(1 << 80))


@dataclass
class Transport:
    """How a message is carried: 'l2', 'ipv4' (with IHL) or 'ipv6', under the given TPIDs."""
    kind: str = "l2"
    tags: tuple = ()
    ihl: int = 5
    dport: int = 319


def l2_head(tags, ethertype):
    types = list(tags) + [ethertype]
    pkt = Ether(dst="01:1b:19:00:00:00", src="00:11:22:33:44:55", type=types[0])
    for index, tpid in enumerate(tags):
        layer = Dot1AD if tpid == TPID_STAG else Dot1Q
        pkt = pkt / layer(vlan=100 + index, prio=index, type=types[index + 1])
    return pkt


def ipv4_layer(ihl, **kwargs):
    from scapy.layers.inet import IPOption_NOP
    options = [IPOption_NOP()] * (4 * (ihl - 5))
    return IP(src="10.0.0.1", dst="224.0.1.129", ttl=1, options=options, **kwargs)


def frame_bytes(transport, payload):
    """Frame bytes and the PTP header offset."""
    if transport.kind == "l2":
        pkt = l2_head(transport.tags, ETH_PTP) / Raw(payload)
    elif transport.kind == "ipv4":
        pkt = l2_head(transport.tags, ETH_IPV4) / ipv4_layer(transport.ihl, proto=17) / \
            UDP(sport=319, dport=transport.dport) / Raw(payload)
    else:
        pkt = l2_head(transport.tags, ETH_IPV6) / IPv6(src="fe80::1", dst="ff02::6b", nh=17, hlim=1) / \
            UDP(sport=319, dport=transport.dport) / Raw(payload)
    data = bytes(pkt)
    return data, len(data) - len(payload)


# The parser's rules


@dataclass
class Outcome:
    name: str
    fields: dict = field(default_factory=dict)


def classify(frame, user=False, cfg=(1, 1, 1)):
    """Outcome of one frame by the spec's list. Bytes past the frame read as zero, which the rules never use."""
    size = len(frame)

    def b(pos):
        return frame[pos] if pos < size else 0

    def be(pos, count):
        return int.from_bytes(bytes(b(pos + k) for k in range(count)), "big")

    if user:
        return Outcome("mac_err")
    tags = 0
    if be(12, 2) in (TPID_CTAG, TPID_STAG):
        tags = 1
        if be(16, 2) in (TPID_CTAG, TPID_STAG):
            tags = 2
    ethertype = be(12 + 4 * tags, 2)
    l3 = 14 + 4 * tags
    kind, xport, start, need = None, None, 0, 0
    if ethertype == ETH_PTP:
        kind, xport, start = "ptp", 0, l3
        need = start
    elif ethertype == ETH_IPV4 and b(l3) >> 4 == 4 and b(l3) & 15 >= 5 and b(l3 + 9) == 17:
        xport = 1
        if b(l3 + 6) & 0x20 or ((b(l3 + 6) & 0x1F) << 8 | b(l3 + 7)):
            kind, need = "fragment", l3 + 20
        else:
            udp = l3 + 4 * (b(l3) & 15)
            start = need = udp + 8
            kind = "ptp" if be(udp + 2, 2) in (319, 320) else None
    elif ethertype == ETH_IPV6 and b(l3) >> 4 == 6:
        xport = 2
        if b(l3 + 6) == 17:
            udp = l3 + 40
            start = need = udp + 8
            kind = "ptp" if be(udp + 2, 2) in (319, 320) else None
        elif b(l3 + 6) in IPV6_EXT:
            kind, need = "ipv6_ext", l3 + 40
    if kind is None or size < need:
        return Outcome("non_ptp")
    if kind != "ptp":
        return Outcome(kind)
    if not cfg[xport]:
        return Outcome("non_ptp")
    avail = size - start
    if avail < 34:
        return Outcome("truncated")
    if b(start + 1) & 15 != 2:
        return Outcome("version")
    msg_type = b(start) & 15
    if msg_type == ANNOUNCE:
        return Outcome("announce")
    if msg_type == SIGNALING:
        return Outcome("signaling")
    if msg_type == MANAGEMENT:
        return Outcome("management")
    if msg_type not in ACCEPT:
        return Outcome("other_type")
    msg_len = be(start + 2, 2)
    if msg_len < TYPE_LEN[msg_type] or avail < msg_len:
        return Outcome("truncated")
    body_ns = be(start + 40, 4)
    if body_ns >= NS_PER_SEC and msg_type not in NS_UNCHECKED:
        return Outcome("bad_ns")
    correction = be(start + 8, 8)
    if correction >= 1 << 63:
        correction -= 1 << 64
    fields = {
        "msg_type": msg_type, "version": 2, "msg_len": msg_len, "domain": b(start + 4),
        "flags": be(start + 6, 2), "correction": correction, "src_port": be(start + 20, 10),
        "seq_id": be(start + 30, 2), "log_interval": b(start + 33) - (256 if b(start + 33) >= 128 else 0),
        "body_sec": be(start + 34, 6), "body_ns": body_ns,
        "req_port": be(start + 44, 10) if msg_type in REQ_PORT_TYPES else 0,
    }
    return Outcome(ACCEPT[msg_type], fields)


def intended_fields(f):
    """Descriptor fields of a message as it was built, without looking at its bytes."""
    return {
        "msg_type": f.msg_type, "version": f.version, "msg_len": f.msg_len if f.msg_len is not None else
        BUILD_LEN[f.msg_type] + len(f.extra), "domain": f.domain, "flags": f.flags,
        "correction": f.correction, "src_port": f.src_port, "seq_id": f.seq_id,
        "log_interval": f.log_interval, "body_sec": f.body_sec, "body_ns": f.body_ns,
        "req_port": f.req_port if f.msg_type in REQ_PORT_TYPES else 0,
    }


# Peer delay messages through scapy's own PTP layer, which has no requestingPortIdentity, so that field (or the
# Pdelay_Req's reserved bytes) follows as raw bytes
BODY_FIELDS = {PDELAY_REQ: "originTimestamp", PDELAY_RESP: "requestReceiptTimestamp",
               PDELAY_RESP_FU: "responseOriginTimestamp"}


def scapy_pdelay(f, tail=None):
    """Message bytes of a peer delay message built field by field with scapy. tail replaces bytes 44 to 53."""
    from scapy.contrib.ptp_v2 import PTP
    stamp = BODY_FIELDS[f.msg_type]
    layer = PTP(transportSpecific=f.sdo, messageType=f.msg_type, reserved1=f.minor, version=f.version,
                messageLength=BUILD_LEN[f.msg_type] + len(f.extra) if f.msg_len is None else f.msg_len,
                domainNumber=f.domain, flags=f.flags, correctionField=f.correction & (1 << 64) - 1,
                clockIdentity=f.src_port >> 16, portNumber=f.src_port & 0xFFFF, sequenceId=f.seq_id,
                controlField=f.control, logMessageInterval=f.log_interval & 0xFF,
                **{stamp + "_seconds": f.body_sec, stamp + "_nanoseconds": f.body_ns})
    if tail is None:
        tail = f.req_port.to_bytes(10, "big")
    data = bytes(layer / Raw(tail + f.extra))
    assert len(data) == 54 + len(f.extra)
    return data
