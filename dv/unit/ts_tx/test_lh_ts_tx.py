"""Unit tests of lh_ts_tx and its register group: frames of every kind, checksums, t3, request order, timeout,
reset."""

import os
import random

import cocotb
from scapy.all import IP, Dot1Q, Ether, IPv6

from tstx_bench import (DREQ, FUP, IPV4, IPV6, KIND_NAMES, L2, PREQ, REG_WORDS, RESP, TRANSPORT_NAMES, Bench, Config,
                        Message, reg)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def make_rng(salt):
    return random.Random(SEED * 1009 + salt)


async def start(dut, rng, **tod):
    bench = Bench(dut, rng)
    await bench.start(**tod)
    return bench


@cocotb.test()
async def test_transports(dut):
    """Every transport with and without a tag, random registers, random backpressure, decoded by tshark."""
    rng = make_rng(1)
    bench = await start(dut, rng, sec=0x1234_5678_9A, ns=999_999_700, subns=0xFFF0, inc_ns=3, inc_subns=0x1234)
    bench.byte_time = rng.randrange(1 << 20, 1 << 26)
    dut.byte_time.value = bench.byte_time
    for transport in (L2, IPV4, IPV6):
        for vlan_en in (0, 1):
            await bench.configure(Config.random(rng, transport, vlan_en))
            for ready_rate in (1.0, 0.6, 0.25):
                bench.ready_rate = ready_rate
                bench.sideband_delay = (0, 6)
                dut.tod_epoch.value = bench.epoch = rng.randrange(16)
                await bench.run_requests(3)
    bench.ready_rate = 1.0
    await bench.check_counters()
    assert bench.counts["requests"] == 54 and bench.counts["abandoned"] == 0
    bench.write_pcap("transports")
    dut._log.info("%d frames over %s checked", len(bench.frames_sent), ", ".join(TRANSPORT_NAMES.values()))


