"""PTP messages, frames, the parser and engine models, and the grandmaster's time."""

from fractions import Fraction

import pytest
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether

from lh_model import ptp
from lh_model.grandmaster import Grandmaster, wire_time
from lh_model.ptp import (
    DELAY_RESP, FOLLOW_UP, SYNC, TPID_CTAG, TPID_STAG, TWO_STEP_FLAG, Descriptor, EngineConfig, EngineModel, PtpMsg,
    Transport, decode, frame_for, parse_frame, port_id,
)
from lh_model.tod import IVAL_PER_SEC, Ts

GM = port_id(0x0011_22FF_FE33_4455, 1)
OWN = port_id(0x0200_00FF_FE00_0001, 1)

TAG_SETS = [(), ((TPID_CTAG, 10, 0),), ((TPID_STAG, 11, 1),), ((TPID_STAG, 12, 2), (TPID_CTAG, 13, 3)),
            ((TPID_CTAG, 14, 4), (TPID_STAG, 15, 5)), ((TPID_CTAG, 1, 0), (TPID_CTAG, 2, 0)),
            ((TPID_STAG, 3, 0), (TPID_STAG, 4, 0))]
CARRIERS = [("l2", 5), ("ipv4", 5), ("ipv4", 6), ("ipv4", 15), ("ipv6", 5)]


def test_header_layout_matches_the_standard():
    msg = PtpMsg(DELAY_RESP, seq_id=0x1234, domain=7, src_port=GM, flags=0x0208, correction=-5, log_interval=-3,
                 body_sec=0x0102_0304_0506, body_ns=999_999_999, req_port=OWN)
    data = msg.encode()
    assert len(data) == 54
    assert data[0] == 0x09 and data[1] == 0x02
    assert data[2:4] == b"\x00\x36" and data[4] == 7
    assert data[6:8] == b"\x02\x08"
    assert data[8:16] == (-5 & (1 << 64) - 1).to_bytes(8, "big")
    assert data[20:30] == GM.to_bytes(10, "big")
    assert data[30:32] == b"\x12\x34" and data[32] == 3 and data[33] == 0xFD
    assert data[34:40] == bytes(range(1, 7)) and data[40:44] == (999_999_999).to_bytes(4, "big")
    assert data[44:54] == OWN.to_bytes(10, "big")
    back = decode(data)
    assert (back.msg_type, back.seq_id, back.domain, back.src_port, back.correction, back.log_interval) == (
        DELAY_RESP, 0x1234, 7, GM, -5, -3)
    assert (back.body_sec, back.body_ns, back.req_port, back.length, back.control) == (
        0x0102_0304_0506, 999_999_999, OWN, 54, 3)


@pytest.mark.parametrize("kind,ihl", CARRIERS)
@pytest.mark.parametrize("tags", TAG_SETS)
def test_frames_carry_the_message_where_the_parser_looks(kind, ihl, tags):
    msg = PtpMsg(SYNC, seq_id=5, src_port=GM, body_sec=3, body_ns=4)
    transport = Transport(kind, tags, ihl)
    data = frame_for(msg, transport)
    assert len(data) >= 60
    offset = transport.header_len()
    assert data[offset:offset + 44] == msg.encode()
    packet = Ether(data)
    if kind != "l2":
        assert bytes(packet[UDP].payload)[:44] == msg.encode()
        assert packet[UDP].dport == 319
    if kind == "ipv4":
        assert packet[IP].ihl == ihl
        # scapy recomputes the checksum of a rebuilt header, which must equal the one sent
        sent = packet[IP].chksum
        del packet[IP].chksum
        assert IP(bytes(packet[IP]))[IP].chksum == sent
    result = parse_frame(data, sof=Ts(1, 2, 3), sof_epoch=4)
    assert result.outcome == ptp.ACCEPTED and result.counter == "CNT_SYNC"
    assert result.header_offset == offset
    assert result.descriptor.msg.seq_id == 5 and result.descriptor.sof == Ts(1, 2, 3)


def test_general_messages_go_to_port_320():
    data = frame_for(PtpMsg(FOLLOW_UP, src_port=GM), Transport("ipv6"))
    assert Ether(data)[UDP].dport == 320
    assert Ether(data)[IPv6].nh == 17


