"""Unit tests of the register block against the register model of csr_bench."""

import random

import cocotb

from csr_bench import PDELAY_LAST, Bench, unpack

SEED_SALT = 0x5C5


def make_bench(dut, watchdog=20000):
    seed = cocotb.RANDOM_SEED ^ SEED_SALT
    bench = Bench(dut, random.Random(seed), watchdog=watchdog)
    bench.start()
    return bench


def latch_of(bench, cycle):
    tod = bench.tod_at(cycle)
    utc = bench.utc_at(cycle)
    return dict(
        TIME_NS=tod["now"]["ns"],
        TIME_SEC_LO=tod["now"]["sec"] & 0xFFFFFFFF,
        TIME_SEC_HI=tod["now"]["sec"] >> 32,
        TIME_SUBNS=tod["now"]["subns"] | tod["epoch"] << 16,
        TIME_UTC_SEC_LO=utc & 0xFFFFFFFF,
        TIME_UTC_SEC_HI=utc >> 32,
    )


class Checker:
    """Keeps the full-time latch and the peer delay exchange latch, and compares reads with the register model."""

    def __init__(self, bench):
        self.bench = bench
        self.latch = {}
        self.reset()

    def reset(self):
        self.latch = dict(TIME_NS=0, TIME_SEC_LO=0, TIME_SEC_HI=0, TIME_SUBNS=0, TIME_UTC_SEC_LO=0, TIME_UTC_SEC_HI=0,
                          PDELAY=unpack(PDELAY_LAST, 0))

    def take(self, op, status):
        """Latches that a read accepted in cycle op.ar_hs loads, with the unit status it samples."""
        header = self.bench.header
        if op.addr & ~3 == header["LH_TOD_TIME_NS"]:
            self.latch.update(latch_of(self.bench, op.ar_hs))
        if op.addr & ~3 == header["LH_PDELAY_LAST_SEQ"]:
            self.latch["PDELAY"] = status["pdelay"]["last"]

    def expect(self, op):
        bench = self.bench
        decode = op.ar_hs + 1
        self.take(op, bench.status)
        status = dict(bench.status)
        status["epoch"] = bench.tod_at(decode - 1)["epoch"]
        return bench.model.read(op.addr, status, self.latch)

    async def check_read(self, addr, **delays):
        op = await self.bench.read(addr, **delays)
        expected = self.expect(op)
        assert op.data == expected, f"read 0x{addr:03x}: got 0x{op.data:08x}, expected 0x{expected:08x}"
        return op.data


def check_cfg(bench):
    """Configuration outputs against the values the registers hold."""
    expected = bench.model.expected_cfg()
    cfg = bench.cfg
    for name, value in expected["tod"].items():
        assert cfg["tod"][name] == value, f"tod_cfg.{name}: {cfg['tod'][name]} expected {value}"
    assert cfg["byte_time"] == expected["byte_time"], "byte time"
    for unit in ("tsrx", "stamp", "match", "hist"):
        for index, item in enumerate(expected[unit]):
            for name, value in item.items():
                seen = cfg[unit][index][name]
                assert seen == value, f"{unit}[{index}].{name}: {seen} expected {value}"
    for name, value in expected["dma"].items():
        assert cfg["dma"][name] == value, f"dma_cfg.{name}: {cfg['dma'][name]} expected {value}"
    for name, value in expected["pdelay"].items():
        assert cfg["pdelay"][name] == value, f"pdelay_cfg.{name}: {cfg['pdelay'][name]} expected {value}"


def all_addresses(bench):
    return sorted(bench.model.regs)


@cocotb.test()
async def test_reset_values(dut):
    """Every register and configuration output after reset, and no accepted transfer during reset."""
    bench = make_bench(dut)
    await bench.reset()
    for cycle, out in bench.reset_log:
        assert not (out["csr_awready"] or out["csr_wready"] or out["csr_arready"]), f"ready in reset, cycle {cycle}"
        assert not (out["csr_bvalid"] or out["csr_rvalid"] or out["irq"]), f"valid in reset, cycle {cycle}"
    check_cfg(bench)
    checker = Checker(bench)
    for addr in all_addresses(bench):
        if addr == bench.header["LH_TOD_TIME_NS"]:
            continue
        await checker.check_read(addr)
    assert not bench.pulses, f"pulses after reset: {bench.pulses}"


