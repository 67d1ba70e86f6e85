"""Corners of the feed stamping path at the top level, on all four feed ports at once."""

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from env import N_FEED_PORTS, SentFrame, bring_up, sample
from test_stamp import check_counters, read_counters, read_rx_counters

from lh_model import records as rec
from lh_model.frames import build_frame
from lh_model.tod import BYTE_TIME_DEFAULT, Ts, bytes_to_ival

PORTS = range(N_FEED_PORTS)
SFD_LANES = {0: 0, 1: 5, 2: 11, 3: 15}
FIFO_DEPTH = 16
# an accepted event is at its lane FIFO's head from seven cycles on
HEAD_DELAY = 7


def ns(value):
    return int(round(value * 65536))


def injected(env, lane, seqs):
    """The accepted events of `lane` whose sequence is in `seqs`, in acceptance order."""
    return [e for e in env.handler.accepted[lane] if e.result.seq in seqs]


def stamp_of(env, lane, seq):
    found = [s for s in env.handler.stamps[lane] if s.seq == seq]
    assert len(found) == 1, f"lane {lane} seq {seq:#x}: {len(found)} stamps"
    return found[0]


async def next_cycle(env):
    """Wait for a rising edge and return the first cycle whose inputs can still be planned."""
    await RisingEdge(env.dut.clk)
    return env.cycle() + 1


def write_cycle(env, name):
    """Last handshake cycle h of the latest write to register `name`."""
    addr = env.csr.addr(name)
    return [w for w in env.csr_writes if w.addr & 0xFFFC == addr][-1].cycle


async def start_ring(env):
    await env.setup_ring(buffers=14, buf_len=4096, log2=4, flush_time=16, buf_timeout=2000)
    await ClockCycles(env.dut.clk, 200)  # the first descriptor read has returned


def ring_headers_and_latencies(env):
    """(type, header, sequence, latencies) of every pair and one-sided record in the ring. The stamps are not
    decoded, because a stamp taken from an empty SOF entry need not be a normalized time."""
    ring_base, buffers, buf_len, buf_base = env.ring
    found = []
    for index in range(buffers):
        data = env.memory.read(buf_base + index * buf_len, buf_len)
        for offset in range(0, buf_len, rec.REC_BYTES):
            word = rec.from_bytes(data[offset:offset + rec.REC_BYTES])
            rtype = word & 0xF
            if rtype == rec.REC_NONE:
                break
            if rtype == rec.REC_PAIR:
                fields = rec.REC_PAIR_L.unpack(word)
                found.append((rtype, fields["hdr"], fields["seq"], (fields["lat_a"], fields["lat_b"])))
            elif rtype == rec.REC_SOLO:
                fields = rec.REC_SOLO_L.unpack(word)
                found.append((rtype, fields["hdr"], fields["seq"], (fields["latency"],)))
    return found


async def check_record_latencies(env, line_of=lambda lane, cycle: lane & 1):
    """Every pair and one-sided record in the ring carries, per line, the decision latency, its valid bit and
    the stamp flags of the event the model stamped, and every event has a pair record unless the record writer
    counted one dropped for each two events missing. `line_of` gives an event's line from its lane and cycle of
    acceptance (ports 1 and 3 are line B after reset)."""
    keys = {(e.event.message.feed, line_of(lane, e.accept_cycle), e.result.seq): e
            for lane in PORTS for e in env.handler.accepted[lane]}
    problems = []
    seen = set()
    for rtype, hdr, seq, latencies in ring_headers_and_latencies(env):
        flags = hdr["flags"]
        if rtype == rec.REC_PAIR:
            lines = [(0, latencies[0], rec.RF_LAT_A_VALID, rec.RF_FLAGS_A),
                     (1, latencies[1], rec.RF_LAT_B_VALID, rec.RF_FLAGS_B)]
        else:
            line = flags >> rec.RF_LINE_B & 1
            lines = [(line, latencies[0], rec.RF_LAT_A_VALID, rec.RF_FLAGS_B if line else rec.RF_FLAGS_A)]
        for line, latency, valid_bit, flags_shift in lines:
            key = (hdr["source"], line, seq)
            exp = keys.get(key)
            if exp is None:
                problems.append(f"record for feed {key[0]} line {line} seq {seq:#x} has no event")
                continue
            seen.add(key)
            res = exp.result
            got = (latency, flags >> valid_bit & 1, flags >> flags_shift & 7)
            want = (res.latency, int(res.lat_valid), res.flags)
            if got != want:
                problems.append(f"feed {key[0]} line {line} seq {seq:#x} accepted in cycle {exp.accept_cycle}: latency, valid "
                                f"and stamp flags {got}, expected {want}")
    missing = sorted(set(keys) - seen)
    dropped = sum([await env.csr.read(f"LH_DMA_CNT_DROP{feed}") for feed in (0, 1)])
    if len(missing) != 2 * dropped:
        problems.append(f"{len(missing)} events without a record and {dropped} records dropped, first {missing[:4]}")
    assert not problems, "; ".join(problems[:8])
    env.dut._log.info(f"{len(seen)} events in records, {dropped} pair records dropped")


