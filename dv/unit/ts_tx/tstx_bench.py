"""Cycle bench for lh_ts_tx behind its register group: MAC model, request log, frame and outcome checks."""

import struct

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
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

# Frame kinds, as the transmitter numbers them in its reports
DREQ, PREQ, RESP, FUP = 0, 1, 2, 3
KIND_NAMES = {DREQ: "Delay_Req", PREQ: "Pdelay_Req", RESP: "Pdelay_Resp", FUP: "Pdelay_Resp_Follow_Up"}
MESSAGE_TYPES = {DREQ: 0x1, PREQ: 0x2, RESP: 0x3, FUP: 0xA}

# Link-local peer delay destinations of IEEE 1588 and their multicast MACs
PDELAY_MACS = {L2: 0x0180C200000E, IPV4: 0x01005E00006B, IPV6: 0x33330000006B}
PDELAY_IP4 = 0xE000006B
PDELAY_IP6 = 0xFF02 << 112 | 0x6B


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


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


class Message:
    """What a request puts into its frame besides the registers: the kind, sequenceId, body timestamp, and for
    the answers the correction and requestingPortIdentity."""

    def __init__(self, kind, seq=0, sec=0, ns=0, correction=0, req_port=0, log_interval=0x7F):
        self.kind = kind
        self.seq = seq
        self.sec = sec
        self.ns = ns
        self.correction = correction
        self.req_port = req_port
        self.log_interval = log_interval

    @classmethod
    def random_answer(cls, rng, kind):
        return cls(kind, seq=rng.getrandbits(16), sec=rng.getrandbits(48), ns=rng.randrange(1_000_000_000),
                   correction=signed64(rng.getrandbits(64)) if rng.random() < 0.7 else rng.randrange(-99, 99) << 16,
                   req_port=rng.getrandbits(80))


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

    def ptp_message(self, message):
        """The PTP message of IEEE 1588: 44 bytes for Delay_Req, 54 for the peer delay kinds."""
        kind = message.kind
        peer = kind != DREQ
        flags = 0x0200 if kind == RESP else 0
        header = struct.pack(">BBHBBHq4s", MESSAGE_TYPES[kind], 0x02, 54 if peer else 44, self.domain, 0, flags,
                             message.correction if peer else 0, bytes(4))
        identity = self.clock_id.to_bytes(8, "big") + self.port_number.to_bytes(2, "big")
        control = 0x05 if peer else 0x01
        log_interval = message.log_interval & 0xFF if kind == PREQ else 0x7F
        body = struct.pack(">HBB", message.seq, control, log_interval) + message.sec.to_bytes(6, "big") + \
            message.ns.to_bytes(4, "big")
        if kind in (RESP, FUP):
            body += message.req_port.to_bytes(10, "big")
        elif kind == PREQ:
            body += bytes(10)
        return header + identity + body

    def frame(self, seq, origin_sec, origin_ns):
        """The expected Delay_Req frame."""
        return self.frame_of(Message(DREQ, seq, origin_sec, origin_ns))

    def frame_of(self, message):
        """The expected frame, built with scapy's layers, which also compute both checksums. Peer delay frames go
        to the link-local destinations with a hop limit of 1, and a Follow_Up to UDP port 320."""
        peer = message.kind != DREQ
        transport = self.transport if self.transport in (IPV4, IPV6) else L2
        dst_mac = PDELAY_MACS[transport] if peer else self.dst_mac
        hop_limit = 1 if peer else self.hop_limit
        dst_port = 320 if message.kind == FUP else 319
        layers = Ether(dst=mac_text(dst_mac), src=mac_text(self.src_mac))
        if self.vlan_en:
            layers = layers / Dot1Q(prio=self.vlan_pcp, dei=0, vlan=self.vlan_vid)
        payload = Raw(self.ptp_message(message))
        if self.transport == IPV4:
            layers = layers / IP(tos=self.dscp << 2, id=0, flags="DF", ttl=hop_limit, src=ip4_text(self.src_ip4),
                                 dst=ip4_text(PDELAY_IP4 if peer else self.dst_ip4))
            layers = layers / UDP(sport=self.udp_src_port, dport=dst_port, chksum=0) / payload
        elif self.transport == IPV6:
            layers = layers / IPv6(tc=self.dscp << 2, fl=0, hlim=hop_limit, src=ip6_text(self.src_ip6),
                                   dst=ip6_text(PDELAY_IP6 if peer else self.dst_ip6))
            layers = layers / UDP(sport=self.udp_src_port, dport=dst_port) / payload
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


