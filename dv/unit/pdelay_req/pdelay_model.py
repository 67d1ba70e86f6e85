"""Model of the peer delay requester and the delay mechanism rules, at cycle level."""

import heapq
from collections import Counter

NS_PER_SEC = 1_000_000_000
SUBNS = 1 << 16
INT64_MIN, INT64_MAX = -(1 << 63), (1 << 63) - 1

PDELAY_REQ, PDELAY_RESP, PDELAY_FUP, DELAY_RESP = 0x2, 0x3, 0xA, 0x9

# Cycles from the close to the outcome of a clean exchange, and to the link sample
CALC_CYCLES = 6
RELEASE_CYCLES = CALC_CYCLES + 2


def units(sec, ns, subns=0):
    return (sec * NS_PER_SEC + ns) * SUBNS + subns


def interval_cycles(log_interval, timer_bits=32):
    return 1 << min(max(28 + log_interval, 0), timer_bits)


def link_delay(t1, t2, t3, t4, c1, c2):
    """((t4 - t1) - (t3 - t2) - c1 - c2) / 2 as an arithmetic shift, or None when out of range. Times are
    (sec, ns, subns) and the bodies t2 and t3 have no subns."""
    def near(a, b):
        return abs(a[0] - b[0]) <= 1

    if not (near(t4, t1) and near(t3, t2)) or any(t[1] >= NS_PER_SEC for t in (t1, t2, t3, t4)):
        return None
    corr = c1 + c2
    if not INT64_MIN <= corr <= INT64_MAX:
        return None
    total = (units(*t4) - units(*t1)) - (units(*t3) - units(*t2)) - corr
    delay = total >> 1
    return delay if INT64_MIN <= delay <= INT64_MAX else None


class Exchange:
    def __init__(self, take, identity, close):
        self.take = take
        self.identity = identity
        self.close = close
        self.seq = None
        self.open_from = None
        self.abandoned = None
        self.t1 = None
        self.t1_epoch = None
        self.resp = None
        self.multi = False
        self.fup = None
        self.outcome = None
        self.outcome_cycle = None

    @property
    def end(self):
        return self.abandoned if self.abandoned is not None else self.close

    def is_open(self, cycle):
        return self.open_from is not None and self.open_from <= cycle <= self.end

    def held(self, cycle):
        last = self.outcome_cycle if self.outcome_cycle is not None else float("inf")
        return self.take < cycle <= last


