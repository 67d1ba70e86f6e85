"""Peer delay exchanges at the top level and the discards of the requester, the responder and the mode."""

import cocotb
from cocotb.triggers import ClockCycles
from pdelay_env import (
    MECH_E2E, OWN_CLOCK, OWN_PORT, OWN_PORT_NUMBER, UNITS, TxConfig, expect_true_delay, make_bench, request_ages,
    run_requests,
)
from test_engine import syncs

from lh_model.grandmaster import PeerFaults
from lh_model.pdelay import link_delay
from lh_model.ptp import (
    DELAY_REQ, DELAY_RESP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, TWO_STEP_FLAG, PtpMsg, frame_for, port_id,
)
from lh_model.tod import Ts

EXAMPLE_SAMPLE = int(149.875 * UNITS)
EXAMPLE_CYCLES = 767  # 2,301 ns, less the transmit latency of 1 ns, makes t4 - t1 2,300 ns


def faults_by_index(bench, plan):
    """A pdelay_policy that gives the request numbered n (from 0, in the order the grandmaster saw them) the
    faults plan[n], and no faults to the others."""
    gm = bench.gm
    gm.pdelay_policy = lambda record: plan.get(len(gm.pdelay_reqs) - 1)


@cocotb.test()
async def test_two_step_exchange(dut):
    """A two-step peer answers six of our Pdelay_Req and sends three of its own. Each exchange gives one sample at
    its close, within a few 2^-16 ns of the mean of the two link delays, and each of the peer's requests gets a
    Pdelay_Resp and a Follow_Up, which the peer checks against the block's time."""
    bench = await make_bench(dut, 90_000)
    gm = bench.gm
    own = []

    def each(index, sent):
        if index in (1, 3, 4):
            own.append(gm.pdelay_req_nowait(at_cycle=sent.frame.last_cycle + 1500))

    await run_requests(bench, 6, each)
    counts = bench.pd.counts
    bench.expect(counts["SAMPLE"] == 6 and counts["RQ_ANSWER"] == 3 and counts["FUP_SENT"] == 3, counts)
    bench.expect(all(record.checked for record in own), "the peer did not get every answer it checks")
    expect_true_delay(bench)
    await bench.finish("two_step")


def example_answer(bench, sent, one_step):
    """The worked example of the link delay: t2 = 20.000000100 s, t3 = 20.000002100 s, c1 = 0 and c2 = 0.25 ns,
    or a one-step response whose correction holds the same turnaround. The response goes on the lane of our
    request's sideband 767 cycles after it, with a transmit latency of 1 ns, so that t4 - t1 is 2,300 ns."""
    gm = bench.gm
    request = sent.msg
    common = dict(seq_id=request.seq_id, src_port=gm.port, req_port=request.src_port, log_interval=0x7F)
    if one_step:
        messages = [PtpMsg(PDELAY_RESP, correction=(2000 << 16) + (1 << 14), **common)]
    else:
        messages = [PtpMsg(PDELAY_RESP, flags=TWO_STEP_FLAG, body_sec=20, body_ns=100, **common),
                    PtpMsg(PDELAY_RESP_FU, correction=1 << 14, body_sec=20, body_ns=2100, **common)]
    at = sent.frame.sideband_cycle + EXAMPLE_CYCLES
    frames = [gm.rx.send(frame_for(messages[0], gm.transport), earliest=at, lane=sent.frame.lane,
                         label="example Pdelay_Resp")]
    frames += [gm.rx.send(frame_for(msg, gm.transport), earliest=at + 40, label="example Follow_Up")
               for msg in messages[1:]]
    return frames


