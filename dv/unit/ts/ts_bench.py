"""Cycle-level bench for the stamp path harness: drivers, feed handler and scoreboard around ts_model."""

import random

from cocotb.triggers import FallingEdge, ReadOnly

from ts_model import (
    INFO_FIELDS,
    NS_PER_SEC,
    RX_STS_FIELDS,
    SMSG_FIELDS,
    STAMP_FIELDS,
    STAMP_STS_FIELDS,
    SUBNS,
    RouterModel,
    RxPortModel,
    StampLaneModel,
    decode,
    int_to_ts,
    layout_width,
    split_vector,
    ts_to_int,
)

N_PORTS = 5
N_LANES = 4
N_FEEDS = 2
BYTE_TIME_DEFAULT = 5_368_709
CYCLE_IVAL = 3 * SUBNS
# Cycles from a byte time or latency input to the first beat or acceptance that uses it
RX_CONFIG_LAG = 4
STAMP_CONFIG_LAG = 2

INFO_W = layout_width(INFO_FIELDS)
STAMP_W = layout_width(STAMP_FIELDS)
SMSG_W = layout_width(SMSG_FIELDS)
RX_STS_W = layout_width(RX_STS_FIELDS)
STAMP_STS_W = layout_width(STAMP_STS_FIELDS)


