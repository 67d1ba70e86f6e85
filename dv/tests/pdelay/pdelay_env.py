"""Top-level bench for the peer delay mechanism, built on the PTP bench."""

import heapq
import os
import sys
from dataclasses import dataclass, field

from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "ptp"))

from ptp_env import (  # noqa: E402
    CSR_TO_UNIT, ENG, ENG_CTRL_ENABLE, ENG_CTRL_LEARN, ENG_CTRL_RESTART, OWN_CLOCK, OWN_PORT_NUMBER, TSTX,
    TX_DONE_AFTER_LAST, TX_DONE_AFTER_SIDEBAND, TX_FIRST_BEAT, PtpBench, TxConfig,
)

from env import Levels, _merge, sample  # noqa: E402
from lh_model.grandmaster import _ptp_payload, capture_path, tshark_check  # noqa: E402
from lh_model.pdelay import (  # noqa: E402
    DISCARD_COUNTERS, PDELAY_COUNTER_OFFSETS, PDELAY_COUNTERS, TX_PDELAY_FUP, TX_PDELAY_REQ, TX_PDELAY_RESP,
    PdelayModel, interval_cycles,
)
from lh_model.ptp import (  # noqa: E402
    DELAY_REQ, DELAY_RESP, PARSE_MSG_DELAY, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, PDELAY_TYPES, TWO_STEP_FLAG,
    EngineConfig, PtpMsg, decode, port_id, split_port_id,
)
from lh_model.servo import LINK_RUN, LINK_WAIT, Servo, ServoOrder  # noqa: E402
from lh_model.tod import BYTE_TIME_DEFAULT, SUBNS_BITS, Ts, bytes_to_ival, wrap_signed  # noqa: E402

# Peer delay group
PD_BASE = 0x0C00
PD = {name: PD_BASE + offset for name, offset in (
    ("DELAY_MECH", 0x00), ("DELAY_MECH_CUR", 0x04), ("INTERVAL", 0x08), ("TIMEOUT", 0x0C), ("STATUS", 0x10),
    ("LAST_SEQ", 0x14), ("LINK_LO", 0x18), ("LINK_HI", 0x1C), ("CORR_LO", 0x60), ("CORR_HI", 0x64),
    ("RESP_CLOCK_LO", 0x68), ("RESP_CLOCK_HI", 0x6C), ("RESP_PORT", 0x70),
    ("TSTX_CNT_PD_REQ_FRAMES", 0xE0), ("TSTX_CNT_PD_RESP_FRAMES", 0xE4), ("TSTX_CNT_PD_FUP_FRAMES", 0xE8),
    ("TSTX_CNT_PD_ABANDONED", 0xEC), ("TSTX_NEXT_PD_SEQ", 0xF0), ("SERVO_CNT_LINK", 0xF4),
    ("SERVO_CNT_LINK_DROP", 0xF8))}
PD_TIMES = {"t1": 0xC20, "t2": 0xC30, "t3": 0xC40, "t4": 0xC50}
SERVO_CTRL = 0x0A00

# the link-local destination of every peer delay frame over L2
PD_MAC_L2 = 0x0180_C200_000E

MECH_E2E = 0
MECH_P2P = 1
L_SIM = -16
INTERVAL_SIM = interval_cycles(L_SIM)
# the transmitter takes waiting frames in this order
TX_RANK = (("fup_valid", "fup_ready", "Pdelay_Resp_Follow_Up"), ("preq_valid", "preq_ready", "Pdelay_Req"),
           ("resp_valid", "resp_ready", "Pdelay_Resp"))
# our Pdelay_Req is taken within this many cycles of its due time, behind at most one answer frame in flight
TAKE_WINDOW = 120

TX_KIND = {PDELAY_REQ: TX_PDELAY_REQ, PDELAY_RESP: TX_PDELAY_RESP, PDELAY_RESP_FU: TX_PDELAY_FUP}
KIND_NAMES = {DELAY_REQ: "Delay_Req", PDELAY_REQ: "Pdelay_Req", PDELAY_RESP: "Pdelay_Resp",
              PDELAY_RESP_FU: "Pdelay_Resp_Follow_Up"}

SECOND_PEER_PORT = port_id(0x00AA_BBFF_FECC_DDEE, 2)
OWN_PORT = port_id(OWN_CLOCK, OWN_PORT_NUMBER)
UNITS = 1 << SUBNS_BITS


def signed64(lo, hi):
    return wrap_signed(hi << 32 | lo, 64)


def ts_words(ts):
    return (0, 0, 0) if ts is None else (ts.sec, ts.ns, ts.subns)


# Frames the block sends


@dataclass
class SentFrame:
    """A frame from the transmit stream, with its egress time and outcome report as the bench works them out."""

    frame: object
    request: int
    msg: PtpMsg | None
    cut: bool = False
    egress: Ts | None = None
    epoch: int | None = None
    done: int | None = None
    expected: dict = field(default_factory=dict)

    @property
    def kind(self):
        return None if self.msg is None else self.msg.msg_type

    @property
    def ok(self):
        return self.frame.sideband_cycle is not None

    def label(self):
        return f"{KIND_NAMES.get(self.kind, 'frame')} seq {self.msg.seq_id if self.msg else '?'} of cycle {self.request}"