@pytest.mark.parametrize("boundary", ptp.FIELD_BOUNDARIES)
def test_truncation_at_each_field_boundary(boundary):
    for msg_type, body in ((SYNC, 44), (DELAY_RESP, 54)):
        msg = PtpMsg(msg_type, src_port=GM, req_port=OWN)
        for transport in (Transport("l2"), Transport("ipv4", ihl=6), Transport("ipv6")):
            data = frame_for(msg, transport, pad=False)
            cut = data[:transport.header_len() + boundary]
            outcome = parse_frame(cut).outcome
            if boundary < body:
                assert outcome == ptp.TRUNCATED, (msg_type, transport.kind, boundary)
            else:
                assert outcome == ptp.ACCEPTED


def test_discard_classes():
    sync = PtpMsg(SYNC, src_port=GM)
    assert parse_frame(frame_for(sync), mac_err=True).outcome == ptp.MAC_ERROR
    assert parse_frame(frame_for(PtpMsg(SYNC, version=1))).outcome == ptp.BAD_VERSION
    assert parse_frame(frame_for(PtpMsg(SYNC, body_ns=10**9))).outcome == ptp.BAD_NS
    assert parse_frame(frame_for(PtpMsg(SYNC, body_ns=10**9 - 1))).outcome == ptp.ACCEPTED
    assert parse_frame(frame_for(sync, Transport("ipv4", fragment="first"))).outcome == ptp.FRAGMENT
    assert parse_frame(frame_for(sync, Transport("ipv4", fragment="later"))).outcome == ptp.FRAGMENT
    assert parse_frame(frame_for(sync, Transport("ipv4", fragment="df"))).outcome == ptp.ACCEPTED
    assert parse_frame(frame_for(sync, Transport("ipv6", ext_header="hop"))).outcome == ptp.IPV6_EXT
    assert parse_frame(frame_for(sync, Transport("ipv4", dport=1234))).outcome == ptp.NON_PTP
    assert parse_frame(frame_for(sync, Transport("l2", ethertype=0x0806))).outcome == ptp.NON_PTP
    for msg_type, outcome in ((ptp.ANNOUNCE, ptp.CLASS_ANNOUNCE), (ptp.SIGNALING, ptp.CLASS_SIGNALING),
                              (ptp.MANAGEMENT, ptp.CLASS_MANAGEMENT)):
        assert parse_frame(frame_for(PtpMsg(msg_type))).outcome == outcome
    # a messageLength shorter than the type's body is truncated as well
    assert parse_frame(frame_for(PtpMsg(SYNC, length=40))).outcome == ptp.TRUNCATED
    assert parse_frame(frame_for(PtpMsg(SYNC, length=46))).outcome == ptp.ACCEPTED


def test_peer_delay_descriptors():
    """The three peer delay types become descriptors counted in CNT_PDELAY, at a messageLength of 54 or more."""
    for msg_type in (ptp.PDELAY_REQ, ptp.PDELAY_RESP, ptp.PDELAY_RESP_FU):
        msg = PtpMsg(msg_type, seq_id=9, src_port=GM, body_sec=5, body_ns=6, req_port=OWN)
        result = parse_frame(frame_for(msg), sof=Ts(1, 2, 3))
        assert result.outcome == ptp.ACCEPTED and result.counter == ptp.CLASS_PDELAY
        got = result.descriptor.msg
        assert (got.seq_id, got.body_sec, got.body_ns) == (9, 5, 6)
        assert got.req_port == (0 if msg_type == ptp.PDELAY_REQ else OWN)
        assert parse_frame(frame_for(PtpMsg(msg_type, length=53))).outcome == ptp.TRUNCATED
    # an untagged L2 Pdelay_Resp needs 68 bytes
    data = frame_for(PtpMsg(ptp.PDELAY_RESP))
    assert len(data) == 68 and parse_frame(data[:67]).outcome == ptp.TRUNCATED
    # the nanoseconds are checked in every type but Pdelay_Req
    assert parse_frame(frame_for(PtpMsg(ptp.PDELAY_REQ, body_ns=0xFFFF_FFFF))).outcome == ptp.ACCEPTED
    for msg_type in (ptp.PDELAY_RESP, ptp.PDELAY_RESP_FU):
        assert parse_frame(frame_for(PtpMsg(msg_type, body_ns=10**9))).outcome == ptp.BAD_NS
    # and the end-to-end engine leaves them to the peer delay unit
    engine = EngineModel(EngineConfig())
    assert engine.message(Descriptor(PtpMsg(ptp.PDELAY_RESP), Ts(1, 0, 0), 0, True), 10) == (None, None)
    assert engine.last_decide is None


