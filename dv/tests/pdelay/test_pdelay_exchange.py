"""Peer delay exchanges at the top level and the discards of the requester, the responder and the mode."""

from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles
from pdelay_env import (
    MECH_E2E, OWN_CLOCK, OWN_PORT, OWN_PORT_NUMBER, UNITS, TxConfig, expect_true_delay, make_bench, request_ages,
    run_requests,
)
from test_engine import syncs

from lh_model.pdelay import link_delay
from lh_model.ptp import (
    DELAY_REQ, DELAY_RESP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, TWO_STEP_FLAG, PtpMsg, frame_for, port_id,
)
from lh_model.tod import Ts

OTHER_PORT = port_id(0x0200_00FF_FE00_0A0B, 4)
EXAMPLE_SAMPLE = int(149.875 * UNITS)
EXAMPLE_CYCLES = 767  # 2,301 ns less the 1 ns transmit latency gives t4 - t1 = 2,300 ns


@cocotb.test()
async def test_two_step_exchange(dut):
    """A two-step peer answers six of our Pdelay_Req and sends three of its own. Each exchange gives one sample at
    its close, within a few 2^-16 ns of the mean of the two link delays, and each of the peer's requests gets a
    Pdelay_Resp and a Follow_Up."""
    bench = await make_bench(dut, 90_000)
    await run_requests(bench, 6, lambda index, sent: index in (1, 3, 4) and bench.peer.request(
        at_cycle=sent.frame.last_cycle + 1500))
    counts = bench.pd.counts
    bench.expect(counts["SAMPLE"] == 6 and counts["RQ_ANSWER"] == 3 and counts["FUP_SENT"] == 3, counts)
    expect_true_delay(bench)
    await bench.finish("two_step")


def example_answer(bench, one_step):
    """The worked example of the link delay: t2 = 20.000000100 s, t3 = 20.000002100 s, c1 = 0 and c2 = 0.25 ns,
    or a one-step response whose correction holds the same turnaround, with the response on the wire so that
    t4 - t1 is exactly 2,300 ns. The response goes on the lane of our request's sideband and 767 cycles after it,
    and the transmit latency is 1 ns."""
    gm = bench.gm

    def policy(answer):
        request = answer.sent.msg
        frame = answer.sent.frame
        common = dict(seq_id=request.seq_id, src_port=bench.peer.port, req_port=request.src_port, log_interval=0x7F)
        if one_step:
            resp = PtpMsg(PDELAY_RESP, correction=(2000 << 16) + (1 << 14), **common)
            messages = [resp]
        else:
            resp = PtpMsg(PDELAY_RESP, flags=TWO_STEP_FLAG, body_sec=20, body_ns=100, **common)
            fup = PtpMsg(PDELAY_RESP_FU, correction=1 << 14, body_sec=20, body_ns=2100, **common)
            messages = [resp, fup]
        at = frame.sideband_cycle + EXAMPLE_CYCLES
        answer.frames = [gm.rx.send(frame_for(messages[0], gm.transport), earliest=at, lane=frame.lane,
                                    label="example Pdelay_Resp")]
        for msg in messages[1:]:
            answer.frames.append(gm.rx.send(frame_for(msg, gm.transport), earliest=at + 40, label="example Follow_Up"))

    return policy


@cocotb.test()
async def test_one_step_peer(dut):
    """The worked example of the specification, first from a two-step peer and then from a one-step one whose
    Pdelay_Resp correction carries the turnaround, each reproduced on the wire so that the block's sample must be
    exactly 149.875 ns. Then a one-step peer on the grandmaster's link delays. Every sample is compared with the
    model and, from the exchange's own registers, with ((t4 - t1) - c1) >> 1."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, tx_latency=1 << 16)
    bench = await make_bench(dut, 90_000, tx_cfg=tx_cfg)
    example = link_delay(Ts(10, 0, 0), Ts(20, 100, 0), Ts(20, 2100, 0), Ts(10, 2300, 0), 0, 1 << 14)
    bench.expect(example == EXAMPLE_SAMPLE, f"model link delay of the worked example {example}")
    for one_step in (False, True):
        bench.peer.policy = example_answer(bench, one_step)
        bench.peer.silent = False
        sent = await bench.next_request()
        bench.peer.policy = None
        bench.peer.silent = True
        await bench.next_request()
        answer = next(a for a in bench.peer.answers if a.sent is sent)
        start = answer.frames[0].cycle
        bench.expect(start == sent.frame.sideband_cycle + EXAMPLE_CYCLES and answer.frames[0].lane == sent.frame.lane,
                     f"test set-up: example response in cycle {start}, lane {answer.frames[0].lane}")
        await bench.catch_up()
        seen = await bench.check_exchange(f"example, one-step {one_step}: ")
        bench.expect(seen["link"] == EXAMPLE_SAMPLE and bench.pd.last.delay == EXAMPLE_SAMPLE,
                     f"example sample reads {seen['link']}, model {bench.pd.last.delay}, expected {EXAMPLE_SAMPLE}")
    bench.peer.two_step = False
    await run_requests(bench, 4)
    await bench.catch_up()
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
    """Every exchange is first answered for another requestingPortIdentity (our portNumber plus one, then another
    clockIdentity), which counts REQ_PORT for the response and the Follow_Up, and then for ours, which gives the
    sample."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer
    wrong = [port_id(0x0200_00FF_FE00_0A0B, 4), port_id(0x0300_00FF_FE00_0A0B, 3)]

    def policy(answer):
        peer.answer(answer, req_port=wrong[len(peer.answers) % 2], delay=40)
        peer.answer(answer, delay=400)

    peer.policy = policy
    await run_requests(bench, 5)
    counts = bench.pd.counts
    bench.expect(counts["REQ_PORT"] == 10 and counts["SAMPLE"] == 5, counts)
    expect_true_delay(bench)
    await bench.finish("req_port")


