"""Peer delay at the top level where two events meet: second responders, floods, mode changes, identity writes,
missing sidebands, corrections, phase steps, restarts and resets."""

import cocotb
from cocotb.triggers import ClockCycles
from pdelay_env import (
    INTERVAL_SIM, MECH_E2E, MECH_P2P, OWN_CLOCK, OWN_PORT_NUMBER, PD, SECOND_PEER_PORT, SERVO_CTRL, TSTX, TxConfig,
    expect_true_delay, held_accesses, make_bench, restart_meeting, run_requests,
)
from test_engine import syncs

from lh_model.grandmaster import FLOOD_PORT, PeerFaults
from lh_model.ptp import DELAY_REQ, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, EngineConfig, frame_for, port_id

FLOOD_SPACING = 10
NEW_IDENTITY = (0x5A02_00FF_FE00_F00D, 0x00A5)
SECOND_AFTER = 1500


async def second_responder(dut, name, first_two_step):
    """DR-23: the peer answers at once, and a second responder on the segment answers 1,500 cycles after the first
    answer's last frame, which is after the first exchange is complete and before the close. No sample may be
    released and each request counts MULTI. With the second responder gone, samples come again."""
    bench = await make_bench(dut, 90_000, peer_two_step=first_two_step, peer_turnaround=(30, 40))
    gm = bench.gm
    gm.pdelay_policy = lambda record: PeerFaults(second=(SECOND_PEER_PORT, SECOND_AFTER, True))
    await run_requests(bench, 4)
    counts = dict(bench.pd.counts)
    bench.expect(counts["MULTI"] == 4 and counts["SAMPLE"] == 0 and counts["FUP_NO_RESP"] == 4, counts)
    for record in gm.pdelay_reqs[:4]:
        first, second = record.sent[0].frames[-1], record.sent[1].frames[0]
        bench.expect(second.cycle >= first.last_cycle + SECOND_AFTER - 60 and second.cycle < record.frame.first_cycle
                     + INTERVAL_SIM - 200, f"test set-up: second response in cycle {second.cycle}, first answer ended "
                                          f"in {first.last_cycle}")
    gm.pdelay_policy = None
    await run_requests(bench, 2)
    bench.expect(bench.pd.counts["SAMPLE"] == 2, bench.pd.counts)
    expect_true_delay(bench)
    await bench.finish(name)


@cocotb.test()
async def test_second_responder_after_two_step_peer(dut):
    """DR-23 with a two-step first peer."""
    await second_responder(dut, "multi_two_step", True)


@cocotb.test()
async def test_second_responder_after_one_step_peer(dut):
    """DR-23 with a one-step first peer."""
    await second_responder(dut, "multi_one_step", False)


@cocotb.test()
async def test_request_flood_from_restart(dut):
    """DR-24: Pdelay_Req from another port every ten cycles, with a PTP restart in the flood. Our own Pdelay_Req
    must still be taken once in every interval from the restart on, the exchanges must reach the servo (enabled,
    SERVO_CNT_LINK), the requests found with both slots full are counted in RQ_FULL, and every answer the block
    sends is checked against the model and by the peer."""
    bench = await make_bench(dut, 150_000)
    await bench.write(SERVO_CTRL, 1)
    intervals = 5
    now = bench.env.cycle()
    task = bench.gm.flood_pdelay(FLOOD_PORT, FLOOD_SPACING, first_cycle=now + 2,
                                 until=now + 600 + (intervals + 1) * INTERVAL_SIM)
    await ClockCycles(dut.clk, 600)
    await bench.restart()
    restart = bench.restarts[-1]
    await ClockCycles(dut.clk, intervals * INTERVAL_SIM + 200)
    await task
    bench.gm.answer_pdelay = False
    await bench.catch_up()
    takes = [sent.request for sent in bench.frames_of(PDELAY_REQ) if sent.request > restart]
    for index in range(intervals):
        low = restart + 1 + index * INTERVAL_SIM
        inside = [cycle for cycle in takes if low <= cycle < low + INTERVAL_SIM]
        bench.expect(len(inside) == 1, f"Pdelay_Req taken in cycles {inside} of the interval from cycle {low}")
    counts = bench.pd.counts
    linked = bench.servo.servos[0].cnt_link
    bench.expect(counts["RQ_FULL"] > 100 and counts["RQ_ANSWER"] > 20, counts)
    bench.expect(counts["SAMPLE"] >= intervals - 1 and linked >= intervals - 1,
                 f"{counts['SAMPLE']} samples, {linked} into the servo")
    expect_true_delay(bench)
    await bench.finish("flood")


