"""Hard reset at the top level: alone, in mid-traffic, and with accesses in the first cycle after it."""

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from env import N_FEED_PORTS, TestbenchError, bring_up, power_up, sample
from expect import R, reset_values
from test_csr import TimeReads, read_full_time
from test_csr_timing import address as timing_address
from test_csr_timing import table as timing_table

from lh_model import records as rec
from lh_model.grandmaster import Grandmaster
from lh_model.matcher import MatchMsg, MatcherModel


async def check_reset_values(env, skip=()):
    problems = []
    for addr, (name, value) in sorted(reset_values().items()):
        if name in skip:
            continue
        seen = await env.csr.read(addr)
        if seen != value:
            problems.append(f"{name} ({addr:#05x}) reads {seen:#x}, reset value {value:#x}")
    assert not problems, "; ".join(problems)


async def check_timing_reset_values(env):
    problems = []
    for name, value, _, _ in timing_table():
        seen = await env.csr.read(timing_address(name))
        if seen != value:
            problems.append(f"{name} reads {seen:#x}, reset value {value:#x}")
    assert not problems, "; ".join(problems)


class QuietCheck:
    """Outputs of an idle block after reset, sampled in every cycle: every valid output, o_pps and o_irq low, the
    event readies high, and the register port's readies low in the first cycle and high from the second."""

    def __init__(self, env, first):
        dut = env.dut
        self.env = env
        self.first = first
        self.low = [dut.csr_bvalid, dut.csr_rvalid, dut.axi_awvalid, dut.axi_wvalid, dut.axi_arvalid,
                    dut.tim_tx_tvalid, dut.pps, dut.irq]
        self.low += [getattr(dut, f"feed{port}_tag_valid") for port in range(N_FEED_PORTS)]
        self.low += [getattr(dut, f"stamp{lane}_valid") for lane in range(N_FEED_PORTS)]
        self.high = [getattr(dut, f"evt{lane}_ready") for lane in range(N_FEED_PORTS)]
        self.csr_ready = [dut.csr_awready, dut.csr_wready, dut.csr_arready]
        self.errors = []
        self.checked = 0

    async def run(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.env.dut.clk)
            cycle = self.env.cycle() - 1
            ready = 0 if cycle == self.first else 1
            for sig, want in ([(s, 0) for s in self.low] + [(s, 1) for s in self.high]
                              + [(s, ready) for s in self.csr_ready]):
                seen = sample(sig)
                if seen != want and len(self.errors) < 20:
                    self.errors.append(f"{sig._name} is {seen} in cycle {cycle}, expected {want}")
            self.checked += 1


async def disturb(env):
    """Move many registers and units away from their reset state."""
    await env.csr.write("LH_GLOBAL_SCRATCH", 0x5A5A_0001)
    await env.csr.write("LH_GLOBAL_IRQ_ENABLE", 0xFF)
    await env.csr.write("LH_GLOBAL_LINE_SEL", 0x5)
    await env.csr.write("LH_TOD_SLEW_RATE", 0x100)
    await env.csr.write("LH_TOD_ADDEND_FRAC", 0x0100_0000)
    await env.csr.write("LH_TOD_ADDEND_NS", 3)
    await env.step(12_345 << 16)
    await env.csr.write("LH_TOD_UTC_PENDING", 5)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_LO", 0)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_HI", 0)
    await env.csr.write("LH_TOD_CTRL", 1)
    await env.slew(-(1000 << 16))
    await env.csr.write(R.LH_RX_REG(2, R.LH_RX_RX_LATENCY), 0x1234)
    await env.csr.write(R.LH_MATCH_REG(1, R.LH_MATCH_AGE_OUT_NS), 77)
    await env.csr.write(R.LH_HIST_REG(0, R.LH_HIST_LAT_SHIFT), 3)
    await env.csr.write("LH_DMA_FLUSH_TIME", 9)
    await read_full_time(env)