@cocotb.test()
async def test_foreign_domain(dut):
    """Domain 4 is ours. Responses and Follow_Ups in domain 5 and a Pdelay_Req in domain 0 are counted in DOMAIN
    and change nothing, and the exchanges in domain 4 still give samples and answers."""
    bench = await make_bench(dut, 80_000, engine=dict(domain=4))
    peer = bench.peer
    peer.domain = 4

    def policy(answer):
        peer.answer(answer, domain=5, delay=40)
        peer.answer(answer, fup_changes=dict(domain=5), delay=300)
        msgs = answer.msgs
        bench.gm.rx.send(build=lambda cycle, lane: frame_for(replace(msgs["fup"], domain=4), bench.gm.transport),
                         earliest=answer.sent.frame.sideband_cycle + 700, label="Follow_Up in domain 4")

    peer.policy = policy

    def also(index, sent):
        if index in (1, 2):
            peer.request(at_cycle=sent.frame.last_cycle + 1500, domain=0)
        if index == 3:
            peer.request(at_cycle=sent.frame.last_cycle + 1500)

    await run_requests(bench, 5, also)
    counts = bench.pd.counts
    bench.expect(counts["DOMAIN"] == 5 * 3 + 2 and counts["RQ_ANSWER"] == 1 and counts["SAMPLE"] == 5, counts)
    expect_true_delay(bench)
    await bench.finish("domain")


@cocotb.test()
async def test_stale_and_duplicate_response(dut):
    """Each exchange is answered twice by the same peer, so the second response and Follow_Up count DUPLICATE and
    the sample comes from the first. After its close each exchange's response and Follow_Up are sent again and
    count STALE."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer
    gm = bench.gm

    def policy(answer):
        peer.answer(answer, delay=40)
        peer.answer(answer, delay=400)

    def also(index, sent):
        if index > 0:
            old = peer.answers[-2]
            for name in ("resp", "fup"):
                gm.rx.send(frame_for(old.msgs[name], gm.transport), earliest=sent.frame.last_cycle + 1200,
                           label=f"stale {name}")

    peer.policy = policy
    await run_requests(bench, 5, also)
    counts = bench.pd.counts
    bench.expect(counts["DUPLICATE"] == 10 and counts["STALE"] == 8 and counts["SAMPLE"] == 5, counts)
    expect_true_delay(bench)
    await bench.finish("stale_duplicate")


@cocotb.test()
async def test_follow_up_without_response(dut):
    """A Follow_Up whose Pdelay_Resp was lost on the way counts FUP_NO_RESP, and its request closes LOST. A
    Follow_Up after a one-step response counts FUP_NO_RESP too, and that exchange still gives its sample."""
    bench = await make_bench(dut, 80_000)
    peer = bench.peer
    gm = bench.gm

    def policy(answer):
        index = len(peer.answers) - 1
        if index in (1, 3):
            peer.answer(answer, resp=False)
        elif index == 2:
            peer.answer(answer, two_step=False)
            request = answer.sent.msg
            fup = PtpMsg(PDELAY_RESP_FU, seq_id=request.seq_id, src_port=peer.port, req_port=request.src_port,
                         body_sec=1, body_ns=2, log_interval=0x7F)
            gm.rx.send(frame_for(fup, gm.transport), earliest=answer.sent.frame.sideband_cycle + 600,
                       label="Follow_Up after a one-step response")
        else:
            peer.answer(answer)

    peer.policy = policy
    await run_requests(bench, 5)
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
    peer = bench.peer
    plan = {1: None, 2: dict(fup=False), 5: None, 6: dict(delay=2000)}

    def policy(answer):
        index = len(peer.answers) - 1
        if plan.get(index, {}) is not None:
            peer.answer(answer, **plan.get(index, {}))

    peer.policy = policy
    await run_requests(bench, 4)
    # a restart forgets the request left outstanding, so the new timeout never meets an older one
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
    bench.gm.answer = True
    peer = bench.peer
    gm = bench.gm
    stray = [PtpMsg(PDELAY_RESP, seq_id=5, src_port=peer.port, req_port=OWN_PORT, flags=TWO_STEP_FLAG),
             PtpMsg(PDELAY_RESP_FU, seq_id=5, src_port=peer.port, req_port=OWN_PORT)]
    for index in range(3):
        peer.request(at_cycle=bench.env.cycle() + 100)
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
    Delay_Req is sent, and Delay_Resps, whether for our identity or another, are counted in P2P_DELAY_RESP and in
    no engine counter, while the peer delay exchanges go on."""
    bench = await make_bench(dut, 90_000, two_step=True)
    gm = bench.gm
    for index in range(4):
        for req_port in (OWN_PORT, OTHER_PORT):
            resp = PtpMsg(DELAY_RESP, seq_id=index, src_port=gm.port, req_port=req_port, body_sec=1, body_ns=index)
            gm.rx.send(frame_for(resp, gm.transport), earliest=bench.env.cycle() + 50, label="Delay_Resp")
        await syncs(bench, 4)
    await run_requests(bench, 2)
    await bench.catch_up()
    counts = bench.pd.counts
    engine = bench.engine.counts
    bench.expect(counts["P2P_DELAY_RESP"] == 8 and counts["SAMPLE"] >= 2, counts)
    bench.expect(engine["MEAS"] == 16 and engine["DELAY_RESP"] == 0 and engine["DREQ"] == 0, engine)
    bench.expect(not any(m.sm_fresh for m in bench.engine.measurements), "a measurement carried a delay exchange")
    bench.expect(not bench.frames_of(DELAY_REQ), "a Delay_Req was sent")
    await bench.finish("peer_to_peer")

