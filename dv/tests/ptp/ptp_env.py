"""Top-level bench for the PTP path: the grandmaster on the timing port, the parser, engine and transmitter models
fed in cycle order, the Delay_Req checks (frame bytes, tshark's PTP dissector) and the register comparisons."""

import copy
import dataclasses
import heapq
import os
import sys

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "top"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from env import Levels, TestbenchError, _merge, bring_up, sample  # noqa: E402
from lh_model import ptp  # noqa: E402
from lh_model.grandmaster import Grandmaster, capture_path, tshark_check  # noqa: E402
from lh_model.ptp import (  # noqa: E402
    DELAY_REQ, ENGINE_COUNTERS, PARSE_COUNTER_OFFSETS, PARSE_COUNTERS, EngineConfig, EngineModel, ParserModel,
    PtpMsg, expected_meas, expected_msg, port_id, unpack_done, unpack_meas, unpack_msg,
)
from lh_model.tod import BYTE_TIME_DEFAULT, Ts, bytes_to_ival  # noqa: E402

# Register groups (offsets from the unit specifications)
PARSE_BASE = 0x0700
TSTX_BASE = 0x0780
ENGINE_BASE = 0x0800
PARSE_CTRL = PARSE_BASE + 0x00
TSTX = {name: TSTX_BASE + offset for name, offset in (
    ("CTRL", 0x00), ("VLAN_TCI", 0x04), ("DST_MAC_LO", 0x08), ("DST_MAC_HI", 0x0C), ("SRC_MAC_LO", 0x10),
    ("SRC_MAC_HI", 0x14), ("SRC_IP4", 0x18), ("DST_IP4", 0x1C), ("SRC_IP6_0", 0x20), ("SRC_IP6_1", 0x24),
    ("SRC_IP6_2", 0x28), ("SRC_IP6_3", 0x2C), ("DST_IP6_0", 0x30), ("DST_IP6_1", 0x34), ("DST_IP6_2", 0x38),
    ("DST_IP6_3", 0x3C), ("IP_TRAFFIC", 0x40), ("UDP_SRC_PORT", 0x44), ("CLOCK_ID_LO", 0x48),
    ("CLOCK_ID_HI", 0x4C), ("PORT_NUMBER", 0x50), ("DOMAIN", 0x54), ("TX_LATENCY", 0x58), ("TIMEOUT", 0x5C),
    ("STATUS", 0x60), ("CNT_REQUESTS", 0x64), ("CNT_FRAMES", 0x68), ("CNT_SIDEBANDS", 0x6C),
    ("CNT_ABANDONED", 0x70), ("CNT_REFUSED", 0x74), ("CNT_STRAY", 0x78))}
ENG = {name: ENGINE_BASE + offset for name, offset in (
    ("CTRL", 0x00), ("DOMAIN", 0x04), ("MASTER_CLOCK_LO", 0x08), ("MASTER_CLOCK_HI", 0x0C), ("MASTER_PORT", 0x10),
    ("DREQ_EVERY", 0x14), ("DREQ_TIMEOUT", 0x18), ("DREQ_SEED", 0x1C), ("STATUS", 0x20),
    ("MASTER_USE_CLOCK_LO", 0x24), ("MASTER_USE_CLOCK_HI", 0x28), ("MASTER_USE_PORT", 0x2C),
    ("LAST_T1_NS", 0x100), ("LAST_MS_LO", 0x140), ("LAST_SEQ", 0x150), ("LAST_INFO", 0x154))}
ENG_CTRL_ENABLE = 1 << 0
ENG_CTRL_LEARN = 1 << 1
ENG_CTRL_RESTART = 1 << 8
ENG_COUNTER_BASE = ENGINE_BASE + 0x40
LAST_GROUP = ENGINE_BASE + 0x100
LAST_WORDS = 0x58 // 4

TX_TIMEOUT_RESET = 33333
TX_FIRST_BEAT = 9  # a request in cycle r gives its first beat in r + 9
TX_DONE_AFTER_SIDEBAND = 8
TX_DONE_AFTER_LAST = 2
# a register write whose later handshake is in cycle h acts in the units from cycle h + 2
CSR_TO_UNIT = 2
# the bench runs the engine model this many cycles behind the simulation, so that every report it needs is known
MODEL_LAG = 24

OWN_CLOCK = 0x0200_00FF_FE00_0A0B
OWN_PORT_NUMBER = 3
OWN_PORT = port_id(OWN_CLOCK, OWN_PORT_NUMBER)


_bits = sample


# Delay_Req frames as the transmitter specification lays them out


def _checksum(data):
    if len(data) % 2:
        data += b"\0"
    total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


