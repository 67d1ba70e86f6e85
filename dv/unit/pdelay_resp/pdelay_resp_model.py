"""Reference of the peer delay responder at its ports, with the packed layouts of its ports."""

from collections import Counter

MASK64 = (1 << 64) - 1

PDELAY_REQ = 0x2
TX_DELAY_REQ, TX_PDELAY_REQ, TX_PDELAY_RESP, TX_PDELAY_FUP = 0, 1, 2, 3

# Packed layouts, most significant field first
MSG_LAYOUT = [
    ("msg_type", 4), ("version", 4), ("msg_len", 16), ("domain", 8), ("flags", 16), ("correction", 64),
    ("src_port", 80), ("seq_id", 16), ("log_interval", 8), ("body_sec", 48), ("body_ns", 32), ("req_port", 80),
    ("sof_sec", 48), ("sof_ns", 32), ("sof_subns", 16), ("sof_epoch", 4), ("sof_ok", 1),
]
ANSWER_LAYOUT = [("seq_id", 16), ("req_port", 80), ("body_sec", 48), ("body_ns", 32), ("correction", 64)]
DONE_LAYOUT = [("kind", 2), ("seq_id", 16), ("sec", 48), ("ns", 32), ("subns", 16), ("epoch", 4), ("ok", 1)]

COUNTERS = ["DOMAIN", "RQ_ANSWER", "RQ_FULL", "RQ_SOF_BAD", "RQ_LOOP", "RESP_SENT", "FUP_SENT", "NO_FUP",
            "FUP_ABANDONED"]


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class Responder:
    """The responder's rules as seen at its ports, one cycle at a time.

    Within a cycle a clear comes first and voids everything else of that cycle. A descriptor is judged against
    the requests waiting at the start of the cycle, so a request that finishes in the same cycle does not make
    room for it. Reports are taken only for the frame that the responder had taken since the last clear.
    """

    def __init__(self, domain, own_port):
        self.domain = domain
        self.own_port = own_port
        self.counts = Counter()
        self.queue = []
        self.phase = "idle"
        self.t3 = None
        self.answers = []
        self.ignored_reports = 0

    def clear(self):
        self.queue = []
        self.phase = "idle"
        self.t3 = None

    def reset(self):
        self.clear()
        self.counts = Counter()

    @property
    def waiting(self):
        return len(self.queue)

    def resp_due(self):
        return bool(self.queue) and self.phase == "idle"

    def fup_due(self):
        return self.phase == "fup_due"

    def descriptor(self, msg):
        if msg["domain"] != self.domain:
            outcome = "DOMAIN"
        elif msg["src_port"] == self.own_port:
            outcome = "RQ_LOOP"
        elif not msg["sof_ok"]:
            outcome = "RQ_SOF_BAD"
        elif len(self.queue) >= 2:
            outcome = "RQ_FULL"
        else:
            outcome = "RQ_ANSWER"
        self.counts[outcome] += 1
        return outcome

    def keep(self, msg):
        self.queue.append({"seq_id": msg["seq_id"], "port": msg["src_port"], "correction": msg["correction"],
                           "t2": (msg["sof_sec"], msg["sof_ns"], msg["sof_subns"]), "epoch": msg["sof_epoch"]})

    def expected_resp(self):
        head = self.queue[0]
        return {"seq_id": head["seq_id"], "req_port": head["port"], "body_sec": head["t2"][0],
                "body_ns": head["t2"][1], "correction": 0}

    def expected_fup(self):
        head = self.queue[0]
        sec, ns, subns = self.t3
        correction = (head["correction"] + subns - head["t2"][2]) & MASK64
        return {"seq_id": head["seq_id"], "req_port": head["port"], "body_sec": sec, "body_ns": ns,
                "correction": correction}

    def resp_taken(self, answer, cycle):
        assert self.resp_due(), f"cycle {cycle}: Pdelay_Resp taken with nothing to answer ({self.phase})"
        expected = self.expected_resp()
        assert answer == expected, f"cycle {cycle}: Pdelay_Resp {answer}, expected {expected}"
        self.phase = "resp_out"
        self.answers.append(("resp", dict(answer), cycle))

    def fup_taken(self, answer, cycle):
        assert self.fup_due(), f"cycle {cycle}: Follow_Up taken in phase {self.phase}"
        expected = self.expected_fup()
        assert answer == expected, f"cycle {cycle}: Follow_Up {answer}, expected {expected}"
        self.phase = "fup_out"
        self.answers.append(("fup", dict(answer), cycle))

    def report(self, kind, ok, egress, epoch):
        """Returns True where the report finishes the head request."""
        if kind == TX_PDELAY_RESP and self.phase == "resp_out":
            if not ok:
                self.counts["NO_FUP"] += 1
                return self.finish()
            self.counts["RESP_SENT"] += 1
            if epoch != self.queue[0]["epoch"]:
                self.counts["NO_FUP"] += 1
                return self.finish()
            self.t3 = egress
            self.phase = "fup_due"
            return False
        if kind == TX_PDELAY_FUP and self.phase == "fup_out":
            self.counts["FUP_SENT" if ok else "FUP_ABANDONED"] += 1
            return self.finish()
        if kind in (TX_PDELAY_RESP, TX_PDELAY_FUP):
            self.ignored_reports += 1
        return False

    def finish(self):
        self.queue.pop(0)
        self.phase = "idle"
        self.t3 = None
        return True
