"""PTP engine and Delay_Req transmitter at the top level, against the grandmaster and the engine model."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from ptp_env import CSR_TO_UNIT, ENG, ENG_COUNTER_BASE, OWN_CLOCK, OWN_PORT_NUMBER, TSTX, PtpBench, TxConfig

from lh_model.ptp import (
    ENGINE_COUNTERS, PARSE_MSG_DELAY, SYNC, EngineConfig, PtpMsg, Transport, frame_for, port_id,
)
from lh_model.regs import regs
from lh_model.tod import Ts

L_FAST = -18  # Sync every 2^-18 s (1,272 cycles), Delay_Req delays of 0 to 1,023 cycles
GM_DEFAULTS = dict(log_interval=L_FAST, delay_ms=700 << 16, delay_sm=650 << 16, correction_max=3000 << 16)
OTHER_GM = port_id(0x00AA_BBFF_FECC_DDEE, 2)
R = regs()


async def make_bench(dut, watchdog, engine=None, tx_cfg=None, offset_ns=12_345.5, **gm):
    engine_cfg = EngineConfig(**dict(dict(learn=True, dreq_every=1), **(engine or {})))
    bench = await PtpBench.create(dut, watchdog, gm_kwargs=dict(GM_DEFAULTS, **gm), engine_cfg=engine_cfg,
                                  tx_cfg=tx_cfg)
    bench.align_master(offset_ns)
    return bench


async def syncs(bench, count, **kwargs):
    """`count` Syncs one Sync interval apart; returns their records."""
    gm = bench.gm
    records = []
    start = bench.env.cycle() + 2
    interval = gm.interval_cycles(kwargs.get("log_interval"))
    for index in range(count):
        at = start + index * interval
        records.append(gm.sync_nowait(at_cycle=at, **kwargs))
        while bench.env.cycle() < at + interval - 4:
            await RisingEdge(bench.dut.clk)
    return records


async def check_bus_error(bench, offset_ns):
    """With the servo off the slave runs at the nominal rate, so slave minus master from the time bus is the
    offset that align_master set, less the master's frequency error times the time since."""
    top = bench.dut.dut
    await RisingEdge(bench.dut.clk)
    cycle = bench.env.cycle() - 1
    bus = int(top.u_tod.o_tod.value)
    now = Ts.from_bits(bus >> 6)
    error = bench.gm.bus_error(now, cycle)
    elapsed_ns = (cycle - bench.aligned_at) * 3
    expected = -offset_ns * 65536 - float(bench.gm.freq) * elapsed_ns * 65536
    bench.expect(abs(error - expected) < 2 * 65536,
                 f"slave minus master {error / 65536:.3f} ns, expected {expected / 65536:.3f} ns")