@cocotb.test()
async def test_one_step_peer(dut):
    """The worked example of the specification, first from a two-step peer and then from a one-step one whose
    Pdelay_Resp correction carries the turnaround, each put on the wire so that the block's sample must be exactly
    149.875 ns. Then a one-step peer on the grandmaster's link delays. Every sample is compared with the model,
    and the last also with ((t4 - t1) - c1) >> 1 from the exchange's own registers."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, tx_latency=1 << 16)
    bench = await make_bench(dut, 90_000, tx_cfg=tx_cfg)
    gm = bench.gm
    example = link_delay(Ts(10, 0, 0), Ts(20, 100, 0), Ts(20, 2100, 0), Ts(10, 2300, 0), 0, 1 << 14)
    bench.expect(example == EXAMPLE_SAMPLE, f"model link delay of the worked example {example}")
    gm.answer_pdelay = False
    for one_step in (False, True):
        sent = await bench.next_request()
        frames = example_answer(bench, sent, one_step)
        await bench.next_request()
        bench.expect(frames[0].cycle == sent.frame.sideband_cycle + EXAMPLE_CYCLES and frames[0].lane == sent.frame.lane,
                     f"test set-up: example response in cycle {frames[0].cycle}, lane {frames[0].lane}")
        await bench.catch_up()
        seen = await bench.check_exchange(f"example, one-step {one_step}: ")
        bench.expect(seen["link"] == EXAMPLE_SAMPLE and bench.pd.last.delay == EXAMPLE_SAMPLE,
                     f"example sample reads {seen['link']}, model {bench.pd.last.delay}, expected {EXAMPLE_SAMPLE}")
    gm.peer_two_step = False
    await run_requests(bench, 4)
    seen = await bench.check_exchange("one-step peer: ")
    t1, t4 = Ts(*seen["t1"]), Ts(*seen["t4"])
    bench.expect(seen["link"] == ((t4 - t1) - seen["corr"]) >> 1,
                 f"one-step sample {seen['link']} from t1 {t1}, t4 {t4} and c1 {seen['corr']}")
    counts = bench.pd.counts
    bench.expect(counts["SAMPLE"] == 6 and counts["LOST"] == 2 and counts["FUP"] == 1, counts)
    expect_true_delay(bench, first=2)
    await bench.finish("one_step")


@cocotb.test()
async def test_response_for_another_port(dut):
    """Two exchanges are answered for another requestingPortIdentity, one with our portNumber plus one and one with
    another clockIdentity, so that the response and the Follow_Up each count REQ_PORT and the requests close LOST.
    The exchanges around them give samples."""
    bench = await make_bench(dut, 80_000)
    plan = {}
    for index, wrong in ((1, port_id(OWN_CLOCK, OWN_PORT_NUMBER + 1)), (3, port_id(OWN_CLOCK ^ 1 << 40, 3))):
        plan[index] = PeerFaults(resp_changes=dict(req_port=wrong), fup_changes=dict(req_port=wrong))
    faults_by_index(bench, plan)
    await run_requests(bench, 5)
    counts = bench.pd.counts
    bench.expect(counts["REQ_PORT"] == 4 and counts["LOST"] == 2 and counts["SAMPLE"] == 3, counts)
    expect_true_delay(bench)
    await bench.finish("req_port")


@cocotb.test()
async def test_foreign_domain(dut):
    """Domain 4 is ours. An answer in domain 5, then an answer whose Follow_Up alone is in domain 5, and a
    Pdelay_Req in domain 0 are counted in DOMAIN and change nothing else. The exchanges in domain 4 still give
    samples, and the peer's request in domain 4 is answered."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, domain=4)
    bench = await make_bench(dut, 80_000, tx_cfg=tx_cfg, engine=dict(domain=4), domain=4)
    gm = bench.gm
    faults_by_index(bench, {1: PeerFaults(resp_changes=dict(domain=5), fup_changes=dict(domain=5)),
                            2: PeerFaults(fup_changes=dict(domain=5))})

    def each(index, sent):
        if index == 3:
            gm.pdelay_req_nowait(at_cycle=sent.frame.last_cycle + 1500, domain=0)
        if index == 4:
            gm.pdelay_req_nowait(at_cycle=sent.frame.last_cycle + 1500)

    await run_requests(bench, 5, each)
    counts = bench.pd.counts
    bench.expect(counts["DOMAIN"] == 4 and counts["LOST"] == 2 and counts["SAMPLE"] == 3, counts)
    bench.expect(counts["RQ_ANSWER"] == 1 and counts["FUP_SENT"] == 1, counts)
    await bench.finish("domain")


