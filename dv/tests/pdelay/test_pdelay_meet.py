"""Peer delay at the top level where two events meet: second responders, floods, mode changes, identity writes,
missing sidebands, corrections, phase steps, restarts and resets."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from pdelay_env import (
    INTERVAL_SIM, MECH_E2E, MECH_P2P, OWN_CLOCK, OWN_PORT_NUMBER, PD, SECOND_PEER_PORT, SERVO_CTRL, TSTX, Peer,
    TxConfig, expect_true_delay, held_accesses, make_bench, restart_meeting, run_requests,
)
from test_engine import syncs

from lh_model.pdelay import turnaround_1588, turnaround_8021as
from lh_model.ptp import DELAY_REQ, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, EngineConfig, frame_for, port_id

FLOOD_PORT = port_id(0x0044_55FF_FE66_7788, 7)
FLOOD_SPACING = 10
NEW_IDENTITY = (0x5A02_00FF_FE00_F00D, 0x00A5)


async def second_responder(dut, name, first_two_step):
    """DR-23: the peer answers at once, and a second responder on the segment answers 1,500 to 2,500 cycles later,
    after the first exchange is complete and before the close. No sample may be released and each request counts
    MULTI. With the second responder gone, samples come again."""
    bench = await make_bench(dut, 90_000)
    bench.peer.two_step = first_two_step
    bench.peer.resp_delay = (30, 40)
    second = Peer(bench, port=SECOND_PEER_PORT, resp_delay=(1500, 2500))
    bench.peers.append(second)
    await run_requests(bench, 4)
    counts = dict(bench.pd.counts)
    bench.expect(counts["MULTI"] == 4 and counts["SAMPLE"] == 0, counts)
    late = [answer.frames[0].cycle - answer.sent.frame.sideband_cycle for answer in second.answers if answer.frames]
    bench.expect(late and min(late) >= 1500, f"test set-up: second responses {late} cycles after our sideband")
    bench.peers.remove(second)
    await run_requests(bench, 2)
    bench.expect(bench.pd.counts["SAMPLE"] == 2, bench.pd.counts)
    await bench.finish(name)


@cocotb.test()
async def test_second_responder_after_two_step_peer(dut):
    """DR-23 with a two-step first peer."""
    await second_responder(dut, "multi_two_step", True)


@cocotb.test()
async def test_second_responder_after_one_step_peer(dut):
    """DR-23 with a one-step first peer."""
    await second_responder(dut, "multi_one_step", False)


async def flood(bench, flooder, until):
    """A Pdelay_Req of the flooder every ten cycles, or as soon after as the peer's own frames leave room."""
    at = bench.env.cycle() + 2
    while at < until:
        record = flooder.request(at_cycle=at)
        while record.frame.cycle is None:
            await RisingEdge(bench.dut.clk)
        at = max(at + FLOOD_SPACING, record.frame.cycle + FLOOD_SPACING)


@cocotb.test()
async def test_request_flood_from_restart(dut):
    """DR-24: Pdelay_Req from another port every ten cycles, with a PTP restart in the flood. Our own Pdelay_Req
    must still be taken once in every interval from the restart on, the exchanges must reach the servo (enabled,
    SERVO_CNT_LINK), the requests found with both slots full are counted in RQ_FULL, and every answer the block
    sends is checked against the model and the wire."""
    bench = await make_bench(dut, 140_000)
    await bench.write(SERVO_CTRL, 1)
    flooder = Peer(bench, port=FLOOD_PORT)
    flooder.answering = False
    bench.peers.append(flooder)
    intervals = 5
    task = cocotb.start_soon(flood(bench, flooder, bench.env.cycle() + 600 + (intervals + 1) * INTERVAL_SIM))
    await ClockCycles(dut.clk, 600)
    await bench.restart()
    restart = bench.restarts[-1]
    await ClockCycles(dut.clk, intervals * INTERVAL_SIM + 200)
    await task
    await bench.catch_up()
    takes = [sent.request for sent in bench.frames_of(PDELAY_REQ) if sent.request > restart]
    for index in range(intervals):
        low = restart + 1 + index * INTERVAL_SIM
        inside = [cycle for cycle in takes if low <= cycle < low + INTERVAL_SIM]
        bench.expect(len(inside) == 1, f"Pdelay_Req taken in cycles {inside} of the interval from cycle {low}")
    counts = bench.pd.counts
    bench.expect(counts["RQ_FULL"] > 100 and counts["RQ_ANSWER"] > 20, counts)
    bench.expect(counts["SAMPLE"] >= intervals - 1 and bench.servo.servos[0].cnt_link >= intervals - 1,
                 f"{counts['SAMPLE']} samples, {bench.servo.servos[0].cnt_link} into the servo")
    expect_true_delay(bench)
    await bench.finish("flood")


