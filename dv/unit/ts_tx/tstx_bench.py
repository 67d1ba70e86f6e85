"""Cycle bench for lh_ts_tx behind its register group: MAC model, request log, frame and outcome checks."""

import struct

from cocotb.triggers import FallingEdge, RisingEdge
from scapy.all import IP, UDP, Dot1Q, Ether, IPv6, Raw
from scapy.utils import checksum
from scapy.layers.inet6 import in6_chksum

from lh_model.grandmaster import capture_path, tshark_check
from lh_model.regs import RegisterMap

REGS = RegisterMap()
NS_PER_SEC = 1_000_000_000
SUBNS = 1 << 16
BYTE_TIME_DEFAULT = 5_368_709
BEAT_BYTES = 16

L2, IPV4, IPV6 = 0, 1, 2
TRANSPORT_NAMES = {L2: "L2", IPV4: "IPv4", IPV6: "IPv6"}

# Cycles from a taken request to its first beat
REQ_TO_FIRST = 9


def reg(name):
    return REGS.values["LH_TSTX_" + name]


def units(sec, ns, subns):
    return ((sec * NS_PER_SEC + ns) << 16) + subns


def split_units(value):
    ns_total, subns = divmod(value, SUBNS)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return sec, ns, subns


def ip4_text(value):
    return ".".join(str((value >> shift) & 0xFF) for shift in (24, 16, 8, 0))


def ip6_text(value):
    groups = [(value >> (112 - 16 * index)) & 0xFFFF for index in range(8)]
    return ":".join(f"{group:x}" for group in groups)


def mac_text(value):
    return ":".join(f"{(value >> (40 - 8 * index)) & 0xFF:02x}" for index in range(6))