@cocotb.test()
async def test_checksum_corners(dut):
    """Addresses and timestamps that push the sums through their carries, and a UDP checksum that folds to zero."""
    rng = make_rng(2)
    bench = await start(dut, rng, sec=0xFFFF_FFFF_FFF0, ns=999_999_990)
    cases = [
        Config(transport=IPV4, src_ip4=0xFFFFFFFF, dst_ip4=0xFFFFFFFF, dscp=63, hop_limit=255, timeout=40),
        Config(transport=IPV6, src_ip6=(1 << 128) - 1, dst_ip6=(1 << 128) - 1, udp_src_port=0xFFFF,
               clock_id=(1 << 64) - 1, port_number=0xFFFF, domain=255, dscp=63, hop_limit=255, timeout=40),
        Config(transport=IPV6, vlan_en=1, vlan_pcp=7, vlan_vid=4095, timeout=40),
        Config(transport=IPV4, vlan_en=1, timeout=40),
    ]
    for cfg in cases:
        await bench.configure(cfg)
        bench.ready_rate = 0.5
        await bench.run_requests(2)

    # Pick the clock identity so that the ones' complement sum of the next frame is 0xFFFF, whose checksum
    # of zero must go out as 0xFFFF. The next origin time is read from the counter at the request.
    cfg = Config(transport=IPV6, src_ip6=0x2001_0DB8 << 96, dst_ip6=0xFF0E << 112 | 0x181, timeout=40)
    await bench.configure(cfg)
    dut.tod_inc_ns.value = 0
    for _ in range(4):
        await bench.step()
    origin_sec, origin_ns = bench.tod_history[bench.cycle - 1][:2]
    seq = bench.counts["requests"] & 0xFFFF
    frame = Config(**{**cfg.__dict__, "clock_id": 0}).frame(seq, origin_sec, origin_ns)
    # Pseudo-header (addresses, length 52, next header 17), then the UDP header and the message
    words = frame[22:54] + (52).to_bytes(4, "big") + (17).to_bytes(4, "big") + frame[54:60] + bytes(2) + frame[62:106]
    total = sum(int.from_bytes(words[i:i + 2], "big") for i in range(0, len(words), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    cfg.clock_id = 0xFFFF - total
    await bench.configure(cfg)
    await bench.run_requests(1, gap=(0, 0))
    data = bench.frames_sent[-1][0]
    assert data[60:62] == b"\xff\xff", f"UDP checksum {data[60:62].hex()} where the sum folds to zero"
    dut.tod_inc_ns.value = 3
    await bench.check_counters()
    bench.write_pcap("checksum_corners")


@cocotb.test()
async def test_t3_lanes(dut):
    """t3 on every lane with the default and random byte times and latencies, across second edges and epochs."""
    rng = make_rng(3)
    bench = await start(dut, rng, sec=77, ns=999_999_900, inc_ns=3, inc_subns=0x8000)
    await bench.configure(Config(transport=L2, timeout=30, tx_latency=0x0064_0000))
    for lane_round in range(3):
        if lane_round:
            bench.byte_time = rng.getrandbits(32)
            dut.byte_time.value = bench.byte_time
            await bench.configure(Config(transport=L2, timeout=30, tx_latency=rng.getrandbits(32)))
        seen = set()
        while len(seen) < 16:
            dut.tod_epoch.value = bench.epoch = rng.randrange(16)
            dut.tod_load.value = 1
            dut.tod_load_sec.value = rng.getrandbits(40)
            dut.tod_load_ns.value = 999_999_999 - rng.randrange(200)
            dut.tod_load_subns.value = rng.getrandbits(16)
            await bench.step()
            dut.tod_load.value = 0
            bench.ready_rate = rng.choice([1.0, 0.5])
            await bench.run_requests(1, gap=(0, 3))
            seen.add(bench.requests[-1].lane)
    await bench.check_counters()
    bench.write_pcap("t3_lanes")


@cocotb.test()
async def test_timeout(dut):
    """No sideband: abandoned T + 2 cycles after the last beat and counted. A sideband at L + T is still taken."""
    rng = make_rng(4)
    bench = await start(dut, rng)
    for timeout in (0, 1, 7, 25):
        await bench.configure(Config(transport=IPV4, timeout=timeout, tx_latency=0x1000))
        bench.ready_rate = 0.7
        bench.withhold_sideband = True
        await bench.run_requests(2)
        assert all(request.done["ok"] == 0 for request in bench.requests[-2:])

        # A sideband just inside the window, then one just outside it. Without backpressure the last of the
        # six beats is accepted 14 cycles after the request.
        bench.ready_rate = 1.0
        for late in (timeout, timeout + 1):
            bench.withhold_sideband = True
            bench.request()
            await bench.step()
            request = bench.current
            bench.stray_at = {request.cycle + 14 + late}
            while request.done_cycle is None:
                await bench.step()
            bench.stray_at = set()
            assert request.last_taken == request.cycle + 14
            assert request.done["ok"] == int(late == timeout), f"timeout {timeout}, sideband at L + {late}"
            for _ in range(4):
                await bench.step()
    bench.withhold_sideband = False
    regs = await bench.read_regs(["CNT_ABANDONED", "CNT_STRAY"])
    assert regs["CNT_ABANDONED"] == 12 and regs["CNT_STRAY"] == 4, regs
    await bench.check_counters()
    bench.write_pcap("timeout")


@cocotb.test()
async def test_stray_and_refused(dut):
    """Sidebands outside the window are stray, requests while busy are refused, restart changes nothing."""
    rng = make_rng(5)
    bench = await start(dut, rng)
    await bench.configure(Config.random(rng, IPV6, 1))
    bench.ready_rate = 0.5
    bench.sideband_delay = (2, 5)
    for index in range(6):
        bench.request()
        await bench.step()
        request = bench.current
        # Stray before the first beat is accepted, refused requests and a restart pulse while busy
        bench.stray_at = {request.cycle + 3}
        for _ in range(2):
            await bench.step()
        bench.request()
        bench.pending_restart = index % 2 == 0
        await bench.step()
        while request.done_cycle is None:
            await bench.step()
        assert request.sideband is not None
        bench.stray_at = {bench.cycle + 1}
        for _ in range(3):
            await bench.step()
        bench.stray_at = set()
    assert [request.seq for request in bench.requests] == list(range(6))
    assert bench.counts["refused"] == 6 and bench.counts["stray"] == 12
    regs = await bench.read_regs(["STATUS"])
    assert regs["STATUS"] == 6 << 16, f"status {regs['STATUS']:#x}"
    await bench.check_counters()
    bench.write_pcap("stray_refused")


@cocotb.test()
async def test_register_change(dut):
    """A frame register written while a request is being built goes into the next frame. The frame in flight keeps
    the values of its request cycle and its first beat time."""
    rng = make_rng(6)
    bench = await start(dut, rng)
    cfg = Config.random(rng, IPV6, 0)
    cfg.timeout = 40
    await bench.configure(cfg)
    for offset_after in (0, 1, 2, 3, 4, 8):
        old_clock_id = cfg.clock_id
        cfg.clock_id = rng.getrandbits(64)
        bench.request()
        for _ in range(offset_after):
            await bench.step()
        bench.write(reg("CLOCK_ID_LO"), cfg.clock_id & 0xFFFFFFFF)
        bench.write(reg("CLOCK_ID_HI"), cfg.clock_id >> 32)
        await bench.step()
        request = bench.current
        while request.done_cycle is None:
            await bench.step()
        assert request.cfg.clock_id == old_clock_id, f"request in {request.cycle} took a later write"
        assert request.first_valid == request.cycle + 9, f"first beat {request.first_valid}"
        await bench.run_requests(1)
        assert bench.requests[-1].cfg.clock_id == cfg.clock_id

    # A write in the cycle of the request, and one in the cycle before it
    for before in (0, 1):
        cfg.domain = (cfg.domain + 1) % 256
        bench.write(reg("DOMAIN"), cfg.domain)
        for _ in range(before):
            await bench.step()
        bench.request()
        await bench.step()
        request = bench.current
        while request.done_cycle is None:
            await bench.step()
        assert (request.cfg.domain == cfg.domain) == (before == 1), f"write {before} cycles before the request"

    # Changes after the first beat, and the latency and timeout registers
    bench.request()
    await bench.step()
    request = bench.current
    while request.first_valid is None:
        await bench.step()
    cfg.domain = (cfg.domain + 1) % 256
    bench.write(reg("DOMAIN"), cfg.domain)
    while request.done_cycle is None:
        await bench.step()
    await bench.run_requests(2)
    assert bench.requests[-1].cfg.domain == cfg.domain
    await bench.check_counters()
    bench.write_pcap("register_change")


@cocotb.test()
async def test_writes_every_cycle(dut):
    """A frame register write in every cycle, groups and transport included, through back-to-back requests with
    backpressure. Every frame carries the values of its request cycle and keeps its first beat time."""
    rng = make_rng(12)
    bench = await start(dut, rng, sec=0x55_0000_0000, ns=999_990_000)
    await bench.configure(Config.random(rng, IPV6, 1))
    frame_names = [name for name, _, _, frame in REG_WORDS if frame]
    writes = 0
    cycles = 0
    for ready_rate in (1.0, 0.5):
        bench.ready_rate = ready_rate
        issued = 0
        while issued < 40 or bench.current.done_cycle is None:
            # One write in every cycle. UDP source ports below 319 would make tshark try another dissector first.
            name = rng.choice(frame_names)
            if name == "CTRL":
                value = rng.choice([L2, IPV4, IPV6, IPV6, 3]) | (rng.randrange(2) << 4)
            elif name == "UDP_SRC_PORT":
                value = rng.choice([319, rng.randrange(1024, 65536)])
            else:
                value = rng.getrandbits(32)
            bench.write(reg(name), value)
            writes += 1
            if issued < 40 and not bench.pending_req and int(dut.dreq_busy.value) == 0:
                if bench.current is None or bench.current.done_cycle is not None:
                    bench.request()
                    issued += 1
            await bench.step()
            cycles += 1
            assert not bench.csr_ops, f"cycle {bench.cycle}: a write was left over"
    assert len(bench.requests) == 80 and writes == cycles, (len(bench.requests), writes, cycles)
    transports = {request.cfg.transport for request in bench.requests}
    assert transports >= {L2, IPV4, IPV6}, transports
    await bench.check_counters()
    bench.write_pcap("writes_every_cycle")
    dut._log.info("%d frames checked against %d register writes", len(bench.frames_sent), writes)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """A one-cycle reset in mid-frame ends it with no outcome, and a request in the first cycle after works."""
    rng = make_rng(7)
    bench = await start(dut, rng, sec=5, ns=123_456_789)
    for cut_beat in (1, 2, 3):
        cfg = Config.random(rng, rng.choice([IPV4, IPV6]), rng.randrange(2))
        await bench.configure(cfg)
        bench.ready_rate = 0.6
        await bench.run_requests(1)
        bench.request()
        await bench.step()
        request = bench.current
        while len(request.beats) < cut_beat:
            await bench.step()
        await bench.reset(1)
        assert int(dut.tx_tvalid.value) == 0 and int(dut.dreq_busy.value) == 0
        assert int(dut.done_valid.value) == 0 and int(dut.sent_valid.value) == 0
        # Cycle 0: a request at once, with the register group back at its reset values
        bench.request()
        await bench.step()
        request = bench.current
        assert request.cycle == 0 and request.seq == 0 and request.origin == (0, 0)
        while request.done_cycle is None:
            await bench.step()
        assert request.first_valid == 9, f"first beat in {request.first_valid}"
        assert request.done["ok"] == 1
        await bench.check_counters()

    # A reset that changes no register: the first beat also comes in cycle 9
    await bench.reset(2)
    bench.request()
    await bench.step()
    request = bench.current
    while request.done_cycle is None:
        await bench.step()
    assert request.first_valid == 9, f"first beat in {request.first_valid}"
    await bench.check_counters()
    bench.write_pcap("reset_mid_frame")


@cocotb.test()
async def test_reset_at_rising_edge_with_beat_held(dut):
    """A one-cycle reset that changes just after the rising edges, as the top level's reset does, while a beat
    waits on a low tready. The stream drops, and a request in the first cycle after works."""
    rng = make_rng(11)
    bench = await start(dut, rng, sec=5, ns=123_456_789)
    await bench.configure(Config.random(rng, IPV4, 0))
    bench.ready_rate = 0.0
    bench.request()
    await bench.step()
    while not int(dut.tx_tvalid.value):
        await bench.step()
    await bench.step()
    await bench.reset(1, at_rising_edge=True)
    assert int(dut.tx_tvalid.value) == 0 and int(dut.dreq_busy.value) == 0
    bench.ready_rate = 1.0
    bench.request()
    await bench.step()
    request = bench.current
    assert request.cycle == 0
    while request.done_cycle is None:
        await bench.step()
    assert request.done["ok"] == 1
    await bench.check_counters()


@cocotb.test()
async def test_registers(dut):
    """Reset values, read-back, groups that commit on their highest word, and the port identity outputs."""
    rng = make_rng(8)
    bench = await start(dut, rng)
    names = [name for name, _, _, _ in REG_WORDS]
    regs = await bench.read_regs(names + ["STATUS"])
    expected = {name: value for name, _, value, _ in REG_WORDS}
    expected["STATUS"] = 0
    assert regs == expected, f"reset values {regs}"

    for _ in range(3):
        values = {name: rng.getrandbits(32) for name in names}
        for name in names:
            bench.write(reg(name), values[name])
        await bench.drain_csr()
        regs = await bench.read_regs(names)
        masks = {name: mask for name, mask, _, _ in REG_WORDS}
        assert regs == {name: values[name] & masks[name] for name in names}, regs
        await bench.step()
        own = int(dut.cfg_own_port.value)
        assert own == ((values["CLOCK_ID_HI"] << 48) | (values["CLOCK_ID_LO"] << 16) |
                       (values["PORT_NUMBER"] & 0xFFFF))
        assert int(dut.cfg_domain.value) == values["DOMAIN"] & 0xFF

    # Staged words stay out of force until the commit word
    before = await bench.read_regs(["DST_MAC_LO", "SRC_IP6_0", "SRC_IP6_2", "CLOCK_ID_LO"])
    for name in ("DST_MAC_LO", "SRC_IP6_0", "SRC_IP6_2", "CLOCK_ID_LO"):
        bench.write(reg(name), before[name] ^ 0xA5A5_5A5A)
    await bench.drain_csr()
    assert await bench.read_regs(list(before)) == before
    bench.write(reg("DST_MAC_HI"), 0x1234)
    bench.write(reg("SRC_IP6_3"), 0x2001_0DB8)
    bench.write(reg("CLOCK_ID_HI"), 0xCAFE_F00D)
    await bench.drain_csr()
    after = await bench.read_regs(list(before))
    assert after == {name: before[name] ^ 0xA5A5_5A5A for name in before}, after

    # Reads outside the group return zero
    for offset in (reg("CTRL") - 4, reg("CNT_STRAY") + 4, 0x0800):
        bench.read(offset)
    bench.read_results = []
    await bench.drain_csr()
    assert bench.read_results == [0, 0, 0]


# Peer delay frames


def wire_identity(data):
    """Source MAC, tag, IP source, sourcePortIdentity and domainNumber of a peer delay frame, read off the wire."""
    packet = Ether(data)
    ptp = bytes(packet.lastlayer())[-54:]
    tag = packet[Dot1Q].vlan if Dot1Q in packet else None
    source = packet[IP].src if IP in packet else (packet[IPv6].src if IPv6 in packet else None)
    return packet.src, tag, source, ptp[20:30].hex(), ptp[4]


@cocotb.test()
async def test_peer_kinds_transports(dut):
    """Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up beside Delay_Req in every transport with and without a tag,
    random registers, answer fields and backpressure, checked byte for byte, by scapy and by tshark."""
    rng = make_rng(21)
    bench = await start(dut, rng, sec=0x2_0000_0000, ns=999_999_500, inc_ns=3, inc_subns=0x4321)
    for transport in (L2, IPV4, IPV6, 3):
        for vlan_en in (0, 1):
            await bench.configure(Config.random(rng, transport, vlan_en))
            for ready_rate in (1.0, 0.4):
                bench.ready_rate = ready_rate
                bench.sideband_delay = (0, 6)
                bench.pd_log_interval = rng.randrange(-128, 128)
                dut.tod_epoch.value = bench.epoch = rng.randrange(16)
                bench.want_preq()
                await bench.until_idle()
                await bench.exchange(rng)
                await bench.run_requests(1)
    kinds = [request.kind for request in bench.requests]
    assert all(kinds.count(kind) == 16 for kind in (DREQ, PREQ, RESP, FUP)), kinds
    await bench.check_counters()
    bench.write_pcap("peer_kinds")
    dut._log.info("%d frames of all four kinds checked", len(bench.frames_sent))


@cocotb.test()
async def test_peer_checksum_corners(dut):
    """Answer fields of all ones and all zeros, and a Pdelay_Resp whose UDP sum folds to zero, over IPv6."""
    rng = make_rng(22)
    bench = await start(dut, rng, sec=0xFFFF_FFFF_FFF0, ns=999_999_990)
    ones = Message(RESP, seq=0xFFFF, sec=(1 << 48) - 1, ns=999_999_999, correction=-1, req_port=(1 << 80) - 1)
    zeros = Message(RESP)
    for cfg in (Config(transport=IPV6, src_ip6=(1 << 128) - 1, udp_src_port=0xFFFF, clock_id=(1 << 64) - 1,
                       port_number=0xFFFF, domain=255, dscp=63, timeout=40),
                Config(transport=IPV4, src_ip4=0xFFFFFFFF, dscp=63, vlan_en=1, timeout=40)):
        await bench.configure(cfg)
        for message in (ones, zeros):
            bench.want_resp(Message(**message.__dict__))
            await bench.until_idle()
            bench.want_fup(Message(**{**message.__dict__, "kind": FUP}))
            await bench.until_idle()

    # Choose the correction of the next Pdelay_Resp so that its ones' complement sum is 0xFFFF, whose checksum of
    # zero must go out as 0xFFFF. The correction's low word is left free and set last.
    cfg = Config(transport=IPV6, src_ip6=0x2001_0DB8 << 96, timeout=40)
    await bench.configure(cfg)
    message = Message(RESP, seq=0x1234, sec=0x1_0000, ns=5_000, req_port=0xABCD << 64)
    frame = cfg.frame_of(message)
    words = frame[22:54] + (62).to_bytes(4, "big") + (17).to_bytes(4, "big") + frame[54:60] + bytes(2) + frame[62:116]
    total = sum(int.from_bytes(words[i:i + 2], "big") for i in range(0, len(words), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    message.correction = 0xFFFF - total
    bench.want_resp(message)
    await bench.until_idle()
    data = bench.frames_sent[-1][0]
    assert data[60:62] == b"\xff\xff", f"UDP checksum {data[60:62].hex()} where the sum folds to zero"
    await bench.check_counters()
    bench.write_pcap("peer_checksum_corners")


@cocotb.test()
async def test_request_order(dut):
    """Requests that wait together are taken Follow_Up first, then our own with Delay_Req before Pdelay_Req, then
    Pdelay_Resp. A Delay_Req pulse that meets a Follow_Up is refused, and a Follow_Up waits for an ok report of
    a Pdelay_Resp."""
    rng = make_rng(23)
    bench = await start(dut, rng)
    await bench.configure(Config.random(rng, IPV4, 1))
    bench.ready_rate = 0.7

    # An ok Pdelay_Resp report, then the Follow_Up, Pdelay_Req and another Pdelay_Resp waiting, and a Delay_Req
    # pulse in the cycle the transmitter is free
    bench.want_resp(Message.random_answer(rng, RESP))
    await bench.step()
    response = bench.current
    assert response.kind == RESP
    while response.done_cycle is None:
        await bench.step()
    assert response.done["ok"]
    bench.want_fup(Message.random_answer(rng, FUP))
    bench.want_preq()
    bench.want_resp(Message.random_answer(rng, RESP))
    refused = bench.counts["refused"]
    bench.request()
    await bench.until_idle()
    order = [request.kind for request in bench.requests[-3:]]
    assert order == [FUP, PREQ, RESP], [KIND_NAMES[kind] for kind in order]
    assert bench.counts["refused"] == refused + 1, "the Delay_Req pulse that met the Follow_Up"

    # Delay_Req, Pdelay_Req and Pdelay_Resp together: in that order
    bench.want_preq()
    bench.want_resp(Message.random_answer(rng, RESP))
    bench.request()
    await bench.until_idle()
    order = [request.kind for request in bench.requests[-3:]]
    assert order == [DREQ, PREQ, RESP], [KIND_NAMES[kind] for kind in order]

    # Own requests keep coming while answers wait, then the answers go
    bench.want_resp(Message.random_answer(rng, RESP))
    bench.want_preq()
    await bench.step()
    for _ in range(3):
        while bench.current.done_cycle is None:
            await bench.step()
        bench.want_preq()
        await bench.step()
    await bench.until_idle()
    order = [request.kind for request in bench.requests[-5:]]
    assert order == [PREQ, PREQ, PREQ, PREQ, RESP], [KIND_NAMES[kind] for kind in order]

    # Requests withdrawn before they are taken, as the engine does at a PTP restart, are never sent
    bench.request()
    await bench.step()
    held = bench.current
    bench.want_preq()
    bench.want_resp(Message.random_answer(rng, RESP))
    bench.pending_restart = True
    await bench.step()
    bench.preq_waiting = False
    bench.resp_waiting = None
    await bench.until_idle(extra=20)
    assert bench.requests[-1] is held and held.kind == DREQ, "a withdrawn request was taken"

    # A Follow_Up after an abandoned Pdelay_Resp waits until the next ok report, and a Pdelay_Resp is taken past it
    await bench.exchange(rng)
    bench.withhold_sideband = True
    abandoned = await bench.exchange(rng, follow_up=False)
    assert not abandoned.done["ok"]
    bench.withhold_sideband = False
    bench.want_fup(Message.random_answer(rng, FUP))
    for _ in range(30):
        await bench.step()
    assert bench.fup_waiting is not None and bench.current is abandoned, "the Follow_Up must wait"
    bench.want_resp(Message.random_answer(rng, RESP))
    await bench.until_idle()
    order = [request.kind for request in bench.requests[-2:]]
    assert order == [RESP, FUP], [KIND_NAMES[kind] for kind in order]
    await bench.check_counters()
    bench.write_pcap("request_order")


@cocotb.test()
async def test_follow_up_copy(dut):
    """Register writes between a Pdelay_Resp and its Follow_Up, with our own requests in between: the Follow_Up
    carries the Pdelay_Resp's identity, addresses, tag, domain and transport, and the others the new values."""
    rng = make_rng(24)
    bench = await start(dut, rng)
    for transport in (L2, IPV4, IPV6):
        before = Config.random(rng, transport, rng.randrange(2))
        await bench.configure(before)
        response = await bench.exchange(rng, follow_up=False)
        after = Config.random(rng, rng.choice((L2, IPV4, IPV6)), rng.randrange(2))
        await bench.configure(after)
        bench.want_preq()
        await bench.until_idle()
        await bench.run_requests(1)
        answer = Message.random_answer(rng, FUP)
        answer.seq = response.seq
        bench.want_fup(answer)
        # Writes of the identity in every cycle while the Follow_Up is taken and built
        for _ in range(12):
            bench.write(reg("CLOCK_ID_LO"), rng.getrandbits(32))
            bench.write(reg("CLOCK_ID_HI"), rng.getrandbits(32))
            bench.write(reg("PORT_NUMBER"), rng.getrandbits(16))
        await bench.until_idle()
        await bench.drain_csr()
        assert [request.kind for request in bench.requests[-4:]] == [RESP, PREQ, DREQ, FUP]

        # On the wire: the Follow_Up repeats its Pdelay_Resp's addresses, tag, identity and domain, which the
        # register writes since then have changed
        sent = [data for data, _ in bench.frames_sent[-4:]]
        resp_fields = wire_identity(sent[0])
        assert wire_identity(sent[3]) == resp_fields, (wire_identity(sent[3]), resp_fields)
        assert wire_identity(sent[1]) != resp_fields, "the writes did not change the Pdelay_Req's identity"
    await bench.check_counters()
    bench.write_pcap("follow_up_copy")


@cocotb.test()
async def test_peer_missing_sideband(dut):
    """No sideband for each kind: abandoned T + 2 cycles after the last beat, reported with ok 0 and counted as a
    peer delay abandon, with no Delay_Req abandon pulse. A Pdelay_Resp abandoned lets no Follow_Up in."""
    rng = make_rng(25)
    bench = await start(dut, rng)
    for transport in (L2, IPV4, IPV6):
        for timeout in (0, 5, 21):
            cfg = Config.random(rng, transport, rng.randrange(2))
            cfg.timeout = timeout
            await bench.configure(cfg)
            bench.ready_rate = rng.choice((1.0, 0.5))
            bench.withhold_sideband = True
            bench.want_preq()
            await bench.until_idle()
            response = await bench.exchange(rng, follow_up=False)
            assert not bench.fup_allowed
            bench.withhold_sideband = False
            response = await bench.exchange(rng, follow_up=False)
            bench.withhold_sideband = True
            answer = Message.random_answer(rng, FUP)
            answer.seq = response.seq
            bench.want_fup(answer)
            await bench.until_idle()
            bench.withhold_sideband = False
            assert [request.done["ok"] for request in bench.requests[-4:]] == [0, 0, 1, 0]
            assert [request.kind for request in bench.requests[-4:]] == [PREQ, RESP, RESP, FUP]
    assert bench.counts["pd_abandoned"] == 27 and bench.counts["abandoned"] == 0
    await bench.check_counters()
    bench.write_pcap("peer_missing_sideband")


@cocotb.test()
async def test_multiword_commit(dut):
    """Lower words of the MAC, IPv6 and clockIdentity groups wait for their highest word, read back the value in
    force meanwhile, and frames of every kind carry only committed values. Byte strobes on a commit word keep
    the other bytes in force."""
    rng = make_rng(26)
    bench = await start(dut, rng)
    cfg = Config.random(rng, IPV6, 0)
    await bench.configure(cfg)
    groups = {"DST_MAC_HI": ["DST_MAC_LO"], "SRC_MAC_HI": ["SRC_MAC_LO"], "CLOCK_ID_HI": ["CLOCK_ID_LO"],
              "SRC_IP6_3": ["SRC_IP6_0", "SRC_IP6_1", "SRC_IP6_2"],
              "DST_IP6_3": ["DST_IP6_0", "DST_IP6_1", "DST_IP6_2"]}
    for commit, lower in groups.items():
        names = lower + [commit]
        before = await bench.read_regs(names)
        for name in lower:
            bench.write(reg(name), rng.getrandbits(32))
        await bench.drain_csr()
        assert await bench.read_regs(names) == before, f"{commit}: staged words read back"
        # The bench checks every frame against the values in force, which leave out the staged words
        bench.want_preq()
        await bench.until_idle()
        await bench.run_requests(1)

        # A byte write on the commit word takes in the staged words and keeps its other bytes
        value = rng.getrandbits(32)
        strb = rng.choice((0x1, 0x2, 0x4, 0x8, 0x3, 0xC))
        bench.write(reg(commit), value, strb)
        await bench.drain_csr()
        after = await bench.read_regs(names)
        expected = {name: bench.shadow.in_force[name] for name in names}
        assert after == expected, f"{commit}: read back {after}, expected {expected}"
        await bench.exchange(rng)
        await bench.run_requests(1)
    await bench.check_counters()
    bench.write_pcap("multiword_commit")


@cocotb.test()
async def test_peer_reset_mid_frame(dut):
    """A reset in mid-frame of each peer delay kind ends the frame with no report, no ready pulse goes out in
    reset, and requests held through it are taken in the first cycle after, the Pdelay_Req with sequenceId 0.
    The Follow_Up permission does not survive the reset."""
    rng = make_rng(27)
    bench = await start(dut, rng, sec=9, ns=1_000)
    for cut_kind in (PREQ, RESP, FUP):
        await bench.configure(Config.random(rng, rng.choice((IPV4, IPV6)), rng.randrange(2)))
        bench.ready_rate = 0.6
        bench.want_preq()
        await bench.until_idle()
        await bench.exchange(rng, follow_up=False)
        if cut_kind == PREQ:
            bench.want_preq()
        elif cut_kind == RESP:
            bench.want_resp(Message.random_answer(rng, RESP))
        else:
            bench.want_fup(Message.random_answer(rng, FUP))
        await bench.step()
        request = bench.current
        assert request.kind == cut_kind
        cut_beat = rng.randrange(1, 4)
        while len(request.beats) < cut_beat:
            await bench.step()

        # Requests that wait through the reset, and a Follow_Up that has lost its permission
        bench.want_preq()
        bench.want_resp(Message.random_answer(rng, RESP))
        bench.want_fup(Message.random_answer(rng, FUP))
        await bench.reset(rng.randrange(1, 3))
        assert int(dut.tx_tvalid.value) == 0 and int(dut.dreq_busy.value) == 0
        assert int(dut.pd_done_valid.value) == 0 and int(dut.pd_sent_valid.value) == 0
        await bench.step()
        request = bench.current
        assert request.cycle == 0 and request.kind == PREQ and request.seq == 0 and request.origin == (0, 0)
        # The Follow_Up goes only once the Pdelay_Resp taken after the reset has reported ok
        await bench.until_idle()
        after = bench.requests[-3:]
        assert [request.kind for request in after] == [PREQ, RESP, FUP]
        assert after[1].done["ok"] and after[2].cycle > after[1].done_cycle
        assert after[2].first_valid == after[2].cycle + 9
        await bench.check_counters()
    bench.write_pcap("peer_reset_mid_frame")
