"""Snapshot times of the histogram dump headers, predicted from the register writes and the time model."""

from lh_model import records as r
from lh_model.hist import DUMP_RECORDS, parse_dump
from lh_model.regs import regs

# a register write whose later handshake is in cycle h pulses snap_req in cycle h + 2
CSR_PULSE = 2


class SnapTimes:
    """Follows every snapshot request of both histogram units and checks each dump header against it.

    A register request pulses in cycle p. When the unit is idle in p the snapshot is taken in p and the header
    holds the bus copy of p, which is ``env.tod.bus(p)``. A period request comes from the second boundary b, the
    cycle after the bus shows ``sec_edge``, and is taken in b when idle. A request that meets a running dump is taken
    later, when that dump ends, and merges every request after it: its header must then hold a time at or after
    the bus copy of p, with the merged count of the requests that followed.
    """

    def __init__(self, bench, period=(0, 0)):
        self.bench = bench
        self.env = bench.env
        self.r = regs()
        self.requests = [[], []]  # per feed: (cycle, kind) in order
        self.period = list(period)
        self.count = [0, 0]
        self.bus_at = {}  # cycle -> (Ts, epoch) of the bus copy, for every request cycle
        self.want = set()
        self.checked = 0
        self.env.csr_write_hooks.append(self._on_write)
        self.env.cycle_hooks.append(self._on_cycle)

    def _on_write(self, wr):
        r = self.r
        addr = wr.addr & 0xFFFC
        for feed in range(2):
            if addr == r.LH_HIST_REG(feed, r.LH_HIST_CTRL) and wr.strb & 1 and wr.data & r.LH_HIST_CTRL_SNAP_MASK:
                self._request(feed, wr.cycle + CSR_PULSE, "register")
            elif addr == r.LH_HIST_REG(feed, r.LH_HIST_SNAP_PERIOD) and wr.strb & 1:
                # the unit follows the period from the cycle after the pulse cycle
                self.period[feed] = wr.data & r.LH_HIST_SNAP_PERIOD_MASK
                self.count[feed] = min(self.count[feed], 255)

    def _request(self, feed, cycle, kind):
        self.requests[feed].append((cycle, kind))
        self.want.add(cycle)

    def _on_cycle(self, edge):
        env = self.env
        cycle = edge - 1
        if env.rst_low(cycle):
            return
        # second boundaries: the cycle after the bus shows sec_edge
        if env.tod.now(cycle - 1).sec_edge and not env.rst_low(cycle - 1):
            for feed in range(2):
                if self.period[feed] == 0:
                    continue
                self.count[feed] += 1
                if self.count[feed] >= self.period[feed]:
                    self.count[feed] = 0
                    self._request(feed, cycle, "period")
        for wanted in [c for c in self.want if c <= cycle - 2]:
            self.bus_at[wanted] = env.tod.bus(wanted)
            self.want.discard(wanted)

    def headers(self, feed):
        recs = self.bench.acc.by_source[r.SRC_HIST0 + feed]
        dumps = []
        for k in range(0, len(recs) - len(recs) % DUMP_RECORDS, DUMP_RECORDS):
            try:
                dumps.append(parse_dump(recs[k : k + DUMP_RECORDS]))
            except ValueError:
                dumps.append(None)
        return dumps

    def check(self, feed, first_index=0, exact=None):
        """Compare the headers of one feed with the requests. `exact` is the set of request cycles known to meet an
        idle unit (default: every request that no later one was merged into). Returns the problems and the list of
        (request cycle, header time, expected time) checked exactly."""
        problems = []
        dumps = self.headers(feed)
        requests = self.requests[feed]
        checked = []
        k = 0
        for n, dump in enumerate(dumps):
            where = f"histogram {feed} dump {n}"
            if dump is None:
                problems.append(f"{where}: malformed dump")
                continue
            if k >= len(requests):
                problems.append(f"{where}: no request left for it (snapshot time {dump['snap_time']})")
                break
            cycle, kind = requests[k]
            merged = dump["merged"]
            time, epoch = self.bus_at.get(cycle, (None, None))
            if time is None:
                problems.append(f"{where}: bus of request cycle {cycle} not known")
                k += 1 + merged
                continue
            seen = dump["snap_time"]
            idle = exact is None or cycle in exact
            if dump["snap_index"] != (first_index + n) & 0xFFFF:
                problems.append(f"{where}: snapshot index {dump['snap_index']}, expected {first_index + n}")
            if idle and merged == 0:
                if seen != time or dump["epoch"] != epoch:
                    problems.append(f"{where} ({kind} request, cycle {cycle}): snapshot time {seen} epoch "
                                    f"{dump['epoch']}, expected {time} epoch {epoch}")
                checked.append((cycle, seen, time))
            elif seen < time:
                problems.append(f"{where} ({kind} request, cycle {cycle}, {merged} merged): snapshot time {seen} "
                                f"before the bus of the request {time}")
            k += 1 + merged
        if k != len(requests):
            problems.append(f"histogram {feed}: {len(requests)} requests, the dumps account for {k}")
        self.checked += len(checked)
        return problems, checked