@cocotb.test()
async def test_mechanism_write_restart_and_reset(dut):
    """DR-25: DELAY_MECH written to 1 in end-to-end mode reads 1 while DELAY_MECH_CUR stays 0 and Delay_Reqs go on
    with no Pdelay_Req. At the restart a read of DELAY_MECH_CUR in the first cycle after it reads 1 and a
    Pdelay_Req whose descriptor reaches the engine in that cycle is answered. From then on Pdelay_Reqs go out
    every interval and no Delay_Req. A hard reset returns both registers to 0: a read and a write of DELAY_MECH
    held through the reset are taken in its first cycles, and a Pdelay_Req whose first beat comes in the first
    cycle after it is counted in E2E_IGNORED."""
    bench = await make_bench(dut, 120_000, mech=MECH_E2E, two_step=True)
    gm = bench.gm
    gm.answer = True
    await syncs(bench, 3)
    await bench.write_pdelay(mech=MECH_P2P)
    written, current = await bench.check_mode("written: ")
    bench.expect((written, current) == (1, 0), f"after the write DELAY_MECH, _CUR read {(written, current)}")
    await syncs(bench, 3)
    await bench.catch_up()
    bench.expect(not bench.frames_of(PDELAY_REQ) and bench.frames_of(DELAY_REQ), "test set-up: frames before the restart")

    # the restart, its first cycle and the first due time
    peer = bench.peer
    msg = peer.request_msg()
    meeting = await restart_meeting(bench, PD["DELAY_MECH_CUR"], lambda cycle, lane: frame_for(msg, gm.transport))
    peer.track(msg, meeting.frame)
    bench.expect(meeting.data == 1, f"DELAY_MECH_CUR reads {meeting.data} in the cycle after the restart")
    await syncs(bench, 2)
    await run_requests(bench, 2)
    counts = bench.pd.counts
    bench.expect(counts["RQ_ANSWER"] == 1 and counts["E2E_IGNORED"] == 0 and counts["SAMPLE"] == 2, counts)
    first = bench.frames_of(PDELAY_REQ)[0].request
    bench.expect(first > meeting.restart and not [s for s in bench.frames_of(DELAY_REQ) if s.request > meeting.restart],
                 f"first Pdelay_Req taken in cycle {first}, restart in {meeting.restart}")
    await bench.check_pdelay("peer-to-peer: ")

    # hard reset
    gm.rx.queue.clear()
    await bench.until(lambda: gm.rx.current is None, 200, "the receive stream idle")
    held = {}

    def at_first(first_cycle):
        held["frame"] = gm.rx.send(frame_for(peer.request_msg(), gm.transport), earliest=first_cycle,
                                   label="Pdelay_Req after reset")

    first_cycle = await bench.hard_reset(6, at_first)
    read_cycle, data, write_cycle = await held_accesses(bench, PD["DELAY_MECH"], (PD["DELAY_MECH"], 1))
    bench.expect(held["frame"].cycle == first_cycle, f"test set-up: frame in cycle {held['frame'].cycle}")
    bench.expect(read_cycle <= first_cycle + 1 and write_cycle is not None and write_cycle <= first_cycle + 1,
                 f"held read taken in cycle {read_cycle} and write in {write_cycle}, reset ended in {first_cycle}")
    bench.expect(data == 0, f"DELAY_MECH reads {data} right after the hard reset")
    bench.mech_written = MECH_P2P
    bench._push(write_cycle + 2, "cfg", {"pd_mech": 1})
    written, current = await bench.check_mode("after reset: ")
    bench.expect((written, current) == (1, 0), f"after the reset and a write DELAY_MECH, _CUR read {(written, current)}")
    await bench.catch_up()
    bench.expect(bench.pd.counts["E2E_IGNORED"] == 1, bench.pd.counts)
    await bench.finish("mechanism")