async def exchange_run(dut, name, count, two_step, transport=None, tx_cfg=None, freq_ppb=0.0, check_every=4,
                       auto=False, offset_ns=12_345.5, **gm_extra):
    gm_kwargs = dict(two_step=two_step, freq_ppb=freq_ppb, **gm_extra)
    if transport is not None:
        gm_kwargs["transport"] = transport
    bench = await make_bench(dut, 40_000 + count * 2_000, tx_cfg=tx_cfg, offset_ns=offset_ns, **gm_kwargs)
    if auto:
        # the grandmaster's own Sync loop, and the slave-minus-master error from the time bus at the end
        gm = bench.gm
        first = bench.env.cycle() + 2
        gm.start_syncs(count, first_cycle=first)
        await ClockCycles(dut.clk, count * gm.interval_cycles())
        gm.stop_syncs()
        await check_bus_error(bench, offset_ns)
    for block in range(0, 0 if auto else count, check_every):
        await syncs(bench, min(check_every, count - block))
        await bench.settle()
        await bench.check_last(f"after Sync block {block}: ")
    await bench.settle()
    counts = bench.engine.counts
    bench.expect(counts["MEAS"] == count and counts["DELAY_RESP"] >= count // 2, counts)
    bench.expect(any(m.sm_fresh for m in bench.engine.measurements), "no measurement carried a fresh delay")
    await bench.finish(name)
    return bench


@cocotb.test()
async def test_two_step_exchanges(dut):
    """Two-step Syncs from the grandmaster's own loop with a Delay_Req after every Sync, over L2, master 15 ppm
    fast: every descriptor and measurement, the counters, the last-measurement registers, the cycle of every
    Delay_Req request, every Delay_Req byte for byte and through tshark, and the grandmaster's time against the
    time bus."""
    await exchange_run(dut, "two_step", 12, True, freq_ppb=15_000.0, auto=True)


@cocotb.test()
async def test_one_step_exchanges(dut):
    """One-step Syncs over IPv4 with a tag, and Delay_Reqs over IPv4/UDP with a VLAN tag, DSCP, TTL and a transmit
    latency, master 20 ppm slow, with path delay variation in both directions."""
    tx_cfg = TxConfig(transport=1, vlan=True, vid=77, pcp=5, src_mac=0x0200_0000_0A0B, src_ip4=0xC0A8_0A02,
                      dscp=46, hop_limit=8, clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, tx_latency=123 << 16)
    await exchange_run(dut, "one_step", 12, False, transport=Transport("ipv4", ((0x8100, 5, 0),)), tx_cfg=tx_cfg,
                       freq_ppb=-20_000.0, var_ms=200 << 16, var_sm=150 << 16)


@cocotb.test()
async def test_ipv6_exchanges_with_backpressure(dut):
    """Two-step Syncs over IPv6 and Delay_Reqs over IPv6/UDP (UDP checksum checked by tshark) with random
    transmit backpressure, random sideband delays and Delay_Req every second Sync."""
    tx_cfg = TxConfig(transport=2, vlan=True, vid=4000, pcp=7, src_mac=0x0200_0000_0C0D,
                      src_ip6=0xFE80_0000_0000_0000_0000_00FF_FE00_0C0D, dscp=63, hop_limit=255, udp_src_port=40000,
                      clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, domain=0, tx_latency=(55 << 16) + 123)
    bench = await make_bench(dut, 90_000, engine=dict(dreq_every=2), tx_cfg=tx_cfg,
                             transport=Transport("ipv6", ((0x88A8, 100, 0), (0x8100, 200, 3))), two_step=True,
                             tx_backpressure=0.6, sideband_delay=(1, 12), freq_ppb=3_000.0)
    await syncs(bench, 24)
    await bench.settle()
    bench.expect(bench.engine.counts["DREQ"] >= 10, f"only {bench.engine.counts['DREQ']} Delay_Reqs")
    stalls = sum(len(frame.beat_cycles) < frame.last_cycle - frame.first_cycle + 1
                 for frame, _, _ in bench.dreq_frames)
    bench.expect(stalls >= 3, "backpressure never stalled a Delay_Req inside the frame")
    await bench.finish("ipv6_backpressure")


@cocotb.test()
async def test_phase_step_while_follow_up_in_flight(dut):
    """A register phase step between a two-step Sync and its Follow_Up: that measurement is discarded and counted
    in EPOCH_SYNC, and the next Sync measures normally in the new epoch. Then steps between a completed delay
    exchange and the next Sync: the exchange is dropped and counted in EPOCH_DELAY."""
    bench = await make_bench(dut, 60_000, two_step=True, engine=dict(dreq_every=0))
    await syncs(bench, 3)
    await bench.settle()
    record = bench.gm.sync_nowait(at_cycle=bench.env.cycle() + 2, fu_delay=400)
    while record.sync.last_cycle is None:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 40)
    await bench.env.step((1000 << 16) + 0x1234)
    await bench.settle()
    await bench.check_engine("after the step: ")
    await syncs(bench, 3)
    await bench.settle()
    await bench.check_last("after the step: ")
    counts = dict(bench.engine.counts)
    assert counts["EPOCH_SYNC"] == 1 and counts["FOLLOW_UP"] == 7 and counts["MEAS"] == 6, counts
    assert bench.engine.last.epoch == 1
    # a step between a completed delay exchange and the next Sync: the exchange is dropped (EPOCH_DELAY)
    await bench.configure_engine(dreq_every=1)
    for _ in range(2):
        dreqs = len(bench.gm.dreqs)
        bench.gm.sync_nowait(at_cycle=bench.env.cycle() + 2)
        while len(bench.gm.dreqs) == dreqs or not all(f.sent for f in bench.gm.dreqs[-1].responses):
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 40)
        await bench.env.step(-(300 << 16))
        await ClockCycles(dut.clk, 40)
    await syncs(bench, 2)
    await bench.settle()
    counts = bench.engine.counts
    bench.expect(counts["EPOCH_DELAY"] == 2 and bench.engine.last.epoch == 3, counts)
    await bench.finish("phase_step")


@cocotb.test()
async def test_delay_resp_to_another_port(dut):
    """Each Delay_Resp first comes addressed to another port identity (counted in RESP_PORT), then the right one,
    which still pairs."""
    bench = await make_bench(dut, 60_000, two_step=False)
    gm = bench.gm

    def policy(record):
        wrong = gm.delay_resp(record, req_port=port_id(OWN_CLOCK, OWN_PORT_NUMBER + 1))
        wrong_clock = gm.delay_resp(record, req_port=port_id(OWN_CLOCK ^ (1 << 40), OWN_PORT_NUMBER))
        return [wrong, wrong_clock, gm.delay_resp(record)]

    gm.resp_policy = policy
    await syncs(bench, 10)
    await bench.settle()
    counts = bench.engine.counts
    bench.expect(counts["RESP_PORT"] >= 2 * counts["DREQ"] - 2 and counts["DELAY_RESP"] >= counts["DREQ"] - 1,
                 counts)
    await bench.finish("resp_other_port")


# New port identities for the Delay_Reqs they are written under: a portNumber alone, a clockIdentity alone
# (CLOCK_ID_LO staged, CLOCK_ID_HI committing), then both
IDENTITY_WRITES = {
    1: (OWN_CLOCK, 0x00A5),
    3: (0x5A02_00FF_FE00_F00D, 0x00A5),
    5: (0x0A0B_0CFF_FE0D_0E0F, 0x8001),
}
WRONG_T4_NS = 1000