@cocotb.test()
async def test_register_access(dut):
    """Random writes with random strobes to every writable register; reads, configuration and pulses follow."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    rng = bench.rng
    writable = bench.model.writable()
    for _ in range(400):
        addr = rng.choice(writable)
        strb = rng.choice([0xF, 0xF, 0xF, rng.getrandbits(4)])
        await bench.write(addr, rng.getrandbits(32), strb)
        check_cfg(bench)
        await checker.check_read(rng.choice(all_addresses(bench)))
        await checker.check_read(addr)
    for addr in all_addresses(bench):
        await checker.check_read(addr)


@cocotb.test()
async def test_commit_groups(dut):
    """A group takes effect only on its highest word, with one pulse in the cycle BVALID rises."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    rng = bench.rng
    groups = [
        (["LH_TOD_ADDEND_FRAC"], "LH_TOD_ADDEND_NS"),
        (["LH_TOD_ADDEND_MIN_FRAC", "LH_TOD_ADDEND_MIN_NS", "LH_TOD_ADDEND_MAX_FRAC"], "LH_TOD_ADDEND_MAX_NS"),
        (["LH_TOD_STEP_SUBNS", "LH_TOD_STEP_NS", "LH_TOD_STEP_SEC_LO"], "LH_TOD_STEP_SEC_HI"),
        (["LH_TOD_SET_SUBNS", "LH_TOD_SET_NS", "LH_TOD_SET_SEC_LO"], "LH_TOD_SET_SEC_HI"),
        (["LH_TOD_SLEW_AMT_LO"], "LH_TOD_SLEW_AMT_HI"),
        (["LH_TOD_UTC_PENDING", "LH_TOD_UTC_APPLY_SEC_LO"], "LH_TOD_UTC_APPLY_SEC_HI"),
        (["LH_DMA_RING_BASE_LO"], "LH_DMA_RING_BASE_HI"),
    ]
    for _ in range(3):
        for staged, commit in groups:
            before = bench.cfg
            for name in rng.sample(staged, len(staged)):
                await bench.write(h[name], rng.getrandbits(32))
                # Nothing moves before the commit word, and the value in force reads back unchanged
                assert bench.cfg["tod"] == before["tod"] and bench.cfg["dma"] == before["dma"], name
                await checker.check_read(h[name])
            await bench.write(h[commit], rng.getrandbits(32))
            check_cfg(bench)
            for name in staged + [commit]:
                await checker.check_read(h[name])
    # A commit word with every strobe low still commits the staged words
    await bench.write(h["LH_TOD_STEP_NS"], 123_456_789)
    await bench.write(h["LH_TOD_STEP_SEC_HI"], 0xFFFF_FFFF, strb=0)
    check_cfg(bench)
    assert bench.cfg["tod"]["step_ns"] == 123_456_789


