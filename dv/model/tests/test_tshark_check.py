"""The tshark decode of the transmitted frames passes good frames and names the field of a corrupted one."""

import pytest

from lh_model.grandmaster import tshark_check
from lh_model.ptp import (
    DELAY_REQ, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, TPID_CTAG, TWO_STEP_FLAG, PtpMsg, Transport, frame_for, port_id,
)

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


# Peer delay kinds

REQUESTER = port_id(0x0011_22FF_FE33_4455, 1)
CORRECTION = (3 << 16) + 0xC000


def pdelay_frame(msg_type, kind="l2"):
    fields = dict(seq_id=0x0102, domain=24, src_port=port_id(CLOCK, PORT), body_sec=ORIGIN_SEC, body_ns=ORIGIN_NS)
    expected = dict(seq=0x0102, domain=24, clock=CLOCK, port=PORT, msg_type=msg_type, transport=TRANSPORTS[kind])
    if msg_type == PDELAY_REQ:
        fields.update(log_interval=-16, body_sec=0, body_ns=0)
        expected.update(log_interval=-16, correction=0, two_step=0, pdreq_origin_sec=0, pdreq_origin_ns=0)
    else:
        fields.update(log_interval=0x7F, req_port=REQUESTER, correction=CORRECTION if msg_type == PDELAY_RESP_FU else 0,
                      flags=TWO_STEP_FLAG if msg_type == PDELAY_RESP else 0)
        stamp = "receipt" if msg_type == PDELAY_RESP else "response"
        expected.update(req_port=REQUESTER, correction=fields["correction"], two_step=int(msg_type == PDELAY_RESP),
                        **{f"{stamp}_sec": ORIGIN_SEC, f"{stamp}_ns": ORIGIN_NS})
    transport = Transport(kind=kind, dst_mac="01:80:c2:00:00:0e")
    return frame_for(PtpMsg(msg_type, **fields), transport), expected, transport.header_len()


PDELAY_KINDS = [PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU]


@pytest.mark.parametrize("kind", ["l2", "ipv4", "ipv6"])
def test_good_pdelay_frames_pass(kind, tmp_path):
    frames, expected = zip(*[pdelay_frame(msg_type, kind)[:2] for msg_type in PDELAY_KINDS])
    assert tshark_check(list(frames), list(expected), str(tmp_path / "good.pcap")) == []


# Kind, byte offset in the message, XOR value and the field that must be named
PDELAY_CORRUPTIONS = [
    (PDELAY_REQ, 0, 0x01, "ptp.v2.messagetype"),
    (PDELAY_REQ, 3, 0x01, "ptp.v2.messagelength"),
    (PDELAY_REQ, 32, 0x01, "ptp.v2.controlfield"),
    (PDELAY_REQ, 33, 0x01, "ptp.v2.logmessageperiod"),
    (PDELAY_REQ, 15, 0x01, "correctionField"),
    (PDELAY_REQ, 39, 0x01, "ptp.v2.pdrq.origintimestamp.seconds"),
    (PDELAY_RESP, 6, 0x02, "ptp.v2.flags.twostep"),
    (PDELAY_RESP, 14, 0x80, "correctionField"),
    (PDELAY_RESP, 39, 0x01, "ptp.v2.pdrs.requestreceipttimestamp.seconds"),
    (PDELAY_RESP, 43, 0x01, "ptp.v2.pdrs.requestreceipttimestamp.nanoseconds"),
    (PDELAY_RESP, 44, 0x01, "ptp.v2.pdrs.requestingportidentity"),
    (PDELAY_RESP, 53, 0x01, "ptp.v2.pdrs.requestingsourceportid"),
    (PDELAY_RESP, 33, 0x01, "ptp.v2.logmessageperiod"),
    (PDELAY_RESP_FU, 15, 0x01, "correctionField"),
    (PDELAY_RESP_FU, 12, 0x01, "correctionField"),
    (PDELAY_RESP_FU, 39, 0x01, "ptp.v2.pdfu.responseorigintimestamp.seconds"),
    (PDELAY_RESP_FU, 43, 0x01, "ptp.v2.pdfu.responseorigintimestamp.nanoseconds"),
    (PDELAY_RESP_FU, 51, 0x01, "ptp.v2.pdfu.requestingportidentity"),
    (PDELAY_RESP_FU, 52, 0x01, "ptp.v2.pdfu.requestingsourceportid"),
    (PDELAY_RESP_FU, 6, 0x02, "ptp.v2.flags.twostep"),
]


@pytest.mark.parametrize("msg_type, offset, flip, field", PDELAY_CORRUPTIONS)
def test_corrupted_pdelay_field_fails(msg_type, offset, flip, field, tmp_path):
    data, expected, start = pdelay_frame(msg_type, "ipv4")
    bad = bytearray(data)
    bad[start + offset] ^= flip
    problems = tshark_check([bytes(bad)], [expected], str(tmp_path / "bad.pcap"))
    assert any(field in problem for problem in problems), problems


def test_kind_and_requesting_port_expectations(tmp_path):
    data, expected, _ = pdelay_frame(PDELAY_RESP)
    problems = tshark_check([data], [dict(expected, msg_type=PDELAY_RESP_FU)], str(tmp_path / "kind.pcap"))
    assert any("ptp.v2.messagetype" in problem for problem in problems), problems
    data, expected, _ = pdelay_frame(PDELAY_REQ)
    problems = tshark_check([data], [dict(expected, req_port=REQUESTER)], str(tmp_path / "req.pcap"))
    assert any("no requestingPortIdentity" in problem for problem in problems), problems
    problems = tshark_check([data], [dict(expected, msg_type=0x5)], str(tmp_path / "other.pcap"))
    assert any("no checks" in problem for problem in problems), problems