@cocotb.test()
async def test_identity_write_between_request_and_response(dut):
    """The grandmaster answers every Delay_Req, and under three of them CLOCK_ID, PORT_NUMBER or both are written
    after the request and before its response arrives. Each of those gets a response addressed to the new identity
    first, which must be counted in RESP_PORT, then the one addressed to the identity its Delay_Req carried, which
    must be taken. The next Delay_Req must carry the new identity, byte for byte and through tshark, and be
    answered normally. Every counter is compared with the engine model."""
    bench = await make_bench(dut, 80_000, two_step=True, resp_delay=(50, 90))
    gm = bench.gm
    env = bench.env
    written = {}  # Delay_Req index -> its identity writes as env.csr_writes recorded them

    async def write_identity(index, clock, number):
        first = len(env.csr_writes)
        old_clock, old_number = bench.identity.at(env.cycle())
        if clock != old_clock:
            await bench.write(TSTX["CLOCK_ID_LO"], clock & 0xFFFF_FFFF)
            await bench.write(TSTX["CLOCK_ID_HI"], clock >> 32)
        if number != old_number:
            await bench.write(TSTX["PORT_NUMBER"], number)
        written[index] = env.csr_writes[first:]

    def policy(record):
        index = len(gm.dreqs) - 1
        if index not in IDENTITY_WRITES:
            return [gm.delay_resp(record)]
        clock, number = IDENTITY_WRITES[index]
        cocotb.start_soon(write_identity(index, clock, number))
        # a microsecond off, so that taking it instead of the right one would show in the measurements
        wrong = gm.delay_resp(record, req_port=port_id(clock, number))
        wrong.body_ns += WRONG_T4_NS if wrong.body_ns < 10**9 - WRONG_T4_NS else -WRONG_T4_NS
        return [wrong, gm.delay_resp(record)]

    gm.resp_policy = policy
    await syncs(bench, 8)
    await bench.settle()

    # each write lands after its request and before the first response is compared
    for index, (clock, number) in IDENTITY_WRITES.items():
        bench.expect(index + 1 < len(gm.dreqs), f"test set-up: no Delay_Req after the write under Delay_Req {index}")
        bench.expect(index in written, f"test set-up: the identity writes under Delay_Req {index} did not finish")
        if index + 1 >= len(gm.dreqs) or index not in written:
            continue
        request = bench.offers[index][1]
        landed = [wr.cycle + CSR_TO_UNIT for wr in written[index]
                  if wr.addr in (TSTX["CLOCK_ID_HI"], TSTX["PORT_NUMBER"])]
        first_resp = gm.dreqs[index].responses[0]
        compared = first_resp.last_cycle + PARSE_MSG_DELAY + 2
        bench.expect(landed and request < min(landed) and max(landed) < compared,
                     f"test set-up: identity under Delay_Req {index} reached the units in cycles {landed}, not "
                     f"between its request in cycle {request} and the response compared in cycle {compared}")
        bench.expect(max(landed, default=0) < bench.offers[index + 1][1],
                     f"test set-up: Delay_Req {index + 1} was requested before the new identity was in force")
        old = gm.dreqs[index].msg.src_port
        carried = gm.dreqs[index + 1].msg.src_port
        bench.expect(old != port_id(clock, number), f"test set-up: Delay_Req {index} already carries the new identity")
        bench.expect(carried == port_id(clock, number),
                     f"Delay_Req {index + 1} carries identity {carried:#x}, written {port_id(clock, number):#x}")

    # the exchanges the measurements carry hold the true t4 of a Delay_Req, never a misaddressed one's
    true_t4 = {record.t4 for record in gm.dreqs}
    carried = [meas.t4 for meas in bench.engine.measurements if meas.t4 is not None]
    bench.expect(carried and all(t4.units() in true_t4 for t4 in carried),
                 f"the model's exchanges carry t4 {[str(t4) for t4 in carried if t4.units() not in true_t4]}, "
                 f"which no Delay_Req arrived at")
    counts = bench.engine.counts
    requests = len(gm.dreqs)
    bench.expect(counts["RESP_PORT"] == len(IDENTITY_WRITES), f"RESP_PORT {counts['RESP_PORT']} in the model")
    bench.expect(counts["DELAY_RESP"] == requests and counts["DREQ"] == requests and counts["DREQ_LOST"] == 0,
                 f"{requests} Delay_Reqs, model counts {counts}")
    seen = await bench.check_engine("identity writes: ")
    bench.expect(seen["RESP_PORT"] == len(IDENTITY_WRITES) and seen["DELAY_RESP"] == requests,
                 f"RESP_PORT reads {seen['RESP_PORT']} and DELAY_RESP {seen['DELAY_RESP']} for {requests} requests "
                 f"and {len(IDENTITY_WRITES)} identity writes")
    await bench.finish("identity_write")


