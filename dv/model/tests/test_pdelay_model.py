"""The peer delay model against the peer delay section: link delay, requester and responder outcomes."""

import random

import pytest

from lh_model.pdelay import (
    CLOSE_OUTCOMES, PDELAY_COUNTERS, TX_PDELAY_FUP, TX_PDELAY_REQ, TX_PDELAY_RESP, PdelayModel, answer_correction,
    interval_cycles, link_delay, turnaround_1588, turnaround_8021as,
)
from lh_model.ptp import (
    DELAY_RESP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, SYNC, TWO_STEP_FLAG, Descriptor, PtpMsg, decode, port_id,
)
from lh_model.tod import IVAL_PER_SEC, Ts

OWN = port_id(0x0200_00FF_FE00_0A0B, 3)
PEER = port_id(0x0011_22FF_FE33_4455, 1)
OTHER = port_id(0x0011_22FF_FE33_9999, 2)
DOMAIN = 5


def ts(sec, ns_, subns=0):
    return Ts(sec, ns_, subns)


def units(sec, ns_, subns=0):
    return ts(sec, ns_, subns).units()


def test_worked_example():
    t1, t2, t3, t4 = ts(10, 0), ts(20, 100), ts(20, 2100), ts(10, 2300)
    assert link_delay(t1, t2, t3, t4, 0, 1 << 14) == int(149.875 * 65536)


def test_link_delay_rounds_toward_minus_infinity_and_saturates():
    assert link_delay(0, 0, 0, 3, 0, 0) == 1
    assert link_delay(0, 0, 0, -3 + 4, 4, 0) == -2
    assert link_delay(0, 0, 0, 0, -(1 << 63), -(1 << 63)) == (1 << 63) - 1
    assert link_delay(0, 0, 0, 0, (1 << 63) - 1, (1 << 63) - 1) == -(1 << 63) + 1
    assert link_delay(0, 0, 0, 0, (1 << 63) - 1, (1 << 63) - 1 + 4) == -(1 << 63)


def test_interval_limits():
    assert interval_cycles(-16) == 4096
    assert interval_cycles(-28) == 1 and interval_cycles(-100) == 1
    assert interval_cycles(4) == 1 << 32 and interval_cycles(100) == 1 << 32


# A bench for the requester and the responder


def desc(msg, sof=None, epoch=0, ok=True):
    return Descriptor(msg, sof, epoch, ok)


class Bench:
    def __init__(self, timeout=0):
        self.model = PdelayModel(domain=DOMAIN, own_port=OWN, timeout=timeout)
        self.model.restart(0, p2p=True)
        self.seq = 100
        self.cycle = 1

    def request(self, t1=ts(10, 0), epoch=0, ok=True):
        """A due time, the take and the transmitter's report. Returns the request's sequenceId."""
        model = self.model
        self.cycle = model.next_due
        model.due(self.cycle)
        model.taken(self.cycle + 2)
        self.seq += 1
        model.sent(self.seq)
        model.done(TX_PDELAY_REQ, self.seq, t1, epoch, ok, self.cycle + 40)
        return self.seq

    def resp(self, seq=None, src=PEER, req_port=OWN, domain=DOMAIN, t2=ts(20, 100), corr=0, two_step=True,
             t4=ts(10, 2300), epoch=0, ok=True):
        msg = PtpMsg(PDELAY_RESP, seq_id=self.seq if seq is None else seq, domain=domain, src_port=src,
                     flags=TWO_STEP_FLAG if two_step else 0, correction=corr, body_sec=t2.sec, body_ns=t2.ns,
                     req_port=req_port)
        return self.model.message(desc(msg, t4, epoch, ok), self.cycle + 100)

    def fup(self, seq=None, src=PEER, req_port=OWN, domain=DOMAIN, t3=ts(20, 2100), corr=1 << 14):
        msg = PtpMsg(PDELAY_RESP_FU, seq_id=self.seq if seq is None else seq, domain=domain, src_port=src,
                     correction=corr, body_sec=t3.sec, body_ns=t3.ns, req_port=req_port)
        return self.model.message(desc(msg), self.cycle + 200)

    def close(self):
        return self.model.due(self.model.next_due)

    def counts(self, *names):
        return {name: self.model.counts[name] for name in names}