class Config:
    """Register values of the transmitter, with the frame they give."""

    def __init__(self, **values):
        self.transport = L2
        self.vlan_en = 0
        self.vlan_pcp = 0
        self.vlan_vid = 0
        self.dst_mac = 0x011B19000000
        self.src_mac = 0
        self.src_ip4 = 0
        self.dst_ip4 = 0xE0000181
        self.src_ip6 = 0
        self.dst_ip6 = 0xFF0E << 112 | 0x181
        self.dscp = 0
        self.hop_limit = 1
        self.udp_src_port = 319
        self.clock_id = 0
        self.port_number = 1
        self.domain = 0
        self.tx_latency = 0
        self.timeout = 33_333
        for name, value in values.items():
            assert hasattr(self, name), name
            setattr(self, name, value)

    @classmethod
    def from_words(cls, words):
        """The configuration that register values in force give, by register name."""
        return cls(
            transport=words["CTRL"] & 0x3, vlan_en=(words["CTRL"] >> 4) & 1,
            vlan_pcp=words["VLAN_TCI"] >> 13, vlan_vid=words["VLAN_TCI"] & 0xFFF,
            dst_mac=(words["DST_MAC_HI"] << 32) | words["DST_MAC_LO"],
            src_mac=(words["SRC_MAC_HI"] << 32) | words["SRC_MAC_LO"],
            src_ip4=words["SRC_IP4"], dst_ip4=words["DST_IP4"],
            src_ip6=sum(words[f"SRC_IP6_{n}"] << (32 * n) for n in range(4)),
            dst_ip6=sum(words[f"DST_IP6_{n}"] << (32 * n) for n in range(4)),
            dscp=words["IP_TRAFFIC"] & 0x3F, hop_limit=(words["IP_TRAFFIC"] >> 8) & 0xFF,
            udp_src_port=words["UDP_SRC_PORT"], clock_id=(words["CLOCK_ID_HI"] << 32) | words["CLOCK_ID_LO"],
            port_number=words["PORT_NUMBER"], domain=words["DOMAIN"],
            tx_latency=words["TX_LATENCY"], timeout=words["TIMEOUT"])

    @classmethod
    def random(cls, rng, transport, vlan_en):
        return cls(
            transport=transport, vlan_en=vlan_en, vlan_pcp=rng.randrange(8), vlan_vid=rng.randrange(1, 4095),
            dst_mac=rng.getrandbits(48), src_mac=rng.getrandbits(48) & ~(1 << 40),
            src_ip4=rng.getrandbits(32), dst_ip4=rng.getrandbits(32), src_ip6=rng.getrandbits(128),
            dst_ip6=rng.getrandbits(128), dscp=rng.randrange(64), hop_limit=rng.randrange(1, 256),
            udp_src_port=rng.choice([319, rng.randrange(1024, 65536)]), clock_id=rng.getrandbits(64),
            port_number=rng.randrange(1, 65536), domain=rng.randrange(256),
            tx_latency=rng.getrandbits(24), timeout=rng.randrange(20, 80))

    def writes(self):
        """(offset, value) pairs, lower words of a group before its commit word."""
        words = [
            ("CTRL", self.transport | (self.vlan_en << 4)),
            ("VLAN_TCI", (self.vlan_pcp << 13) | self.vlan_vid),
            ("DST_MAC_LO", self.dst_mac & 0xFFFFFFFF), ("DST_MAC_HI", self.dst_mac >> 32),
            ("SRC_MAC_LO", self.src_mac & 0xFFFFFFFF), ("SRC_MAC_HI", self.src_mac >> 32),
            ("SRC_IP4", self.src_ip4), ("DST_IP4", self.dst_ip4),
        ]
        words += [(f"SRC_IP6_{n}", (self.src_ip6 >> (32 * n)) & 0xFFFFFFFF) for n in range(4)]
        words += [(f"DST_IP6_{n}", (self.dst_ip6 >> (32 * n)) & 0xFFFFFFFF) for n in range(4)]
        words += [
            ("IP_TRAFFIC", self.dscp | (self.hop_limit << 8)), ("UDP_SRC_PORT", self.udp_src_port),
            ("CLOCK_ID_LO", self.clock_id & 0xFFFFFFFF), ("CLOCK_ID_HI", self.clock_id >> 32),
            ("PORT_NUMBER", self.port_number), ("DOMAIN", self.domain),
            ("TX_LATENCY", self.tx_latency), ("TIMEOUT", self.timeout),
        ]
        return [(reg(name), value) for name, value in words]

    def ptp_message(self, seq, origin_sec, origin_ns):
        header = struct.pack(">BBHBBHq4s", 0x01, 0x02, 44, self.domain, 0, 0, 0, bytes(4))
        identity = self.clock_id.to_bytes(8, "big") + self.port_number.to_bytes(2, "big")
        body = struct.pack(">HBB", seq, 0x01, 0x7F) + origin_sec.to_bytes(6, "big") + origin_ns.to_bytes(4, "big")
        return header + identity + body

    def frame(self, seq, origin_sec, origin_ns):
        """The expected frame, built with scapy's layers, which also compute both checksums."""
        layers = Ether(dst=mac_text(self.dst_mac), src=mac_text(self.src_mac))
        if self.vlan_en:
            layers = layers / Dot1Q(prio=self.vlan_pcp, dei=0, vlan=self.vlan_vid)
        payload = Raw(self.ptp_message(seq, origin_sec, origin_ns))
        if self.transport == IPV4:
            layers = layers / IP(tos=self.dscp << 2, id=0, flags="DF", ttl=self.hop_limit,
                                 src=ip4_text(self.src_ip4), dst=ip4_text(self.dst_ip4))
            layers = layers / UDP(sport=self.udp_src_port, dport=319, chksum=0) / payload
        elif self.transport == IPV6:
            layers = layers / IPv6(tc=self.dscp << 2, fl=0, hlim=self.hop_limit,
                                   src=ip6_text(self.src_ip6), dst=ip6_text(self.dst_ip6))
            layers = layers / UDP(sport=self.udp_src_port, dport=319) / payload
        else:
            # The PTP EtherType goes on the innermost header, the tag when there is one
            layers.lastlayer().type = 0x88F7
            layers = layers / payload
        data = bytes(layers)
        return data + bytes(max(0, 60 - len(data)))


def check_checksums(data, cfg):
    """Checksums of a captured frame, recomputed by scapy from the frame alone."""
    packet = Ether(data)
    if cfg.transport == IPV4:
        header = bytes(packet[IP])[:20]
        assert checksum(header) == 0, f"IPv4 header checksum {packet[IP].chksum:#06x} is wrong"
        assert packet[UDP].chksum == 0, "UDP checksum over IPv4 should be zero"
        rebuilt = packet.copy()
        del rebuilt[IP].chksum
        assert Ether(bytes(rebuilt))[IP].chksum == packet[IP].chksum
    elif cfg.transport == IPV6:
        udp = bytes(packet[UDP])[:packet[UDP].len]
        assert packet[UDP].chksum != 0, "UDP checksum over IPv6 is mandatory"
        assert in6_chksum(17, packet[IPv6], udp) == 0, f"UDP checksum {packet[UDP].chksum:#06x} is wrong"
        rebuilt = packet.copy()
        del rebuilt[UDP].chksum
        assert Ether(bytes(rebuilt))[UDP].chksum == packet[UDP].chksum