@cocotb.test()
async def test_unanswered_delay_req_expires(dut):
    """DR-04: a Delay_Req that is never answered expires, counted lost, when the next one is due, and the next one
    is sent; a Delay_Resp for it that comes later is stale. Then the same with the timeout register."""
    bench = await make_bench(dut, 90_000, two_step=True)
    gm = bench.gm
    silent = {1, 2}
    late = []

    def policy(record):
        index = len(gm.dreqs) - 1
        if index in silent:
            late.append(gm.delay_resp(record))
            return []
        return [gm.delay_resp(record)]

    gm.resp_policy = policy
    await syncs(bench, 6)
    await bench.settle()
    # the answers to the silent ones, long after they expired
    for resp in late:
        gm.rx.send(frame_for(resp, gm.transport), label="late Delay_Resp")
    await bench.settle()
    await bench.check_engine("next due: ")
    counts = dict(bench.engine.counts)
    # the late answers are older than the Delay_Resps accepted since, so they are stale
    assert counts["DREQ_LOST"] >= 2 and counts["STALE"] >= 2, counts
    # the timeout register: lost after 300 cycles, well before the next due time
    silent.update(range(len(gm.dreqs), len(gm.dreqs) + 3))
    await bench.configure_engine(dreq_timeout=300, dreq_seed=0x0BAD_F00D)
    await syncs(bench, 5)
    await bench.settle()
    bench.expect(bench.engine.counts["DREQ_LOST"] >= counts["DREQ_LOST"] + 3, "fewer than three requests lost")
    timeouts = [entry for entry in bench.engine.log if entry[1] == "lost" and entry[2]["cycle"] + 300 == entry[0]]
    bench.expect(timeouts, "no request was lost by the timeout")
    await bench.finish("dreq_expiry")


# Bits of the engine's STATUS register
STATUS_REQ_STATE = 0x30
STATUS_REQ_OUTSTANDING = 1 << 6
DREQ_LOST = ENG_COUNTER_BASE + 4 * ENGINE_COUNTERS.index("DREQ_LOST")
DELAY_RESP = ENG_COUNTER_BASE + 4 * ENGINE_COUNTERS.index("DELAY_RESP")
LOWERED_AGE = 500  # age of the unanswered request when the timeout is lowered
LOWERED_TIMEOUT = 300
LOWERED_BOUND = 28  # cycles from the register write by which the status and counter reads have returned
# For a DREQ_TIMEOUT write whose later handshake is in cycle h: the request is lost in h + 2, DREQ_LOST and
# evt_dreq_lost move in h + 4, and the enabled interrupt bit raises o_irq two cycles later.
LOWERED_LOST = 2
LOWERED_COUNTED = 4
LOWERED_IRQ = 6


def _high(handle):
    try:
        return int(handle.value) == 1
    except ValueError:
        return False