def tshark_expected(cfg, message):
    """What tshark must decode from one frame, beside the checksum verdicts it always checks. Peer delay frames
    name their message type and interval, and the fields of their body. The shared check takes the length and
    control field from the type."""
    kind = message.kind
    expected = dict(seq=message.seq, domain=cfg.domain, clock=cfg.clock_id, port=cfg.port_number,
                    transport=TRANSPORT_NAMES.get(cfg.transport, "L2"), flags=0x0200 if kind == RESP else 0)
    if kind == DREQ:
        expected.update(correction_ns=0, correction_subns=0, origin_sec=message.sec, origin_ns=message.ns)
    else:
        log_interval = message.log_interval if kind == PREQ else 0x7F
        expected.update(msg_type=MESSAGE_TYPES[kind],
                        log_interval=log_interval - 256 if log_interval >= 128 else log_interval,
                        correction=message.correction if kind != PREQ else 0)
        prefix = {PREQ: "pdreq_origin", RESP: "receipt", FUP: "response"}[kind]
        expected[prefix + "_sec"] = message.sec
        expected[prefix + "_ns"] = message.ns
        if kind != PREQ:
            expected["req_port"] = message.req_port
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

    def write(self, offset, value, strb=0xF):
        """Apply a write. Bytes whose strobe is low keep the word they replace: the staged word for a lower word of
        a group, else the value in force. Returns True when a frame register in force changed."""
        if offset not in self.by_offset:
            return False
        name, mask, frame = self.by_offset[offset]
        old = self.staged[name] if name in STAGED else self.in_force[name]
        byte_mask = sum(0xFF << (8 * index) for index in range(4) if strb >> index & 1)
        value = (old & ~byte_mask) | (value & byte_mask)
        if name in STAGED:
            self.staged[name] = value & mask
            return False
        before = self.frame_words()
        for word in GROUPS.get(name, []):
            self.in_force[word] = self.staged[word]
        self.in_force[name] = value & mask
        return frame and self.frame_words() != before