@cocotb.test()
async def test_mechanism_write_restart_and_reset(dut):
    """DR-25: DELAY_MECH written to 1 in end-to-end mode reads 1 while DELAY_MECH_CUR stays 0 and Delay_Reqs go on
    with no Pdelay_Req. At the restart a read of DELAY_MECH_CUR in the first cycle after it reads 1 and a
    Pdelay_Req whose descriptor reaches the engine in that cycle is answered. From then on Pdelay_Reqs go out
    every interval and no Delay_Req. A hard reset returns both registers to 0: a read and a write of DELAY_MECH
    driven as it ends are taken in its first cycles, the read gives 0, the write sets DELAY_MECH and leaves
    DELAY_MECH_CUR at 0. A Pdelay_Req whose first beat comes in the first cycle after the reset is parsed, and the
    engine, disabled by the reset, counts it nowhere."""
    bench = await make_bench(dut, 120_000, mech=MECH_E2E, two_step=True)
    gm = bench.gm
    gm.answer = True
    await syncs(bench, 3)
    await bench.write_pdelay(mech=MECH_P2P)
    modes = await bench.check_mode("written: ")
    bench.expect(modes == (1, 0), f"after the write DELAY_MECH, _CUR read {modes}")
    await syncs(bench, 3)
    await bench.catch_up()
    bench.expect(not bench.frames_of(PDELAY_REQ) and bench.frames_of(DELAY_REQ), "test set-up: frames before the restart")

    # the restart, with an access and a descriptor in the cycle after it
    meeting = await restart_meeting(bench, PD["DELAY_MECH_CUR"], lambda at: gm.pdelay_req_nowait(at_cycle=at).frame)
    bench.expect(meeting.data == 1, f"DELAY_MECH_CUR reads {meeting.data} in the cycle after the restart")
    await syncs(bench, 2)
    await run_requests(bench, 2)
    counts = bench.pd.counts
    bench.expect(counts["RQ_ANSWER"] == 1 and counts["E2E_IGNORED"] == 0 and counts["SAMPLE"] == 3, counts)
    first = bench.frames_of(PDELAY_REQ)[0].request
    late = [s.request for s in bench.frames_of(DELAY_REQ) if s.request > meeting.restart]
    bench.expect(first > meeting.restart and not late,
                 f"first Pdelay_Req taken in cycle {first}, Delay_Req in {late}, restart in {meeting.restart}")
    await bench.check_pdelay("peer-to-peer: ")

    # the hard reset, with an access and a frame in the first cycle after it
    gm.stop_syncs()
    gm.rx.queue.clear()
    await bench.until(lambda: gm.rx.current is None, 200, "the receive stream idle")
    held = {}

    def at_first(first_cycle):
        held["record"] = gm.pdelay_req_nowait(at_cycle=first_cycle)
        held["record"].answerable = False

    first_cycle = await bench.hard_reset(6, at_first)
    read_cycle, data, write_cycle = await held_accesses(bench, PD["DELAY_MECH"], (PD["DELAY_MECH"], 1))
    bench.expect(held["record"].frame.cycle == first_cycle, f"test set-up: frame in cycle {held['record'].frame.cycle}")
    bench.expect(read_cycle <= first_cycle + 1 and write_cycle <= first_cycle + 1,
                 f"read taken in cycle {read_cycle} and write in {write_cycle}, reset ended in {first_cycle}")
    bench.expect(data == 0, f"DELAY_MECH reads {data} right after the hard reset")
    modes = await bench.check_mode("after reset: ")
    bench.expect(modes == (1, 0), f"after the reset and a write DELAY_MECH, _CUR read {modes}")
    await bench.catch_up()
    bench.expect(sum(bench.pd.counts.values()) == 0 and bench.parser.counts["CNT_PDELAY"] == 1,
                 f"{bench.pd.counts}, parser {bench.parser.counts}")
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
    record = gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 2)
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    written = await identity_write(bench, *NEW_IDENTITY)
    await bench.until(lambda: len(record.answers) == 2, 4000, "our Follow_Up")
    gm.tx.sideband_delay = (1, 4)
    resp, fup = [next(s for s in bench.sent if s.frame is frame) for frame, _ in record.answers]
    bench.expect(resp.request < written < fup.request,
                 f"test set-up: identity written in cycle {written}, Pdelay_Resp taken in {resp.request}, Follow_Up "
                 f"in {fup.request}")
    old = port_id(OWN_CLOCK, OWN_PORT_NUMBER)
    bench.expect(fup.msg.src_port == resp.msg.src_port == old,
                 f"Follow_Up from {fup.msg.src_port:#x}, Pdelay_Resp from {resp.msg.src_port:#x}, written {old:#x}")
    await run_requests(bench, 2)
    bench.expect(record.checked, "the peer did not take our answer")
    bench.expect(bench.frames_of(PDELAY_REQ)[-1].msg.src_port == port_id(*NEW_IDENTITY),
                 "the next Pdelay_Req does not carry the new identity")
    await bench.finish("identity_answer")