def _desc(msg, t2, epoch=0, ok=True):
    return Descriptor(msg, t2, epoch, ok)


def test_parser_spec_example():
    # a Sync over IPv4 with one 0x88A8 tag and IHL 6 starts at byte 50 and makes a 94-byte frame
    transport = Transport("ipv4", ((TPID_STAG, 1, 0),), 6)
    data = frame_for(PtpMsg(SYNC, src_port=GM), transport)
    assert transport.header_len() == 50 and len(data) == 94
    assert parse_frame(data[:93]).outcome == ptp.TRUNCATED
    assert parse_frame(data[:83]).outcome == ptp.TRUNCATED
    assert parse_frame(data[:84]).outcome == ptp.TRUNCATED
    assert parse_frame(data).outcome == ptp.ACCEPTED
    # too short for its headers: not PTP, whatever the missing bytes would have said
    fragment = frame_for(PtpMsg(SYNC), Transport("ipv4", fragment="first"), pad=False)
    assert parse_frame(fragment[:38]).outcome == ptp.FRAGMENT
    assert parse_frame(fragment[:33]).outcome == ptp.NON_PTP
    assert parse_frame(frame_for(PtpMsg(SYNC), Transport("ipv4"), pad=False)[:40]).outcome == ptp.NON_PTP
    # a disabled transport is not PTP, but a fragment still counts as one
    assert parse_frame(frame_for(PtpMsg(SYNC), Transport("ipv4")), enables={"ipv4": False}).outcome == ptp.NON_PTP
    assert parse_frame(fragment, enables={"ipv4": False}).outcome == ptp.FRAGMENT
    # three tags leave an unknown ethertype
    three = Transport("l2", ((TPID_CTAG, 1, 0), (TPID_CTAG, 2, 0), (TPID_CTAG, 3, 0)))
    assert parse_frame(frame_for(PtpMsg(SYNC), three)).outcome == ptp.NON_PTP
    # the class of an ignored type counts whatever the length, once the header is whole
    announce = frame_for(PtpMsg(ptp.ANNOUNCE), pad=False)
    assert parse_frame(announce[:14 + 34]).outcome == ptp.CLASS_ANNOUNCE
    assert parse_frame(announce[:14 + 33]).outcome == ptp.TRUNCATED
    assert parse_frame(frame_for(PtpMsg(ptp.DELAY_REQ))).outcome == ptp.CLASS_OTHER
    model = ptp.ParserModel()
    model.frame(data)
    model.frame(data, mac_err=True)
    assert model.counts["CNT_FRAMES"] == 2 and model.counts["CNT_SYNC"] == 1 and model.counts["CNT_MAC_ERR"] == 1


def test_lfsr_follows_the_spec_example():
    assert ptp.LFSR_RESET & ptp.dreq_mask(-16) == 0xD4C
    state = ptp.lfsr_step(ptp.LFSR_RESET)
    assert state == 0x0F971EA6 and state & 0xFFF == 0xEA6
    assert ptp.dreq_mask(-4) == (1 << 24) - 1 and ptp.dreq_mask(10) == (1 << 32) - 1 and ptp.dreq_mask(-30) == 0


def test_coarse_examples_of_the_spec():
    engine = EngineModel(EngineConfig(own_port=OWN))
    for t2, (sec, ns, sub), expected in ((Ts(100, 0, 0), (50, 250_000_000, 0x8000), (49, 749_999_999, 0x8000)),
                                         (Ts(5, 0, 0), (10, 1, 0), (-6, 999_999_999, 0))):
        seq = len(engine.measurements) + 1
        msg = PtpMsg(SYNC, seq_id=seq, src_port=GM, correction=sub, body_sec=sec, body_ns=ns)
        _, meas = engine.message(_desc(msg, t2), 100 * seq, 0)
        assert meas.coarse and (meas.coarse_sec, meas.coarse_ns, meas.coarse_subns) == expected
        assert meas.ms == 0 and meas.sm == 0
    assert engine.counts["COARSE"] == 2 and engine.counts["MEAS"] == 2