async def identity_write(bench, clock, number):
    await bench.write(TSTX["CLOCK_ID_LO"], clock & 0xFFFF_FFFF)
    await bench.write(TSTX["CLOCK_ID_HI"], clock >> 32)
    await bench.write(TSTX["PORT_NUMBER"], number)
    return bench.env.csr_writes[-1].cycle


@cocotb.test()
async def test_identity_write_between_answer_frames(dut):
    """DR-26: CLOCK_ID and PORT_NUMBER written after our Pdelay_Resp is taken and before its Follow_Up, with the
    transmit sideband 250 cycles late so that the write lands in between. The Follow_Up carries the Pdelay_Resp's
    identity and domain, and the next frames carry the new one."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    await run_requests(bench, 1)
    gm.tx.sideband_delay = 250
    record = bench.peer.request(at_cycle=bench.env.cycle() + 2)
    await bench.until(lambda: bench.frames_of(PDELAY_RESP) or bench.first_beats, 2000, "our Pdelay_Resp")
    written = await identity_write(bench, *NEW_IDENTITY)
    await bench.until(lambda: record.fup is not None, 4000, "our Follow_Up")
    gm.tx.sideband_delay = (1, 4)
    resp, fup = record.resp, record.fup
    bench.expect(resp.request < written < fup.request,
                 f"test set-up: identity written in cycle {written}, Pdelay_Resp taken in {resp.request}, Follow_Up "
                 f"in {fup.request}")
    bench.expect(fup.msg.src_port == resp.msg.src_port == port_id(OWN_CLOCK, OWN_PORT_NUMBER),
                 f"Follow_Up from {fup.msg.src_port:#x}, Pdelay_Resp from {resp.msg.src_port:#x}")
    await run_requests(bench, 2)
    bench.expect(bench.frames_of(PDELAY_REQ)[-1].msg.src_port == port_id(*NEW_IDENTITY),
                 "the next Pdelay_Req does not carry the new identity")
    await bench.finish("identity_answer")


@cocotb.test()
async def test_identity_write_between_request_and_response(dut):
    """DR-26: CLOCK_ID and PORT_NUMBER written after our Pdelay_Req is taken and before its answers arrive. The
    answer addressed to the new identity counts REQ_PORT, the one addressed to the identity stored with the request
    is taken and gives the sample, and the next request carries the new identity."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer
    writes = {}

    def policy(answer):
        if len(peer.answers) == 2:
            writes["task"] = cocotb.start_soon(identity_write(bench, *NEW_IDENTITY))
            peer.answer(answer, req_port=port_id(*NEW_IDENTITY), delay=600)
            peer.answer(answer, delay=900)
        else:
            peer.answer(answer)

    peer.policy = policy
    await run_requests(bench, 4)
    written = await writes["task"]
    request = peer.answers[1].sent
    first = peer.answers[1].frames[0]
    bench.expect(request.request < written < first.last_cycle,
                 f"test set-up: identity written in cycle {written}, request in {request.request}, first answer "
                 f"ended in {first.last_cycle}")
    counts = bench.pd.counts
    bench.expect(counts["REQ_PORT"] == 2 and counts["SAMPLE"] == 4, counts)
    bench.expect(peer.answers[2].sent.msg.src_port == port_id(*NEW_IDENTITY),
                 "the next Pdelay_Req does not carry the new identity")
    expect_true_delay(bench)
    await bench.finish("identity_request")


