"""Top-level testbench environment for lh_tsu, shared by the top-level test modules."""

import logging
import os
import random
import sys
import warnings
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import LogicArrayObject, LogicObject, PackedObject
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam, AxiStreamSource
from cocotbext.axi.axil_master import AxiLiteReadRespCmd, AxiLiteWriteRespCmd

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from lh_model import records  # noqa: E402
from lh_model.frames import build_frame, decode_frame  # noqa: E402
from lh_model.grandmaster import until_cycle  # noqa: E402
from lh_model.regs import regs  # noqa: E402
from lh_model.stamper import N_FEED_PORTS, STAMP_LATENCY, ReceivePort, stamp_event  # noqa: E402
from lh_model.tod import BYTE_TIME_DEFAULT, TodModel, Ts, step_fields  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")

# the stamper reads the SOF table in the cycle an event is accepted
SOF_READ_OFFSET = 0
# cycles from a configuration input to its use by a first beat and by an accepted event
RX_CFG_DELAY = 4
STAMP_CFG_DELAY = 2
CLOCK_PS = 3000
FIRST_EDGE_PS = 1500
BEAT_BYTES = 16
SLEW_RATE_RESET = 0x0064_0000
# idle cycles after a frame at line rate: 24 bytes of FCS, preamble and gap, plus the SFD lane's spread
FRAME_GAP_CYCLES = 6


def cycle_now():
    """Cycle number of the current simulation time.

    Cycle k is the clock period that starts at rising edge k. A value driven after edge k is seen by the design at
    edge k+1, and a value sampled at edge k+1 belongs to cycle k.
    """
    return int(get_sim_time("ps") - FIRST_EDGE_PS) // CLOCK_PS


# Plain bit vectors are read as their bit string, without the Logic or LogicArray object that .value builds,
# because the monitors read tens of nets in every cycle
_BIT_HANDLES = (LogicObject, LogicArrayObject, PackedObject)


def sample(handle):
    """Integer value of a signal, or None when any bit is X or Z."""
    try:
        if isinstance(handle, _BIT_HANDLES):
            return int(handle._handle.get_signal_val_binstr(), 2)
        return int(handle.value)
    except ValueError:
        return None


class TestbenchError(AssertionError):
    pass


async def bring_up(dut, watchdog_cycles, seed=None, memory=False, **kwargs):
    """Environment started, watchdog armed and the block out of reset."""
    env = Env(dut, seed=cocotb.RANDOM_SEED if seed is None else seed, **kwargs)
    if memory:
        env.attach_memory()
    await env.start()
    env.watchdog(watchdog_cycles)
    await env.reset(8)
    return env


async def power_up(dut, watchdog_cycles, seed=None, memory=False, **kwargs):
    """Environment started with i_rst_n low at the first clock edge only, so that the block leaves the simulator's
    random start state through a one-cycle reset. Cycle 0 is the first cycle with i_rst_n high. Only the first test
    of a run sees the random state, so this must come before any other clock edge."""
    assert get_sim_time("ps") < FIRST_EDGE_PS, "a clock edge has passed, so the start state is no longer random"
    env = Env(dut, seed=cocotb.RANDOM_SEED if seed is None else seed, **kwargs)
    if memory:
        env.attach_memory()
    env.reset_windows[0][1] = 0
    env._leave_reset(0)
    await env.start()
    dut.rst_n.value = 1
    assert env.cycle() == 0
    env.watchdog(watchdog_cycles)
    return env


# Feed receive side


@dataclass
class SentFrame:
    """A frame as the MAC model sent it, with what the block and the model made of it."""

    port: int
    data: bytes
    lane: int
    sideband: bool
    messages: list = field(default_factory=list)
    first_cycle: int | None = None
    beat_cycles: list = field(default_factory=list)
    model_tag: int | None = None
    model_entry: object = None
    dut_tag: int | None = None
    pre_reset: bool = False
    reset_era: int = 0
    stray_beats: set = field(default_factory=set)
    model_first_index: int = 0
    held: list = field(default_factory=list)


class _Tap:
    """A signal handle that reports every value the stream source drives onto it."""

    def __init__(self, handle, on_write):
        self._handle = handle
        self._on_write = on_write
        self._written = None

    @property
    def value(self):
        return self._handle.value

    @value.setter
    def value(self, value):
        # the source writes in every cycle, mostly the value it wrote before
        if value != self._written:
            self._handle.value = value
            self._written = value
        self._on_write(value)

    def forget(self):
        """Make the next write reach the net, after the net was written past this tap."""
        self._written = None

    def __len__(self):
        return len(self._handle)

    def __getattr__(self, name):
        return getattr(self._handle, name)


class _StreamBus:
    """The bus object the stream source drives, with tvalid and tlast tapped for the PCS sideband model."""

    _signals = ["tdata"]
    _optional_signals = ["tvalid", "tlast", "tkeep", "tuser"]

    def __init__(self, dut, prefix, on_valid, on_last):
        self._entity = dut
        self._name = prefix
        for sig in ("tdata", "tkeep", "tuser"):
            setattr(self, sig, getattr(dut, f"{prefix}_{sig}"))
        self.tvalid = _Tap(getattr(dut, f"{prefix}_tvalid"), on_valid)
        self.tlast = _Tap(getattr(dut, f"{prefix}_tlast"), on_last)


def line_rate_pauses(port, bytes_per_cycle):
    """Pause pattern that lets one 16-byte beat through per 16 bytes of line time, with an idle gap after
    every frame for its FCS, preamble and inter-frame gap (and the SFD lane's spread)."""
    credit = 0.0
    while True:
        if port.gap_remaining > 0:
            port.gap_remaining -= 1
            credit = 0.0
            yield True
            continue
        credit += bytes_per_cycle
        if credit >= BEAT_BYTES:
            credit -= BEAT_BYTES
            yield False
        else:
            yield True