# The bench


class PdelayBench(PtpBench):
    """The PTP bench with the peer delay group and the peer delay model. The grandmaster is the link peer.

    Each frame the block sends is decoded and given its egress time from the transmit sideband. A Delay_Req goes
    through the PTP bench's own checks. Of the peer delay frames, our Pdelay_Req is checked against the due times
    and the transmitter's sequence, and every Pdelay_Resp and Follow_Up against the fields the model's responder
    asks for. The grandmaster checks the answers to its own requests against the block's time as the bench gives
    it (``stamp``). The model follows every descriptor and transmitter report in cycle order and gives the
    counters and the released samples.
    """

    def __init__(self, env, gm_kwargs, engine_cfg, tx_cfg, parse_enables=None):
        super().__init__(env, gm_kwargs, engine_cfg, tx_cfg, parse_enables)
        self.gm.answer = False
        self.gm.slave_stamp = self.stamp
        # the engine's link delay output (o_link_valid, o_link), read only
        engine = env.dut.dut.u_ptp_engine
        self.probe["link_valid"] = engine.o_link_valid
        self.probe["link"] = engine.o_link
        for name in ("preq", "resp", "fup"):
            self.probe[f"{name}_valid"] = getattr(engine, f"o_{name}_valid")
            self.probe[f"{name}_ready"] = getattr(engine, f"i_{name}_ready")
        self.links_seen = []
        self.takes_seen = 0
        self.pd = PdelayModel(domain=engine_cfg.domain, own_port=tx_cfg.own_port, log_interval=0, timeout=0)
        self.sent = []
        self.first_beats = []  # frames whose first beat was offered, not yet complete
        self.pd_seq = 0
        self.mech_written = MECH_E2E
        self.mech_levels = Levels(MECH_E2E)  # the mode in force, by cycle
        self.interval_levels = Levels(0)
        self.dreq_every = engine_cfg.dreq_every
        self.last_done = None
        self.asked_at = None
        self.last_resp = None
        self.servo = ServoOrder([Servo()])
        self.servo_enable = Levels(0)
        self.servo_cycle = -1
        self.pd_restart = None
        self.tx_since = 0
        self.timeout = 0
        env.csr_write_hooks.append(self._on_servo_write)
        env.csr_write_hooks.append(self._on_pdelay_write)

    @classmethod
    async def create(cls, dut, watchdog, gm_kwargs=None, engine_cfg=None, tx_cfg=None, mech=MECH_P2P,
                     interval=L_SIM, timeout=0):
        engine_cfg = engine_cfg or EngineConfig(learn=True, dreq_every=1)
        bench = await super().create(dut, watchdog, gm_kwargs=gm_kwargs, engine_cfg=engine_cfg, tx_cfg=tx_cfg)
        await bench.write_pdelay(interval=interval, timeout=timeout)
        if mech != MECH_E2E:
            await bench.write_pdelay(mech=mech)
            await bench.restart()
        return bench

    def check_header(self):
        """The PTP bench's offsets and the peer delay group's, against the C header."""
        super().check_header()
        r = self.env.csr.r
        pairs = [(f"LH_PDELAY_{name}", addr) for name, addr in PD.items()]
        pairs += [(f"LH_PDELAY_CNT_{name}", addr) for name, addr in PDELAY_COUNTER_OFFSETS.items()]
        pairs += [(f"LH_PDELAY_{time.upper()}_{word}", base + 4 * index) for time, base in PD_TIMES.items()
                  for index, word in enumerate(("NS", "SEC_LO", "SEC_HI", "SUBNS"))]
        for name, addr in pairs:
            if name not in r:
                self.error(f"register header lacks {name}")
            elif getattr(r, name) != addr:
                self.error(f"register header gives {name} = {getattr(r, name):#06x}, the specification {addr:#06x}")

    # Registers
    async def write_pdelay(self, mech=None, interval=None, timeout=None):
        """DELAY_MECH, PDELAY_INTERVAL or PDELAY_TIMEOUT. The bench follows them through its write hook."""
        for reg, value in (("DELAY_MECH", mech), ("INTERVAL", interval), ("TIMEOUT", timeout)):
            if value is not None:
                await self.write(PD[reg], value)

    def _on_pdelay_write(self, wr):
        """A write of the group's settings, which reach the unit two cycles after the write's handshake."""
        addr = wr.addr & 0xFFFC
        cycle = wr.cycle + CSR_TO_UNIT
        if addr == PD["DELAY_MECH"]:
            self.mech_written = _merge(self.mech_written, wr.data, wr.strb) & 1
            self._push(cycle, "cfg", {"pd_mech": self.mech_written})
        elif addr == PD["INTERVAL"]:
            value = wrap_signed(_merge(self.interval_levels.at(cycle) & 0xFF, wr.data, wr.strb) & 0xFF, 8)
            self.interval_levels.set(cycle, value)
            self._push(cycle, "cfg", {"pd_log_interval": value})
        elif addr == PD["TIMEOUT"]:
            self.timeout = _merge(self.timeout, wr.data, wr.strb)
            self._push(cycle, "cfg", {"pd_timeout": self.timeout})

    async def restart(self):
        await super().restart()
        self.mech_levels.set(self.restarts[-1], self.mech_written)

    def mech_at(self, cycle):
        return self.mech_levels.at(cycle)

    def stamp(self, kind, cycle, lane):
        """The block's time (2^-16 ns) of an SFD on `lane`: a receive first beat in `cycle` (kind "rx") or a
        transmit sideband in `cycle` (kind "tx"), which adds the transmit latency."""
        time, _ = self.env.tod.bus(cycle)
        units = time.units() + bytes_to_ival(lane, BYTE_TIME_DEFAULT)
        return units + (self.tx_cfg.tx_latency if kind == "tx" else 0)

    async def read_counters(self):
        return {name: await self.read(PDELAY_COUNTER_OFFSETS[name]) for name in PDELAY_COUNTERS}

    async def read_exchange(self):
        """The words of the last released exchange."""
        words = await self.read_names(("LAST_SEQ", "LINK_LO", "LINK_HI", "CORR_LO", "CORR_HI", "RESP_CLOCK_LO",
                                       "RESP_CLOCK_HI", "RESP_PORT"))
        seen = dict(seq=words["LAST_SEQ"] & 0xFFFF, link=signed64(words["LINK_LO"], words["LINK_HI"]),
                    corr=signed64(words["CORR_LO"], words["CORR_HI"]),
                    responder=port_id(words["RESP_CLOCK_HI"] << 32 | words["RESP_CLOCK_LO"],
                                      words["RESP_PORT"] & 0xFFFF))
        for name, base in PD_TIMES.items():
            ns, sec_lo, sec_hi, subns = [await self.read(base + 4 * index) for index in range(4)]
            seen[name] = ((sec_hi & 0xFFFF) << 32 | sec_lo, ns, subns & 0xFFFF)
        return seen

    def expected_exchange(self):
        last = self.pd.last
        if last is None:
            zero = (0, 0, 0)
            return dict(seq=0, link=0, corr=0, responder=0, t1=zero, t2=zero, t3=zero, t4=zero)
        return dict(seq=last.seq_id, link=last.delay, corr=last.corr, responder=last.responder, t1=ts_words(last.t1),
                    t2=ts_words(last.t2), t3=ts_words(last.t3), t4=ts_words(last.t4))

    def differ(self, label, seen, expected):
        """Record every name whose value read differs from the one expected."""
        for name, value in expected.items():
            if seen[name] != value:
                self.error(f"{label}{name} reads {seen[name]}, expected {value}")
        return seen

    async def read_names(self, names):
        return {name: await self.read(PD[name]) for name in names}

    async def check_exchange(self, where=""):
        return self.differ(f"{where}exchange ", await self.read_exchange(), self.expected_exchange())

    async def check_counters(self, where=""):
        return self.differ(f"{where}CNT_", await self.read_counters(), self.pd.counts)

    async def check_mode(self, where=""):
        cycle = self.env.cycle()
        written = await self.read(PD["DELAY_MECH"])
        current = await self.read(PD["DELAY_MECH_CUR"])
        want = (self.mech_written, self.mech_at(cycle))
        if (written, current) != want:
            self.error(f"{where}DELAY_MECH, DELAY_MECH_CUR read {(written, current)}, expected {want}")
        return written, current

    async def check_transmitter(self, where=""):
        """The transmitter's peer delay counters against the frames taken from the stream."""
        frames = [s for s in self.sent if s.kind in TX_KIND and s.request >= self.tx_since]
        want = dict(TSTX_CNT_PD_REQ_FRAMES=sum(s.kind == PDELAY_REQ for s in frames),
                    TSTX_CNT_PD_RESP_FRAMES=sum(s.kind == PDELAY_RESP for s in frames),
                    TSTX_CNT_PD_FUP_FRAMES=sum(s.kind == PDELAY_RESP_FU for s in frames),
                    TSTX_CNT_PD_ABANDONED=sum(not s.ok for s in frames), TSTX_NEXT_PD_SEQ=self.pd_seq)
        self.differ(where, await self.read_names(want), want)

    async def check_servo(self, where=""):
        servo = self.servo.servos[0]
        want = dict(SERVO_CNT_LINK=servo.cnt_link, SERVO_CNT_LINK_DROP=servo.cnt_link_drop)
        self.differ(where, await self.read_names(want), want)

    async def check_irq(self, where=""):
        """Interrupt bits 16 and 17 against the counters, for a run without W1C clears of them."""
        status = await self.read("LH_GLOBAL_IRQ_STATUS")
        want = (int(any(self.pd.counts[name] for name in DISCARD_COUNTERS)), int(self.pd.counts["SAMPLE"] > 0))
        seen = (status >> 16 & 1, status >> 17 & 1)
        if seen != want:
            self.error(f"{where}IRQ_STATUS discard and sample bits {seen}, model {want}")

    async def check_pdelay(self, where=""):
        await self.catch_up()
        self.check_links(where)
        await self.check_counters(where)
        await self.check_exchange(where)
        await self.check_transmitter(where)
        await self.check_servo(where)

    async def catch_up(self):
        await self.settle()
        self._drain(self.env.cycle() - 1)

    def _sample_probes(self, cycle):
        super()._sample_probes(cycle)
        if self.env.rst_low(cycle):
            return
        if sample(self.probe["link_valid"]) == 1:
            raw = sample(self.probe["link"])
            self.links_seen.append(None if raw is None else (wrap_signed(raw >> 16, 64), raw & 0xFFFF))
        # the transmitter's order among the waiting peer delay frames, on the engine's ports
        waiting = []
        for valid, ready, name in TX_RANK:
            if sample(self.probe[ready]) == 1:
                self.takes_seen += 1
                if sample(self.probe[valid]) != 1:
                    self.error(f"cycle {cycle}: {name} taken with its valid low")
                if waiting:
                    self.error(f"cycle {cycle}: {name} taken while a {waiting[0]} waited")
            if sample(self.probe[valid]) == 1:
                waiting.append(name)

    def check_links(self, where=""):
        """Every sample on the engine's link delay output, in order, against the model's released samples."""
        model = [(s.delay, s.seq_id) for s in self.pd.samples]
        if self.links_seen != model:
            first = next((i for i, pair in enumerate(zip(self.links_seen, model)) if pair[0] != pair[1]),
                         min(len(model), len(self.links_seen)))
            self.error(f"{where}{len(self.links_seen)} samples on o_link, the model released {len(model)}; first "
                       f"difference at sample {first}: {self.links_seen[first:first + 1]}, model {model[first:first + 1]}")

    def _parse(self, frame):
        spacing = self.last_decide
        super()._parse(frame)
        desc = frame.info["result"].descriptor
        if desc is not None and desc.msg.msg_type in PDELAY_TYPES:
            # peer delay descriptors bypass the engine's queue, so they neither wait in it nor space it
            self.last_decide = spacing

    # Events
    def _push(self, cycle, kind, payload):
        rank = {"restart": 0, "cfg": 0, "msg": 1, "sent": 2, "done": 2, "tx_taken": 2, "pd_sent": 3, "pd_done": 3}
        if kind == "msg" and payload[1].msg.msg_type in PDELAY_TYPES:
            cycle = payload[0]
        heapq.heappush(self.events, (cycle, rank[kind], self.order, kind, payload))
        self.order += 1

    def _on_identity_write(self, wr):
        change = self.identity.on_write(wr)
        if change is not None:
            cycle, clock, number = change
            self.engine.set_own_port(port_id(clock, number), cycle)
            self._push(cycle, "cfg", {"pd_own_port": port_id(clock, number)})

    def _on_servo_write(self, wr):
        if wr.addr & 0xFFFC == SERVO_CTRL:
            cycle = wr.cycle + CSR_TO_UNIT
            self.servo_enable.set(cycle, _merge(self.servo_enable.at(cycle), wr.data, wr.strb) & 1)

    def _drain(self, limit):
        """The engine and peer delay models over every event up to cycle `limit`. Within a cycle: the register
        values, the engine's restart, the peer delay unit's due time and timeout, the descriptors, the transmitter,
        and last the peer delay unit's restart, which clears it at the end of its cycle."""
        pd = self.pd
        while self.events and self.events[0][0] <= limit:
            cycle = self.events[0][0]
            self.engine.advance(cycle - 1)
            self._restart_pdelay(cycle - 1)
            pd.advance(cycle - 1)
            while self.events and self.events[0][0] == cycle and self.events[0][1] == 0:
                _, _, _, kind, payload = heapq.heappop(self.events)
                if kind == "restart":
                    self.engine.restart(cycle)
                    self.pd_restart = cycle
                else:
                    self._configure(cycle, payload)
            self._advance_pd(cycle)
            while self.events and self.events[0][0] == cycle:
                _, _, _, kind, payload = self.events[0]
                if kind == "tx_taken" and payload.frame is None and not payload.cut:
                    # the models wait for the whole frame, which the MAC may hold for a while
                    limit = cycle - 1
                    break
                heapq.heappop(self.events)
                self._dispatch(cycle, kind, payload)
            if limit < cycle:
                break
            self._restart_pdelay(cycle)
        self.engine.advance(limit)
        self._restart_pdelay(limit)
        self._advance_pd(limit)
        self.model_cycle = max(self.model_cycle, limit)

    def _restart_pdelay(self, cycle):
        if self.pd_restart is not None and self.pd_restart <= cycle:
            self.pd.restart(self.pd_restart)
            self._engine_mode(self.pd_restart)
            self.pd_restart = None

    def _clear_pdelay(self, cycle, enable):
        """``enable`` low holds the peer delay unit cleared, and high starts it as a restart does, but neither
        changes the mode in force."""
        pd = self.pd
        written = pd.mech
        pd.restart(cycle, p2p=pd.p2p)
        pd.mech = written
        if not enable:
            pd.next_due = None

    def _advance_pd(self, cycle):
        pd = self.pd
        released = len(pd.samples)
        pd.advance(cycle)
        if pd.requester.asked and self.asked_at is None:
            self.asked_at = pd.next_due - interval_cycles(pd.log_interval)
        for sample in pd.samples[released:]:
            self._servo_sample(sample.cycle, sample.delay)

    def _servo_sample(self, cycle, delay):
        """A released sample through the servo's link rules. Without Syncs no update holds the datapath, so the
        servo model is stepped only through the cycles that the sample's wait and run need."""
        for step in (cycle - 1, cycle):
            self._servo_cycle(step)
        self.servo.link(cycle, delay)
        for step in (cycle + LINK_WAIT, cycle + LINK_WAIT + LINK_RUN):
            self._servo_cycle(step)

    def _servo_cycle(self, cycle):
        if cycle <= self.servo_cycle:
            return
        self.servo_cycle = cycle
        self.servo.p2p = bool(self.mech_at(cycle))
        self.servo.cycle(cycle, self.servo_enable.at(cycle) == 1, restart=cycle in self.restarts)

    def _engine_mode(self, cycle):
        """In peer-to-peer mode the engine sends no Delay_Req, so its model asks for none."""
        self.engine.cfg.dreq_every = 0 if self.pd.p2p else self.dreq_every

    def _configure(self, cycle, changes):
        pd = self.pd
        engine_changes = {}
        for key, value in changes.items():
            if key == "pd_mech":
                pd.mech = value & 1
            elif key == "pd_log_interval":
                pd.log_interval = value
            elif key == "pd_timeout":
                pd.timeout = value
            elif key == "pd_own_port":
                pd.own_port = value
            else:
                engine_changes[key] = value
        if "domain" in engine_changes:
            pd.domain = engine_changes["domain"]
        if "enable" in engine_changes and engine_changes["enable"] != self.engine.cfg.enable:
            self._clear_pdelay(cycle, engine_changes["enable"])
        if "dreq_every" in engine_changes:
            self.dreq_every = engine_changes["dreq_every"]
            if pd.p2p:
                engine_changes["dreq_every"] = 0
        if engine_changes:
            self.engine.configure(cycle, engine_changes)

    def _dispatch(self, cycle, kind, payload):
        pd = self.pd
        env = self.env
        if kind == "msg":
            m, desc = payload
            if desc.msg.msg_type in PDELAY_TYPES or (desc.msg.msg_type == DELAY_RESP and pd.p2p):
                # dropped uncounted in the cycle of a restart and while the engine is held cleared
                if self.pd_restart != cycle and self.engine.cfg.enable:
                    pd.message(desc, cycle)
            else:
                _, epoch = env.tod.bus(cycle)
                self.engine.message(desc, m, epoch)
        elif kind == "sent":
            self.engine.tx_sent(payload, cycle)
        elif kind == "done":
            seq, t3, epoch, ok = payload
            self.engine.tx_done(seq, t3, epoch, ok, cycle)
        elif kind == "tx_taken":
            if payload.kind in TX_KIND and not payload.cut:
                self._taken(cycle, payload)
        elif kind == "pd_sent":
            pd.sent(payload.msg.seq_id)
        elif kind == "pd_done" and self.engine.cfg.enable:
            sent = payload
            pd.done(TX_KIND[sent.kind], sent.msg.seq_id, sent.egress, sent.epoch, sent.ok, cycle)
            self.last_done = cycle

    def _taken(self, cycle, sent):
        """The transmitter took one of our peer delay frames in `cycle`: the rank of what was waiting, then the
        frame against what the model asks for."""
        pd = self.pd
        responder = pd.responder
        kind = sent.kind
        if self.last_done is not None and cycle <= self.last_done and self.last_done - cycle < 64:
            self.error(f"{sent.label()} taken before the report of the frame before it (cycle {self.last_done})")
        if kind == PDELAY_REQ:
            if not pd.requester.asked:
                self.error(f"{sent.label()} taken with no request due (model in cycle {cycle})")
            elif cycle - self.asked_at > TAKE_WINDOW:
                self.error(f"{sent.label()} taken {cycle - self.asked_at} cycles after its due time")
            pd.taken(cycle)
            self.asked_at = None
            return
        fields = responder.pending_resp() if kind == PDELAY_RESP else responder.pending_fup()
        if fields is None:
            self.error(f"{sent.label()} taken, but the responder asks for no {KIND_NAMES[kind]}")
            return
        want = dict(fields)
        want.update(domain=self.tx_cfg.domain, log_interval=0x7F,
                    flags=TWO_STEP_FLAG if kind == PDELAY_RESP else 0)
        sent.expected.update(want)
        self._compare(sent, want, "model")
        if kind == PDELAY_RESP:
            responder.resp_taken()
        else:
            responder.fup_taken()

    def _compare(self, sent, want, source):
        msg = sent.msg
        wrong = {key: (getattr(msg, key), value) for key, value in want.items() if getattr(msg, key) != value}
        if wrong:
            self.error(f"{sent.label()}: (seen, {source}) {wrong}")

    # Transmit side
    def _on_offer(self, cycle):
        """A first beat offered in `cycle`: the transmitter took its request nine cycles before. The models stop
        at that cycle until the whole frame is known."""
        pending = SentFrame(None, cycle - TX_FIRST_BEAT, None)
        self.first_beats.append(pending)
        self._push(pending.request, "tx_taken", pending)

    def _on_tx_frame(self, frame):
        if not self.first_beats:
            self.error(f"transmit frame without an offered first beat (last beat in cycle {frame.last_cycle})")
            return
        sent = self.first_beats.pop(0)
        request = sent.request
        first = request + TX_FIRST_BEAT
        try:
            msg = decode(_ptp_payload(frame.data))
        except (ValueError, IndexError):
            msg = None
        sent.frame, sent.msg = frame, msg
        self.sent.append(sent)
        if msg is None or msg.msg_type not in KIND_NAMES:
            self.error(f"transmit frame of request cycle {request} is no Delay_Req or peer delay message: "
                       f"{frame.data.hex()}")
            return
        mode = self.mech_at(request)
        if msg.msg_type == DELAY_REQ:
            if mode == MECH_P2P:
                self.error(f"{sent.label()} sent in peer-to-peer mode")
            super()._on_offer(first)
            super()._on_tx_frame(frame)
            return
        if mode == MECH_E2E:
            self.error(f"{sent.label()} sent in end-to-end mode")
        for problem in frame.problems:
            self.error(f"{sent.label()}: {problem}")
        if frame.tuser:
            self.error(f"{sent.label()}: tuser set")
        if frame.sideband_cycle is None:
            sent.done = frame.last_cycle + self.tx_cfg.timeout + TX_DONE_AFTER_LAST
        else:
            s = frame.sideband_cycle
            _, sent.epoch = self.env.tod.bus(s)
            sent.egress = Ts.from_units(self.stamp("tx", s, frame.lane))
            sent.done = max(s + TX_DONE_AFTER_SIDEBAND, frame.last_cycle + TX_DONE_AFTER_LAST)
        clock, number = self.identity.at(request)
        want = dict(domain=self.tx_cfg.domain, src_port=port_id(clock, number))
        if msg.msg_type == PDELAY_RESP:
            self.last_resp = sent
        elif msg.msg_type == PDELAY_RESP_FU and self.last_resp is not None:
            # a Follow_Up carries the identity and domain copied for its Pdelay_Resp
            want.update(domain=self.last_resp.msg.domain, src_port=self.last_resp.msg.src_port)
        if msg.msg_type == PDELAY_REQ:
            origin, _ = self.env.tod.bus(request)
            want.update(seq_id=self.pd_seq, req_port=0, flags=0, correction=0, body_sec=origin.sec,
                        body_ns=origin.ns, log_interval=self.interval_levels.at(request))
            self.pd_seq = (self.pd_seq + 1) & 0xFFFF
        sent.expected.update(want)
        self._compare(sent, want, "expected")
        self._push(request + 1, "pd_sent", sent)
        self._push(sent.done, "pd_done", sent)

    def check_delay_reqs(self, name):
        """Every frame the block sent through tshark's PTP dissector, with the fields the bench expected of it."""
        frames, expected = [], []
        for sent in self.sent:
            if sent.msg is None:
                continue
            clock, number = split_port_id(sent.msg.src_port)
            want = dict(seq=sent.msg.seq_id, domain=sent.msg.domain, clock=clock, port=number)
            if sent.kind != DELAY_REQ:
                got = sent.expected
                want.update(msg_type=sent.kind, two_step=int(sent.kind == PDELAY_RESP))
                if self.tx_cfg.transport == 0:
                    want["dst_mac"] = PD_MAC_L2
                want.update({key: got[key] for key in ("log_interval", "correction") if key in got})
                if sent.kind != PDELAY_REQ and "req_port" in got:
                    want["req_port"] = got["req_port"]
                stamp = {PDELAY_REQ: "pdreq_origin", PDELAY_RESP: "receipt", PDELAY_RESP_FU: "response"}[sent.kind]
                if "body_sec" in got:
                    want.update({f"{stamp}_sec": got["body_sec"], f"{stamp}_ns": got["body_ns"]})
            frames.append(sent.frame.data)
            expected.append(want)
        if frames:
            for problem in tshark_check(frames, expected, capture_path(name)):
                self.error(problem)

    # Resets
    async def hard_reset(self, cycles=6, at_first=None):
        def inside(first_cycle):
            # a frame cut by the reset never completes
            for pending in self.first_beats:
                pending.cut = True
            if at_first is not None:
                at_first(first_cycle)

        first = await super().hard_reset(cycles, inside)
        start = self.env.reset_windows[-1][0]
        self.pd.hard_reset()
        self.pd.own_port = self.tx_cfg.own_port
        self.pd.domain = 0
        self.pd.log_interval = 0
        self.pd.timeout = 0
        self.mech_written = MECH_E2E
        self.mech_levels.set(start, MECH_E2E)
        self.interval_levels.set(start, 0)
        self.timeout = 0
        self.dreq_every = self.engine_cfg.dreq_every
        self.first_beats = []
        self.pd_seq = 0
        self.last_done = self.asked_at = self.pd_restart = self.last_resp = None
        self.servo = ServoOrder([Servo()])
        self.servo_enable.set(start, 0)
        self.links_seen = []
        self.takes_seen = 0
        self.tx_since = first
        return first

    async def reprogram(self, engine_cfg, tx_cfg):
        await super().reprogram(engine_cfg, tx_cfg)
        self.pd.domain = engine_cfg.domain
        self.dreq_every = engine_cfg.dreq_every

    # Waiting
    async def until(self, condition, limit=100_000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"test set-up: {what} not reached in {limit} cycles")

    def frames_of(self, kind):
        return [sent for sent in self.sent if sent.kind == kind]

    async def next_request(self, limit=3 * INTERVAL_SIM):
        """Wait for our next Pdelay_Req to leave; returns its SentFrame."""
        count = len(self.frames_of(PDELAY_REQ))
        await self.until(lambda: len(self.frames_of(PDELAY_REQ)) > count, limit, "our next Pdelay_Req")
        return self.frames_of(PDELAY_REQ)[count]

    async def quiet(self):
        """Stop the peer's traffic and, in peer-to-peer mode, let our next Pdelay_Req go out and its timeout pass, so
        that nothing moves while the registers are read."""
        gm = self.gm
        gm.answer_pdelay = False
        gm.stop_pdelay()
        if self.mech_at(self.env.cycle()) == MECH_P2P and self.engine.cfg.enable:
            sent = await self.next_request()
            await self.until(lambda: self.env.cycle() > sent.done + 4, 1000, "the report of our last Pdelay_Req")
            if self.pd.timeout:
                await ClockCycles(self.dut.clk, self.pd.timeout + 20)

    async def finish(self, name, registers=True):
        await self.quiet()
        await self.catch_up()
        if registers:
            await self.check_pdelay("end: ")
            await self.check_mode("end: ")
            await self.check_irq("end: ")
        if self.pd.responder.waiting:
            self.error(f"the model's responder still waits on {len(self.pd.responder.waiting)} requests at the end")
        for problem in self.gm.peer_problems + [p for record in self.gm.peer_reqs for p in record.problems]:
            self.error(f"grandmaster: {problem}")
        counts = {name: value for name, value in self.pd.counts.items() if value}
        frames = sum(sent.kind in TX_KIND for sent in self.sent)
        self.dut._log.info(f"{frames} peer delay frames sent ({self.takes_seen} takes on the engine's ports), "
                           f"{len(self.pd.samples)} samples released, "
                           f"{sum(r.checked for r in self.gm.peer_reqs)} answers checked by the peer, model counts {counts}")
        return await super().finish(name, registers)