def test_two_step_exchange_gives_the_sample():
    bench = Bench()
    bench.request()
    assert bench.resp() == "RESP"
    assert bench.fup() == "FUP"
    assert bench.model.samples == []
    assert bench.close() == "SAMPLE"
    sample = bench.model.samples[0]
    assert sample.delay == int(149.875 * 65536) and sample.seq_id == bench.seq and sample.responder == PEER
    assert sample.corr == 1 << 14 and sample.t3 == ts(20, 2100)
    assert bench.counts("REQ_SENT", "RESP", "FUP", "SAMPLE") == dict(REQ_SENT=1, RESP=1, FUP=1, SAMPLE=1)


def test_one_step_exchange_takes_its_turnaround_from_the_correction():
    bench = Bench()
    bench.request()
    assert bench.resp(t2=ts(0, 0), two_step=False, corr=2000 << 16) == "RESP"
    assert bench.fup() == "FUP_NO_RESP"
    assert bench.close() == "SAMPLE"
    assert bench.model.samples[0].delay == 150 << 16


def test_one_step_exchange_shows_t2_as_t3():
    bench = Bench()
    bench.request()
    assert bench.resp(t2=ts(20, 100), two_step=False, corr=2000 << 16) == "RESP"
    assert bench.close() == "SAMPLE"
    sample = bench.model.samples[0]
    assert sample.t2 == ts(20, 100) and sample.t3 == ts(20, 100) and sample.corr == 2000 << 16
    assert sample.delay == 150 << 16


def test_response_before_t1_is_taken():
    bench = Bench()
    model = bench.model
    bench.cycle = model.next_due
    model.due(bench.cycle)
    model.taken(bench.cycle + 1)
    model.sent(77)
    bench.seq = 77
    assert bench.resp() == "RESP" and bench.fup() == "FUP"
    model.done(TX_PDELAY_REQ, 77, ts(10, 0), 0, True)
    assert bench.close() == "SAMPLE"


RESP_CASES = {
    "DOMAIN": dict(domain=DOMAIN + 1),
    "STALE": dict(seq=1),
    "REQ_PORT": dict(req_port=OTHER),
    "SOF_BAD": dict(ok=False),
}


@pytest.mark.parametrize("reason", list(RESP_CASES))
def test_response_discards(reason):
    bench = Bench()
    bench.request()
    assert bench.resp(**RESP_CASES[reason]) == reason
    assert bench.model.counts[reason] == 1 and bench.model.counts["RESP"] == 0
    # the follow-up then finds no response, and the request is lost
    assert bench.fup() == "FUP_NO_RESP"
    assert bench.close() == "LOST"


def test_stale_without_a_request_and_after_the_close():
    bench = Bench()
    assert bench.resp(seq=0) == "STALE"
    bench.request()
    bench.close()
    assert bench.resp() == "STALE" and bench.fup() == "STALE"
    assert bench.model.counts["STALE"] == 3


def test_identity_compared_is_the_one_stored_at_the_request():
    bench = Bench()
    bench.request()
    bench.model.own_port = OTHER
    assert bench.resp(req_port=OTHER) == "REQ_PORT"
    assert bench.resp(req_port=OWN) == "RESP"


def test_duplicates():
    bench = Bench()
    bench.request()
    assert bench.resp() == "RESP" and bench.resp() == "DUPLICATE"
    assert bench.fup() == "FUP" and bench.fup() == "DUPLICATE"
    assert bench.close() == "SAMPLE"
    assert bench.model.counts["DUPLICATE"] == 2