# Must stay the first test of the suite, because only the first test of a run sees the random start state
@cocotb.test()
async def test_reset_one_cycle_power_up(dut):
    """From the random start state, i_rst_n low at the first clock edge only, then every input idle for 3,000
    cycles: every valid output, o_pps and o_irq stay low, the event readies are high from cycle 0 and the register
    port's readies from cycle 1, no assertion fires, and then every register reads its reset value and the time
    reads from zero."""
    env = await power_up(dut, 8000)
    quiet = QuietCheck(env, 0)
    await quiet.run(3000)
    assert quiet.checked == 3000 and not quiet.errors, quiet.errors
    times = TimeReads(env)
    await check_reset_values(env)
    await check_timing_reset_values(env)
    await read_full_time(env)
    assert times.checked >= 6 and not times.errors, times.errors
    env.finish()


@cocotb.test()
async def test_reset_alone(dut):
    """After traffic and register changes, a hard reset on its own returns every register to its reset value,
    restarts time at zero in epoch 0 and tags at 0, and empties the SOF tables."""
    env = await bring_up(dut, 20000)
    env.send_feed_traffic(frames=3, seq_base=0x100)
    await disturb(env)
    await env.wait_idle()
    await env.reset(8)
    times = TimeReads(env)
    await check_reset_values(env)
    await read_full_time(env)
    assert times.checked >= 6 and not times.errors, times.errors
    # the SOF tables are empty: events naming tags of frames before the reset are stamped SOF bad
    for lane in range(N_FEED_PORTS):
        env.handler.inject(lane, 1, 0x77, 100)
    await env.wait_idle()
    assert all(env.handler.accepted[lane][-1].result.flags == 1 for lane in range(N_FEED_PORTS))
    # new frames get tags from 0 and exact stamps
    env.send_feed_traffic(frames=3, seq_base=0x200)
    await env.wait_idle()
    assert all(env.feeds[p].frames[-1].dut_tag == 2 for p in range(N_FEED_PORTS))
    env.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A hard reset while all four ports, the events, the register port and the record writer are busy."""
    await reset_mid_traffic(dut, one_cycle=False)


@cocotb.test()
async def test_reset_one_cycle_mid_traffic(dut):
    """A one-cycle hard reset while all four ports, the events, the register port and the record writer are busy,
    a Sync is on the timing port with the PTP engine enabled, and the event pin toggles with capture on. A register
    read and write presented in the first cycle after the reset are taken in the second, the read returns the reset
    value, every setting made before the reset reads its reset value, the pin captures nothing after it, and the
    records after it are checked as after the longer reset."""
    await reset_mid_traffic(dut, one_cycle=True)


async def reset_mid_traffic(dut, one_cycle):
    env = await bring_up(dut, 40000, memory=True)
    rng = env.rng
    await env.setup_ring(buffers=14, buf_len=8192, log2=4)
    timing = await TimingTraffic.start(env) if one_cycle else None
    env.send_feed_traffic(frames=24, seq_base=0x10000)
    stop = [False]
    hold = [False]
    resume = Event()
    register_errors = []

    async def register_traffic():
        expected = 0
        while not stop[0]:
            if hold[0]:
                await resume.wait()
                expected = None
            value = rng.getrandbits(32)
            try:
                await env.csr.write("LH_GLOBAL_SCRATCH", value)
                seen = await env.csr.read("LH_GLOBAL_SCRATCH")
            except TestbenchError:
                # an access cut by the reset; the register is back at zero
                expected = None
                await ClockCycles(env.dut.clk, 12)
                continue
            if expected is not None and seen != value:
                register_errors.append(f"SCRATCH read {seen:#x} after writing {value:#x}")
            expected = value

    task = cocotb.start_soon(register_traffic())
    if one_cycle:
        await ClockCycles(dut.clk, rng.randint(700, 1000))
        await timing.frame_on_wire()
        hold[0] = True
        first = await env.reset(1)
        timing.stop_syncs()
        await first_cycle_access(env, first)
        await check_settings_reset(env, TimingTraffic.SETTINGS)
        hold[0] = False
        resume.set()
    else:
        await ClockCycles(dut.clk, rng.randint(700, 1000))
        first = await env.reset(rng.randint(3, 12))
    reset_start = env.reset_windows[-1][0]
    if one_cycle:
        timing.check_on_wire(reset_start)
    # the ring again (its registers were reset), then events naming tags that only frames before the reset had
    await env.setup_ring(buffers=14, buf_len=8192, log2=4, buf_base=0x40_0000)
    for lane in range(N_FEED_PORTS):
        last_pre = max(f.model_tag for f in env.feeds[lane].frames if f.first_cycle < reset_start)
        # a sequence number the feeds used before the reset, the same on both lines of a feed
        env.handler.inject(lane, last_pre, 0x1_0005 + lane // 2, 200)
    env.send_feed_traffic(frames=6, seq_base=0x20000)
    await env.wait_idle(limit=20000)
    stop[0] = True
    await task
    await ClockCycles(dut.clk, 1500)  # records flushed and buffers timed out
    env.finish()
    assert not register_errors, register_errors[:5]
    # the frame cut by the reset, and the held events, are stamped SOF bad
    post = {}
    for lane in range(N_FEED_PORTS):
        for exp in env.handler.accepted[lane]:
            if exp.accept_cycle >= first:
                post[(lane, exp.result.seq)] = exp
    cut = [e for e in post.values() if e.event.frame.first_cycle is not None and e.event.frame.first_cycle < reset_start]
    assert cut and all(e.result.sof_bad for e in cut), "events of frames started before the reset"
    assert all(post[(lane, 0x1_0005 + lane // 2)].result.flags == 1 for lane in range(N_FEED_PORTS))
    # every record written after the reset comes from an event accepted after it, with its stamp flags
    found = env.ring_records()
    status = {name: await env.csr.read(name) for name in (
        "LH_DMA_STATUS", "LH_DMA_CNT_RECORDS", "LH_DMA_CNT_BURSTS", "LH_DMA_RING_HEAD", "LH_DMA_CNT_LOST_SRC0",
        "LH_DMA_CNT_DROP0", "LH_DMA_CNT_BAD_DESC", "LH_DMA_CNT_COMPLETIONS")}
    status["pairs0"] = await env.csr.read(R.LH_MATCH_REG(0, R.LH_MATCH_CNT_PAIRS))
    from collections import Counter

    kinds = Counter((r.rtype, r.source, r.fields.get("hdr", {}).get("reason")) for r in found)
    dut._log.info(f"record writer after the reset: {status}, {len(found)} records in the ring: {dict(kinds)}")
    dut._log.info(f"first records: {[(r.rtype, r.fields.get('seq')) for r in found[:10]]}")
    problems = []
    pairs = 0
    for record in found:
        if record.rtype not in (rec.REC_PAIR, rec.REC_SOLO):
            continue
        feed = record.source
        flags = record["hdr"]["flags"]
        seq = record["seq"]
        if record.rtype == rec.REC_PAIR:
            pairs += 1
            lines = [(0, (flags >> rec.RF_FLAGS_A) & 7), (1, (flags >> rec.RF_FLAGS_B) & 7)]
        else:
            line = (flags >> rec.RF_LINE_B) & 1
            shift = rec.RF_FLAGS_B if line else rec.RF_FLAGS_A
            lines = [(line, (flags >> shift) & 7)]
        for line, line_flags in lines:
            key = (2 * feed + line, seq)
            if key not in post:
                problems.append(f"record for seq {seq:#x} line {line} of feed {feed} has no event after the reset")
            elif post[key].result.flags != line_flags:
                problems.append(f"record for seq {seq:#x} line {line}: stamp flags {line_flags}, "
                                f"expected {post[key].result.flags}")
        if record.rtype == rec.REC_PAIR and flags >> rec.RF_SKEW_VALID & 1:
            if any(post.get((2 * feed + line, seq)) and post[(2 * feed + line, seq)].result.flags
                   for line in (0, 1)):
                problems.append(f"pair {seq:#x} has a valid skew with a flagged stamp")
    assert pairs > 0, "no pair record after the reset"
    injected = [r for r in found if r.rtype == rec.REC_PAIR and r["seq"] in (0x1_0005, 0x1_0006)]
    assert len(injected) == 2, f"pairs of the injected events: {injected}"
    for record in injected:
        flags = record["hdr"]["flags"]
        assert (flags >> rec.RF_FLAGS_A) & 7 == 1 and (flags >> rec.RF_FLAGS_B) & 7 == 1
        assert not flags >> rec.RF_SKEW_VALID & 1
        # Both copies were stamped from an invalid entry, so their records take the epoch, stamp, skew and exactness
        # of the matcher's rules like any other. The counter restarts at 0 with the reset and no step or set comes
        # after it, so the bus is in epoch 0 and second 0 when the pair is made.
        # Which copy is looked up second, and so RF_LINE_B, is decided by the lane FIFOs and the feed's arbiter,
        # which the ports do not show: a copy accepted a cycle earlier can wait behind more messages of its own lane.
        # So the record must match the pair made in one of the two orders.
        feed = record.source
        copies = [(lane, post[(lane, record["seq"])]) for lane in (2 * feed, 2 * feed + 1)]
        differences = []
        for order in (copies, copies[::-1]):
            model = MatcherModel(feed)
            for lane, exp in order:
                res = exp.result
                made = model.lookup(MatchMsg(feed, lane & 1, res.seq, res.time, res.epoch, res.latency,
                                             res.lat_valid, bool(exp.event.winner), res.flags), bus_epoch=0, bus_sec=0)
            (want,) = made
            differences.append(want.compare(record))
        if all(differences):
            for text in differences[0]:
                problems.append(f"pair {record['seq']:#x} of copies stamped from an invalid entry: {text}")
    assert status["LH_DMA_CNT_DROP0"] == 0
    assert not problems, problems[:8]
    if one_cycle:
        timing.stop_pin()
        assert timing.edges_after(first) > 20
        assert await env.csr.read("LH_PPS_STATUS") == 0
        assert await env.csr.read("LH_PPS_CNT_EVENTS") == 0


def present_access(dut, read_addr, write_addr, data):
    """A read and a write driven on the register port's pins, held until taken."""
    dut.csr_araddr.value = read_addr
    dut.csr_arvalid.value = 1
    dut.csr_rready.value = 1
    dut.csr_awaddr.value = write_addr
    dut.csr_awvalid.value = 1
    dut.csr_wdata.value = data
    dut.csr_wstrb.value = 0xF
    dut.csr_wvalid.value = 1
    dut.csr_bready.value = 1


