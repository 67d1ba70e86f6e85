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

from env import Levels, _merge  # noqa: E402
from lh_model.grandmaster import _ptp_payload, capture_path, tshark_check, wire_time  # noqa: E402
from lh_model.pdelay import (  # noqa: E402
    DISCARD_COUNTERS, PDELAY_COUNTER_OFFSETS, PDELAY_COUNTERS, TX_PDELAY_FUP, TX_PDELAY_REQ, TX_PDELAY_RESP,
    PdelayModel, interval_cycles,
)
from lh_model.ptp import (  # noqa: E402
    DELAY_REQ, DELAY_RESP, PARSE_MSG_DELAY, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, PDELAY_TYPES, TWO_STEP_FLAG,
    EngineConfig, PtpMsg, decode, frame_for, port_id, split_port_id,
)
from lh_model.servo import Servo, ServoOrder  # noqa: E402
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
STATUS_WAITING_SHIFT = 4
IRQ_PD_DISCARD = 1 << 16
IRQ_PD_SAMPLE = 1 << 17
SERVO_CTRL = 0x0A00

MECH_E2E = 0
MECH_P2P = 1
L_SIM = -16
INTERVAL_SIM = interval_cycles(L_SIM)
# cycles the bench runs the models behind the simulation, so that every frame the block sent is known
PD_LAG = 64
# a waiting frame of higher rank may be passed over for this many cycles after it became due, because the
# valids to the transmitter are registered
ORDER_SLACK = 3

TX_KIND = {PDELAY_REQ: TX_PDELAY_REQ, PDELAY_RESP: TX_PDELAY_RESP, PDELAY_RESP_FU: TX_PDELAY_FUP}
KIND_NAMES = {DELAY_REQ: "Delay_Req", PDELAY_REQ: "Pdelay_Req", PDELAY_RESP: "Pdelay_Resp",
              PDELAY_RESP_FU: "Pdelay_Resp_Follow_Up"}

PEER_PORT = port_id(0x0011_22FF_FE33_4455, 1)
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


# The neighbour


@dataclass
class PeerRequest:
    """A Pdelay_Req the peer sent us, and our answers to it."""

    msg: PtpMsg
    frame: object
    resp: SentFrame | None = None
    fup: SentFrame | None = None

    @property
    def t2(self):
        result = self.frame.info.get("result")
        return None if result is None or result.descriptor is None else result.descriptor.sof


@dataclass
class PeerAnswer:
    """One of our Pdelay_Req as a peer saw it: t2 and t3 in its clock and the frames it answered with."""

    sent: SentFrame
    t2: int
    t3: int | None = None
    frames: list = field(default_factory=list)
    msgs: dict = field(default_factory=dict)