@cocotb.test()
async def test_interrupts(dut):
    """Status bits set by event pulses, write-one-to-clear, enables, the level output, and set winning a clear."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    status_addr = h["LH_GLOBAL_IRQ_STATUS"]
    enable_addr = h["LH_GLOBAL_IRQ_ENABLE"]
    all_mask = h["LH_IRQ_ALL_MASK"]
    rng = bench.rng

    # Each source alone sets its own bit, and irq follows status and enable one cycle later
    for source in range(8):
        bit = 1 << source
        pulse_cycle = bench.cycle + 2
        bench.irq_plan[pulse_cycle] = bit
        await bench.cycles(4)
        bench.model.set_irq(bit)
        assert await checker.check_read(status_addr) == bit
        assert bench.irq_log[pulse_cycle + 2] == 0, "irq without enable"
        await bench.write(enable_addr, bit)
        enable_cycle = bench.cycle
        await bench.cycles(3)
        assert bench.irq_log[bench.cycle] == 1, f"irq low with source {source} set and enabled"
        clear = await bench.write(status_addr, bit)
        await bench.cycles(3)
        assert bench.irq_log[clear.b_rise] == 1, "irq must stay high in the cycle the clear is acknowledged"
        assert bench.irq_log[clear.b_rise + 1] == 0, "irq must fall one cycle after the clear"
        assert await checker.check_read(status_addr) == 0
        assert enable_cycle < clear.b_rise

    # Exact latency: a pulse in cycle c shows in irq in cycle c + 2 when enabled
    await bench.write(enable_addr, all_mask)
    pulse_cycle = bench.cycle + 3
    bench.irq_plan[pulse_cycle] = 0x10
    await bench.cycles(6)
    assert bench.irq_log[pulse_cycle + 1] == 0 and bench.irq_log[pulse_cycle + 2] == 1
    bench.model.set_irq(0x10)
    await bench.write(status_addr, 0x10)
    await checker.check_read(status_addr)

    # W1C with partial strobes clears only written ones
    bench.irq_plan[bench.cycle + 2] = 0xFF
    await bench.cycles(4)
    bench.model.set_irq(0xFF)
    await bench.write(status_addr, 0x0F, strb=0x1)
    await checker.check_read(status_addr)
    await bench.write(status_addr, 0xF0, strb=0x2)
    await checker.check_read(status_addr)
    await bench.write(status_addr, 0xF0, strb=0x1)
    await checker.check_read(status_addr)

    # A set in the write's commit cycle wins over the clear of the same bit. With the bus idle, a write posted
    # now is accepted in the next cycle and performed in the one after, so the pulse is planned ahead.
    for _ in range(8):
        bit = 1 << rng.randrange(8)
        accept = bench.cycle + 1
        bench.irq_plan[accept + 1] = bit
        op = await bench.wait(bench.post_write(status_addr, 0xFF))
        assert op.aw_hs == accept and op.w_hs == accept, "an idle bus must accept the write at once"
        await bench.cycles(2)
        bench.model.write(status_addr, 0xFF, 0xF)
        bench.model.set_irq(bit)
        assert await checker.check_read(status_addr) == bit, "set must win over a clear in the same cycle"
        await bench.write(status_addr, bit)
        # A set in the handshake cycle, one before the write is performed, is cleared
        accept = bench.cycle + 1
        bench.irq_plan[accept] = bit
        op = await bench.wait(bench.post_write(status_addr, 0xFF))
        assert op.aw_hs == accept and op.w_hs == accept
        await bench.cycles(2)
        bench.model.set_irq(bit)
        bench.model.write(status_addr, 0xFF, 0xF)
        assert await checker.check_read(status_addr) == 0, "a set before the write is performed is cleared"
    assert not bench.pulses, f"pulses from interrupt writes: {bench.pulses}"


@cocotb.test()
async def test_time_latch(dut):
    """Reading TIME_NS latches the time; the other words return the latched copy while time runs on."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    rng = bench.rng
    words = ["LH_TOD_TIME_SEC_LO", "LH_TOD_TIME_SEC_HI", "LH_TOD_TIME_SUBNS", "LH_TOD_TIME_UTC_SEC_LO",
             "LH_TOD_TIME_UTC_SEC_HI"]
    previous = None
    for _ in range(40):
        await bench.cycles(rng.randrange(1, 200))
        await checker.check_read(h["LH_TOD_TIME_NS"], ar_delay=rng.randrange(3), r_delay=rng.randrange(3))
        for name in rng.sample(words, len(words)):
            await bench.cycles(rng.randrange(30))
            await checker.check_read(h[name], r_delay=rng.randrange(4))
        latched = (checker.latch["TIME_SEC_HI"] << 32 | checker.latch["TIME_SEC_LO"], checker.latch["TIME_NS"])
        if previous is not None:
            assert latched > previous, "full-time reads went backward"
        previous = latched
    # The test's bus crosses a second boundary within the run
    assert previous[0] > bench.tod_base_sec


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped addresses read zero with OKAY, and writes to them change nothing."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    rng = bench.rng
    mapped = set(bench.model.regs)
    holes = [0x00C, 0x018, 0x01C, 0x028, 0x0FC, 0x118, 0x11C, 0x138, 0x174, 0x1A8, 0x1C8, 0x1FC, 0x218, 0x21C,
             0x2A0, 0x2E0, 0x314, 0x380, 0x3FC, 0x43C, 0x47C, 0x4BC, 0x52C, 0x5FC, 0x668, 0x67C, 0x680, 0xC00,
             0xFFC, 0xFFFC, 0x8000]
    # The timing-path groups (0x700 to 0xBFF) sit in this block too, but their registers are tested at the top
    holes += [addr for addr in (rng.randrange(0x10000) & ~3 for _ in range(100)) if not 0x700 <= addr < 0xC00]
    holes = [addr for addr in holes if addr not in mapped]
    for addr in holes:
        await bench.write(addr, rng.getrandbits(32), rng.getrandbits(4))
        check_cfg(bench)
        op = await bench.read(addr)
        assert op.data == 0, f"unmapped 0x{addr:04x} read 0x{op.data:08x}"
    for addr in sorted(mapped):
        await checker.check_read(addr)
    # Low address bits select nothing: a byte address reads its word
    await bench.write(bench.header["LH_GLOBAL_SCRATCH"], 0xA5A5_5A5A)
    for low in range(4):
        await checker.check_read(bench.header["LH_GLOBAL_SCRATCH"] + low)


