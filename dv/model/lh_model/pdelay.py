"""Peer delay model: the requester, the responder, the link delay and the counters of the peer delay group.

The model works on transactions with the cycles that the rules need. A bench feeds it in cycle order:

    model = PdelayModel(domain=0, own_port=OWN)
    model.restart(cycle, p2p=True)            # a PTP restart with DELAY_MECH = 1 puts peer-to-peer in force
    model.due(cycle)                          # a due time of the request timer: closes, then asks
    model.taken(cycle)                        # the transmitter took our Pdelay_Req
    model.sent(seq)                           # its sequenceId, reported in the next cycle
    model.done(kind, seq, egress, epoch, ok)  # the transmitter's outcome of any peer delay frame
    model.message(desc, cycle)                # a Pdelay_Req, Pdelay_Resp, Follow_Up or Delay_Resp descriptor
    model.advance(cycle)                      # closes a request whose timeout falls in or before `cycle`

``model.counts`` holds the group's counters by name (``REQ_SENT`` for ``CNT_REQ_SENT``), ``model.samples`` the
released samples, ``model.last`` the last released exchange, and ``model.outcomes`` one entry per closed request.
``model.responder.pending_resp()`` and ``pending_fup()`` give the answer frames the transmitter should send next.
Times are Ts values or counts of 2^-16 ns, and corrections are signed counts of 2^-16 ns.
"""

from collections import deque
from dataclasses import dataclass

from .ptp import DELAY_RESP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, TWO_STEP_FLAG, PtpMsg
from .tod import IVAL_PER_SEC, Ts, wrap_signed

# Counters in register order, at 0xC80 + 4 i
PDELAY_COUNTERS = ("REQ_SENT", "REQ_ABANDONED", "RESP", "FUP", "SAMPLE", "LOST", "STALE", "DUPLICATE", "MULTI",
                   "REQ_PORT", "DOMAIN", "FUP_NO_RESP", "EPOCH", "SOF_BAD", "RQ_ANSWER", "RQ_FULL", "RQ_SOF_BAD",
                   "RQ_LOOP", "RESP_SENT", "FUP_SENT", "NO_FUP", "FUP_ABANDONED", "E2E_IGNORED", "P2P_DELAY_RESP")
PDELAY_BASE = 0x0C00
PDELAY_COUNTER_BASE = PDELAY_BASE + 0x80
PDELAY_COUNTER_OFFSETS = {name: PDELAY_COUNTER_BASE + 4 * index for index, name in enumerate(PDELAY_COUNTERS)}
# outcomes of a request that the transmitter took, exactly one each
CLOSE_OUTCOMES = ("SAMPLE", "MULTI", "EPOCH", "LOST", "REQ_ABANDONED")
# the counters that raise the discard interrupt
DISCARD_COUNTERS = ("DOMAIN", "STALE", "DUPLICATE", "MULTI", "REQ_PORT", "FUP_NO_RESP", "EPOCH", "SOF_BAD", "LOST",
                    "REQ_ABANDONED", "RQ_FULL", "RQ_SOF_BAD", "RQ_LOOP", "NO_FUP", "FUP_ABANDONED", "E2E_IGNORED",
                    "P2P_DELAY_RESP")

# Transmitter frame kinds (tx_kind_e)
TX_DELAY_REQ, TX_PDELAY_REQ, TX_PDELAY_RESP, TX_PDELAY_FUP = range(4)

RESPONDER_SLOTS = 2
CYCLE_BITS_BASE = 28
INTERVAL_BITS_MAX = 32
LOG_PDELAY_SIM = -16


def interval_cycles(log_interval):
    """Cycles between due times for a PDELAY_INTERVAL of L: 2^(28 + L), the exponent limited to 0..32."""
    return 1 << max(0, min(INTERVAL_BITS_MAX, CYCLE_BITS_BASE + log_interval))


def _units(value):
    return value.units() if isinstance(value, Ts) else int(value)


def _seconds(value):
    return _units(value) // IVAL_PER_SEC


def sat64(value):
    return max(-(1 << 63), min((1 << 63) - 1, value))


def link_delay(t1, t2, t3, t4, c1, c2):
    """((t4 - t1) - (t3 - t2) - c1 - c2) >> 1, formed exactly and saturated to 64 bits. A one-step exchange passes
    t3 = t2 and c2 = 0."""
    total = (_units(t4) - _units(t1)) - (_units(t3) - _units(t2)) - c1 - c2
    return sat64(total >> 1)