@cocotb.test()
async def test_identity_write_between_request_and_response(dut):
    """DR-26: CLOCK_ID and PORT_NUMBER written after our Pdelay_Req is taken and before its answers arrive. An
    answer addressed to the new identity counts REQ_PORT, the peer's answer to the identity stored with the
    request is taken and gives the sample, and the next request carries the new identity."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    writes = {}

    def policy(record):
        if len(gm.pdelay_reqs) != 2:
            return None
        writes["task"] = cocotb.start_soon(identity_write(bench, *NEW_IDENTITY))
        t3 = record.t2 + (3000 << 16)
        wrong = [msg for msg in gm.peer_answer(record.msg, record.t2, t3, gm.port, True)]
        for msg in wrong:
            msg.req_port = port_id(*NEW_IDENTITY)
            writes.setdefault("frames", []).append(
                gm.rx.send(frame_for(msg, gm.transport), earliest=record.frame.sideband_cycle + 600,
                           label="answer to the new identity"))
        return PeerFaults(turnaround=900)

    gm.pdelay_policy = policy
    await run_requests(bench, 4)
    written = await writes["task"]
    request = gm.pdelay_reqs[1]
    bench.expect(request.frame.first_cycle < written < writes["frames"][0].last_cycle,
                 f"test set-up: identity written in cycle {written}, request's first beat in "
                 f"{request.frame.first_cycle}, first answer ended in {writes['frames'][0].last_cycle}")
    counts = bench.pd.counts
    bench.expect(counts["REQ_PORT"] == 2 and counts["SAMPLE"] == 4, counts)
    bench.expect(gm.pdelay_reqs[2].msg.src_port == port_id(*NEW_IDENTITY),
                 "the next Pdelay_Req does not carry the new identity")
    expect_true_delay(bench)
    await bench.finish("identity_request")


@cocotb.test()
async def test_missing_receive_sideband(dut):
    """DR-27: a Pdelay_Resp without its receive sideband counts SOF_BAD and gives no sample (its Follow_Up finds
    no response and the request closes LOST), and a Pdelay_Req without it counts RQ_SOF_BAD and is not
    answered."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    turnaround = 150

    def policy(record):
        if len(gm.pdelay_reqs) not in (2, 4):
            return None
        # the peer's own Pdelay_Resp is lost, and this copy of it goes out without the sideband
        gm.rx.send(build=lambda cycle, lane: frame_for(record.sent[0].resp, gm.transport),
                   earliest=record.frame.sideband_cycle + turnaround, sideband=False, label="Pdelay_Resp, no sideband")
        return PeerFaults(drop_resp=True, turnaround=turnaround)

    def each(index, sent):
        if index in (1, 2):
            gm.pdelay_req_nowait(at_cycle=sent.frame.last_cycle + 1500, sideband=index != 1)

    gm.pdelay_policy = policy
    await run_requests(bench, 5, each)
    counts = bench.pd.counts
    bench.expect(counts["SOF_BAD"] == 2 and counts["FUP_NO_RESP"] == 2 and counts["LOST"] == 2, counts)
    bench.expect(counts["RQ_SOF_BAD"] == 1 and counts["RQ_ANSWER"] == 1 and counts["SAMPLE"] == 3, counts)
    bench.expect(len(bench.frames_of(PDELAY_RESP)) == 1, "the Pdelay_Req without its sideband was answered")
    await bench.finish("rx_sideband")


CORRECTIONS = (0, (1234 << 16) + 0x8001, -(77 << 16) - 5, (1 << 40) + 0xFFFF, -1)