@cocotb.test()
async def test_read_write_same_cycle(dut):
    """A read accepted with the write's last handshake returns the old value; one cycle later, the new one."""
    bench = make_bench(dut)
    await bench.reset()
    h = bench.header
    scratch = h["LH_GLOBAL_SCRATCH"]
    old = 0x1111_1111
    await bench.write(scratch, old)
    orders = set()
    for gap in range(4):
        new = bench.rng.getrandbits(32)
        write = bench.post_write(scratch, new)
        read = bench.post_read(scratch, ar_delay=gap)
        await bench.wait(write)
        await bench.wait(read)
        bench.model.write(scratch, new, 0xF)
        await bench.cycles(2)
        bench.pulses.clear()
        last = max(write.aw_hs, write.w_hs)
        expected = old if read.ar_hs <= last else new
        orders.add(read.ar_hs <= last)
        assert read.data == expected, (
            f"gap {gap}: read at {read.ar_hs}, write at {last}: got 0x{read.data:08x} expected 0x{expected:08x}")
        old = new
    assert orders == {True, False}, "both orders of a read against a write must have been run"


@cocotb.test()
async def test_backpressure(dut):
    """Random skew between AW and W and random ready delays on B and R, with every response checked."""
    bench = make_bench(dut, watchdog=60000)
    await bench.reset()
    checker = Checker(bench)
    rng = bench.rng
    writable = [addr for addr in bench.model.writable()]
    for _ in range(300):
        if rng.random() < 0.5:
            addr = rng.choice(writable)
            await bench.write(addr, rng.getrandbits(32), rng.choice([0xF, rng.getrandbits(4)]),
                              aw_delay=rng.randrange(4), w_delay=rng.randrange(4), b_delay=rng.randrange(6))
        else:
            await checker.check_read(rng.choice(all_addresses(bench)), ar_delay=rng.randrange(3),
                                     r_delay=rng.randrange(6))
    check_cfg(bench)