def answer_correction(request_correction, t2, t3):
    """The Follow_Up's correctionField: the request's correction plus t3's subns minus t2's subns, wrapped."""
    return wrap_signed(request_correction + (_units(t3) & 0xFFFF) - (_units(t2) & 0xFFFF), 64)


def turnaround_1588(resp, fup, request_correction=0):
    """The turnaround (t3 - t2, 2^-16 ns) that a peer reading both corrections as additions (1588) takes from an
    answer, less the correction it put into its own request."""
    return ((fup.body_sec * 10**9 + fup.body_ns) - (resp.body_sec * 10**9 + resp.body_ns) << 16) + \
        resp.correction + fup.correction - request_correction


def turnaround_8021as(resp, fup, request_correction=0):
    """The same turnaround as a peer that takes the Follow_Up's correction less the Pdelay_Resp's (802.1AS)."""
    return ((fup.body_sec * 10**9 + fup.body_ns) - (resp.body_sec * 10**9 + resp.body_ns) << 16) + \
        fup.correction - resp.correction - request_correction


@dataclass
class Sample:
    """A released link delay sample and the exchange it came from, as the ``PDELAY_*`` registers show it: after a
    one-step response t3 is t2 and corr is c1."""

    delay: int
    seq_id: int
    t1: Ts
    t2: Ts
    t3: Ts
    t4: Ts
    corr: int
    responder: int
    cycle: int | None = None


@dataclass
class Request:
    """Our outstanding Pdelay_Req."""

    cycle: int
    port: int
    seq: int | None = None
    t1: Ts | None = None
    t1_epoch: int | None = None
    responder: int | None = None
    t4: Ts | None = None
    t4_epoch: int | None = None
    t2: Ts | None = None
    c1: int = 0
    two_step: bool = False
    t3: Ts | None = None
    c2: int = 0
    fup: bool = False
    multi: bool = False

    @property
    def complete(self):
        return self.t1 is not None and self.responder is not None and (self.fup or not self.two_step)


class Requester:
    """Our side of the exchange. ``count`` is called with a counter name for every count."""

    def __init__(self, count):
        self.count = count
        self.clear()

    def clear(self):
        self.req = None
        self.asked = False

    def taken(self, cycle, own_port):
        self.asked = False
        self.req = Request(cycle, own_port)

    def sent(self, seq):
        if self.req is not None and self.req.seq is None:
            self.req.seq = seq

    def done(self, seq, egress, epoch, ok):
        """The transmitter's outcome of a Pdelay_Req. Returns the close outcome of an abandonment, else None."""
        req = self.req
        if req is None or req.seq != seq or req.t1 is not None:
            return None
        if not ok:
            self.count("REQ_ABANDONED")
            self.req = None
            return "REQ_ABANDONED"
        req.t1, req.t1_epoch = egress, epoch
        self.count("REQ_SENT")
        return None

    def _common(self, msg, domain):
        req = self.req
        if msg.domain != domain:
            return "DOMAIN"
        if req is None or req.seq != msg.seq_id:
            return "STALE"
        if msg.req_port != req.port:
            return "REQ_PORT"
        return None

    def response(self, msg, sof, sof_epoch, sof_ok, domain):
        outcome = self._common(msg, domain)
        req = self.req
        if outcome is None:
            if not sof_ok:
                outcome = "SOF_BAD"
            elif req.responder == msg.src_port:
                outcome = "DUPLICATE"
            elif req.responder is not None:
                req.multi = True
                return "MULTI_SEEN"
            else:
                req.responder = msg.src_port
                req.t4, req.t4_epoch = sof, sof_epoch
                req.t2 = Ts(msg.body_sec, msg.body_ns, 0)
                req.c1 = msg.correction
                req.two_step = msg.two_step
                outcome = "RESP"
        self.count(outcome)
        return outcome

    def follow_up(self, msg, domain):
        outcome = self._common(msg, domain)
        req = self.req
        if outcome is None:
            if req.responder is None or req.responder != msg.src_port or not req.two_step:
                outcome = "FUP_NO_RESP"
            elif req.fup:
                outcome = "DUPLICATE"
            else:
                req.fup = True
                req.t3 = Ts(msg.body_sec, msg.body_ns, 0)
                req.c2 = msg.correction
                outcome = "FUP"
        self.count(outcome)
        return outcome

    def close(self):
        """Close the outstanding request: (outcome, Sample or None), or (None, None) with none outstanding."""
        req = self.req
        self.req = None
        if req is None:
            return None, None
        if req.multi:
            outcome = "MULTI"
        elif not req.complete:
            outcome = "LOST"
        else:
            t3 = req.t3 if req.two_step else req.t2
            c2 = req.c2 if req.two_step else 0
            apart = abs(_seconds(req.t4) - _seconds(req.t1)) > 1 or abs(_seconds(t3) - _seconds(req.t2)) > 1
            outcome = "EPOCH" if req.t1_epoch != req.t4_epoch or apart else "SAMPLE"
        self.count(outcome)
        if outcome != "SAMPLE":
            return outcome, None
        delay = link_delay(req.t1, req.t2, t3, req.t4, req.c1, c2)
        return outcome, Sample(delay, req.seq, req.t1, req.t2, t3, req.t4, sat64(req.c1 + c2), req.responder)