@cocotb.test()
async def test_event_meets_sof_write(dut):
    """Events accepted from the cycle of their frame's first (and last) beat to five cycles after it. Up to three
    cycles after the beat they read the entry the frame is about to replace: empty after reset (SOF bad), then
    the frame 64 tags earlier (stale). From the fourth cycle on they get the frame's own exact stamp."""
    env = await bring_up(dut, 6000)
    env.checker.monotonic = False  # events name their frames out of wire order

    flag_irq = env.csr.r.LH_IRQ_STAMP_FLAG_MASK

    # an event for a tag nobody has written yet
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") & flag_irq == 0
    for lane in PORTS:
        env.handler.inject(lane, 40, 0x80 + lane, 90)
    await env.wait_idle()
    assert [env.handler.accepted[lane][-1].result.flags for lane in PORTS] == [1] * 4
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") & flag_irq
    await env.csr.write("LH_GLOBAL_IRQ_STATUS", flag_irq)

    for seq_base, old_flags in ((0x100, 1), (0x200, 2)):
        if seq_base == 0x200:
            await env.runts(PORTS, 63, SFD_LANES)
        tags = {env.ports[lane].next_tag for lane in PORTS}
        assert len(tags) == 1
        tag = tags.pop()
        sof = await next_cycle(env)
        for lane in PORTS:
            for offset in range(6):
                env.handler.inject(lane, tag, seq_base + 16 * lane + offset, 40 + 7 * offset, earliest=sof + offset)
        await env.runts(PORTS, 1, SFD_LANES)
        await env.wait_idle()
        assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") & flag_irq
        await env.csr.write("LH_GLOBAL_IRQ_STATUS", flag_irq)
        # exact stamps alone leave the interrupt bit clear
        for lane in PORTS:
            env.handler.inject(lane, tag, seq_base + 16 * lane + 8, 300)
        await env.wait_idle()
        assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") & flag_irq == 0
        for lane in PORTS:
            got = injected(env, lane, range(seq_base + 16 * lane, seq_base + 16 * lane + 6))
            assert [e.accept_cycle - sof for e in got] == list(range(6)), [e.accept_cycle - sof for e in got]
            assert [e.result.flags for e in got] == [old_flags] * 4 + [0, 0], (tag, [e.result.flags for e in got])
    env.finish()
    await check_counters(env)


@cocotb.test()
async def test_sof_below_zero(dut):
    """After a set to 32 ns, receive latencies of 200 ns and more put the SOF time of the first runts below zero.
    Those are SOF bad, and from the runt whose SOF time reaches zero on they are exact (port 0 hits exactly 0)."""
    env = await bring_up(dut, 6000)
    env.checker.monotonic = False
    latencies = [ns(200), ns(213.25), ns(240.5), ns(262)]
    for port in PORTS:
        await env.write_rx_latency(port, latencies[port])
    await env.set_time(Ts(0, 32, 0))
    await ClockCycles(dut.clk, 10)
    start = await next_cycle(env)
    # each event soon after its runt, before the runt 64 tags later replaces the entry
    for lane in PORTS:
        for tag in range(96):
            env.handler.inject(lane, tag, 0x1000 + tag, 80, earliest=start + tag + 6)
    await env.runts(PORTS, 96, SFD_LANES)
    await env.wait_idle()
    env.finish()
    for lane in PORTS:
        flags = []
        for index, exp in enumerate(injected(env, lane, range(0x1000, 0x1000 + 96))):
            bus_time, _ = env.tod.bus(start + index)
            sof_units = bus_time.units() + bytes_to_ival(SFD_LANES[lane]) - latencies[lane]
            flags.append(exp.result.flags)
            assert exp.result.flags == int(sof_units < 0), (lane, index, sof_units, exp.result)
            if sof_units == 0:
                assert exp.result.time == Ts(0, 0, 0) + bytes_to_ival(80)
                flags[-1] = "zero"
        assert 1 in flags and 0 in flags, f"lane {lane}: no SOF time on one side of zero"
        # lane 0 adds nothing, and the bus runs on a 3 ns grid through 200 ns
        assert lane != 0 or "zero" in flags
    await check_counters(env)