@cocotb.test()
async def test_reset_mid_access(dut):
    """Reset while a write and a read are outstanding, then an access in the first cycle after reset."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    # Reset of an idle port, whose readies are high up to the reset
    await bench.cycles(3)
    assert bench.sample()["csr_awready"] == 1
    logged = len(bench.reset_log)
    bench.rst_n = 0
    await bench.cycles(3)
    bench.rst_n = 1
    await bench.cycles(2)
    quiet = bench.reset_log[logged:]
    assert len(quiet) == 3
    for cycle, out in quiet:
        assert not (out["csr_awready"] or out["csr_wready"] or out["csr_arready"]), f"ready in reset, cycle {cycle}"
    for stall in range(1, 6):
        await bench.write(h["LH_GLOBAL_SCRATCH"], 0xDEAD_0000 | stall)
        bench.post_write(h["LH_DMA_RING_TAIL"], 7, b_delay=50)
        bench.post_read(h["LH_GLOBAL_SCRATCH"], r_delay=50)
        await bench.cycles(stall)
        bench.rst_n = 0
        await bench.cycles(4)
        # The master abandons its transfers at reset
        bench.write_queue.clear()
        bench.read_queue.clear()
        bench.rst_n = 1
        bench.model.reset()
        checker.reset()
        # Nothing is offered or accepted in any reset cycle, the first one included
        for cycle, out in bench.reset_log[-4:]:
            assert not (out["csr_bvalid"] or out["csr_rvalid"]), f"response alive in reset, cycle {cycle}"
            assert not (out["csr_awready"] or out["csr_wready"] or out["csr_arready"]), f"ready in reset {cycle}"
        # Valid in the first cycle with reset released; the ready follows one cycle later
        release = bench.cycle + 1
        read = bench.post_read(h["LH_GLOBAL_SCRATCH"])
        write = bench.post_write(h["LH_GLOBAL_IRQ_ENABLE"], 0x3)
        await bench.wait(read)
        await bench.wait(write)
        assert read.ar_hs == release + 1, f"read after reset accepted in {read.ar_hs}, released in {release}"
        assert write.aw_hs == release + 1 and write.w_hs == release + 1
        assert read.data == 0, "scratch must read its reset value"
        bench.model.write(h["LH_GLOBAL_IRQ_ENABLE"], 0x3, 0xF)
        await bench.cycles(1)
        bench.pulses = [(c, p) for c, p in bench.pulses if c >= release]
        assert not bench.pulses, f"pulses after reset: {bench.pulses}"
        await bench.write(h["LH_GLOBAL_SCRATCH"], 0x5555_0000 | stall)
        await checker.check_read(h["LH_GLOBAL_SCRATCH"])
        await checker.check_read(h["LH_GLOBAL_IRQ_ENABLE"])
        check_cfg(bench)


@cocotb.test()
async def test_short_resets(dut):
    """Resets of one and two cycles with every commit group, a receive latency and the interrupt status away
    from their reset values and a write and a read in flight. Every register and configuration output then
    holds its reset value, no pulse follows, and an access in the first cycle after reset goes through."""
    bench = make_bench(dut, watchdog=60000)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    rng = bench.rng
    groups = [
        (["LH_TOD_ADDEND_FRAC"], "LH_TOD_ADDEND_NS"),
        (["LH_TOD_ADDEND_MIN_FRAC", "LH_TOD_ADDEND_MIN_NS", "LH_TOD_ADDEND_MAX_FRAC"], "LH_TOD_ADDEND_MAX_NS"),
        (["LH_TOD_STEP_SUBNS", "LH_TOD_STEP_NS", "LH_TOD_STEP_SEC_LO"], "LH_TOD_STEP_SEC_HI"),
        (["LH_TOD_SET_SUBNS", "LH_TOD_SET_NS", "LH_TOD_SET_SEC_LO"], "LH_TOD_SET_SEC_HI"),
        (["LH_TOD_SLEW_AMT_LO"], "LH_TOD_SLEW_AMT_HI"),
        (["LH_TOD_UTC_PENDING", "LH_TOD_UTC_APPLY_SEC_LO"], "LH_TOD_UTC_APPLY_SEC_HI"),
        (["LH_DMA_RING_BASE_LO"], "LH_DMA_RING_BASE_HI"),
    ]
    plain = ["LH_GLOBAL_SCRATCH", "LH_GLOBAL_IRQ_ENABLE", "LH_GLOBAL_BYTE_TIME", "LH_GLOBAL_LINE_SEL",
             "LH_TOD_SLEW_RATE", "LH_PDELAY_DELAY_MECH", "LH_PDELAY_INTERVAL", "LH_PDELAY_TIMEOUT"]
    for round_index in range(8):
        reset_cycles = 1 + round_index % 2
        for staged, commit in groups:
            for name in staged:
                await bench.write(h[name], rng.getrandbits(32))
            await bench.write(h[commit], rng.getrandbits(32))
        for name in plain:
            await bench.write(h[name], rng.getrandbits(32) | 1)
        latency_addr = h["LH_RX_BASE"] + rng.randrange(5) * h["LH_RX_STRIDE"] + h["LH_RX_RX_LATENCY"]
        await bench.write(latency_addr, rng.getrandbits(32) | 1)
        # Bits 8 and up come from the timing-path units, which this bench holds quiet
        bench.irq_plan[bench.cycle + 2] = h["LH_IRQ_ALL_MASK"] & 0xFF
        await bench.cycles(4)
        bench.model.set_irq(h["LH_IRQ_ALL_MASK"] & 0xFF)
        await checker.check_read(h["LH_GLOBAL_IRQ_STATUS"])
        assert bench.irq_log[bench.cycle] == 1
        # Load the peer delay exchange latch, which the reset must clear
        await checker.check_read(h["LH_PDELAY_LAST_SEQ"])

        # The reset lands with a write and a read outstanding, or just after a commit
        if round_index % 4 < 2:
            bench.post_write(h["LH_GLOBAL_SCRATCH"], 0x1234_5678, b_delay=30)
            bench.post_read(h["LH_TOD_STEP_NS"], r_delay=30)
            await bench.cycles(rng.randint(1, 4))
        else:
            await bench.write(h["LH_DMA_RING_BASE_HI"], rng.getrandbits(32))
        logged = len(bench.reset_log)
        bench.rst_n = 0
        await bench.cycles(reset_cycles)
        bench.write_queue.clear()
        bench.read_queue.clear()
        bench.rst_n = 1
        bench.model.reset()
        checker.reset()
        quiet = bench.reset_log[logged:]
        assert len(quiet) == reset_cycles
        for cycle, out in quiet:
            assert not (out["csr_awready"] or out["csr_wready"] or out["csr_arready"]), f"ready in reset {cycle}"
            assert not (out["csr_bvalid"] or out["csr_rvalid"]), f"valid in reset {cycle}"

        # An access in the first cycle after reset, then every register and output at its reset value
        release = bench.cycle + 1
        read = bench.post_read(h["LH_TOD_SET_NS"])
        await bench.wait(read)
        assert read.ar_hs == release + 1, f"read after reset accepted in {read.ar_hs}, released in {release}"
        assert read.data == 0
        check_cfg(bench)
        # The interrupt output is registered, so it falls after the first reset edge
        assert bench.irq_log[quiet[0][0]] == 1 and bench.irq_log[quiet[0][0] + 1] == 0
        assert bench.irq_log[bench.cycle] == 0
        for addr in all_addresses(bench):
            if addr == h["LH_TOD_TIME_NS"]:
                continue
            await checker.check_read(addr)
        assert not [(c, p) for c, p in bench.pulses if c >= release], f"pulses after reset: {bench.pulses}"
        bench.pulses.clear()


@cocotb.test()
async def test_counters(dut):
    """Status and counter registers show the unit status at the decode cycle."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    ro = [addr for addr, reg in bench.model.regs.items() if reg["kind"] == "ro"]
    for _ in range(4):
        bench.set_status(bench.random_status())
        await bench.cycles(2)
        for addr in ro:
            await checker.check_read(addr)


