"""Feed frames: Ethernet/IPv4/UDP datagrams carrying 32-byte market-data messages."""

import struct
from dataclasses import dataclass, field

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

MSG_BYTES = 32
MSGS_PER_WORST_FRAME = 32  # 1,024-byte payload
WORST_PAYLOAD = MSG_BYTES * MSGS_PER_WORST_FRAME
FCS_BYTES = 4
PREAMBLE_BYTES = 8
IFG_BYTES = 12
# bits per ns of a 25GbE line, so one byte takes 0.32 ns
LINE_BYTES_PER_NS = 25 / 8
MSG_MAGIC = 0x4C48


@dataclass
class Message:
    seq: int
    feed: int
    line: int
    end_off: int = 0  # last byte of the message, counted from the first byte after the SFD


@dataclass
class FeedFrame:
    data: bytes
    messages: list = field(default_factory=list)

    @property
    def wire_bytes(self):
        return len(self.data) + FCS_BYTES + PREAMBLE_BYTES + IFG_BYTES


def message_bytes(seq, feed, line):
    """One 32-byte message: magic, feed, line, sequence, then a filler derived from the sequence."""
    head = struct.pack("<HBBI", MSG_MAGIC, feed, line, seq & 0xFFFF_FFFF)
    filler = bytes(((seq * 7 + i) & 0xFF) for i in range(MSG_BYTES - len(head)))
    return head + filler


def build_frame(seqs, feed, line, port=0):
    """A feed datagram holding one message per sequence number, in order."""
    payload = b"".join(message_bytes(seq, feed, line) for seq in seqs)
    packet = (
        Ether(dst="01:00:5e:00:10:%02x" % (feed + 1), src="02:00:00:00:00:%02x" % (port + 1))
        / IP(src="10.0.%d.1" % feed, dst="239.0.16.%d" % (feed + 1), ttl=8)
        / UDP(sport=30000 + feed, dport=31000 + feed)
        / Raw(payload)
    )
    data = bytes(packet)
    return FeedFrame(data, decode_frame(data))


def decode_frame(data):
    """The feed handler's decode: every message in the frame with its end offset."""
    packet = Ether(bytes(data))
    if UDP not in packet or Raw not in packet:
        raise ValueError("not a feed datagram")
    payload = bytes(packet[UDP].payload)
    start = len(data) - len(payload)
    if bytes(data)[start:] != payload:
        raise ValueError("payload is not at the end of the frame")
    if len(payload) % MSG_BYTES:
        raise ValueError(f"payload of {len(payload)} bytes is not whole messages")
    messages = []
    for index in range(len(payload) // MSG_BYTES):
        chunk = payload[index * MSG_BYTES : (index + 1) * MSG_BYTES]
        magic, feed, line, seq = struct.unpack_from("<HBBI", chunk)
        if magic != MSG_MAGIC:
            raise ValueError(f"bad message magic {magic:#x}")
        end_off = start + (index + 1) * MSG_BYTES - 1
        messages.append(Message(seq, feed, line, end_off))
    return messages


def wire_cycles(frame, clock_ns=3.0):
    """Cycles a frame occupies on a 25GbE line, preamble and gap included."""
    return frame.wire_bytes / LINE_BYTES_PER_NS / clock_ns
