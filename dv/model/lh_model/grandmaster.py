"""A PTP grandmaster and the timing-port MAC model for the top-level harness.

Time and wires
    Cycle k is the clock period that starts at rising edge k (at ``FIRST_EDGE_PS + k * CLOCK_PS`` ps of simulation
    time), as in the top-level environment. The byte in lane l of a beat in cycle k crosses the wire at
    ``wire_time(k, l)`` = the start of cycle k plus l byte times, in 2^-16 ns of simulation time. The master's clock
    reads ``master_time(t) = floor(t * (1 + freq_ppb * 1e-9)) + offset`` for a simulation time t (both in 2^-16 ns),
    exactly, with the frequency error held as a fraction.

Sync path (master to slave)
    Each Sync's first beat is placed at a cycle and lane the grandmaster picks (``gm.rx`` drives the timing receive
    stream at one beat per cycle with ``i_tim_sof_valid``/``i_tim_sof_lane`` in the first beat's cycle). Its t1 is
    the master time at the SFD's arrival minus the master-to-slave delay (plus a uniform variation of up to
    ``var_ms`` when set), so t1 = master_time(wire_time(k, l)) - delay. t1 is carried exactly as a whole-ns
    timestamp plus correctionField(s). One-step: originTimestamp + Sync correction. Two-step: the Follow_Up's
    preciseOriginTimestamp + Sync correction + Follow_Up correction, and the Sync's originTimestamp holds a rough
    value the slave must not use.

Delay path (slave to master)
    ``gm.tx`` takes the frames on ``o_tim_tx_*``, driving ``i_tim_tx_tready`` (randomly low with probability
    ``tx_backpressure``), and pulses ``i_tim_tx_sof_valid`` with a lane a few cycles (``sideband_delay``, a fixed
    number or a (low, high) range) after the first beat was accepted, unless ``gm.tx.withhold(index)`` is true for
    that frame (frames counted from 0). A
    Delay_Req's SFD left the slave at ``wire_time(s, lane) + tx_latency`` for a sideband in cycle s, so its t4 is
    master_time of that plus the slave-to-master delay (plus up to ``var_sm``). The Delay_Resp carries t4 as
    receiveTimestamp minus its correctionField, addressed to the Delay_Req's sourcePortIdentity, ``resp_delay``
    cycles later. ``resp_policy(dreq)`` may return a list of PtpMsg to send instead (empty: no answer).

Peer delay (the block in peer-to-peer mode)
    The grandmaster is the block's link peer. It answers each Pdelay_Req of the block with a Pdelay_Resp, one-step
    or two-step (``peer_two_step``), and a Pdelay_Resp_Follow_Up when two-step. Its t2 is the master time of the
    request's arrival (the Delay_Req rule: departure from the slave plus the slave-to-master delay and variation),
    and its t3 the master time of the answer's departure (the Sync rule: arrival at the slave less the
    master-to-slave delay and variation). A two-step answer carries t2 and t3 in whole ns, with the fractions in the
    corrections: all of them in the Follow_Up (``peer_corr_style`` "follow_up", as the block answers) or t2's in the
    Pdelay_Resp and t3's in the Follow_Up ("split"). A one-step answer carries the turnaround in its correction.
    ``pdelay_policy(record)`` may return a PeerFaults for that request (lost or duplicate answers, changed fields,
    a slow second responder). ``start_pdelay()`` sends the grandmaster's own Pdelay_Req every interval, and every
    answer of the block is checked as it arrives (``peer_problems``, ``check_peer_answers()``). ``flood_pdelay()``
    sends a neighbour's Pdelay_Req from another port identity at a fixed spacing, between the other frames. With
    ``slave_stamp(kind, cycle, lane)`` set (kind "rx" for a first beat in `cycle`, "tx" for a transmit sideband in
    `cycle`), the answers' timestamps and turnaround are checked exactly against the block's own time.

Use
    gm = Grandmaster(dut, freq_ppb=20.0, offset=..., delay_ms=..., log_interval=-14, two_step=True)
    gm.start()                     # drivers and monitors
    gm.start_syncs(count=None)     # Sync (and Follow_Up) every 2^L s, sequenceIds from ``next_seq``
    await gm.sync(...)             # or one Sync at a time, with per-message faults (see ``sync_nowait``)
    gm.syncs, gm.dreqs             # what was sent and received, with their true times
    gm.master_time_at_cycle(k)     # the true master time at the start of cycle k
    gm.bus_error(ts, k)            # slave minus master for the time bus value ts seen on u_tod.o_tod in cycle k
    gm.check_delay_reqs(name, clock_id, port_number)   # every transmitted frame through tshark, at the end
    gm.start_pdelay(count=None)    # the grandmaster's own Pdelay_Req every ``peer_interval`` cycles
    gm.flood_pdelay(port, 10)      # a neighbour's Pdelay_Req every 10 cycles, until the task is cancelled
    gm.pdelay_reqs, gm.peer_reqs   # the block's Pdelay_Req with our answers, our Pdelay_Req with its answers
    gm.check_frames(name, clock_id, port_number, pdelay_log_interval)   # the same, for frames of every kind

Times, delays, variations and the offset are in 2^-16 ns. Everything the grandmaster sends goes through
``gm.rx.send``, which tests use as well for raw frames.
"""

import ipaddress
import json
import os
import random
import shutil
import subprocess
import tempfile
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
from cocotb.triggers import Event, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from .ptp import (
    DELAY_REQ, DELAY_RESP, FOLLOW_UP, LOG_INTERVAL_UNSPECIFIED, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU,
    PDELAY_TYPES, SYNC, TWO_STEP_FLAG, TYPE_NAMES, PtpMsg, Transport, decode, frame_for, port_id, split_port_id,
)
from .tod import BYTE_TIME_DEFAULT, SUBNS_BITS, Ts

CLOCK_PS = 3000
FIRST_EDGE_PS = 1500
BEAT_BYTES = 16
UNITS_PER_NS = 1 << SUBNS_BITS
UNITS_PER_CYCLE = 3 * UNITS_PER_NS
DEFAULT_GM_PORT = port_id(0x0011_22FF_FE33_4455, 1)
# a neighbour on the grandmaster's link that floods Pdelay_Req
FLOOD_PORT = port_id(0x0044_55FF_FE66_7788, 7)


def cycle_now():
    return int(get_sim_time("ps") - FIRST_EDGE_PS) // CLOCK_PS


async def until_cycle(clk, cycle):
    """Return right after rising edge `cycle`, or at once when it has passed, as a loop of RisingEdge would. A
    Timer covers the edges before the last, so that a long wait costs no Python per cycle."""
    lead = int(FIRST_EDGE_PS + cycle * CLOCK_PS - get_sim_time("ps")) - CLOCK_PS // 3
    if lead > 0:
        await Timer(lead, "ps")
    while cycle_now() < cycle:
        await RisingEdge(clk)


async def clock_cycles(clk, count):
    """ClockCycles(clk, count) without a Python wake-up per edge."""
    await until_cycle(clk, cycle_now() + count)


def wire_time(cycle, lane=0, byte_time=BYTE_TIME_DEFAULT):
    """Simulation time (2^-16 ns, a Fraction) at which lane `lane` of a beat in `cycle` crosses the wire."""
    start = Fraction(FIRST_EDGE_PS * UNITS_PER_NS, 1000) + cycle * UNITS_PER_CYCLE
    return start + Fraction(lane * byte_time, 1 << 8)


