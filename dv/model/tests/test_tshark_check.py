"""The tshark decode of Delay_Req frames passes good frames and names the field of a corrupted one."""

import pytest

from lh_model.grandmaster import tshark_check
from lh_model.ptp import DELAY_REQ, TPID_CTAG, PtpMsg, Transport, frame_for, port_id

CLOCK = 0x0123_4567_89AB_CDEF
PORT = 0x1234
VID = 0x5A5
ORIGIN_SEC = 0x1234_5678_9A
ORIGIN_NS = 987_654_321
TRANSPORTS = {"l2": "L2", "ipv4": "IPv4", "ipv6": "IPv6"}


def delay_req(kind):
    msg = PtpMsg(DELAY_REQ, seq_id=0x4321, domain=24, src_port=port_id(CLOCK, PORT), log_interval=0x7F,
                 body_sec=ORIGIN_SEC, body_ns=ORIGIN_NS)
    transport = Transport(kind=kind, tags=((TPID_CTAG, VID, 3),), udp_checksum=False)
    expected = dict(seq=0x4321, domain=24, clock=CLOCK, port=PORT, transport=TRANSPORTS[kind], flags=0,
                    correction_ns=0, correction_subns=0, origin_sec=ORIGIN_SEC, origin_ns=ORIGIN_NS, vlan_id=VID)
    if kind == "ipv4":
        expected["udp_checksum"] = 0
    return frame_for(msg, transport), expected, transport.header_len()


@pytest.mark.parametrize("kind", ["l2", "ipv4", "ipv6"])
def test_good_frames_pass(kind, tmp_path):
    data, expected, _ = delay_req(kind)
    assert tshark_check([data], [expected], str(tmp_path / "good.pcap")) == []


# Byte offset in the PTP message, XOR value, and the tshark field that must then be reported. Over UDP, tshark
# does not take a version 3 message for PTP at all, which is reported too.
PTP_CORRUPTIONS = [
    (0, 0x08, "ptp.v2.messagetype"),
    (1, 0x01, "ptp.v2.versionptp|no PTP layer"),
    (3, 0x02, "ptp.v2.messagelength"),
    (4, 0x01, "ptp.v2.domainnumber"),
    (7, 0x04, "ptp.v2.flags"),
    (13, 0x01, "ptp.v2.correction.ns"),
    (15, 0x01, "ptp.v2.correction.subns"),
    (20, 0x80, "ptp.v2.clockidentity"),
    (29, 0x01, "ptp.v2.sourceportid"),
    (31, 0x01, "ptp.v2.sequenceid"),
    (32, 0x02, "ptp.v2.controlfield"),
    (33, 0x01, "ptp.v2.logmessageperiod"),
    (39, 0x01, "ptp.v2.sdr.origintimestamp.seconds"),
    (43, 0x01, "ptp.v2.sdr.origintimestamp.nanoseconds"),
]


@pytest.mark.parametrize("kind", ["l2", "ipv4"])
@pytest.mark.parametrize("offset, flip, field", PTP_CORRUPTIONS)
def test_corrupted_ptp_field_fails(kind, offset, flip, field, tmp_path):
    data, expected, start = delay_req(kind)
    bad = bytearray(data)
    bad[start + offset] ^= flip
    problems = tshark_check([bytes(bad)], [expected], str(tmp_path / "bad.pcap"))
    assert any(text in problem for text in field.split("|") for problem in problems), problems


def test_corrupted_vlan_id_fails(tmp_path):
    data, expected, _ = delay_req("l2")
    bad = bytearray(data)
    bad[15] ^= 0x01
    problems = tshark_check([bytes(bad)], [expected], str(tmp_path / "bad.pcap"))
    assert any("vlan.id" in problem for problem in problems), problems


def test_corrupted_checksums_fail(tmp_path):
    # IPv4 header checksum, then a UDP checksum over IPv4 that is not zero, then the IPv6 UDP checksum
    data, expected, start = delay_req("ipv4")
    bad = bytearray(data)
    bad[18 + 10] ^= 0x01
    problems = tshark_check([bytes(bad)], [expected], str(tmp_path / "ip.pcap"))
    assert any("IPv4 header checksum" in problem for problem in problems), problems
    bad = bytearray(data)
    bad[start - 1] ^= 0x01
    problems = tshark_check([bytes(bad)], [expected], str(tmp_path / "udp4.pcap"))
    assert any("udp.checksum" in problem for problem in problems), problems
    data, expected, start = delay_req("ipv6")
    bad = bytearray(data)
    bad[start - 1] ^= 0x01
    problems = tshark_check([bytes(bad)], [expected], str(tmp_path / "udp6.pcap"))
    assert any("UDP checksum status" in problem for problem in problems), problems


def test_wrong_transport_and_missing_frame_fail(tmp_path):
    data, expected, _ = delay_req("l2")
    problems = tshark_check([data], [dict(expected, transport="IPv4")], str(tmp_path / "kind.pcap"))
    assert any("for IPv4" in problem for problem in problems), problems
    problems = tshark_check([data], [expected, expected], str(tmp_path / "count.pcap"))
    assert problems, "a missing frame was not reported"


def test_truncated_frame_fails(tmp_path):
    data, expected, start = delay_req("l2")
    problems = tshark_check([data[:start + 20]], [expected], str(tmp_path / "short.pcap"))
    assert problems, "a truncated Delay_Req was not reported"


def test_header_fields(tmp_path):
    """The addresses, tag and IP fields, each once as sent and once with a wrong value."""
    cases = {
        "l2": dict(dst_mac=0x011B_1900_0000, src_mac=0x0200_0000_0101, vlan_pcp=3, vlan_dei=0),
        "ipv4": dict(ip_src=0xC0A8_0A01, ip_dst=0xE000_0181, ip_ttl=1, ip_dscp=0, udp_sport=319, udp_dport=319),
        "ipv6": dict(ip6_src=0xFE80 << 112 | 1, ip6_dst=0xFF02 << 112 | 0x181, ip6_hop_limit=1, ip6_dscp=0),
    }
    for kind, fields in cases.items():
        data, expected, _ = delay_req(kind)
        expected.pop("udp_checksum", None)
        assert tshark_check([data], [dict(expected, **fields)], str(tmp_path / f"{kind}.pcap")) == []
        for key, value in fields.items():
            problems = tshark_check([data], [dict(expected, **{key: value ^ 1})], str(tmp_path / f"{key}.pcap"))
            assert len(problems) == 1 and "expected" in problems[0], (key, problems)