async def make_bench(dut, watchdog, tx_cfg=None, mech=MECH_P2P, timeout=0, offset_ns=12_345.5, engine=None,
                     **gm):
    """The bench in peer-to-peer mode unless told otherwise, with the peer at its defaults."""
    gm_kwargs = dict(dict(log_interval=-18, delay_ms=700 << 16, delay_sm=650 << 16), **gm)
    tx_cfg = tx_cfg or TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER)
    engine_cfg = EngineConfig(**dict(dict(learn=True, dreq_every=1), **(engine or {})))
    bench = await PdelayBench.create(dut, watchdog, gm_kwargs=gm_kwargs, engine_cfg=engine_cfg, tx_cfg=tx_cfg,
                                     mech=mech, timeout=timeout)
    bench.align_master(offset_ns)
    return bench


async def run_requests(bench, count, each=None):
    """Let `count` of our Pdelay_Req go out and close, calling `each(index, sent)` as each leaves. The request that
    closes the last one is left unanswered, so that every answer is known when the test counts them."""
    bench.gm.answer_pdelay = True
    for index in range(count + 1):
        if index == count:
            bench.gm.answer_pdelay = False
        sent = await bench.next_request()
        if each is not None and index < count:
            each(index, sent)
        if index:
            # the request before this one has closed: its exchange in the registers
            await bench.catch_up()
            await bench.check_exchange(f"after request {index}: ")