class TxConfig:
    """The transmitter's registers, as the bench wrote them."""

    def __init__(self, transport=0, vlan=False, vid=0, pcp=0, dst_mac=0x011B_1900_0000, src_mac=0,
                 src_ip4=0, dst_ip4=0xE000_0181, src_ip6=0, dst_ip6=0xFF0E_0000_0000_0000_0000_0000_0000_0181,
                 dscp=0, hop_limit=1, udp_src_port=319, clock_id=0, port_number=1, domain=0, tx_latency=0,
                 timeout=TX_TIMEOUT_RESET):
        self.transport = transport
        self.vlan = vlan
        self.vid = vid
        self.pcp = pcp
        self.dst_mac = dst_mac
        self.src_mac = src_mac
        self.src_ip4 = src_ip4
        self.dst_ip4 = dst_ip4
        self.src_ip6 = src_ip6
        self.dst_ip6 = dst_ip6
        self.dscp = dscp
        self.hop_limit = hop_limit
        self.udp_src_port = udp_src_port
        self.clock_id = clock_id
        self.port_number = port_number
        self.domain = domain
        self.tx_latency = tx_latency
        self.timeout = timeout

    @property
    def own_port(self):
        return port_id(self.clock_id, self.port_number)

    def kind(self):
        return {1: "ipv4", 2: "ipv6"}.get(self.transport, "l2")

    def writes(self):
        """(address, value) pairs that program this configuration, committing words last."""
        return [
            (TSTX["CTRL"], (self.transport & 3) | (int(self.vlan) << 4)),
            (TSTX["VLAN_TCI"], (self.vid & 0xFFF) | (self.pcp & 7) << 13),
            (TSTX["DST_MAC_LO"], self.dst_mac & 0xFFFF_FFFF), (TSTX["DST_MAC_HI"], self.dst_mac >> 32),
            (TSTX["SRC_MAC_LO"], self.src_mac & 0xFFFF_FFFF), (TSTX["SRC_MAC_HI"], self.src_mac >> 32),
            (TSTX["SRC_IP4"], self.src_ip4), (TSTX["DST_IP4"], self.dst_ip4),
        ] + [(TSTX[f"SRC_IP6_{n}"], self.src_ip6 >> (32 * n) & 0xFFFF_FFFF) for n in range(4)] + [
            (TSTX[f"DST_IP6_{n}"], self.dst_ip6 >> (32 * n) & 0xFFFF_FFFF) for n in range(4)] + [
            (TSTX["IP_TRAFFIC"], (self.dscp & 0x3F) | (self.hop_limit & 0xFF) << 8),
            (TSTX["UDP_SRC_PORT"], self.udp_src_port),
            (TSTX["CLOCK_ID_LO"], self.clock_id & 0xFFFF_FFFF), (TSTX["CLOCK_ID_HI"], self.clock_id >> 32),
            (TSTX["PORT_NUMBER"], self.port_number), (TSTX["DOMAIN"], self.domain),
            (TSTX["TX_LATENCY"], self.tx_latency), (TSTX["TIMEOUT"], self.timeout),
        ]

    def frame(self, seq, origin_sec, origin_ns):
        """The exact bytes of a Delay_Req frame."""
        msg = PtpMsg(DELAY_REQ, seq_id=seq, domain=self.domain, src_port=self.own_port, log_interval=0x7F,
                     body_sec=origin_sec, body_ns=origin_ns).encode()
        head = self.dst_mac.to_bytes(6, "big") + self.src_mac.to_bytes(6, "big")
        if self.vlan:
            head += (0x8100).to_bytes(2, "big") + ((self.pcp & 7) << 13 | (self.vid & 0xFFF)).to_bytes(2, "big")
        kind = self.kind()
        if kind == "l2":
            data = head + (0x88F7).to_bytes(2, "big") + msg
        elif kind == "ipv4":
            udp = self.udp_src_port.to_bytes(2, "big") + (319).to_bytes(2, "big") + (52).to_bytes(2, "big") + bytes(2)
            ip = bytearray(bytes([0x45, (self.dscp & 0x3F) << 2]) + (72).to_bytes(2, "big") + bytes(2)
                           + (0x4000).to_bytes(2, "big") + bytes([self.hop_limit & 0xFF, 17]) + bytes(2)
                           + self.src_ip4.to_bytes(4, "big") + self.dst_ip4.to_bytes(4, "big"))
            ip[10:12] = _checksum(bytes(ip)).to_bytes(2, "big")
            data = head + (0x0800).to_bytes(2, "big") + bytes(ip) + udp + msg
        else:
            src = self.src_ip6.to_bytes(16, "big")
            dst = self.dst_ip6.to_bytes(16, "big")
            udp = self.udp_src_port.to_bytes(2, "big") + (319).to_bytes(2, "big") + (52).to_bytes(2, "big")
            pseudo = src + dst + (52).to_bytes(4, "big") + (17).to_bytes(4, "big")
            check = _checksum(pseudo + udp + bytes(2) + msg) or 0xFFFF
            ip = (((6 << 28) | ((self.dscp & 0x3F) << 22)).to_bytes(4, "big") + (52).to_bytes(2, "big")
                  + bytes([17, self.hop_limit & 0xFF]) + src + dst)
            data = head + (0x86DD).to_bytes(2, "big") + ip + udp + check.to_bytes(2, "big") + msg
        if len(data) < 60:
            data += bytes(60 - len(data))
        return data