class Peer:
    """A neighbour on the timing port, timed by the grandmaster's clock. It answers each of our Pdelay_Req by
    ``policy(answer)`` (default: a response of its own kind) and sends its own Pdelay_Req with ``request``. The
    link delays are the grandmaster's, ``delay_sm`` from us to the peer and ``delay_ms`` back."""

    def __init__(self, bench, port=PEER_PORT, two_step=True, resp_delay=(60, 90), fu_delay=(20, 40), domain=0):
        self.bench = bench
        self.gm = bench.gm
        self.port = port
        self.two_step = two_step
        self.resp_delay = resp_delay
        self.fu_delay = fu_delay
        self.domain = domain
        self.policy = None
        self.answering = True
        self.silent = False
        self.answers = []
        self.requests = []
        self.next_seq = self.gm.rng.randrange(1 << 16)

    def _draw(self, span):
        return span if isinstance(span, int) else self.gm.rng.randint(*span)

    def on_request(self, sent):
        gm = self.gm
        answer = PeerAnswer(sent, gm.master_time(gm.departure(sent.frame)) + gm.delay_sm)
        if not self.answering:
            return
        self.answers.append(answer)
        if self.silent:
            return
        if self.policy is not None:
            self.policy(answer)
        else:
            self.answer(answer)

    def answer(self, answer, two_step=None, delay=None, fu_delay=None, resp=True, fup=True, fup_changes=None,
               **changes):
        """Queue the response to `answer`, and its Follow_Up when two-step. `changes` apply to both messages and
        `fup_changes` to the Follow_Up alone. A two-step response splits the fractions of t2 and t3 between
        the two corrections at random, so that c1 + c2 + (t3 - t2) is the exact turnaround."""
        gm = self.gm
        two = self.two_step if two_step is None else two_step
        request = answer.sent.msg
        common = dict(seq_id=request.seq_id, domain=self.domain, src_port=self.port, req_port=request.src_port,
                      log_interval=0x7F)
        common.update(changes)
        msgs = answer.msgs = {}

        def times(cycle, lane):
            gm_time = gm.master_time(wire_time(cycle, lane, gm.byte_time)) - gm.delay_ms
            answer.t3 = gm_time
            whole2, whole3 = answer.t2 >> SUBNS_BITS, gm_time >> SUBNS_BITS
            fraction = (gm_time - (whole3 << SUBNS_BITS)) - (answer.t2 - (whole2 << SUBNS_BITS))
            c1 = gm.rng.randint(min(0, fraction), max(0, fraction))
            return whole2, whole3, c1, fraction - c1

        def build_resp(cycle, lane):
            whole2, whole3, c1, c2 = times(cycle, lane)
            if two:
                msg = PtpMsg(PDELAY_RESP, flags=TWO_STEP_FLAG, correction=c1, body_sec=whole2 // 10**9,
                             body_ns=whole2 % 10**9, **common)
                msgs["fup"] = PtpMsg(PDELAY_RESP_FU, correction=c2, body_sec=whole3 // 10**9,
                                     body_ns=whole3 % 10**9, **dict(common, **(fup_changes or {})))
            else:
                msg = PtpMsg(PDELAY_RESP, correction=answer.t3 - answer.t2, **common)
            msgs["resp"] = msg
            return frame_for(msg, gm.transport)

        def build_fup(cycle, lane):
            if "fup" not in msgs:
                build_resp(cycle, lane)
            return frame_for(msgs["fup"], gm.transport)

        at = answer.sent.frame.sideband_cycle + self._draw(self.resp_delay if delay is None else delay)
        frames = []
        if resp:
            head = gm.rx.send(build=build_resp, earliest=at, label=f"Pdelay_Resp {request.seq_id}")
            frames.append(head)
        if two and fup:
            tail = gm.rx.send(build=build_fup, earliest=at, label=f"Pdelay_Resp_Follow_Up {request.seq_id}")
            if resp:
                tail.after = (head, self._draw(self.fu_delay if fu_delay is None else fu_delay))
            frames.append(tail)
        answer.frames.extend(frames)
        return frames

    def request_msg(self, seq_id=None, correction=None, domain=None, port=None):
        """A Pdelay_Req of the peer's, with a random correction unless one is given."""
        gm = self.gm
        seq = self.next_seq if seq_id is None else seq_id
        if seq_id is None:
            self.next_seq = (self.next_seq + 1) & 0xFFFF
        corr = gm.rng.randint(-(5_000 << SUBNS_BITS), 40_000 << SUBNS_BITS) if correction is None else correction
        return PtpMsg(PDELAY_REQ, seq_id=seq, domain=self.domain if domain is None else domain,
                      src_port=self.port if port is None else port, correction=corr, log_interval=L_SIM)

    def track(self, msg, frame):
        """Follow a request the test queued itself, so that the block's answers to it are checked."""
        record = PeerRequest(msg, frame)
        self.requests.append(record)
        return record

    def request(self, at_cycle=0, sideband=True, lane=None, **fields):
        msg = self.request_msg(**fields)
        frame = self.gm.rx.send(frame_for(msg, self.gm.transport), earliest=at_cycle, lane=lane, sideband=sideband,
                                label=f"peer Pdelay_Req {msg.seq_id}")
        return self.track(msg, frame)