@cocotb.test()
async def test_follow_up_correction(dut):
    """DR-28: the peer's Pdelay_Req carry corrections of both signs with fractions of a nanosecond, and our
    transmit latency has one too. Each Pdelay_Resp must carry correction 0 and its Follow_Up the request's
    correction plus t3's subns less t2's, against the model, and the peer checks t2 and t3 against the SOF lane
    and the transmit sideband and reads the exact turnaround under both conventions."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, tx_latency=(55 << 16) + 0x1234)
    bench = await make_bench(dut, 80_000, tx_cfg=tx_cfg)
    gm = bench.gm
    records = []
    for correction in CORRECTIONS:
        records.append(gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 2, correction=correction))
        await ClockCycles(dut.clk, 700)
    await bench.catch_up()
    bench.expect(all(record.checked for record in records),
                 f"answers checked by the peer: {[record.checked for record in records]}")
    subns = [(bench.stamp("rx", r.frame.cycle, r.frame.lane) & 0xFFFF,
              bench.stamp("tx", r.answers[0][0].sideband_cycle, r.answers[0][0].lane) & 0xFFFF)
             for r in records if r.answers]
    bench.expect(any(a != b for a, b in subns), f"test set-up: t2 and t3 subns {subns}")
    bench.expect(bench.pd.counts["FUP_SENT"] == len(CORRECTIONS), bench.pd.counts)
    await bench.finish("correction")


def withhold_kinds(bench, plan):
    """Withhold the transmit sideband of one frame of each messageType in `plan`. The messageType of an untagged L2
    frame is in lane 14 of its first beat, which the sink holds when it decides."""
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
    gm = bench.gm
    await run_requests(bench, 1)
    left = withhold_kinds(bench, [PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU])

    def each(index, sent):
        if index in (1, 2):
            gm.pdelay_req_nowait(at_cycle=sent.frame.last_cycle + 1500)

    await run_requests(bench, 4, each)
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
    gm = bench.gm
    steps = []

    def policy(record):
        if len(gm.pdelay_reqs) == 2:
            steps.append(cocotb.start_soon(bench.env.step((1000 << 16) + 0x1234)))
        return PeerFaults(turnaround=600)

    gm.pdelay_policy = policy
    await run_requests(bench, 4)
    counts = bench.pd.counts
    bench.expect(steps and counts["EPOCH"] == 1 and counts["SAMPLE"] == 3, counts)
    await bench.finish("step_exchange")


@cocotb.test()
async def test_phase_step_in_answer(dut):
    """A register phase step between t2 and t3 of our answer to the peer (the transmit sideband 300 cycles late):
    the Pdelay_Resp gets no Follow_Up (NO_FUP), and the next request is answered in full."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    await run_requests(bench, 1)
    gm.tx.sideband_delay = 300
    record = gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 2)
    record.answerable = False
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    await bench.env.step(-(700 << 16) - 0x2222)
    await bench.until(lambda: record.answers and record.answers[0][0].sideband_cycle, 2000, "its sideband")
    gm.tx.sideband_delay = (1, 4)
    later = gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 400)
    await run_requests(bench, 1)
    counts = bench.pd.counts
    bench.expect(counts["NO_FUP"] == 1 and counts["FUP_SENT"] == 1 and len(record.answers) == 1 and later.checked,
                 counts)
    await bench.finish("step_answer")