def test_second_responder_discards_both_even_after_the_first_exchange_finished():
    bench = Bench()
    bench.request()
    assert bench.resp() == "RESP" and bench.fup() == "FUP"
    assert bench.resp(src=OTHER, t2=ts(20, 150), t4=ts(10, 200_000)) == "MULTI_SEEN"
    assert bench.fup(src=OTHER) == "FUP_NO_RESP"
    assert bench.close() == "MULTI"
    assert bench.model.samples == [] and bench.model.counts["MULTI"] == 1
    # a one-step first peer too
    bench.request()
    assert bench.resp(two_step=False, corr=2000 << 16) == "RESP"
    assert bench.resp(src=OTHER) == "MULTI_SEEN"
    assert bench.close() == "MULTI"


def test_follow_up_discards():
    bench = Bench()
    bench.request()
    assert bench.fup() == "FUP_NO_RESP"
    assert bench.fup(domain=0) == "DOMAIN"
    assert bench.fup(seq=3) == "STALE"
    assert bench.fup(req_port=OTHER) == "REQ_PORT"
    bench.resp()
    assert bench.fup(src=OTHER) == "FUP_NO_RESP"
    assert bench.close() == "LOST"
    assert bench.counts("FUP_NO_RESP", "DOMAIN", "STALE", "REQ_PORT", "LOST") == dict(
        FUP_NO_RESP=2, DOMAIN=1, STALE=1, REQ_PORT=1, LOST=1)


def test_epoch_and_seconds_apart():
    bench = Bench()
    bench.request(epoch=3)
    bench.resp(epoch=4)
    bench.fup()
    assert bench.close() == "EPOCH"
    bench.request(t1=ts(10, 0))
    bench.resp(t4=ts(12, 0))
    bench.fup()
    assert bench.close() == "EPOCH"
    bench.request()
    bench.resp(t2=ts(20, 100))
    bench.fup(t3=ts(22, 100))
    assert bench.close() == "EPOCH"
    # one second apart is still a sample
    bench.request(t1=ts(10, 999_999_900))
    bench.resp(t4=ts(11, 100), t2=ts(20, 999_999_950))
    bench.fup(t3=ts(21, 50))
    assert bench.close() == "SAMPLE"
    assert bench.model.counts["EPOCH"] == 3 and bench.model.samples[0].delay == ((200 - 100) << 16) - (1 << 14) >> 1


def test_abandoned_request_closes_at_once():
    bench = Bench()
    bench.request(ok=False)
    assert bench.model.outcomes[-1][2] == "REQ_ABANDONED"
    assert bench.resp() == "STALE"
    assert bench.close() is None
    assert bench.counts("REQ_ABANDONED", "REQ_SENT", "LOST") == dict(REQ_ABANDONED=1, REQ_SENT=0, LOST=0)


def test_timeout_closes_the_request():
    bench = Bench(timeout=300)
    bench.request()
    bench.resp()
    taken = bench.cycle + 2
    bench.model.advance(taken + 299)
    assert bench.model.requester.req is not None
    bench.model.advance(taken + 300)
    assert bench.model.requester.req is None and bench.model.outcomes[-1] == (taken + 300, bench.seq, "LOST")
    assert bench.fup() == "STALE"


def test_descriptor_in_the_close_cycle_is_stale():
    bench = Bench()
    bench.request()
    msg = PtpMsg(PDELAY_RESP, seq_id=bench.seq, domain=DOMAIN, src_port=PEER, flags=TWO_STEP_FLAG, req_port=OWN)
    assert bench.model.message(desc(msg, ts(10, 2300)), bench.model.next_due) == "STALE"
    assert bench.model.outcomes[-1][2] == "LOST"


