"""The grandmaster's peer side: its own answers and its check of the block's answers, outside the simulator."""

import random

import pytest

from lh_model.grandmaster import Grandmaster, PeerReqRecord, TxFrame, wire_time
from lh_model.pdelay import TX_PDELAY_FUP, TX_PDELAY_RESP, PdelayModel, answer_msg, link_delay
from lh_model.ptp import PDELAY_REQ, Descriptor, PtpMsg, Transport, decode, frame_for, port_id
from lh_model.tod import Ts

OWN = port_id(0x0200_00FF_FE00_0A0B, 3)
DOMAIN = 0


class Net:
    value = 0


class FakeDut:
    """Enough of a design handle for the grandmaster's constructor."""

    def __getattr__(self, name):
        net = Net()
        setattr(self, name, net)
        return net


def grandmaster(**kwargs):
    return Grandmaster(FakeDut(), seed=3, **kwargs)


@pytest.mark.parametrize("style", ["follow_up", "split"])
def test_two_step_answer_gives_the_block_its_exact_turnaround(style):
    """However the grandmaster splits the fractions, the block's sum of both corrections restores t3 - t2."""
    gm = grandmaster(peer_corr_style=style)
    rng = random.Random(5)
    for _ in range(500):
        req = PtpMsg(PDELAY_REQ, seq_id=rng.randrange(1 << 16), src_port=OWN, correction=rng.randrange(-999, 999))
        t2 = rng.randrange(1 << 60)
        t3 = t2 + rng.randrange(1 << 30)
        resp, fup = gm.peer_answer(req, t2, t3, gm.port, True)
        assert resp.two_step and not fup.two_step and resp.req_port == fup.req_port == OWN
        t1, t4 = 12345 << 16, (12345 << 16) + (t3 - t2) + 2 * (400 << 16) + req.correction
        delay = link_delay(t1, Ts(resp.body_sec, resp.body_ns, 0), Ts(fup.body_sec, fup.body_ns, 0), t4,
                           resp.correction, fup.correction)
        assert delay == 400 << 16


def test_one_step_answer_carries_the_turnaround():
    gm = grandmaster()
    req = PtpMsg(PDELAY_REQ, seq_id=4, src_port=OWN, correction=7)
    resp, fup = gm.peer_answer(req, 1000 << 16, (3000 << 16) + 5, gm.port, False)
    assert fup is None and not resp.two_step and resp.correction == (2000 << 16) + 5 + 7


class Answers:
    """The block's answer to one grandmaster Pdelay_Req, from the responder model, with the block's clock running
    `offset` ahead of the simulation's."""

    def __init__(self, gm, offset=0, seq=11):
        self.gm = gm
        self.offset = offset
        gm.delay_ms = gm.delay_sm = 300 << 16
        record = PeerReqRecord(seq, DOMAIN, gm.port, 0)
        record.frame = type("Rx", (), {"cycle": 1000, "lane": 5})()
        record.arrival = wire_time(1000, 5)
        record.delay_ms = gm.delay_ms
        record.t1 = gm.master_time(record.arrival) - record.delay_ms
        self.record = record
        gm.peer_reqs.append(record)
        self.model = PdelayModel(domain=DOMAIN, own_port=OWN)
        self.model.restart(0, p2p=True)
        gm.slave_stamp = self.stamp

    def stamp(self, kind, cycle, lane):
        return int(wire_time(cycle, lane)) + self.offset

    def frames(self, resp_changes=None, fup_changes=None, fup_transport=None):
        msg = PtpMsg(PDELAY_REQ, seq_id=self.record.seq, domain=DOMAIN, src_port=self.gm.port)
        t2 = Ts.from_units(self.stamp("rx", 1000, 5))
        self.model.message(Descriptor(msg, t2, 0, True), 1010)
        responder = self.model.responder
        resp = answer_msg(TX_PDELAY_RESP, responder.pending_resp(), DOMAIN, OWN)
        responder.resp_taken()
        self.model.done(TX_PDELAY_RESP, msg.seq_id, Ts.from_units(self.stamp("tx", 1200, 9)), 0, True)
        fup = answer_msg(TX_PDELAY_FUP, responder.pending_fup(), DOMAIN, OWN)
        for target, changes in ((resp, resp_changes), (fup, fup_changes)):
            for key, value in (changes or {}).items():
                setattr(target, key, value)
        transport = Transport(dst_mac="01:80:c2:00:00:0e")
        resp_frame = TxFrame(frame_for(resp, transport), 1190, 1194, [], sideband_cycle=1200, lane=9)
        fup_frame = TxFrame(frame_for(fup, fup_transport or transport), 1250, 1254, [], sideband_cycle=1260, lane=0)
        return resp_frame, fup_frame

    def check(self, **changes):
        self.built = self.frames(**changes)
        for frame in self.built:
            self.gm._on_tx_frame(frame)
        return self.gm.check_peer_answers()


def test_good_answer_passes_with_the_exact_stamps():
    gm = grandmaster(freq_ppb=50_000.0)
    answers = Answers(gm, offset=(1 << 40) + 12345)
    assert answers.check() == []
    assert answers.record.checked and abs(answers.record.link - (300 << 16)) < 1 << 16
    assert decode(answers.built[1].data[14:]).req_port == gm.port


@pytest.mark.parametrize("changes, text", [
    (dict(resp_changes=dict(correction=-0x1234)), "Pdelay_Resp correction"),
    (dict(fup_changes=dict(correction=1)), "turnaround"),
    (dict(resp_changes=dict(body_ns=1)), "bodies"),
    (dict(resp_changes=dict(req_port=OWN)), "requestingPortIdentity"),
    (dict(fup_changes=dict(domain=9)), "domain"),
    (dict(resp_changes=dict(flags=0)), "twoStepFlag"),
    (dict(fup_changes=dict(src_port=port_id(1, 1))), "identity or addresses"),
    (dict(fup_transport=Transport(dst_mac="01:1b:19:00:00:00")), "identity or addresses"),
])
def test_wrong_answers_fail(changes, text):
    gm = grandmaster()
    problems = Answers(gm, offset=77 << 16).check(**changes)
    assert any(text in problem for problem in problems), problems


def test_without_stamps_the_turnaround_is_held_to_the_wire():
    gm = grandmaster()
    answers = Answers(gm, offset=5 << 30)
    resp, fup = answers.frames()
    gm.slave_stamp = None
    gm._on_tx_frame(resp)
    gm._on_tx_frame(fup)
    assert gm.check_peer_answers() == []
    answers = Answers(gm, seq=12)
    resp, fup = answers.frames(fup_changes=dict(correction=3 << 16))
    gm.slave_stamp = None
    gm._on_tx_frame(resp)
    gm._on_tx_frame(fup)
    assert any("on the wire" in problem for problem in gm.check_peer_answers())


def test_missing_and_unexpected_answers_fail():
    gm = grandmaster()
    answers = Answers(gm)
    gm._on_tx_frame(answers.frames()[0])
    assert any("no complete answer" in problem for problem in gm.check_peer_answers())
    quiet = PeerReqRecord(40, 7, gm.port, 0, answerable=False)
    quiet.frame = type("Rx", (), {"cycle": 10, "lane": 0})()
    gm.peer_reqs.append(quiet)
    resp, _ = Answers(grandmaster(), seq=40).frames()
    gm._on_tx_frame(resp)
    assert any("should get no answer" in problem for problem in gm.check_peer_answers())