@cocotb.test()
async def test_lowered_timeout_ends_outstanding_request(dut):
    """A Delay_Req left unanswered with the timeout off, then DREQ_TIMEOUT written below its age: the request ends
    as lost in the cycle the new value arrives rather than at the next due time, and the next Delay_Req completes
    normally."""
    bench = await make_bench(dut, 60_000, engine=dict(dreq_every=4), two_step=True)
    gm = bench.gm
    env = bench.env

    def policy(record):
        if len(gm.dreqs) == 2:
            return []
        return [gm.delay_resp(record)]

    gm.resp_policy = policy
    gm.start_syncs(16, first_cycle=env.cycle() + 2)

    # only the Delay_Req lost bit drives the interrupt pin
    irq_high = []
    env.cycle_hooks.append(lambda edge: irq_high.append(edge - 1) if _high(dut.irq) else None)
    await bench.write("LH_GLOBAL_IRQ_STATUS", 0xFFFF)
    await bench.write("LH_GLOBAL_IRQ_ENABLE", R.LH_IRQ_DREQ_LOST_MASK)

    # the second request goes out and is never answered
    while len(gm.dreqs) < 2:
        await RisingEdge(dut.clk)
    asked = bench.seen_dreq[-1]
    while env.cycle() < asked + LOWERED_AGE:
        await RisingEdge(dut.clk)
    status = await bench.read(ENG["STATUS"])
    lost = await bench.read(DREQ_LOST)
    bench.expect(status & STATUS_REQ_OUTSTANDING, f"request of cycle {asked} not outstanding: STATUS {status:#x}")
    bench.expect(not irq_high, f"o_irq high in cycles {irq_high[:4]} before the timeout was lowered")

    # the timeout lowered below the request's age
    await bench.configure_engine(restart=False, dreq_timeout=LOWERED_TIMEOUT)
    written = env.csr_writes[-1].cycle
    reads = []
    for addr in (ENG["STATUS"], DREQ_LOST):
        value = await bench.read(addr)
        reads.append((env.csr_reads[-1].ar_cycle + 1, addr, value))
    read_at = env.cycle()
    requests = len(gm.dreqs)
    bench.expect(read_at <= written + LOWERED_BOUND, f"test set-up: reads took until cycle {read_at}")
    bench.expect(requests == 2, "test set-up: the next request came before the reads")

    # each read against the cycle in which the register block sampled it
    for sampled, addr, value in reads:
        if addr == DREQ_LOST:
            want = lost + int(sampled >= written + LOWERED_COUNTED)
            bench.expect(value == want, f"DREQ_LOST {value} sampled in cycle {sampled}, {lost} before the timeout "
                                        f"was lowered in cycle {written}, expected {want}")
        else:
            bench.expect(sampled >= written + LOWERED_COUNTED, f"test set-up: STATUS sampled in cycle {sampled}, "
                                                               f"before the loss is counted")
            bench.expect(not value & (STATUS_REQ_STATE | STATUS_REQ_OUTSTANDING),
                         f"request of cycle {asked} still outstanding in cycle {sampled}, {sampled - written} "
                         f"cycles after DREQ_TIMEOUT was lowered to {LOWERED_TIMEOUT} at age {written - asked}: "
                         f"STATUS {value:#x}")
    rise = irq_high[0] if irq_high else None
    bench.expect(rise == written + LOWERED_IRQ,
                 f"o_irq rose in cycle {rise}, expected {written + LOWERED_IRQ} for the request lost in cycle "
                 f"{written + LOWERED_LOST} (DREQ_TIMEOUT write handshake in cycle {written})")
    await bench.write("LH_GLOBAL_IRQ_ENABLE", 0)

    # the next request completes normally within the new timeout
    responses = await bench.read(DELAY_RESP)
    while len(gm.dreqs) < 3:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, LOWERED_TIMEOUT + 100)
    status = await bench.read(ENG["STATUS"])
    bench.expect(await bench.read(DELAY_RESP) == responses + 1, "the next Delay_Req was not answered")
    bench.expect(await bench.read(DREQ_LOST) == lost + 1, "the next Delay_Req was lost")
    bench.expect(not status & STATUS_REQ_OUTSTANDING, f"the next request still outstanding: STATUS {status:#x}")
    gm.stop_syncs()
    await bench.settle()
    model_lost = [entry[0] for entry in bench.engine.log if entry[1] == "lost" and entry[2]["cycle"] == asked]
    bench.expect(model_lost == [written + LOWERED_LOST],
                 f"the engine model ends the request of cycle {asked} in cycles {model_lost}, expected "
                 f"{written + LOWERED_LOST}")
    await bench.finish("dreq_timeout_lowered")


@cocotb.test()
async def test_lost_duplicate_and_stale_messages(dut):
    """A lost Sync (its Follow_Up alone), a lost Follow_Up (the Sync replaced by the next), a duplicate Sync, a
    stale Sync, a duplicate Follow_Up, a duplicate Delay_Resp, a Sync without its receive sideband and a Sync
    whose correction is out of range, each counted, with good measurements around."""
    bench = await make_bench(dut, 80_000, two_step=True)
    gm = bench.gm
    gm.resp_policy = lambda record: [gm.delay_resp(record), gm.delay_resp(record)]
    await syncs(bench, 2)
    await syncs(bench, 1, drop_sync=True)
    await syncs(bench, 1, drop_fu=True)
    await syncs(bench, 2)
    last = gm.syncs[-1]
    await syncs(bench, 1, seq_id=last.seq_id, two_step=False)
    await syncs(bench, 1, seq_id=(last.seq_id - 5) & 0xFFFF, two_step=False)
    record = (await syncs(bench, 1))[0]
    gm.rx.send(frame_for(record.fu_msg, gm.transport), label="duplicate Follow_Up")
    # a Sync without the receive sideband (SOF not ok), and one whose correction is two seconds (out of range)
    record = gm.sync_nowait(at_cycle=bench.env.cycle() + 2, two_step=False)
    record.sync.sideband = False
    await ClockCycles(dut.clk, 300)
    huge = PtpMsg(SYNC, seq_id=gm.next_seq, src_port=gm.port, correction=(2 * 10**9) << 16, body_sec=0,
                  body_ns=5000, log_interval=L_FAST)
    gm.next_seq = (gm.next_seq + 1) & 0xFFFF
    gm.rx.send(frame_for(huge, gm.transport), label="Sync with a correction of 2 s")
    await syncs(bench, 2)
    await bench.settle()
    counts = bench.engine.counts
    bench.expect(counts["FUP_NO_SYNC"] == 1 and counts["SYNC_NO_FUP"] == 1, counts)
    bench.expect(counts["DUPLICATE"] >= 3 and counts["STALE"] == 1, counts)
    bench.expect(counts["SOF_BAD"] == 1 and counts["RANGE"] == 1, counts)
    await bench.finish("lost_dup_stale")