def test_engine_pairs_two_step_and_one_step():
    engine = EngineModel(EngineConfig(domain=0, own_port=OWN, learn=True, dreq_every=0))
    t2 = Ts(10, 500, 7)
    sync = PtpMsg(SYNC, seq_id=1, src_port=GM, flags=TWO_STEP_FLAG, correction=100, body_sec=9, body_ns=5)
    assert engine.message(_desc(sync, t2), 10, 0) == ("SYNC", None)
    fu = PtpMsg(FOLLOW_UP, seq_id=1, src_port=GM, correction=-30, body_sec=10, body_ns=400)
    outcome, meas = engine.message(_desc(fu, None), 100, 0)
    assert outcome == "FOLLOW_UP"
    assert meas.t1 == Ts(10, 400, 70) and meas.ms == t2 - Ts(10, 400, 70)
    assert not meas.coarse and meas.seq_id == 1 and meas.cycle == 113
    one = PtpMsg(SYNC, seq_id=2, src_port=GM, correction=1 << 16, body_sec=10, body_ns=10_000)
    _, meas = engine.message(_desc(one, Ts(10, 20_000, 0)), 200, 0)
    assert meas.ms == (20_000 - 10_001) << 16
    assert engine.message(_desc(PtpMsg(SYNC, seq_id=3, src_port=OWN), t2), 300, 0)[0] == "MASTER"
    assert engine.message(_desc(one, t2), 400, 0)[0] == "DUPLICATE"
    assert engine.message(_desc(PtpMsg(SYNC, seq_id=0x8002, src_port=GM), t2), 500, 0)[0] == "STALE"
    assert engine.message(_desc(PtpMsg(SYNC, seq_id=3, domain=1, src_port=GM), t2), 600, 0)[0] == "DOMAIN"
    assert engine.message(_desc(PtpMsg(SYNC, seq_id=3, src_port=GM), t2, ok=False), 700, 0)[0] == "SOF_BAD"
    with pytest.raises(ValueError):
        engine.message(_desc(PtpMsg(ptp.ANNOUNCE, src_port=GM), None), 800, 0)


def test_engine_delay_exchange_and_schedule():
    engine = EngineModel(EngineConfig(own_port=OWN, learn=False, master_port=GM, dreq_every=1))
    sync = PtpMsg(SYNC, seq_id=9, src_port=GM, log_interval=-16, body_sec=3, body_ns=0)
    engine.message(_desc(sync, Ts(3, 10, 0)), 100, 0)
    # decided in 103, due in 104 + 0xD4C, requested one cycle later
    engine.advance(104 + 0xD4C)
    assert engine.requests == [] and engine.due
    engine.advance(105 + 0xD4C)
    assert engine.requests == [105 + 0xD4C] and engine.counts["DREQ"] == 1
    q = engine.requests[0]
    engine.tx_sent(44, q + 1)
    engine.tx_done(44, Ts(3, 1000, 0), 0, True, q + 20)
    resp = PtpMsg(DELAY_RESP, seq_id=44, src_port=GM, req_port=port_id(1, 1), body_sec=3, body_ns=2000)
    assert engine.message(_desc(resp, None), q + 100, 0)[0] == "RESP_PORT"
    resp.req_port = OWN
    resp.correction = 5 << 16
    assert engine.message(_desc(resp, None), q + 110, 0)[0] == "DELAY_RESP"
    assert engine.message(_desc(resp, None), q + 120, 0)[0] == "DUPLICATE"
    _, meas = engine.message(_desc(PtpMsg(SYNC, seq_id=10, src_port=GM, log_interval=-16, body_sec=3), Ts(3, 50, 0)),
                             q + 200, 0)
    assert meas.sm_fresh and meas.sm == (2000 - 5 - 1000) << 16 and meas.sm_seq_id == 9
    assert meas.t3 == Ts(3, 1000, 0) and meas.t4 == Ts(3, 1995, 0)
    _, meas = engine.message(_desc(PtpMsg(SYNC, seq_id=11, src_port=GM, log_interval=-16, body_sec=3), Ts(3, 60, 0)),
                             q + 300, 0)
    assert not meas.sm_fresh and meas.sm == (2000 - 5 - 1000) << 16
    # the timer armed by Sync 10 is due at its decision + 1 + 0xEA6
    engine.advance(q + 203 + 1 + 0xEA6 + 1)
    assert engine.requests[-1] == q + 203 + 2 + 0xEA6