@cocotb.test()
async def test_concurrent_traffic(dut):
    """Reads and writes on both channels at once, each channel with a second request waiting behind the first."""
    bench = make_bench(dut, watchdog=60000)
    await bench.reset()
    rng = bench.rng
    h = bench.header
    writable = [addr for addr in bench.model.writable() if addr != h["LH_GLOBAL_IRQ_STATUS"]]
    readable = all_addresses(bench)
    hot = [h["LH_GLOBAL_SCRATCH"], h["LH_TOD_STEP_NS"], h["LH_TOD_STEP_SEC_HI"], h["LH_DMA_RING_TAIL"]]
    writes = []
    reads = []

    async def writer():
        for _ in range(150):
            addr = rng.choice(hot if rng.random() < 0.4 else writable)
            op = bench.post_write(addr, rng.getrandbits(32), rng.choice([0xF, rng.getrandbits(4)]),
                                  aw_delay=rng.randrange(3), w_delay=rng.randrange(3), b_delay=rng.randrange(4))
            writes.append(op)
            if len(writes) >= 2:
                await bench.wait(writes[-2])

    async def reader():
        for _ in range(150):
            addr = rng.choice(hot if rng.random() < 0.4 else readable)
            op = bench.post_read(addr, ar_delay=rng.randrange(3), r_delay=rng.randrange(4))
            reads.append(op)
            if len(reads) >= 2:
                await bench.wait(reads[-2])

    bench.pulses.clear()
    write_task = cocotb.start_soon(writer())
    read_task = cocotb.start_soon(reader())
    await write_task
    await read_task
    for op in writes + reads:
        await bench.wait(op)
    await bench.cycles(2)

    # Replay the writes in order, keeping the register contents after each one
    history = [(-1, dict(bench.model.value))]
    expected_pulses = []
    for index, op in enumerate(writes):
        last = max(op.aw_hs, op.w_hs)
        assert op.resp == 0 and op.b_rise == last + 2, f"write 0x{op.addr:03x}: timing {op.aw_hs} {op.w_hs} {op.b_rise}"
        if index:
            assert min(op.aw_hs, op.w_hs) > writes[index - 1].b_hs, "write accepted before the previous response"
        for pulse in bench.model.write(op.addr, op.data, op.strb):
            expected_pulses.append((op.b_rise, pulse))
        history.append((last, dict(bench.model.value)))
    assert sorted(bench.pulses, key=str) == sorted(expected_pulses, key=str), "command pulses"
    bench.pulses.clear()

    # Each read sees the writes whose last handshake came before its own
    checker = Checker(bench)
    for index, op in enumerate(reads):
        assert op.resp == 0 and op.r_rise == op.ar_hs + 3, f"read 0x{op.addr:03x}: timing {op.ar_hs} {op.r_rise}"
        if index:
            assert op.ar_hs > reads[index - 1].r_hs, "a read was accepted before the previous one was answered"
        values = [snapshot for cycle, snapshot in history if cycle <= op.ar_hs - 1][-1]
        checker.take(op, bench.status)
        status = dict(bench.status)
        status["epoch"] = bench.tod_at(op.ar_hs)["epoch"]
        expected = bench.model.read(op.addr, status, checker.latch, values)
        assert op.data == expected, f"read 0x{op.addr:03x} at {op.ar_hs}: 0x{op.data:08x} expected 0x{expected:08x}"
    overlaps = sum(1 for op in reads if any(w.aw_hs <= op.ar_hs <= w.b_hs for w in writes))
    assert overlaps > 20, f"only {overlaps} reads overlapped a write"
    waited = sum(1 for before, op in zip(writes, writes[1:]) if op.start <= before.b_hs)
    assert waited > 20, f"only {waited} writes were presented while a response was pending"
    waited = sum(1 for before, op in zip(reads, reads[1:]) if op.start <= before.r_hs)
    assert waited > 20, f"only {waited} reads were presented while a response was pending"
    check_cfg(bench)


