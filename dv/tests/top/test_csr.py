"""Registers at the top level: reset values, read/write, strobes, write-one-to-clear, group commits, the full-time
read, interrupts, backpressure and unmapped addresses."""

import cocotb
from cocotb.triggers import ClockCycles, Combine
from env import bring_up, sample

from expect import R, hist, lane_reg, match, reset_values, rx

from lh_model.tod import Ts, step_fields


# Registers written with random values and read back: (offset, implemented bits)
def rw_registers():
    regs_rw = [
        (R.LH_GLOBAL_SCRATCH, 0xFFFF_FFFF),
        (R.LH_GLOBAL_IRQ_ENABLE, R.LH_IRQ_ALL_MASK),
        (R.LH_GLOBAL_BYTE_TIME, 0xFFFF_FFFF),
        (R.LH_GLOBAL_LINE_SEL, 0xF),
        (R.LH_TOD_SLEW_RATE, 0xFFFF_FFFF),
        (R.LH_DMA_FLUSH_TIME, 0xFFFF),
        (R.LH_DMA_BUF_TIMEOUT, 0xFFFF_FFFF),
        (R.LH_DMA_IRQ_COUNT, 0xFF),
        (R.LH_DMA_IRQ_TIME, 0xFFFF_FFFF),
    ]
    for port in range(5):
        regs_rw.append((rx(port, "RX_LATENCY"), 0xFFFF_FFFF))
    for feed in range(2):
        regs_rw += [
            (match(feed, "AGE_OUT_NS"), 0xFFFF_FFFF),
            (hist(feed, "SNAP_PERIOD"), 0xFF),
            (hist(feed, "LAT_BASE"), 0xFFFF_FFFF),
            (hist(feed, "LAT_SHIFT"), 0x1F),
            (hist(feed, "SKEW_BASE"), 0xFFFF_FFFF),
            (hist(feed, "SKEW_SHIFT"), 0x1F),
        ]
    return regs_rw


class TimeReads:
    """Checks every full-time read against the model: TIME_NS is the bus of cycle a+1, the other words the copy
    latched by the last TIME_NS read."""

    def __init__(self, env):
        self.env = env
        self.latched = {"sec": 0, "subns": 0, "epoch": 0, "utc": 0}
        self.errors = []
        self.checked = 0
        self.times = []
        env.csr_read_hooks.append(self.on_read)

    def on_read(self, record):
        env = self.env
        addr = record.addr & 0xFFFC
        if addr == R.LH_TOD_TIME_NS:
            bus, epoch = env.tod.bus(record.ar_cycle + 1)
            offset, _ = env.tod.utc_state(record.ar_cycle)
            utc = (bus.sec - offset) % (1 << 48)
            self.latched = {"sec": bus.sec, "subns": bus.subns, "epoch": epoch, "utc": utc, "time": bus}
            expected = bus.ns
        elif addr == R.LH_TOD_TIME_SEC_LO:
            expected = self.latched["sec"] & 0xFFFF_FFFF
        elif addr == R.LH_TOD_TIME_SEC_HI:
            expected = self.latched["sec"] >> 32
        elif addr == R.LH_TOD_TIME_SUBNS:
            expected = self.latched["subns"] | (self.latched["epoch"] << 16)
        elif addr == R.LH_TOD_TIME_UTC_SEC_LO:
            expected = self.latched["utc"] & 0xFFFF_FFFF
        elif addr == R.LH_TOD_TIME_UTC_SEC_HI:
            expected = self.latched["utc"] >> 32
        else:
            return
        self.checked += 1
        if record.data != expected:
            self.errors.append(f"read of {addr:#x} accepted in cycle {record.ar_cycle}: {record.data:#x}, "
                               f"expected {expected:#x}")


async def read_full_time(env):
    words = [await env.csr.read(name) for name in ("LH_TOD_TIME_NS", "LH_TOD_TIME_SEC_LO", "LH_TOD_TIME_SEC_HI",
                                                  "LH_TOD_TIME_SUBNS", "LH_TOD_TIME_UTC_SEC_LO",
                                                  "LH_TOD_TIME_UTC_SEC_HI")]
    ns, sec_lo, sec_hi, subns, utc_lo, utc_hi = words
    return Ts((sec_hi << 32) | sec_lo, ns, subns & 0xFFFF), subns >> 16, (utc_hi << 32) | utc_lo