class FeedPort:
    """MAC model of one feed port: a cocotbext-axi stream source plus the PCS sideband model.

    The sideband (valid and SFD lane) is driven in the cycle of each frame's first beat. A frame sent with
    ``sideband=False`` gets no pulse; ``stray(cycle)`` pulses the sideband in a cycle without a first beat.
    """

    def __init__(self, env, port):
        self.env = env
        self.port = port
        dut = env.dut
        prefix = f"feed{port}"
        self.sof_valid = getattr(dut, f"{prefix}_sof_valid")
        self.sof_lane = getattr(dut, f"{prefix}_sof_lane")
        self.sof_valid.value = 0
        self.sof_lane.value = 0
        self.sideband_driven = (0, 0)
        bus = _StreamBus(dut, f"{prefix}_rx", self._on_valid, self._on_last)
        self.bus = bus
        logging.getLogger(f"cocotb.{dut._name}.{prefix}_rx").setLevel(logging.WARNING)
        # The MAC keeps sending through a reset of the block, so the source has no reset.
        self.source = AxiStreamSource(bus, dut.clk, None)
        self.source.log.setLevel("WARNING")
        self.pending = deque()  # frames queued, not started
        self.current = None  # frame whose beats are being driven
        self.beat_index = 0
        self.driving_valid = False
        self.last_driven = True  # the previous beat had tlast
        self.frames = []  # every frame started, in order
        self.gap_remaining = 0
        self.frame_gap = FRAME_GAP_CYCLES

    def send(self, data, lane=0, sideband=True, stray_beats=()):
        """Queue a frame. `stray_beats` lists later beats of the frame that also get a sideband pulse."""
        frame = SentFrame(self.port, bytes(data), lane, sideband, decode_frame(data), stray_beats=set(stray_beats))
        self.pending.append(frame)
        self.source.send_nowait(bytes(data))
        return frame

    def line_rate(self, bytes_per_cycle=9.375):
        """Pace beats at 25GbE line rate (0.32 ns a byte), so that stamps follow wire order."""
        self.source.set_pause_generator(line_rate_pauses(self, bytes_per_cycle))

    def full_rate(self):
        # Clearing the generator keeps its last draw, which may be a pause
        self.source.clear_pause_generator()
        self.source.pause = False

    def idle(self):
        return self.source.idle() and not self.pending

    def _on_valid(self, value):
        cycle = cycle_now()
        valid = int(value) == 1
        self.driving_valid = valid
        pulse = False
        lane = 0
        if valid:
            if self.last_driven:
                self.current = self.pending.popleft()
                self.beat_index = 0
                self.current.first_cycle = cycle
                self.frames.append(self.current)
                pulse = self.current.sideband
                lane = self.current.lane
            elif self.beat_index in self.current.stray_beats:
                pulse = True
                self.env._stray(self.port, cycle)
            self.current.beat_cycles.append(cycle)
            self.env._beat(self.current, self.beat_index, cycle)
            self.beat_index += 1
            # tlast of this beat is written next; assume a middle beat until then
            self.last_driven = False
        if (int(pulse), lane) != self.sideband_driven:
            self.sof_valid.value = int(pulse)
            self.sof_lane.value = lane
            self.sideband_driven = (int(pulse), lane)

    def forget_driven(self):
        """Drop the remembered values of the nets that only change on a new value, after a direct write."""
        self.bus.tvalid.forget()
        self.bus.tlast.forget()
        self.sideband_driven = None

    def _on_last(self, value):
        if self.driving_valid:
            try:
                self.last_driven = int(value) == 1
            except ValueError:
                self.last_driven = False
            if self.last_driven:
                self.gap_remaining = self.frame_gap


# Events and stamps


@dataclass
class PendingEvent:
    frame: SentFrame
    message: object
    earliest: int
    winner: int = 0
    tag_override: int | None = None


@dataclass
class StampSeen:
    port: int
    cycle: int
    tag: int
    seq: int
    time: Ts | None
    raw_time: int
    epoch: int
    flags: int


@dataclass
class Expected:
    port: int
    due: int
    accept_cycle: int
    event: PendingEvent
    tag: int
    result: object  # StampResult
    frame_reset_era: int


class FeedHandler:
    """Feed handler model: one event per decoded message, stamps collected per port."""

    def __init__(self, env, min_delay=1, max_delay=24):
        self.env = env
        self.rng = env.rng
        self.min_delay = min_delay
        self.max_delay = max_delay
        self.queues = [deque() for _ in range(N_FEED_PORTS)]
        self.last_earliest = [0] * N_FEED_PORTS
        self.driven = [None] * N_FEED_PORTS  # event driven on each lane this cycle
        self.stamps = [[] for _ in range(N_FEED_PORTS)]
        self.accepted = [[] for _ in range(N_FEED_PORTS)]
        self.decided = [set(), set()]
        self.enabled = [True] * N_FEED_PORTS
        self.skip = None  # predicate(frame, message) -> True to send no event for that message
        self.tag_fn = None  # function(frame, message, tag) -> tag actually sent
        self.batch = False  # hold a frame's events until its last beat, then offer them back to back
        dut = env.dut
        self.sig = []
        self.valid_driven = [0] * N_FEED_PORTS
        for lane in range(N_FEED_PORTS):
            names = ("valid", "ready", "tag", "end_off", "feed", "seq", "winner")
            self.sig.append({n: getattr(dut, f"evt{lane}_{n}") for n in names})
            self.sig[lane]["valid"].value = 0
            for n in ("tag", "end_off", "feed", "seq", "winner"):
                self.sig[lane][n].value = 0

    def message_done(self, frame, message, cycle):
        if not self.enabled[frame.port]:
            return
        if self.skip is not None and self.skip(frame, message):
            return
        if self.batch:
            frame.held.append(message)
            return
        delay = self.rng.randint(self.min_delay, self.max_delay)
        earliest = max(cycle + delay, self.last_earliest[frame.port])
        self.last_earliest[frame.port] = earliest
        self.queues[frame.port].append(PendingEvent(frame, message, earliest))
        self.env.poke()

    def frame_done(self, frame, cycle):
        """With `batch` set, the events of a frame all become due one cycle after its last beat."""
        for message in frame.held:
            earliest = max(cycle + 1, self.last_earliest[frame.port])
            self.last_earliest[frame.port] = earliest
            self.queues[frame.port].append(PendingEvent(frame, message, earliest))
        frame.held = []
        self.env.poke()

    def pending(self):
        return sum(len(q) for q in self.queues) + sum(d is not None for d in self.driven)

    def inject(self, port, tag, seq, end_off, earliest=0, feed=None):
        """Queue an extra event on lane `port` with a tag of the test's choice (kept in lane order)."""
        from lh_model.frames import Message

        feed = port // 2 if feed is None else feed
        frame = SentFrame(port, b"", 0, True, [])
        frame.dut_tag = tag
        message = Message(seq, feed, port & 1, end_off)
        earliest = max(earliest, self.last_earliest[port])
        self.last_earliest[port] = earliest
        self.queues[port].append(PendingEvent(frame, message, earliest))
        self.env.poke()

    def drop_all(self):
        for q in self.queues:
            q.clear()
        self.last_earliest = [0] * N_FEED_PORTS

    def drive(self, cycle, allow):
        for lane in range(N_FEED_PORTS):
            sig = self.sig[lane]
            if self.driven[lane] is None and allow and self.queues[lane] and self.queues[lane][0].earliest <= cycle:
                event = self.queues[lane].popleft()
                tag = event.frame.dut_tag if event.frame.dut_tag is not None else event.frame.model_tag
                if self.tag_fn is not None:
                    tag = self.tag_fn(event.frame, event.message, tag)
                event.tag_override = tag
                feed = event.message.feed
                event.winner = int(event.message.seq not in self.decided[feed])
                self.decided[feed].add(event.message.seq)
                if len(self.decided[feed]) > 200_000:
                    self.decided[feed].clear()
                self.driven[lane] = event
                sig["tag"].value = tag
                sig["end_off"].value = event.message.end_off
                sig["feed"].value = feed
                sig["seq"].value = event.message.seq
                sig["winner"].value = event.winner
            valid = int(self.driven[lane] is not None)
            if valid != self.valid_driven[lane]:
                sig["valid"].value = valid
                self.valid_driven[lane] = valid


