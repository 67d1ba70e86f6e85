"""Model of the peer delay requester and the delay mechanism rules, at cycle level."""

import heapq

NS_PER_SEC = 1_000_000_000
SUBNS = 1 << 16
INT64_MIN, INT64_MAX = -(1 << 63), (1 << 63) - 1

PDELAY_REQ, PDELAY_RESP, PDELAY_FUP, DELAY_RESP = 0x2, 0x3, 0xA, 0x9

# Cycles from the close to the outcome, from the outcome to the end of the arithmetic, and from the close to the
# link sample
EVAL_CYCLES = 2
CALC_CYCLES = 6
RELEASE_CYCLES = EVAL_CYCLES + CALC_CYCLES + 1


def units(sec, ns, subns=0):
    return (sec * NS_PER_SEC + ns) * SUBNS + subns


def interval_cycles(log_interval, timer_bits=32):
    return 1 << min(max(28 + log_interval, 0), timer_bits)


def wrap64(value):
    return ((value + (1 << 63)) % (1 << 64)) - (1 << 63)


def link_delay(t1, t2, t3, t4, c1, c2):
    """((t4 - t1) - (t3 - t2) - c1 - c2) >> 1, formed exactly and saturated to 64 bits. Times are (sec, ns, subns)."""
    total = (units(*t4) - units(*t1)) - (units(*t3) - units(*t2)) - c1 - c2
    return min(max(total >> 1, INT64_MIN), INT64_MAX)


def seconds_near(a, b):
    return abs(a[0] - b[0]) <= 1


class Exchange:
    def __init__(self, take, identity, close):
        self.take = take
        self.identity = identity
        self.close = close
        self.end = close
        self.abandoned = False
        self.seq = None
        self.open_from = None
        self.t1 = None
        self.t1_epoch = None
        self.resp = None
        self.multi = False
        self.fup = None
        self.outcome = None
        self.last_cycle = None

    def open_at(self, cycle):
        """A report or answer in this cycle finds the request outstanding with its sequenceId known."""
        return self.open_from is not None and self.open_from <= cycle < self.end