@cocotb.test()
async def test_csr_reset_values(dut):
    """Every register reads its reset value through the header's offsets; unlisted addresses read zero."""
    env = await bring_up(dut, 8000)
    times = TimeReads(env)
    problems = []
    for addr, (name, value) in sorted(reset_values().items()):
        seen = await env.csr.read(addr)
        if seen != value:
            problems.append(f"{name} ({addr:#05x}) reads {seen:#x}, reset value {value:#x}")
    # the latch holds zero until the first TIME_NS read, which then returns the live time
    await read_full_time(env)
    assert not problems, "; ".join(problems)
    assert times.checked == 11 and not times.errors, times.errors
    # a sample of unlisted addresses inside and between the blocks
    for addr in (0x00C, 0x018, 0x028, 0x0FC, 0x118, 0x138, 0x174, 0x1A8, 0x1C8, 0x1FC, 0x218, 0x2A0, 0x31C,
                 0x380, 0x43C, 0x47C, 0x500 + 0x2C, 0x5FC, 0x668, 0xC00, 0x1000, 0xFFFC):
        assert await env.csr.read(addr) == 0, f"unmapped {addr:#x} reads nonzero"
    env.finish()


@cocotb.test()
async def test_csr_read_write(dut):
    """Random values through every read-write register, byte strobes, unmapped writes, and read-only registers."""
    env = await bring_up(dut, 20000)
    rng = env.rng
    written = {}
    for addr, mask in rw_registers():
        value = rng.getrandbits(32)
        if addr == R.LH_GLOBAL_BYTE_TIME:
            value = 5_000_000 + rng.randint(0, 1_000_000)
        await env.csr.write(addr, value)
        written[addr] = value & mask
    for addr, mask in rw_registers():
        seen = await env.csr.read(addr)
        assert seen == written[addr], f"{addr:#x} reads {seen:#x}, wrote {written[addr]:#x}"
    # command-and-level registers: the level bit reads back, the command bits read zero
    for addr in (match(0, "CTRL"), match(1, "CTRL"), hist(0, "CTRL"), hist(1, "CTRL")):
        await env.csr.write(addr, 0)
        assert await env.csr.read(addr) == 0
        await env.csr.write(addr, 0x100)
        assert await env.csr.read(addr) == 0x100
    await env.csr.write(R.LH_DMA_RING_LOG2, 12)
    assert await env.csr.read(R.LH_DMA_RING_LOG2) == 12
    # byte strobes: a one-byte write changes only its lane
    await env.csr.write(R.LH_GLOBAL_SCRATCH, 0x11223344)
    for lane, byte in enumerate((0xA1, 0xB2, 0xC3, 0xD4)):
        resp = await env.csr.master.write(R.LH_GLOBAL_SCRATCH + lane, bytes([byte]))
        assert int(resp.resp) == 0
    assert await env.csr.read(R.LH_GLOBAL_SCRATCH) == 0xD4C3B2A1
    resp = await env.csr.master.write(R.LH_GLOBAL_SCRATCH + 2, bytes([0x5A, 0x6B]))
    assert int(resp.resp) == 0
    assert await env.csr.read(R.LH_GLOBAL_SCRATCH) == 0x6B5AB2A1
    # read-only registers ignore writes
    for addr in (R.LH_GLOBAL_ID, R.LH_GLOBAL_VERSION, R.LH_TOD_CNT_STEP, R.LH_TOD_ADDEND_CUR_NS,
                 lane_reg(2, "CNT_EVENTS"), rx(1, "CNT_FRAMES"), match(1, "HIGH_SEQ"), R.LH_DMA_RING_HEAD):
        before = await env.csr.read(addr)
        await env.csr.write(addr, 0xFFFF_FFFF)
        assert await env.csr.read(addr) == before, f"read-only {addr:#x} changed"
    # unmapped writes are answered OKAY and change nothing
    for addr in (0x00C, 0x1FC, 0x2A0, 0xD00, 0xFFFC):
        await env.csr.write(addr, 0xDEAD_BEEF)
        assert await env.csr.read(addr) == 0
    assert await env.csr.read(R.LH_GLOBAL_SCRATCH) == 0x6B5AB2A1
    env.finish()