class IdentityMirror:
    """``CLOCK_ID`` and ``PORT_NUMBER`` as the transmitter and the engine see them, cycle by cycle, from the
    writes the register port took. ``on_write`` returns (cycle, clock, port) when a write changes them."""

    def __init__(self):
        self.reset()

    def reset(self, cycle=None):
        """The register reset values, from `cycle` on (from the start when None)."""
        self.staged_lo = 0
        self.clock_id = 0
        self.port_number = 1
        if cycle is None:
            self.levels = Levels((0, 1))
        else:
            self.levels.set(cycle, (0, 1))

    def on_write(self, wr):
        addr = wr.addr & 0xFFFC
        if addr == TSTX["CLOCK_ID_LO"]:
            self.staged_lo = _merge(self.staged_lo, wr.data, wr.strb)
            return None
        if addr == TSTX["CLOCK_ID_HI"]:
            high = _merge(self.clock_id >> 32, wr.data, wr.strb)
            self.clock_id = high << 32 | self.staged_lo
        elif addr == TSTX["PORT_NUMBER"]:
            self.port_number = _merge(self.port_number, wr.data, wr.strb) & 0xFFFF
        else:
            return None
        cycle = wr.cycle + CSR_TO_UNIT
        self.levels.set(cycle, (self.clock_id, self.port_number))
        return cycle, self.clock_id, self.port_number

    def at(self, cycle):
        return self.levels.at(cycle)


# The bench