class StampChecker:
    """Predicts every stamp from the model and compares it with the block's output."""

    def __init__(self, env):
        self.env = env
        self.expected = [deque() for _ in range(N_FEED_PORTS)]
        self.errors = []
        self.checked = 0
        self.flagged = 0
        self.last_good = [None] * N_FEED_PORTS
        self.step_cycles = []  # cycles of commanded steps and sets, allowing stamps to go backward
        self.monotonic = True

    def error(self, text):
        if len(self.errors) < 50:
            self.env.dut._log.error(text)
        self.errors.append(text)

    def accept(self, lane, event, cycle):
        env = self.env
        port = env.ports[lane]
        tag = event.tag_override
        entry = port.lookup(tag, cycle + SOF_READ_OFFSET)
        bus_time, bus_epoch = env.tod.bus(cycle)
        result = stamp_event(
            entry, tag, event.message.seq, event.message.end_off, bus_time, bus_epoch, env.stamp_byte_time(cycle)
        )
        exp = Expected(lane, cycle + STAMP_LATENCY, cycle, event, tag, result, event.frame.reset_era)
        self.expected[lane].append(exp)
        env.handler.accepted[lane].append(exp)

    def observe(self, lane, seen):
        queue = self.expected[lane]
        while queue and queue[0].due < seen.cycle:
            exp = queue.popleft()
            self.error(f"lane {lane}: no stamp in cycle {exp.due} for event accepted in cycle {exp.accept_cycle}")
        if not queue or queue[0].due != seen.cycle:
            self.error(f"lane {lane}: unexpected stamp in cycle {seen.cycle} (tag {seen.tag}, seq {seen.seq})")
            return
        exp = queue.popleft()
        self.compare(exp, seen)

    def compare(self, exp, seen):
        res = exp.result
        where = f"lane {exp.port} stamp in cycle {seen.cycle} (seq {res.seq}, tag {res.tag})"
        self.checked += 1
        problems = []
        if seen.tag != res.tag:
            problems.append(f"tag {seen.tag} != {res.tag}")
        if seen.seq != res.seq:
            problems.append(f"seq {seen.seq} != {res.seq}")
        if seen.flags != res.flags:
            problems.append(f"flags {seen.flags:#x} != {res.flags:#x}")
        # the time and epoch mean something unless the entry was invalid (or its SOF time negative)
        if res.time is not None:
            if seen.time != res.time:
                diff = "" if seen.time is None else f" (diff {(seen.time - res.time) / 65536:.4f} ns)"
                problems.append(f"time {seen.time} != {res.time}{diff}")
        if res.epoch is not None and seen.epoch != res.epoch:
            problems.append(f"epoch {seen.epoch} != {res.epoch}")
        if problems:
            self.error(f"{where}: " + ", ".join(problems))
        if res.flags:
            self.flagged += 1
            return
        # Stamps of one port never go backward except across a commanded step (which changes the epoch) or a reset.
        # The reset is looked up here because after a one-cycle reset the last stamp before it can be compared after
        # _leave_reset has cleared last_good.
        prev = self.last_good[exp.port]
        if self.monotonic and prev is not None and seen.time is not None and seen.epoch == prev[2]:
            reset_between = any(prev[1] < low <= seen.cycle for low, _ in self.env.reset_windows)
            if seen.time < prev[0] and not reset_between:
                self.error(f"{where}: stamp {seen.time} is earlier than the previous one {prev[0]}")
        if seen.time is not None:
            self.last_good[exp.port] = (seen.time, seen.cycle, seen.epoch)

    def drain(self, cycle):
        for lane in range(N_FEED_PORTS):
            while self.expected[lane] and self.expected[lane][0].due < cycle:
                exp = self.expected[lane].popleft()
                self.error(f"lane {lane}: no stamp in cycle {exp.due}")


# Register access


@dataclass
class CsrWrite:
    addr: int
    data: int
    strb: int
    aw_cycle: int
    w_cycle: int

    @property
    def cycle(self):
        """The cycle in which the later of the address and data handshakes happened."""
        return max(self.aw_cycle, self.w_cycle)


@dataclass
class CsrRead:
    addr: int
    ar_cycle: int
    r_cycle: int | None = None
    data: int | None = None


