"""Delay_Req frames while the transmitter's frame registers are rewritten at the register port's full rate."""

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from env import Levels
from ptp_env import OWN_CLOCK, OWN_PORT_NUMBER, TSTX, TX_FIRST_BEAT, PtpBench, TxConfig, _bits, bring_up
from test_engine import GM_DEFAULTS, syncs

from lh_model.grandmaster import capture_path, tshark_check
from lh_model.ptp import EngineConfig

# A frame carries the registers on the transmitter's input in its request cycle
FIELDS_FROM = 0
# With BREADY held high the register port takes a write every three cycles
WRITE_SPACING = 3
# A write whose later handshake is in cycle h reaches the units in cycle h + 2
CSR_TO_UNIT = 2

# Multi-word groups: the staged words and the word that commits them
GROUPS = {
    "DST_MAC_HI": ["DST_MAC_LO"],
    "SRC_MAC_HI": ["SRC_MAC_LO"],
    "SRC_IP6_3": ["SRC_IP6_0", "SRC_IP6_1", "SRC_IP6_2"],
    "DST_IP6_3": ["DST_IP6_0", "DST_IP6_1", "DST_IP6_2"],
    "CLOCK_ID_HI": ["CLOCK_ID_LO"],
}
SINGLE = ["CTRL", "VLAN_TCI", "SRC_IP4", "DST_IP4", "IP_TRAFFIC", "UDP_SRC_PORT", "PORT_NUMBER", "DOMAIN"]
STAGED = {word for words in GROUPS.values() for word in words}
FRAME_REGS = SINGLE + [word for commit, words in GROUPS.items() for word in words + [commit]]
RESET = {
    "CTRL": 0, "VLAN_TCI": 0, "DST_MAC_LO": 0x1900_0000, "DST_MAC_HI": 0x011B, "SRC_MAC_LO": 0, "SRC_MAC_HI": 0,
    "SRC_IP4": 0, "DST_IP4": 0xE000_0181, "SRC_IP6_0": 0, "SRC_IP6_1": 0, "SRC_IP6_2": 0, "SRC_IP6_3": 0,
    "DST_IP6_0": 0x0000_0181, "DST_IP6_1": 0, "DST_IP6_2": 0, "DST_IP6_3": 0xFF0E_0000, "IP_TRAFFIC": 0x0100,
    "UDP_SRC_PORT": 319, "CLOCK_ID_LO": 0, "CLOCK_ID_HI": 0, "PORT_NUMBER": 1, "DOMAIN": 0,
}
# Bits above each register's fields, which the register drops on write
UPPER = {"CTRL": 0xFFFF_FFE0, "VLAN_TCI": 0xFFFF_0000, "DST_MAC_HI": 0xFFFF_0000, "SRC_MAC_HI": 0xFFFF_0000,
         "IP_TRAFFIC": 0xFFFF_0000, "UDP_SRC_PORT": 0xFFFF_0000, "PORT_NUMBER": 0xFFFF_0000, "DOMAIN": 0xFFFF_FF00}
TRANSPORT_NAMES = {0: "L2", 1: "IPv4", 2: "IPv6", 3: "L2"}
# Transports of consecutive sets, each differing from the one before. With the tag on in every other set, eight
# sets give each transport with and without the tag.
TRANSPORT_CYCLE = (1, 2, 3, 0, 2, 1, 0, 3)


def config_of(words, tx_latency, timeout):
    """The frame the transmitter builds from register words, as a TxConfig."""
    return TxConfig(
        transport=words["CTRL"] & 3, vlan=bool(words["CTRL"] >> 4 & 1), vid=words["VLAN_TCI"] & 0xFFF,
        pcp=words["VLAN_TCI"] >> 13 & 7, dst_mac=(words["DST_MAC_HI"] & 0xFFFF) << 32 | words["DST_MAC_LO"],
        src_mac=(words["SRC_MAC_HI"] & 0xFFFF) << 32 | words["SRC_MAC_LO"], src_ip4=words["SRC_IP4"],
        dst_ip4=words["DST_IP4"], src_ip6=sum(words[f"SRC_IP6_{n}"] << (32 * n) for n in range(4)),
        dst_ip6=sum(words[f"DST_IP6_{n}"] << (32 * n) for n in range(4)), dscp=words["IP_TRAFFIC"] & 0x3F,
        hop_limit=words["IP_TRAFFIC"] >> 8 & 0xFF, udp_src_port=words["UDP_SRC_PORT"] & 0xFFFF,
        clock_id=words["CLOCK_ID_HI"] << 32 | words["CLOCK_ID_LO"], port_number=words["PORT_NUMBER"] & 0xFFFF,
        domain=words["DOMAIN"] & 0xFF, tx_latency=tx_latency, timeout=timeout)