@cocotb.test()
async def test_missing_receive_sideband(dut):
    """DR-27: a Pdelay_Resp without its receive sideband counts SOF_BAD and gives no sample (its Follow_Up finds
    no response and the request closes LOST), and a Pdelay_Req without it counts RQ_SOF_BAD and is not
    answered."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer

    def policy(answer):
        frames = peer.answer(answer)
        if len(peer.answers) in (2, 4):
            frames[0].sideband = False

    def also(index, sent):
        if index in (1, 2):
            peer.request(at_cycle=sent.frame.last_cycle + 1500, sideband=index != 1)

    peer.policy = policy
    await run_requests(bench, 5, also)
    counts = bench.pd.counts
    bench.expect(counts["SOF_BAD"] == 2 and counts["FUP_NO_RESP"] == 2 and counts["LOST"] == 2, counts)
    bench.expect(counts["RQ_SOF_BAD"] == 1 and counts["RQ_ANSWER"] == 1 and counts["SAMPLE"] == 3, counts)
    bench.expect(len(bench.frames_of(PDELAY_RESP)) == 1, "the Pdelay_Req without its sideband was answered")
    await bench.finish("rx_sideband")


CORRECTIONS = (0, (1234 << 16) + 0x8001, -(77 << 16) - 5, (1 << 40) + 0xFFFF, -1)


@cocotb.test()
async def test_follow_up_correction(dut):
    """DR-28: the peer's Pdelay_Req carry corrections of both signs with fractions of a nanosecond, and our
    transmit latency has one too. Each Pdelay_Resp carries correction 0 and its Follow_Up the request's correction
    plus t3's subns less t2's, against the model and against t2 from the SOF lane and t3 from the transmit
    sideband. A peer of either convention then reads the exact turnaround."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, tx_latency=(55 << 16) + 0x1234)
    bench = await make_bench(dut, 80_000, tx_cfg=tx_cfg)
    peer = bench.peer
    for correction in CORRECTIONS:
        peer.request(at_cycle=bench.env.cycle() + 2, correction=correction)
        await ClockCycles(dut.clk, 700)
    await bench.catch_up()
    answered = [r for r in peer.requests if r.fup is not None]
    bench.expect(len(answered) == len(CORRECTIONS), f"{len(answered)} of {len(CORRECTIONS)} requests answered")
    for record in answered:
        t2, t3 = record.t2, record.resp.egress
        for name, convention in (("1588", turnaround_1588), ("802.1AS", turnaround_8021as)):
            seen = convention(record.resp.msg, record.fup.msg, record.msg.correction)
            bench.expect(seen == t3 - t2, f"request seq {record.msg.seq_id}: a {name} peer reads a turnaround of "
                                          f"{seen}, t3 - t2 is {t3 - t2}")
    subns = {(r.t2.subns, r.resp.egress.subns) for r in answered}
    bench.expect(any(a != b for a, b in subns), f"test set-up: t2 and t3 subns {subns}")
    await bench.finish("correction")


def withhold_kinds(bench, plan):
    """Withhold the transmit sideband of the frames whose messageType `plan` lists, once for each entry. The
    messageType of an untagged L2 frame is in lane 14 of its first beat, which the sink holds when it decides."""
    left = list(plan)

    def decide(index):
        kind = (int(bench.dut.tim_tx_tdata.value) >> (8 * 14)) & 0xF
        if kind in left:
            left.remove(kind)
            return True
        return False

    bench.gm.tx.withhold = decide
    return left