@cocotb.test()
async def test_stale_and_duplicate_response(dut):
    """Each exchange's Pdelay_Resp and Follow_Up come twice, so the second of each counts DUPLICATE and the sample
    comes from the first. After its close each exchange's answer is sent once more and counts STALE."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    gm.pdelay_policy = lambda record: PeerFaults(duplicate_resp=True, duplicate_fup=True)

    def each(index, sent):
        if index > 0:
            old = gm.pdelay_reqs[-2].sent[0]
            for msg in (old.resp, old.fup):
                gm.rx.send(frame_for(msg, gm.transport), earliest=sent.frame.last_cycle + 1200, label="stale answer")

    await run_requests(bench, 5, each)
    counts = bench.pd.counts
    bench.expect(counts["DUPLICATE"] == 10 and counts["STALE"] == 8 and counts["SAMPLE"] == 5, counts)
    expect_true_delay(bench)
    await bench.finish("stale_duplicate")


@cocotb.test()
async def test_follow_up_without_response(dut):
    """A Follow_Up whose Pdelay_Resp was lost on the way counts FUP_NO_RESP, and its request closes LOST. A
    Follow_Up after a one-step response counts FUP_NO_RESP too, and that exchange still gives its sample."""
    bench = await make_bench(dut, 80_000)
    gm = bench.gm
    faults_by_index(bench, {1: PeerFaults(drop_resp=True), 2: PeerFaults(two_step=False, turnaround=100),
                            3: PeerFaults(drop_resp=True)})

    def each(index, sent):
        if index == 2:
            request = sent.msg
            fup = PtpMsg(PDELAY_RESP_FU, seq_id=request.seq_id, src_port=gm.port, req_port=request.src_port,
                         body_sec=1, body_ns=2, log_interval=0x7F)
            gm.rx.send(frame_for(fup, gm.transport), earliest=sent.frame.sideband_cycle + 600,
                       label="Follow_Up after a one-step response")

    await run_requests(bench, 5, each)
    counts = bench.pd.counts
    bench.expect(counts["FUP_NO_RESP"] == 3 and counts["LOST"] == 2 and counts["SAMPLE"] == 3, counts)
    await bench.finish("fup_no_resp")


@cocotb.test()
async def test_lost_response_and_follow_up(dut):
    """A request that gets no answer and one whose Follow_Up is lost each close LOST at the next due time. Then,
    with PDELAY_TIMEOUT at 1,500 cycles from a restart, an unanswered request, one answered 2,000 cycles after our
    sideband (its response and Follow_Up count STALE) and the last request each close LOST exactly 1,500 cycles
    after the transmitter took them."""
    bench = await make_bench(dut, 90_000)
    lost = PeerFaults(drop_resp=True, drop_fup=True)
    faults_by_index(bench, {1: lost, 2: PeerFaults(drop_fup=True), 5: lost, 6: PeerFaults(turnaround=2000)})
    await run_requests(bench, 4)
    # a restart forgets the request left outstanding, so that the new timeout never meets an older request
    await bench.write_pdelay(timeout=1500)
    await bench.restart()
    await run_requests(bench, 4)
    await ClockCycles(dut.clk, 1600)
    counts = bench.pd.counts
    bench.expect(counts["LOST"] == 5 and counts["STALE"] == 2 and counts["SAMPLE"] == 4, counts)
    ages = request_ages(bench, "LOST")
    bench.expect(ages[-3:] == [1500] * 3, f"LOST closes at ages {ages}")
    await bench.finish("lost")


@cocotb.test()
async def test_end_to_end_mode(dut):
    """In end-to-end mode the Delay_Req exchanges run as before, while the peer's Pdelay_Req, Pdelay_Resp and
    Follow_Up are counted in E2E_IGNORED, nothing is answered and no peer delay frame is sent."""
    bench = await make_bench(dut, 80_000, mech=MECH_E2E, two_step=True)
    gm = bench.gm
    gm.answer = True
    stray = [PtpMsg(PDELAY_RESP, seq_id=5, src_port=gm.port, req_port=OWN_PORT, flags=TWO_STEP_FLAG),
             PtpMsg(PDELAY_RESP_FU, seq_id=5, src_port=gm.port, req_port=OWN_PORT)]
    for index in range(3):
        record = gm.pdelay_req_nowait(at_cycle=bench.env.cycle() + 100)
        record.answerable = False
        gm.rx.send(frame_for(stray[index % 2], gm.transport), label="unasked peer delay answer")
        await syncs(bench, 3)
    await bench.catch_up()
    counts = bench.pd.counts
    bench.expect(counts["E2E_IGNORED"] == 6 and sum(counts.values()) == 6, counts)
    bench.expect(bench.engine.counts["DELAY_RESP"] >= 6 and not bench.frames_of(PDELAY_REQ), bench.engine.counts)
    await bench.finish("end_to_end")


@cocotb.test()
async def test_peer_to_peer_mode(dut):
    """In peer-to-peer mode Syncs and Follow_Ups still give measurements, with no delay exchange in them. No
    Delay_Req is sent, and Delay_Resps, for our identity or another, are counted in P2P_DELAY_RESP and in no engine
    counter, while the peer delay exchanges go on."""
    bench = await make_bench(dut, 90_000, two_step=True)
    gm = bench.gm
    for index in range(4):
        for req_port in (OWN_PORT, port_id(OWN_CLOCK, OWN_PORT_NUMBER + 1)):
            resp = PtpMsg(DELAY_RESP, seq_id=index, src_port=gm.port, req_port=req_port, body_sec=1, body_ns=index)
            gm.rx.send(frame_for(resp, gm.transport), earliest=bench.env.cycle() + 50, label="Delay_Resp")
        await syncs(bench, 4)
    await run_requests(bench, 2)
    counts = bench.pd.counts
    engine = bench.engine.counts
    bench.expect(counts["P2P_DELAY_RESP"] == 8 and counts["SAMPLE"] >= 2, counts)
    bench.expect(engine["MEAS"] == 16 and engine["DELAY_RESP"] == 0 and engine["DREQ"] == 0, engine)
    bench.expect(not any(m.sm_fresh for m in bench.engine.measurements), "a measurement carried a delay exchange")
    bench.expect(not bench.frames_of(DELAY_REQ), "a Delay_Req was sent")
    await bench.finish("peer_to_peer")