def next_set(rng, previous, index):
    """Frame register words that differ from `previous` in every field, with random bits above the fields. The
    transport follows TRANSPORT_CYCLE with `index` and the tag alternates."""
    words = {}
    for name in FRAME_REGS:
        while True:
            value = rng.getrandbits(32)
            if name == "CTRL":
                value = (value & UPPER[name]) | TRANSPORT_CYCLE[index % 8] | (index + 1) % 2 << 4
            if fields_differ(name, value, previous[name]):
                break
        words[name] = value
    return words


def fields_differ(name, new, old):
    """Every field of the register differs, and every byte of an address, identity or port number."""
    if name == "VLAN_TCI":
        return (new & 0xFFF) != (old & 0xFFF) and (new >> 13 & 7) != (old >> 13 & 7)
    if name == "IP_TRAFFIC":
        return (new & 0x3F) != (old & 0x3F) and (new >> 8 & 0xFF) != (old >> 8 & 0xFF)
    if name == "CTRL":
        return (new & 3) != (old & 3) and (new >> 4 & 1) != (old >> 4 & 1)
    keep = ~UPPER.get(name, 0) & 0xFFFF_FFFF
    return all((new ^ old) >> (8 * k) & 0xFF for k in range(4) if keep >> (8 * k) & 0xFF)


def write_order(rng, words):
    """The writes of one set: groups and single registers in random order, each group's staged words first."""
    units = [[name] for name in SINGLE] + [rng.sample(staged, len(staged)) + [commit]
                                            for commit, staged in GROUPS.items()]
    rng.shuffle(units)
    return [(name, words[name]) for unit in units for name in unit]


class RegisterHistory:
    """The frame registers on the transmitter's input, cycle by cycle, from the writes the register port took."""

    def __init__(self):
        self.force = dict(RESET)
        self.staged = {name: RESET[name] for name in STAGED}
        self.levels = Levels(dict(self.force))
        self.changes = []  # cycles in which some frame register changed on the input
        self.writes = []  # handshake cycles of the frame register writes
        by_addr = {TSTX[name]: name for name in FRAME_REGS}
        self.by_addr = by_addr

    def on_write(self, wr):
        name = self.by_addr.get(wr.addr & 0xFFFC)
        if name is None:
            return
        if wr.strb != 0xF:
            raise ValueError("the history follows whole-word writes only")
        self.writes.append(wr.cycle)
        if name in STAGED:
            self.staged[name] = wr.data
            return
        new = dict(self.force)
        new[name] = wr.data
        for word in GROUPS.get(name, []):
            new[word] = self.staged[word]
        cycle = wr.cycle + CSR_TO_UNIT
        if any((new[k] ^ self.force[k]) & ~UPPER.get(k, 0) for k in new):
            self.changes.append(cycle)
        self.force = new
        self.levels.set(cycle, new)

    def at(self, cycle):
        return self.levels.at(cycle)


# Field decode of a Delay_Req by the transmitter's layout