def _bits(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


# Timing receive stream


@dataclass
class RxFrame:
    """A frame queued on the timing receive stream. `build(cycle, lane)` gives its bytes when it starts, or
    `data` is fixed. After it is driven, `cycle`, `lane` and `data` say what went on the wire."""

    data: bytes | None = None
    build: object = None
    earliest: int = 0
    lane: int | None = None
    sideband: bool = True
    mac_err: bool = False
    label: str = ""
    after: tuple | None = None  # (frame, cycles): start no earlier than that many cycles after that frame started
    cycle: int | None = None
    last_cycle: int | None = None
    info: dict = field(default_factory=dict)

    @property
    def sent(self):
        return self.last_cycle is not None


class TimingRx:
    """MAC model of the timing receive stream: one beat per cycle, frames in queue order, the PCS sideband in the
    first beat's cycle. `gap` idle cycles separate frames (0 for back-to-back frames), and `holes` is the
    probability of an idle cycle inside a frame before each later beat. The MAC keeps sending through a reset of
    the block."""

    def __init__(self, dut, rng, gap=2, lanes=(0, 15)):
        self.dut = dut
        self.rng = rng
        self.gap = gap
        self.lanes = lanes
        self.holes = 0.0  # probability of an idle cycle before each beat after a frame's first
        self.queue = deque()
        self.sent = []
        self.current = None
        self.beats = []
        self.index = 0
        self.idle_after = 0
        self.quiet = True  # the idle values are on the stream
        self.wake = Event()
        for name in ("tim_rx_tvalid", "tim_rx_tdata", "tim_rx_tkeep", "tim_rx_tlast", "tim_rx_tuser",
                     "tim_sof_valid", "tim_sof_lane"):
            getattr(dut, name).value = 0

    def send(self, data=None, build=None, earliest=0, lane=None, sideband=True, mac_err=False, label=""):
        frame = RxFrame(None if data is None else bytes(data), build, earliest, lane, sideband, mac_err, label)
        self.queue.append(frame)
        self.wake.set()
        return frame

    def idle(self):
        return not self.queue and self.current is None

    def start(self):
        return cocotb.start_soon(self._run())

    @staticmethod
    def _due(frame, cycle):
        if frame.earliest > cycle:
            return False
        if frame.after is not None:
            anchor, delay = frame.after
            return anchor.cycle is not None and anchor.cycle + delay <= cycle
        return True

    def _start_cycle(self):
        """The first cycle in which the frame at the head of the queue may start, or None when it is not known."""
        frame = self.queue[0]
        if frame.after is None:
            return frame.earliest
        anchor, delay = frame.after
        return None if anchor.cycle is None else max(frame.earliest, anchor.cycle + delay)

    async def _sleep(self):
        """Between frames, wait until the cycle before the next one may start instead of waking on every edge. A
        test may clear the queue and send again meanwhile, so every send wakes us to look again."""
        while True:
            self.wake.clear()
            if not self.queue:
                await self.wake.wait()
                continue
            start = self._start_cycle()
            if start is None or start <= cycle_now() + 1:
                return
            lead = int(FIRST_EDGE_PS + start * CLOCK_PS - get_sim_time("ps")) - CLOCK_PS // 3
            await First(Timer(lead, "ps"), self.wake.wait())

    async def _run(self):
        dut = self.dut
        while True:
            if self.current is None and self.idle_after <= 0 and self.quiet:
                await self._sleep()
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            if self.current is None and self.queue and self.idle_after <= 0 and self._due(self.queue[0], cycle):
                frame = self.queue.popleft()
                if frame.lane is None:
                    frame.lane = self.rng.randint(*self.lanes)
                frame.cycle = cycle
                if frame.build is not None:
                    frame.data = bytes(frame.build(cycle, frame.lane))
                data = frame.data
                self.beats = [data[i:i + BEAT_BYTES] for i in range(0, len(data), BEAT_BYTES)] or [b""]
                self.index = 0
                self.current = frame
            self.idle_after -= 1
            if self.current is None:
                if not self.quiet:
                    dut.tim_rx_tvalid.value = 0
                    dut.tim_rx_tlast.value = 0
                    dut.tim_rx_tuser.value = 0
                    dut.tim_sof_valid.value = 0
                    self.quiet = True
                continue
            frame = self.current
            self.quiet = False
            if self.index > 0 and self.holes and self.rng.random() < self.holes:
                dut.tim_rx_tvalid.value = 0
                dut.tim_rx_tlast.value = 0
                dut.tim_rx_tuser.value = 0
                dut.tim_sof_valid.value = 0
                continue
            beat = self.beats[self.index]
            last = self.index == len(self.beats) - 1
            dut.tim_rx_tdata.value = int.from_bytes(beat.ljust(BEAT_BYTES, b"\0"), "little")
            dut.tim_rx_tkeep.value = (1 << len(beat)) - 1
            dut.tim_rx_tlast.value = int(last)
            dut.tim_rx_tuser.value = int(last and frame.mac_err)
            dut.tim_rx_tvalid.value = 1
            first = self.index == 0
            dut.tim_sof_valid.value = int(first and frame.sideband)
            dut.tim_sof_lane.value = frame.lane if first else 0
            self.index += 1
            if last:
                frame.last_cycle = cycle
                self.sent.append(frame)
                self.current = None
                self.idle_after = self.gap


# Timing transmit stream


@dataclass
class TxFrame:
    """A frame taken from the transmit stream."""

    data: bytes
    first_cycle: int
    last_cycle: int
    beat_cycles: list
    sideband_cycle: int | None = None
    lane: int | None = None
    tuser: int = 0
    problems: list = field(default_factory=list)


class TimingTx:
    """Sink of the timing transmit stream with the transmit PCS sideband.

    ``tx_backpressure`` is the probability that tready is low in a cycle. ``sideband_delay`` is a number of
    cycles, or a (low, high) range, from the cycle of the accepted first beat to the sideband pulse. A frame for
    which ``withhold(frame_index)`` is true gets no pulse. ``on_frame(frame)`` is called at the sideband (or at
    the last beat when withheld)."""

    def __init__(self, dut, rng, backpressure=0.0, sideband_delay=(1, 4), lanes=(0, 15)):
        self.dut = dut
        self.rng = rng
        self.backpressure = backpressure
        self.sideband_delay = sideband_delay
        self.lanes = lanes
        self.withhold = lambda index: False
        self.on_frame = None
        self.on_offer = None  # called with the cycle in which a frame's first beat is first offered
        self.in_reset = lambda cycle: False  # the block's reset in a cycle, set by the harness
        self.offering = False
        self.current = None
        self.frames = []
        self.protocol_errors = []
        self.ready_now = 1
        self.beats = []
        self.beat_cycles = []
        self.first_cycle = None
        self.pending_pulses = {}  # cycle -> (frame, lane)
        self.held = None  # (cycle, data, keep, last) of a beat offered and not taken
        self.wake = Event()
        dut.tim_tx_tready.value = 0
        dut.tim_tx_sof_valid.value = 0
        dut.tim_tx_sof_lane.value = 0

    def start(self):
        return cocotb.start_soon(self._run())

    def stray(self, cycle, lane=0):
        """A sideband pulse in `cycle` that belongs to no frame."""
        self.pending_pulses[cycle] = (None, lane)
        self.wake.set()

    def _delay(self):
        if isinstance(self.sideband_delay, int):
            return self.sideband_delay
        return self.rng.randint(*self.sideband_delay)

    def _quiet(self, valid, pulse):
        return valid == 0 and pulse is None and not (self.pending_pulses or self.beats or self.offering or self.held)

    async def _run(self):
        dut = self.dut
        # The harness raises tb_tim_tx_active whenever tvalid is not 0. While the stream is quiet the sink waits
        # for it instead of sampling every edge, and tready keeps its last value.
        active = getattr(dut, "tb_tim_tx_active", None)
        quiet = False
        while True:
            if quiet and active is not None:
                self.wake.clear()
                await First(RisingEdge(active), self.wake.wait())
            await RisingEdge(dut.clk)
            cycle = cycle_now() - 1  # values sampled now belong to this cycle
            valid = _bits(dut.tim_tx_tvalid)
            raw_valid = valid
            if self.in_reset(cycle):
                # a reset of the block cuts the frame in flight
                self.beats, self.beat_cycles, self.held, self.offering = [], [], None, False
                valid = 0
            if valid == 1 and not self.beats and not self.offering:
                self.offering = True
                if self.on_offer is not None:
                    self.on_offer(cycle)
            if valid == 1:
                data = _bits(dut.tim_tx_tdata)
                keep = _bits(dut.tim_tx_tkeep)
                last = _bits(dut.tim_tx_tlast)
                user = _bits(dut.tim_tx_tuser)
                if self.held is not None and (data, keep, last) != self.held[1:]:
                    self.protocol_errors.append(f"cycle {cycle}: beat changed while tready was low")
                if self.ready_now:
                    self.held = None
                    self._take(cycle, data, keep, last, user)
                else:
                    self.held = (cycle, data, keep, last)
            elif valid is None:
                self.protocol_errors.append(f"cycle {cycle}: tvalid is X")
            elif self.held is not None:
                self.protocol_errors.append(f"cycle {cycle}: tvalid dropped before the beat was taken")
                self.held = None
            # drive the cycle that starts now
            now = cycle + 1
            pulse = self.pending_pulses.pop(now, None)
            if pulse is not None and pulse[0] is None:
                dut.tim_tx_sof_valid.value = 1
                dut.tim_tx_sof_lane.value = pulse[1]
            elif pulse is not None:
                frame, lane = pulse
                frame.sideband_cycle = now
                frame.lane = lane
                dut.tim_tx_sof_valid.value = 1
                dut.tim_tx_sof_lane.value = lane
                if self.on_frame is not None and frame.last_cycle is not None:
                    self.on_frame(frame)
            else:
                dut.tim_tx_sof_valid.value = 0
                dut.tim_tx_sof_lane.value = 0
            self.ready_now = int(self.rng.random() >= self.backpressure)
            dut.tim_tx_tready.value = self.ready_now
            quiet = self._quiet(raw_valid, pulse)

    def _take(self, cycle, data, keep, last, user):
        if data is None or keep is None or last is None:
            self.protocol_errors.append(f"cycle {cycle}: X on the transmit stream")
            data, keep, last = data or 0, keep or 0, last or 0
        if not self.beats:
            self.first_cycle = cycle
            index = len(self.frames)
            self.current = TxFrame(b"", cycle, None, [])
            if not self.withhold(index):
                lane = self.rng.randint(*self.lanes)
                self.pending_pulses[cycle + max(1, self._delay())] = (self.current, lane)
        raw = data.to_bytes(BEAT_BYTES, "little")
        count = 0
        while count < BEAT_BYTES and keep >> count & 1:
            count += 1
        if keep != (1 << count) - 1:
            self.current.problems.append(f"cycle {cycle}: tkeep {keep:#06x} is not contiguous from lane 0")
        if not last and count != BEAT_BYTES:
            self.current.problems.append(f"cycle {cycle}: middle beat with tkeep {keep:#06x}")
        if user:
            self.current.tuser = 1
        self.beats.append(raw[:count])
        self.beat_cycles.append(cycle)
        if last:
            self.offering = False
            frame = self.current
            frame.data = b"".join(self.beats)
            frame.last_cycle = cycle
            frame.beat_cycles = list(self.beat_cycles)
            self.frames.append(frame)
            self.beats = []
            self.beat_cycles = []
            if frame.sideband_cycle is not None and self.on_frame is not None:
                self.on_frame(frame)
            elif frame.sideband_cycle is None and all(f is not frame for f, _ in self.pending_pulses.values()):
                if self.on_frame is not None:
                    self.on_frame(frame)


# The grandmaster


@dataclass
class SyncRecord:
    seq_id: int
    two_step: bool
    t1: int  # true t1 in 2^-16 ns (origin timestamp plus every correction)
    sync: RxFrame | None = None
    follow_up: RxFrame | None = None
    sync_msg: PtpMsg | None = None
    fu_msg: PtpMsg | None = None
    arrival: Fraction | None = None  # simulation time of the Sync's SFD at the slave

    @property
    def cycle(self):
        return None if self.sync is None else self.sync.cycle

    @property
    def lane(self):
        return None if self.sync is None else self.sync.lane


@dataclass
class DelayReqRecord:
    frame: TxFrame
    msg: PtpMsg | None
    t4: int | None = None  # master time of arrival, 2^-16 ns
    responses: list = field(default_factory=list)  # RxFrame of each Delay_Resp sent


@dataclass
class PeerFaults:
    """What goes wrong in the grandmaster's answer to one Pdelay_Req of the block. ``resp_changes`` and
    ``fup_changes`` set PtpMsg fields of the frames (``req_port``, ``domain``, ``src_port``, ``seq_id`` ...).
    ``second`` is (port identity, cycles after the first answer's last frame starts, two-step): a second, slow
    responder that answers the same request. ``two_step`` and ``turnaround`` (cycles from the request's transmit
    sideband to the earliest start of the Pdelay_Resp) override the grandmaster's settings."""

    drop_resp: bool = False
    drop_fup: bool = False
    duplicate_resp: bool = False
    duplicate_fup: bool = False
    resp_changes: dict = field(default_factory=dict)
    fup_changes: dict = field(default_factory=dict)
    second: tuple | None = None
    two_step: bool | None = None
    turnaround: int | None = None


@dataclass
class PeerAnswer:
    """One responder's answer as sent: its messages, frames, and t3 in master time."""

    port: int
    two_step: bool
    resp: PtpMsg | None = None
    fup: PtpMsg | None = None
    t3: int | None = None
    frames: list = field(default_factory=list)


@dataclass
class PdelayReqRecord:
    """A Pdelay_Req of the block and the answers it got. t2 is its master time of arrival."""

    frame: TxFrame
    msg: PtpMsg
    t2: int | None = None
    faults: PeerFaults | None = None
    sent: list = field(default_factory=list)  # PeerAnswer of each responder


@dataclass
class PeerReqRecord:
    """A Pdelay_Req of the grandmaster and the block's answer to it."""

    seq: int
    domain: int
    port: int
    correction: int
    answerable: bool = True
    resp_only: bool = False  # answered by a Pdelay_Resp with no Follow_Up
    frame: RxFrame | None = None
    msg: PtpMsg | None = None
    t1: int | None = None  # master time of departure
    arrival: Fraction | None = None
    delay_ms: int | None = None
    answers: list = field(default_factory=list)  # (TxFrame, PtpMsg) of the block
    turnaround: int | None = None
    link: float | None = None  # the link delay the grandmaster measures from the answer, 2^-16 ns
    checked: bool = False
    problems: list = field(default_factory=list)


class Grandmaster:
    """See the module docstring."""

    def __init__(self, dut, seed=1, freq_ppb=0.0, offset=0, delay_ms=500 << 16, delay_sm=500 << 16, var_ms=0,
                 var_sm=0, log_interval=-14, two_step=True, domain=0, port=DEFAULT_GM_PORT, transport=None,
                 byte_time=BYTE_TIME_DEFAULT, tx_latency=0, sideband_delay=(1, 4), tx_backpressure=0.0,
                 resp_delay=(40, 120), fu_delay=(20, 60), rx_gap=2, rx_lanes=(0, 15), correction_max=0,
                 peer_two_step=True, peer_corr_style="follow_up", peer_turnaround=(60, 200), peer_interval=4096,
                 peer_log_interval=-16, peer_req_correction=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.freq = Fraction(freq_ppb).limit_denominator(1 << 20) / 1_000_000_000
        self.offset = int(offset)
        self.delay_ms = int(delay_ms)
        self.delay_sm = int(delay_sm)
        self.var_ms = int(var_ms)
        self.var_sm = int(var_sm)
        self.log_interval = log_interval
        self.two_step = two_step
        self.domain = domain
        self.port = port
        self.transport = transport or Transport()
        self.byte_time = byte_time
        self.tx_latency = tx_latency
        self.resp_delay = resp_delay
        self.fu_delay = fu_delay
        self.correction_max = correction_max
        self.next_seq = self.rng.randrange(0, 1 << 16)
        self.rx = TimingRx(dut, self.rng, rx_gap, rx_lanes)
        self.tx = TimingTx(dut, self.rng, tx_backpressure, sideband_delay)
        self.tx.on_frame = self._on_tx_frame
        self.syncs = []
        self.dreqs = []
        self.resp_policy = None
        self.answer = True
        self.frame_listeners = []  # callables(TxFrame) after each transmitted frame is handled
        self._sync_task = None
        self.peer_two_step = peer_two_step
        self.peer_corr_style = peer_corr_style
        self.peer_turnaround = peer_turnaround
        self.peer_interval = peer_interval
        self.peer_log_interval = peer_log_interval
        self.peer_req_correction = peer_req_correction
        self.answer_pdelay = True
        self.pdelay_policy = None
        self.slave_stamp = None
        self.pdelay_reqs = []
        self.peer_reqs = []
        self.peer_problems = []
        self.peer_next_seq = self.rng.randrange(0, 1 << 16)
        self._pdelay_task = None

    # Time
    def master_time(self, sim_units):
        """Master time (2^-16 ns, an int) at simulation time `sim_units` (2^-16 ns, int or Fraction)."""
        value = Fraction(sim_units)
        return int(value + value * self.freq) + self.offset

    def master_time_at_cycle(self, cycle, lane=0):
        return self.master_time(wire_time(cycle, lane, self.byte_time))

    def master_ts_at_cycle(self, cycle, lane=0):
        return Ts.from_units(self.master_time_at_cycle(cycle, lane))

    def bus_error(self, bus_time, bus_cycle):
        """Slave minus master time (2^-16 ns) for a value `bus_time` (Ts) of the time bus seen on ``u_tod.o_tod``
        in `bus_cycle`. A unit registers the bus, so that value is the slave's time of the wire instant of cycle
        bus_cycle + 1 (lane 0), the same convention as a receive timestamp."""
        return bus_time.units() - self.master_time_at_cycle(bus_cycle + 1)

    def interval_cycles(self, log_interval=None):
        """Sync interval 2^L s in cycles of 3 ns."""
        level = self.log_interval if log_interval is None else log_interval
        return round((10**9 * 2.0**level) / 3)

    # Drivers
    def start(self):
        self.rx.start()
        self.tx.start()

    def start_syncs(self, count=None, first_cycle=None, **kwargs):
        """Send a Sync (and Follow_Up) every Sync interval from `first_cycle` (default: now)."""

        async def run():
            start = cycle_now() + 1 if first_cycle is None else first_cycle
            interval = self.interval_cycles()
            index = 0
            while count is None or index < count:
                self.sync_nowait(at_cycle=start + index * interval, **kwargs)
                index += 1
                await until_cycle(self.dut.clk, start + index * interval - 2)

        self._sync_task = cocotb.start_soon(run())
        return self._sync_task

    def stop_syncs(self):
        if self._sync_task is not None:
            self._sync_task.cancel()
            self._sync_task = None

    def _split(self, t1_units, msg_count):
        """Origin timestamp (whole ns) and corrections per message that add up to exactly `t1_units`."""
        extra = self.rng.randint(0, min(self.correction_max, max(0, t1_units))) if self.correction_max else 0
        body_ns = (t1_units - extra) >> SUBNS_BITS
        total = t1_units - (body_ns << SUBNS_BITS)
        if msg_count == 1:
            return body_ns, [total]
        first = self.rng.randint(0, total)
        return body_ns, [first, total - first]

    def sync_nowait(self, at_cycle=0, seq_id=None, two_step=None, domain=None, port=None, lane=None,
                    drop_sync=False, drop_fu=False, fu_seq_id=None, fu_port=None, fu_domain=None, fu_delay=None,
                    log_interval=None, transport=None, advance=True):
        """Queue one Sync, and its Follow_Up when two-step, with optional faults. Returns a SyncRecord whose t1
        is filled in when the Sync starts on the wire. `drop_sync` sends only the Follow_Up (the Sync is lost on
        the way, its t1 still formed at `at_cycle`), `drop_fu` only the Sync. The Follow_Up is queued right behind
        the Sync and starts `fu_delay` cycles (default a random number from the grandmaster's range) after it."""
        seq = self.next_seq if seq_id is None else seq_id
        if advance and seq_id is None:
            self.next_seq = (self.next_seq + 1) & 0xFFFF
        two = self.two_step if two_step is None else two_step
        dom = self.domain if domain is None else domain
        src = self.port if port is None else port
        level = self.log_interval if log_interval is None else log_interval
        carrier = self.transport if transport is None else transport
        record = SyncRecord(seq, two, None)
        self.syncs.append(record)

        def build_sync(cycle, lane_used):
            arrival = wire_time(cycle, lane_used, self.byte_time)
            delay = self.delay_ms + (self.rng.randint(0, self.var_ms) if self.var_ms else 0)
            t1 = self.master_time(arrival) - delay
            record.t1 = t1
            record.arrival = arrival
            body_ns, corrections = self._split(t1, 2 if two else 1)
            sec, ns = divmod(body_ns, 10**9)
            if two:
                rough = max(0, body_ns - self.rng.randint(0, 5000))
                msg = PtpMsg(SYNC, seq, dom, src, TWO_STEP_FLAG, corrections[0], level,
                             body_sec=rough // 10**9, body_ns=rough % 10**9)
                record.fu_msg = PtpMsg(FOLLOW_UP, seq if fu_seq_id is None else fu_seq_id,
                                       dom if fu_domain is None else fu_domain, src if fu_port is None else fu_port,
                                       0, corrections[1], level, body_sec=sec, body_ns=ns)
            else:
                msg = PtpMsg(SYNC, seq, dom, src, 0, corrections[0], level, body_sec=sec, body_ns=ns)
            record.sync_msg = msg
            return frame_for(msg, carrier)

        if drop_sync:
            ghost = RxFrame(build=build_sync)
            self._lost_sync(ghost, at_cycle, lane)
            anchor = ghost
        else:
            record.sync = self.rx.send(build=build_sync, earliest=at_cycle, lane=lane, label=f"Sync {seq}")
            anchor = record.sync
        if two and not drop_fu:
            delay = self.rng.randint(*self.fu_delay) if fu_delay is None else fu_delay
            if drop_sync:
                delay = max(delay, 2)
            record.follow_up = self.rx.send(build=lambda cycle, lane_used: frame_for(record.fu_msg, carrier),
                                            label=f"Follow_Up {seq}")
            record.follow_up.after = (anchor, delay)
        return record

    def _lost_sync(self, ghost, at_cycle, lane):
        async def run():
            await until_cycle(self.dut.clk, at_cycle)
            ghost.lane = 0 if lane is None else lane
            ghost.cycle = cycle_now()
            ghost.data = ghost.build(ghost.cycle, ghost.lane)

        cocotb.start_soon(run())

    async def sync(self, **kwargs):
        """One Sync (see sync_nowait), waiting until it and its Follow_Up are on the wire."""
        record = self.sync_nowait(at_cycle=kwargs.pop("at_cycle", cycle_now() + 1), **kwargs)
        while True:
            await RisingEdge(self.dut.clk)
            done = record.sync is None or record.sync.sent
            if record.two_step and not kwargs.get("drop_fu"):
                done = done and record.follow_up is not None and record.follow_up.sent
            if done and record.t1 is not None:
                return record

    # Delay_Req handling
    def departure(self, frame):
        """Simulation time at which a Delay_Req's SFD left the slave."""
        return wire_time(frame.sideband_cycle, frame.lane, self.byte_time) + self.tx_latency

    def t4_of(self, frame):
        delay = self.delay_sm + (self.rng.randint(0, self.var_sm) if self.var_sm else 0)
        return self.master_time(self.departure(frame)) + delay

    def _on_tx_frame(self, frame):
        try:
            msg = decode(_ptp_payload(frame.data))
        except ValueError:
            msg = None
        if msg is not None and msg.msg_type in PDELAY_TYPES:
            self._on_pdelay_frame(frame, msg)
            for listener in self.frame_listeners:
                listener(frame)
            return
        record = DelayReqRecord(frame, msg)
        self.dreqs.append(record)
        for listener in self.frame_listeners:
            listener(frame)
        if frame.sideband_cycle is None or msg is None or msg.msg_type != DELAY_REQ:
            return
        record.t4 = self.t4_of(frame)
        if self.resp_policy is not None:
            replies = self.resp_policy(record)
        elif self.answer:
            replies = [self.delay_resp(record)]
        else:
            replies = []
        at = frame.sideband_cycle + self.rng.randint(*self.resp_delay)
        for reply in replies:
            record.responses.append(self.rx.send(frame_for(reply, self.transport), earliest=at,
                                                 label=f"Delay_Resp {reply.seq_id}"))

    def check_delay_reqs(self, name, clock_id, port_number, domain=None):
        """Every frame taken from the transmit port, written to ``name.pcap`` beside the test results and decoded by
        tshark. Each must be a Delay_Req from our port identity in `domain` (default the grandmaster's) with the
        sequenceId the grandmaster read from it, and with good checksums. Raises AssertionError otherwise."""
        frames = [frame.data for frame in self.tx.frames]
        assert frames, "no frame was taken from the timing transmit port"
        domain = self.domain if domain is None else domain
        expected = []
        for data in frames:
            try:
                seq = decode(_ptp_payload(data)).seq_id
            except (ValueError, IndexError):
                seq = None
            expected.append(dict(seq=seq, domain=domain, clock=clock_id, port=port_number))
        problems = tshark_check(frames, expected, capture_path(name))
        assert not problems, f"{len(problems)} problems in the tshark decode of {len(frames)} frames; first: " + \
            " | ".join(problems[:12])
        return len(frames)

    def delay_resp(self, record, **changes):
        """The correct Delay_Resp for a Delay_Req record, with field `changes` applied."""
        t4 = record.t4
        residence = self.rng.randint(0, self.correction_max) if self.correction_max else 0
        body_ns = -((-(t4 + residence)) >> SUBNS_BITS)  # ceiling, so the correction is not negative
        correction = (body_ns << SUBNS_BITS) - t4
        fields = dict(seq_id=record.msg.seq_id, domain=self.domain, src_port=self.port, correction=correction,
                      log_interval=self.log_interval, body_sec=body_ns // 10**9, body_ns=body_ns % 10**9,
                      req_port=record.msg.src_port)
        fields.update(changes)
        return PtpMsg(DELAY_RESP, **fields)

    # Peer delay: answers to the block's Pdelay_Req
    def _on_pdelay_frame(self, frame, msg):
        if msg.msg_type == PDELAY_REQ:
            record = PdelayReqRecord(frame, msg)
            self.pdelay_reqs.append(record)
            if frame.sideband_cycle is None or not self.answer_pdelay:
                return
            record.t2 = self.t4_of(frame)
            faults = (self.pdelay_policy(record) if self.pdelay_policy is not None else None) or PeerFaults()
            record.faults = faults
            turnaround = self.rng.randint(*self.peer_turnaround) if faults.turnaround is None else faults.turnaround
            two_step = self.peer_two_step if faults.two_step is None else faults.two_step
            cocotb.start_soon(self._answer(record, frame.sideband_cycle + turnaround, self.port, two_step, faults))
            return
        # the newest request of that sequenceId, as a flood wraps the sequence
        for record in reversed(self.peer_reqs):
            if record.seq == msg.seq_id:
                record.answers.append((frame, msg))
                if msg.msg_type == PDELAY_RESP_FU:
                    self._check_answer(record)
                return
        self.peer_problems.append(f"{TYPE_NAMES[msg.msg_type]} {msg.seq_id} answers no Pdelay_Req of ours")

    async def _answer(self, record, at, port, two_step, faults, second=False):
        """Queue one answer (a Pdelay_Resp and, two-step, its Follow_Up) from `port`, the Pdelay_Resp starting no
        earlier than cycle `at`. The frames are queued only shortly before they are due, so that a late answer
        holds no Sync back."""
        req = record.msg
        transport = self.transport
        answer = PeerAnswer(port, two_step)
        record.sent.append(answer)
        drop_resp = faults.drop_resp and not second
        drop_fup = faults.drop_fup and not second

        def build_resp(cycle, lane):
            arrival = wire_time(cycle, lane, self.byte_time)
            delay = self.delay_ms + (self.rng.randint(0, self.var_ms) if self.var_ms else 0)
            t2 = record.t2
            t3 = self.master_time(arrival) - delay
            answer.t3 = t3
            answer.resp, answer.fup = self.peer_answer(req, t2, t3, port, two_step)
            if not second:
                for key, value in faults.resp_changes.items():
                    setattr(answer.resp, key, value)
                if answer.fup is not None:
                    for key, value in faults.fup_changes.items():
                        setattr(answer.fup, key, value)
            return frame_for(answer.resp, transport)

        await until_cycle(self.dut.clk, max(at - 1, cycle_now()))
        if drop_resp:
            ghost = RxFrame(build=build_resp)
            ghost.cycle, ghost.lane = at, 0
            ghost.data = build_resp(at, 0)
            resp = ghost
        else:
            resp = self.rx.send(build=build_resp, earliest=at, label=f"Pdelay_Resp {req.seq_id}")
            answer.frames.append(resp)
            if faults.duplicate_resp and not second:
                copy = self.rx.send(build=lambda cycle, lane: frame_for(answer.resp, transport),
                                    label=f"Pdelay_Resp {req.seq_id} again")
                answer.frames.append(copy)
        last = resp
        if two_step and not drop_fup:
            while resp.cycle is None:
                await RisingEdge(self.dut.clk)
            await until_cycle(self.dut.clk, resp.cycle + self.rng.randint(*self.fu_delay) - 1)
            last = self.rx.send(build=lambda cycle, lane: frame_for(answer.fup, transport),
                                label=f"Pdelay_Resp_Follow_Up {req.seq_id}")
            answer.frames.append(last)
            if faults.duplicate_fup and not second:
                answer.frames.append(self.rx.send(build=lambda cycle, lane: frame_for(answer.fup, transport),
                                                  label=f"Pdelay_Resp_Follow_Up {req.seq_id} again"))
        if faults.second is not None and not second:
            other, after, other_two_step = faults.second
            while last.cycle is None:
                await RisingEdge(self.dut.clk)
            await self._answer(record, last.cycle + after, other, other_two_step, faults, second=True)

    def peer_answer(self, req, t2, t3, port, two_step):
        """The Pdelay_Resp and Follow_Up (None when one-step) that answer the Pdelay_Req `req` from `port` with
        t2 and t3 in master time."""
        if not two_step:
            resp = PtpMsg(PDELAY_RESP, req.seq_id, self.domain, port, 0, req.correction + t3 - t2, 0x7F,
                          req_port=req.src_port)
            return resp, None
        fraction2, fraction3 = t2 & 0xFFFF, t3 & 0xFFFF
        if self.peer_corr_style == "split":
            c1, c2 = req.correction - fraction2, fraction3
        else:
            c1, c2 = 0, req.correction + fraction3 - fraction2
        body2, body3 = t2 >> SUBNS_BITS, t3 >> SUBNS_BITS
        resp = PtpMsg(PDELAY_RESP, req.seq_id, self.domain, port, TWO_STEP_FLAG, c1, 0x7F, body_sec=body2 // 10**9,
                      body_ns=body2 % 10**9, req_port=req.src_port)
        fup = PtpMsg(PDELAY_RESP_FU, req.seq_id, self.domain, port, 0, c2, 0x7F, body_sec=body3 // 10**9,
                     body_ns=body3 % 10**9, req_port=req.src_port)
        return resp, fup

    # Peer delay: the grandmaster's own Pdelay_Req
    def start_pdelay(self, count=None, first_cycle=None, **kwargs):
        """Send a Pdelay_Req every ``peer_interval`` cycles from `first_cycle` (default: now)."""

        async def run():
            start = cycle_now() + 1 if first_cycle is None else first_cycle
            index = 0
            while count is None or index < count:
                self.pdelay_req_nowait(at_cycle=start + index * self.peer_interval, **kwargs)
                index += 1
                await until_cycle(self.dut.clk, start + index * self.peer_interval - 2)

        self._pdelay_task = cocotb.start_soon(run())
        return self._pdelay_task

    def stop_pdelay(self):
        if self._pdelay_task is not None:
            self._pdelay_task.cancel()
            self._pdelay_task = None

    def flood_pdelay(self, port, spacing, first_cycle=None, until=None):
        """A neighbour at `port` sends a Pdelay_Req every `spacing` cycles from `first_cycle` (default: now) until
        cycle `until` (default: until the task is cancelled), each as soon after as the frames queued before it
        leave room. Returns the task."""

        async def run():
            at = cycle_now() + 1 if first_cycle is None else first_cycle
            while until is None or at < until:
                record = self.pdelay_req_nowait(at_cycle=at, port=port)
                while record.frame.cycle is None:
                    await RisingEdge(self.dut.clk)
                at = max(at + spacing, record.frame.cycle + spacing)

        return cocotb.start_soon(run())

    def pdelay_req_nowait(self, at_cycle=0, seq_id=None, domain=None, port=None, correction=None, sideband=True,
                          lane=None):
        """Queue one Pdelay_Req of the grandmaster. Returns its PeerReqRecord, whose t1 is filled in when the
        frame starts. A request from a foreign domain or from the block's own identity, or without the receive
        sideband, should get no answer, which check_peer_answers() then expects."""
        seq = self.peer_next_seq if seq_id is None else seq_id
        if seq_id is None:
            self.peer_next_seq = (self.peer_next_seq + 1) & 0xFFFF
        record = PeerReqRecord(seq, self.domain if domain is None else domain, self.port if port is None else port,
                               self.peer_req_correction if correction is None else correction)
        record.answerable = sideband and record.domain == self.domain
        self.peer_reqs.append(record)

        def build(cycle, lane_used):
            arrival = wire_time(cycle, lane_used, self.byte_time)
            delay = self.delay_ms + (self.rng.randint(0, self.var_ms) if self.var_ms else 0)
            record.arrival = arrival
            record.delay_ms = delay
            record.t1 = self.master_time(arrival) - delay
            body = record.t1 >> SUBNS_BITS
            record.msg = PtpMsg(PDELAY_REQ, seq, record.domain, record.port, 0, record.correction,
                                self.peer_log_interval, body_sec=body // 10**9, body_ns=body % 10**9)
            return frame_for(record.msg, self.transport)

        record.frame = self.rx.send(build=build, earliest=at_cycle, lane=lane, label=f"Pdelay_Req {seq}")
        record.frame.sideband = sideband
        return record

    def _check_answer(self, record):
        """Check the block's answer to one of our Pdelay_Req: the fields, the Follow_Up against its Pdelay_Resp,
        and the turnaround under both readings of the corrections."""
        problems = record.problems
        where = f"answer to our Pdelay_Req {record.seq}"
        resps = [(frame, msg) for frame, msg in record.answers if msg.msg_type == PDELAY_RESP]
        fups = [(frame, msg) for frame, msg in record.answers if msg.msg_type == PDELAY_RESP_FU]
        if len(resps) != 1 or len(fups) > 1 or (fups and record.answers[0][1].msg_type != PDELAY_RESP):
            problems.append(f"{where}: frames {[TYPE_NAMES[msg.msg_type] for _, msg in record.answers]}")
            return
        if not fups:
            return
        (resp_frame, resp), (fup_frame, fup) = resps[0], fups[0]
        for name, msg in (("Pdelay_Resp", resp), ("Pdelay_Resp_Follow_Up", fup)):
            if (msg.domain, msg.req_port, msg.length) != (record.domain, record.port, 54):
                problems.append(f"{where}: {name} domain {msg.domain}, requestingPortIdentity {msg.req_port:#x}, "
                                f"messageLength {msg.length}")
        if not resp.two_step or fup.two_step:
            problems.append(f"{where}: twoStepFlag {resp.two_step} in the Pdelay_Resp, {fup.two_step} in the "
                            "Follow_Up")
        if resp.correction != 0:
            problems.append(f"{where}: Pdelay_Resp correction {resp.correction}, expected 0")
        if fup.src_port != resp.src_port or _addresses(fup_frame.data) != _addresses(resp_frame.data):
            problems.append(f"{where}: the Follow_Up's identity or addresses differ from its Pdelay_Resp's")
        if resp_frame.sideband_cycle is None:
            problems.append(f"{where}: the Pdelay_Resp got no transmit sideband, yet a Follow_Up came")
            return
        reading_1588 = _body_units(fup) - _body_units(resp) + resp.correction + fup.correction - record.correction
        reading_as = _body_units(fup) - _body_units(resp) + fup.correction - resp.correction - record.correction
        record.turnaround = reading_1588
        if reading_1588 != reading_as:
            problems.append(f"{where}: turnaround {reading_1588} (1588) and {reading_as} (802.1AS) differ")
        departure = self.departure(resp_frame)
        # the block's clock runs within 100 ppm of the simulation's
        rate_term = float(departure - record.arrival) * 1e-4
        if self.slave_stamp is not None:
            t2 = self.slave_stamp("rx", record.frame.cycle, record.frame.lane)
            t3 = self.slave_stamp("tx", resp_frame.sideband_cycle, resp_frame.lane)
            whole = (t2 >> SUBNS_BITS << SUBNS_BITS, t3 >> SUBNS_BITS << SUBNS_BITS)
            if (_body_units(resp), _body_units(fup)) != whole:
                problems.append(f"{where}: bodies {Ts.from_units(_body_units(resp))} and "
                                f"{Ts.from_units(_body_units(fup))}, block times {Ts.from_units(t2)} and "
                                f"{Ts.from_units(t3)}")
            if reading_1588 != t3 - t2:
                problems.append(f"{where}: turnaround {reading_1588}, block time {t3 - t2}")
            # the servo may slew the block's clock far faster, and the link delay takes half the rate difference
            # times the turnaround, which the block's own times give
            rate_term = abs((t3 - t2) - (self.master_time(departure) - self.master_time(record.arrival))) / 2
        else:
            true = float(departure - record.arrival)
            if abs(reading_1588 - true) > UNITS_PER_NS + true * 1e-4:
                problems.append(f"{where}: turnaround {reading_1588 / UNITS_PER_NS:.3f} ns, "
                                f"{true / UNITS_PER_NS:.3f} ns on the wire")
        delay_sm = self.delay_sm + (self.rng.randint(0, self.var_sm) if self.var_sm else 0)
        t4 = self.master_time(departure) + delay_sm
        record.link = ((t4 - record.t1) - reading_1588) / 2
        expected = (record.delay_ms + delay_sm) / 2
        if abs(record.link - expected) > UNITS_PER_NS + rate_term:
            problems.append(f"{where}: link delay {record.link / UNITS_PER_NS:.3f} ns, the link's "
                            f"{expected / UNITS_PER_NS:.3f} ns")
        record.checked = True

    def check_peer_answers(self, settle_cycles=0):
        """Every Pdelay_Req of the grandmaster that the block should answer has exactly one checked answer, and
        the others none. Requests sent within the last `settle_cycles` cycles are left out. Returns the problems."""
        problems = list(self.peer_problems)
        horizon = cycle_now() - settle_cycles if settle_cycles else None
        for record in self.peer_reqs:
            problems += record.problems
            if record.frame.cycle is None or (horizon is not None and record.frame.cycle > horizon):
                continue
            kinds = [TYPE_NAMES[msg.msg_type] for _, msg in record.answers]
            if record.answerable and record.resp_only:
                if kinds != [TYPE_NAMES[PDELAY_RESP]]:
                    problems.append(f"our Pdelay_Req {record.seq} should get a Pdelay_Resp alone, got {kinds}")
            elif record.answerable and not record.checked:
                problems.append(f"our Pdelay_Req {record.seq} got no complete answer: {kinds}")
            elif not record.answerable and record.answers:
                problems.append(f"our Pdelay_Req {record.seq} should get no answer, got {len(record.answers)} frames")
        return problems

    def check_frames(self, name, clock_id, port_number, pdelay_log_interval, domain=None, answers=None):
        """Every frame taken from the transmit port through tshark, as check_delay_reqs does, with each kind's
        fields: a Pdelay_Req with `pdelay_log_interval`, an answer with the requestingPortIdentity it carries and
        its correction. `answers` (kind, tx_answer fields) in the order of the answer frames, as the peer delay
        model asked for them, adds the expected sequenceId, identity, timestamp and correction of each. Returns the
        count of frames by kind."""
        frames = [frame.data for frame in self.tx.frames]
        assert frames, "no frame was taken from the timing transmit port"
        domain = self.domain if domain is None else domain
        expected = []
        kinds = {}
        pending = list(answers or [])
        for data in frames:
            try:
                msg = decode(_ptp_payload(data))
            except (ValueError, IndexError):
                msg = None
            exp = dict(seq=None if msg is None else msg.seq_id, domain=domain, clock=clock_id, port=port_number)
            kind = DELAY_REQ if msg is None else msg.msg_type
            exp["msg_type"] = kind
            kinds[kind] = kinds.get(kind, 0) + 1
            if kind == PDELAY_REQ:
                exp.update(log_interval=pdelay_log_interval, correction=0, two_step=0)
            elif kind in (PDELAY_RESP, PDELAY_RESP_FU):
                exp.update(req_port=msg.req_port, correction=msg.correction,
                           two_step=int(kind == PDELAY_RESP))
                if answers is not None:
                    fields = pending.pop(0)[1] if pending else None
                    if fields is None:
                        exp["seq"] = -1
                    else:
                        stamp = ("receipt" if kind == PDELAY_RESP else "response")
                        exp.update(seq=fields["seq_id"], req_port=fields["req_port"],
                                   correction=fields["correction"], **{f"{stamp}_sec": fields["body_sec"],
                                                                       f"{stamp}_ns": fields["body_ns"]})
            expected.append(exp)
        problems = tshark_check(frames, expected, capture_path(name))
        if pending:
            problems.append(f"{len(pending)} answers the model asked for were never sent")
        assert not problems, f"{len(problems)} problems in the tshark decode of {len(frames)} frames; first: " + \
            " | ".join(problems[:12])
        return kinds



def _body_units(msg):
    return (msg.body_sec * 10**9 + msg.body_ns) << SUBNS_BITS


def _addresses(data):
    """The MAC addresses, tags and IP addresses of a frame built by the transmitter."""
    offset = 12
    while int.from_bytes(data[offset:offset + 2], "big") in (0x8100, 0x88A8):
        offset += 4
    ethertype = int.from_bytes(data[offset:offset + 2], "big")
    head = data[:offset + 2]
    if ethertype == 0x0800:
        return head + data[offset + 14:offset + 22]
    if ethertype == 0x86DD:
        return head + data[offset + 10:offset + 42]
    return head


def _ptp_payload(data):
    """The PTP message inside a frame built by the transmitter (L2, IPv4 or IPv6, with up to two tags)."""
    offset = 12
    ethertype = int.from_bytes(data[offset:offset + 2], "big")
    while ethertype in (0x8100, 0x88A8):
        offset += 4
        ethertype = int.from_bytes(data[offset:offset + 2], "big")
    offset += 2
    if ethertype == 0x88F7:
        return data[offset:]
    if ethertype == 0x0800:
        ihl = data[offset] & 0xF
        return data[offset + 4 * ihl + 8:]
    if ethertype == 0x86DD:
        return data[offset + 48:]
    raise ValueError(f"ethertype {ethertype:#06x}")


# tshark decode of the transmitted frames


def capture_path(name):
    """``name.pcap`` in the folder of the test results."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(os.path.abspath(results)) if results else tempfile.gettempdir()
    return os.path.join(folder, f"{name}.pcap")


def _flatten(tree, out=None):
    """Every field of a tshark JSON layer, nested trees included, by name."""
    out = {} if out is None else out
    for key, value in tree.items():
        if isinstance(value, dict):
            _flatten(value, out)
        elif isinstance(value, str):
            out.setdefault(key, value)
    return out


def _malformed(tree):
    """True when tshark marked any part of the packet malformed."""
    for key, value in tree.items():
        if key.startswith("_ws.malformed") or (isinstance(value, dict) and _malformed(value)):
            return True
    return False


# Fields that an expectation may add to the ones every Delay_Req is checked on: (layer, tshark field, scale). The
# scale takes tshark's value to the expectation's unit, because tshark gives the correction's fraction in ns.
OPTIONAL_FIELDS = {
    "flags": ("ptp", "ptp.v2.flags", 1),
    "correction_ns": ("ptp", "ptp.v2.correction.ns", 1),
    "correction_subns": ("ptp", "ptp.v2.correction.subns", UNITS_PER_NS),
    "origin_sec": ("ptp", "ptp.v2.sdr.origintimestamp.seconds", 1),
    "origin_ns": ("ptp", "ptp.v2.sdr.origintimestamp.nanoseconds", 1),
    "vlan_id": ("vlan", "vlan.id", 1),
    "vlan_pcp": ("vlan", "vlan.priority", 1),
    "vlan_dei": ("vlan", "vlan.dei", 1),
    "dst_mac": ("eth", "eth.dst", 1),
    "src_mac": ("eth", "eth.src", 1),
    "ip_dscp": ("ip", "ip.dsfield.dscp", 1),
    "ip_ttl": ("ip", "ip.ttl", 1),
    "ip_src": ("ip", "ip.src", 1),
    "ip_dst": ("ip", "ip.dst", 1),
    "ip6_dscp": ("ipv6", "ipv6.tclass.dscp", 1),
    "ip6_hop_limit": ("ipv6", "ipv6.hlim", 1),
    "ip6_src": ("ipv6", "ipv6.src", 1),
    "ip6_dst": ("ipv6", "ipv6.dst", 1),
    "udp_sport": ("udp", "udp.srcport", 1),
    "udp_dport": ("udp", "udp.dstport", 1),
    "udp_checksum": ("udp", "udp.checksum", 1),
    "two_step": ("ptp", "ptp.v2.flags.twostep", 1),
    "pdreq_origin_sec": ("ptp", "ptp.v2.pdrq.origintimestamp.seconds", 1),
    "pdreq_origin_ns": ("ptp", "ptp.v2.pdrq.origintimestamp.nanoseconds", 1),
    "receipt_sec": ("ptp", "ptp.v2.pdrs.requestreceipttimestamp.seconds", 1),
    "receipt_ns": ("ptp", "ptp.v2.pdrs.requestreceipttimestamp.nanoseconds", 1),
    "response_sec": ("ptp", "ptp.v2.pdfu.responseorigintimestamp.seconds", 1),
    "response_ns": ("ptp", "ptp.v2.pdfu.responseorigintimestamp.nanoseconds", 1),
}
# The requestingPortIdentity of the two answer kinds, under the names of the expectation
REQ_PORT_FIELDS = {
    PDELAY_RESP: ("ptp.v2.pdrs.requestingportidentity", "ptp.v2.pdrs.requestingsourceportid"),
    PDELAY_RESP_FU: ("ptp.v2.pdfu.requestingportidentity", "ptp.v2.pdfu.requestingsourceportid"),
}
# messageLength and controlField of each kind the block sends
KIND_FIELDS = {DELAY_REQ: (44, 1), PDELAY_REQ: (54, 5), PDELAY_RESP: (54, 5), PDELAY_RESP_FU: (54, 5)}


def _number(text):
    """A tshark field value as a number, or None when it is not one. MAC, IPv4 and IPv6 addresses are taken as
    the number whose bytes they list."""
    try:
        return int(text, 0)
    except ValueError:
        pass
    parts = text.split(":")
    if len(parts) == 6 and all(len(part) == 2 for part in parts):
        return int("".join(parts), 16)
    try:
        return int(ipaddress.ip_address(text))
    except ValueError:
        pass
    try:
        return Fraction(text)
    except ValueError:
        return None


# IP and UDP layers of each transport, for an expectation that names one
TRANSPORT_LAYERS = {"L2": [], "IPv4": ["ip", "udp"], "IPv6": ["ipv6", "udp"]}


def _correction(fields):
    """correctionField in 2^-16 ns from tshark's whole ns and fraction of a ns, or None."""
    whole, fraction = fields.get("ptp.v2.correction.ns"), fields.get("ptp.v2.correction.subns")
    if whole is None or fraction is None:
        return None
    try:
        return (int(whole) << SUBNS_BITS) + round(Fraction(fraction) * UNITS_PER_NS)
    except ValueError:
        return None


def tshark_check(frames, expected, path):
    """Write `frames` to the capture `path` and decode each with tshark's PTP dissector, comparing its fields with
    `expected` (a dict per frame with seq, domain, clock and port, and optionally the transport and any of
    OPTIONAL_FIELDS) and checking the IPv4 and UDP checksums. A frame is taken as a Delay_Req unless its
    expectation gives msg_type (Pdelay_Req, Pdelay_Resp or Pdelay_Resp_Follow_Up). log_interval (0x7F unless
    given) is checked in every kind, req_port (80 bits) in the answers, and correction (2^-16 ns, whole) wherever
    given. Returns a list of problems. A missing tshark, a failed run, an undecoded or malformed frame and a
    missing or unparsed field are problems."""
    tshark = shutil.which("tshark")
    if tshark is None:
        return ["tshark is not installed, so the transmitted frames could not be decoded"]
    from scapy.layers.l2 import Ether
    from scapy.utils import wrpcap

    problems = []
    if len(expected) != len(frames):
        problems.append(f"{len(expected)} expectations for {len(frames)} frames")
    wrpcap(path, [Ether(data) for data in frames])
    run = subprocess.run([tshark, "-r", path, "-o", "ip.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE",
                          "-T", "json"], capture_output=True, text=True, timeout=120)
    if run.returncode != 0:
        return problems + [f"tshark failed ({run.returncode}): {run.stderr.strip()[:300]}"]
    try:
        packets = json.loads(run.stdout)
    except json.JSONDecodeError as error:
        return problems + [f"tshark output is not JSON: {error}"]
    if len(packets) != len(frames):
        problems.append(f"tshark decoded {len(packets)} packets of {len(frames)}")
    for index, (packet, exp) in enumerate(zip(packets, expected)):
        layers = packet.get("_source", {}).get("layers", {})
        msg_type = exp.get("msg_type", DELAY_REQ)
        where = f"{TYPE_NAMES.get(msg_type, msg_type)} {index} (seq {exp['seq']})"
        if _malformed(layers):
            problems.append(f"{where}: tshark marked the frame malformed")
        if "ptp" not in layers:
            problems.append(f"{where}: tshark found no PTP layer (layers {list(layers)})")
            continue
        fields = {"ptp": _flatten(layers["ptp"])}
        if msg_type not in KIND_FIELDS:
            problems.append(f"{where}: no checks for message type {msg_type}")
            continue
        length, control = KIND_FIELDS[msg_type]
        want = {
            "ptp.v2.messagetype": msg_type, "ptp.v2.versionptp": 2, "ptp.v2.messagelength": length,
            "ptp.v2.domainnumber": exp["domain"], "ptp.v2.sequenceid": exp["seq"],
            "ptp.v2.clockidentity": exp["clock"], "ptp.v2.sourceportid": exp["port"], "ptp.v2.controlfield": control,
            "ptp.v2.logmessageperiod": exp.get("log_interval", LOG_INTERVAL_UNSPECIFIED),
        }
        if "req_port" in exp:
            if msg_type in REQ_PORT_FIELDS:
                clock_field, number_field = REQ_PORT_FIELDS[msg_type]
                want[clock_field], want[number_field] = split_port_id(exp["req_port"])
            else:
                problems.append(f"{where}: a {TYPE_NAMES.get(msg_type)} has no requestingPortIdentity")
        checks = [("ptp", name, 1, value) for name, value in want.items()]
        unknown = set(exp) - {"seq", "domain", "clock", "port", "transport", "msg_type", "log_interval",
                              "req_port", "correction"} - set(OPTIONAL_FIELDS)
        if unknown:
            problems.append(f"{where}: no tshark field for the expectation {sorted(unknown)}")
        for key, (layer, name, scale) in OPTIONAL_FIELDS.items():
            if key in exp:
                checks.append((layer, name, scale, exp[key]))
        for layer, name, scale, value in checks:
            if layer not in fields:
                fields[layer] = _flatten(layers[layer]) if layer in layers else {}
            seen = fields[layer].get(name)
            number = None if seen is None else _number(seen)
            if seen is None:
                problems.append(f"{where}: tshark gave no {name}")
            elif number is None:
                problems.append(f"{where}: tshark gave {name} as {seen!r}, not a number")
            elif number * scale != value:
                problems.append(f"{where}: {name} is {seen}, expected {value}")
        if "correction" in exp:
            seen = _correction(fields["ptp"])
            if seen is None:
                problems.append(f"{where}: tshark gave no correctionField as a number")
            elif seen != exp["correction"]:
                problems.append(f"{where}: correctionField is {seen} units, expected {exp['correction']}")
        if "transport" in exp:
            carried = sorted(name for name in ("ip", "ipv6", "udp") if name in layers)
            if carried != TRANSPORT_LAYERS[exp["transport"]]:
                problems.append(f"{where}: layers {carried} for {exp['transport']}")
        if "ip" in layers:
            status = _flatten(layers["ip"]).get("ip.checksum.status")
            if status != "1":
                problems.append(f"{where}: IPv4 header checksum status {status}")
        if "udp" in layers:
            status = _flatten(layers["udp"]).get("udp.checksum.status")
            good = ("1",) if "ipv6" in layers else ("1", "3")
            if status not in good:
                problems.append(f"{where}: UDP checksum status {status}")
    return problems