@cocotb.test()
async def test_rx_latency_and_byte_time_change(dut):
    """RX_LATENCY and BYTE_TIME written while runts arrive every cycle on all four ports, and events are accepted
    every cycle. A first beat in cycle c takes both registers as they were in c - 4, and an event accepted in cycle
    a takes the byte time of a - 2, with the configuration outputs changing in h + 2 for a write whose last
    handshake is in cycle h."""
    env = await bring_up(dut, 8000)
    env.checker.monotonic = False
    old_latency = [ns(40 + port) + 0x1234 for port in PORTS]
    new_latency = [ns(75.5 + 3 * port) for port in PORTS]
    for port in PORTS:
        await env.write_rx_latency(port, old_latency[port])
    await ClockCycles(dut.clk, 8)
    tags = await env.runts(PORTS, 2, SFD_LANES)
    anchor = tags[0][0]

    async def sweep(count, write):
        """Runts every cycle for `count` cycles while `write` runs, then an event of end offset 0 for each."""
        task = cocotb.start_soon(write())
        first_tag = env.ports[0].next_tag
        cycles = []
        for index in range(count):
            if index == 0:
                cycles.append(await next_cycle(env))
            else:
                cycles.append(env.cycle())
            await env.runts(PORTS, 1, SFD_LANES, now=index > 0)
        await task
        await env.wait_idle()
        for lane in PORTS:
            for index in range(count):
                env.handler.inject(lane, first_tag + index, 0x4000 + (first_tag + index) * 4 + lane, 0)
        await env.wait_idle()
        return first_tag, cycles

    def used(lane, tag, cycle):
        """Lane term minus receive latency that the stamp of a runt shows, in 2^-16 ns."""
        stamp = stamp_of(env, lane, 0x4000 + tag * 4 + lane)
        return stamp.time - env.tod.bus(cycle)[0]

    # receive latency, one port after the other
    async def write_latencies():
        for port in PORTS:
            await env.write_rx_latency(port, new_latency[port])

    first_tag, cycles = await sweep(30, write_latencies)
    for port in PORTS:
        h = [w for w in env.csr_writes if w.addr == env.csr.r.LH_RX_REG(port, env.csr.r.LH_RX_RX_LATENCY)][-1].cycle
        lane_term = bytes_to_ival(SFD_LANES[port])
        switched = []
        for index, cycle in enumerate(cycles):
            value = used(port, first_tag + index, cycle)
            assert value in (lane_term - old_latency[port], lane_term - new_latency[port]), (port, cycle, value)
            switched.append(value == lane_term - new_latency[port])
            assert switched[-1] == (cycle >= h + 6), f"port {port}: first beat in cycle {cycle}, write in {h}"
        assert any(switched) and not all(switched)

    # byte time, with events on an older runt accepted every cycle around the write
    new_byte_time = BYTE_TIME_DEFAULT + 777_777
    first_event = await next_cycle(env)
    for lane in PORTS:
        for index in range(24):
            env.handler.inject(lane, anchor, 0x9000 + 32 * lane + index, 12_000, earliest=first_event + index)

    async def write_byte_time():
        await ClockCycles(dut.clk, 4)
        await env.write_byte_time(new_byte_time)

    first_tag, cycles = await sweep(24, write_byte_time)
    h = write_cycle(env, "LH_GLOBAL_BYTE_TIME")
    for port in PORTS:
        old_term = bytes_to_ival(SFD_LANES[port], BYTE_TIME_DEFAULT) - new_latency[port]
        new_term = bytes_to_ival(SFD_LANES[port], new_byte_time) - new_latency[port]
        assert old_term != new_term or SFD_LANES[port] == 0
        for index, cycle in enumerate(cycles):
            value = used(port, first_tag + index, cycle)
            expected = new_term if cycle >= h + 6 else old_term
            assert value == expected, f"port {port}: first beat in cycle {cycle}, write in {h}: {value} {expected}"
        entry = env.ports[port].lookup(anchor)
        switched = []
        for exp in injected(env, port, range(0x9000 + 32 * port, 0x9000 + 32 * port + 24)):
            offset = stamp_of(env, port, exp.result.seq).time - entry.time
            assert offset in (bytes_to_ival(12_000), bytes_to_ival(12_000, new_byte_time)), offset
            switched.append(offset == bytes_to_ival(12_000, new_byte_time))
            assert switched[-1] == (exp.accept_cycle >= h + 4), f"lane {port}: event in {exp.accept_cycle}, write {h}"
        assert any(switched) and not all(switched)
    env.finish()
    await check_counters(env)


async def drive_beats(env, pattern):
    """Drive the feed ports one cycle per entry of `pattern`, each a dict of port to (tvalid, tlast, sof_valid,
    sof_lane, tuser), and tell the model about every first beat and stray pulse. Returns the tag of every first
    beat as (port, index in `pattern`) to tag."""
    dut = env.dut
    in_frame = {port: False for port in PORTS}
    tags = {}
    await RisingEdge(dut.clk)
    for index, beats in enumerate(pattern):
        cycle = env.cycle()
        bus_time, epoch = env.tod.bus(cycle)
        for port in PORTS:
            valid, last, pulse, lane, user = beats.get(port, (0, 0, 0, 0, 0))
            for name, value in (("rx_tvalid", valid), ("rx_tlast", last), ("sof_valid", pulse), ("sof_lane", lane),
                                ("rx_tuser", user), ("rx_tkeep", 0xFFFF), ("rx_tdata", 0)):
                getattr(dut, f"feed{port}_{name}").value = value
            receiver = env.ports[port]
            if valid and not in_frame[port]:
                receiver.byte_time, receiver.rx_latency = env.rx_config(port, cycle)
                tag, _ = receiver.first_beat(bus_time, epoch, bool(pulse), lane, cycle)
                tags[(port, index)] = tag
                env.expected_tags[port].append((cycle + 1, tag, SentFrame(port, b"", lane, bool(pulse))))
            elif pulse:
                env.stray_seen.append((port, cycle))
            if valid and last and user:
                receiver.mac_err += 1
            if valid:
                in_frame[port] = not last
        env.poke()
        await RisingEdge(dut.clk)
    for port in PORTS:
        for name in ("rx_tvalid", "rx_tlast", "sof_valid", "rx_tuser"):
            getattr(dut, f"feed{port}_{name}").value = 0
        env.feeds[port].forget_driven()
    return tags


@cocotb.test()
async def test_sideband_early_late_and_mac_error(dut):
    """A sideband pulse one cycle before a frame's first beat, one a cycle after it, a pulse in the gap between
    frames and a MAC error on a last beat, on all four ports. An early or late pulse leaves the frame without its
    SOF (stamped SOF bad, with the time taken at lane 0) and counts as stray, and a MAC error changes nothing in
    the stamps."""
    env = await bring_up(dut, 6000)
    env.checker.monotonic = False
    idle = (0, 0, 0, 0, 0)

    def everywhere(beat):
        return {port: (beat[0], beat[1], beat[2], (beat[3] + 3 * port) % 16, beat[4]) for port in PORTS}

    pattern = [
        everywhere((0, 0, 1, 6, 0)),  # early pulse
        everywhere((1, 1, 0, 0, 0)),  # its one-beat frame
        everywhere(idle),
        everywhere((1, 0, 0, 0, 0)),  # a two-beat frame with its pulse late
        everywhere((1, 1, 1, 9, 0)),
        everywhere((1, 1, 1, 2, 0)),  # good frame right after
        everywhere((0, 0, 1, 4, 0)),  # pulse between frames
        everywhere((1, 0, 1, 12, 0)),  # good frame with a MAC error on its last beat
        everywhere((1, 1, 0, 0, 1)),
    ]
    tags = await drive_beats(env, pattern)
    await ClockCycles(dut.clk, 6)
    firsts = (1, 3, 5, 7)
    for lane in PORTS:
        for number, index in enumerate(firsts):
            env.handler.inject(lane, tags[(lane, index)], 0x300 + 8 * lane + number, 16 + 11 * number)
    await env.wait_idle()
    env.finish()
    for lane in PORTS:
        got = injected(env, lane, range(0x300 + 8 * lane, 0x300 + 8 * lane + 4))
        assert [e.result.flags for e in got] == [1, 1, 0, 0]
        assert all(e.result.time is not None for e in got)
        seen = await read_rx_counters(env, lane)
        assert seen["CNT_FRAMES"] == 4 and seen["CNT_NO_SIDEBAND"] == 2, seen
        assert seen["CNT_STRAY_SIDEBAND"] == 3 and seen["CNT_MAC_ERR"] == 1, seen
        counters = await read_counters(env, lane)
        assert counters["CNT_SOF_BAD"] == 2 and counters["CNT_EVENTS"] == 4, counters