def test_engine_expiry_at_the_next_due_time():
    engine = EngineModel(EngineConfig(own_port=OWN, dreq_every=1))
    for index in range(3):
        m = 10_000 * index
        engine.message(_desc(PtpMsg(SYNC, seq_id=index, src_port=GM, log_interval=-20), Ts(0, m, 0)), m, 0)
        engine.advance(m + 9_000)
        if engine.req_state == ptp.REQ_ASKED:
            engine.tx_sent(index, engine.requests[-1] + 1)
            engine.tx_done(index, Ts(0, m, 0), 0, True, engine.requests[-1] + 30)
    assert engine.counts["DREQ"] == 3 and engine.counts["DREQ_LOST"] == 2


def test_engine_epoch_and_lost_follow_up():
    engine = EngineModel(EngineConfig(own_port=OWN, dreq_every=0))
    two = dict(src_port=GM, flags=TWO_STEP_FLAG)
    engine.message(_desc(PtpMsg(SYNC, seq_id=1, **two), Ts(1, 0, 0), epoch=0), 10, 0)
    outcome, meas = engine.message(_desc(PtpMsg(FOLLOW_UP, seq_id=1, src_port=GM, body_sec=1), None), 50, 1)
    assert outcome == "FOLLOW_UP" and meas is None and engine.counts["EPOCH_SYNC"] == 1
    engine.message(_desc(PtpMsg(SYNC, seq_id=2, **two), Ts(1, 0, 0), epoch=1), 100, 1)
    engine.message(_desc(PtpMsg(SYNC, seq_id=3, **two), Ts(1, 0, 0), epoch=1), 200, 1)
    assert engine.counts["SYNC_NO_FUP"] == 1
    assert engine.message(_desc(PtpMsg(FOLLOW_UP, seq_id=2, src_port=GM), None), 300, 1)[0] == "FUP_NO_SYNC"
    assert engine.pending is not None


def test_engine_keeps_the_port_identity_of_each_request():
    new = port_id(0x0200_00FF_FE00_0001, 2)
    other = port_id(0x0200_00FF_FE00_0002, 7)
    engine = EngineModel(EngineConfig(own_port=OWN, dreq_every=1))
    fast = dict(src_port=GM, log_interval=-28)
    resp = dict(src_port=GM, body_sec=0, body_ns=500)

    def answer(seq, port, m):
        return engine.message(_desc(PtpMsg(DELAY_RESP, seq_id=seq, req_port=port, **resp), None), m, 0)[0]

    # the new identity reaches i_own_port in the cycle after the request pulse
    engine.message(_desc(PtpMsg(SYNC, seq_id=1, **fast), Ts(0, 5, 0)), 10, 0)
    engine.advance(20)
    q = engine.requests[-1]
    engine.set_own_port(new, q + 1)
    engine.tx_sent(0, q + 1)
    engine.tx_done(0, Ts(0, 9, 0), 0, True, q + 30)
    assert answer(0, new, q + 100) == "RESP_PORT"
    assert answer(0, OWN, q + 110) == "DELAY_RESP"
    # no request outstanding: the identity in force
    assert answer(1, OWN, q + 120) == "RESP_PORT"
    assert answer(1, new, q + 130) == "RESP_UNKNOWN"

    # a new identity in the request cycle itself is the one stored
    engine.message(_desc(PtpMsg(SYNC, seq_id=2, **fast), Ts(0, 5, 0)), 300, 0)
    engine.set_own_port(other, 305)
    engine.advance(310)
    assert engine.requests[-1] == 305 and engine.req["port"] == other
    engine.tx_sent(1, 306)
    engine.tx_done(1, Ts(0, 9, 0), 0, True, 330)
    assert answer(1, new, 400) == "RESP_PORT" and answer(1, other, 410) == "DELAY_RESP"
    assert engine.counts["RESP_PORT"] == 3 and engine.counts["DELAY_RESP"] == 2