@dataclass
class Waiting:
    """A neighbour's Pdelay_Req that the responder took."""

    seq: int
    port: int
    correction: int
    t2: Ts
    epoch: int
    state: str = "resp"  # resp: Pdelay_Resp to send, resp_out: taken by the transmitter, fup, fup_out
    t3: Ts | None = None
    cycle: int | None = None


class Responder:
    """The neighbour's side. Answers leave in the order the requests came."""

    def __init__(self, count):
        self.count = count
        self.clear()

    def clear(self):
        self.waiting = deque()
        self.answers = []  # (kind, tx_answer fields) in the order the responder asked for them

    def request(self, msg, sof, sof_epoch, sof_ok, domain, own_port, cycle=None):
        if msg.domain != domain:
            outcome = "DOMAIN"
        elif msg.src_port == own_port:
            outcome = "RQ_LOOP"
        elif not sof_ok:
            outcome = "RQ_SOF_BAD"
        elif len(self.waiting) >= RESPONDER_SLOTS:
            outcome = "RQ_FULL"
        else:
            self.waiting.append(Waiting(msg.seq_id, msg.src_port, msg.correction, sof, sof_epoch, cycle=cycle))
            outcome = "RQ_ANSWER"
        self.count(outcome)
        return outcome

    def pending_resp(self):
        """The Pdelay_Resp fields (tx_answer_t as a dict) that the responder asks for now, or None."""
        if not self.waiting or self.waiting[0].state != "resp":
            return None
        head = self.waiting[0]
        return dict(seq_id=head.seq, req_port=head.port, body_sec=head.t2.sec, body_ns=head.t2.ns, correction=0)

    def pending_fup(self):
        if not self.waiting or self.waiting[0].state != "fup":
            return None
        head = self.waiting[0]
        return dict(seq_id=head.seq, req_port=head.port, body_sec=head.t3.sec, body_ns=head.t3.ns,
                    correction=answer_correction(head.correction, head.t2, head.t3))

    def resp_taken(self):
        head = self.waiting[0]
        self.answers.append((TX_PDELAY_RESP, self.pending_resp()))
        head.state = "resp_out"

    def fup_taken(self):
        head = self.waiting[0]
        self.answers.append((TX_PDELAY_FUP, self.pending_fup()))
        head.state = "fup_out"

    def resp_done(self, ok, egress, epoch):
        """The Pdelay_Resp's outcome: a Follow_Up becomes due, or the request ends with ``NO_FUP``."""
        head = self.waiting[0]
        if ok:
            self.count("RESP_SENT")
        if not ok or epoch != head.epoch:
            self.count("NO_FUP")
            self.waiting.popleft()
            return "NO_FUP"
        head.t3 = egress
        head.state = "fup"
        return "FUP_DUE"

    def fup_done(self, ok):
        self.count("FUP_SENT" if ok else "FUP_ABANDONED")
        self.waiting.popleft()
        return "FUP_SENT" if ok else "FUP_ABANDONED"