async def check_first_cycle_access(env, first):
    """The access of present_access, held in cycle `first` after a reset: both are taken in the next cycle, the
    read answers the reset value 0 in first + 4 and the write in first + 3."""
    dut = env.dut
    seen = {"ar": None, "aw": None, "w": None, "r": None, "b": None, "rdata": None}
    for _ in range(12):
        await RisingEdge(dut.clk)
        cycle = env.cycle() - 1
        for name in ("ar", "aw", "w"):
            valid = getattr(dut, f"csr_{name}valid")
            if sample(valid) and sample(getattr(dut, f"csr_{name}ready")):
                seen[name] = cycle
                valid.value = 0
        if sample(dut.csr_rvalid) and seen["r"] is None:
            seen["r"] = cycle
            seen["rdata"] = sample(dut.csr_rdata)
        if sample(dut.csr_bvalid) and seen["b"] is None:
            seen["b"] = cycle
    env.csr.master.read_if.r_channel.clear()
    env.csr.master.write_if.b_channel.clear()
    assert seen["ar"] == first + 1 and seen["aw"] == first + 1 and seen["w"] == first + 1, seen
    assert seen["r"] == first + 4 and seen["rdata"] == 0, seen
    assert seen["b"] == first + 3, seen


async def first_cycle_access(env, first):
    """A read of IRQ_ENABLE and a write of SCRATCH presented in cycle `first`, the first cycle after a reset."""
    assert env.cycle() == first
    present_access(env.dut, R.LH_GLOBAL_IRQ_ENABLE, R.LH_GLOBAL_SCRATCH, 0x600D_F00D)
    await check_first_cycle_access(env, first)
    assert await env.csr.read("LH_GLOBAL_SCRATCH") == 0x600D_F00D