@cocotb.test()
async def test_csr_group_commit(dut):
    """A multi-word group has no effect until its highest word; its words read the value in force."""
    env = await bring_up(dut, 20000)
    times = TimeReads(env)
    # addend: 3.05 ns, inside the clamp range
    frac = 0x0CCC_CCCD
    await env.csr.write("LH_TOD_ADDEND_FRAC", frac)
    assert await env.csr.read("LH_TOD_ADDEND_FRAC") == 0
    assert await env.csr.read("LH_TOD_ADDEND_CUR_FRAC") == 0
    await ClockCycles(dut.clk, 20)
    assert await env.csr.read("LH_TOD_ADDEND_CUR_FRAC") == 0
    await env.csr.write("LH_TOD_ADDEND_NS", 3)
    assert await env.csr.read("LH_TOD_ADDEND_FRAC") == frac
    assert await env.csr.read("LH_TOD_ADDEND_CUR_FRAC") == frac
    assert await env.csr.read("LH_TOD_ADDEND_CUR_NS") == 3
    assert await env.csr.read("LH_TOD_CNT_ADDEND_CLAMP") == 0
    # clamp range: staged words do nothing until ADDEND_MAX_NS; then 3.05 ns is clamped to 3.02 ns
    await env.csr.write("LH_TOD_ADDEND_MIN_FRAC", 0)
    await env.csr.write("LH_TOD_ADDEND_MIN_NS", 3)
    await env.csr.write("LH_TOD_ADDEND_MAX_FRAC", 0x051E_B852)
    assert await env.csr.read("LH_TOD_ADDEND_MIN_NS") == 2
    assert await env.csr.read("LH_TOD_ADDEND_CUR_FRAC") == frac
    await env.csr.write("LH_TOD_ADDEND_MAX_NS", 3)
    assert await env.csr.read("LH_TOD_ADDEND_MIN_NS") == 3
    assert await env.csr.read("LH_TOD_ADDEND_MAX_FRAC") == 0x051E_B852
    assert await env.csr.read("LH_TOD_ADDEND_CUR_FRAC") == 0x051E_B852
    assert await env.csr.read("LH_TOD_CNT_ADDEND_CLAMP") == 1
    # step: three staged words change nothing, the fourth steps; committing again repeats the step
    sec, ns_part, subns = step_fields(-int(1.5 * 65536))
    await env.csr.write("LH_TOD_STEP_SUBNS", subns)
    await env.csr.write("LH_TOD_STEP_NS", ns_part)
    await env.csr.write("LH_TOD_STEP_SEC_LO", sec & 0xFFFF_FFFF)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_CNT_STEP") == 0
    assert await env.csr.read("LH_TOD_STATUS") == 0
    assert await env.csr.read("LH_TOD_STEP_NS") == 0
    await read_full_time(env)
    await env.csr.write("LH_TOD_STEP_SEC_HI", (sec >> 32) & 0xFFFF)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_CNT_STEP") == 1
    assert await env.csr.read("LH_TOD_STEP_NS") == ns_part
    assert await env.csr.read("LH_TOD_STEP_SEC_HI") == 0xFFFF
    await env.csr.write("LH_TOD_STEP_SEC_HI", 0xFFFF)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_CNT_STEP") == 2
    assert (await env.csr.read("LH_TOD_STATUS") >> 4) & 0xF == 2
    await read_full_time(env)
    # set: nothing until SET_SEC_HI
    await env.csr.write("LH_TOD_SET_SUBNS", 0x1234)
    await env.csr.write("LH_TOD_SET_NS", 999_999_000)
    await env.csr.write("LH_TOD_SET_SEC_LO", 0x0000_0100)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_CNT_SET") == 0
    await env.csr.write("LH_TOD_SET_SEC_HI", 0x0002)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_CNT_SET") == 1
    t, epoch, _ = await read_full_time(env)
    assert t.sec in (0x2_0000_0100, 0x2_0000_0101) and epoch == 3
    # slew: nothing until SLEW_AMT_HI
    await env.csr.write("LH_TOD_SLEW_RATE", 0x1000_0000)
    await env.csr.write("LH_TOD_SLEW_AMT_LO", (-(300 << 16)) & 0xFFFF_FFFF)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_STATUS") & 1 == 0
    await env.csr.write("LH_TOD_SLEW_AMT_HI", 0xFFFF_FFFF)
    assert await env.csr.read("LH_TOD_STATUS") & 1 == 1
    lo = await env.csr.read("LH_TOD_SLEW_REMAIN_LO")
    hi = await env.csr.read("LH_TOD_SLEW_REMAIN_HI")
    assert hi == 0xFFFF_FFFF and lo >= (-(300 << 16)) & 0xFFFF_FFFF
    await read_full_time(env)
    # UTC change: the offset in force moves only with the commit, at the second given
    await env.csr.write("LH_TOD_UTC_PENDING", 37)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_LO", 0)
    await ClockCycles(dut.clk, 10)
    assert await env.csr.read("LH_TOD_UTC_OFFSET") == 0
    assert await env.csr.read("LH_TOD_UTC_PENDING") == 0
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_HI", 0)
    await ClockCycles(dut.clk, 4)
    assert await env.csr.read("LH_TOD_UTC_OFFSET") == 37
    assert await env.csr.read("LH_TOD_UTC_PENDING") == 37
    _, _, utc = await read_full_time(env)
    # a change scheduled for a later second stays pending
    await env.csr.write("LH_TOD_UTC_PENDING", (-2) & 0xFFFF)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_LO", 0x0000_0200)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_HI", 0x0002)
    assert await env.csr.read("LH_TOD_STATUS") & 2 == 2
    assert await env.csr.read("LH_TOD_UTC_OFFSET") == 37
    assert await env.csr.read("LH_TOD_UTC_PENDING") == 0xFFFF_FFFE
    # ring base: a level, taken with the high word
    await env.csr.write("LH_DMA_RING_BASE_LO", 0x0004_0000)
    assert await env.csr.read("LH_DMA_RING_BASE_LO") == 0
    await env.csr.write("LH_DMA_RING_BASE_HI", 0x1)
    assert await env.csr.read("LH_DMA_RING_BASE_LO") == 0x0004_0000
    assert await env.csr.read("LH_DMA_RING_BASE_HI") == 1
    await read_full_time(env)
    assert times.checked >= 30 and not times.errors, times.errors
    env.finish()