@cocotb.test()
async def test_missing_transmit_sideband(dut):
    """The transmit sideband withheld once for each kind: our Pdelay_Req is abandoned and closes at once
    (REQ_ABANDONED), a Pdelay_Resp gets no Follow_Up (NO_FUP) and a Follow_Up is abandoned (FUP_ABANDONED), each
    after the transmitter's timeout of 300 cycles."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, timeout=300)
    bench = await make_bench(dut, 90_000, tx_cfg=tx_cfg)
    peer = bench.peer
    await run_requests(bench, 1)
    left = withhold_kinds(bench, [PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU])

    def also(index, sent):
        if index in (1, 2):
            peer.request(at_cycle=sent.frame.last_cycle + 1500)

    await run_requests(bench, 4, also)
    bench.expect(not left, f"test set-up: sidebands of kinds {left} never withheld")
    counts = bench.pd.counts
    bench.expect(counts["REQ_ABANDONED"] == 1 and counts["NO_FUP"] == 1 and counts["FUP_ABANDONED"] == 1, counts)
    bench.expect(counts["RQ_ANSWER"] == 2 and counts["FUP_SENT"] == 0, counts)
    await bench.finish("tx_sideband")


@cocotb.test()
async def test_phase_step_in_exchange(dut):
    """A register phase step between t1 and t4 of our exchange (the answer 600 cycles after our sideband) closes
    it EPOCH with no sample, and the exchanges after it give samples again."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer
    steps = []

    def policy(answer):
        peer.answer(answer, delay=600)
        if len(peer.answers) == 2:
            steps.append(cocotb.start_soon(bench.env.step((1000 << 16) + 0x1234)))

    peer.policy = policy
    await run_requests(bench, 4)
    counts = bench.pd.counts
    bench.expect(steps and counts["EPOCH"] == 1 and counts["SAMPLE"] == 3, counts)
    expect_true_delay(bench)
    await bench.finish("step_exchange")


@cocotb.test()
async def test_phase_step_in_answer(dut):
    """A register phase step between t2 and t3 of our answer to the peer (the transmit sideband 300 cycles late):
    the Pdelay_Resp gets no Follow_Up (NO_FUP), and the next request is answered in full."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    await run_requests(bench, 1)
    gm.tx.sideband_delay = 300
    record = bench.peer.request(at_cycle=bench.env.cycle() + 2)
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    await bench.env.step(-(700 << 16) - 0x2222)
    await bench.until(lambda: record.resp is not None, 2000, "the Pdelay_Resp's sideband")
    gm.tx.sideband_delay = (1, 4)
    later = bench.peer.request(at_cycle=bench.env.cycle() + 400)
    await run_requests(bench, 1)
    counts = bench.pd.counts
    bench.expect(counts["NO_FUP"] == 1 and counts["FUP_SENT"] == 1 and record.fup is None and later.fup, counts)
    await bench.finish("step_answer")


@cocotb.test()
async def test_restart_on_requester_side(dut):
    """A PTP restart after the peer's Pdelay_Resp was taken and before its Follow_Up. The Follow_Up's descriptor
    reaches the engine in the first cycle after the restart and is stale, PDELAY_STATUS read in that cycle shows
    nothing outstanding, the forgotten request is counted nowhere, and our next Pdelay_Req is due at once."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer
    gm = bench.gm
    peer.policy = lambda answer: peer.answer(answer, fup=False)
    sent = await bench.next_request()
    answer = peer.answers[-1]
    await bench.until(lambda: answer.frames[0].sent, 1000, "the Pdelay_Resp")
    peer.policy = None
    meeting = await restart_meeting(bench, PD["STATUS"], lambda cycle, lane: frame_for(answer.msgs["fup"], gm.transport))
    bench.expect(meeting.data & 0x33 == 0, f"PDELAY_STATUS reads {meeting.data:#x} in the cycle after the restart")
    await run_requests(bench, 2)
    counts = bench.pd.counts
    bench.expect(counts["STALE"] == 1 and counts["LOST"] == 0 and counts["SAMPLE"] == 2, counts)
    after = [s.request for s in bench.frames_of(PDELAY_REQ) if s.request > meeting.restart]
    bench.expect(after and after[0] < meeting.restart + 40 and sent.request < meeting.restart,
                 f"first Pdelay_Req after the restart of cycle {meeting.restart} taken in {after[:1]}")
    await bench.finish("restart_requester")