@cocotb.test()
async def test_foreign_domain_and_master(dut):
    """Syncs, Follow_Ups and Delay_Resps of another domain and of another master are counted and change nothing;
    the engine's domain register moves the accepted domain."""
    bench = await make_bench(dut, 80_000, two_step=True, engine=dict(domain=4), domain=4)
    gm = bench.gm
    await syncs(bench, 2)
    await syncs(bench, 1, domain=5)
    await syncs(bench, 1, port=OTHER_GM)
    await syncs(bench, 1, fu_domain=0)
    await syncs(bench, 1, fu_port=OTHER_GM)
    gm.resp_policy = lambda record: [gm.delay_resp(record, domain=3), gm.delay_resp(record, src_port=OTHER_GM),
                                     gm.delay_resp(record)]
    await syncs(bench, 3)
    await bench.settle()
    await bench.check_last("domain 4: ")
    # domain 0 now: the grandmaster's domain-4 messages are foreign
    await bench.configure_engine(domain=0)
    await syncs(bench, 2)
    gm.domain = 0
    gm.resp_policy = None
    await syncs(bench, 3)
    await bench.settle()
    counts = bench.engine.counts
    bench.expect(counts["DOMAIN"] >= 6 and counts["MASTER"] >= 4, counts)
    await bench.finish("foreign")


@cocotb.test()
async def test_missing_transmit_sideband(dut):
    """The transmit sideband withheld for two Delay_Reqs: each is abandoned after the transmit timeout, counted in
    the transmitter and the engine and raised as an interrupt, and the next one goes out; with backpressure, and
    a stray sideband between frames counted as stray."""
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, timeout=150)
    # a Delay_Req every second Sync, so that the abandon comes well before the next one is due
    bench = await make_bench(dut, 80_000, engine=dict(dreq_every=2), two_step=True, tx_cfg=tx_cfg,
                             tx_backpressure=0.3)
    gm = bench.gm
    gm.tx.withhold = lambda index: index in (1, 3)
    await bench.write("LH_GLOBAL_IRQ_STATUS", 0xFFFF_FFFF)
    await syncs(bench, 12)
    await bench.settle()
    gm.tx.stray(bench.env.cycle() + 5, lane=9)
    await ClockCycles(dut.clk, 20)
    status = await bench.read("LH_GLOBAL_IRQ_STATUS")
    assert status >> 10 & 1, f"IRQ_STATUS {status:#x} lacks the Delay_Req lost bit"
    tx = {name: await bench.read(TSTX[name]) for name in ("CNT_REQUESTS", "CNT_FRAMES", "CNT_SIDEBANDS",
                                                         "CNT_ABANDONED", "CNT_REFUSED", "CNT_STRAY", "STATUS")}
    frames = len(bench.dreq_frames)
    expected = dict(CNT_REQUESTS=frames, CNT_FRAMES=frames, CNT_SIDEBANDS=frames - 2, CNT_ABANDONED=2,
                    CNT_REFUSED=0, CNT_STRAY=1)
    for name, value in expected.items():
        if tx[name] != value:
            bench.error(f"transmitter {name} reads {tx[name]}, expected {value}")
    if tx["STATUS"] >> 16 != bench.tx_seq:
        bench.error(f"transmitter NEXT_SEQ reads {tx['STATUS'] >> 16}, expected {bench.tx_seq}")
    await bench.settle()
    bench.expect(bench.engine.counts["DREQ_ABANDONED"] == 2, bench.engine.counts)
    await bench.finish("sideband_missing")


@cocotb.test()
async def test_master_learned_and_programmed(dut):
    """learn = 1: the first Sync's source is learned and another master is foreign, until a restart learns
    again. learn = 0: only the programmed identity is taken. The master-in-use registers follow."""
    bench = await make_bench(dut, 90_000, two_step=True)
    gm = bench.gm
    await syncs(bench, 2)
    await syncs(bench, 2, port=OTHER_GM)
    await bench.settle()
    await check_master(bench, gm.port, status_bits=0x3)
    await bench.restart()
    await syncs(bench, 2, port=OTHER_GM)
    await syncs(bench, 1)
    await bench.settle()
    await check_master(bench, OTHER_GM, status_bits=0x3)
    await bench.configure_engine(learn=False, master_port=gm.port)
    await syncs(bench, 2, port=OTHER_GM)
    await syncs(bench, 3)
    await bench.settle()
    await check_master(bench, gm.port, status_bits=0x1)
    await bench.settle()
    bench.expect(bench.engine.counts["MASTER"] >= 6, bench.engine.counts)
    await bench.finish("master_identity")


async def check_master(bench, expected, status_bits):
    words = [await bench.read(ENG[name]) for name in ("MASTER_USE_CLOCK_LO", "MASTER_USE_CLOCK_HI",
                                                     "MASTER_USE_PORT")]
    seen = (words[1] << 48) | (words[0] << 16) | (words[2] & 0xFFFF)
    if seen != expected:
        bench.error(f"master in use reads {seen:#x}, expected {expected:#x}")
    status = await bench.read(ENG["STATUS"])
    if status & 0x3 != status_bits:
        bench.error(f"STATUS master bits read {status & 3:#x}, expected {status_bits:#x}")