def tshark_expected(cfg, seq, origin_sec, origin_ns):
    """What tshark must decode from one Delay_Req, beside the checksum verdicts it always checks."""
    expected = dict(seq=seq, domain=cfg.domain, clock=cfg.clock_id, port=cfg.port_number,
                    transport=TRANSPORT_NAMES.get(cfg.transport, "L2"), flags=0, correction_ns=0, correction_subns=0,
                    origin_sec=origin_sec, origin_ns=origin_ns)
    if cfg.vlan_en:
        expected["vlan_id"] = cfg.vlan_vid
    # The UDP checksum over IPv4 is sent as zero
    if cfg.transport == IPV4:
        expected["udp_checksum"] = 0
    return expected


# Register words: (name, mask of stored bits, reset value, shapes the frame)
REG_WORDS = [
    ("CTRL", 0x13, 0, True), ("VLAN_TCI", 0xEFFF, 0, True),
    ("DST_MAC_LO", 0xFFFFFFFF, 0x19000000, True), ("DST_MAC_HI", 0xFFFF, 0x011B, True),
    ("SRC_MAC_LO", 0xFFFFFFFF, 0, True), ("SRC_MAC_HI", 0xFFFF, 0, True),
    ("SRC_IP4", 0xFFFFFFFF, 0, True), ("DST_IP4", 0xFFFFFFFF, 0xE0000181, True),
    ("SRC_IP6_0", 0xFFFFFFFF, 0, True), ("SRC_IP6_1", 0xFFFFFFFF, 0, True),
    ("SRC_IP6_2", 0xFFFFFFFF, 0, True), ("SRC_IP6_3", 0xFFFFFFFF, 0, True),
    ("DST_IP6_0", 0xFFFFFFFF, 0x181, True), ("DST_IP6_1", 0xFFFFFFFF, 0, True),
    ("DST_IP6_2", 0xFFFFFFFF, 0, True), ("DST_IP6_3", 0xFFFFFFFF, 0xFF0E0000, True),
    ("IP_TRAFFIC", 0xFF3F, 0x100, True), ("UDP_SRC_PORT", 0xFFFF, 319, True),
    ("CLOCK_ID_LO", 0xFFFFFFFF, 0, True), ("CLOCK_ID_HI", 0xFFFFFFFF, 0, True),
    ("PORT_NUMBER", 0xFFFF, 1, True), ("DOMAIN", 0xFF, 0, True),
    ("TX_LATENCY", 0xFFFFFFFF, 0, False), ("TIMEOUT", 0xFFFFFFFF, 33_333, False),
]
# Multi-word groups: the commit word and the staged words below it
GROUPS = {
    "DST_MAC_HI": ["DST_MAC_LO"], "SRC_MAC_HI": ["SRC_MAC_LO"], "CLOCK_ID_HI": ["CLOCK_ID_LO"],
    "SRC_IP6_3": ["SRC_IP6_0", "SRC_IP6_1", "SRC_IP6_2"], "DST_IP6_3": ["DST_IP6_0", "DST_IP6_1", "DST_IP6_2"],
}
STAGED = {word for words in GROUPS.values() for word in words}


class RegisterShadow:
    """Values in force and staged words of the register group, as software sees them."""

    def __init__(self):
        self.by_offset = {reg(name): (name, mask, frame) for name, mask, _, frame in REG_WORDS}
        self.reset()

    def reset(self):
        self.in_force = {name: value for name, _, value, _ in REG_WORDS}
        self.staged = {name: self.in_force[name] for name in STAGED}

    def frame_words(self):
        return {name: self.in_force[name] for name, _, _, frame in REG_WORDS if frame}

    def write(self, offset, value):
        """Apply a full-word write. Returns True when a frame register in force changed."""
        if offset not in self.by_offset:
            return False
        name, mask, frame = self.by_offset[offset]
        if name in STAGED:
            self.staged[name] = value & mask
            return False
        before = self.frame_words()
        for word in GROUPS.get(name, []):
            self.in_force[word] = self.staged[word]
        self.in_force[name] = value & mask
        return frame and self.frame_words() != before