@cocotb.test()
async def test_restart_on_responder_side(dut):
    """A PTP restart while the MAC holds our Pdelay_Resp in mid-frame. The frame is still sent with its report
    ignored and no Follow_Up. A Pdelay_Req whose descriptor reaches the engine in the first cycle after the
    restart is answered in full, and PDELAY_STATUS read in that cycle shows no request waiting."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    peer = bench.peer
    await run_requests(bench, 1)
    record = peer.request(at_cycle=bench.env.cycle() + 2)
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    gm.tx.backpressure = 1.0
    msg = peer.request_msg(correction=3 << 16)
    meeting = await restart_meeting(bench, PD["STATUS"], lambda cycle, lane: frame_for(msg, gm.transport))
    peer.track(msg, meeting.frame)
    bench.expect(meeting.data & 0x30 == 0, f"PDELAY_STATUS reads {meeting.data:#x} in the cycle after the restart")
    await ClockCycles(dut.clk, 50)
    gm.tx.backpressure = 0.0
    await run_requests(bench, 2)
    counts = bench.pd.counts
    bench.expect(record.resp is not None and record.fup is None and peer.requests[-1].fup is not None,
                 "the held Pdelay_Resp, or the answer to the request after the restart")
    bench.expect(counts["RESP_SENT"] == 1 and counts["FUP_SENT"] == 1 and counts["RQ_ANSWER"] == 1, counts)
    await bench.finish("restart_responder")


@cocotb.test()
async def test_hard_reset_in_mid_exchange(dut):
    """A hard reset with our request answered but for its Follow_Up and with our Pdelay_Resp held in mid-frame.
    The frame is cut, a read of PDELAY_STATUS and a write of DELAY_MECH held through the reset are taken in its
    first cycles, every counter and exchange register reads 0 and the mode is end-to-end, and a Pdelay_Req whose
    first beat comes in the first cycle after the reset counts E2E_IGNORED. Programmed again, the exchanges run."""
    bench = await make_bench(dut, 100_000)
    gm = bench.gm
    peer = bench.peer
    await run_requests(bench, 2)
    peer.silent = False
    peer.policy = lambda answer: peer.answer(answer, fu_delay=2000)
    await bench.next_request()
    answer = peer.answers[-1]
    await bench.until(lambda: answer.frames[0].sent, 1000, "the Pdelay_Resp")
    peer.request(at_cycle=bench.env.cycle() + 2)
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    gm.tx.backpressure = 1.0
    gm.rx.queue.clear()
    await bench.until(lambda: gm.rx.current is None, 200, "the receive stream idle")
    await ClockCycles(dut.clk, 30)
    held = {}

    def at_first(first_cycle):
        held["frame"] = gm.rx.send(frame_for(peer.request_msg(), gm.transport), earliest=first_cycle,
                                   label="Pdelay_Req after reset")

    first_cycle = await bench.hard_reset(6, at_first)
    gm.tx.backpressure = 0.0
    read_cycle, data, write_cycle = await held_accesses(bench, PD["STATUS"], (PD["INTERVAL"], 0xF0))
    bench._push(write_cycle + 2, "cfg", {"pd_log_interval": 0xF0})
    bench.expect(held["frame"].cycle == first_cycle, f"test set-up: frame in cycle {held['frame'].cycle}")
    bench.expect(read_cycle <= first_cycle + 1 and write_cycle <= first_cycle + 1,
                 f"held read taken in cycle {read_cycle} and write in {write_cycle}, reset ended in {first_cycle}")
    bench.expect(data == 0, f"PDELAY_STATUS reads {data:#x} right after the hard reset")
    bench.expect(await bench.read(PD["INTERVAL"]) == 0xF0, "PDELAY_INTERVAL lost the write taken after the reset")
    await bench.check_pdelay("after reset: ")
    await bench.check_mode("after reset: ")
    bench.expect(bench.pd.counts["E2E_IGNORED"] == 1 and sum(bench.pd.counts.values()) == 1, bench.pd.counts)
    await bench.reprogram(EngineConfig(learn=True, dreq_every=1),
                          TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER))
    await bench.write_pdelay(mech=MECH_P2P, interval=-16)
    await bench.restart()
    peer.policy = None
    await run_requests(bench, 2)
    bench.expect(bench.pd.counts["SAMPLE"] == 2, bench.pd.counts)
    await bench.finish("hard_reset")