@cocotb.test()
async def test_restart_in_mid_exchange(dut):
    """A PTP restart while a two-step Sync waits for its Follow_Up, and another while a Delay_Req is outstanding:
    the Follow_Up and the Delay_Resp that follow find no master (learning starts over), the counters keep their
    values, and the next exchanges work."""
    bench = await make_bench(dut, 80_000, two_step=True, resp_delay=(300, 300))
    gm = bench.gm
    await syncs(bench, 3)
    await bench.settle()
    before = await bench.check_engine("before the restart: ")
    # Sync pending (Follow_Up 500 cycles later), restart in between
    record = gm.sync_nowait(at_cycle=bench.env.cycle() + 2, fu_delay=500)
    while record.sync.last_cycle is None:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 30)
    await bench.restart()
    await bench.settle()
    await bench.check_engine("after the restart: ")
    # a Delay_Req outstanding at a restart: sent, its Delay_Resp 300 cycles after the sideband
    offers = len(bench.offers)
    gm.sync_nowait(at_cycle=bench.env.cycle() + 2)
    while len(bench.offers) == offers:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 100)
    await bench.restart()
    await syncs(bench, 4)
    await bench.settle()
    counts = bench.engine.counts
    # the Follow_Up and the Delay_Resp after each restart come before any Sync, so they find no master
    bench.expect(counts["MASTER"] == before["MASTER"] + 2 and counts["SYNC"] > before["SYNC"] + 4, counts)
    await bench.finish("restart")


@cocotb.test()
async def test_block_reset_in_mid_exchange(dut):
    """A hard reset while a Follow_Up is due and a Delay_Req is held by the MAC in mid-frame: the transmit stream
    drops, the counters and the last measurement read zero, a register read and write held through the reset are
    taken right after it, a Sync whose first beat is in the first cycle after reset is parsed, and after
    programming the exchanges work again."""
    bench = await make_bench(dut, 90_000, two_step=True, resp_delay=(400, 400))
    gm = bench.gm
    dut_ = bench.dut
    await syncs(bench, 3)
    # a Sync whose Follow_Up comes after its Delay_Req, and that Delay_Req held by the MAC in mid-frame
    offers = len(bench.offers)
    record = gm.sync_nowait(at_cycle=bench.env.cycle() + 2, fu_delay=1200)
    while len(bench.offers) == offers:
        await RisingEdge(dut_.clk)
    gm.tx.backpressure = 1.0
    # the Follow_Up and any Delay_Resp still queued are lost with the reset; a frame on the wire finishes first
    gm.rx.queue.clear()
    while gm.rx.current is not None:
        await RisingEdge(dut_.clk)
    await ClockCycles(dut_.clk, 60)
    bench.expect(record.follow_up.cycle is None, "the Follow_Up went out before the reset")
    bench.expect(int(dut_.tim_tx_tvalid.value) == 1 and not gm.tx.frames[len(bench.dreq_frames):],
                 "no Delay_Req was held in mid-frame at the reset")
    gm.answer = False
    # register accesses held through the reset, and a Sync in the first cycle after it
    held = {}

    def at_first(first):
        # driven inside the reset, after the register master has dropped its own requests
        dut_.csr_araddr.value = ENG_COUNTER_BASE  # the engine's SYNC counter
        dut_.csr_arvalid.value = 1
        dut_.csr_rready.value = 1
        dut_.csr_awaddr.value = ENG["DREQ_EVERY"]
        dut_.csr_awvalid.value = 1
        dut_.csr_wdata.value = 7
        dut_.csr_wstrb.value = 0xF
        dut_.csr_wvalid.value = 1
        dut_.csr_bready.value = 1
        held["sync"] = gm.sync_nowait(at_cycle=first, two_step=False, lane=3)

    first = await bench.hard_reset(6, at_first)
    gm.tx.backpressure = 0.0
    seen = {}
    for _ in range(12):
        await RisingEdge(dut_.clk)
        cycle = bench.env.cycle() - 1
        for name in ("ar", "aw", "w"):
            if int(getattr(dut_, f"csr_{name}valid").value) and int(getattr(dut_, f"csr_{name}ready").value):
                seen.setdefault(name, cycle)
                getattr(dut_, f"csr_{name}valid").value = 0
        if int(dut_.csr_rvalid.value) and "r" not in seen:
            seen["r"] = cycle
            seen["rdata"] = int(dut_.csr_rdata.value)
        if int(dut_.csr_bvalid.value) and "b" not in seen:
            seen["b"] = cycle
    bench.env.csr.master.read_if.r_channel.clear()
    bench.env.csr.master.write_if.b_channel.clear()
    assert held["sync"].sync.cycle == first, (held["sync"].sync.cycle, first)
    assert seen.get("ar") == first + 1 and seen.get("aw") == first + 1 and seen.get("w") == first + 1, seen
    assert seen.get("rdata") == 0, seen
    assert await bench.read(ENG["DREQ_EVERY"]) == 7
    await bench.settle()
    await bench.check_parser("after reset: ")
    await bench.check_engine("after reset: ")
    await bench.check_last("after reset: ")
    assert bench.parser.counts["CNT_SYNC"] == 1
    gm.answer = True
    await bench.reprogram(EngineConfig(learn=True, dreq_every=1),
                          TxConfig(transport=1, clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER))
    bench.align_master(777.0)
    await syncs(bench, 5)
    await bench.settle()
    bench.expect(bench.engine.counts["MEAS"] == 5 and bench.engine.counts["DELAY_RESP"] >= 2,
                 bench.engine.counts)
    await bench.finish("block_reset")