@cocotb.test()
async def test_extreme_byte_times_and_latencies(dut):
    """BYTE_TIME at 0, 1, 2^31, 2^32 - 1 and a value with every radix-8 digit different, with runts on all 16 SFD
    lanes and end offsets from 0 to 16,383 in bit patterns that load each partial product of the stamper. The
    receive latencies go up to 2^32 - 1 (65.5 us), after a set to 1 s so that the SOF times stay above zero."""
    env = await bring_up(dut, 8000)
    env.checker.monotonic = False
    await env.set_time(Ts(1, 0, 0))
    for port, latency in enumerate((0, 0xFFFF_FFFF, 0x8000_0001, 0x0123_4567)):
        await env.write_rx_latency(port, latency)
    offsets = (0, 1, 7, 8, 0x3FFF, 0x2AAA, 0x1555, 0x1FFF, 0x2000, 0x3FF8, 0x0249, 0x36DB)
    seq = 0x100
    for byte_time in (0, 1, 0x8000_0000, 0xFFFF_FFFF, 0x0765_4321, BYTE_TIME_DEFAULT):
        await env.write_byte_time(byte_time)
        await ClockCycles(dut.clk, 8)
        for group in range(4):
            lanes = {port: (4 * group + port * 5) % 16 for port in PORTS}
            tags = await env.runts(PORTS, 1, lanes)
            await ClockCycles(dut.clk, 4)
            for lane in PORTS:
                for end_off in offsets[group * 3:group * 3 + 3]:
                    seq += 1
                    env.handler.inject(lane, tags[lane][0], seq, end_off)
        await env.wait_idle()
    env.finish()
    flagged = [e for lane in PORTS for e in env.handler.accepted[lane] if e.result.flags]
    assert not flagged, flagged[:2]
    await check_counters(env)