# The bench


class PdelayBench(PtpBench):
    """The PTP bench with the peer delay group, a peer on the timing port and the peer delay model.

    Each frame the block sends is decoded and given its egress time from the transmit sideband. A Delay_Req goes
    through the PTP bench's own checks. A peer delay frame is checked against the model: our Pdelay_Req against
    the due times and the transmitter's sequence, every Pdelay_Resp and Follow_Up against the fields the model's
    responder asks for, and the Follow_Up again against the wire (t2 from the SOF time of the peer's request, t3
    from the sideband of our Pdelay_Resp). The model follows every descriptor and transmitter report in cycle
    order and gives the counters and the released samples.
    """

    def __init__(self, env, gm_kwargs, engine_cfg, tx_cfg, parse_enables=None):
        super().__init__(env, gm_kwargs, engine_cfg, tx_cfg, parse_enables)
        self.gm.answer = False
        self.pd = PdelayModel(domain=engine_cfg.domain, own_port=tx_cfg.own_port, log_interval=0, timeout=0)
        self.peer = Peer(self)
        self.peers = [self.peer]
        self.sent = []
        self.first_beats = []  # request cycles of first beats not yet matched to a frame
        self.pd_seq = 0
        self.mech_written = MECH_E2E
        self.mech_levels = Levels(MECH_E2E)  # the mode in force, by cycle
        self.dreq_every = engine_cfg.dreq_every
        self.last_done = None
        self.asked_at = None
        self.fup_due_at = None
        self.sample_since = 0
        self.servo = ServoOrder([Servo(p2p=True)])
        self.servo_enable = Levels(0)
        self.tx_since = 0
        env.csr_write_hooks.append(self._on_servo_write)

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

    # Registers
    async def write_pdelay(self, mech=None, interval=None, timeout=None):
        """DELAY_MECH, PDELAY_INTERVAL or PDELAY_TIMEOUT, each in force in the unit two cycles after its write."""
        for key, reg, value in (("mech", "DELAY_MECH", mech), ("log_interval", "INTERVAL", interval),
                                ("timeout", "TIMEOUT", timeout)):
            if value is None:
                continue
            await self.write(PD[reg], value & 0xFF if key == "log_interval" else value)
            if key == "mech":
                self.mech_written = value & 1
            self._push(self.env.csr_writes[-1].cycle + CSR_TO_UNIT, "cfg", {f"pd_{key}": value})

    async def restart(self):
        await super().restart()
        self.mech_levels.set(self.restarts[-1], self.mech_written)

    def mech_at(self, cycle):
        return self.mech_levels.at(cycle)

    async def read_counters(self):
        return {name: await self.read(PDELAY_COUNTER_OFFSETS[name]) for name in PDELAY_COUNTERS}

    async def read_exchange(self):
        """The words of the last released exchange."""
        words = {name: await self.read(PD[name]) for name in ("LAST_SEQ", "LINK_LO", "LINK_HI", "CORR_LO",
                                                             "CORR_HI", "RESP_CLOCK_LO", "RESP_CLOCK_HI",
                                                             "RESP_PORT")}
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

    async def check_exchange(self, where=""):
        seen = await self.read_exchange()
        for name, value in self.expected_exchange().items():
            if seen[name] != value:
                self.error(f"{where}PDELAY {name} reads {seen[name]}, model {value}")
        return seen

    async def check_counters(self, where=""):
        seen = await self.read_counters()
        for name in PDELAY_COUNTERS:
            if seen[name] != self.pd.counts[name]:
                self.error(f"{where}CNT_{name} reads {seen[name]}, model {self.pd.counts[name]}")
        return seen

    async def check_mode(self, where=""):
        cycle = self.env.cycle()
        written = await self.read(PD["DELAY_MECH"])
        current = await self.read(PD["DELAY_MECH_CUR"])
        want = (self.mech_written, self.mech_at(cycle))
        if (written, current) != want:
            self.error(f"{where}DELAY_MECH, DELAY_MECH_CUR read {(written, current)}, expected {want}")
        return written, current

    async def check_status(self, where=""):
        """PDELAY_STATUS once the models have caught up: nothing waits, and the outstanding bit only where no due
        time or timeout falls between the model's cycle and the read."""
        await self.catch_up()
        start = self.env.cycle()
        value = await self.read(PD["STATUS"])
        read_at = self.env.csr_reads[-1].ar_cycle
        seen = dict(outstanding=value & 1, sample_seen=value >> 1 & 1, waiting=value >> STATUS_WAITING_SHIFT & 3)
        pd = self.pd
        want = dict(sample_seen=int(any(s.cycle >= self.sample_since for s in pd.samples)),
                    waiting=len(pd.responder.waiting))
        quiet = not pd.due_cycles(read_at + 1) and not (pd.timeout and pd.requester.req is not None)
        if quiet and start == self.model_cycle + 1:
            want["outstanding"] = int(pd.requester.req is not None)
        for name, value in want.items():
            if seen[name] != value:
                self.error(f"{where}PDELAY_STATUS {name} reads {seen[name]}, model {value}")
        return seen

    async def check_transmitter(self, where=""):
        """The transmitter's peer delay counters against the frames taken from the stream."""
        frames = [s for s in self.sent if s.kind in TX_KIND and s.request >= self.tx_since]
        want = dict(TSTX_CNT_PD_REQ_FRAMES=sum(s.kind == PDELAY_REQ for s in frames),
                    TSTX_CNT_PD_RESP_FRAMES=sum(s.kind == PDELAY_RESP for s in frames),
                    TSTX_CNT_PD_FUP_FRAMES=sum(s.kind == PDELAY_RESP_FU for s in frames),
                    TSTX_CNT_PD_ABANDONED=sum(not s.ok for s in frames), TSTX_NEXT_PD_SEQ=self.pd_seq)
        for name, value in want.items():
            seen = await self.read(PD[name])
            if seen != value:
                self.error(f"{where}{name} reads {seen}, expected {value}")

    async def check_servo(self, where=""):
        for name, value in (("SERVO_CNT_LINK", self.servo.servos[0].cnt_link),
                            ("SERVO_CNT_LINK_DROP", self.servo.servos[0].cnt_link_drop)):
            seen = await self.read(PD[name])
            if seen != value:
                self.error(f"{where}{name} reads {seen}, model {value}")

    async def check_irq(self, where=""):
        """Interrupt bits 16 and 17 against the counters, for a run without W1C clears of them."""
        status = await self.read("LH_GLOBAL_IRQ_STATUS")
        want = (int(any(self.pd.counts[name] for name in DISCARD_COUNTERS)), int(self.pd.counts["SAMPLE"] > 0))
        seen = (status >> 16 & 1, status >> 17 & 1)
        if seen != want:
            self.error(f"{where}IRQ_STATUS discard and sample bits {seen}, model {want}")

    async def check_pdelay(self, where=""):
        await self.catch_up()
        await self.check_counters(where)
        await self.check_exchange(where)
        await self.check_transmitter(where)
        await self.check_servo(where)

    async def catch_up(self):
        await self.settle()
        self._drain(self.env.cycle() - 1)

    # Events
    def _push(self, cycle, kind, payload):
        rank = {"restart": 0, "cfg": 0, "msg": 1, "sent": 2, "done": 2, "pd_taken": 2, "pd_sent": 3, "pd_done": 3}
        heapq.heappush(self.events, (cycle, rank[kind], self.order, kind, payload))
        self.order += 1

    def _on_cycle(self, edge):
        if not self.running:
            return
        self._sample_probes(edge - 1)
        sent = self.gm.rx.sent
        while self.rx_done < len(sent):
            frame = sent[self.rx_done]
            self.rx_done += 1
            self._parse(frame)
        self._drain(edge - PD_LAG)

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
        """The engine and peer delay models over every event up to cycle `limit`. Within a cycle: a restart or
        register value, the peer delay unit's due time and timeout, the descriptors, then the transmitter."""
        pd = self.pd
        while self.events and self.events[0][0] <= limit:
            cycle = self.events[0][0]
            self.engine.advance(cycle - 1)
            pd.advance(cycle - 1)
            while self.events and self.events[0][0] == cycle and self.events[0][1] == 0:
                _, _, _, kind, payload = heapq.heappop(self.events)
                if kind == "restart":
                    self.engine.restart(cycle)
                    pd.restart(cycle)
                    self.sample_since = cycle
                    self._engine_mode(cycle)
                else:
                    self._configure(cycle, payload)
            self._advance_pd(cycle)
            while self.events and self.events[0][0] == cycle:
                _, _, _, kind, payload = heapq.heappop(self.events)
                self._dispatch(cycle, kind, payload)
        self.engine.advance(limit)
        self._advance_pd(limit)
        self.model_cycle = max(self.model_cycle, limit)

    def _advance_pd(self, cycle):
        pd = self.pd
        released = len(pd.samples)
        pd.advance(cycle)
        if pd.requester.asked and self.asked_at is None:
            self.asked_at = pd.next_due - interval_cycles(pd.log_interval)
        for sample in pd.samples[released:]:
            c = sample.cycle
            self.servo.cycle(c - 1, self.servo_enable.at(c - 1) == 1, restart=(c - 1) in self.restarts)
            self.servo.cycle(c, self.servo_enable.at(c) == 1, restart=c in self.restarts)
            self.servo.link(c, sample.delay)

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
                pd.log_interval = wrap_signed(value & 0xFF, 8)
            elif key == "pd_timeout":
                pd.timeout = value
            elif key == "pd_own_port":
                pd.own_port = value
            else:
                engine_changes[key] = value
        if "domain" in engine_changes:
            pd.domain = engine_changes["domain"]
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
                pd.message(desc, cycle)
            else:
                _, epoch = env.tod.bus(cycle)
                self.engine.message(desc, m, epoch)
        elif kind == "sent":
            self.engine.tx_sent(payload, cycle)
        elif kind == "done":
            seq, t3, epoch, ok = payload
            self.engine.tx_done(seq, t3, epoch, ok, cycle)
        elif kind == "pd_taken":
            self._taken(cycle, payload)
        elif kind == "pd_sent":
            pd.sent(payload.msg.seq_id)
        elif kind == "pd_done":
            sent = payload
            pd.done(TX_KIND[sent.kind], sent.msg.seq_id, sent.egress, sent.epoch, sent.ok, cycle)
            self.last_done = cycle
            if sent.kind == PDELAY_RESP and pd.responder.pending_fup() is not None:
                self.fup_due_at = cycle

    def _taken(self, cycle, sent):
        """The transmitter took one of our peer delay frames in `cycle`: the rank of what was waiting, then the
        frame against what the model asks for."""
        pd = self.pd
        responder = pd.responder
        kind = sent.kind
        if self.last_done is not None and cycle <= self.last_done and self.last_done - cycle < 64:
            self.error(f"{sent.label()} taken before the report of the frame before it (cycle {self.last_done})")
        fup_waits = responder.pending_fup() is not None and self.fup_due_at is not None
        if kind != PDELAY_RESP_FU and fup_waits and cycle - self.fup_due_at > ORDER_SLACK:
            self.error(f"{sent.label()} taken while a Follow_Up waited from cycle {self.fup_due_at}")
        if kind == PDELAY_RESP and pd.requester.asked and cycle - self.asked_at > ORDER_SLACK:
            self.error(f"{sent.label()} taken while our Pdelay_Req waited from cycle {self.asked_at}")
        if kind == PDELAY_REQ:
            if not pd.requester.asked:
                self.error(f"{sent.label()} taken with no request due (model in cycle {cycle})")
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
            self.fup_due_at = None

    def _compare(self, sent, want, source):
        msg = sent.msg
        wrong = {key: (getattr(msg, key), value) for key, value in want.items() if getattr(msg, key) != value}
        if wrong:
            self.error(f"{sent.label()}: (seen, {source}) {wrong}")

    # Transmit side
    def _on_offer(self, cycle):
        self.first_beats.append(cycle)

    def _on_tx_frame(self, frame):
        if not self.first_beats:
            self.error(f"transmit frame without an offered first beat (last beat in cycle {frame.last_cycle})")
            return
        first = self.first_beats.pop(0)
        request = first - TX_FIRST_BEAT
        try:
            msg = decode(_ptp_payload(frame.data))
        except (ValueError, IndexError):
            msg = None
        sent = SentFrame(frame, request, msg)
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
            time, sent.epoch = self.env.tod.bus(s)
            sent.egress = time + bytes_to_ival(frame.lane, BYTE_TIME_DEFAULT) + self.tx_cfg.tx_latency
            sent.done = max(s + TX_DONE_AFTER_SIDEBAND, frame.last_cycle + TX_DONE_AFTER_LAST)
        clock, number = self.identity.at(request)
        want = dict(domain=self.tx_cfg.domain, src_port=port_id(clock, number))
        if msg.msg_type == PDELAY_REQ:
            want.update(seq_id=self.pd_seq, req_port=0, flags=0)
            self.pd_seq = (self.pd_seq + 1) & 0xFFFF
        else:
            self._check_answer(sent)
        sent.expected.update(want)
        self._compare(sent, want, "expected")
        self._push(request, "pd_taken", sent)
        self._push(request + 1, "pd_sent", sent)
        self._push(sent.done, "pd_done", sent)
        if msg.msg_type == PDELAY_REQ and sent.ok:
            for peer in self.peers:
                peer.on_request(sent)

    def _check_answer(self, sent):
        """An answer against the peer's request it names, from the wire alone: a Pdelay_Resp carries the request's
        SOF time and correction 0, and its Follow_Up the Pdelay_Resp's egress time, the correction of the request
        plus t3's subns less t2's, and the Pdelay_Resp's identity."""
        msg = sent.msg
        match = [r for peer in self.peers for r in peer.requests
                 if r.msg.seq_id == msg.seq_id and r.msg.src_port == msg.req_port]
        if not match:
            self.error(f"{sent.label()} to {msg.req_port:#x} answers no Pdelay_Req of the peer")
            return
        request = match[-1]
        t2 = request.t2
        want = {}
        if msg.msg_type == PDELAY_RESP:
            request.resp = sent
            want.update(correction=0, flags=TWO_STEP_FLAG)
            if t2 is not None:
                want.update(body_sec=t2.sec, body_ns=t2.ns)
        else:
            request.fup = sent
            resp = request.resp
            if resp is None:
                self.error(f"{sent.label()} without a Pdelay_Resp before it")
            else:
                want.update(src_port=resp.msg.src_port, domain=resp.msg.domain)
                if resp.egress is not None and t2 is not None:
                    t3 = resp.egress
                    want.update(body_sec=t3.sec, body_ns=t3.ns,
                                correction=wrap_signed(request.msg.correction + t3.subns - t2.subns, 64))
        self._compare(sent, want, "wire")
        sent.expected.update(want)

    def check_delay_reqs(self, name):
        """Every frame the block sent through tshark's PTP dissector."""
        frames, expected = [], []
        for sent in self.sent:
            if sent.msg is None:
                continue
            clock, number = split_port_id(sent.msg.src_port)
            want = dict(seq=sent.msg.seq_id, domain=sent.msg.domain, clock=clock, port=number,
                        msg_type=sent.kind)
            want.update({key: sent.expected[key] for key in ("correction", "body_sec", "body_ns", "req_port", "flags")
                         if key in sent.expected})
            frames.append(sent.frame.data)
            expected.append(want)
        if frames:
            for problem in tshark_check(frames, expected, capture_path(name)):
                self.error(problem)

    # Resets
    async def hard_reset(self, cycles=6, at_first=None):
        first = await super().hard_reset(cycles, at_first)
        start = self.env.reset_windows[-1][0]
        self.pd.hard_reset()
        self.pd.own_port = self.tx_cfg.own_port
        self.pd.domain = 0
        self.pd.log_interval = 0
        self.pd.timeout = 0
        self.mech_written = MECH_E2E
        self.mech_levels.set(start, MECH_E2E)
        self.dreq_every = self.engine_cfg.dreq_every
        self.first_beats = []
        self.pd_seq = 0
        self.last_done = self.asked_at = self.fup_due_at = None
        self.sample_since = first
        self.servo.reset()
        self.servo_enable.set(start, 0)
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

    async def intervals(self, count):
        await ClockCycles(self.dut.clk, count * INTERVAL_SIM)

    async def finish(self, name, registers=True):
        await self.catch_up()
        if registers:
            await self.check_pdelay("end: ")
            await self.check_mode("end: ")
            await self.check_irq("end: ")
        if self.pd.responder.waiting:
            self.error(f"the model's responder still waits on {len(self.pd.responder.waiting)} requests at the end")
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
    for peer in bench.peers:
        peer.silent = False
    for index in range(count):
        sent = await bench.next_request()
        if each is not None:
            each(index, sent)
    for peer in bench.peers:
        peer.silent = True
    await bench.next_request()
    await bench.catch_up()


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