@cocotb.test()
async def test_csr_full_time_read(dut):
    """Full-time reads while time runs with a fractional addend and rolls over a second: the six words of a read
    belong to one bus time, each matches the model, and successive reads never go backward."""
    env = await bring_up(dut, 30000)
    times = TimeReads(env)
    await env.csr.write("LH_TOD_ADDEND_FRAC", 0x1234_5679)  # 3.071 ns
    await env.csr.write("LH_TOD_ADDEND_NS", 3)
    await env.csr.write("LH_TOD_UTC_PENDING", 37)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_LO", 0)
    await env.csr.write("LH_TOD_UTC_APPLY_SEC_HI", 0)
    await env.set_time(Ts(0x1_2345_6789, 999_997_000, 0x8000))
    await ClockCycles(dut.clk, 10)
    previous = None
    seconds = set()
    for index in range(60):
        time, epoch, utc = await read_full_time(env)
        assert epoch == 1
        assert utc == time.sec - 37
        if previous is not None:
            assert time > previous, f"read {index}: {time} after {previous}"
        previous = time
        seconds.add(time.sec)
        if index % 7 == 3:
            # a read of another word in between does not disturb the latch
            await env.csr.read("LH_GLOBAL_SCRATCH")
    assert seconds == {0x1_2345_6789, 0x1_2345_678A}
    assert times.checked == 360 and not times.errors, times.errors[:5]
    env.finish()