def test_engine_port_identity_in_the_cycle_a_request_ends():
    engine = EngineModel(EngineConfig(own_port=OWN, dreq_every=1, dreq_timeout=100))
    new = port_id(0x0200_00FF_FE00_0001, 9)
    engine.message(_desc(PtpMsg(SYNC, seq_id=1, src_port=GM, log_interval=-28), Ts(0, 5, 0)), 10, 0)
    engine.advance(20)
    assert engine.requests == [15]
    engine.set_own_port(new, 50)
    engine.tx_sent(0, 16)
    engine.tx_done(0, Ts(0, 9, 0), 0, True, 40)
    # lost by the timeout in 115: compared in 115 with the stored identity, decided against IDLE
    msg = PtpMsg(DELAY_RESP, seq_id=0, src_port=GM, req_port=OWN, body_ns=500)
    assert engine.message(_desc(msg, None), 113, 0)[0] == "RESP_UNKNOWN"
    assert [entry[:2] for entry in engine.log if entry[1] == "lost"] == [(115, "lost")]
    # compared in 117, with no request outstanding
    assert engine.message(_desc(msg, None), 115, 0)[0] == "RESP_PORT"


class _Sig:
    def __init__(self):
        self.value = 0


class _Dut:
    def __getattr__(self, name):
        sig = _Sig()
        setattr(self, name, sig)
        return sig


def test_grandmaster_time_is_exact():
    gm = Grandmaster(_Dut(), freq_ppb=25_000.0, offset=1000 << 16)
    # at 25 ppm, 1 ms of simulation time is 1 ms + 25 ns of master time
    one_ms = 10**6 << 16
    assert gm.master_time(one_ms) - gm.master_time(0) == one_ms + (25 << 16)
    assert gm.master_time(0) == 1000 << 16
    # a lane is one byte time of 0.32 ns later
    assert wire_time(10, 1) - wire_time(10, 0) == Fraction(5_368_709, 256)
    assert wire_time(1, 0) - wire_time(0, 0) == 3 << 16
    # t1 and its corrections add up exactly
    for count in (1, 2):
        body, corrections = gm._split(123_456_789_012, count)
        assert (body << 16) + sum(corrections) == 123_456_789_012
    assert IVAL_PER_SEC == 10**9 << 16


def test_engine_timeout_abandon_and_restart():
    engine = EngineModel(EngineConfig(own_port=OWN, dreq_every=1, dreq_timeout=100))
    engine.message(_desc(PtpMsg(SYNC, seq_id=1, src_port=GM, log_interval=-28), Ts(0, 5, 0)), 10, 0)
    # k = 0: no delay, due in 14, requested in 15, lost by the timeout in 115
    engine.advance(20)
    assert engine.requests == [15]
    engine.tx_sent(0, 16)
    engine.tx_done(0, Ts(0, 9, 0), 0, True, 40)
    engine.advance(200)
    assert [entry[:2] for entry in engine.log if entry[1] == "lost"] == [(115, "lost")]
    # an abandoned request frees the transmitter only at its report
    engine.message(_desc(PtpMsg(SYNC, seq_id=2, src_port=GM, log_interval=-28), Ts(0, 5, 0)), 300, 0)
    engine.advance(305)
    assert engine.requests[-1] == 305
    engine.tx_sent(1, 306)
    engine.tx_done(1, None, None, False, 350)
    assert engine.counts["DREQ_ABANDONED"] == 1 and engine.counts["DREQ_LOST"] == 1
    # a restart drops the pending Sync and the history: the same sequenceId is taken again
    two = PtpMsg(SYNC, seq_id=3, src_port=GM, flags=TWO_STEP_FLAG, log_interval=-28)
    engine.message(_desc(two, Ts(0, 5, 0)), 400, 0)
    engine.restart(450)
    assert engine.pending is None and engine.master is None
    assert engine.message(_desc(PtpMsg(FOLLOW_UP, seq_id=3, src_port=GM), None), 500, 0)[0] == "MASTER"
    assert engine.message(_desc(two, Ts(0, 5, 0)), 600, 0)[0] == "SYNC"
    assert engine.counts["SYNC"] == 4