async def check_settings_reset(env, names):
    resets = {name: (addr, value) for addr, (name, value) in reset_values().items()}
    resets.update({name: (timing_address(name), value) for name, value, _, _ in timing_table()})
    problems = []
    for name in names:
        addr, value = resets[name]
        seen = await env.csr.read(addr)
        if seen != value:
            problems.append(f"{name} reads {seen:#x}, reset value {value:#x}")
    assert not problems, "; ".join(problems)


class TimingTraffic:
    """A grandmaster's Syncs every 150 cycles with the PTP engine enabled and its Delay_Reqs answered, event capture
    on with the pin toggling every five cycles, and settings of the histograms and the interrupts moved off their
    reset values."""

    SETTINGS = ("LH_GLOBAL_IRQ_ENABLE", "HIST0_LAT_SHIFT", "LH_DMA_CTRL", "LH_DMA_RING_BASE_LO", "LH_DMA_RING_LOG2",
                "LH_DMA_RING_TAIL", "LH_DMA_FLUSH_TIME", "LH_DMA_BUF_TIMEOUT", "LH_ENGINE_CTRL",
                "LH_ENGINE_DREQ_EVERY", "LH_PPS_CTRL")
    SYNC_SPACING = 150

    def __init__(self, env):
        self.env = env
        # logMessageInterval -21 keeps the engine's random Delay_Req delay below 128 cycles
        self.gm = Grandmaster(env.dut, seed=env.seed, log_interval=-21)
        self.gm.tx.in_reset = env.rst_low
        self.edges = []
        self.pin_task = None
        self.sync_task = None

    @classmethod
    async def start(cls, env):
        traffic = cls(env)
        traffic.gm.start()
        csr = env.csr
        await csr.write("LH_GLOBAL_IRQ_ENABLE", 0xFF)
        await csr.write(R.LH_HIST_REG(0, R.LH_HIST_LAT_SHIFT), 3)
        await csr.write("LH_ENGINE_DREQ_EVERY", 1)
        await csr.write("LH_ENGINE_CTRL", R.LH_ENGINE_CTRL_ENABLE_MASK | R.LH_ENGINE_CTRL_LEARN_MASK)
        await csr.write("LH_PPS_CTRL", R.LH_PPS_CTRL_EVT_ENABLE_MASK)
        traffic.pin_task = cocotb.start_soon(traffic._toggle_pin())
        traffic.start_syncs()
        return traffic

    async def _toggle_pin(self):
        dut = self.env.dut
        level = 0
        while True:
            await ClockCycles(dut.clk, 5)
            level ^= 1
            dut.ext_event.value = level
            if level:
                self.edges.append(self.env.cycle())

    def start_syncs(self):
        async def run():
            while True:
                self.gm.sync_nowait(at_cycle=self.env.cycle() + 2)
                await ClockCycles(self.env.dut.clk, self.SYNC_SPACING)

        self.sync_task = cocotb.start_soon(run())

    def stop_syncs(self):
        self.sync_task.cancel()

    async def frame_on_wire(self):
        """Wait until a frame on the timing port has at least three beats to go, so it spans the reset cycle of a
        reset decided now."""
        rx = self.gm.rx
        for _ in range(2 * self.SYNC_SPACING):
            if rx.current is not None and len(rx.beats) - rx.index >= 3:
                return
            await RisingEdge(self.env.dut.clk)
        raise TestbenchError("no frame on the timing port")

    def check_on_wire(self, reset_cycle):
        """A PTP frame was on the timing port across the reset cycle, after at least two whole ones and a Delay_Req
        of the block."""
        rx = self.gm.rx
        frames = rx.sent + ([rx.current] if rx.current is not None else [])
        across = [f.label for f in frames if f.cycle is not None and f.cycle < reset_cycle
                  and (f.last_cycle is None or f.last_cycle >= reset_cycle)]
        before = [f.label for f in rx.sent if f.last_cycle < reset_cycle]
        self.env.dut._log.info(f"timing port: {len(before)} frames before the reset, across it {across}, "
                               f"{len(self.gm.dreqs)} Delay_Reqs")
        assert across and len(before) >= 2 and self.gm.dreqs, (across, before, len(self.gm.dreqs))

    def stop_pin(self):
        self.pin_task.cancel()
        self.env.dut.ext_event.value = 0

    def edges_after(self, cycle):
        return len([edge for edge in self.edges if edge >= cycle])


