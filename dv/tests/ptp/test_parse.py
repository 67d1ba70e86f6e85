"""PTP parser at the top level: formats, offsets, discards and line rate, through the parser's and the engine's
registers against the models."""

import cocotb
from cocotb.triggers import ClockCycles
from ptp_env import OWN_PORT, PARSE_CTRL, PtpBench

from lh_model.ptp import (
    ANNOUNCE, DELAY_REQ, DELAY_RESP, FIELD_BOUNDARIES, FOLLOW_UP, MANAGEMENT, PDELAY_REQ, PDELAY_RESP,
    PDELAY_RESP_FU, SIGNALING, SYNC, TPID_CTAG, TPID_STAG, EngineConfig, PtpMsg, Transport, build_frame,
    frame_for,
)

CARRIERS = [("l2", 5), ("ipv4", 5), ("ipv4", 6), ("ipv4", 15), ("ipv6", 5)]
TAG_TPIDS = [(), (TPID_CTAG,), (TPID_STAG,), (TPID_CTAG, TPID_CTAG), (TPID_CTAG, TPID_STAG),
             (TPID_STAG, TPID_CTAG), (TPID_STAG, TPID_STAG)]
GM_KWARGS = dict(log_interval=-18, correction_max=5000 << 16, rx_gap=3)


def tagged(bench, tpids):
    return tuple((tpid, bench.gm.rng.randrange(1, 4095), bench.gm.rng.randrange(8)) for tpid in tpids)


async def parse_bench(dut, watchdog, **kwargs):
    bench = await PtpBench.create(dut, watchdog, gm_kwargs=dict(GM_KWARGS, **kwargs.pop("gm", {})),
                                  engine_cfg=EngineConfig(learn=True, dreq_every=0), **kwargs)
    bench.align_master(2_500.25)
    return bench


@cocotb.test()
async def test_parser_matrix(dut):
    """Every carrier (L2, IPv4 with IHL 5, 6 and 15, IPv6) with 0, 1 and 2 tags of both TPIDs in every order: a
    one-step Sync whose descriptor fields come back in the last-measurement registers, a Follow_Up and a
    Delay_Resp that reach the engine's discard counters, and the parser's counters."""
    bench = await parse_bench(dut, 400_000)
    gm = bench.gm
    for kind, ihl in CARRIERS:
        for tpids in TAG_TPIDS:
            carrier = Transport(kind, tagged(bench, tpids), ihl)
            level = gm.rng.randint(-20, 5)
            record = gm.sync_nowait(at_cycle=bench.env.cycle() + 1, two_step=False, transport=carrier,
                                    log_interval=level)
            fup = PtpMsg(FOLLOW_UP, seq_id=gm.rng.randrange(1 << 16), src_port=gm.port, body_sec=1, body_ns=2)
            gm.rx.send(frame_for(fup, carrier), label=f"orphan Follow_Up {carrier.label()}")
            resp = PtpMsg(DELAY_RESP, seq_id=gm.rng.randrange(1 << 16), src_port=gm.port, req_port=OWN_PORT,
                          body_sec=3, body_ns=4)
            gm.rx.send(frame_for(resp, carrier), label=f"Delay_Resp {carrier.label()}")
            await bench.settle()
            await bench.check_last(f"{carrier.label()} Sync {record.seq_id}: ")
    await bench.check_parser("matrix: ")
    seen = await bench.check_engine("matrix: ")
    bench.expect(seen["SYNC"] == len(CARRIERS) * len(TAG_TPIDS), seen)
    bench.expect(seen["FUP_NO_SYNC"] == seen["SYNC"] and seen["RESP_UNKNOWN"] == seen["SYNC"], seen)
    # engine discards raise the PTP discard interrupt; no frame was a parser drop
    status = await bench.irq_status()
    bench.expect(status >> 9 & 1 and not status >> 8 & 1, f"IRQ_STATUS {status:#x}: want bit 9 and not bit 8")
    await bench.finish("parser_matrix")