def timing_group_table(h):
    """Writable registers of the parser, transmitter, engine and peer delay groups as their sections give them:
    address -> (implemented bits, reset value, kind), with the multi-word groups as commit address -> staged
    addresses."""
    full = 0xFFFF_FFFF
    regs = {
        "LH_PARSE_CTRL": (0x7, 0x7, "rw"),
        "LH_TSTX_CTRL": (0x13, 0, "rw"), "LH_TSTX_VLAN_TCI": (0xEFFF, 0, "rw"),
        "LH_TSTX_DST_MAC_LO": (full, 0x1900_0000, "staged"), "LH_TSTX_DST_MAC_HI": (0xFFFF, 0x011B, "commit"),
        "LH_TSTX_SRC_MAC_LO": (full, 0, "staged"), "LH_TSTX_SRC_MAC_HI": (0xFFFF, 0, "commit"),
        "LH_TSTX_SRC_IP4": (full, 0, "rw"), "LH_TSTX_DST_IP4": (full, 0xE000_0181, "rw"),
        "LH_TSTX_IP_TRAFFIC": (0xFF3F, 0x100, "rw"), "LH_TSTX_UDP_SRC_PORT": (0xFFFF, 319, "rw"),
        "LH_TSTX_CLOCK_ID_LO": (full, 0, "staged"), "LH_TSTX_CLOCK_ID_HI": (full, 0, "commit"),
        "LH_TSTX_PORT_NUMBER": (0xFFFF, 1, "rw"), "LH_TSTX_DOMAIN": (0xFF, 0, "rw"),
        "LH_TSTX_TX_LATENCY": (full, 0, "rw"), "LH_TSTX_TIMEOUT": (full, 33_333, "rw"),
        "LH_ENGINE_CTRL": (0x3, 0x2, "rw"), "LH_ENGINE_DOMAIN": (0xFF, 0, "rw"),
        "LH_ENGINE_MASTER_CLOCK_LO": (full, 0, "staged"), "LH_ENGINE_MASTER_CLOCK_HI": (full, 0, "staged"),
        "LH_ENGINE_MASTER_PORT": (0xFFFF, 0, "commit"), "LH_ENGINE_DREQ_EVERY": (0xFF, 1, "rw"),
        "LH_ENGINE_DREQ_TIMEOUT": (full, 0, "rw"), "LH_ENGINE_DREQ_SEED": (full, 0x1F2E_3D4C, "rw"),
        "LH_PDELAY_DELAY_MECH": (0x1, 0, "rw"), "LH_PDELAY_INTERVAL": (0xFF, 0, "rw"),
        "LH_PDELAY_TIMEOUT": (full, 0, "rw"),
    }
    for side, resets in (("SRC", (0, 0, 0, 0)), ("DST", (0x181, 0, 0, 0xFF0E_0000))):
        for word in range(4):
            regs[f"LH_TSTX_{side}_IP6_{word}"] = (full, resets[word], "commit" if word == 3 else "staged")
    groups = {
        "LH_TSTX_DST_MAC_HI": ["LH_TSTX_DST_MAC_LO"], "LH_TSTX_SRC_MAC_HI": ["LH_TSTX_SRC_MAC_LO"],
        "LH_TSTX_CLOCK_ID_HI": ["LH_TSTX_CLOCK_ID_LO"],
        "LH_TSTX_SRC_IP6_3": [f"LH_TSTX_SRC_IP6_{word}" for word in range(3)],
        "LH_TSTX_DST_IP6_3": [f"LH_TSTX_DST_IP6_{word}" for word in range(3)],
        "LH_ENGINE_MASTER_PORT": ["LH_ENGINE_MASTER_CLOCK_LO", "LH_ENGINE_MASTER_CLOCK_HI"],
    }
    table = {h[name]: value for name, value in regs.items()}
    return table, {h[commit]: [h[name] for name in staged] for commit, staged in groups.items()}