async def _handshake(bench, channel, cycles=20):
    """Hold `channel`'s valid until its handshake; returns the cycle of the handshake."""
    dut = bench.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        if int(getattr(dut, f"csr_{channel}valid").value) and int(getattr(dut, f"csr_{channel}ready").value):
            getattr(dut, f"csr_{channel}valid").value = 0
            return bench.env.cycle() - 1
    raise AssertionError(f"test set-up: no {channel} handshake in {cycles} cycles")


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


async def restart_meeting(bench, read_addr, build=None, lead=40):
    """A PTP restart written on the register port's pins, with a read of `read_addr` whose address is taken in the
    first cycle after the restart, and a frame from `build(cycle, lane)` (five beats) placed so that its descriptor
    reaches the engine in that cycle as well. The restart acts two cycles after the write's handshake."""
    dut = bench.dut
    env = bench.env
    start = env.cycle() + lead
    frame = None
    if build is not None:
        first_beat = start + CSR_TO_UNIT + 1 - PARSE_MSG_DELAY - (MEETING_BEATS - 1)
        frame = bench.gm.rx.send(build=build, earliest=first_beat, label="meeting frame")
    while env.cycle() < start:
        await RisingEdge(dut.clk)
    cfg = bench.engine_cfg
    value = (ENG_CTRL_ENABLE if cfg.enable else 0) | (ENG_CTRL_LEARN if cfg.learn else 0) | ENG_CTRL_RESTART
    _drive(dut, awaddr=ENG["CTRL"], awprot=0, awvalid=1, wdata=value, wstrb=0xF, wvalid=1, bready=1, rready=1)
    address = await _handshake(bench, "aw")
    data_cycle = address if not int(dut.csr_wvalid.value) else await _handshake(bench, "w")
    written = max(address, data_cycle)
    restart = written + CSR_TO_UNIT
    bench.restarts.append(restart)
    bench._push(restart, "restart", None)
    bench.mech_levels.set(restart, bench.mech_written)
    while env.cycle() < restart + 1:
        await RisingEdge(dut.clk)
    _drive(dut, araddr=read_addr, arprot=0, arvalid=1)
    read_cycle = await _handshake(bench, "ar")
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
    read_cycle = await _handshake(bench, "ar", 40)
    data = await _read_data(bench)
    write_cycle = None
    if write is not None:
        write_cycle = bench.env.csr_writes[-1].cycle if bench.env.csr_writes else None
    await ClockCycles(dut.clk, 4)
    _drive(dut, awvalid=0, wvalid=0)
    _forget_responses(bench)
    return read_cycle, data, write_cycle