class Model:
    """Inputs go in with the cycle in which they are on the ports. run() plays them in order up to a cycle and
    leaves the counters, the link samples with their exchanges, and the cycles in which requests should rise."""

    def __init__(self, domain=0):
        self.domain = domain
        self.events = []
        self.order = 0
        self.log = []
        self.shown = {}
        self.samples = []
        self.rises = []
        self.mode_p2p = False
        self.exchanges = []
        self.dropped_before = -1
        self.clear_cycles = set()
        self.first_tick = None
        self.period = None
        self.timeout = 0
        self.last_take = 0
        self.idle_from = 0

    # Within one cycle the clears come first, then the transmitter's handshakes and reports, then arrivals, then
    # decisions and outcomes of earlier arrivals and closes
    PRIORITY = {"restart": 0, "reset": 0, "take": 1, "sent": 2, "done": 3, "arrive": 4, "decide": 5, "evaluate": 6}

    def add(self, cycle, kind, **data):
        heapq.heappush(self.events, (cycle, self.PRIORITY[kind], self.order, kind, data))
        self.order += 1

    # Inputs
    def restart(self, cycle, mech_p2p, log_interval, timeout):
        self.clear_cycles.add(cycle)
        self.add(cycle, "restart", p2p=mech_p2p, log_interval=log_interval, timeout=timeout)

    def reset(self, last_cycle):
        """A hard reset whose last reset cycle is last_cycle."""
        self.add(last_cycle, "reset")

    def take(self, cycle, identity):
        self.add(cycle, "take", identity=identity)

    def sent(self, cycle, seq):
        self.add(cycle, "sent", seq=seq)

    def done(self, cycle, seq, ok, t1, epoch):
        self.add(cycle, "done", seq=seq, ok=ok, t1=t1, epoch=epoch)

    def message(self, cycle, msg):
        self.add(cycle, "arrive", msg=msg)

    # Results
    def log_count(self, cycle, name):
        """A counter shows its event two cycles after the cycle of the event."""
        heapq.heappush(self.log, (cycle + 2, name))

    def counts(self, cycle):
        """The counters as the status shows them in this cycle, asked for in cycle order."""
        while self.log and self.log[0][0] <= cycle:
            _, name = heapq.heappop(self.log)
            self.shown[name] = self.shown.get(name, 0) + 1
        return dict(self.shown)

    def samples_by(self, cycle):
        return [sample[:3] for sample in self.samples if sample[0] <= cycle]

    def last_by(self, cycle):
        shown = [sample[3] for sample in self.samples if sample[0] <= cycle]
        return shown[-1] if shown else None

    # Rules
    def next_tick(self, cycle):
        if self.first_tick is None:
            return float("inf")
        if cycle <= self.first_tick:
            return self.first_tick
        return self.first_tick + -(-(cycle - self.first_tick) // self.period) * self.period

    def current(self, cycle):
        """The exchange held in this cycle, from its take to its last cycle before idle."""
        if not self.exchanges:
            return None
        exchange = self.exchanges[-1]
        return exchange if exchange.last_cycle is None or exchange.last_cycle >= cycle else None

    def clear(self, cycle):
        if self.exchanges and self.exchanges[-1].last_cycle is None:
            exchange = self.exchanges[-1]
            exchange.outcome = "CLEARED"
            exchange.end = min(exchange.end, cycle)
            exchange.last_cycle = cycle
        self.last_take = cycle
        self.idle_from = cycle + 1

    def evaluate(self, exchange, cycle):
        """The outcome, two cycles after the close."""
        resp = exchange.resp
        complete = exchange.t1 is not None and resp is not None and (not resp["two_step"] or exchange.fup)
        if exchange.abandoned:
            outcome = "REQ_ABANDONED"
        elif exchange.multi:
            outcome = "MULTI"
        elif not complete:
            outcome = "LOST"
        else:
            t2 = resp["body"] + (0,)
            t3 = (exchange.fup["body"] + (0,)) if resp["two_step"] else t2
            c2 = exchange.fup["correction"] if resp["two_step"] else 0
            if (resp["epoch"] != exchange.t1_epoch or not seconds_near(resp["sof"], exchange.t1)
                    or not seconds_near(t3, t2)):
                outcome = "EPOCH"
            else:
                outcome = "SAMPLE"
                delay = link_delay(exchange.t1, t2, t3, resp["sof"], resp["correction"], c2)
                done = cycle + CALC_CYCLES
                last = {"t1": exchange.t1, "t2": t2, "t3": t3, "t4": resp["sof"],
                        "corr": wrap64(resp["correction"] + c2), "link": delay, "seq_id": exchange.seq,
                        "responder": resp["src_port"]}
                self.samples.append((done + 1, exchange.seq, delay, last))
                exchange.outcome = outcome
                exchange.last_cycle = done
                self.log_count(done, outcome)
                return
        exchange.outcome = outcome
        exchange.last_cycle = cycle
        self.log_count(cycle, outcome)

    def arrive(self, cycle, msg):
        """The mechanism's rules with the mode in force in the arrival cycle, then the requester's."""
        if cycle <= self.dropped_before or cycle in self.clear_cycles:
            return
        kind = msg["msg_type"]
        if kind == DELAY_RESP:
            if self.mode_p2p:
                self.log_count(cycle, "P2P_DELAY_RESP")
            return
        if kind not in (PDELAY_REQ, PDELAY_RESP, PDELAY_FUP):
            return
        if not self.mode_p2p:
            self.log_count(cycle, "E2E_IGNORED")
            return
        if kind == PDELAY_REQ:
            return
        exchange = self.current(cycle)
        opened = exchange is not None and exchange.open_at(cycle)
        self.add(cycle + 2, "decide", arrival=cycle, msg=msg, exchange=exchange if opened else None)

    def decide(self, cycle, arrival, msg, exchange):
        if any(arrival <= c <= cycle for c in self.clear_cycles) or arrival <= self.dropped_before:
            return
        kind = msg["msg_type"]
        if msg["domain"] != self.domain:
            self.log_count(cycle, "DOMAIN")
        elif exchange is None or msg["seq_id"] != exchange.seq:
            self.log_count(cycle, "STALE")
        elif msg["req_port"] != exchange.identity:
            self.log_count(cycle, "REQ_PORT")
        elif kind == PDELAY_RESP:
            if not msg["sof_ok"]:
                self.log_count(cycle, "SOF_BAD")
            elif exchange.resp is not None and msg["src_port"] == exchange.resp["src_port"]:
                self.log_count(cycle, "DUPLICATE")
            elif exchange.resp is not None:
                exchange.multi = True
            else:
                self.log_count(cycle, "RESP")
                exchange.resp = {"src_port": msg["src_port"], "two_step": msg["two_step"], "body": msg["body"],
                                 "correction": msg["correction"], "sof": msg["sof"], "epoch": msg["sof_epoch"]}
        else:
            resp = exchange.resp
            if not (resp is not None and resp["two_step"] and msg["src_port"] == resp["src_port"]):
                self.log_count(cycle, "FUP_NO_RESP")
            elif exchange.fup is not None:
                self.log_count(cycle, "DUPLICATE")
            else:
                self.log_count(cycle, "FUP")
                exchange.fup = {"body": msg["body"], "correction": msg["correction"]}

    def run(self, until):
        """Plays the events up to this cycle."""
        while self.events and self.events[0][0] <= until:
            cycle, _, _, kind, data = heapq.heappop(self.events)
            exchange = self.current(cycle)
            if kind == "restart":
                self.clear(cycle)
                self.mode_p2p = data["p2p"]
                self.first_tick = cycle + 1 if data["p2p"] else None
                self.period = interval_cycles(data["log_interval"])
                self.timeout = data["timeout"]
            elif kind == "reset":
                self.clear(cycle)
                self.mode_p2p = False
                self.first_tick = None
                self.dropped_before = cycle
                self.log = []
                self.shown = {}
                self.samples = []
                self.rises = []
            elif kind == "take":
                assert exchange is None, f"take in cycle {cycle} with an exchange held"
                # The first due time after the last take asks for this request once nothing is held, and valid
                # rises a cycle after that. A due time while a request waits to be taken adds nothing.
                if self.exchanges and self.exchanges[-1].outcome != "CLEARED":
                    self.idle_from = max(self.idle_from, self.exchanges[-1].last_cycle + 1)
                raise_cycle = max(self.next_tick(self.last_take + 1) + 1, self.idle_from)
                self.rises.append(raise_cycle + 1)
                self.last_take = cycle
                close = self.next_tick(cycle + 1)
                if self.timeout:
                    close = min(close, cycle + self.timeout)
                self.exchanges.append(Exchange(cycle, data["identity"], close))
                self.add(close + EVAL_CYCLES, "evaluate")
            elif kind == "sent":
                if exchange is not None and cycle == exchange.take + 1 and cycle < exchange.end:
                    exchange.seq = data["seq"]
                    exchange.open_from = cycle + 1
            elif kind == "done":
                if (exchange is not None and exchange.open_at(cycle) and data["seq"] == exchange.seq
                        and exchange.t1 is None):
                    if data["ok"]:
                        exchange.t1, exchange.t1_epoch = data["t1"], data["epoch"]
                        self.log_count(cycle, "REQ_SENT")
                    else:
                        exchange.abandoned = True
                        exchange.end = cycle
                        self.add(cycle + EVAL_CYCLES, "evaluate")
            elif kind == "arrive":
                self.arrive(cycle, data["msg"])
            elif kind == "decide":
                self.decide(cycle, **data)
            elif kind == "evaluate":
                if exchange is not None and exchange.outcome is None and exchange.end + EVAL_CYCLES == cycle:
                    self.evaluate(exchange, cycle)