class Request:
    def __init__(self, cycle, seq, cfg):
        self.cycle = cycle
        self.seq = seq
        self.cfg = cfg
        self.origin = None
        self.sent_cycle = None
        self.first_valid = None
        self.first_taken = None
        self.last_taken = None
        self.sideband = None
        self.lane = None
        self.done_cycle = None
        self.done = None
        self.beats = []
        self.keeps = []


class Bench:
    """Drives every input at the falling edge of its cycle and reads the registered outputs there."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.ready_rate = 1.0
        self.sideband_delay = (0, 4)
        self.withhold_sideband = False
        self.stray_at = set()
        self.tod_history = {}
        self.byte_time = BYTE_TIME_DEFAULT
        self.epoch = 0
        self.requests = []
        self.current = None
        self.pending_req = False
        self.pending_restart = False
        self.csr_ops = []
        self.read_results = []
        self.read_pending = None
        self.hold = None
        self.sideband_at = None
        self.frames_sent = []
        self.counts = dict(requests=0, refused=0, frames=0, sidebands=0, abandoned=0, stray=0)
        self.shadow = RegisterShadow()

    # Setup

    async def start(self, sec=100, ns=999_999_000, subns=0, inc_ns=3, inc_subns=0):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("tod_load", "wr_en", "rd_en", "restart", "dreq_req", "tx_tready", "sof_valid"):
            getattr(dut, name).value = 0
        dut.wr_addr.value = 0
        dut.wr_data.value = 0
        dut.wr_strb.value = 0
        dut.rd_addr.value = 0
        dut.sof_lane.value = 0
        dut.tod_epoch.value = self.epoch
        dut.byte_time.value = self.byte_time
        dut.tod_inc_ns.value = inc_ns
        dut.tod_inc_subns.value = inc_subns
        dut.tod_load.value = 1
        dut.tod_load_sec.value = sec
        dut.tod_load_ns.value = ns
        dut.tod_load_subns.value = subns
        # The first falling edge of a run can come at time zero, before any clock edge
        for _ in range(2):
            await FallingEdge(dut.clk)
        dut.tod_load.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0

    async def reset(self, cycles=1, at_rising_edge=False):
        """Reset for the given cycles from this one. The cycle after them is cycle 0 again. With at_rising_edge
        the reset changes just after the rising edges, as a synchronizer flop drives it, one cycle later."""
        if at_rising_edge:
            await RisingEdge(self.dut.clk)
        for _ in range(cycles):
            self.dut.rst_n.value = 0
            await self.step(in_reset=True)
        if at_rising_edge:
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        if at_rising_edge:
            await FallingEdge(self.dut.clk)
        self.cycle = 0
        self.shadow.reset()
        self.counts = {name: 0 for name in self.counts}
        self.current = None
        self.hold = None
        self.sideband_at = None
        self.tod_history = {}

    # Register access, one operation per cycle

    def write(self, offset, value):
        self.csr_ops.append(("w", offset, value))

    def read(self, offset):
        self.csr_ops.append(("r", offset, None))

    async def configure(self, cfg):
        for offset, value in cfg.writes():
            self.write(offset, value)
        await self.drain_csr()

    async def drain_csr(self):
        while self.csr_ops or self.read_pending is not None:
            await self.step()

    async def read_regs(self, names):
        self.read_results = []
        for name in names:
            self.read(reg(name))
        await self.drain_csr()
        return dict(zip(names, self.read_results))

    # Requests

    def request(self):
        self.pending_req = True

    async def step(self, in_reset=False):
        """One cycle: read this cycle's outputs, drive its inputs, check, then wait for the next falling edge."""
        dut = self.dut
        cycle = self.cycle
        tod = (int(dut.tod_sec.value), int(dut.tod_ns.value), int(dut.tod_subns.value), int(dut.tod_epoch.value))
        self.tod_history[cycle] = tod
        tvalid = int(dut.tx_tvalid.value)
        busy = int(dut.dreq_busy.value)
        assert int(dut.tx_tuser.value) == 0, f"cycle {cycle}: tuser set"

        # Outputs of this cycle
        if not in_reset:
            self.check_outputs(cycle, tvalid, busy)

        # Register port. A write driven in this cycle shows on the configuration in the next, so a request
        # taken in this cycle gets the values in force before it.
        in_force = dict(self.shadow.in_force)
        dut.wr_en.value = 0
        dut.rd_en.value = 0
        if self.read_pending is not None:
            self.read_results.append(int(dut.rd_data.value))
            self.read_pending = None
        if self.csr_ops and not in_reset:
            kind, offset, value = self.csr_ops.pop(0)
            if kind == "w":
                self.shadow.write(offset, value)
                dut.wr_en.value = 1
                dut.wr_addr.value = offset
                dut.wr_data.value = value
                dut.wr_strb.value = 0xF
            else:
                dut.rd_en.value = 1
                dut.rd_addr.value = offset
                self.read_pending = offset

        # Engine side
        take = False
        dut.dreq_req.value = 0
        if self.pending_req and not in_reset:
            dut.dreq_req.value = 1
            self.pending_req = False
            if busy:
                self.counts["refused"] += 1
            else:
                take = True
        dut.restart.value = int(self.pending_restart and not in_reset)
        self.pending_restart = False

        # MAC side
        ready = int(self.rng.random() < self.ready_rate)
        dut.tx_tready.value = ready
        taken = tvalid and ready and not in_reset
        sideband = False
        lane = self.rng.randrange(16)
        request = self.current
        if taken and request is not None:
            request.beats.append(int(dut.tx_tdata.value))
            request.keeps.append(int(dut.tx_tkeep.value))
            if request.first_taken is None:
                request.first_taken = cycle
                if not self.withhold_sideband:
                    self.sideband_at = cycle + self.rng.randint(*self.sideband_delay)
            if int(dut.tx_tlast.value):
                request.last_taken = cycle
                self.counts["frames"] += 1
        if self.sideband_at == cycle and not in_reset:
            sideband = True
            self.sideband_at = None
            if request is not None and request.sideband is None and self.in_window(request, cycle):
                request.sideband = cycle
                request.lane = lane
                self.counts["sidebands"] += 1
            else:
                self.counts["stray"] += 1
        if cycle in self.stray_at and not sideband and not in_reset:
            sideband = True
            if request is not None and request.sideband is None and self.in_window(request, cycle):
                request.sideband = cycle
                request.lane = lane
                self.counts["sidebands"] += 1
            else:
                self.counts["stray"] += 1
        dut.sof_valid.value = int(sideband)
        dut.sof_lane.value = lane

        # AXI4-Stream hold rule, for the next cycle
        if tvalid and not ready and not in_reset:
            self.hold = (int(dut.tx_tdata.value), int(dut.tx_tkeep.value), int(dut.tx_tlast.value))
        else:
            self.hold = None

        if take:
            request = Request(cycle, self.counts["requests"] & 0xFFFF, Config.from_words(in_force))
            request.origin = self.bus_time(cycle)[:2]
            self.requests.append(request)
            self.current = request
            self.counts["requests"] += 1
        await FallingEdge(dut.clk)
        self.cycle += 1

    def in_window(self, request, cycle):
        if request.first_taken is None or cycle < request.first_taken:
            return False
        if request.last_taken is None:
            return True
        return cycle <= request.last_taken + request.cfg.timeout

    def bus_time(self, cycle):
        """Bus time of a cycle: the counter in the cycle before, or 0 in epoch 0 in cycle 0 after reset."""
        if cycle == 0:
            return (0, 0, 0, 0)
        return self.tod_history[cycle - 1]

    def check_outputs(self, cycle, tvalid, busy):
        dut = self.dut
        request = self.current
        if self.hold is not None:
            now = (int(dut.tx_tdata.value), int(dut.tx_tkeep.value), int(dut.tx_tlast.value))
            assert tvalid and now == self.hold, f"cycle {cycle}: beat changed while not ready"
        if int(dut.sent_valid.value):
            assert request is not None and request.cycle == cycle - 1, f"cycle {cycle}: sent pulse out of place"
            assert int(dut.sent_seq.value) == request.seq, f"cycle {cycle}: sent seq {int(dut.sent_seq.value)}"
            request.sent_cycle = cycle
        if tvalid:
            assert request is not None, f"cycle {cycle}: tvalid without a request"
            if request.first_valid is None:
                request.first_valid = cycle
        if request is not None and request.done_cycle is None:
            expected_busy = int(cycle > request.cycle)
            assert busy == expected_busy, f"cycle {cycle}: busy {busy}, request in {request.cycle}"
        if int(dut.done_valid.value):
            assert request is not None and request.done_cycle is None, f"cycle {cycle}: done without a request"
            request.done_cycle = cycle
            request.done = dict(seq=int(dut.done_seq.value), sec=int(dut.done_sec.value), ns=int(dut.done_ns.value),
                                subns=int(dut.done_subns.value), epoch=int(dut.done_epoch.value),
                                ok=int(dut.done_ok.value))
            assert busy, f"cycle {cycle}: not busy with the outcome"
            assert int(dut.evt_abandon.value) == 1 - request.done["ok"], f"cycle {cycle}: abandon pulse"
            if not request.done["ok"]:
                self.counts["abandoned"] += 1
            self.finish(request)
        elif int(dut.evt_abandon.value):
            raise AssertionError(f"cycle {cycle}: abandon pulse without an outcome")
        if request is None or request.done_cycle is not None:
            if request is not None and cycle > request.done_cycle:
                assert not busy, f"cycle {cycle}: still busy after the outcome"

    def finish(self, request):
        """Check one request's frame, timing and outcome against the specification."""
        cfg = request.cfg
        sec, ns = request.origin
        assert request.sent_cycle == request.cycle + 1
        expected_first = request.cycle + REQ_TO_FIRST
        assert request.first_valid == expected_first, \
            f"request in {request.cycle}: first beat in {request.first_valid}, expected {expected_first}"
        data = bytearray()
        for index, (beat, keep) in enumerate(zip(request.beats, request.keeps)):
            last = index == len(request.beats) - 1
            count = bin(keep).count("1")
            assert keep == (1 << count) - 1, f"keep {keep:#x} not contiguous"
            assert last or count == BEAT_BYTES, f"beat {index} partial"
            data += beat.to_bytes(BEAT_BYTES, "little")[:count]
        expected = cfg.frame(request.seq, sec, ns)
        assert bytes(data) == expected, \
            f"seq {request.seq}: frame\n got {bytes(data).hex()}\nwant {expected.hex()}"
        check_checksums(bytes(data), cfg)
        self.frames_sent.append((bytes(data), (cfg, request.seq, sec, ns)))
        done = request.done
        assert done["seq"] == request.seq
        if request.sideband is not None:
            bus = self.bus_time(request.sideband)
            lane_term = (request.lane * self.byte_time + 128) >> 8
            t3 = split_units(units(*bus[:3]) + lane_term + cfg.tx_latency)
            assert done["ok"] == 1, f"seq {request.seq}: not ok"
            assert (done["sec"], done["ns"], done["subns"]) == t3, f"seq {request.seq}: t3 {done} expected {t3}"
            assert done["epoch"] == bus[3]
            expected_done = max(request.sideband + 8, request.last_taken + 2)
        else:
            assert done["ok"] == 0 and (done["sec"], done["ns"], done["subns"], done["epoch"]) == (0, 0, 0, 0), \
                f"seq {request.seq}: abandoned outcome {done}"
            expected_done = request.last_taken + cfg.timeout + 2
        assert request.done_cycle == expected_done, \
            f"seq {request.seq}: outcome in {request.done_cycle}, expected {expected_done}"

    async def run_requests(self, count, gap=(0, 6)):
        """Issue requests back to back as busy allows, with a random gap, until all have their outcome."""
        issued = 0
        while issued < count or (self.current is not None and self.current.done_cycle is None):
            if issued < count and int(self.dut.dreq_busy.value) == 0 and not self.pending_req:
                if self.current is None or self.current.done_cycle is not None:
                    for _ in range(self.rng.randint(*gap)):
                        await self.step()
                    self.request()
                    issued += 1
            await self.step()
        for _ in range(3):
            await self.step()

    async def check_counters(self):
        got = await self.read_regs(["CNT_REQUESTS", "CNT_FRAMES", "CNT_SIDEBANDS", "CNT_ABANDONED", "CNT_REFUSED",
                                    "CNT_STRAY"])
        expected = {"CNT_" + name.upper(): value for name, value in self.counts.items()}
        assert got == expected, f"counters {got}, expected {expected}"

    def write_pcap(self, name):
        """Write the frames to a capture beside the results and check tshark's decode of it."""
        path = capture_path(name)
        frames = [data for data, _ in self.frames_sent]
        problems = tshark_check(frames, [tshark_expected(*sent) for _, sent in self.frames_sent], path)
        assert not problems, f"{len(problems)} problems in the tshark decode of {len(frames)} frames; first: " + \
            " | ".join(problems[:12])
        return path