def test_engine_timeout_changed_under_request():
    engine = EngineModel(EngineConfig(own_port=OWN, dreq_every=1, dreq_timeout=0))
    sync = lambda seq: _desc(PtpMsg(SYNC, seq_id=seq, src_port=GM, log_interval=-28), Ts(0, 5, 0))  # noqa: E731

    def lost():
        return [entry[0] for entry in engine.log if entry[1] == "lost"]

    # lowered to 20 in cycle 65 under a request of cycle 15: lost in 65, not at 35
    engine.message(sync(1), 10, 0)
    engine.tx_sent(0, 16)
    engine.tx_done(0, Ts(0, 9, 0), 0, True, 40)
    engine.configure(65, {"dreq_timeout": 20})
    engine.advance(64)
    assert lost() == []
    engine.advance(65)
    assert lost() == [65]

    # raised to 40 in cycle 320 under a request of cycle 305 that the old value would end in 325: lost at age 40
    engine.message(sync(2), 300, 0)
    engine.advance(305)
    assert engine.requests[-1] == 305
    engine.tx_sent(1, 306)
    engine.tx_done(1, Ts(0, 9, 0), 0, True, 310)
    engine.configure(320, {"dreq_timeout": 40})
    engine.advance(400)
    assert lost() == [65, 345]

    # set to 0 under a request: no timeout
    engine.message(sync(3), 500, 0)
    engine.advance(505)
    assert engine.requests[-1] == 505
    engine.tx_sent(2, 506)
    engine.tx_done(2, Ts(0, 9, 0), 0, True, 510)
    engine.configure(512, {"dreq_timeout": 0})
    engine.advance(100_000)
    assert lost() == [65, 345] and engine.counts["DREQ_LOST"] == 2


def test_delay_resp_compared_with_the_identity_stored_at_the_request():
    engine = EngineModel(EngineConfig(own_port=OWN, learn=False, master_port=GM, dreq_every=1))
    engine.message(_desc(PtpMsg(SYNC, seq_id=1, src_port=GM, log_interval=-28, body_sec=3), Ts(3, 10, 0)), 10, 0)
    engine.advance(15)
    assert engine.requests == [15]
    engine.tx_sent(7, 16)
    engine.tx_done(7, Ts(3, 1000, 0), 0, True, 30)
    # a new identity while the request is outstanding: a response to it is counted, the one to the old is taken
    other = port_id(0x0200_00FF_FE00_0A0C, 3)
    engine.configure(40, {"own_port": other})
    resp = PtpMsg(DELAY_RESP, seq_id=7, src_port=GM, req_port=other, body_sec=3, body_ns=2000)
    assert engine.message(_desc(resp, None), 50, 0)[0] == "RESP_PORT"
    resp.req_port = OWN
    assert engine.message(_desc(resp, None), 60, 0)[0] == "DELAY_RESP"
    # with no request outstanding the compare takes the identity in force
    resp.seq_id = 8
    assert engine.message(_desc(resp, None), 70, 0)[0] == "RESP_PORT"
    resp.req_port = other
    assert engine.message(_desc(resp, None), 80, 0)[0] == "RESP_UNKNOWN"


def test_probe_structs_unpack():
    msg = PtpMsg(DELAY_RESP, seq_id=0xBEEF, domain=9, src_port=GM, flags=0x0200, correction=-(5 << 16),
                 log_interval=-7, body_sec=(1 << 47) + 3, body_ns=999_999_999, req_port=OWN, length=54)
    desc = Descriptor(msg, Ts(12, 345, 678), 5, True)
    fields = ptp.expected_msg(desc)
    value = 0
    for name, width in ptp.PTP_MSG_FIELDS:
        item = fields[name]
        if name == "sof":
            item = item.to_bits()
        value = (value << width) | (item & ((1 << width) - 1))
    assert ptp.unpack_msg(value) == fields
    meas = ptp.Measurement(True, 0, 0, False, 1, 0, -3, 2, -6, 999_999_999, 0)
    fields = ptp.expected_meas(meas)
    value = 0
    for name, width in ptp.PTP_MEAS_FIELDS:
        value = (value << width) | (fields[name] & ((1 << width) - 1))
    assert ptp.unpack_meas(value) == fields