class Csr:
    """Register access through cocotbext-axi's AXI4-Lite master, by header name or byte offset."""

    OKAY = 0

    def __init__(self, env):
        self.env = env
        dut = env.dut
        for name in ("csr", "csr.aw", "csr.w", "csr.b", "csr.ar", "csr.r"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "csr"), dut.clk, dut.rst_n, reset_active_level=False)
        for channel in (self.master.write_if.aw_channel, self.master.write_if.w_channel,
                        self.master.write_if.b_channel, self.master.read_if.ar_channel,
                        self.master.read_if.r_channel):
            channel.log.setLevel("WARNING")
        self.master.write_if.log.setLevel("WARNING")
        self.master.read_if.log.setLevel("WARNING")
        self.r = regs()

    def addr(self, name_or_addr):
        if isinstance(name_or_addr, str):
            return getattr(self.r, name_or_addr)
        return int(name_or_addr)

    async def read(self, reg, expect_resp=OKAY):
        resp = await self.master.read(self.addr(reg), 4)
        if resp is None:
            raise TestbenchError(f"read of {reg} flushed by reset")
        if expect_resp is not None and int(resp.resp) != expect_resp:
            raise TestbenchError(f"read of {reg} answered {resp.resp}")
        return int.from_bytes(resp.data, "little")

    async def write(self, reg, value, expect_resp=OKAY):
        resp = await self.master.write(self.addr(reg), int(value & 0xFFFF_FFFF).to_bytes(4, "little"))
        if resp is None:
            raise TestbenchError(f"write of {reg} flushed by reset")
        if expect_resp is not None and int(resp.resp) != expect_resp:
            raise TestbenchError(f"write of {reg} answered {resp.resp}")

    async def write_beat(self, addr, data, strb=0xF, prot=0):
        """One write with the address, strobes and protection exactly as given, which the master's own write
        would align and split. Returns the response code."""
        port = self.master.write_if
        event = Event()
        port.in_flight_operations += 1
        port._idle.clear()
        await port.int_write_resp_command_queue.put(AxiLiteWriteRespCmd(addr, 4, 1, prot, event))
        aw = port.aw_channel._transaction_obj()
        aw.awaddr = addr
        aw.awprot = prot
        w = port.w_channel._transaction_obj()
        w.wdata = data & 0xFFFF_FFFF
        w.wstrb = strb
        await port.aw_channel.send(aw)
        await port.w_channel.send(w)
        await event.wait()
        if event.data is None:
            raise TestbenchError(f"write of {addr:#x} flushed by reset")
        return int(event.data.resp)

    async def read_beat(self, addr, prot=0):
        """One read with the address and protection exactly as given. Returns (whole RDATA word, response)."""
        port = self.master.read_if
        event = Event()
        port.in_flight_operations += 1
        port._idle.clear()
        await port.int_read_resp_command_queue.put(AxiLiteReadRespCmd(addr & ~3, 4, 1, prot, event))
        ar = port.ar_channel._transaction_obj()
        ar.araddr = addr
        ar.arprot = prot
        await port.ar_channel.send(ar)
        await event.wait()
        if event.data is None:
            raise TestbenchError(f"read of {addr:#x} flushed by reset")
        return int.from_bytes(event.data.data, "little"), int(event.data.resp)

    async def write_group(self, pairs):
        """Write (register, value) pairs in order; the last is the committing word."""
        for reg, value in pairs:
            await self.write(reg, value)

    def set_backpressure(self, rng, b_ready=0.5, r_ready=0.5):
        """Random ready on the B and R channels."""

        def gen(probability):
            while True:
                yield rng.random() >= probability

        self.master.write_if.b_channel.set_pause_generator(gen(b_ready))
        self.master.read_if.r_channel.set_pause_generator(gen(r_ready))

    def clear_backpressure(self):
        # Clearing a pause generator leaves its last draw in force, so we release the channels ourselves. A last
        # draw of pause would otherwise hold BREADY or RREADY low for good.
        for channel in (self.master.write_if.b_channel, self.master.read_if.r_channel):
            channel.clear_pause_generator()
            channel.pause = False


class Levels:
    """A configuration level as a function of the cycle: (first cycle in force, value) pairs."""

    def __init__(self, value):
        self.points = [(-(1 << 40), value)]

    def set(self, cycle, value):
        self.points = [p for p in self.points if p[0] < cycle] + [(cycle, value)]

    def at(self, cycle):
        value = self.points[0][1]
        for start, level in self.points:
            if start <= cycle:
                value = level
        return value