class PtpBench:
    """The top-level environment plus the grandmaster and the PTP models.

    ``await PtpBench.create(dut, ...)`` brings the block up, programs the transmitter and the engine and starts the
    grandmaster's drivers. The models follow every frame the grandmaster sends and every Delay_Req the block sends;
    ``check_*`` compare registers with them, and ``finish`` runs every end-of-test check.
    """

    def __init__(self, env, gm_kwargs, engine_cfg, tx_cfg, parse_enables=None):
        self.env = env
        self.dut = env.dut
        self.gm = Grandmaster(env.dut, seed=env.seed, **gm_kwargs)
        self.parser = ParserModel()
        self.engine_cfg = engine_cfg
        # the engine is disabled after reset until program() enables it
        self.engine = EngineModel(dataclasses.replace(engine_cfg, enable=False))
        self.tx_cfg = tx_cfg
        self.gm.tx_latency = tx_cfg.tx_latency
        self.enables = parse_enables or {}
        self.tx_seq = 0
        self.rx_done = 0  # frames of gm.rx.sent handled
        self.events = []
        self.order = 0
        self.errors = []
        self.dreq_frames = []  # (TxFrame, expected bytes or None, request cycle)
        self.offers = []
        self.requests_seen = []
        self.results = []  # (RxFrame, ParseResult)
        self.restarts = []
        self.last_decide = None
        self.rx_since = -(1 << 40)
        self.model_cycle = -1
        self.running = True
        self.identity = IdentityMirror()
        env.csr_write_hooks.append(self._on_identity_write)
        self.gm.tx.on_offer = self._on_offer
        self.gm.tx.in_reset = env.rst_low
        self.gm.frame_listeners.append(self._on_tx_frame)
        # probes of the nets between the units (read only)
        top = env.dut.dut
        self.probe = {name: getattr(top, name) for name in (
            "ptp_msg_valid", "ptp_msg", "meas_valid", "meas", "dreq_req", "dreq_sent_valid", "dreq_sent_seq",
            "dreq_done_valid", "dreq_done")}
        # the measurement at the engine's own output port
        self.probe["meas_valid"] = top.u_ptp_engine.o_meas_valid
        self.probe["meas"] = top.u_ptp_engine.o_meas
        self.expected_msgs = []  # (cycle, fields) of every descriptor the parser must give
        self.seen_meas = []  # (cycle, fields) from the probe
        self.seen_dreq = []  # request cycles from the probe
        self.seen_sent = []  # (cycle, seq)
        self.seen_done = []  # (cycle, fields)
        self.expected_done = []  # (cycle, seq, t3, epoch, ok)
        self.meas_checked = 0
        self.meas_total = 0
        self.msgs_checked = 0
        env.cycle_hooks.append(self._on_cycle)

    def check_header(self):
        """The register offsets the bench takes from the unit specifications, against the C header."""
        r = self.env.csr.r
        pairs = [(f"LH_TSTX_{name}", addr) for name, addr in TSTX.items()]
        pairs += [(f"LH_ENGINE_{name}", addr) for name, addr in ENG.items()]
        pairs += [(f"LH_PARSE_{name}", PARSE_BASE + offset) for name, offset in PARSE_COUNTER_OFFSETS.items()]
        pairs += [(f"LH_ENGINE_CNT_{name}", ENG_COUNTER_BASE + 4 * index) for index, name in enumerate(ENGINE_COUNTERS)]
        pairs.append(("LH_PARSE_CTRL", PARSE_CTRL))
        for name, addr in pairs:
            if name not in r:
                self.error(f"register header lacks {name}")
            elif getattr(r, name) != addr:
                self.error(f"register header gives {name} = {getattr(r, name):#06x}, the specification {addr:#06x}")

    @classmethod
    async def create(cls, dut, watchdog, gm_kwargs=None, engine_cfg=None, tx_cfg=None, parse_enables=None):
        env = await bring_up(dut, watchdog)
        engine_cfg = engine_cfg or EngineConfig(own_port=OWN_PORT)
        tx_cfg = tx_cfg or TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER)
        engine_cfg.own_port = tx_cfg.own_port
        bench = cls(env, dict(gm_kwargs or {}), engine_cfg, tx_cfg, parse_enables)
        bench.check_header()
        bench.gm.start()
        await bench.program()
        return bench

    # Programming
    async def write(self, addr, value):
        await self.env.csr.write(addr, value)

    async def read(self, addr):
        return await self.env.csr.read(addr)

    async def program(self):
        """Transmitter, parser and engine registers; the engine enabled last, then 20 quiet cycles."""
        for addr, value in self.tx_cfg.writes():
            await self.write(addr, value)
        if self.enables:
            ctrl = sum(bit for kind, bit in (("l2", 1), ("ipv4", 2), ("ipv6", 4)) if self.enables.get(kind, True))
            await self.write(PARSE_CTRL, ctrl)
        cfg = self.engine_cfg
        await self.write(ENG["DOMAIN"], cfg.domain)
        await self.write(ENG["MASTER_CLOCK_LO"], (cfg.master_port >> 16) & 0xFFFF_FFFF)
        await self.write(ENG["MASTER_CLOCK_HI"], cfg.master_port >> 48)
        await self.write(ENG["MASTER_PORT"], cfg.master_port & 0xFFFF)
        await self.write(ENG["DREQ_EVERY"], cfg.dreq_every)
        await self.write(ENG["DREQ_TIMEOUT"], cfg.dreq_timeout)
        await self.write(ENG["DREQ_SEED"], cfg.dreq_seed)
        await self.enable_engine(cfg.enable)
        await ClockCycles(self.dut.clk, 20)

    async def enable_engine(self, enable=True):
        """Write CTRL. While disabled the engine is held cleared, so enabling starts it as after a restart."""
        cfg = self.engine_cfg
        cfg.enable = enable
        await self.write(ENG["CTRL"], (ENG_CTRL_ENABLE if enable else 0) | (ENG_CTRL_LEARN if cfg.learn else 0))
        cycle = self.env.csr_writes[-1].cycle + CSR_TO_UNIT
        self._push(cycle, "cfg", dict(enable=enable))

    async def configure_engine(self, restart=True, **changes):
        """Change engine registers (domain, learn, master_port, dreq_every, dreq_timeout, dreq_seed), then a PTP
        restart so that no decision falls between the writes."""
        cfg = self.engine_cfg
        for key, value in changes.items():
            setattr(cfg, key, value)
        if "domain" in changes:
            await self.write(ENG["DOMAIN"], cfg.domain)
        if "master_port" in changes:
            await self.write(ENG["MASTER_CLOCK_LO"], (cfg.master_port >> 16) & 0xFFFF_FFFF)
            await self.write(ENG["MASTER_CLOCK_HI"], cfg.master_port >> 48)
            await self.write(ENG["MASTER_PORT"], cfg.master_port & 0xFFFF)
        for key, reg in (("dreq_every", "DREQ_EVERY"), ("dreq_timeout", "DREQ_TIMEOUT"), ("dreq_seed", "DREQ_SEED")):
            if key in changes:
                await self.write(ENG[reg], getattr(cfg, key))
        if "learn" in changes:
            await self.write(ENG["CTRL"], (ENG_CTRL_ENABLE if cfg.enable else 0) | (ENG_CTRL_LEARN if cfg.learn else 0))
        self._push(self.env.csr_writes[-1].cycle + CSR_TO_UNIT, "cfg", dict(changes))
        if restart:
            await self.restart()

    async def restart(self):
        """PTP restart through the engine's CTRL register."""
        cfg = self.engine_cfg
        value = (ENG_CTRL_ENABLE if cfg.enable else 0) | (ENG_CTRL_LEARN if cfg.learn else 0) | ENG_CTRL_RESTART
        await self.write(ENG["CTRL"], value)
        cycle = self.env.csr_writes[-1].cycle + CSR_TO_UNIT
        self.restarts.append(cycle)
        self._push(cycle, "restart", None)

    def align_master(self, offset_ns):
        """Set the grandmaster's offset so that its time leads the slave's bus by about `offset_ns` from now."""
        cycle = self.env.cycle() + 2
        slave, _ = self.env.tod.bus(cycle)
        self.gm.offset = 0
        self.gm.offset = slave.units() - self.gm.master_time_at_cycle(cycle) + int(offset_ns * 65536)
        self.aligned_at = cycle

    # Model plumbing
    def _push(self, cycle, kind, payload):
        priority = {"restart": 0, "cfg": 0, "msg": 1, "sent": 2, "done": 2}[kind]
        heapq.heappush(self.events, (cycle, priority, self.order, kind, payload))
        self.order += 1

    def error(self, text):
        if len(self.errors) < 60:
            self.dut._log.error(text)
        self.errors.append(text)

    def _on_identity_write(self, wr):
        change = self.identity.on_write(wr)
        if change is not None:
            cycle, clock, number = change
            self.engine.set_own_port(port_id(clock, number), cycle)

    def frame_cfg(self, request):
        """The transmitter's frame registers for a request in cycle `request`, with the identity in force then."""
        cfg = copy.copy(self.tx_cfg)
        cfg.clock_id, cfg.port_number = self.identity.at(request)
        return cfg

    def _on_offer(self, cycle):
        """The first beat of a Delay_Req was offered in `cycle`: the engine asked in cycle - 9."""
        request = cycle - TX_FIRST_BEAT
        self.requests_seen.append(request)
        seq = self.tx_seq
        self.tx_seq = (self.tx_seq + 1) & 0xFFFF
        time, _ = self.env.tod.bus(request)
        self.offers.append((cycle, request, seq, time))
        self._push(request + 1, "sent", seq)

    def _on_tx_frame(self, frame):
        """A Delay_Req's last beat was taken and its sideband given (or withheld)."""
        index = len(self.dreq_frames)
        if index >= len(self.offers):
            self.error(f"transmit frame without an offered first beat (last beat in cycle {frame.last_cycle})")
            return
        _, request, seq, origin = self.offers[index]
        expected = self.frame_cfg(request).frame(seq, origin.sec, origin.ns)
        self.dreq_frames.append((frame, expected, request))
        if frame.data != expected:
            self.error(f"Delay_Req seq {seq}: bytes differ from the specified layout\n  seen     {frame.data.hex()}"
                       f"\n  expected {expected.hex()}")
        self._check_sent(frame, seq)

    def _check_sent(self, frame, seq):
        """The frame's own problems, and the report it must give once sent."""
        for problem in frame.problems:
            self.error(f"Delay_Req seq {seq}: {problem}")
        if frame.tuser:
            self.error(f"Delay_Req seq {seq}: tuser set")
        if frame.sideband_cycle is None:
            done = frame.last_cycle + self.tx_cfg.timeout + TX_DONE_AFTER_LAST
            self._push(done, "done", (seq, None, None, False))
            self.expected_done.append((done, seq, None, None, False))
        else:
            s = frame.sideband_cycle
            time, epoch = self.env.tod.bus(s)
            t3 = time + bytes_to_ival(frame.lane, BYTE_TIME_DEFAULT) + self.tx_cfg.tx_latency
            done = max(s + TX_DONE_AFTER_SIDEBAND, frame.last_cycle + TX_DONE_AFTER_LAST)
            self._push(done, "done", (seq, t3, epoch, True))
            self.expected_done.append((done, seq, t3, epoch, True))

    def _sample_probes(self, cycle):
        p = self.probe
        if self.env.rst_low(cycle):
            return
        if _bits(p["ptp_msg_valid"]) == 1:
            raw = _bits(p["ptp_msg"])
            self._check_msg(cycle, None if raw is None else unpack_msg(raw))
        if _bits(p["meas_valid"]) == 1:
            raw = _bits(p["meas"])
            self.seen_meas.append((cycle, None if raw is None else unpack_meas(raw)))
        if _bits(p["dreq_req"]) == 1:
            self.seen_dreq.append(cycle)
        if _bits(p["dreq_sent_valid"]) == 1:
            self.seen_sent.append((cycle, _bits(p["dreq_sent_seq"])))
        if _bits(p["dreq_done_valid"]) == 1:
            raw = _bits(p["dreq_done"])
            self.seen_done.append((cycle, None if raw is None else unpack_done(raw)))

    def _check_msg(self, cycle, fields):
        queue = self.expected_msgs
        while queue and queue[0][0] < cycle:
            due, fields_due = queue.pop(0)
            self.error(f"no descriptor in cycle {due} (seq {fields_due['seq_id']}, type {fields_due['msg_type']})")
        if not queue or queue[0][0] != cycle:
            self.error(f"unexpected descriptor in cycle {cycle}: {fields}")
            return
        _, expected = queue.pop(0)
        self.msgs_checked += 1
        if fields is None:
            self.error(f"descriptor in cycle {cycle} has X bits")
            return
        wrong = {k: (fields[k], v) for k, v in expected.items() if fields[k] != v}
        if wrong:
            self.error(f"descriptor in cycle {cycle}: (seen, expected) {wrong}")

    def check_probes(self):
        """Measurements, requests and transmitter reports seen on the probes against the models, up to the cycle
        the models have reached."""
        limit = self.model_cycle
        for queue_cycle, expected in [e for e in self.expected_msgs if e[0] < limit - 2 * MODEL_LAG]:
            self.error(f"no descriptor in cycle {queue_cycle} (seq {expected['seq_id']})")
        self.expected_msgs = [e for e in self.expected_msgs if e[0] >= limit - 2 * MODEL_LAG]
        model = [m for m in self.engine.measurements[self.meas_checked:] if m.cycle <= limit]
        seen = [m for m in self.seen_meas if m[0] <= limit]
        self.seen_meas = [m for m in self.seen_meas if m[0] > limit]
        for index in range(max(len(model), len(seen))):
            if index >= len(model):
                self.error(f"measurement in cycle {seen[index][0]} that the model does not make: {seen[index][1]}")
                continue
            meas = model[index]
            if index >= len(seen):
                self.error(f"no measurement in cycle {meas.cycle} (seq {meas.seq_id})")
                continue
            cycle, fields = seen[index]
            exp = expected_meas(meas)
            if cycle != meas.cycle:
                self.error(f"measurement of seq {meas.seq_id} in cycle {cycle}, model {meas.cycle}")
            if fields is None or fields != exp:
                wrong = exp if fields is None else {k: (fields[k], v) for k, v in exp.items() if fields[k] != v}
                self.error(f"measurement in cycle {cycle} (seq {meas.seq_id}): (seen, model) {wrong}")
        self.meas_checked += len(model)
        self.meas_total += len(model)
        # every request pulse, as the model predicts it, and the transmitter's first beat 8 cycles later
        predicted = [q for q in self.engine.requests if q <= limit]
        probed = [q for q in self.seen_dreq if q <= limit]
        if predicted != probed:
            self.error(f"o_dreq_req in cycles {probed}, model {predicted}")
        self.engine.requests = [q for q in self.engine.requests if q > limit]
        self.seen_dreq = [q for q in self.seen_dreq if q > limit]
        offered = [q for q in self.requests_seen if q <= limit]
        if offered != probed:
            self.error(f"Delay_Req first beats 8 cycles after requests {offered}, requests {probed}")
        self.requests_seen = [q for q in self.requests_seen if q > limit]
        sent = [(c, q) for c, q in self.seen_sent if c <= limit]
        self.seen_sent = [(c, q) for c, q in self.seen_sent if c > limit]
        for cycle, seq in sent:
            match = [o for o in self.offers if o[1] + 1 == cycle]
            if not match or match[0][2] != seq:
                self.error(f"dreq_sent in cycle {cycle} with seq {seq}, expected {match[0][1:3] if match else None}")
        done = [d for d in self.seen_done if d[0] <= limit]
        self.seen_done = [d for d in self.seen_done if d[0] > limit]
        expected_done = [d for d in self.expected_done if d[0] <= limit]
        self.expected_done = [d for d in self.expected_done if d[0] > limit]
        if [d[0] for d in done] != [d[0] for d in expected_done]:
            self.error(f"dreq_done in cycles {[d[0] for d in done]}, expected {[d[0] for d in expected_done]}")
        for (cycle, fields), (_, seq, t3, epoch, ok) in zip(done, expected_done):
            if fields is None or fields["seq_id"] != seq or fields["ok"] != int(ok) or (
                    ok and (fields["t3"] != t3 or fields["epoch"] != epoch)):
                self.error(f"dreq_done in cycle {cycle}: {fields}, expected seq {seq} t3 {t3} epoch {epoch} ok {ok}")

    def _on_cycle(self, edge):
        if not self.running:
            return
        env = self.env
        self._sample_probes(edge - 1)
        # frames the grandmaster finished: the parser's outcome now, the engine's decision in cycle last + 7
        sent = self.gm.rx.sent
        while self.rx_done < len(sent):
            frame = sent[self.rx_done]
            self.rx_done += 1
            self._parse(frame)
        self._drain(edge - MODEL_LAG)

    def _drain(self, limit):
        """Run the engine model over every event up to cycle `limit`. Within a cycle the engine's specification
        orders them: a restart or enable change first, then the decision of a descriptor, then the transmitter's
        reports, then the due time, timeout and request."""
        env = self.env
        while self.events and self.events[0][0] <= limit:
            cycle = self.events[0][0]
            self.engine.advance(cycle - 1)
            while self.events and self.events[0][0] == cycle:
                _, _, _, kind, payload = heapq.heappop(self.events)
                if kind == "msg":
                    m, desc = payload
                    _, epoch = env.tod.bus(cycle)
                    self.engine.message(desc, m, epoch)
                elif kind == "sent":
                    self.engine.tx_sent(payload, cycle)
                elif kind == "done":
                    seq, t3, epoch, ok = payload
                    self.engine.tx_done(seq, t3, epoch, ok, cycle)
                elif kind == "restart":
                    self.engine.restart(cycle)
                elif kind == "cfg":
                    self.engine.configure(cycle, payload)
        self.engine.advance(limit)
        self.model_cycle = max(self.model_cycle, limit)

    def _parse(self, frame):
        env = self.env
        if env.rst_low(frame.cycle) or env.rst_low(frame.last_cycle):
            raise TestbenchError(f"frame {frame.label} overlaps a reset; the bench does not model that")
        time, epoch = env.tod.bus(frame.cycle)
        # without the sideband the receive unit takes lane 0 and marks the time not ok
        lane = frame.lane if frame.sideband else 0
        sof_units = time.units() + bytes_to_ival(lane, BYTE_TIME_DEFAULT)
        ok = frame.sideband and sof_units >= 0
        sof = Ts.from_units(sof_units) if sof_units >= 0 else None
        beats = (len(frame.data) + 15) // 16
        if frame.last_cycle < frame.cycle + ptp.SOF_INFO_DELAY:
            sof, epoch, ok = Ts(0, 0, 0), 0, False
        result = self.parser.frame(frame.data, frame.mac_err, sof, epoch, ok, self.enables)
        self.results.append((frame, result))
        frame.info["result"] = result
        frame.info["beats"] = beats
        if result.descriptor is not None:
            # keyed by the engine's decision cycle, which the queue spacing sets
            m = frame.last_cycle + ptp.PARSE_MSG_DELAY
            decide = m + ptp.DECIDE_DELAY
            if self.last_decide is not None:
                decide = max(decide, self.last_decide + ptp.DECIDE_SPACING)
            self.last_decide = decide
            self._push(decide, "msg", (m, result.descriptor))
            self.expected_msgs.append((frame.last_cycle + ptp.PARSE_MSG_DELAY, expected_msg(result.descriptor)))

    async def hard_reset(self, cycles=6, at_first=None):
        """Hard reset of the block. `at_first(first)` runs once the first cycle after reset is known (before it),
        to queue stimulus for it. The models restart from the register reset values."""
        task = cocotb.start_soon(self.env.reset(cycles))
        # a few cycles into the reset, after the register master has dropped its own requests
        await ClockCycles(self.dut.clk, min(4, cycles - 1))
        start, end = self.env.reset_windows[-1]
        if at_first is not None:
            at_first(end)
        first = await task
        assert first == end
        # what was predicted before the reset is checked up to it, then every model starts over
        self.events = [e for e in self.events if e[0] < start]
        self._drain(start - 1)
        self.check_probes()
        self.expected_msgs = []
        self.seen_meas = [m for m in self.seen_meas if m[0] >= first]
        self.seen_dreq = [q for q in self.seen_dreq if q >= first]
        self.seen_sent = [q for q in self.seen_sent if q[0] >= first]
        self.seen_done = [q for q in self.seen_done if q[0] >= first]
        self.requests_seen = [q for q in self.requests_seen if q >= first]
        self.expected_done = []
        self.events = []
        self.parser.reset()
        self.identity.reset(start)
        self.tx_cfg = TxConfig()
        self.gm.tx_latency = 0
        self.engine_cfg = EngineConfig(enable=False, learn=True, own_port=self.tx_cfg.own_port)
        self.engine = EngineModel(dataclasses.replace(self.engine_cfg))
        self.tx_seq = 0
        self.enables = {}
        tx = self.gm.tx
        tx.beats, tx.beat_cycles, tx.offering, tx.held = [], [], False, None
        tx.pending_pulses.clear()
        self.offers = self.offers[:len(self.dreq_frames)]
        self.meas_checked = 0
        self.last_decide = None
        self.rx_since = first
        self.model_cycle = first - 1
        return first

    async def reprogram(self, engine_cfg, tx_cfg):
        """Program the units again after a hard reset."""
        self.tx_cfg = tx_cfg
        self.gm.tx_latency = tx_cfg.tx_latency
        engine_cfg.own_port = tx_cfg.own_port
        self.engine_cfg = engine_cfg
        self.engine = EngineModel(dataclasses.replace(engine_cfg, enable=False))
        await self.program()

    async def settle(self, cycles=None):
        """Wait until the grandmaster's queue is empty and the models have caught up."""
        for _ in range(200_000):
            if self.gm.rx.idle():
                break
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, MODEL_LAG + 40 if cycles is None else cycles)

    def expect(self, condition, text):
        """A check of the test itself; a failure joins the bench's problems."""
        if not condition:
            self.error(f"check failed: {text}")

    # Register checks
    async def parser_counts(self):
        seen = {}
        for name in PARSE_COUNTERS:
            seen[name] = await self.read(PARSE_BASE + PARSE_COUNTER_OFFSETS[name])
        return seen

    async def check_parser(self, where=""):
        seen = await self.parser_counts()
        for name in PARSE_COUNTERS:
            if seen[name] != self.parser.counts[name]:
                self.error(f"{where}parser {name} reads {seen[name]}, model {self.parser.counts[name]}")
        return seen

    async def engine_counts(self):
        return {name: await self.read(ENG_COUNTER_BASE + 4 * index) for index, name in enumerate(ENGINE_COUNTERS)}

    async def check_engine(self, where=""):
        seen = await self.engine_counts()
        for name in ENGINE_COUNTERS:
            if seen[name] != self.engine.counts[name]:
                self.error(f"{where}engine {name} reads {seen[name]}, model {self.engine.counts[name]}")
        return seen

    async def read_last(self):
        """The last-measurement group, word 0 first (which latches the rest)."""
        words = [await self.read(LAST_GROUP + 4 * index) for index in range(LAST_WORDS)]

        def ts_at(index):
            ns, sec_lo, sec_hi, subns = words[index:index + 4]
            return ((sec_hi & 0xFFFF) << 32 | sec_lo, ns, subns & 0xFFFF)

        def signed(lo, hi):
            value = hi << 32 | lo
            return value - (1 << 64) if value >> 63 else value

        info = words[21]
        return dict(t1=ts_at(0), t2=ts_at(4), t3=ts_at(8), t4=ts_at(12), ms=signed(words[16], words[17]),
                    sm=signed(words[18], words[19]), seq=words[20] & 0xFFFF, sm_seq=words[20] >> 16,
                    coarse=info & 1, sm_fresh=info >> 1 & 1, epoch=info >> 4 & 0xF,
                    log_interval=(info >> 8 & 0xFF) - (256 if info >> 15 & 1 else 0), words=words)

    def expected_last(self):
        meas = self.engine.last
        if meas is None:
            zero = (0, 0, 0)
            return dict(t1=zero, t2=zero, t3=zero, t4=zero, ms=0, sm=0, seq=0, sm_seq=0, coarse=0, sm_fresh=0,
                        epoch=0, log_interval=0)

        def tup(ts):
            return (0, 0, 0) if ts is None or meas.coarse else (ts.sec, ts.ns, ts.subns)

        return dict(t1=(meas.t1.sec, meas.t1.ns, meas.t1.subns), t2=(meas.t2.sec, meas.t2.ns, meas.t2.subns),
                    t3=tup(meas.t3), t4=tup(meas.t4), ms=meas.ms, sm=meas.sm, seq=meas.seq_id,
                    sm_seq=meas.sm_seq_id, coarse=int(meas.coarse), sm_fresh=int(meas.sm_fresh), epoch=meas.epoch,
                    log_interval=meas.log_interval)

    async def check_timing_rx(self, where=""):
        """The timing receive unit's counters (port 4) against the frames the grandmaster sent since reset."""
        r = self.env.csr.r
        frames = [frame for frame, _ in self.results if frame.cycle >= self.rx_since]
        expected = {
            "CNT_FRAMES": len(frames),
            "CNT_NO_SIDEBAND": sum(not frame.sideband for frame in frames),
            "CNT_STRAY_SIDEBAND": 0,
            "CNT_MAC_ERR": sum(frame.mac_err for frame in frames),
            "LAST_TAG": (len(frames) - 1) & 0xFFFF if frames else 0,
        }
        for name, value in expected.items():
            seen = await self.read(r.LH_RX_REG(4, getattr(r, f"LH_RX_{name}")))
            if seen != value:
                self.error(f"{where}timing receive {name} reads {seen}, expected {value}")

    async def irq_status(self):
        return await self.read("LH_GLOBAL_IRQ_STATUS")

    async def check_last(self, where=""):
        seen = await self.read_last()
        expected = self.expected_last()
        for name, value in expected.items():
            if seen[name] != value:
                self.error(f"{where}LAST {name} reads {seen[name]}, model {value}")
        return seen

    def check_delay_reqs(self, name):
        """Every Delay_Req frame through tshark's PTP dissector."""
        frames = [frame.data for frame, _, _ in self.dreq_frames]
        if not frames:
            return
        expected = []
        for _, request, seq, _ in self.offers[:len(frames)]:
            clock, number = self.identity.at(request)
            expected.append(dict(seq=seq, domain=self.tx_cfg.domain, clock=clock, port=number))
        for problem in tshark_check(frames, expected, capture_path(name)):
            self.error(problem)

    async def finish(self, name, registers=True):
        """Every end-of-test check: models caught up, counters, last measurement, requests, Delay_Req decode."""
        await self.settle()
        self.check_probes()
        if self.msgs_checked == 0 and self.parser.counts["CNT_SYNC"]:
            self.error("no descriptor was compared on the probe")
        if registers:
            await self.check_parser("end: ")
            await self.check_engine("end: ")
            await self.check_last("end: ")
            await self.check_timing_rx("end: ")
        self.check_delay_reqs(name)
        for problem in self.gm.tx.protocol_errors:
            self.error(f"transmit stream: {problem}")
        summary = self.env.finish()
        text = (f"{len(self.results)} frames, {self.msgs_checked} descriptors and {self.meas_total} measurements "
                f"compared, {len(self.dreq_frames)} Delay_Reqs decoded, {len(self.errors)} problems")
        self.dut._log.info(text)
        if self.errors:
            raise TestbenchError(f"{text}; first: " + " | ".join(self.errors[:12]))
        return summary, text