@cocotb.test()
async def test_reset_first_cycle_access(dut):
    """A register read and write, an event and a frame presented in the first cycle after reset."""
    env = await bring_up(dut, 6000)
    await env.csr.write("LH_GLOBAL_SCRATCH", 0x1111_2222)
    env.events_in_reset = True
    reset_task = cocotb.start_soon(env.reset(6))
    await ClockCycles(dut.clk, 3)
    # held through the reset: an event, a read of SCRATCH and a write of IRQ_ENABLE
    env.handler.inject(0, 5, 0x4242, 120)
    present_access(dut, R.LH_GLOBAL_SCRATCH, R.LH_GLOBAL_IRQ_ENABLE, 0x3)
    first = await reset_task
    # a one-beat frame whose first beat is in the first cycle after reset
    await env.runt_burst(1, 1, lane=4, now=True)
    # the register port takes them one cycle after the first cycle, as specified
    await check_first_cycle_access(env, first)
    env.events_in_reset = False
    assert await env.csr.read("LH_GLOBAL_IRQ_ENABLE") == 3
    # the event held through the reset is taken in the first cycle and stamped SOF bad
    held = env.handler.accepted[0][-1]
    assert held.accept_cycle == first and held.result.flags == 1, (held.accept_cycle, first, held.result)
    # the frame that started in the first cycle got tag 0 and a good SOF entry
    env.handler.inject(1, 0, 0x4243, 10)
    await env.wait_idle()
    assert env.handler.accepted[1][-1].result.flags == 0
    assert env.handler.stamps[1][-1].time == env.handler.accepted[1][-1].result.time
    env.finish()


@cocotb.test()
async def test_reset_ready_low_in_first_reset_cycle(dut):
    """No port may accept a transfer in any cycle with i_rst_n low, the first one included: a register write
    presented in the cycle the reset starts must not be taken (it would be dropped without a response)."""
    env = await bring_up(dut, 4000)
    env.strict_reset = True
    reset_task = cocotb.start_soon(env.reset(6))
    await RisingEdge(dut.clk)  # the reset is decided now and starts in the next cycle
    dut.csr_awaddr.value = R.LH_GLOBAL_SCRATCH
    dut.csr_awvalid.value = 1
    dut.csr_wdata.value = 0x77
    dut.csr_wstrb.value = 0xF
    dut.csr_wvalid.value = 1
    dut.csr_bready.value = 1
    await reset_task
    dut.csr_awvalid.value = 0
    dut.csr_wvalid.value = 0
    await ClockCycles(dut.clk, 2)
    env.csr.master.write_if.b_channel.clear()
    env.finish()