@cocotb.test()
async def test_csr_irq_w1c(dut):
    """Interrupt status bits: set by their sources, write-one-to-clear, strobes, o_irq from the enables."""
    env = await bring_up(dut, 20000)
    irq_seen = []
    env.cycle_hooks.append(lambda edge: irq_seen.append((edge - 1, sample(dut.irq))))
    # snapshot: status bit 7, snapshot registers from the bus of the pulse cycle
    await env.csr.write("LH_TOD_CTRL", 1)
    pulse, bus = env.snapshots[-1]
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") == 0x80
    assert await env.csr.read("LH_TOD_SNAP_NS") == bus.time.ns
    assert await env.csr.read("LH_TOD_SNAP_SUBNS") == bus.time.subns | (bus.epoch << 16)
    assert await env.csr.read("LH_TOD_STATUS") & 0x100
    assert all(level == 0 for _, level in irq_seen)
    # a refused step (ns of 10^9): status bit 4 and the refusal counter
    await env.csr.write("LH_TOD_STEP_NS", 1_000_000_000)
    await env.csr.write("LH_TOD_STEP_SEC_HI", 0)
    await ClockCycles(dut.clk, 4)
    assert await env.csr.read("LH_TOD_CNT_STEP_REFUSED") == 1
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") == 0x90
    # a frame without its sideband on port 2: status bit 5; an event naming an empty entry: bit 6
    from lh_model.frames import build_frame

    env.handler.enabled[2] = False
    env.feeds[2].send(build_frame([1], 1, 0, 2).data, sideband=False)
    await env.wait_idle()
    env.handler.inject(3, 9, 99, 73, feed=1)
    await env.wait_idle()
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") == 0xF0
    # enabling raises o_irq two cycles after the enable is in force
    await env.csr.write("LH_GLOBAL_IRQ_ENABLE", 0x20)
    h = env.csr_writes[-1].cycle
    await ClockCycles(dut.clk, 4)
    level = dict(irq_seen)
    assert level[h + 2] == 0 and level[h + 3] == 1, [(c, level.get(c)) for c in range(h, h + 5)]
    # writing zero clears nothing, a one with its strobe low clears nothing
    await env.csr.write("LH_GLOBAL_IRQ_STATUS", 0)
    await env.csr.master.write(R.LH_GLOBAL_IRQ_STATUS + 1, bytes([0xFF]))
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") == 0xF0
    # clearing the enabled bit lowers o_irq in h+3
    await env.csr.write("LH_GLOBAL_IRQ_STATUS", 0x20)
    h = env.csr_writes[-1].cycle
    await ClockCycles(dut.clk, 4)
    level = dict(irq_seen)
    assert level[h + 2] == 1 and level[h + 3] == 0, [(c, level.get(c)) for c in range(h, h + 5)]
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") == 0xD0
    # an enabled source that pulses later raises o_irq again, two cycles after its pulse
    await env.csr.write("LH_GLOBAL_IRQ_ENABLE", 0x80)
    await env.csr.write("LH_TOD_CTRL", 1)
    pulse, _ = env.snapshots[-1]
    await ClockCycles(dut.clk, 6)
    level = dict(irq_seen)
    # snap_req in cycle k sets evt_snap in k+1, the status bit at the end of k+1 (already set here)
    assert all(level[c] == 1 for c in range(pulse, pulse + 5))
    await env.csr.write("LH_GLOBAL_IRQ_STATUS", 0xFF)
    assert await env.csr.read("LH_GLOBAL_IRQ_STATUS") == 0
    await ClockCycles(dut.clk, 4)
    assert sample(dut.irq) == 0
    await env.csr.write("LH_TOD_CTRL", 1)
    pulse, _ = env.snapshots[-1]
    await ClockCycles(dut.clk, 6)
    level = dict(irq_seen)
    assert level[pulse + 2] == 0 and level[pulse + 3] == 1, [(c, level.get(c)) for c in range(pulse, pulse + 5)]
    env.finish()