def frame_fields(data):
    """Every field of a Delay_Req frame by name, from the byte offsets of the transmitter's layout table."""

    def num(offset, size):
        return int.from_bytes(data[offset:offset + size], "big")

    fields = {"length": len(data), "dst_mac": num(0, 6), "src_mac": num(6, 6)}
    at = 12
    if num(12, 2) == 0x8100:
        tci = num(14, 2)
        fields.update(tpid=0x8100, pcp=tci >> 13, dei=tci >> 12 & 1, vid=tci & 0xFFF)
        at = 16
    fields["ethertype"] = ethertype = num(at, 2)
    at += 2
    if ethertype == 0x0800:
        fields.update(ip_version_ihl=num(at, 1), ip_dscp=num(at + 1, 1) >> 2, ip_ecn=num(at + 1, 1) & 3,
                      ip_total_length=num(at + 2, 2), ip_id=num(at + 4, 2), ip_flags_offset=num(at + 6, 2),
                      ip_ttl=num(at + 8, 1), ip_protocol=num(at + 9, 1), ip_checksum=num(at + 10, 2),
                      ip_src=num(at + 12, 4), ip_dst=num(at + 16, 4))
        at += 20
    elif ethertype == 0x86DD:
        word = num(at, 4)
        fields.update(ip6_version=word >> 28, ip6_dscp=word >> 22 & 0x3F, ip6_ecn=word >> 20 & 3,
                      ip6_flow=word & 0xFFFFF, ip6_payload_length=num(at + 4, 2), ip6_next=num(at + 6, 1),
                      ip6_hop_limit=num(at + 7, 1), ip6_src=num(at + 8, 16), ip6_dst=num(at + 24, 16))
        at += 40
    if ethertype in (0x0800, 0x86DD):
        fields.update(udp_sport=num(at, 2), udp_dport=num(at + 2, 2), udp_length=num(at + 4, 2),
                      udp_checksum=num(at + 6, 2))
        at += 8
    fields.update(ptp_type=num(at, 1), ptp_version=num(at + 1, 1), ptp_length=num(at + 2, 2),
                  ptp_domain=num(at + 4, 1), ptp_reserved=num(at + 5, 1), ptp_flags=num(at + 6, 2),
                  ptp_correction=num(at + 8, 8), ptp_type_specific=num(at + 16, 4), ptp_clock=num(at + 20, 8),
                  ptp_port=num(at + 28, 2), ptp_seq=num(at + 30, 2), ptp_control=num(at + 32, 1),
                  ptp_log_interval=num(at + 33, 1), ptp_origin_sec=num(at + 34, 6), ptp_origin_ns=num(at + 40, 4),
                  padding=data[at + 44:])
    return fields