def _merge(old, data, strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (data & mask)


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class RegisterMirror:
    """Follows every register write the block takes and tells the model what it commands, and when.

    A write whose later handshake is in cycle h reaches the units in cycle h+2 (levels and pulses). The levels are
    kept as the units see them on their inputs, and each unit's own delay is applied where it is used.
    """

    def __init__(self, env):
        self.env = env
        self.r = regs()
        self.reset()

    def reset(self):
        r = self.r
        self.staged = {}
        self.force = {
            r.LH_TOD_ADDEND_FRAC: 0, r.LH_TOD_ADDEND_NS: 3,
            r.LH_TOD_ADDEND_MIN_FRAC: r.LH_TOD_ADDEND_MIN_FRAC_RESET, r.LH_TOD_ADDEND_MIN_NS: 2,
            r.LH_TOD_ADDEND_MAX_FRAC: r.LH_TOD_ADDEND_MAX_FRAC_RESET, r.LH_TOD_ADDEND_MAX_NS: 3,
        }
        self.groups = {
            r.LH_TOD_ADDEND_NS: ("addend", [r.LH_TOD_ADDEND_FRAC]),
            r.LH_TOD_ADDEND_MAX_NS: ("clamp", [r.LH_TOD_ADDEND_MIN_FRAC, r.LH_TOD_ADDEND_MIN_NS,
                                               r.LH_TOD_ADDEND_MAX_FRAC]),
            r.LH_TOD_STEP_SEC_HI: ("step", [r.LH_TOD_STEP_SUBNS, r.LH_TOD_STEP_NS, r.LH_TOD_STEP_SEC_LO]),
            r.LH_TOD_SET_SEC_HI: ("set", [r.LH_TOD_SET_SUBNS, r.LH_TOD_SET_NS, r.LH_TOD_SET_SEC_LO]),
            r.LH_TOD_SLEW_AMT_HI: ("slew", [r.LH_TOD_SLEW_AMT_LO]),
            r.LH_TOD_UTC_APPLY_SEC_HI: ("utc", [r.LH_TOD_UTC_PENDING, r.LH_TOD_UTC_APPLY_SEC_LO]),
        }
        self.staged_addrs = {a for _, words in self.groups.values() for a in words}

    def on_write(self, wr):
        r = self.r
        env = self.env
        addr = wr.addr & 0xFFFC
        pulse = wr.cycle + 2
        level = wr.cycle + 2
        if addr in self.staged_addrs:
            self.staged[addr] = _merge(self.staged.get(addr, self.force.get(addr, 0)), wr.data, wr.strb)
            return
        if addr in self.groups:
            kind, words = self.groups[addr]
            values = [self.staged.get(a, self.force.get(a, 0)) for a in words]
            high = _merge(self.force.get(addr, 0), wr.data, wr.strb)
            for a, v in zip(words, values):
                self.force[a] = v
            self.force[addr] = high
            self._commit(kind, values, high, pulse)
            return
        if addr == r.LH_TOD_SLEW_RATE:
            value = _merge(env.slew_rate, wr.data, wr.strb)
            env.slew_rate = value
            env.tod.set_rate_input(pulse, value)
        elif addr == r.LH_TOD_CTRL:
            if wr.strb & 1 and wr.data & r.LH_TOD_CTRL_SNAP_REQ_MASK:
                env.snapshots.append((pulse, env.tod.now(pulse)))
        elif addr == r.LH_GLOBAL_BYTE_TIME:
            value = _merge(env.byte_time_level.at(level), wr.data, wr.strb)
            env.byte_time_level.set(level, value)
        elif r.LH_RX_BASE <= addr < r.LH_RX_BASE + r.LH_RX_COUNT * r.LH_RX_STRIDE:
            port, offset = divmod(addr - r.LH_RX_BASE, r.LH_RX_STRIDE)
            if offset == r.LH_RX_RX_LATENCY and port < N_FEED_PORTS:
                levels = env.rx_latency_level[port]
                levels.set(level, _merge(levels.at(level), wr.data, wr.strb))

    def _commit(self, kind, values, high, pulse):
        tod = self.env.tod
        if kind == "addend":
            tod.pulse(pulse, "addend", value=((high & 0xFF) << 32) | values[0])
        elif kind == "clamp":
            tod.pulse(pulse, "clamp", min=((values[1] & 0xFF) << 32) | values[0],
                      max=((high & 0xFF) << 32) | values[2])
        elif kind == "step":
            sec = _signed(((high & 0xFFFF) << 32) | values[2], 48)
            tod.pulse(pulse, "step", sec=sec, ns=values[1], subns=values[0] & 0xFFFF)
            self.env.checker.step_cycles.append(pulse)
        elif kind == "set":
            tod.pulse(pulse, "set", sec=((high & 0xFFFF) << 32) | values[2], ns=values[1], subns=values[0] & 0xFFFF)
            self.env.checker.step_cycles.append(pulse)
        elif kind == "slew":
            tod.pulse(pulse, "slew", amount=_signed((high << 32) | values[0], 64))
        elif kind == "utc":
            tod.pulse(pulse, "utc", value=_signed(values[0], 16), apply_sec=((high & 0xFFFF) << 32) | values[1])


# Environment


class _Hooks(list):
    """Per-cycle hooks. Adding one wakes the monitor."""

    def __init__(self, on_add):
        super().__init__()
        self._on_add = on_add

    def append(self, hook):
        super().append(hook)
        self._on_add()


class Env:
    """Everything a top-level test drives and checks.

    ``env.csr`` is the register port, ``env.feeds[p]`` the MAC model of feed port p, ``env.handler`` the feed
    handler model with the stamps it collected, ``env.checker`` the stamp scoreboard, ``env.tod`` the counter model
    and ``env.mirror`` the copy of the registers that feeds it. ``attach_memory`` (before ``start``) serves the AXI4
    master from a RAM, and ``setup_ring`` posts buffers to the record writer. ``finish`` asserts that every check of
    the environment passed.
    """

    def __init__(self, dut, seed=1, handler_delay=(1, 24)):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.byte_time_level = Levels(BYTE_TIME_DEFAULT)
        self.rx_latency_level = [Levels(0) for _ in range(N_FEED_PORTS)]
        self.slew_rate = SLEW_RATE_RESET
        self.snapshots = []  # (pulse cycle, bus of that cycle) of every snapshot request
        self.tod = TodModel()
        self.ports = [ReceivePort(p) for p in range(N_FEED_PORTS)]
        self.reset_era = 0
        # i_rst_n is low from time zero until the first reset() ends
        start = cycle_now() if get_sim_time("ps") > 0 else -(1 << 40)
        self.reset_windows = [[start, 1 << 40]]
        self.dut_in_frame = [False] * N_FEED_PORTS
        self.stray_seen = []
        self.tag_errors = []
        self.reset_errors = []
        self.expected_tags = [deque() for _ in range(N_FEED_PORTS)]
        dut.rst_n.value = 0
        self._init_inputs()
        self.feeds = [FeedPort(self, p) for p in range(N_FEED_PORTS)]
        self.handler = FeedHandler(self, *handler_delay)
        self.checker = StampChecker(self)
        self.csr = Csr(self)
        self.memory = None
        self.check_reset_outputs = True
        # also check the readies in the first cycle with i_rst_n low, before the reset edge has acted
        self.strict_reset = False
        self.events_in_reset = False
        self.wake = Event()
        self.monitor_paused = False
        self.monitor_resume = Event()
        self.cycle_hooks = _Hooks(self.poke)  # callables(cycle) run after each edge, after sampling
        self.csr_aw_pending = deque()
        self.csr_w_pending = deque()
        self.csr_ar_pending = deque()
        self.csr_writes = []
        self.csr_reads = []
        self.csr_write_hooks = []  # callables(CsrWrite) when a write's address and data have both been taken
        self.csr_read_hooks = []  # callables(CsrRead) when a read's data is taken
        self.mirror = RegisterMirror(self)
        self.csr_write_hooks.append(self.mirror.on_write)

    def _init_inputs(self):
        dut = self.dut
        for name in ("tim_rx_tvalid", "tim_rx_tlast", "tim_rx_tuser", "tim_sof_valid", "tim_sof_lane",
                     "tim_rx_tdata", "tim_rx_tkeep", "tim_tx_tready", "tim_tx_sof_valid", "tim_tx_sof_lane",
                     "ext_event"):
            getattr(dut, name).value = 0
        for port in range(N_FEED_PORTS):
            getattr(dut, f"feed{port}_rx_tvalid").value = 0

    def cycle(self):
        return cycle_now()

    def poke(self):
        self.wake.set()

    async def start(self):
        # Verilator builds the harness with LH_EXTERNAL_CLOCK, so the clock comes from here, on the 3 ns grid
        if cocotb.SIM_NAME.lower().startswith("verilator"):
            delay = -get_sim_time("ps") % CLOCK_PS
            if delay:
                await Timer(delay, "ps")
            cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, "ps", impl="gpi").start(start_high=False))
        cocotb.start_soon(self._monitor())
        if self.memory is None:
            self._idle_axi()
        await RisingEdge(self.dut.clk)

    def _idle_axi(self):
        dut = self.dut
        for name in ("axi_awready", "axi_wready", "axi_arready", "axi_bvalid", "axi_rvalid", "axi_bid",
                     "axi_bresp", "axi_rid", "axi_rdata", "axi_rresp", "axi_rlast"):
            getattr(dut, name).value = 0

    def attach_memory(self, size=1 << 24):
        """Serve the AXI4 master from a RAM of `size` bytes at address 0 (call before start)."""
        for name in ("axi", "axi.aw", "axi.w", "axi.b", "axi.ar", "axi.r"):
            logging.getLogger(f"cocotb.{self.dut._name}.{name}").setLevel(logging.WARNING)
        self.memory = AxiRam(AxiBus.from_prefix(self.dut, "axi"), self.dut.clk, self.dut.rst_n,
                             reset_active_level=False, size=size)
        for ch in ("aw_channel", "w_channel", "b_channel"):
            getattr(self.memory.write_if, ch).log.setLevel("WARNING")
        for ch in ("ar_channel", "r_channel"):
            getattr(self.memory.read_if, ch).log.setLevel("WARNING")
        self.memory.write_if.log.setLevel("WARNING")
        self.memory.read_if.log.setLevel("WARNING")
        return self.memory

    async def setup_ring(self, ring_base=0x1_0000, buffers=6, buf_len=4096, buf_base=0x10_0000, log2=3,
                         flush_time=16, buf_timeout=400):
        """Post `buffers` descriptors in memory and start the record writer."""
        assert buffers < (1 << log2)
        r = self.csr.r
        for index in range(buffers):
            self.memory.write(ring_base + index * records.REC_BYTES,
                              records.pack_desc(buf_base + index * buf_len, buf_len))
            self.memory.write(buf_base + index * buf_len, bytes(buf_len))
        await self.csr.write(r.LH_DMA_RING_BASE_LO, ring_base & 0xFFFF_FFFF)
        await self.csr.write(r.LH_DMA_RING_BASE_HI, ring_base >> 32)
        await self.csr.write(r.LH_DMA_RING_LOG2, log2)
        await self.csr.write(r.LH_DMA_FLUSH_TIME, flush_time)
        await self.csr.write(r.LH_DMA_BUF_TIMEOUT, buf_timeout)
        await self.csr.write(r.LH_DMA_RING_TAIL, buffers)
        await self.csr.write(r.LH_DMA_CTRL, r.LH_DMA_CTRL_ENABLE_MASK)
        self.ring = (ring_base, buffers, buf_len, buf_base)

    def ring_records(self):
        """Every record in the ring's buffers, in buffer order, up to the first empty slot of each buffer."""
        ring_base, buffers, buf_len, buf_base = self.ring
        found = []
        for index in range(buffers):
            data = self.memory.read(buf_base + index * buf_len, buf_len)
            for offset in range(0, buf_len, records.REC_BYTES):
                chunk = data[offset:offset + records.REC_BYTES]
                if chunk[0] & 0xF == records.REC_NONE:
                    break
                found.append(records.unpack_record(chunk))
        return found

    def watchdog(self, cycles):
        """Fail the test if it is still running `cycles` cycles from now."""
        limit = self.cycle() + cycles

        async def run():
            await until_cycle(self.dut.clk, limit)
            raise TestbenchError(f"cycle watchdog: test still running at cycle {limit}")

        return cocotb.start_soon(run())

    async def reset(self, cycles=8):
        """Hold the hard reset low for `cycles` cycles. Returns the first cycle after reset.

        The reset cycles are decided one edge ahead, so every driver sees them consistently.
        """
        await RisingEdge(self.dut.clk)
        start = self.cycle() + 1
        self.reset_windows.append([start, start + cycles])
        self._enter_reset()
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles - 1)
        first = start + cycles
        for window in self.reset_windows:
            window[1] = min(window[1], first)
        self._leave_reset(first)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        assert self.cycle() == first
        return first

    def rst_low(self, cycle):
        """True when i_rst_n is low in `cycle`."""
        for low, high in self.reset_windows:
            if low <= cycle < high:
                return True
        return False

    def rx_config(self, port, cycle):
        """Byte time and receive latency that a first beat in `cycle` uses: the inputs of cycle - 4, or the reset
        values when i_rst_n was low in any cycle since then."""
        if any(self.rst_low(c) for c in range(cycle - RX_CFG_DELAY, cycle)):
            return BYTE_TIME_DEFAULT, 0
        return (self.byte_time_level.at(cycle - RX_CFG_DELAY),
                self.rx_latency_level[port].at(cycle - RX_CFG_DELAY))

    def stamp_byte_time(self, cycle):
        """Byte time that an event accepted in `cycle` uses for its end offset."""
        return self.byte_time_level.at(cycle - STAMP_CFG_DELAY)

    def _enter_reset(self):
        self.reset_era += 1
        self.handler.drop_all()

    def _leave_reset(self, cycle):
        self.tod.reset(cycle)
        self.mirror.reset()
        # The register keeps its value through the first reset cycle, and an event takes the byte time of two
        # cycles before its acceptance, so an event accepted up to two cycles after the first reset cycle uses the
        # old value: in the first two cycles after a one-cycle reset, or the first after a two-cycle reset.
        self.byte_time_level.set(self.reset_windows[-1][0] + 1, BYTE_TIME_DEFAULT)
        self.rx_latency_level = [Levels(0) for _ in range(N_FEED_PORTS)]
        self.slew_rate = SLEW_RATE_RESET
        self.checker.step_cycles.clear()
        self.checker.last_good = [None] * N_FEED_PORTS
        for port in self.ports:
            port.reset()
        self.dut_in_frame = [False] * N_FEED_PORTS
        self.handler.decided = [set(), set()]
        for q in self.expected_tags:
            q.clear()

    # Called by the feed ports in the cycle they drive a beat.
    def _beat(self, frame, index, cycle):
        port = frame.port
        frame.reset_era = self.reset_era
        if self.rst_low(cycle):
            frame.pre_reset = True
            self.dut_in_frame[port] = False
            return
        if not self.dut_in_frame[port]:
            # the first beat after reset or after tlast is a first beat for the block
            sideband = frame.sideband and index == 0
            bus_time, epoch = self.tod.bus(cycle)
            receiver = self.ports[port]
            receiver.byte_time, receiver.rx_latency = self.rx_config(port, cycle)
            tag, entry = receiver.first_beat(bus_time, epoch, sideband, frame.lane, cycle)
            if index == 0:
                frame.model_tag = tag
                frame.model_entry = entry
                frame.model_first_index = 0
            else:
                # a frame cut by reset: its later messages belong to this tag
                frame.pre_reset = True
                frame.model_tag = tag
                frame.model_entry = entry
                frame.model_first_index = index
                frame.dut_tag = None
            self.expected_tags[port].append((cycle + 1, tag, frame))
            self.poke()
            self.dut_in_frame[port] = True
        frame_len = len(frame.data)
        last_byte = min(frame_len, (index + 1) * BEAT_BYTES) - 1
        if last_byte == frame_len - 1:
            self.dut_in_frame[port] = False
        for message in frame.messages:
            if index * BEAT_BYTES <= message.end_off <= last_byte:
                if frame.model_tag is not None and frame.model_first_index <= index:
                    self.handler.message_done(frame, message, cycle)
        if last_byte == frame_len - 1:
            self.handler.frame_done(frame, cycle)

    def _stray(self, port, cycle):
        self.stray_seen.append((port, cycle))

    async def _monitor(self):
        dut = self.dut
        tag_valid = [getattr(dut, f"feed{p}_tag_valid") for p in range(N_FEED_PORTS)]
        tag_sig = [getattr(dut, f"feed{p}_tag") for p in range(N_FEED_PORTS)]
        st = []
        for lane in range(N_FEED_PORTS):
            st.append({n: getattr(dut, f"stamp{lane}_{n}") for n in ("valid", "tag", "seq", "time", "epoch", "flags")})
        ready_sig = [getattr(dut, f"evt{lane}_ready") for lane in range(N_FEED_PORTS)]
        reset_outputs = [dut.csr_awready, dut.csr_wready, dut.csr_arready] + ready_sig
        valid_outputs = [dut.csr_bvalid, dut.csr_rvalid, dut.axi_awvalid, dut.axi_wvalid, dut.axi_arvalid,
                         dut.tim_tx_tvalid] + tag_valid + [s["valid"] for s in st]
        # The harness raises tb_active in every cycle that has a valid the monitor looks at, or the reset. A cycle
        # without it and without queued work on our side has nothing to check, so the monitor skips it, and it
        # sleeps through such cycles when no per-cycle hook is installed.
        active = dut.tb_active
        asleep = False
        while True:
            if self.monitor_paused:
                self.monitor_resume.clear()
                await self.monitor_resume.wait()
                asleep = False
            if asleep and not self.cycle_hooks:
                self.wake.clear()
                await First(RisingEdge(active), self.wake.wait())
            await RisingEdge(dut.clk)
            edge = self.cycle()
            cycle = edge - 1  # the cycle whose values are sampled now
            quiet = sample(active) == 0 and not self._busy(cycle)
            if not quiet:
                rst_low = self.rst_low(cycle)
                # Reset: no ready, and no valid once the first reset edge has passed
                # before the first reset edge the flops hold their random initial state
                first_reset_cycle = not self.rst_low(cycle - 1)
                if rst_low and self.check_reset_outputs and cycle >= 0 and (self.strict_reset or not first_reset_cycle):
                    for sig in reset_outputs:
                        if sample(sig) != 0:
                            self.reset_errors.append(f"{sig._name} is {sample(sig)} in reset cycle {cycle}")
                    if self.rst_low(cycle - 1):
                        for sig in valid_outputs:
                            if sample(sig) != 0:
                                self.reset_errors.append(f"{sig._name} is {sample(sig)} in reset cycle {cycle}")
                # Register handshakes
                if not rst_low:
                    self._csr_handshakes(cycle)
                else:
                    self.csr_aw_pending.clear()
                    self.csr_w_pending.clear()
                    self.csr_ar_pending.clear()
                # Frame tags
                for port in range(N_FEED_PORTS):
                    valid = sample(tag_valid[port])
                    exp_q = self.expected_tags[port]
                    if valid:
                        tag = sample(tag_sig[port])
                        if exp_q and exp_q[0][0] == cycle:
                            _, exp_tag, frame = exp_q.popleft()
                            frame.dut_tag = tag
                            if tag != exp_tag:
                                self.tag_errors.append(f"port {port}: tag {tag} in cycle {cycle}, expected {exp_tag}")
                        elif not rst_low:
                            self.tag_errors.append(f"port {port}: unexpected tag {tag} in cycle {cycle}")
                    while exp_q and exp_q[0][0] <= cycle:
                        _, exp_tag, frame = exp_q.popleft()
                        self.tag_errors.append(f"port {port}: no tag in cycle for tag {exp_tag}")
                # Event handshakes
                for lane in range(N_FEED_PORTS):
                    event = self.handler.driven[lane]
                    if event is not None and sample(ready_sig[lane]) == 1:
                        if rst_low:
                            self.reset_errors.append(f"lane {lane}: event accepted in reset cycle {cycle}")
                        else:
                            self.checker.accept(lane, event, cycle)
                        self.handler.driven[lane] = None
                # Stamps
                for lane in range(N_FEED_PORTS):
                    if sample(st[lane]["valid"]) == 1:
                        raw = sample(st[lane]["time"])
                        try:
                            time = Ts.from_bits(raw)
                        except (ValueError, TypeError):
                            time = None
                        seen = StampSeen(lane, cycle, sample(st[lane]["tag"]), sample(st[lane]["seq"]), time, raw,
                                         sample(st[lane]["epoch"]), sample(st[lane]["flags"]))
                        if not rst_low and cycle >= 0:
                            self.handler.stamps[lane].append(seen)
                            self.checker.observe(lane, seen)
                if rst_low:
                    for q in self.checker.expected:
                        q.clear()
            for hook in self.cycle_hooks:
                hook(edge)
            # Drive events for the cycle that starts now
            self.handler.drive(edge, allow=not self.rst_low(edge) or self.events_in_reset)
            asleep = quiet and not self._busy(edge)

    def _busy(self, cycle):
        """Work for the monitor in `cycle` that tb_active does not show."""
        return self.rst_low(cycle) or self.handler.pending() or any(self.expected_tags)

    async def runt_burst(self, port, count, lane=0, now=False):
        """Drive `count` one-beat frames back to back on a feed port, each with its sideband pulse, from the
        next cycle (or from the current one with `now`, when called right after a rising edge).

        The port's stream source must be idle. Returns the tags the model gave the first and last runt.
        """
        tags = await self.runts([port], count, lane, now)
        return tags[port]

    async def runts(self, ports, count, lanes=0, now=False, unchecked=0):
        """Drive `count` one-beat frames back to back on several feed ports in the same cycles, as `runt_burst`
        does on one. `lanes` gives the SFD lane of every port, or one per port in a dict.

        The monitor is paused for the first `unchecked` runts, so their tags are not compared, which makes a long
        burst cheap. No event may be pending then. Returns the first and last tag of each port.
        """
        dut = self.dut
        for port in ports:
            assert self.feeds[port].idle() and not self.feeds[port].driving_valid
        if not now:
            await RisingEdge(dut.clk)
        start = self.cycle()
        checked_from = start + unchecked
        lane_of = {port: lanes[port] if isinstance(lanes, dict) else lanes for port in ports}
        first_tags = {}
        for port in ports:
            prefix = f"feed{port}"
            for name, value in (("rx_tdata", 0), ("rx_tkeep", 0xFFFF), ("rx_tuser", 0), ("rx_tlast", 1),
                                ("rx_tvalid", 1), ("sof_lane", lane_of[port]), ("sof_valid", 1)):
                getattr(dut, f"{prefix}_{name}").value = value
            first_tags[port] = self.ports[port].next_tag
        # the counter model keeps a window of recent cycles, so the cycles go in order
        for cycle in range(start, start + count):
            bus_time, epoch = self.tod.bus(cycle)
            for port in ports:
                receiver = self.ports[port]
                receiver.byte_time, receiver.rx_latency = self.rx_config(port, cycle)
                tag, _ = receiver.first_beat(bus_time, epoch, True, lane_of[port], cycle)
                # the tag shows one cycle after its beat
                if cycle + 1 >= checked_from:
                    self.expected_tags[port].append((cycle + 1, tag, SentFrame(port, b"", lane_of[port], True)))
        tags = {port: (first_tags[port], (self.ports[port].next_tag - 1) & 0xFFFF) for port in ports}
        if unchecked:
            assert not self.handler.pending(), "events pending while the monitor is paused"
            self.monitor_paused = True
            await ClockCycles(dut.clk, unchecked)
            self.monitor_paused = False
            self.monitor_resume.set()
        self.poke()
        await ClockCycles(dut.clk, count - unchecked)
        for port in ports:
            for name in ("rx_tvalid", "rx_tlast", "sof_valid"):
                getattr(dut, f"feed{port}_{name}").value = 0
            self.feeds[port].forget_driven()
        return tags

    def send_feed_traffic(self, frames, msgs_per_frame=32, seq_base=0, ports=range(N_FEED_PORTS), lanes=(0, 15),
                          line_rate=True, one_feed=False):
        """Queue `frames` frames per port. Ports 2f and 2f+1 carry the A and B copies of feed f (with `one_feed`
        all four ports carry feed 0)."""
        for port in ports:
            feed = 0 if one_feed else port // 2
            if line_rate:
                self.feeds[port].line_rate()
            else:
                self.feeds[port].full_rate()
            for index in range(frames):
                first = seq_base + index * msgs_per_frame
                seqs = [(first + i) & 0xFFFF_FFFF for i in range(msgs_per_frame)]
                frame = build_frame(seqs, feed, port & 1, port)
                self.feeds[port].send(frame.data, lane=self.rng.randint(*lanes))

    async def write_byte_time(self, value):
        await self.csr.write("LH_GLOBAL_BYTE_TIME", value)

    async def write_rx_latency(self, port, value):
        r = self.csr.r
        await self.csr.write(r.LH_RX_REG(port, r.LH_RX_RX_LATENCY), value)

    async def step(self, delta_units):
        """Command a phase step of `delta_units` 2^-16 ns through the step group."""
        sec, ns, subns = step_fields(delta_units)
        await self.csr.write("LH_TOD_STEP_SUBNS", subns)
        await self.csr.write("LH_TOD_STEP_NS", ns)
        await self.csr.write("LH_TOD_STEP_SEC_LO", sec & 0xFFFF_FFFF)
        await self.csr.write("LH_TOD_STEP_SEC_HI", (sec >> 32) & 0xFFFF)

    async def set_time(self, ts):
        await self.csr.write("LH_TOD_SET_SUBNS", ts.subns)
        await self.csr.write("LH_TOD_SET_NS", ts.ns)
        await self.csr.write("LH_TOD_SET_SEC_LO", ts.sec & 0xFFFF_FFFF)
        await self.csr.write("LH_TOD_SET_SEC_HI", ts.sec >> 32)

    async def slew(self, amount_units, rate=None):
        if rate is not None:
            await self.csr.write("LH_TOD_SLEW_RATE", rate)
        await self.csr.write("LH_TOD_SLEW_AMT_LO", amount_units & 0xFFFF_FFFF)
        await self.csr.write("LH_TOD_SLEW_AMT_HI", (amount_units >> 32) & 0xFFFF_FFFF)

    def _csr_handshakes(self, cycle):
        dut = self.dut
        if sample(dut.csr_awvalid) == 1 and sample(dut.csr_awready) == 1:
            self.csr_aw_pending.append((cycle, sample(dut.csr_awaddr)))
        if sample(dut.csr_wvalid) == 1 and sample(dut.csr_wready) == 1:
            self.csr_w_pending.append((cycle, sample(dut.csr_wdata), sample(dut.csr_wstrb)))
        while self.csr_aw_pending and self.csr_w_pending:
            aw_cycle, addr = self.csr_aw_pending.popleft()
            w_cycle, data, strb = self.csr_w_pending.popleft()
            record = CsrWrite(addr, data, strb, aw_cycle, w_cycle)
            self.csr_writes.append(record)
            for hook in self.csr_write_hooks:
                hook(record)
        if sample(dut.csr_arvalid) == 1 and sample(dut.csr_arready) == 1:
            record = CsrRead(sample(dut.csr_araddr), cycle)
            self.csr_ar_pending.append(record)
            self.csr_reads.append(record)
        if sample(dut.csr_rvalid) == 1 and sample(dut.csr_rready) == 1 and self.csr_ar_pending:
            record = self.csr_ar_pending.popleft()
            record.r_cycle = cycle
            record.data = sample(dut.csr_rdata)
            for hook in self.csr_read_hooks:
                hook(record)

    async def wait_idle(self, limit=20000):
        """Wait until every frame has been sent and every event stamped."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            busy = any(not f.idle() for f in self.feeds) or self.handler.pending()
            busy = busy or any(self.checker.expected[lane] for lane in range(N_FEED_PORTS))
            if not busy:
                await ClockCycles(self.dut.clk, STAMP_LATENCY + 2)
                return
        raise TestbenchError("traffic did not drain")

    def finish(self):
        """Assert that every check of the environment passed."""
        self.checker.drain(self.cycle() - 1)
        problems = self.checker.errors + self.tag_errors + self.reset_errors
        summary = (f"{self.checker.checked} stamps checked ({self.checker.flagged} flagged), "
                   f"{len(problems)} problems")
        self.dut._log.info(summary)
        if problems:
            raise TestbenchError(f"{summary}; first: " + " | ".join(problems[:40]))
        return summary