class ProtocolWatch:
    """Cycle checks of the register port: one write and one read outstanding, BVALID in h+2, RVALID in a+3,
    responses held until taken, and OKAY everywhere."""

    def __init__(self, env):
        self.env = env
        self.errors = []
        self.writes_open = 0
        self.reads_open = 0
        self.aw = None
        self.w = None
        self.last_ar = None
        self.b_due = None
        self.r_due = None
        self.prev_b = (0, None)
        self.prev_r = (0, None)
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, edge):
        dut = self.env.dut
        cycle = edge - 1
        if self.env.rst_low(cycle):
            return
        aw = sample(dut.csr_awvalid) == 1 and sample(dut.csr_awready) == 1
        w = sample(dut.csr_wvalid) == 1 and sample(dut.csr_wready) == 1
        ar = sample(dut.csr_arvalid) == 1 and sample(dut.csr_arready) == 1
        bvalid, bready = sample(dut.csr_bvalid), sample(dut.csr_bready)
        rvalid, rready = sample(dut.csr_rvalid), sample(dut.csr_rready)
        if aw:
            if self.aw is not None:
                self.errors.append(f"second write address accepted in cycle {cycle}")
            self.aw = cycle
        if w:
            if self.w is not None:
                self.errors.append(f"second write data accepted in cycle {cycle}")
            self.w = cycle
        if self.aw is not None and self.w is not None and self.b_due is None:
            self.b_due = max(self.aw, self.w) + 2
        if bvalid and self.b_due is not None and cycle < self.b_due:
            self.errors.append(f"BVALID in cycle {cycle}, due in {self.b_due}")
        if self.b_due is not None and cycle == self.b_due and not bvalid:
            self.errors.append(f"no BVALID in cycle {cycle}")
        if bvalid and sample(dut.csr_bresp) != 0:
            self.errors.append(f"BRESP {sample(dut.csr_bresp)} in cycle {cycle}")
        if self.prev_b[0] and not bvalid:
            self.errors.append(f"BVALID dropped before the handshake in cycle {cycle}")
        if bvalid and bready:
            self.aw = self.w = self.b_due = None
            self.prev_b = (0, None)
        else:
            self.prev_b = (bvalid, None)
        if ar:
            if self.r_due is not None:
                self.errors.append(f"second read accepted in cycle {cycle}")
            self.r_due = cycle + 3
        rdata = sample(dut.csr_rdata)
        if rvalid and self.r_due is not None and cycle < self.r_due:
            self.errors.append(f"RVALID in cycle {cycle}, due in {self.r_due}")
        if self.r_due is not None and cycle == self.r_due and not rvalid:
            self.errors.append(f"no RVALID in cycle {cycle}")
        if rvalid and sample(dut.csr_rresp) != 0:
            self.errors.append(f"RRESP {sample(dut.csr_rresp)} in cycle {cycle}")
        if self.prev_r[0] and (not rvalid or rdata != self.prev_r[1]):
            self.errors.append(f"R changed before the handshake in cycle {cycle}")
        if rvalid and rready:
            self.r_due = None
            self.prev_r = (0, None)
        else:
            self.prev_r = (rvalid, rdata)


@cocotb.test()
async def test_csr_backpressure(dut):
    """Random ready on B and R, reads and writes in parallel: every value right, the handshake rules kept."""
    env = await bring_up(dut, 40000)
    watch = ProtocolWatch(env)
    env.csr.set_backpressure(env.rng, b_ready=0.6, r_ready=0.6)
    targets = [R.LH_GLOBAL_SCRATCH, rx(0, "RX_LATENCY"), rx(3, "RX_LATENCY"), match(1, "AGE_OUT_NS"),
               hist(0, "LAT_BASE"), R.LH_DMA_IRQ_TIME]
    initial = {addr: await env.csr.read(addr) for addr in targets}
    rng = env.rng
    mismatches = []
    checked = [0]

    def value_at(addr, ar_cycle):
        # a read accepted in cycle a sees the writes whose last handshake h came before a
        value = initial[addr]
        for wr in env.csr_writes:
            if wr.addr == addr and wr.cycle < ar_cycle:
                value = wr.data
        return value

    def on_read(record):
        if record.addr in initial:
            checked[0] += 1
            expected = value_at(record.addr, record.ar_cycle)
            if record.data != expected:
                mismatches.append(f"{record.addr:#x} read in cycle {record.ar_cycle}: {record.data:#x}, "
                                  f"expected {expected:#x}")

    env.csr_read_hooks.append(on_read)

    async def writer():
        for _ in range(80):
            await env.csr.write(rng.choice(targets), rng.getrandbits(32))

    async def reader():
        for _ in range(80):
            await env.csr.read(rng.choice(targets))

    async def clock_reader():
        for _ in range(30):
            await read_full_time(env)

    times = TimeReads(env)
    await Combine(cocotb.start_soon(writer()), cocotb.start_soon(reader()), cocotb.start_soon(clock_reader()))
    env.csr.clear_backpressure()
    for addr in targets:
        await env.csr.read(addr)
    assert checked[0] == 80 + len(targets) and not mismatches, mismatches[:5]
    assert not watch.errors, watch.errors[:5]
    assert not times.errors, times.errors[:5]
    env.finish()