class PdelayModel:
    """The peer delay unit with its mode and counters (see the module docstring)."""

    def __init__(self, domain=0, own_port=0, log_interval=LOG_PDELAY_SIM, timeout=0):
        self.domain = domain
        self.own_port = own_port
        self.log_interval = log_interval
        self.timeout = timeout
        self.mech = 0  # DELAY_MECH as written
        self.p2p = False  # the mode in force
        self.counts = dict.fromkeys(PDELAY_COUNTERS, 0)
        self.requester = Requester(self._count)
        self.responder = Responder(self._count)
        self.samples = []
        self.outcomes = []  # (cycle, seq, outcome) of each request the transmitter took
        self.last = None
        self.log = []
        self.next_due = None

    def _count(self, name):
        if name in self.counts:
            self.counts[name] = (self.counts[name] + 1) & 0xFFFF_FFFF

    # Mode, restart and timer
    def restart(self, cycle, p2p=None):
        """A PTP restart in `cycle`: the written mechanism (or `p2p` when given) comes into force, exchanges are
        forgotten uncounted, and in peer-to-peer mode the first request is due in the next cycle."""
        if p2p is not None:
            self.mech = int(p2p)
        self.p2p = bool(self.mech)
        self.requester.clear()
        self.responder.clear()
        self.next_due = cycle + 1 if self.p2p else None

    def hard_reset(self):
        self.__init__(self.domain, self.own_port, self.log_interval, self.timeout)

    def due_cycles(self, until):
        """The due times from the next one up to `until`, without acting on them."""
        out = []
        at = self.next_due
        while at is not None and at <= until:
            out.append(at)
            at += interval_cycles(self.log_interval)
        return out

    def due(self, cycle):
        """A due time: the outstanding request closes, then a Pdelay_Req is asked unless one is still waiting to be
        taken. Returns the close outcome, if any."""
        outcome = self._close(cycle)
        self.requester.asked = True
        self.next_due = cycle + interval_cycles(self.log_interval)
        return outcome

    def advance(self, cycle):
        """Run the due times and the timeout up to and including `cycle`."""
        while True:
            req = self.requester.req
            timeout_at = req.cycle + self.timeout if req is not None and self.timeout else None
            due_at = self.next_due
            events = [at for at in (timeout_at, due_at) if at is not None and at <= cycle]
            if not events:
                return
            at = min(events)
            if due_at == at:
                self.due(at)
            else:
                self._close(at)

    def _close(self, cycle):
        req = self.requester.req
        outcome, sample = self.requester.close()
        if outcome is None:
            return None
        self.outcomes.append((cycle, req.seq, outcome))
        if sample is not None:
            sample.cycle = cycle
            self.samples.append(sample)
            self.last = sample
        return outcome

    # Transmitter
    def taken(self, cycle):
        """Our Pdelay_Req was taken by the transmitter in `cycle`, with our port identity of that cycle."""
        self.requester.taken(cycle, self.own_port)

    def sent(self, seq):
        self.requester.sent(seq)

    def done(self, kind, seq, egress, epoch, ok, cycle=None):
        if kind == TX_PDELAY_REQ:
            req = self.requester.req
            if self.requester.done(seq, egress, epoch, ok) == "REQ_ABANDONED":
                self.outcomes.append((cycle, req.seq, "REQ_ABANDONED"))
        elif kind == TX_PDELAY_RESP and self.responder.waiting and self.responder.waiting[0].state == "resp_out":
            self.responder.resp_done(ok, egress, epoch)
        elif kind == TX_PDELAY_FUP and self.responder.waiting and self.responder.waiting[0].state == "fup_out":
            self.responder.fup_done(ok)

    # Descriptors
    def message(self, desc, cycle=None):
        """A descriptor from the parser. Returns the outcome counter's name, or None when the message is not the
        peer delay unit's."""
        msg = desc.msg
        if msg.msg_type == DELAY_RESP:
            if not self.p2p:
                return None
            self._count("P2P_DELAY_RESP")
            return "P2P_DELAY_RESP"
        if msg.msg_type not in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU):
            return None
        if not self.p2p:
            self._count("E2E_IGNORED")
            return "E2E_IGNORED"
        if cycle is not None:
            self.advance(cycle)
        if msg.msg_type == PDELAY_REQ:
            return self.responder.request(msg, desc.sof, desc.sof_epoch, desc.sof_ok, self.domain, self.own_port,
                                          cycle)
        if msg.msg_type == PDELAY_RESP:
            return self.requester.response(msg, desc.sof, desc.sof_epoch, desc.sof_ok, self.domain)
        return self.requester.follow_up(msg, self.domain)

    def outcome_total(self):
        return sum(self.counts[name] for name in CLOSE_OUTCOMES)


def answer_msg(kind, fields, domain, src_port, log_interval=0x7F):
    """The PtpMsg of an answer frame from its tx_answer fields, for comparison with a decoded frame. The
    logMessageInterval of an answer is 0x7F."""
    msg_type = PDELAY_RESP if kind == TX_PDELAY_RESP else PDELAY_RESP_FU
    flags = TWO_STEP_FLAG if kind == TX_PDELAY_RESP else 0
    return PtpMsg(msg_type, seq_id=fields["seq_id"], domain=domain, src_port=src_port, flags=flags,
                  correction=fields["correction"], log_interval=log_interval, body_sec=fields["body_sec"],
                  body_ns=fields["body_ns"], req_port=fields["req_port"])