@cocotb.test()
async def test_timing_groups_byte_strobes(dut):
    """Writes with random byte strobes to the parser, transmitter, engine and peer delay groups: lanes with a low
    strobe keep their value, staged words merge into their staged copy and read the value in force, and a commit
    word merges into the value in force and takes the staged words with it."""
    bench = make_bench(dut, watchdog=60000)
    await bench.reset()
    rng = bench.rng
    table, groups = timing_group_table(bench.header)
    value = {addr: reset for addr, (_, reset, _) in table.items()}
    staged = {addr: reset for addr, (_, reset, kind) in table.items() if kind == "staged"}
    for addr in sorted(table):
        op = await bench.read(addr)
        assert op.data == value[addr], f"0x{addr:03x} after reset: 0x{op.data:08x}, expected 0x{value[addr]:08x}"
    addrs = sorted(table)
    for _ in range(250):
        addr = rng.choice(addrs)
        data = rng.getrandbits(32)
        strb = rng.choice([0xF, rng.randrange(16), rng.randrange(16)])
        await bench.write(addr, data, strb)
        lanes = sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)
        mask, _, kind = table[addr]
        if kind == "staged":
            staged[addr] = (staged[addr] & ~lanes | data & lanes) & mask
        else:
            value[addr] = (value[addr] & ~lanes | data & lanes) & mask
            for word in groups.get(addr, []):
                value[word] = staged[word]
        for check in {addr, rng.choice(addrs)} | set(groups.get(addr, [])):
            op = await bench.read(check)
            assert op.data == value[check], (
                f"0x{check:03x} after a write of 0x{data:08x} with strobes {strb:x} to 0x{addr:03x}: "
                f"0x{op.data:08x}, expected 0x{value[check]:08x}")