@cocotb.test()
async def test_seconds_carries(dut):
    """SOF times and stamps across the seconds rollover at 2^24 s (where the counter splits its seconds add) and at
    2^32 s (the record's word boundary): runts in every cycle across each rollover with receive latencies that put
    some SOF times back into the earlier second, end offsets that carry stamps into the later one, and decision
    latencies in the records across the boundary."""
    env = await bring_up(dut, 12000, memory=True)
    env.checker.monotonic = False
    await start_ring(env)
    latencies = [0, ns(5), ns(20.25), ns(37.5)]
    for port in PORTS:
        await env.write_rx_latency(port, latencies[port])
    counter = 0x200
    for second in ((1 << 24) - 1, (1 << 32) - 1):
        await env.set_time(Ts(second, 999_999_940, 0x4000))
        await ClockCycles(dut.clk, 6)
        tags = await env.runts(PORTS, 36, SFD_LANES)
        for index in range(36):
            counter += 1
            for lane in PORTS:
                env.handler.inject(lane, tags[lane][0] + index, 0x10_0000 * (lane // 2) + counter, 40 * (index % 8))
        await env.wait_idle()
        stamps = [s.time for lane in PORTS for s in env.handler.stamps[lane][-36:]]
        assert {t.sec for t in stamps} == {second, second + 1}
        sofs = [env.ports[lane].lookup(tag).time for lane in PORTS for tag in range(tags[lane][0], tags[lane][1] + 1)]
        assert {t.sec for t in sofs} == {second, second + 1}
    await ClockCycles(dut.clk, 1500)
    env.finish()
    await check_record_latencies(env)
    await check_counters(env)


class ReadyModel:
    """o_evt_ready of every lane, predicted from the events accepted and from the lane router's rules, with both
    matchers always ready.

    A lane reserves an entry from acceptance until its message leaves the FIFO, and is ready while fewer than 16
    are reserved. A message reaches its FIFO's head seven cycles after acceptance at the earliest, and each
    matcher's round-robin pops one head a cycle, starting after the lane it popped last.
    """

    def __init__(self, env):
        self.env = env
        self.fifo = [deque() for _ in PORTS]  # (acceptance cycle, feed) per message
        self.reserved = [0] * N_FEED_PORTS
        self.rank = [0, 0]
        self.seen = [0] * N_FEED_PORTS
        self.low_cycles = [0] * N_FEED_PORTS
        self.errors = []
        self.ready = [getattr(env.dut, f"evt{lane}_ready") for lane in PORTS]

    def hook(self, edge):
        cycle = edge - 1
        if self.env.rst_low(cycle):
            return
        for lane in PORTS:
            want = int(self.reserved[lane] < FIFO_DEPTH)
            got = sample(self.ready[lane])
            if got != want and len(self.errors) < 20:
                self.errors.append(f"lane {lane} cycle {cycle}: ready {got}, expected {want} "
                                   f"({self.reserved[lane]} reserved)")
            self.low_cycles[lane] += 1 - want
        popped = [0] * N_FEED_PORTS
        # the heads of this cycle, so that a lane popped for one feed offers its next message only next cycle
        heads = [self.fifo[lane][0] if self.fifo[lane] else None for lane in PORTS]
        for feed in (0, 1):
            for step in range(N_FEED_PORTS):
                lane = (self.rank[feed] + step) % N_FEED_PORTS
                head = heads[lane]
                if head is not None and head[1] == feed and head[0] + HEAD_DELAY <= cycle:
                    self.fifo[lane].popleft()
                    popped[lane] = 1
                    self.rank[feed] = (lane + 1) % N_FEED_PORTS
                    break
        for lane in PORTS:
            accepted = self.env.handler.accepted[lane]
            new = accepted[self.seen[lane]:]
            self.seen[lane] = len(accepted)
            for exp in new:
                if exp.accept_cycle != cycle:
                    self.errors.append(f"lane {lane}: acceptance in cycle {exp.accept_cycle} seen in {cycle}")
                self.fifo[lane].append((cycle, exp.event.message.feed))
            self.reserved[lane] += len(new) - popped[lane]


@cocotb.test()
async def test_back_to_back_events_and_ready(dut):
    """Events back to back on lanes 0 and 2 (one per matcher) are taken every cycle. Then all four lanes, two per
    matcher, fill their FIFOs and o_evt_ready falls. Every cycle's ready is compared with the FIFO rules, every
    stamp comes four cycles after its acceptance, and the records carry each decision latency from the cycle of
    acceptance, not of the offer."""
    env = await bring_up(dut, 12000, memory=True)
    env.checker.monotonic = False
    await start_ring(env)
    model = ReadyModel(env)
    env.cycle_hooks.append(model.hook)
    tags = await env.runts(PORTS, 8, SFD_LANES)
    await ClockCycles(dut.clk, 10)

    def offer(lanes, seqs, start):
        for lane in lanes:
            for index, seq in enumerate(seqs):
                env.handler.inject(lane, tags[lane][0] + seq % 8, seq, 50 + 3 * (seq % 64), earliest=start + index)

    # one lane per matcher: taken in every cycle
    start = await next_cycle(env)
    offer((0, 2), range(0x1000, 0x1028), start)
    await env.wait_idle()
    for lane in (0, 2):
        got = injected(env, lane, range(0x1000, 0x1028))
        assert [e.accept_cycle - start for e in got] == list(range(40))
    assert model.low_cycles == [0] * N_FEED_PORTS

    # two lanes per matcher
    start = await next_cycle(env)
    offer((0, 2), range(0x2000, 0x2030), start)
    offer((1, 3), list(range(0x1000, 0x1028)) + list(range(0x2000, 0x2008)), start)
    await env.wait_idle()
    offer((1, 3), range(0x2008, 0x2030), await next_cycle(env))
    await env.wait_idle()
    await ClockCycles(dut.clk, 1500)  # records flushed and buffers timed out
    env.finish()
    assert not model.errors, model.errors[:6]
    assert all(model.low_cycles), f"cycles with ready low per lane: {model.low_cycles}"
    dut._log.info(f"cycles with ready low per lane: {model.low_cycles}")
    waited = sum(1 for lane in PORTS for e in env.handler.accepted[lane] if e.accept_cycle > e.event.earliest)
    assert waited > 0
    await check_record_latencies(env)
    for lane in PORTS:
        assert await env.csr.read(env.csr.r.LH_STAMP_REG(lane, env.csr.r.LH_STAMP_FIFO_LEVEL)) == 0
    await check_counters(env)


@cocotb.test()
async def test_one_matcher_for_all_lanes(dut):
    """All four lanes send back to back to matcher 0, and then each lane alternates between the two matchers, so
    that each matcher's round-robin serves up to four lanes and moves only when it pops. o_evt_ready is compared
    with the FIFO rules in every cycle, and the records carry each decision latency."""
    env = await bring_up(dut, 12000, memory=True)
    env.checker.monotonic = False
    await start_ring(env)
    model = ReadyModel(env)
    env.cycle_hooks.append(model.hook)
    tags = await env.runts(PORTS, 8, SFD_LANES)
    await ClockCycles(dut.clk, 10)

    def offer(start, count, base, feed_of):
        for lane in PORTS:
            for index in range(count):
                # lanes 0 and 1, and lanes 2 and 3, carry the two lines of the same messages
                seq = base + 0x1000 * (lane // 2) + index
                env.handler.inject(lane, tags[lane][0] + index % 8, seq, 40 + 5 * (index % 50),
                                   earliest=start + index, feed=feed_of(lane, index))

    offer(await next_cycle(env), 40, 0x1_0000, lambda lane, index: 0)
    await env.wait_idle()
    offer(await next_cycle(env), 40, 0x2_0000, lambda lane, index: (index + lane // 2) % 2)
    await env.wait_idle()
    await ClockCycles(dut.clk, 1500)
    env.finish()
    assert not model.errors, model.errors[:6]
    assert all(model.low_cycles), f"cycles with ready low per lane: {model.low_cycles}"
    dut._log.info(f"cycles with ready low per lane: {model.low_cycles}")
    await check_record_latencies(env)
    await check_counters(env)


@cocotb.test()
async def test_line_select_change(dut):
    """LINE_SEL swaps the lines of both feeds while both copies of each message are accepted together, one pair
    every two cycles on each feed. An event takes the line of its port as LINE_SEL stood in its cycle of
    acceptance, with the register's output changing in h + 2, so each pair record has its A and B halves from the
    ports the register named at that time."""
    env = await bring_up(dut, 8000, memory=True)
    env.checker.monotonic = False
    await start_ring(env)
    tags = await env.runts(PORTS, 8, SFD_LANES)
    await ClockCycles(dut.clk, 10)
    start = await next_cycle(env)
    for index in range(60):
        for lane in PORTS:
            env.handler.inject(lane, tags[lane][0] + index % 8, 0x100 + index, 30 + 3 * index + 50 * (lane & 1),
                               earliest=start + 2 * index)

    async def swap():
        await ClockCycles(dut.clk, 40)
        await env.csr.write("LH_GLOBAL_LINE_SEL", 0x5)

    task = cocotb.start_soon(swap())
    await env.wait_idle()
    await task
    h = write_cycle(env, "LH_GLOBAL_LINE_SEL")
    await ClockCycles(dut.clk, 1500)
    env.finish()
    accepted = [e.accept_cycle for lane in PORTS for e in env.handler.accepted[lane]]
    assert min(accepted) < h + 2 <= max(accepted)

    def line_of(lane, cycle):
        return (lane & 1) ^ int(cycle >= h + 2)

    await check_record_latencies(env, line_of)
    await check_counters(env)


@cocotb.test()
async def test_decision_latency_and_flags(dut):
    """Decision latencies in the records: exact stamps at several delays, a decision before the stamp (0 and
    valid), and stale, SOF-bad and empty entries (0 and not valid)."""
    env = await bring_up(dut, 12000, memory=True)
    env.checker.monotonic = False
    await start_ring(env)
    # entries still empty
    for lane in PORTS:
        env.handler.inject(lane, 5, 0x100 * (lane // 2) + 8, 200)
    await env.wait_idle()
    tags = await env.runts(PORTS, 70, SFD_LANES)
    last = tags[0][1]

    sof = await next_cycle(env)
    for lane in PORTS:
        feed_seq = 0x100 * (lane // 2)
        # the newest runt: four cycles after its beat, with the largest end offset, the decision comes first
        env.handler.inject(lane, last + 1, feed_seq + 1, 0x3FFF, earliest=sof + 4)
        env.handler.inject(lane, last + 1, feed_seq + 2, 0, earliest=sof + 5)
        env.handler.inject(lane, last + 1, feed_seq + 3, 16, earliest=sof + 6)
        # 64 tags back, and 64 tags ahead
        env.handler.inject(lane, last + 1 - 64, feed_seq + 4, 200, earliest=sof + 7)
        env.handler.inject(lane, last + 2, feed_seq + 5, 200, earliest=sof + 8)
        env.handler.inject(lane, last, feed_seq + 6, 300, earliest=sof + 700)
        env.handler.inject(lane, last - 3, feed_seq + 7, 16, earliest=sof + 2500)
    await env.runts(PORTS, 1, SFD_LANES)
    await env.wait_idle(limit=4000)

    # frames at line rate, every third one without its sideband pulse
    for port in PORTS:
        env.feeds[port].line_rate()
        for index in range(6):
            first = 0x400 + 8 * index
            frame = build_frame(range(first, first + 8), port // 2, port & 1, port)
            env.feeds[port].send(frame.data, lane=env.rng.randint(0, 15), sideband=index % 3 != 1)
    await env.wait_idle()
    await ClockCycles(dut.clk, 1500)
    env.finish()
    for lane in PORTS:
        feed_seq = 0x100 * (lane // 2)
        got = {e.result.seq - feed_seq: e.result for e in injected(env, lane, range(feed_seq + 1, feed_seq + 9))}
        assert got[1].lat_valid and got[1].latency == 0 and got[1].flags == 0
        assert got[2].lat_valid and got[2].latency > 0
        assert got[4].flags == got[5].flags == 2 and got[8].flags == 1
        assert not (got[4].lat_valid or got[5].lat_valid or got[8].lat_valid)
        assert got[7].latency > got[6].latency > got[3].latency > 0
    bad = [e for lane in PORTS for e in env.handler.accepted[lane] if e.result.seq >= 0x400 and e.result.sof_bad]
    assert bad and all(not e.result.lat_valid for e in bad)
    await check_record_latencies(env)
    await check_counters(env)


async def commanded(env, command, register, shows_after):
    """Run a time command and return the first cycle whose events see it in their decision epoch. The command
    pulses in h + 2, the bus shows it `shows_after` cycles later, and a stamper sees the bus one cycle after that."""
    await command
    return write_cycle(env, register) + 2 + shows_after + 1


@cocotb.test()
async def test_step_set_slew_between_sof_and_event(dut):
    """A phase step, a set and a slew fall between frames' first beats and their events, on all four ports.
    Events around each command and runts around it mark epoch crossing exactly where the SOF entry's epoch and
    the decision epoch differ, keep the entry's time and epoch, and lose their decision latency. Under the slew
    nothing is flagged and the latencies stay valid."""
    env = await bring_up(dut, 16000, memory=True)
    env.checker.monotonic = False
    await start_ring(env)
    counter = [0x100]

    def offer(tags, end_off, start, count, spacing=1):
        """One event a lane per `spacing` cycles, lines A and B of a feed on the same sequence numbers."""
        seqs = {lane: [] for lane in PORTS}
        for index in range(count):
            counter[0] += 1
            for lane in PORTS:
                seq = 0x10_0000 * (lane // 2) + counter[0]
                seqs[lane].append(seq)
                env.handler.inject(lane, tags[lane][index % len(tags[lane])], seq, end_off(index),
                                   earliest=start + spacing * index)
        return seqs

    async def around(command, register, shows_after):
        before = await env.runts(PORTS, 4, SFD_LANES)
        task = cocotb.start_soon(commanded(env, command, register, shows_after))
        # the four register writes of the command take about 12 cycles
        start = await next_cycle(env)
        tags = {lane: list(range(before[lane][0], before[lane][1] + 1)) for lane in PORTS}
        near = offer(tags, lambda index: 30 + 5 * index, start + 4, 32)
        first_seen = await task
        sweep_start = await next_cycle(env)
        sweep = await env.runts(PORTS, 14, SFD_LANES)
        await env.wait_idle()
        tags = {lane: list(range(sweep[lane][0], sweep[lane][1] + 1)) for lane in PORTS}
        later = offer(tags, lambda index: 64, await next_cycle(env), 14)
        await env.wait_idle()
        for lane in PORTS:
            got = injected(env, lane, near[lane])
            crossed = [e.result.flags == 4 for e in got]
            assert all(e.result.flags in (0, 4) for e in got)
            assert crossed == [e.accept_cycle >= first_seen for e in got], (lane, first_seen, crossed)
            assert any(crossed) and not all(crossed), (lane, first_seen, [e.accept_cycle for e in got])
            # a first beat in cycle c takes the bus epoch of c, which shows the command from first_seen on
            frames = injected(env, lane, later[lane])
            crossed = [e.result.flags == 4 for e in frames]
            assert all(e.result.flags in (0, 4) for e in frames)
            assert crossed == [sweep_start + i < first_seen for i in range(14)], (lane, sweep_start, first_seen)
            for e in got + frames:
                assert e.result.lat_valid == (e.result.flags == 0)

    await around(env.step(ns(1234.5)), "LH_TOD_STEP_SEC_HI", 7)

    # flag combinations across a step: a frame without its pulse, a stale tag and an empty entry
    used = env.ports[0].next_tag
    assert used < 60
    tags = await drive_beats(env, [{port: (1, 1, 0, 0, 0) for port in PORTS}])
    await ClockCycles(dut.clk, 6)
    await env.step(-ns(300.75))
    await ClockCycles(dut.clk, 12)
    named = {lane: [tags[(lane, 0)], tags[(lane, 0)] + 64, 63] for lane in PORTS}
    mixed = offer(named, lambda index: 100, await next_cycle(env), 3)
    await env.wait_idle()
    for lane in PORTS:
        got = injected(env, lane, mixed[lane])
        assert [e.result.flags for e in got] == [5, 2, 1], [e.result.flags for e in got]
        assert not any(e.result.lat_valid for e in got)
    await ClockCycles(dut.clk, 20)
    await around(env.set_time(Ts(3, 999_999_000, 0x8000)), "LH_TOD_SET_SEC_HI", 5)

    # a slew between the first beats and the events: nothing flagged
    before = await env.runts(PORTS, 4, SFD_LANES)
    await env.slew(-ns(2), rate=0xFFFF_FFFF)
    start = await next_cycle(env)
    tags = {lane: list(range(before[lane][0], before[lane][1] + 1)) for lane in PORTS}
    slewed = offer(tags, lambda index: 900 + index, start, 30, spacing=10)
    await env.wait_idle(limit=1000)
    active = [bool(env.tod.slew_remaining(e.accept_cycle)) for e in injected(env, 0, slewed[0])]
    assert sum(active) > 20, active
    for lane in PORTS:
        assert all(e.result.flags == 0 and e.result.lat_valid for e in injected(env, lane, slewed[lane]))
    await ClockCycles(dut.clk, 1500)
    env.finish()
    await check_record_latencies(env)
    await check_counters(env)


class RuntStream:
    """One-beat frames with their sideband pulse in every cycle on all four feed ports, running through resets.

    The model takes each beat one cycle later, from a cycle hook, so that a reset decided meanwhile is known."""

    def __init__(self, env):
        self.env = env
        self.running = False
        self.first = None
        self.last = None
        env.cycle_hooks.append(self.hook)

    async def start(self):
        await RisingEdge(self.env.dut.clk)
        for port in PORTS:
            for name, value in (("rx_tdata", 0), ("rx_tkeep", 0xFFFF), ("rx_tuser", 0), ("rx_tlast", 1),
                                ("rx_tvalid", 1), ("sof_lane", SFD_LANES[port]), ("sof_valid", 1)):
                getattr(self.env.dut, f"feed{port}_{name}").value = value
        self.first = self.env.cycle()
        self.last = 1 << 40

    async def stop(self):
        await RisingEdge(self.env.dut.clk)
        for port in PORTS:
            for name in ("rx_tvalid", "rx_tlast", "sof_valid"):
                getattr(self.env.dut, f"feed{port}_{name}").value = 0
            self.env.feeds[port].forget_driven()
        self.last = self.env.cycle() - 1

    def hook(self, edge):
        cycle = edge - 1
        env = self.env
        if self.first is None or not self.first <= cycle <= self.last or env.rst_low(cycle):
            return
        bus_time, epoch = env.tod.bus(cycle)
        for port in PORTS:
            receiver = env.ports[port]
            receiver.byte_time, receiver.rx_latency = env.rx_config(port, cycle)
            tag, _ = receiver.first_beat(bus_time, epoch, True, SFD_LANES[port], cycle)
            # outputs stay low in reset, so a tag due in a reset cycle never shows
            if not env.rst_low(cycle + 1):
                env.expected_tags[port].append((cycle + 1, tag, SentFrame(port, b"", SFD_LANES[port], True)))
        env.poke()


@cocotb.test()
async def test_hard_reset_with_frames_in_flight(dut):
    """A one-cycle hard reset while full-rate frames are in flight and events are in the stampers' pipelines,
    then a two-cycle reset inside a stream of runts, both with RX_LATENCY and BYTE_TIME programmed. Events in the
    pipeline get no stamp, and a first beat up to four cycles after a reset takes the reset values of both
    registers, which reset has also restored by then."""
    env = await bring_up(dut, 12000)
    env.checker.monotonic = False

    async def program():
        await env.write_byte_time(BYTE_TIME_DEFAULT + 1_500_000)
        for port in PORTS:
            await env.write_rx_latency(port, ns(4 + 2 * port))
        await ClockCycles(dut.clk, 8)

    await program()
    env.send_feed_traffic(frames=6, msgs_per_frame=32, seq_base=0x100, line_rate=False)
    await ClockCycles(dut.clk, env.rng.randint(150, 250))
    now = await next_cycle(env)
    for lane in PORTS:
        for index in range(6):
            env.handler.inject(lane, 0, 0x9000 + 8 * lane + index, 100, earliest=now + index)
    await ClockCycles(dut.clk, 4)
    first = await env.reset(1)
    await env.wait_idle()
    accepted = [e for lane in PORTS for e in env.handler.accepted[lane]]
    assert any(first - 4 <= e.accept_cycle < first - 1 for e in accepted), "no event in a pipeline at the reset"
    cut = [f for port in PORTS for f in env.feeds[port].frames if f.pre_reset]
    dut._log.info(f"frames cut by the reset: {len(cut)}")
    assert cut
    traffic = [e for e in accepted if e.accept_cycle >= first and e.result.seq < 0x9000]
    assert traffic and all(e.result.sof_bad == e.event.frame.pre_reset for e in traffic)
    for e in traffic:
        # the rest of a cut frame whose next beat came in the first cycle after reset has SOF time 0
        resumed = min(c for c in e.event.frame.beat_cycles if c >= first)
        if e.event.frame.pre_reset and resumed == first and e.accept_cycle >= first + 4:
            assert e.result.time == Ts(0, 0, 0) + bytes_to_ival(e.event.message.end_off)
    # reset emptied the lane FIFOs, so each matcher looks up only the events accepted since
    await ClockCycles(dut.clk, 100)  # the FIFOs drain at one message a cycle per matcher
    r = env.csr.r
    for feed in (0, 1):
        lookups = await env.csr.read(r.LH_MATCH_REG(feed, r.LH_MATCH_CNT_LOOKUPS))
        since = sum(1 for lane in (2 * feed, 2 * feed + 1) for e in env.handler.accepted[lane] if e.accept_cycle >= first)
        assert lookups == since, f"matcher {feed}: {lookups} lookups after the reset, {since} events accepted"

    # the configuration again, then a reset in the middle of a runt stream
    await program()
    stream = RuntStream(env)
    await stream.start()
    await ClockCycles(dut.clk, 6)
    now = await next_cycle(env)
    for lane in PORTS:
        for index in range(4):
            env.handler.inject(lane, env.ports[lane].next_tag - 4, 0xA000 + 8 * lane + index, 100,
                               earliest=now + index)
    await ClockCycles(dut.clk, 2)
    first = await env.reset(2)
    await ClockCycles(dut.clk, 8)
    await stream.stop()
    await env.wait_idle()
    for lane in PORTS:
        # runts from the first cycle after reset have tags from 0, and their entries are exact
        for index in range(9):
            env.handler.inject(lane, index, 0xB000 + 16 * lane + index, 20 * index)
    await env.wait_idle()
    env.finish()
    for lane in PORTS:
        got = injected(env, lane, range(0xB000 + 16 * lane, 0xB000 + 16 * lane + 9))
        assert [e.result.flags for e in got] == [0] * 9
        for index, e in enumerate(got):
            sof = env.tod.bus(first + index)[0] + bytes_to_ival(SFD_LANES[lane])
            assert e.result.time == sof + bytes_to_ival(20 * index), (lane, index)
        seen = await read_counters(env, lane)
        since = [e for e in env.handler.accepted[lane] if e.accept_cycle >= first]
        assert seen["CNT_EVENTS"] == len(since), (seen, len(since))
        rx = await read_rx_counters(env, lane)
        assert rx["CNT_FRAMES"] == env.ports[lane].frames and rx["LAST_TAG"] == env.ports[lane].last_tag


@cocotb.test()
async def test_tag_wrap(dut):
    """65,568 runts on all four ports take the tags round from 65,535 to 0 and on to 31, the last 160 with their
    tags compared. Events across the wrap find their own entries, and those naming a tag 64 frames away from
    the entry in their slot, on either side of the wrap, are stale."""
    env = await bring_up(dut, 70000)
    env.checker.monotonic = False
    total = 65_536 + 32
    tags = await env.runts(PORTS, total, SFD_LANES, unchecked=total - 160)
    assert all(tags[port] == (0, 31) for port in PORTS), tags
    await ClockCycles(dut.clk, 8)
    named = (0xFFFF, 0xFFE0, 0, 31, 0xFFC0, 32)
    for lane in PORTS:
        for index, tag in enumerate(named):
            env.handler.inject(lane, tag, 0x700 + 8 * lane + index, 60 + 9 * index)
    await env.wait_idle()
    env.finish()
    for lane in PORTS:
        got = injected(env, lane, range(0x700 + 8 * lane, 0x700 + 8 * lane + len(named)))
        assert [e.result.flags for e in got] == [0, 0, 0, 0, 2, 2], [e.result.flags for e in got]
        assert all(e.result.time is not None for e in got[:4])
    await check_counters(env)