class Model:
    """Events go in with the cycle of their inputs; run() plays them in order and leaves the counters, link
    samples with the last released exchange, and the cycles in which the requests should have risen."""

    def __init__(self, domain=0):
        self.domain = domain
        self.events = []
        self.order = 0
        self.log = []
        self.samples = []
        self.mode_p2p = False
        self.exchanges = []
        self.dropped_before = -1
        self.first_tick = None
        self.period = None
        self.timeout = 0
        self.clear_cycles = set()
        self.rises = []
        self.last_raise = 0
        self.idle_from = 0

    def add(self, cycle, kind, **data):
        heapq.heappush(self.events, (cycle, self.order, kind, data))
        self.order += 1

    # Inputs, each at the cycle in which it is on the ports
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

    def message(self, cycle, msg, compare_port):
        """A descriptor on the ports in this cycle, with our identity in the cycle after it."""
        self.add(cycle, "arrive", msg=msg)
        self.add(cycle + 2, "decide", arrival=cycle, msg=msg, compare_port=compare_port)

    # Rules
    def current(self, cycle):
        """The exchange held in this cycle, from the cycle after its take to its outcome."""
        if not self.exchanges:
            return None
        exchange = self.exchanges[-1]
        return exchange if exchange.outcome is None or exchange.outcome_cycle >= cycle else None

    def next_tick(self, cycle):
        if self.first_tick is None or cycle <= self.first_tick:
            return self.first_tick
        steps = -(-(cycle - self.first_tick) // self.period)
        return self.first_tick + steps * self.period

    def log_count(self, cycle, name):
        """A counter moves two cycles after the cycle of its event."""
        self.log.append((cycle + 2, name))

    def counts(self, cycle):
        """Counters as the status shows them in this cycle. RANGE is the engine's counter."""
        return Counter(name for visible, name in self.log if visible <= cycle)

    def samples_by(self, cycle):
        return [sample[:3] for sample in self.samples if sample[0] <= cycle]

    def last_by(self, cycle):
        shown = [sample[3] for sample in self.samples if sample[0] <= cycle]
        return shown[-1] if shown else None

    def finish(self, exchange, cycle, outcome):
        exchange.outcome = outcome
        exchange.outcome_cycle = cycle
        self.log_count(cycle, outcome)

    def outcome(self, exchange, cycle):
        if exchange.outcome is not None:
            return
        resp = exchange.resp
        complete = exchange.t1 is not None and resp is not None and (not resp["two_step"] or exchange.fup)
        if exchange.multi:
            self.finish(exchange, cycle, "MULTI")
        elif not complete:
            self.finish(exchange, cycle, "LOST")
        elif not resp["sof_ok"]:
            self.finish(exchange, cycle, "SOF_BAD")
        elif resp["epoch"] != exchange.t1_epoch:
            self.finish(exchange, cycle, "EPOCH")
        else:
            t3, c2 = (exchange.fup["body"], exchange.fup["correction"]) if resp["two_step"] else (resp["body"], 0)
            delay = link_delay(exchange.t1, resp["body"] + (0,), t3 + (0,), resp["sof"], resp["correction"], c2)
            calc_done = cycle + CALC_CYCLES
            if delay is None:
                self.finish(exchange, calc_done, "RANGE")
            else:
                self.finish(exchange, calc_done, "SAMPLE")
                last = {"t1": exchange.t1, "t2": resp["body"] + (0,), "t3": t3 + (0,), "t4": resp["sof"],
                        "corr": resp["correction"] + c2, "link": delay, "seq_id": exchange.seq,
                        "responder": resp["src_port"]}
                self.samples.append((calc_done + 1, exchange.seq, delay, last))

    def arrive(self, cycle, msg):
        """The mechanism's own rules, taken with the mode in force in the arrival cycle."""
        msg["p2p"] = self.mode_p2p
        if cycle <= self.dropped_before or cycle in self.clear_cycles:
            return
        if msg["msg_type"] == DELAY_RESP:
            if self.mode_p2p:
                self.log_count(cycle, "P2P_DELAY_RESP")
        elif msg["msg_type"] in (PDELAY_REQ, PDELAY_RESP, PDELAY_FUP) and not self.mode_p2p:
            self.log_count(cycle, "E2E_IGNORED")

    def decide(self, cycle, arrival, msg, compare_port):
        if arrival <= self.dropped_before or any(arrival <= c <= cycle for c in self.clear_cycles):
            return
        kind = msg["msg_type"]
        if not msg["p2p"] or kind not in (PDELAY_RESP, PDELAY_FUP):
            return
        exchange = self.exchanges[-1] if self.exchanges else None
        if exchange is not None and exchange.held(cycle - 1):
            identity = exchange.identity
        else:
            identity = compare_port
        opened = exchange is not None and exchange.is_open(cycle - 1) and exchange.is_open(cycle)
        seq_ok = opened and msg["seq_id"] == exchange.seq
        if msg["domain"] != self.domain:
            self.log_count(cycle, "DOMAIN")
        elif msg["req_port"] != identity:
            self.log_count(cycle, "REQ_PORT")
        elif kind == PDELAY_RESP:
            if not seq_ok:
                self.log_count(cycle, "STALE")
            elif exchange.resp is not None and msg["src_port"] == exchange.resp["src_port"]:
                self.log_count(cycle, "DUPLICATE")
            else:
                self.log_count(cycle, "RESP")
                if exchange.resp is None:
                    exchange.resp = {"src_port": msg["src_port"], "two_step": msg["two_step"],
                                     "body": msg["body"], "correction": msg["correction"], "sof": msg["sof"],
                                     "epoch": msg["sof_epoch"], "sof_ok": msg["sof_ok"]}
                else:
                    exchange.multi = True
        else:
            resp = exchange.resp if exchange is not None else None
            if not (seq_ok and resp is not None and resp["two_step"] and msg["src_port"] == resp["src_port"]):
                self.log_count(cycle, "FUP_NO_RESP")
            elif exchange.fup is not None:
                self.log_count(cycle, "DUPLICATE")
            else:
                self.log_count(cycle, "FUP")
                exchange.fup = {"body": msg["body"], "correction": msg["correction"]}

    def clear(self, exchange, cycle):
        if exchange is not None and exchange.outcome is None:
            exchange.outcome = "CLEARED"
            exchange.outcome_cycle = cycle
            exchange.abandoned = cycle
        self.last_raise = cycle
        self.idle_from = cycle + 1

    def idle_after(self, exchange):
        """First cycle with nothing held after this exchange's outcome."""
        return exchange.outcome_cycle + 1

    def run(self, until):
        """Plays the events up to this cycle."""
        while self.events and self.events[0][0] <= until:
            cycle, _, kind, data = heapq.heappop(self.events)
            exchange = self.current(cycle)
            if kind == "restart":
                self.clear(exchange, cycle)
                self.mode_p2p = data["p2p"]
                self.first_tick = cycle + 1 if data["p2p"] else None
                self.period = interval_cycles(data["log_interval"])
                self.timeout = data["timeout"]
            elif kind == "reset":
                self.clear(exchange, cycle)
                self.mode_p2p = False
                self.first_tick = None
                self.dropped_before = cycle
                self.log = [entry for entry in self.log if entry[0] > cycle + 2]
                self.samples = []
                self.rises = []
            elif kind == "take":
                assert exchange is None, f"take in cycle {cycle} with an exchange held"
                # The request was raised in the first idle cycle after a due time, and valid rose a cycle later.
                # A due time in the raise cycle itself is absorbed by that raise.
                if self.exchanges and self.exchanges[-1].outcome not in (None, "CLEARED"):
                    self.idle_from = max(self.idle_from, self.idle_after(self.exchanges[-1]))
                raise_cycle = max(self.next_tick(self.last_raise + 1) + 1, self.idle_from)
                self.rises.append(raise_cycle + 1)
                self.last_raise = raise_cycle
                close = self.next_tick(cycle + 1)
                if self.timeout:
                    close = min(close, cycle + self.timeout)
                exchange = Exchange(cycle, data["identity"], close)
                self.exchanges.append(exchange)
                self.log_count(cycle, "REQ_SENT")
                self.add(close + 1, "close")
            elif kind == "sent":
                if exchange is not None and cycle == exchange.take + 1 and exchange.seq is None:
                    exchange.seq = data["seq"]
                    if cycle < exchange.close:
                        exchange.open_from = cycle + 1
            elif kind == "done":
                if (exchange is not None and exchange.is_open(cycle) and data["seq"] == exchange.seq
                        and exchange.t1 is None):
                    if data["ok"]:
                        exchange.t1, exchange.t1_epoch = data["t1"], data["epoch"]
                    else:
                        exchange.abandoned = cycle
                        self.finish(exchange, cycle, "REQ_ABANDONED")
            elif kind == "arrive":
                self.arrive(cycle, **data)
            elif kind == "decide":
                self.decide(cycle, **data)
            elif kind == "close":
                if exchange is not None and exchange.outcome is None and exchange.close + 1 == cycle:
                    self.outcome(exchange, cycle)