def test_every_request_has_exactly_one_outcome():
    rng = random.Random(7)
    bench = Bench(timeout=0)
    taken = 0
    for _ in range(3000):
        ok = rng.random() > 0.05
        bench.request(epoch=rng.choice((0, 0, 0, 1)), ok=ok)
        taken += 1
        for _ in range(rng.choice((0, 1, 1, 1, 2))):
            bench.resp(src=rng.choice((PEER, PEER, OTHER)), two_step=rng.random() > 0.2,
                       seq=rng.choice((None, None, None, bench.seq - 1)), epoch=rng.choice((0, 0, 0, 1)),
                       ok=rng.random() > 0.05)
        for _ in range(rng.choice((0, 1, 1, 2))):
            bench.fup(src=rng.choice((PEER, PEER, OTHER)), t3=ts(rng.choice((20, 20, 23)), 2100))
    bench.close()
    counts = bench.model.counts
    assert bench.model.outcome_total() == taken == len(bench.model.outcomes)
    assert sorted({outcome for _, _, outcome in bench.model.outcomes}) == sorted(CLOSE_OUTCOMES)
    assert len({seq for _, seq, _ in bench.model.outcomes}) == taken
    assert counts["SAMPLE"] == len(bench.model.samples)
    assert counts["REQ_SENT"] + counts["REQ_ABANDONED"] == taken


# Responder


def pdelay_req(seq, src=PEER, domain=DOMAIN, corr=0):
    return PtpMsg(PDELAY_REQ, seq_id=seq, domain=domain, src_port=src, correction=corr)


def test_responder_answers_with_both_frames():
    model = PdelayModel(domain=DOMAIN, own_port=OWN)
    model.restart(0, p2p=True)
    t2 = ts(7, 500, 0x1234)
    assert model.message(desc(pdelay_req(9, corr=-(3 << 16)), t2, 2), 10) == "RQ_ANSWER"
    resp = model.responder.pending_resp()
    assert resp == dict(seq_id=9, req_port=PEER, body_sec=7, body_ns=500, correction=0)
    assert model.responder.pending_fup() is None
    model.responder.resp_taken()
    t3 = ts(7, 2500, 0x0100)
    model.done(TX_PDELAY_RESP, 9, t3, 2, True)
    fup = model.responder.pending_fup()
    assert fup == dict(seq_id=9, req_port=PEER, body_sec=7, body_ns=2500,
                       correction=-(3 << 16) + 0x0100 - 0x1234)
    model.responder.fup_taken()
    model.done(TX_PDELAY_FUP, 9, ts(7, 3000), 2, True)
    assert not model.responder.waiting
    assert {name: model.counts[name] for name in ("RQ_ANSWER", "RESP_SENT", "FUP_SENT")} == dict(
        RQ_ANSWER=1, RESP_SENT=1, FUP_SENT=1)


def test_corrections_under_both_conventions():
    """The peer sees t3 - t2 exactly whether it adds both corrections or takes their difference (DR-28)."""
    rng = random.Random(3)
    for _ in range(2000):
        t2 = Ts.from_units(rng.randrange(0, 1 << 70))
        t3 = t2 + rng.randrange(0, 50_000 << 16)
        request_corr = rng.randrange(-(1 << 40), 1 << 40)
        resp = PtpMsg(PDELAY_RESP, body_sec=t2.sec, body_ns=t2.ns, correction=0)
        fup = PtpMsg(PDELAY_RESP_FU, body_sec=t3.sec, body_ns=t3.ns,
                     correction=answer_correction(request_corr, t2, t3))
        for msg in (resp, fup):
            msg.encode()
        assert turnaround_1588(resp, fup, request_corr) == t3 - t2
        assert turnaround_8021as(resp, fup, request_corr) == t3 - t2
        back = decode(fup.encode())
        assert back.correction == fup.correction