@cocotb.test()
async def test_restart_on_requester_side(dut):
    """A PTP restart after the peer's Pdelay_Resp was taken and before its Follow_Up. The Follow_Up's descriptor
    reaches the engine in the first cycle after the restart and is stale, PDELAY_STATUS read in that cycle shows
    nothing outstanding, the forgotten request is counted nowhere, and our next Pdelay_Req is due at once."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    gm.pdelay_policy = lambda record: PeerFaults(drop_fup=True)
    sent = await bench.next_request()
    gm.pdelay_policy = None
    record = gm.pdelay_reqs[-1]
    await bench.until(lambda: record.sent and record.sent[0].frames and record.sent[0].frames[0].sent, 1000,
                      "the Pdelay_Resp")
    answer = record.sent[0]
    meeting = await restart_meeting(bench, PD["STATUS"], lambda at: gm.rx.send(
        build=lambda cycle, lane: frame_for(answer.fup, gm.transport), earliest=at, label="Follow_Up at the restart"))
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
    restart is answered in full, and PDELAY_STATUS read in that cycle, which samples the status a cycle later,
    shows that request waiting and none from before the restart."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    await run_requests(bench, 1)
    record = gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 2)
    record.answerable = False
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    gm.tx.backpressure = 1.0
    meeting = await restart_meeting(bench, PD["STATUS"], lambda at: gm.pdelay_req_nowait(at_cycle=at).frame)
    bench.expect(meeting.data & 0x30 == 0x10, f"PDELAY_STATUS reads {meeting.data:#x} in the cycle after the restart")
    await ClockCycles(dut.clk, 50)
    gm.tx.backpressure = 0.0
    await run_requests(bench, 2)
    counts = bench.pd.counts
    bench.expect(len(record.answers) == 1 and gm.peer_reqs[-1].checked,
                 "the held Pdelay_Resp, or the answer to the request after the restart")
    bench.expect(counts["RESP_SENT"] == 1 and counts["FUP_SENT"] == 1 and counts["RQ_ANSWER"] == 2, counts)
    await bench.finish("restart_responder")


@cocotb.test()
async def test_hard_reset_in_mid_exchange(dut):
    """A hard reset with our request answered but for its Follow_Up and with our Pdelay_Resp held in mid-frame.
    The frame is cut, a read of PDELAY_STATUS and a write of PDELAY_INTERVAL driven as the reset ends are taken in
    its first cycles, every counter and exchange register reads 0 and the mode is end-to-end, and a Pdelay_Req
    whose first beat comes in the first cycle after the reset is parsed and, with the engine disabled by the
    reset, counted nowhere. Programmed again, the exchanges run."""
    bench = await make_bench(dut, 100_000)
    gm = bench.gm
    await run_requests(bench, 2)
    gm.answer_pdelay = True
    gm.pdelay_policy = lambda record: PeerFaults(turnaround=60, drop_fup=True)
    await bench.next_request()
    gm.answer_pdelay = False
    answer = gm.pdelay_reqs[-1]
    await bench.until(lambda: answer.sent and answer.sent[0].frames and answer.sent[0].frames[0].sent, 1000,
                      "the Pdelay_Resp")
    gm.rx.queue.clear()
    record = gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 2)
    record.answerable = False
    await bench.until(lambda: bench.first_beats, 2000, "our Pdelay_Resp")
    gm.tx.backpressure = 1.0
    await bench.until(lambda: gm.rx.current is None and not gm.rx.queue, 400, "the receive stream idle")
    await ClockCycles(dut.clk, 30)
    bench.expect(int(dut.tim_tx_tvalid.value) == 1, "test set-up: no Pdelay_Resp held in mid-frame at the reset")
    held = {}

    def at_first(first_cycle):
        held["record"] = gm.pdelay_req_nowait(at_cycle=first_cycle)
        held["record"].answerable = False

    first_cycle = await bench.hard_reset(6, at_first)
    gm.tx.backpressure = 0.0
    read_cycle, data, write_cycle = await held_accesses(bench, PD["STATUS"], (PD["INTERVAL"], 0xF0))
    bench.expect(held["record"].frame.cycle == first_cycle, f"test set-up: frame in cycle {held['record'].frame.cycle}")
    bench.expect(read_cycle <= first_cycle + 1 and write_cycle <= first_cycle + 1,
                 f"read taken in cycle {read_cycle} and write in {write_cycle}, reset ended in {first_cycle}")
    bench.expect(data == 0, f"PDELAY_STATUS reads {data:#x} right after the hard reset")
    bench.expect(await bench.read(PD["INTERVAL"]) == 0xF0, "PDELAY_INTERVAL lost the write taken after the reset")
    await bench.check_pdelay("after reset: ")
    await bench.check_mode("after reset: ")
    bench.expect(sum(bench.pd.counts.values()) == 0 and bench.parser.counts["CNT_PDELAY"] == 1,
                 f"{bench.pd.counts}, parser {bench.parser.counts}")
    await bench.reprogram(EngineConfig(learn=True, dreq_every=1),
                          TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER))
    await bench.write_pdelay(mech=MECH_P2P)
    await bench.restart()
    gm.pdelay_policy = None
    await run_requests(bench, 2)
    bench.expect(bench.pd.counts["SAMPLE"] == 2, bench.pd.counts)
    await bench.finish("hard_reset")