def expect_true_delay(bench, first=0, slack=4):
    """Every released sample from the `first` on within `slack` 2^-16 ns of the mean of the grandmaster's two link
    delays, which is what the peer's clock and the wire give when the frequency error is zero."""
    gm = bench.gm
    true = (gm.delay_ms + gm.delay_sm) / 2
    for sample in bench.pd.samples[first:]:
        bench.expect(abs(sample.delay - true) <= slack,
                     f"sample of seq {sample.seq_id} is {sample.delay / UNITS:.4f} ns, the link {true / UNITS:.4f} ns")


def request_ages(bench, outcome):
    """The age of each request that closed with `outcome`, from its take to its close."""
    taken = {sent.msg.seq_id: sent.request for sent in bench.frames_of(PDELAY_REQ)}
    return [cycle - taken[seq] for cycle, seq, name in bench.pd.outcomes if name == outcome and seq in taken]


# Accesses on the register port's pins, for the cycles around a reset or restart


def _drive(dut, **values):
    for name, value in values.items():
        getattr(dut, f"csr_{name}").value = value


async def _handshakes(bench, channels, cycles=40):
    """Hold the valids of `channels` until each has its handshake; returns the cycle of each handshake."""
    dut = bench.dut
    seen = {}
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        for channel in channels:
            valid = getattr(dut, f"csr_{channel}valid")
            if channel not in seen and int(valid.value) and int(getattr(dut, f"csr_{channel}ready").value):
                valid.value = 0
                seen[channel] = bench.env.cycle() - 1
        if len(seen) == len(channels):
            return seen
    raise AssertionError(f"test set-up: handshakes {seen} of {channels} in {cycles} cycles")