class ChurnBench(PtpBench):
    """The PTP bench with frames expected from the register history at their requests, which are taken from
    the engine's request pulses instead of the first beats."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.history = RegisterHistory()
        self.env.csr_write_hooks.append(self.history.on_write)
        self.request_log = []  # request cycles from the probe, never pruned
        self.origins = []  # bus time of each request cycle
        self.sent_log = []  # (cycle, sequenceId) of dreq_sent
        self.done_log = []  # (cycle, fields) of dreq_done
        self.frame_log = []  # (request, first beat offered, frame, expected config)
        self.env.cycle_hooks.append(self._log_requests)

    def _log_requests(self, edge):
        cycle = edge - 1
        if self.env.rst_low(cycle):
            return
        if _bits(self.probe["dreq_req"]) == 1:
            self.request_log.append(cycle)
            self.origins.append(self.env.tod.bus(cycle)[0])
            self._push(cycle + 1, "sent", (len(self.request_log) - 1) & 0xFFFF)
        if _bits(self.probe["dreq_sent_valid"]) == 1:
            self.sent_log.append((cycle, _bits(self.probe["dreq_sent_seq"])))

    def _on_offer(self, cycle):
        index = len(self.offers)
        if index >= len(self.request_log):
            self.error(f"a Delay_Req's first beat in cycle {cycle} without a request")
            request, time = cycle - TX_FIRST_BEAT, self.env.tod.bus(cycle - TX_FIRST_BEAT)[0]
        else:
            request, time = self.request_log[index], self.origins[index]
        self.requests_seen.append(request)
        seq = index & 0xFFFF
        self.tx_seq = (index + 1) & 0xFFFF
        self.offers.append((cycle, request, seq, time))
        if cycle != request + TX_FIRST_BEAT:
            self.error(f"Delay_Req seq {seq}: first beat in cycle {cycle}, {cycle - request} cycles after its request "
                       f"in cycle {request}, not {TX_FIRST_BEAT}")

    def config_at(self, cycle):
        return config_of(self.history.at(cycle), self.tx_cfg.tx_latency, self.tx_cfg.timeout)

    def _on_tx_frame(self, frame):
        index = len(self.dreq_frames)
        if index >= len(self.offers):
            self.error(f"transmit frame without an offered first beat (last beat in cycle {frame.last_cycle})")
            return
        offered, request, seq, origin = self.offers[index]
        cfg = self.config_at(request + FIELDS_FROM)
        expected = cfg.frame(seq, origin.sec, origin.ns)
        self.dreq_frames.append((frame, expected, request))
        self.frame_log.append((request, offered, frame, cfg))
        if frame.data != expected:
            self.error(f"Delay_Req seq {seq} requested in cycle {request}, first beat in {offered}: "
                       + self.explain(frame.data, expected, request, offered, seq, origin))
        self._check_sent(frame, seq)

    def explain(self, seen, expected, request, offered, seq, origin):
        """The fields that differ, and the cycles near the request and the first beat whose registers give the
        whole frame seen."""
        got = frame_fields(seen)
        want = frame_fields(expected)
        names = [name for name in want if got.get(name) != want[name]] + [name for name in got if name not in want]
        parts = [f"{name} {got.get(name)!r}, expected {want.get(name)!r}" for name in names[:6]]
        if len(names) > 6:
            parts.append(f"and {len(names) - 6} more fields")
        cycles = sorted(set(range(request - 20, request + 21)) | set(range(offered - 20, offered + 3)))
        fits = [c for c in cycles if self.config_at(c).frame(seq, origin.sec, origin.ns) == seen]
        ranges = []
        for c in fits:
            if ranges and ranges[-1][1] == c - 1:
                ranges[-1][1] = c
            else:
                ranges.append([c, c])
        where = ", ".join(f"r{a - request:+d}" if a == b else f"r{a - request:+d} to r{b - request:+d}"
                          for a, b in ranges)
        parts.append(f"the frame fits the registers of {where or 'no cycle near r or the first beat'}")
        return "; ".join(parts)

    def check_delay_reqs(self, name):
        """Every Delay_Req through tshark, each against its own request's registers."""
        frames = [frame.data for frame, _, _ in self.dreq_frames]
        if not frames:
            self.error("no Delay_Req was sent")
            return
        expected = []
        for (request, _, _, cfg), (_, _, seq, origin) in zip(self.frame_log, self.offers):
            exp = dict(seq=seq, domain=cfg.domain, clock=cfg.clock_id, port=cfg.port_number,
                       transport=TRANSPORT_NAMES[cfg.transport], origin_sec=origin.sec, origin_ns=origin.ns,
                       flags=0, correction_ns=0, correction_subns=0, dst_mac=cfg.dst_mac, src_mac=cfg.src_mac)
            if cfg.vlan:
                exp.update(vlan_id=cfg.vid, vlan_pcp=cfg.pcp, vlan_dei=0)
            kind = cfg.kind()
            if kind == "ipv4":
                exp.update(ip_src=cfg.src_ip4, ip_dst=cfg.dst_ip4, ip_dscp=cfg.dscp, ip_ttl=cfg.hop_limit,
                           udp_checksum=0)
            elif kind == "ipv6":
                exp.update(ip6_src=cfg.src_ip6, ip6_dst=cfg.dst_ip6, ip6_dscp=cfg.dscp, ip6_hop_limit=cfg.hop_limit)
            if kind != "l2":
                exp.update(udp_sport=cfg.udp_src_port, udp_dport=319)
            expected.append(exp)
        for problem in tshark_check(frames, expected, capture_path(name)):
            self.error(problem)


