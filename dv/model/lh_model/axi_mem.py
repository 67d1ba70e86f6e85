"""AXI4 slave memory for cocotb, with latency, random ready, error injection and checks of the master's rules.

The model serves the ``<prefix>_aw*``, ``_w*``, ``_b*``, ``_ar*`` and ``_r*`` signals of a harness. It samples the
master's outputs at each rising edge (the values of the cycle that just ended) and drives its own outputs for the next
cycle. Responses come back in order, because the block uses one ID.

Rules checked on every transaction (a break is appended to ``violations``):

* INCR bursts of 32-byte beats (AxSIZE 5), at most ``max_beats`` beats, all strobes set on data writes, and
  single-beat descriptor write-backs with strobes for bytes 16 to 23;
* no burst crosses a 4 KB boundary, and no write burst crosses a 256-byte boundary;
* WLAST on the last beat of each burst and on no other beat;
* AWID and ARID 0, and AW, W and AR payloads held stable while valid waits for ready;
* at most ``max_data`` data bursts and ``max_wb`` descriptor write-backs outstanding (AW accepted, B not yet
  accepted), a write-back being a write that falls in ``wb_region``;
* every address inside the memory.
"""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.handle import LogicArrayObject, LogicObject, PackedObject
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

BEAT_BYTES = 32
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
# a descriptor write-back changes bytes 16 to 23 of its beat only
WB_STRB = 0x00FF_0000
# an error response in cycle t: the last data burst or descriptor read of the running ring is presented by t + 2
ERROR_STOP_CYCLES = 2


# Plain bit vectors are read as their bit string, without building a LogicArray, since the memory reads every
# channel in every cycle
_BIT_HANDLES = (LogicObject, LogicArrayObject, PackedObject)


def _int(handle):
    try:
        if isinstance(handle, _BIT_HANDLES):
            return int(handle._handle.get_signal_val_binstr(), 2)
        return int(handle.value)
    except ValueError:
        return None


@dataclass
class WriteBurst:
    index: int  # AW order, from 0 after reset
    addr: int
    beats: int
    accept_cycle: int
    writeback: bool
    resp: int = RESP_OKAY
    received: int = 0
    data: list = field(default_factory=list)
    last_cycle: int | None = None


@dataclass
class ReadBurst:
    index: int
    addr: int
    beats: int
    accept_cycle: int
    resp: int = RESP_OKAY
    sent: int = 0