@cocotb.test()
async def test_parser_discards(dut):
    """Fragments, IPv6 extension headers, versions, the MAC error flag, nanoseconds of 10^9, every ignored message
    class, frames that are not PTP and a disabled transport, each between good Syncs."""
    bench = await parse_bench(dut, 300_000)
    gm = bench.gm
    sync = PtpMsg(SYNC, seq_id=1, src_port=gm.port, body_sec=1)
    cases = [
        ("IPv4 first fragment", frame_for(sync, Transport("ipv4", fragment="first")), False),
        ("IPv4 later fragment", frame_for(sync, Transport("ipv4", ((TPID_STAG, 3, 0),), 7, fragment="later")), False),
        ("IPv6 hop-by-hop", frame_for(sync, Transport("ipv6", ext_header="hop")), False),
        ("IPv6 destination options", frame_for(sync, Transport("ipv6", ((TPID_CTAG, 9, 1),), ext_header="dest")),
         False),
        ("version 1", frame_for(PtpMsg(SYNC, version=1, src_port=gm.port))[:], False),
        ("version 3 over IPv6", frame_for(PtpMsg(SYNC, version=3, src_port=gm.port), Transport("ipv6")), False),
        ("MAC error", frame_for(sync, Transport("ipv4")), True),
        ("MAC error on a short frame", bytes(20), True),
        ("ns of 10^9", frame_for(PtpMsg(SYNC, src_port=gm.port, body_ns=10**9)), False),
        ("ns of 2^32 - 1 in a Delay_Resp", frame_for(PtpMsg(DELAY_RESP, req_port=OWN_PORT, body_ns=0xFFFF_FFFF)),
         False),
        ("Announce", frame_for(PtpMsg(ANNOUNCE, src_port=gm.port)), False),
        ("Signaling", frame_for(PtpMsg(SIGNALING, src_port=gm.port), Transport("ipv4")), False),
        ("Management", frame_for(PtpMsg(MANAGEMENT, src_port=gm.port), Transport("ipv6")), False),
        ("Pdelay_Req", frame_for(PtpMsg(PDELAY_REQ)), False),
        ("Pdelay_Resp", frame_for(PtpMsg(PDELAY_RESP)), False),
        ("Pdelay_Resp_Follow_Up", frame_for(PtpMsg(PDELAY_RESP_FU)), False),
        ("Delay_Req", frame_for(PtpMsg(DELAY_REQ, src_port=OWN_PORT)), False),
        ("reserved type 5", frame_for(PtpMsg(0x5)), False),
        ("reserved type 0xF", frame_for(PtpMsg(0xF), Transport("ipv4", ihl=9)), False),
        ("ARP", build_frame(bytes(28), Transport("l2", ethertype=0x0806)), False),
        ("UDP to another port", frame_for(sync, Transport("ipv4", dport=5000)), False),
        ("IPv6 UDP to another port", frame_for(sync, Transport("ipv6", dport=318)), False),
        ("three tags", frame_for(sync, Transport("l2", ((TPID_CTAG, 1, 0), (TPID_STAG, 2, 0), (TPID_CTAG, 3, 0)))),
         False),
        ("IPv4 with IHL 4", _bad_ihl(frame_for(sync, Transport("ipv4"))), False),
        ("IPv4 TCP", _ip_proto(frame_for(sync, Transport("ipv4")), 6), False),
        ("IPv4 TCP fragment", _ip_proto(frame_for(sync, Transport("ipv4", fragment="first")), 6), False),
        ("IPv6 with next header TCP", _ip6_next(frame_for(sync, Transport("ipv6")), 6), False),
        ("runt of 8 bytes", bytes(range(8)), False),
        ("header-short IPv4 fragment", frame_for(sync, Transport("ipv4", fragment="first"), pad=False)[:33], False),
        ("three-beat IPv4 fragment", frame_for(sync, Transport("ipv4", fragment="first"), pad=False)[:38], False),
    ]
    for label, data, mac_err in cases:
        gm.rx.send(data, mac_err=mac_err, label=label)
        gm.sync_nowait(at_cycle=0, two_step=False, transport=Transport(gm.rng.choice(["l2", "ipv4", "ipv6"])))
    await bench.settle()
    await bench.check_parser("discards: ")
    await bench.check_engine("discards: ")
    await bench.check_last("discards: ")
    await bench.check_timing_rx("discards: ")
    status = await bench.irq_status()
    bench.expect(status >> 8 & 1, f"IRQ_STATUS {status:#x} lacks the parser drop bit")
    # a disabled transport is not PTP, while its fragments and extension headers keep their own counters
    for enables, ctrl in (({"l2": True, "ipv4": False, "ipv6": True}, 0x5), ({"l2": False, "ipv4": True,
                                                                              "ipv6": False}, 0x2)):
        await bench.write(PARSE_CTRL, ctrl)
        await ClockCycles(dut.clk, 4)
        bench.enables = enables
        for kind in ("l2", "ipv4", "ipv6"):
            gm.sync_nowait(at_cycle=0, two_step=False, transport=Transport(kind, ((TPID_STAG, 4, 0),)))
        gm.rx.send(frame_for(sync, Transport("ipv4", fragment="first")), label="fragment, disabled")
        gm.rx.send(frame_for(sync, Transport("ipv6", ext_header="hop")), label="extension, disabled")
        await bench.settle()
        await bench.check_parser(f"enables {ctrl:#x}: ")
    await bench.write(PARSE_CTRL, 0x7)
    await ClockCycles(dut.clk, 4)
    bench.enables = {}
    gm.sync_nowait(at_cycle=0, two_step=False, transport=Transport("ipv6"))
    counts = bench.parser.counts
    bench.expect(counts["CNT_FRAGMENT"] >= 4 and counts["CNT_IPV6_EXT"] >= 4 and counts["CNT_MAC_ERR"] == 2, counts)
    await bench.finish("parser_discards")