@cocotb.test()
async def test_coarse_offset(dut):
    """The master 100 s ahead: every measurement is coarse, carrying t2 - t1 as seconds, ns and subns, the
    last-measurement group says so, and every delay exchange is out of range."""
    bench = await make_bench(dut, 60_000, two_step=True, offset_ns=100e9 + 123_456.75)
    for _ in range(4):
        # one Sync at a time through the grandmaster's own coroutine
        start = bench.env.cycle()
        record = await bench.gm.sync()
        bench.expect(record.follow_up.sent and record.t1 is not None, "gm.sync returned before its Follow_Up")
        await ClockCycles(dut.clk, max(0, bench.gm.interval_cycles() - (bench.env.cycle() - start)))
    await bench.settle()
    await bench.check_last("coarse: ")
    counts = dict(bench.engine.counts)
    assert counts["COARSE"] == 4 and counts["MEAS"] == 4, counts
    await bench.settle()
    bench.expect(bench.engine.counts["RANGE"] >= 1 and bench.engine.counts["DELAY_RESP"] >= 1,
                 bench.engine.counts)
    await bench.finish("coarse")


@cocotb.test()
async def test_random_faults(dut):
    """Sixty Syncs with faults drawn at random for each: one- or two-step, lost, repeated, stale, foreign messages,
    unanswered, doubled or misaddressed Delay_Resps, withheld sidebands, other frames in between, random carriers,
    transmit backpressure, and a register step midway. Every descriptor, measurement, request, transmitter report,
    counter and Delay_Req is compared with the models."""
    tx_cfg = TxConfig(transport=1, clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, timeout=250,
                      tx_latency=77 << 16)
    bench = await make_bench(dut, 150_000, engine=dict(dreq_every=1), tx_cfg=tx_cfg, two_step=True,
                             tx_backpressure=0.2, sideband_delay=(1, 10), var_ms=300 << 16, var_sm=300 << 16,
                             freq_ppb=-7_000.0)
    gm = bench.gm
    rng = gm.rng
    withheld = set()
    gm.tx.withhold = lambda index: index in withheld

    def policy(record):
        index = len(gm.dreqs) - 1
        if rng.random() < 0.1:
            withheld.add(index + 2)
        draw = rng.random()
        if draw < 0.1:
            return []
        if draw < 0.2:
            return [gm.delay_resp(record, req_port=port_id(OWN_CLOCK, OWN_PORT_NUMBER + 9)), gm.delay_resp(record)]
        if draw < 0.3:
            return [gm.delay_resp(record), gm.delay_resp(record)]
        if draw < 0.35:
            return [gm.delay_resp(record, src_port=OTHER_GM)]
        return [gm.delay_resp(record)]

    gm.resp_policy = policy
    carriers = [Transport("l2"), Transport("ipv4", ihl=rng.randint(5, 15)), Transport("ipv6"),
                Transport("l2", ((0x88A8, 3, 0), (0x8100, 4, 0)))]
    interval = gm.interval_cycles()
    for index in range(60):
        start = bench.env.cycle() + 2
        kwargs = dict(two_step=rng.random() < 0.7, transport=rng.choice(carriers))
        draw = rng.random()
        if draw < 0.06:
            kwargs["drop_fu"] = True
        elif draw < 0.12:
            kwargs["drop_sync"] = True
        elif draw < 0.17:
            kwargs["domain"] = 9
        elif draw < 0.22:
            kwargs["port"] = OTHER_GM
        elif draw < 0.25:
            kwargs["fu_port"] = OTHER_GM
        elif draw < 0.30 and gm.syncs:
            kwargs["seq_id"] = (gm.syncs[-1].seq_id - rng.choice([0, 1, 3])) & 0xFFFF
        record = gm.sync_nowait(at_cycle=start, **kwargs)
        if rng.random() < 0.1 and record.two_step and not kwargs.get("drop_fu"):
            gm.rx.send(build=lambda cycle, lane, r=record, t=kwargs["transport"]: frame_for(r.fu_msg, t),
                       label="repeated Follow_Up")
        if rng.random() < 0.15:
            gm.rx.send(frame_for(PtpMsg(rng.choice([0xB, 0x2, 0x1]), src_port=gm.port)), label="other message")
        if index == 30:
            await ClockCycles(dut.clk, 600)
            await bench.env.step(-(rng.randint(100, 5000) << 16))
        while bench.env.cycle() < start + interval - 4:
            await RisingEdge(dut.clk)
    await bench.settle(2000)
    counts = bench.engine.counts
    bench.expect(counts["MEAS"] >= 30 and counts["DELAY_RESP"] >= 15, counts)
    await bench.finish("random_faults")