class AxiMemory:
    def __init__(self, dut, prefix="axi", clock=None, reset=None, size=1 << 24, rng=None, write_latency=0,
                 read_latency=0, aw_ready=1.0, w_ready=1.0, ar_ready=1.0, max_beats=8, max_data=32, max_wb=4,
                 clock_ps=3000, first_edge_ps=1500):
        self.dut = dut
        self.prefix = prefix
        self.clock = clock if clock is not None else dut.clk
        self.reset = reset if reset is not None else dut.rst_n
        self.mem = bytearray(size)
        self.size = size
        self.rng = rng
        self.write_latency = write_latency
        self.read_latency = read_latency
        self.aw_ready_prob = aw_ready
        self.w_ready_prob = w_ready
        self.ar_ready_prob = ar_ready
        self.max_beats = max_beats
        self.max_data = max_data
        self.max_wb = max_wb
        self.clock_ps = clock_ps
        self.first_edge_ps = first_edge_ps
        self.wb_region = None  # (low, high) byte addresses of the descriptor ring
        # Error injection: address ranges [low, high) and burst indices (AW or AR order since the last reset)
        self.b_error_ranges = []
        self.r_error_ranges = []
        self.b_error_indices = set()
        self.r_error_indices = set()
        self.violations = []
        # callable(burst) giving the first cycle in which a burst's B may be presented, or None for no hold
        self.b_hold = None
        self.write_hooks = []  # callables(burst) when a write burst's B is accepted
        self.read_hooks = []  # callables(burst) when a read burst's AR is accepted
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "wvalid", "wready", "wdata",
            "wstrb", "wlast", "bvalid", "bready", "bid", "bresp", "arvalid", "arready", "arid", "araddr", "arlen",
            "arsize", "arburst", "rvalid", "rready", "rid", "rdata", "rresp", "rlast")}
        self._driven = {}
        self._reset_state()
        for name in ("awready", "wready", "arready", "bvalid", "rvalid", "bid", "bresp", "rid", "rdata", "rresp",
                     "rlast"):
            self._drive(name, 0)
        self._task = None

    # statistics and state

    def _reset_state(self):
        self.aw_count = 0
        self.ar_count = 0
        self.w_queue = deque()  # bursts whose AW was accepted and whose data is incomplete
        self.w_early = deque()  # beats that came ahead of their AW
        self.b_queue = deque()  # bursts waiting for or holding B
        self.r_queue = deque()
        self.outstanding_data = 0
        self.outstanding_wb = 0
        self.max_seen_data = 0
        self.max_seen_wb = 0
        self.aw_pending = None  # payload of an AW valid not yet accepted
        self.w_pending = None
        self.ar_pending = None
        self.stats = {"w_beats": 0, "aw": 0, "wb": 0, "b_err": 0, "r_err": 0, "ar": 0, "r_beats": 0}
        self.cur = {"aw": 0, "w": 0, "b": 0, "ar": 0, "r": 0}  # what the slave drives this cycle
        self.error_cycle = None  # the first error response since the ring was last started

    def cycle(self):
        return int(get_sim_time("ps") - self.first_edge_ps) // self.clock_ps

    def ring_started(self):
        """Software started the ring: data bursts and descriptor reads may come again after an error."""
        self.error_cycle = None

    def _after_error(self, kind, addr, cycle):
        """An error response in cycle t stops the ring, so a data burst or descriptor read first presented after
        t + 2 breaks the record writer's rule. Write-backs go on."""
        if self.error_cycle is None or cycle <= self.error_cycle + ERROR_STOP_CYCLES:
            return
        if kind == "AW" and self.in_wb_region(addr):
            return
        self.violation(f"{kind} at {addr:#x} first presented in cycle {cycle}, after the error response of cycle "
                       f"{self.error_cycle} stopped the ring")

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())
        return self._task

    def _drive(self, name, value):
        if self._driven.get(name) != value:
            self.sig[name].value = value
            self._driven[name] = value

    def violation(self, text):
        if len(self.violations) < 200:
            self.dut._log.error(f"AXI rule: {text}")
        self.violations.append(text)

    def in_wb_region(self, addr):
        return self.wb_region is not None and self.wb_region[0] <= addr < self.wb_region[1]

    # memory access for the software model

    def read(self, addr, length):
        return bytes(self.mem[addr : addr + length])

    def write(self, addr, data):
        self.mem[addr : addr + len(data)] = data

    def clear(self, addr, length):
        self.mem[addr : addr + length] = bytes(length)

    # checks

    def _check_burst(self, kind, addr, length, size, burst, ident):
        beats = length + 1
        if ident != 0:
            self.violation(f"{kind} ID {ident} (the block uses ID 0)")
        if burst != 1:
            self.violation(f"{kind} burst type {burst} at {addr:#x}, expected INCR")
        if size != 5:
            self.violation(f"{kind} size {size} at {addr:#x}, expected 32-byte beats")
        if beats > self.max_beats:
            self.violation(f"{kind} burst of {beats} beats at {addr:#x}")
        if addr % BEAT_BYTES:
            self.violation(f"{kind} address {addr:#x} not aligned to a beat")
        end = addr + beats * BEAT_BYTES
        if addr // 4096 != (end - 1) // 4096:
            self.violation(f"{kind} burst at {addr:#x} of {beats} beats crosses a 4 KB boundary")
        if kind == "AW" and addr // 256 != (end - 1) // 256:
            self.violation(f"AW burst at {addr:#x} of {beats} beats crosses a 256-byte boundary")
        if end > self.size:
            self.violation(f"{kind} burst at {addr:#x} is outside the memory")
            return RESP_DECERR
        return RESP_OKAY

    def _b_error(self, burst):
        if burst.index in self.b_error_indices:
            return True
        return any(lo <= burst.addr < hi for lo, hi in self.b_error_ranges)

    def _r_error(self, burst):
        if burst.index in self.r_error_indices:
            return True
        return any(lo <= burst.addr < hi for lo, hi in self.r_error_ranges)

    # the cycle loop

    async def _run(self):
        sig = self.sig
        rng = self.rng
        while True:
            await RisingEdge(self.clock)
            now = self.cycle()  # the cycle that starts at this edge
            ended = now - 1
            if _int(self.reset) == 0:
                self._reset_state()
                for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
                    self._drive(name, 0)
                continue

            # AW channel
            awvalid = _int(sig["awvalid"])
            if awvalid is None:
                self.violation(f"AWVALID is X in cycle {ended}")
                awvalid = 0
            if awvalid:
                payload = (_int(sig["awaddr"]), _int(sig["awlen"]), _int(sig["awsize"]), _int(sig["awburst"]),
                           _int(sig["awid"]))
                if self.aw_pending is None and payload[0] is not None:
                    self._after_error("AW", payload[0], ended)
                if self.aw_pending is not None and payload != self.aw_pending:
                    self.violation(f"AW payload changed while waiting in cycle {ended}")
                if self.cur["aw"]:
                    self._accept_aw(payload, ended)
                    self.aw_pending = None
                else:
                    self.aw_pending = payload
            elif self.aw_pending is not None:
                self.violation(f"AWVALID fell before AWREADY in cycle {ended}")
                self.aw_pending = None

            # W channel
            wvalid = _int(sig["wvalid"])
            if wvalid is None:
                self.violation(f"WVALID is X in cycle {ended}")
                wvalid = 0
            if wvalid:
                if self.cur["w"]:
                    data = _int(sig["wdata"])
                    strb = _int(sig["wstrb"])
                    last = _int(sig["wlast"])
                    if self.w_pending is not None and (data, strb, last) != self.w_pending:
                        self.violation(f"W payload changed while waiting in cycle {ended}")
                    self.w_pending = None
                    self._accept_w(data, strb, last, ended)
                elif self.w_pending is None:
                    self.w_pending = (_int(sig["wdata"]), _int(sig["wstrb"]), _int(sig["wlast"]))
            elif self.w_pending is not None:
                self.violation(f"WVALID fell before WREADY in cycle {ended}")
                self.w_pending = None

            # B channel
            if self.cur["b"] and _int(sig["bready"]) == 1:
                burst = self.b_queue.popleft()
                if burst.resp != RESP_OKAY and self.error_cycle is None:
                    self.error_cycle = ended
                if burst.writeback:
                    self.outstanding_wb -= 1
                else:
                    self.outstanding_data -= 1
                for hook in self.write_hooks:
                    hook(burst)

            # AR channel
            arvalid = _int(sig["arvalid"])
            if arvalid is None:
                self.violation(f"ARVALID is X in cycle {ended}")
                arvalid = 0
            if arvalid:
                payload = (_int(sig["araddr"]), _int(sig["arlen"]), _int(sig["arsize"]), _int(sig["arburst"]),
                           _int(sig["arid"]))
                if self.ar_pending is None and payload[0] is not None:
                    self._after_error("AR", payload[0], ended)
                if self.ar_pending is not None and payload != self.ar_pending:
                    self.violation(f"AR payload changed while waiting in cycle {ended}")
                if self.cur["ar"]:
                    self._accept_ar(payload, ended)
                    self.ar_pending = None
                else:
                    self.ar_pending = payload
            elif self.ar_pending is not None:
                self.violation(f"ARVALID fell before ARREADY in cycle {ended}")
                self.ar_pending = None

            # R channel
            if self.cur["r"] and _int(sig["rready"]) == 1:
                burst = self.r_queue[0]
                burst.sent += 1
                if burst.resp != RESP_OKAY and self.error_cycle is None:
                    self.error_cycle = ended
                self.stats["r_beats"] += 1
                if burst.sent == burst.beats:
                    self.r_queue.popleft()

            # outputs for the cycle that starts now
            self.cur["aw"] = int(rng is None or rng.random() < self.aw_ready_prob)
            self.cur["w"] = int(rng is None or rng.random() < self.w_ready_prob)
            self.cur["ar"] = int(rng is None or rng.random() < self.ar_ready_prob)
            self._drive("awready", self.cur["aw"])
            self._drive("wready", self.cur["w"])
            self._drive("arready", self.cur["ar"])

            b_head = self.b_queue[0] if self.b_queue else None
            b_due = b_head is not None and b_head.last_cycle is not None and b_head.last_cycle + self.write_latency < now
            if b_due and self.b_hold is not None:
                b_due = now >= self.b_hold(b_head)
            if b_due:
                self.cur["b"] = 1
                self._drive("bvalid", 1)
                self._drive("bid", 0)
                self._drive("bresp", b_head.resp)
            else:
                self.cur["b"] = 0
                self._drive("bvalid", 0)

            r_head = self.r_queue[0] if self.r_queue else None
            if r_head is not None and r_head.accept_cycle + self.read_latency < now:
                self.cur["r"] = 1
                addr = r_head.addr + r_head.sent * BEAT_BYTES
                data = 0
                if r_head.resp == RESP_OKAY:
                    data = int.from_bytes(self.mem[addr : addr + BEAT_BYTES], "little")
                self._drive("rvalid", 1)
                self._drive("rid", 0)
                self._drive("rdata", data)
                self._drive("rresp", r_head.resp)
                self._drive("rlast", int(r_head.sent + 1 == r_head.beats))
            else:
                self.cur["r"] = 0
                self._drive("rvalid", 0)

    def _accept_aw(self, payload, cycle):
        addr, length, size, burst_type, ident = payload
        if None in payload:
            self.violation(f"AW payload has X bits in cycle {cycle}")
            return
        resp = self._check_burst("AW", addr, length, size, burst_type, ident)
        writeback = self.in_wb_region(addr)
        if writeback and length != 0:
            self.violation(f"descriptor write-back of {length + 1} beats at {addr:#x}")
        burst = WriteBurst(self.aw_count, addr, length + 1, cycle, writeback, resp)
        self.aw_count += 1
        self.stats["aw"] += 1
        if writeback:
            self.stats["wb"] += 1
            self.outstanding_wb += 1
            self.max_seen_wb = max(self.max_seen_wb, self.outstanding_wb)
            if self.outstanding_wb > self.max_wb:
                self.violation(f"{self.outstanding_wb} descriptor write-backs outstanding in cycle {cycle}")
        else:
            self.outstanding_data += 1
            self.max_seen_data = max(self.max_seen_data, self.outstanding_data)
            if self.outstanding_data > self.max_data:
                self.violation(f"{self.outstanding_data} data bursts outstanding in cycle {cycle}")
        if resp == RESP_OKAY and self._b_error(burst):
            burst.resp = RESP_SLVERR
            self.stats["b_err"] += 1
        self.w_queue.append(burst)
        self.b_queue.append(burst)
        while self.w_early and self.w_queue:
            self._beat_to_burst(*self.w_early.popleft())

    def _accept_w(self, data, strb, last, cycle):
        if None in (data, strb, last):
            self.violation(f"W beat has X bits in cycle {cycle}")
            data = data or 0
            strb = strb or 0
            last = last or 0
        self.stats["w_beats"] += 1
        if not self.w_queue:
            self.w_early.append((data, strb, last, cycle))
            if len(self.w_early) > 256:
                self.violation("more than 256 W beats ahead of their AW")
                self.w_early.clear()
            return
        self._beat_to_burst(data, strb, last, cycle)

    def _beat_to_burst(self, data, strb, last, cycle):
        burst = self.w_queue[0]
        expect_last = burst.received + 1 == burst.beats
        if last != int(expect_last):
            self.violation(f"WLAST {last} on beat {burst.received + 1} of {burst.beats} at {burst.addr:#x}")
        want = WB_STRB if burst.writeback else (1 << BEAT_BYTES) - 1
        if strb != want:
            self.violation(f"write strobes {strb:#x} at {burst.addr:#x}, expected {want:#x}")
        addr = burst.addr + burst.received * BEAT_BYTES
        burst.data.append(data)
        burst.received += 1
        # a burst answered with an error leaves the memory as it was
        if burst.resp == RESP_OKAY and addr + BEAT_BYTES <= self.size:
            raw = data.to_bytes(BEAT_BYTES, "little")
            if strb == (1 << BEAT_BYTES) - 1:
                self.mem[addr : addr + BEAT_BYTES] = raw
            else:
                for i in range(BEAT_BYTES):
                    if strb >> i & 1:
                        self.mem[addr + i] = raw[i]
        if burst.received == burst.beats:
            burst.last_cycle = cycle
            self.w_queue.popleft()

    def _accept_ar(self, payload, cycle):
        addr, length, size, burst_type, ident = payload
        if None in payload:
            self.violation(f"AR payload has X bits in cycle {cycle}")
            return
        resp = self._check_burst("AR", addr, length, size, burst_type, ident)
        burst = ReadBurst(self.ar_count, addr, length + 1, cycle, resp)
        self.ar_count += 1
        self.stats["ar"] += 1
        if resp == RESP_OKAY and self._r_error(burst):
            burst.resp = RESP_SLVERR
            self.stats["r_err"] += 1
        self.r_queue.append(burst)
        for hook in self.read_hooks:
            hook(burst)

    def idle(self):
        return not (self.b_queue or self.r_queue or self.w_queue or self.w_early)