def test_responder_discards_and_the_third_request():
    model = PdelayModel(domain=DOMAIN, own_port=OWN)
    model.restart(0, p2p=True)
    assert model.message(desc(pdelay_req(1, domain=0), ts(1, 0))) == "DOMAIN"
    assert model.message(desc(pdelay_req(1, src=OWN), ts(1, 0))) == "RQ_LOOP"
    assert model.message(desc(pdelay_req(1), ts(1, 0), ok=False)) == "RQ_SOF_BAD"
    assert model.message(desc(pdelay_req(1), ts(1, 0))) == "RQ_ANSWER"
    assert model.message(desc(pdelay_req(2, src=OTHER), ts(1, 10))) == "RQ_ANSWER"
    assert model.message(desc(pdelay_req(3), ts(1, 20))) == "RQ_FULL"
    assert len(model.responder.waiting) == 2
    # an abandoned Pdelay_Resp gets no Follow_Up, and the next request is answered
    model.responder.resp_taken()
    model.done(TX_PDELAY_RESP, 1, None, 0, False)
    assert model.responder.pending_resp()["seq_id"] == 2 and model.responder.pending_resp()["req_port"] == OTHER
    # a t3 in another epoch than t2 gets none either
    model.responder.resp_taken()
    model.done(TX_PDELAY_RESP, 2, ts(1, 100), 1, True)
    assert not model.responder.waiting
    # an abandoned Follow_Up
    model.message(desc(pdelay_req(4), ts(2, 0)))
    model.responder.resp_taken()
    model.done(TX_PDELAY_RESP, 4, ts(2, 100), 0, True)
    model.responder.fup_taken()
    model.done(TX_PDELAY_FUP, 4, None, 0, False)
    counts = {name: model.counts[name] for name in ("DOMAIN", "RQ_LOOP", "RQ_SOF_BAD", "RQ_ANSWER", "RQ_FULL",
                                                    "RESP_SENT", "NO_FUP", "FUP_SENT", "FUP_ABANDONED")}
    assert counts == dict(DOMAIN=1, RQ_LOOP=1, RQ_SOF_BAD=1, RQ_ANSWER=3, RQ_FULL=1, RESP_SENT=2, NO_FUP=2,
                          FUP_SENT=0, FUP_ABANDONED=1)


def test_modes_and_restart():
    model = PdelayModel(domain=DOMAIN, own_port=OWN)
    # end-to-end: every peer delay message is ignored and counted, a Delay_Resp is not ours
    for msg_type in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU):
        assert model.message(desc(PtpMsg(msg_type, domain=DOMAIN), ts(1, 0))) == "E2E_IGNORED"
    assert model.message(desc(PtpMsg(DELAY_RESP, domain=DOMAIN))) is None
    assert model.message(desc(PtpMsg(SYNC, domain=DOMAIN))) is None
    assert model.next_due is None
    # the write takes effect at the restart
    model.mech = 1
    assert not model.p2p
    model.restart(500)
    assert model.p2p and model.next_due == 501
    assert model.due_cycles(501 + 3 * 4096) == [501 + n * 4096 for n in range(4)]
    assert model.message(desc(PtpMsg(DELAY_RESP, domain=DOMAIN))) == "P2P_DELAY_RESP"
    # a restart forgets the exchanges uncounted
    model.due(501)
    model.taken(503)
    model.message(desc(pdelay_req(1), ts(1, 0)))
    model.restart(900)
    assert model.requester.req is None and not model.responder.waiting and model.outcome_total() == 0
    model.hard_reset()
    assert not model.p2p and model.mech == 0 and set(model.counts.values()) == {0}
    assert len(PDELAY_COUNTERS) == 24


def test_follow_up_carries_the_requesting_port():
    msg = PtpMsg(PDELAY_RESP_FU, seq_id=3, src_port=PEER, req_port=OWN, body_sec=1, body_ns=2)
    data = msg.encode()
    assert len(data) == 54 and data[44:54] == OWN.to_bytes(10, "big")
    assert decode(data).req_port == OWN
    assert units(1, 2) == IVAL_PER_SEC + (2 << 16)