def _bad_ihl(data):
    data = bytearray(data)
    data[14] = 0x44
    return bytes(data)


def _ip_proto(data, proto):
    data = bytearray(data)
    data[14 + 9] = proto
    return bytes(data)


def _ip6_next(data, next_header):
    data = bytearray(data)
    data[14 + 6] = next_header
    return bytes(data)


@cocotb.test()
async def test_parser_truncation(dut):
    """Sync, Follow_Up and Delay_Resp cut at every field boundary (runts, no padding) over three carriers, and
    messageLength shorter than the type's body or longer than the frame."""
    bench = await parse_bench(dut, 300_000)
    gm = bench.gm
    carriers = [Transport("l2"), Transport("ipv4", ((TPID_CTAG, 5, 0),), 6),
                Transport("ipv6", ((TPID_STAG, 6, 0), (TPID_CTAG, 7, 0)))]
    for carrier in carriers:
        for msg_type in (SYNC, FOLLOW_UP, DELAY_RESP):
            msg = PtpMsg(msg_type, seq_id=gm.rng.randrange(1 << 16), src_port=gm.port, req_port=OWN_PORT,
                         body_sec=7, body_ns=8)
            whole = frame_for(msg, carrier, pad=False)
            offset = carrier.header_len()
            for boundary in FIELD_BOUNDARIES:
                if offset + boundary < len(whole):
                    gm.rx.send(whole[:offset + boundary], label=f"{carrier.label()} type {msg_type} cut {boundary}")
            gm.rx.send(whole[:-1], label="one byte short")
        # messageLength below the body, and above the bytes present
        gm.rx.send(frame_for(PtpMsg(SYNC, length=43, src_port=gm.port), carrier), label="messageLength 43")
        gm.rx.send(frame_for(PtpMsg(DELAY_RESP, length=44, src_port=gm.port, req_port=OWN_PORT), carrier),
                   label="Delay_Resp messageLength 44")
        gm.rx.send(frame_for(PtpMsg(SYNC, length=200, src_port=gm.port), carrier), label="messageLength 200")
        # messageLength longer than the body but inside the frame (a TLV) is taken
        gm.sync_nowait(at_cycle=0, two_step=False, transport=carrier)
        await bench.settle()
        await bench.check_parser(f"{carrier.label()}: ")
    bench.expect(bench.parser.counts["CNT_TRUNCATED"] > 3 * 3 * len(FIELD_BOUNDARIES) // 2, bench.parser.counts)
    await bench.finish("parser_truncation")


@cocotb.test()
async def test_back_to_back_minimum_frames(dut):
    """Two-step Syncs and their Follow_Ups as 60-byte L2 frames with no idle cycle between frames, so a
    descriptor every four cycles: the parser and the engine take every one."""
    bench = await parse_bench(dut, 200_000, gm=dict(rx_gap=0, two_step=True, fu_delay=(0, 0)))
    gm = bench.gm
    records = []
    start = bench.env.cycle() + 10
    for index in range(40):
        records.append(gm.sync_nowait(at_cycle=start, fu_delay=4))
    # runts and non-PTP minimum frames in between, back to back as well
    for _ in range(8):
        gm.rx.send(build_frame(bytes(46), Transport("l2", ethertype=0x0800)), label="minimum non-PTP")
        gm.sync_nowait(at_cycle=0, fu_delay=4)
    await bench.settle()
    frames = [frame for frame, _ in bench.results]
    gaps = [b.cycle - a.cycle for a, b in zip(frames, frames[1:])]
    assert min(gaps) == 4, f"frames were not back to back: gaps {sorted(set(gaps))}"
    await bench.check_parser("back to back: ")
    seen = await bench.check_engine("back to back: ")
    bench.expect(seen["MEAS"] == 48 and seen["SYNC_NO_FUP"] == 0, seen)
    await bench.finish("back_to_back")


@cocotb.test()
async def test_stream_gaps_and_long_frames(dut):
    """Idle cycles inside frames (a third of the beats), long frames (a Sync with a 400-byte TLV, a Delay_Resp
    followed by 900 bytes of padding, a 1,500-byte datagram that is not PTP) and runts, on every carrier."""
    bench = await parse_bench(dut, 300_000, gm=dict(two_step=True))
    gm = bench.gm
    gm.rx.holes = 0.33
    carriers = [Transport(kind, tagged(bench, tpids), ihl) for kind, ihl in CARRIERS
                for tpids in ((), (TPID_STAG, TPID_CTAG))]
    for carrier in carriers:
        gm.sync_nowait(at_cycle=0, transport=carrier, two_step=gm.rng.random() < 0.5)
        long_sync = PtpMsg(SYNC, seq_id=gm.next_seq, src_port=gm.port, correction=77, body_sec=0, body_ns=1234,
                           tlv=bytes(range(200)) * 2)
        gm.next_seq = (gm.next_seq + 1) & 0xFFFF
        gm.rx.send(frame_for(long_sync, carrier), label="Sync with a TLV")
        resp = PtpMsg(DELAY_RESP, seq_id=gm.rng.randrange(1 << 16), src_port=gm.port, req_port=OWN_PORT, body_ns=5)
        gm.rx.send(frame_for(resp, carrier) + bytes(900), label="padded Delay_Resp")
        gm.rx.send(frame_for(PtpMsg(SYNC), Transport("ipv4", dport=9))[:60] + bytes(1440), label="long non-PTP")
        gm.rx.send(frame_for(PtpMsg(FOLLOW_UP), carrier, pad=False)[:30], label="runt")
        await bench.settle()
        await bench.check_last(f"{carrier.label()}: ")
    holes = sum(frame.last_cycle - frame.cycle + 1 > (len(frame.data) + 15) // 16 for frame, _ in bench.results)
    bench.expect(holes > len(bench.results) // 2, f"only {holes} frames had idle cycles inside")
    await bench.finish("stream_gaps")