def pack(values, width):
    """Pack per-index values into one vector, index 0 in the low bits."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


class Watchdog(Exception):
    pass


class PortDriver:
    """MAC receive stream and PCS sideband of one port."""

    def __init__(self, rng):
        self.rng = rng
        self.frames = []
        self.beats_left = 0
        self.frame = None
        self.gap = 0
        self.stray_at = set()
        self.bubble_rate = 0.0

    def add_frame(self, beats=1, sideband=True, lane=0, mac_err=False, gap=0):
        self.frames.append(dict(beats=beats, sideband=sideband, lane=lane, mac_err=mac_err, gap=gap))

    def idle(self):
        return not self.frames and self.frame is None

    def beat(self, cycle):
        """(tvalid, tlast, tuser, sof_valid, sof_lane) for this cycle."""
        stray = cycle in self.stray_at
        if self.frame is None:
            if self.gap > 0 or not self.frames:
                self.gap = max(0, self.gap - 1)
                return (0, 0, 0, int(stray), self.rng.randrange(16))
            self.frame = self.frames.pop(0)
            self.beats_left = self.frame["beats"]
            self.first = True
        if not self.first and self.rng.random() < self.bubble_rate:
            return (0, 0, 0, int(stray), self.rng.randrange(16))
        frame = self.frame
        last = self.beats_left == 1
        sof = self.first and frame["sideband"]
        # The lane field carries junk whenever the pulse is absent
        lane = frame["lane"] if sof else self.rng.randrange(16)
        result = (1, int(last), int(last and frame["mac_err"]), int(sof or stray), lane)
        self.first = False
        self.beats_left -= 1
        if last:
            self.gap = frame["gap"]
            self.frame = None
        return result


class FeedHandler:
    """Decode events of one lane, in order, each held until accepted."""

    def __init__(self, rng, lane):
        self.rng = rng
        self.lane = lane
        self.queue = []
        self.current = None

    def add(self, tag, end_off, feed, seq, winner, earliest):
        self.queue.append(dict(tag=tag, end_off=end_off, feed=feed, seq=seq, winner=winner,
                               earliest=earliest))

    def present(self, cycle):
        if self.current is None and self.queue and self.queue[0]["earliest"] <= cycle:
            self.current = self.queue.pop(0)
        return self.current

    def accepted(self):
        self.current = None

    def flush(self):
        self.queue = []
        self.current = None

    def idle(self):
        return self.current is None and not self.queue


class StampBench:
    def __init__(self, dut, seed, max_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.rst_n = 0
        self.tod = int_to_ts(ts_to_int((1_000_000, NS_PER_SEC - 20_000, 0)))
        self.tod_epoch = 0
        self.tod_step = CYCLE_IVAL
        self.prev_tod = self.tod
        self.prev_epoch = 0
        self.byte_time = BYTE_TIME_DEFAULT
        self.config_history = []
        self.rst_history = []
        self.rx_latency = [0] * N_PORTS
        self.line_sel = 0b1010
        self.out_ready = [1, 1]
        self.out_ready_rate = 1.0
        self.ports = [PortDriver(self.rng) for _ in range(N_PORTS)]
        self.handlers = [FeedHandler(self.rng, lane) for lane in range(N_LANES)]
        self.rx_models = [RxPortModel(feed=port < N_LANES) for port in range(N_PORTS)]
        self.lane_models = [StampLaneModel() for _ in range(N_LANES)]
        self.router = RouterModel(N_LANES, N_FEEDS)
        self.on_tag = None
        self.seq = 0
        self.expected = {}
        self.delivered = {}
        self.lane_order = {}
        self.stats = dict(stamps=0, flagged=0, stale=0, sof_bad=0, epoch=0, lat_valid=0, full=0,
                          not_ready=0, out=0)
        self.last_written = {}
        self.reset_losses = 0
        self.stamps = {}
        self.accept_cycle = {}
        self.feed_of = {}

    # Drive helpers

    def write(self, name, value):
        if self.last_written.get(name) != value:
            getattr(self.dut, name).value = value
            self.last_written[name] = value

    def next_seq(self):
        self.seq = (self.seq + 1) & 0xFFFFFFFF
        return self.seq

    def step_time(self, amount):
        """Commanded step: move the bus by amount (2^-16 ns) and bump the epoch."""
        self.tod = int_to_ts(ts_to_int(self.tod) + amount)
        self.tod_epoch = (self.tod_epoch + 1) % 16

    # One clock cycle

    async def tick(self):
        if self.cycle >= self.max_cycles:
            raise Watchdog(f"cycle watchdog expired at {self.cycle}")
        dut = self.dut
        cycle = self.cycle
        await FallingEdge(dut.clk)

        # Inputs of this cycle
        beats = [port.beat(cycle) for port in self.ports]
        events = [handler.present(cycle) for handler in self.handlers]
        if self.out_ready_rate < 1.0:
            self.out_ready = [int(self.rng.random() < self.out_ready_rate) for _ in range(N_FEEDS)]
        self.write("rst_n", self.rst_n)
        self.write("tod_sec", self.tod[0])
        self.write("tod_ns", self.tod[1])
        self.write("tod_subns", self.tod[2])
        self.write("tod_epoch", self.tod_epoch)
        self.write("byte_time", self.byte_time)
        self.write("rx_latency", pack(self.rx_latency, 32))
        self.write("line_sel", self.line_sel)
        self.write("rx_tvalid", pack([b[0] for b in beats], 1))
        self.write("rx_tlast", pack([b[1] for b in beats], 1))
        self.write("rx_tuser", pack([b[2] for b in beats], 1))
        self.write("sof_valid", pack([b[3] for b in beats], 1))
        self.write("sof_lane", pack([b[4] for b in beats], 4))
        self.write("evt_valid", pack([e is not None for e in events], 1))
        self.write("evt_tag", pack([e["tag"] if e else 0 for e in events], 16))
        self.write("evt_end_off", pack([e["end_off"] if e else 0 for e in events], 14))
        self.write("evt_feed", pack([e["feed"] if e else 0 for e in events], 1))
        self.write("evt_seq", pack([e["seq"] if e else 0 for e in events], 32))
        self.write("evt_winner", pack([e["winner"] if e else 0 for e in events], 1))
        self.write("out_ready", pack(self.out_ready, 1))

        await ReadOnly()
        rst_n = self.rst_n
        # The units' bus copy reads time 0 in epoch 0 in the cycle after a reset cycle
        if self.rst_low(cycle - 1):
            bus = (0, 0, 0)
            epoch = 0
        else:
            bus = self.prev_tod
            epoch = self.prev_epoch
        self.config_history.append((self.byte_time, list(self.rx_latency)))
        self.rst_history.append(rst_n)
        stamp_byte_time = self.config_at(cycle, STAMP_CONFIG_LAG, reset_values=False)[0]
        rx_byte_time, rx_latency = self.config_at(cycle, RX_CONFIG_LAG, reset_values=True)

        evt_ready = int(dut.evt_ready.value)
        lane_ready = int(dut.lane_ready.value)
        if not rst_n:
            assert evt_ready == 0, f"cycle {cycle}: event ready in reset"
            self.drop_undelivered()

        # Receive units
        tag_valid = int(dut.tag_valid.value)
        info_valid = int(dut.info_valid.value)
        tag_bits = split_vector(str(dut.tag.value), N_PORTS, 16) if (rst_n and tag_valid) else None
        info_bits = split_vector(str(dut.info.value), N_PORTS, INFO_W) if (rst_n and info_valid) else None
        for port in range(N_PORTS):
            model = self.rx_models[port]
            want_tag, want_info = model.outputs()
            if not rst_n:
                continue
            got_tag_valid = (tag_valid >> port) & 1
            assert got_tag_valid == int(want_tag is not None), (
                f"cycle {cycle} port {port}: tag valid {got_tag_valid}, model {want_tag}")
            if want_tag is not None:
                got_tag = int(tag_bits[port], 2)
                assert got_tag == want_tag, f"cycle {cycle} port {port}: tag {got_tag}, model {want_tag}"
                if self.on_tag:
                    self.on_tag(port, want_tag, cycle)
            got_info_valid = (info_valid >> port) & 1
            assert got_info_valid == int(want_info is not None), (
                f"cycle {cycle} port {port}: SOF info valid {got_info_valid}, model {want_info}")
            if want_info is not None:
                got = decode(info_bits[port], INFO_FIELDS)
                assert got["tag"] == want_info["tag"] and got["ok"] == int(want_info["ok"]) \
                    and got["epoch"] == want_info["epoch"], f"cycle {cycle} port {port}: info {got} model {want_info}"
                if want_info["sof"] is not None:
                    assert got["sof"] == want_info["sof"], (
                        f"cycle {cycle} port {port}: SOF {got['sof']} model {want_info['sof']}")

        # Stampers
        stamp_valid = int(dut.stamp_valid.value)
        stamp_bits = split_vector(str(dut.stamp.value), N_LANES, STAMP_W) if (rst_n and stamp_valid) else None
        lane_valid = int(dut.lane_valid.value)
        lane_bits = split_vector(str(dut.lane_msg.value), N_LANES, SMSG_W) if (rst_n and lane_valid) else None
        accepts = [None] * N_LANES
        for lane in range(N_LANES):
            model = self.lane_models[lane]
            want_ready = model.ready(rst_n)
            got_ready = (evt_ready >> lane) & 1
            assert got_ready == int(want_ready), (
                f"cycle {cycle} lane {lane}: ready {got_ready}, model {want_ready} (used {model.used})")
            if rst_n and not want_ready:
                self.stats["full"] += 1
            if events[lane] is not None and want_ready:
                accepts[lane] = events[lane]
                self.handlers[lane].accepted()
            elif events[lane] is not None:
                self.stats["not_ready"] += 1
            if not rst_n:
                continue
            want = model.stamp_output(cycle)
            got_valid = (stamp_valid >> lane) & 1
            assert got_valid == int(want is not None), (
                f"cycle {cycle} lane {lane}: stamp valid {got_valid}, model {want}")
            if want is not None:
                self.check_stamp(cycle, lane, decode(stamp_bits[lane], STAMP_FIELDS), want)
            head = model.head()
            assert ((lane_valid >> lane) & 1) == int(head is not None), (
                f"cycle {cycle} lane {lane}: FIFO head valid mismatch, model {head}")
            if head is not None:
                self.check_msg(f"cycle {cycle} lane {lane} head", decode(lane_bits[lane], SMSG_FIELDS), head)

        # Router
        out_valid = int(dut.out_valid.value)
        out_bits = split_vector(str(dut.out_msg.value), N_FEEDS, SMSG_W) if (rst_n and out_valid) else None
        if rst_n:
            for feed in range(N_FEEDS):
                want = self.router.out[feed]
                assert ((out_valid >> feed) & 1) == int(want is not None), (
                    f"cycle {cycle} feed {feed}: output valid mismatch, model {want}")
                if want is not None:
                    self.check_msg(f"cycle {cycle} feed {feed} out", decode(out_bits[feed], SMSG_FIELDS), want)
        heads = [model.head() for model in self.lane_models]
        pops, left = self.router.step(rst_n, heads, self.out_ready)
        if rst_n:
            assert lane_ready & lane_valid == pack(pops, 1), (
                f"cycle {cycle}: lane pops {lane_ready & lane_valid:04b}, model {pack(pops, 1):04b}")
        for feed, msg in enumerate(left):
            if msg is not None:
                self.deliver(cycle, feed, msg)

        # Advance the models
        for lane in range(N_LANES):
            evt = accepts[lane]
            entry = self.rx_models[lane].read(evt["tag"] % 64) if evt is not None else None
            if evt is not None:
                self.accept_cycle[evt["seq"]] = cycle
                self.feed_of[evt["seq"]] = evt["feed"]
                self.expected[evt["seq"]] = lane
                self.lane_order.setdefault(lane, []).append(evt["seq"])
            self.lane_models[lane].step(cycle, rst_n, evt, entry, bus, epoch, stamp_byte_time,
                                        (self.line_sel >> lane) & 1, pops[lane])
        for port in range(N_PORTS):
            self.rx_models[port].step(rst_n, beats[port], bus, epoch, rx_byte_time, rx_latency[port])

        # Registered copies for the next cycle
        self.prev_tod = self.tod
        self.prev_epoch = self.tod_epoch
        self.tod = int_to_ts(ts_to_int(self.tod) + self.tod_step)
        self.cycle += 1

    def rst_low(self, cycle):
        """True when reset was low in a cycle. Cycles before the bench started count as reset."""
        return cycle < 0 or not self.rst_history[cycle]

    def config_at(self, cycle, lag, reset_values):
        """Byte time and receive latencies in use in a cycle: the values driven lag cycles earlier (the first
        values before cycle 0). With reset_values, the register block's reset values stand in when reset was low
        in any cycle since then."""
        if reset_values and any(self.rst_low(past) for past in range(cycle - lag, cycle)):
            return BYTE_TIME_DEFAULT, [0] * N_PORTS
        return self.config_history[max(cycle - lag, 0)]

    # Scoreboard

    def check_stamp(self, cycle, lane, got, want):
        where = f"cycle {cycle} lane {lane} stamp"
        assert got["tag"] == want["tag"] and got["seq"] == want["seq"], f"{where}: {got} model {want}"
        assert got["flags"] == want["flags"], f"{where}: flags {got['flags']} model {want['flags']}"
        if want["stamp"] is not None:
            assert got["stamp"] == want["stamp"], f"{where}: time {got['stamp']} model {want['stamp']}"
            assert got["epoch"] == want["epoch"], f"{where}: epoch {got['epoch']} model {want['epoch']}"
        self.stamps[want["seq"]] = dict(got, cycle=cycle, lane=lane)
        self.stats["stamps"] += 1
        self.stats["flagged"] += int(want["flags"] != 0)
        self.stats["stale"] += int(bool(want["flags"] & 2))
        self.stats["sof_bad"] += int(bool(want["flags"] & 1))
        self.stats["epoch"] += int(bool(want["flags"] & 4))

    def check_msg(self, where, got, want):
        for field in ("feed", "line", "seq", "latency", "lat_valid", "winner", "flags"):
            assert got[field] == want[field], f"{where}: {field} {got[field]} model {want[field]} ({got})"
        if want["stamp"] is not None:
            assert got["stamp"] == want["stamp"] and got["epoch"] == want["epoch"], (
                f"{where}: stamp {got['stamp']}/{got['epoch']} model {want['stamp']}/{want['epoch']}")

    def deliver(self, cycle, feed, msg):
        seq = msg["seq"]
        assert seq in self.expected, f"cycle {cycle} feed {feed}: message seq {seq} not expected"
        assert seq not in self.delivered, f"cycle {cycle} feed {feed}: message seq {seq} delivered twice"
        assert msg["feed"] == feed
        self.delivered[seq] = cycle
        self.stats["out"] += 1
        self.stats["lat_valid"] += msg["lat_valid"]

    # Sequences

    async def reset(self, cycles=4):
        self.rst_n = 0
        for _ in range(cycles):
            await self.tick()
        self.rst_n = 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def drain(self, limit=5000):
        """Run until every driver, handler and pipeline is empty."""
        self.out_ready_rate = 1.0
        self.out_ready = [1, 1]
        for _ in range(limit):
            busy = any(not p.idle() for p in self.ports) or any(not h.idle() for h in self.handlers)
            busy = busy or any(m.flight or m.fifo for m in self.lane_models)
            busy = busy or any(out is not None for out in self.router.out)
            busy = busy or any(m.capture or m.add_1 or m.add_2 for m in self.rx_models)
            if not busy:
                await self.run(4)
                return
            await self.tick()
        raise Watchdog("drain did not finish")

    def drop_undelivered(self):
        """A reset discards every event still inside the stamp path."""
        for seq in [seq for seq in self.expected if seq not in self.delivered]:
            lane = self.expected.pop(seq)
            self.lane_order[lane].remove(seq)
            self.reset_losses += 1

    def check_all_delivered(self):
        missing = [seq for seq in self.expected if seq not in self.delivered]
        assert not missing, f"{len(missing)} accepted events never left the router, first {missing[:5]}"
        for lane, order in self.lane_order.items():
            for feed in range(N_FEEDS):
                times = [self.delivered[seq] for seq in order if self.feed_of[seq] == feed]
                assert times == sorted(times), f"lane {lane} feed {feed}: messages left out of order"

    def check_counters(self):
        rx_bits = split_vector(str(self.dut.rx_sts.value), N_PORTS, RX_STS_W)
        for port in range(N_PORTS):
            got = decode(rx_bits[port], RX_STS_FIELDS)
            model = self.rx_models[port]
            for name, value in model.counters.items():
                assert got[name] == value, f"port {port}: {name} {got[name]} model {value}"
            assert got["last_tag"] == model.last_tag, f"port {port}: last tag {got['last_tag']} model {model.last_tag}"
        stamp_bits = split_vector(str(self.dut.stamp_sts.value), N_LANES, STAMP_STS_W)
        for lane in range(N_LANES):
            got = decode(stamp_bits[lane], STAMP_STS_FIELDS)
            model = self.lane_models[lane]
            for name, value in model.counters.items():
                assert got[name] == value, f"lane {lane}: {name} {got[name]} model {value}"
            assert got["fifo_level"] == len(model.fifo), f"lane {lane}: FIFO level {got['fifo_level']}"

    # Traffic generation

    def feed_handler_on_tag(self, max_events=4, delay=(3, 40), offsets=(0, 1100)):
        """Feed handler reaction to a frame tag: a few events of that frame on its lane."""

        def on_tag(port, tag, cycle):
            if port >= N_LANES:
                return
            handler = self.handlers[port]
            earliest = cycle + self.rng.randint(*delay)
            if handler.queue:
                earliest = max(earliest, handler.queue[-1]["earliest"])
            for _ in range(self.rng.randint(0, max_events)):
                handler.add(tag, self.rng.randint(*offsets), self.rng.randrange(2), self.next_seq(),
                            self.rng.randrange(2), earliest)
                earliest += self.rng.randint(0, 3)

        self.on_tag = on_tag

    def queue_random_frames(self, port, count, max_beats=20, max_gap=6, no_sideband_rate=0.0,
                            mac_err_rate=0.0):
        for _ in range(count):
            self.ports[port].add_frame(
                beats=self.rng.randint(1, max_beats),
                sideband=self.rng.random() >= no_sideband_rate,
                lane=self.rng.randrange(16),
                mac_err=self.rng.random() < mac_err_rate,
                gap=self.rng.randint(0, max_gap),
            )