class Churn:
    """Writes the frame registers back to back through the register port, a new set after each whole set, until
    stopped."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.running = False
        self.task = None
        self.sets_written = 0

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        await self.task

    async def _run(self):
        bench = self.bench
        master = bench.env.csr.master

        async def write(name, value):
            resp = await master.write(TSTX[name], value.to_bytes(4, "little"))
            if resp is None or int(resp.resp) != 0:
                bench.error(f"write of {name} answered {resp}")

        words = dict(bench.history.force)
        queue = deque()
        in_flight = deque()
        while self.running:
            if not queue:
                words = next_set(self.rng, words, self.sets_written)
                queue.extend(write_order(self.rng, words))
                self.sets_written += 1
            # keep writes queued in the master, so that it offers the next one as soon as the port is ready
            while queue and len(in_flight) < 3:
                in_flight.append(cocotb.start_soon(write(*queue.popleft())))
            await RisingEdge(bench.dut.clk)
            while in_flight and in_flight[0].done():
                in_flight.popleft()
        for task in in_flight:
            await task


async def make_churn_bench(dut, watchdog, tx_cfg, **gm):
    env = await bring_up(dut, watchdog)
    engine_cfg = EngineConfig(learn=True, dreq_every=1, own_port=tx_cfg.own_port)
    bench = ChurnBench(env, dict(GM_DEFAULTS, **gm), engine_cfg, tx_cfg)
    bench.check_header()
    bench.gm.answer = False
    bench.gm.start()
    await bench.program()
    bench.align_master(7_654.25)
    return bench


@cocotb.test()
async def test_frame_registers_written_through_exchanges(dut):
    """The transmitter's frame registers are rewritten at the register port's full rate, set after set, through
    about twenty Delay_Req exchanges. Consecutive sets differ in every field, and the transport and the tag take all
    eight combinations. Every frame must carry the registers in force at its request, byte for byte,
    field by field and through tshark, its first beat must come exactly nine cycles after the request, and every
    request must give its frame and its report. No Delay_Req is answered, so each request is lost when the next is
    due."""
    seed = 41 + 1000 * int(cocotb.RANDOM_SEED or 0)
    rng = random.Random(seed)
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER, tx_latency=(31 << 16) + 7)
    bench = await make_churn_bench(dut, 120_000, tx_cfg, two_step=True, tx_backpressure=0.3,
                                   sideband_delay=(1, 9))
    churn = Churn(bench, rng)
    churn.start()
    churn_start = bench.env.cycle()
    await syncs(bench, 20)
    await churn.stop()
    churn_end = bench.env.cycle()
    await syncs(bench, 2)
    await bench.settle(400)

    history = bench.history
    writes = [c for c in history.writes if churn_start <= c <= churn_end]
    gaps = [b - a for a, b in zip(writes, writes[1:])]
    bench.expect(writes and max(gaps) == WRITE_SPACING,
                 f"the frame registers were written every {sorted(set(gaps))} cycles, not every {WRITE_SPACING}")
    during = [r for r in bench.request_log if writes and writes[0] <= r <= churn_end]
    bench.expect(len(during) >= 15, f"only {len(during)} requests while the registers were written")
    # requests whose registers changed one cycle either side, where taking the wrong cycle shows
    edges = sum(1 for r in during if any(abs(c - (r + FIELDS_FROM)) <= 1 for c in history.changes))
    transports = sorted({TRANSPORT_NAMES[cfg.transport] + (" (value 3)" if cfg.transport == 3 else "")
                         + ("+tag" if cfg.vlan else "") for _, _, _, cfg in bench.frame_log})
    dut._log.info(f"{len(writes)} frame register writes, {churn.sets_written} sets, {len(bench.request_log)} "
                  f"requests ({len(during)} during the writes, {edges} next to a change), frames {transports}")

    # every request gives its frame and its report, in order
    requests = len(bench.request_log)
    bench.expect(len(bench.dreq_frames) == requests, f"{requests} requests, {len(bench.dreq_frames)} frames")
    bench.expect([q for _, q in bench.sent_log] == [k & 0xFFFF for k in range(requests)],
                 f"sequenceIds {[q for _, q in bench.sent_log]} for {requests} requests")
    counts = {name: await bench.read(TSTX[name]) for name in (
        "CNT_REQUESTS", "CNT_FRAMES", "CNT_SIDEBANDS", "CNT_ABANDONED", "CNT_REFUSED", "CNT_STRAY")}
    want = dict(CNT_REQUESTS=requests, CNT_FRAMES=requests, CNT_SIDEBANDS=requests, CNT_ABANDONED=0, CNT_REFUSED=0,
                CNT_STRAY=0)
    bench.expect(counts == want, f"transmitter counters {counts}, expected {want}")
    await bench.finish("dreq_regs")