async def _read_data(bench, cycles=20):
    dut = bench.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        if int(dut.csr_rvalid.value):
            return int(dut.csr_rdata.value)
    raise AssertionError(f"test set-up: no read data in {cycles} cycles")


def _forget_responses(bench):
    """The register master did not make the accesses driven on the pins, so it drops their responses."""
    master = bench.env.csr.master
    master.read_if.r_channel.clear()
    master.write_if.b_channel.clear()


MEETING_BEATS = 5


@dataclass
class Meeting:
    """Where a restart met a register read and a descriptor: the restart cycle, the read's address cycle and
    data, and the frame whose descriptor was aimed at the cycle after the restart."""

    restart: int
    read_cycle: int
    data: int
    frame: object = None

    @property
    def descriptor(self):
        return None if self.frame is None else self.frame.last_cycle + PARSE_MSG_DELAY


async def restart_meeting(bench, read_addr, queue=None, lead=40):
    """A PTP restart written on the register port's pins, with a read of `read_addr` whose address is taken in the
    first cycle after the restart, and a frame of five beats, queued by `queue(earliest)`, placed so that its
    descriptor reaches the engine in that cycle as well. The restart acts two cycles after the write's handshake."""
    dut = bench.dut
    env = bench.env
    start = env.cycle() + lead
    frame = None
    if queue is not None:
        frame = queue(start + CSR_TO_UNIT + 1 - PARSE_MSG_DELAY - (MEETING_BEATS - 1))
    while env.cycle() < start:
        await RisingEdge(dut.clk)
    cfg = bench.engine_cfg
    value = (ENG_CTRL_ENABLE if cfg.enable else 0) | (ENG_CTRL_LEARN if cfg.learn else 0) | ENG_CTRL_RESTART
    _drive(dut, awaddr=ENG["CTRL"], awprot=0, awvalid=1, wdata=value, wstrb=0xF, wvalid=1, bready=1, rready=1)
    written = max((await _handshakes(bench, ("aw", "w"))).values())
    restart = written + CSR_TO_UNIT
    bench.restarts.append(restart)
    bench._push(restart, "restart", None)
    bench.mech_levels.set(restart, bench.mech_written)
    while env.cycle() < restart + 1:
        await RisingEdge(dut.clk)
    _drive(dut, araddr=read_addr, arprot=0, arvalid=1)
    read_cycle = (await _handshakes(bench, ("ar",)))["ar"]
    data = await _read_data(bench)
    await ClockCycles(dut.clk, 4)
    _forget_responses(bench)
    meeting = Meeting(restart, read_cycle, data, frame)
    await bench.until(lambda: frame is None or frame.sent, 200, "the meeting frame")
    bench.expect(read_cycle == restart + 1, f"test set-up: read taken in cycle {read_cycle}, restart {restart}")
    bench.expect(frame is None or meeting.descriptor == restart + 1,
                 f"test set-up: descriptor in cycle {meeting.descriptor}, restart in {restart}")
    return meeting


async def held_accesses(bench, read_addr, write=None):
    """A read of `read_addr` (and a write of `write`, an (address, value) pair) driven on the pins inside a hard
    reset and held until taken, which must be in the first cycle the port can take them. Returns (read cycle,
    data, write cycle)."""
    dut = bench.dut
    _drive(dut, araddr=read_addr, arprot=0, arvalid=1, rready=1)
    if write is not None:
        _drive(dut, awaddr=write[0], awprot=0, awvalid=1, wdata=write[1], wstrb=0xF, wvalid=1, bready=1)
    channels = ("ar",) if write is None else ("ar", "aw", "w")
    cycles = await _handshakes(bench, channels)
    data = await _read_data(bench)
    await ClockCycles(dut.clk, 4)
    _forget_responses(bench)
    read_cycle = cycles["ar"]
    write_cycle = None if write is None else max(cycles["aw"], cycles["w"])
    return read_cycle, data, write_cycle