class Request:
    def __init__(self, cycle, cfg, message):
        self.cycle = cycle
        self.kind = message.kind
        self.seq = message.seq
        self.cfg = cfg
        self.message = message
        self.origin = (message.sec, message.ns)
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
    """Drives every input at the falling edge of its cycle and reads the registered outputs there. The ready
    pulses, which follow the inputs of their own cycle, are read once the inputs are driven."""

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
        self.counts = {}
        self.shadow = RegisterShadow()
        # Peer delay requests waiting, the Pdelay_Req interval input and the order rule's state
        self.preq_waiting = False
        self.resp_waiting = None
        self.fup_waiting = None
        self.pd_log_interval = 0
        self.clear_state()

    def clear_state(self):
        """What a reset of the transmitter clears."""
        self.counts = dict(requests=0, refused=0, frames=0, sidebands=0, abandoned=0, stray=0, pd_req_frames=0,
                           pd_resp_frames=0, pd_fup_frames=0, pd_abandoned=0)
        self.preq_count = 0
        self.fup_allowed = False
        self.resp_cfg = None

    # Setup

    async def start(self, sec=100, ns=999_999_000, subns=0, inc_ns=3, inc_subns=0):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("tod_load", "wr_en", "rd_en", "restart", "dreq_req", "tx_tready", "sof_valid", "preq_valid",
                     "resp_valid", "fup_valid", "pd_log_interval"):
            getattr(dut, name).value = 0
        for prefix in ("resp", "fup"):
            for field in ("seq", "req_port", "sec", "ns", "correction"):
                getattr(dut, f"{prefix}_{field}").value = 0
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
        the reset changes just after the rising edges, as a synchronizer flop drives it, one cycle later.
        Waiting peer delay requests stay asserted through the reset."""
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
        self.clear_state()
        self.current = None
        self.hold = None
        self.sideband_at = None
        self.tod_history = {}

    # Register access, one operation per cycle

    def write(self, offset, value, strb=0xF):
        self.csr_ops.append(("w", offset, value, strb))

    def read(self, offset):
        self.csr_ops.append(("r", offset, None, 0))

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
        """A Delay_Req pulse in the next cycle."""
        self.pending_req = True

    def want_preq(self):
        self.preq_waiting = True

    def want_resp(self, message):
        self.resp_waiting = message

    def want_fup(self, message):
        self.fup_waiting = message

    def pick(self, busy, in_reset):
        """The request the transmitter must take in this cycle, by the order rule, or None."""
        if in_reset or busy:
            return None
        if self.fup_waiting is not None and self.fup_allowed:
            return FUP
        if self.pending_req:
            return DREQ
        if self.preq_waiting:
            return PREQ
        if self.resp_waiting is not None:
            return RESP
        return None

    def drive_answer(self, prefix, message):
        dut = self.dut
        getattr(dut, f"{prefix}_valid").value = int(message is not None)
        if message is not None:
            getattr(dut, f"{prefix}_seq").value = message.seq
            getattr(dut, f"{prefix}_req_port").value = message.req_port
            getattr(dut, f"{prefix}_sec").value = message.sec
            getattr(dut, f"{prefix}_ns").value = message.ns
            getattr(dut, f"{prefix}_correction").value = message.correction & ((1 << 64) - 1)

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
            kind, offset, value, strb = self.csr_ops.pop(0)
            if kind == "w":
                self.shadow.write(offset, value, strb)
                dut.wr_en.value = 1
                dut.wr_addr.value = offset
                dut.wr_data.value = value
                dut.wr_strb.value = strb
            else:
                dut.rd_en.value = 1
                dut.rd_addr.value = offset
                self.read_pending = offset

        # Engine and responder side
        take = self.pick(busy, in_reset)
        dut.dreq_req.value = int(self.pending_req and not in_reset)
        if self.pending_req and not in_reset and take != DREQ:
            self.counts["refused"] += 1
        self.pending_req = False
        dut.preq_valid.value = int(self.preq_waiting)
        dut.pd_log_interval.value = self.pd_log_interval & 0xFF
        self.drive_answer("resp", self.resp_waiting)
        self.drive_answer("fup", self.fup_waiting)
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
                name = {DREQ: "frames", PREQ: "pd_req_frames", RESP: "pd_resp_frames", FUP: "pd_fup_frames"}
                self.counts[name[request.kind]] += 1
        for due in (self.sideband_at == cycle, cycle in self.stray_at):
            if due and not sideband and not in_reset:
                sideband = True
                if request is not None and request.sideband is None and self.in_window(request, cycle):
                    request.sideband = cycle
                    request.lane = lane
                    if request.kind == DREQ:
                        self.counts["sidebands"] += 1
                else:
                    self.counts["stray"] += 1
        if self.sideband_at == cycle:
            self.sideband_at = None
        dut.sof_valid.value = int(sideband)
        dut.sof_lane.value = lane

        # AXI4-Stream hold rule, for the next cycle
        if tvalid and not ready and not in_reset:
            self.hold = (int(dut.tx_tdata.value), int(dut.tx_tkeep.value), int(dut.tx_tlast.value))
        else:
            self.hold = None

        # Ready pulses of this cycle's inputs
        await ReadOnly()
        readies = {FUP: int(dut.fup_ready.value), PREQ: int(dut.preq_ready.value),
                   RESP: int(dut.resp_ready.value)}
        for kind, value in readies.items():
            assert value == int(take == kind), \
                f"cycle {cycle}: {KIND_NAMES[kind]} ready {value}, the order rule takes {KIND_NAMES.get(take)}"

        if take is not None:
            self.take(cycle, take, in_force)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def take(self, cycle, kind, in_force):
        """Record a taken request with the frame the specification gives it."""
        cfg = Config.from_words(in_force)
        sec, ns = self.bus_time(cycle)[:2]
        if kind == DREQ:
            message = Message(DREQ, self.counts["requests"] & 0xFFFF, sec, ns)
            self.counts["requests"] += 1
        elif kind == PREQ:
            message = Message(PREQ, self.preq_count & 0xFFFF, sec, ns, log_interval=self.pd_log_interval & 0xFF)
            self.preq_count += 1
            self.preq_waiting = False
        elif kind == RESP:
            message = self.resp_waiting
            self.resp_waiting = None
            self.resp_cfg = cfg
            self.fup_allowed = False
        else:
            # The frame fields come from the Pdelay_Resp's copy, the latency and timeout from the registers
            message = self.fup_waiting
            self.fup_waiting = None
            cfg = Config(**{**self.resp_cfg.__dict__, "tx_latency": cfg.tx_latency, "timeout": cfg.timeout})
            self.fup_allowed = False
        request = Request(cycle, cfg, message)
        self.requests.append(request)
        self.current = request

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
        dreq_sent = int(dut.sent_valid.value)
        pd_sent = int(dut.pd_sent_valid.value)
        if dreq_sent or pd_sent:
            assert request is not None and request.cycle == cycle - 1, f"cycle {cycle}: sent pulse out of place"
            assert dreq_sent == int(request.kind == DREQ) and pd_sent == int(request.kind != DREQ), \
                f"cycle {cycle}: sent pulses {dreq_sent} {pd_sent} for a {KIND_NAMES[request.kind]}"
            if dreq_sent:
                seq = int(dut.sent_seq.value)
            else:
                seq = int(dut.pd_sent_seq.value)
                assert int(dut.pd_sent_kind.value) == request.kind, f"cycle {cycle}: sent kind"
            assert seq == request.seq, f"cycle {cycle}: sent seq {seq}, expected {request.seq}"
            request.sent_cycle = cycle
        if tvalid:
            assert request is not None, f"cycle {cycle}: tvalid without a request"
            if request.first_valid is None:
                request.first_valid = cycle
        if request is not None and request.done_cycle is None:
            expected_busy = int(cycle > request.cycle)
            assert busy == expected_busy, f"cycle {cycle}: busy {busy}, request in {request.cycle}"
        dreq_done = int(dut.done_valid.value)
        pd_done = int(dut.pd_done_valid.value)
        if dreq_done or pd_done:
            assert request is not None and request.done_cycle is None, f"cycle {cycle}: done without a request"
            assert dreq_done == int(request.kind == DREQ) and pd_done == int(request.kind != DREQ), \
                f"cycle {cycle}: report pulses {dreq_done} {pd_done} for a {KIND_NAMES[request.kind]}"
            request.done_cycle = cycle
            if dreq_done:
                request.done = dict(kind=DREQ, seq=int(dut.done_seq.value), sec=int(dut.done_sec.value),
                                    ns=int(dut.done_ns.value), subns=int(dut.done_subns.value),
                                    epoch=int(dut.done_epoch.value), ok=int(dut.done_ok.value))
            else:
                request.done = dict(kind=int(dut.pd_done_kind.value), seq=int(dut.pd_done_seq.value),
                                    sec=int(dut.pd_done_sec.value), ns=int(dut.pd_done_ns.value),
                                    subns=int(dut.pd_done_subns.value), epoch=int(dut.pd_done_epoch.value),
                                    ok=int(dut.pd_done_ok.value))
            assert busy, f"cycle {cycle}: not busy with the outcome"
            abandoned = 1 - request.done["ok"]
            assert int(dut.evt_abandon.value) == int(abandoned and request.kind == DREQ), \
                f"cycle {cycle}: abandon pulse"
            if abandoned:
                self.counts["abandoned" if request.kind == DREQ else "pd_abandoned"] += 1
            if request.kind == RESP:
                self.fup_allowed = bool(request.done["ok"])
            self.finish(request)
        elif int(dut.evt_abandon.value):
            raise AssertionError(f"cycle {cycle}: abandon pulse without an outcome")
        if request is None or request.done_cycle is not None:
            if request is not None and cycle > request.done_cycle:
                assert not busy, f"cycle {cycle}: still busy after the outcome"

    def finish(self, request):
        """Check one request's frame, timing and outcome against the specification."""
        cfg = request.cfg
        name = KIND_NAMES[request.kind]
        assert request.sent_cycle == request.cycle + 1
        expected_first = request.cycle + REQ_TO_FIRST
        assert request.first_valid == expected_first, \
            f"{name} in {request.cycle}: first beat in {request.first_valid}, expected {expected_first}"
        data = bytearray()
        for index, (beat, keep) in enumerate(zip(request.beats, request.keeps)):
            last = index == len(request.beats) - 1
            count = bin(keep).count("1")
            assert keep == (1 << count) - 1, f"keep {keep:#x} not contiguous"
            assert last or count == BEAT_BYTES, f"beat {index} partial"
            data += beat.to_bytes(BEAT_BYTES, "little")[:count]
        expected = cfg.frame_of(request.message)
        assert bytes(data) == expected, \
            f"{name} seq {request.seq}: frame\n got {bytes(data).hex()}\nwant {expected.hex()}"
        check_checksums(bytes(data), cfg)
        self.frames_sent.append((bytes(data), tshark_expected(cfg, request.message)))
        done = request.done
        assert done["kind"] == request.kind and done["seq"] == request.seq, f"{name} seq {request.seq}: {done}"
        if request.sideband is not None:
            bus = self.bus_time(request.sideband)
            lane_term = (request.lane * self.byte_time + 128) >> 8
            t3 = split_units(units(*bus[:3]) + lane_term + cfg.tx_latency)
            assert done["ok"] == 1, f"{name} seq {request.seq}: not ok"
            assert (done["sec"], done["ns"], done["subns"]) == t3, f"{name} seq {request.seq}: t3 {done} expected {t3}"
            assert done["epoch"] == bus[3]
            expected_done = max(request.sideband + 8, request.last_taken + 2)
        else:
            assert done["ok"] == 0 and (done["sec"], done["ns"], done["subns"], done["epoch"]) == (0, 0, 0, 0), \
                f"{name} seq {request.seq}: abandoned outcome {done}"
            expected_done = request.last_taken + cfg.timeout + 2
        assert request.done_cycle == expected_done, \
            f"{name} seq {request.seq}: outcome in {request.done_cycle}, expected {expected_done}"

    async def run_requests(self, count, gap=(0, 6)):
        """Issue Delay_Req pulses back to back as busy allows, with a random gap, until all have their outcome."""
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

    async def until_idle(self, extra=3):
        """Step until nothing waits and the last request has its outcome."""
        while (self.preq_waiting or self.resp_waiting is not None or
               (self.fup_waiting is not None and self.fup_allowed) or self.pending_req or
               (self.current is not None and self.current.done_cycle is None)):
            await self.step()
        for _ in range(extra):
            await self.step()

    async def exchange(self, rng, follow_up=True):
        """A Pdelay_Resp and, once it has reported ok, its Follow_Up, as the responder asks for them."""
        self.want_resp(Message.random_answer(rng, RESP))
        await self.until_idle(extra=0)
        response = self.requests[-1]
        if follow_up and response.done["ok"]:
            answer = Message.random_answer(rng, FUP)
            answer.seq = response.seq
            answer.req_port = response.message.req_port
            self.want_fup(answer)
            await self.until_idle(extra=0)
        return response

    async def check_counters(self):
        got = await self.read_regs(["CNT_REQUESTS", "CNT_FRAMES", "CNT_SIDEBANDS", "CNT_ABANDONED", "CNT_REFUSED",
                                    "CNT_STRAY"])
        dut = self.dut
        got.update(CNT_PD_REQ_FRAMES=int(dut.sts_pd_req_frames.value),
                   CNT_PD_RESP_FRAMES=int(dut.sts_pd_resp_frames.value),
                   CNT_PD_FUP_FRAMES=int(dut.sts_pd_fup_frames.value),
                   CNT_PD_ABANDONED=int(dut.sts_pd_abandoned.value), NEXT_PD_SEQ=int(dut.sts_next_pd_seq.value))
        expected = {"CNT_" + name.upper(): value for name, value in self.counts.items()}
        expected["NEXT_PD_SEQ"] = self.preq_count & 0xFFFF
        assert got == expected, f"counters {got}, expected {expected}"

    def write_pcap(self, name):
        """Write the frames to a capture beside the results and check tshark's decode of it."""
        path = capture_path(name)
        frames = [data for data, _ in self.frames_sent]
        problems = tshark_check(frames, [expected for _, expected in self.frames_sent], path)
        assert not problems, f"{len(problems)} problems in the tshark decode of {len(frames)} frames; first: " + \
            " | ".join(problems[:12])
        return path
