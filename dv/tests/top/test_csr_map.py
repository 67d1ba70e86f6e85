"""Every register of the register reference, driven from its table."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from env import bring_up, sample
from test_csr import TimeReads, read_full_time
from test_csr_timing import pin_edge

from lh_model.frames import build_frame
from lh_model.regs import FULL, header_disagreements, reference
from lh_model.tod import Ts

PATTERNS = (0xA5C3_5A3C, 0x5A3C_A5C3)
OKAY = 0
MAP_END = 0xD00
UTC_OFFSET = 37


def readback(reg, value):
    """What a register reads after `value` is written or put in force."""
    value &= reg.bits
    if reg.signed and value >> (reg.signed - 1) & 1:
        value |= FULL & ~((1 << reg.signed) - 1)
    return value


def groups(table):
    found = {}
    for reg in table.values():
        if reg.group:
            found.setdefault(reg.group, []).append(reg)
    return found


async def read_all(env, table):
    return {name: await env.csr.read(reg.offset) for name, reg in table.items() if not reg.moving}


def compare(problems, before, after, what):
    for name, value in before.items():
        if after[name] != value:
            problems.append(f"{name} {value:#x} -> {after[name]:#x} {what}")


async def some_traffic(env, frames=1):
    """A few frames and events on every feed port, one frame without its sideband, so that counters move."""
    env.send_feed_traffic(frames=frames, msgs_per_frame=4, seq_base=0x40)
    await env.wait_idle()
    env.handler.enabled[2] = False
    env.feeds[2].send(build_frame([1], 1, 0, 2).data, sideband=False)
    await env.wait_idle()
    env.handler.enabled[2] = True


async def ring_stopped(env, limit=200):
    for _ in range(limit):
        if await env.csr.read("LH_DMA_STATUS") & 0x3 == 0:
            return True
    return False


@cocotb.test()
async def test_map_access(dut):
    """Each register by its access type: read-write through its fields, staged words unchanged until their
    group's commit, command bits reading zero, and read-only words (counters moved first) unchanged by writes
    of all ones and zeros, with no clear on read. Reserved bits read zero."""
    env = await bring_up(dut, 60_000)
    csr = env.csr
    table = reference()
    times = TimeReads(env)
    problems = header_disagreements()
    await some_traffic(env, frames=2)

    # read-write
    for reg in table.values():
        if reg.access != "RW":
            continue
        for pattern in PATTERNS:
            await csr.write(reg.offset, pattern)
            seen = await csr.read(reg.offset)
            if seen != readback(reg, pattern):
                problems.append(f"{reg.name}: wrote {pattern:#x}, read {seen:#x}")
        await csr.write(reg.offset, reg.reset)

    # command and level bits; the record writer's control comes last, after its tail is back at zero
    mixed = [reg for reg in table.values() if reg.access in ("CMD", "RW+CMD")]
    mixed.sort(key=lambda reg: reg.name == "DMA_CTRL")
    for reg in mixed:
        for value in (FULL, 0):
            await csr.write(reg.offset, value)
            seen = await csr.read(reg.offset)
            if seen != value & reg.bits:
                problems.append(f"{reg.name}: wrote {value:#x}, read {seen:#x}")
        await csr.write(reg.offset, reg.reset)
    await csr.write("LH_DMA_CTRL", 0x2)
    if not await ring_stopped(env):
        problems.append("the record writer did not stop after a ring reset")

    # groups: staged words read the value in force until the commit; the counter's groups go last so that the
    # time check below follows the UTC change closely
    for name, members in sorted(groups(table).items(), key=lambda item: item[0].startswith("TOD_")):
        staged = [reg for reg in members if reg.access == "GRP"]
        commit = next(reg for reg in members if reg.access == "COMMIT")
        for pattern in PATTERNS:
            for reg in staged:
                before = await csr.read(reg.offset)
                await csr.write(reg.offset, pattern)
                seen = await csr.read(reg.offset)
                if seen != before:
                    problems.append(f"{reg.name}: staged {pattern:#x} reads {seen:#x} before the commit, "
                                    f"expected {before:#x}")
            await csr.write(commit.offset, pattern)
            for reg in members:
                seen = await csr.read(reg.offset)
                if seen != readback(reg, pattern):
                    problems.append(f"{reg.name}: {seen:#x} after the commit of {pattern:#x}")
        # the staged words are kept through a commit, so the high word alone commits them again
        await csr.write(commit.offset, commit.reset)
        for reg in staged:
            seen = await csr.read(reg.offset)
            if seen != readback(reg, PATTERNS[-1]):
                problems.append(f"{reg.name}: {seen:#x} after a second commit by {commit.name} alone")
        for reg in members:
            await csr.write(reg.offset, reg.reset)

    # write-one-to-clear
    await csr.write("LH_GLOBAL_IRQ_STATUS", FULL)
    seen = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if seen:
        problems.append(f"IRQ_STATUS reads {seen:#x} after a write of all ones")

    # the live time ignores writes to its words, checked soon after the UTC writes because the time model keeps
    # only the last 4,000 cycles of bus history for their effect
    for name in ("TOD_TIME_NS", "TOD_TIME_SEC_LO", "TOD_TIME_SUBNS"):
        await csr.write(table[name].offset, FULL)
    for _ in range(3):
        await read_full_time(env)
    if times.errors or times.checked < 18:
        problems += times.errors[:5] or [f"only {times.checked} time words checked"]

    # everything writable back at reset
    await ClockCycles(dut.clk, 100)
    for reg in table.values():
        if reg.access not in ("RO", "W1C") and not reg.moving:
            seen = await csr.read(reg.offset)
            if seen != reg.reset:
                problems.append(f"{reg.name}: {seen:#x} after the access pass, reset value {reg.reset:#x}")

    # read-only: no effect of writes, no clear on read, reserved bits zero
    nonzero = 0
    for reg in table.values():
        if reg.access != "RO" or reg.moving:
            continue
        first = await csr.read(reg.offset)
        again = await csr.read(reg.offset)
        await csr.write(reg.offset, FULL)
        ones = await csr.read(reg.offset)
        await csr.write(reg.offset, 0)
        zeros = await csr.read(reg.offset)
        if not first == again == ones == zeros:
            problems.append(f"{reg.name} (read only): {first:#x}, read again {again:#x}, after all ones {ones:#x}, "
                            f"after zeros {zeros:#x}")
        if readback(reg, first) != first:
            problems.append(f"{reg.name}: {first:#x} has reserved bits set")
        nonzero += first != 0
    if nonzero < 30:
        problems.append(f"only {nonzero} read-only registers were nonzero for the write check")

    dut._log.info(f"{len(table)} registers, {nonzero} read-only ones nonzero, {len(problems)} problems")
    assert not problems, " | ".join(problems[:20])
    env.finish()


@cocotb.test()
async def test_map_hard_reset(dut):
    """Every writable register and every staged word away from its reset value, counters, snapshot, time latch,
    interrupt and a slew moved, then one hard reset: every register reads its reset value, the staging registers
    are back at reset (seen through a commit of the high word alone), and o_irq is low."""
    env = await bring_up(dut, 60_000)
    csr = env.csr
    table = reference()
    problems = []
    await some_traffic(env)

    # read-write and levels
    for reg in table.values():
        if reg.access in ("RW", "RW+CMD") and reg.name != "DMA_CTRL":
            await csr.write(reg.offset, ~reg.reset & reg.bits)
    # committed values (a 5 ns step, a set, an addend and a range inside it, a slew, a UTC change later on)
    committed = {
        "TOD_addend": (0x0800_0000, 3), "TOD_clamp": (0, 2, 0x2000_0000, 3), "TOD_step": (0x1234, 5, 0, 0),
        "TOD_set": (1, 7, 0x10, 0), "TOD_slew": (1000 << 16, 0), "TOD_utc": (37, 0, 1),
        "DMA_ring_base": (0x4_0000, 0),
    }
    # staged and left uncommitted
    staged = {"TOD_addend": (0x0400_0000,), "TOD_clamp": (0x1000_0000, 1, 0x1000_0000), "TOD_step": (9, 9, 9),
              "TOD_set": (3, 3, 3), "TOD_slew": (77,), "TOD_utc": (5, 6), "DMA_ring_base": (0x8_0000,)}
    for name, members in groups(table).items():
        values = committed.get(name, [~reg.reset & reg.bits for reg in members])
        for reg, value in zip(members, values):
            await csr.write(reg.offset, value)
            await ClockCycles(dut.clk, 4)
        values = staged.get(name, [(reg.reset ^ 0x0F0F_0F0F) & reg.bits for reg in members[:-1]])
        for reg, value in zip(members, values):
            await csr.write(reg.offset, value)
    await csr.write("LH_TOD_CTRL", 1)
    await read_full_time(env)
    await csr.write("LH_GLOBAL_IRQ_ENABLE", 0xFFFF)
    await csr.write("LH_DMA_CTRL", 0x1)
    await ClockCycles(dut.clk, 4)
    moved = await read_all(env, table)
    left = [name for name, value in moved.items() if value == table[name].reset and table[name].access in ("RW", "W1C")]
    if left or sample(dut.irq) != 1:
        problems.append(f"set-up left {left} at reset, o_irq {sample(dut.irq)}")

    await env.reset(3)
    await ClockCycles(dut.clk, 2)
    if sample(dut.irq) != 0:
        problems.append("o_irq high after reset")
    seen = await read_all(env, table)
    for name, value in seen.items():
        if value != table[name].reset:
            problems.append(f"{name}: {value:#x} after reset (was {moved[name]:#x}), reset value {table[name].reset:#x}")

    # a commit alone shows the staging registers
    for name, members in groups(table).items():
        commit = next(reg for reg in members if reg.access == "COMMIT")
        await csr.write(commit.offset, commit.reset)
        await ClockCycles(dut.clk, 4)
        for reg in members:
            value = await csr.read(reg.offset)
            if value != reg.reset:
                problems.append(f"{reg.name}: {value:#x} after a commit of {commit.name} alone following reset")
    assert not problems, " | ".join(problems[:20])
    env.finish()


@cocotb.test()
async def test_map_decode(dut):
    """Addresses outside the map, in the holes below 0xC00 and at the copies of every register with one of
    address bits 12 to 15 set, read zero and ignore writes, all answered OKAY. Address bits 1:0 and the
    protection bits are ignored. Byte strobes on read-write, staged, commit, command and interrupt words."""
    env = await bring_up(dut, 60_000)
    csr = env.csr
    rng = env.rng
    table = reference()
    problems = []
    responses = []

    async def write(addr, data, strb=0xF):
        responses.append((addr, await csr.write_beat(addr, data, strb, prot=rng.randint(0, 7))))

    async def read(addr):
        value, resp = await csr.read_beat(addr, prot=rng.randint(0, 7))
        responses.append((addr, resp))
        return value

    # a command bit with its strobe low raises nothing
    await write(table["TOD_CTRL"].offset, FULL, 0xE)
    await ClockCycles(dut.clk, 4)
    if await read(table["TOD_STATUS"].offset) & 0x100 or await read(table["GLOBAL_IRQ_STATUS"].offset):
        problems.append("TOD_CTRL with byte 0's strobe low took a snapshot")
    await write(table["TOD_CTRL"].offset, 0x1, 0x1)
    await ClockCycles(dut.clk, 4)
    if await read(table["GLOBAL_IRQ_STATUS"].offset) & 0x80 == 0:
        problems.append("TOD_CTRL with byte 0's strobe high took no snapshot")

    # write-one-to-clear under strobes
    status = table["GLOBAL_IRQ_STATUS"].offset
    await write(status, 0x80, 0xE)
    if await read(status) & 0x80 == 0:
        problems.append("IRQ_STATUS bit 7 cleared with byte 0's strobe low")
    await write(status + 2, 0x80, 0x1)
    if await read(status) & 0x80:
        problems.append("IRQ_STATUS bit 7 not cleared by a write to offset +2 with byte 0's strobe high")
    await csr.write("LH_TOD_CTRL", 1)

    # byte strobes and misaligned addresses on read-write words
    for reg in table.values():
        if reg.access != "RW":
            continue
        value = rng.getrandbits(32) & reg.bits
        await write(reg.offset + rng.randint(1, 3), value)
        for lane in range(4):
            data = rng.getrandbits(32)
            await write(reg.offset + rng.randint(0, 3), data, 1 << lane)
            mask = 0xFF << (8 * lane)
            value = (value & ~mask | data & mask) & reg.bits
        await write(reg.offset, FULL, 0)
        for offset in range(4):
            seen = await read(reg.offset + offset)
            if seen != value:
                problems.append(f"{reg.name} at +{offset}: {seen:#x} after byte writes, expected {value:#x}")
        await csr.write(reg.offset, reg.reset)

    # a staged word merges under its strobes, and the commit word commits whatever its strobes
    base_lo, base_hi = table["DMA_RING_BASE_LO"].offset, table["DMA_RING_BASE_HI"].offset
    await write(base_lo, 0x1122_3344)
    await write(base_lo, 0x00AA_0000, 0x4)
    await write(base_hi, FULL, 0)
    lo, hi = await read(base_lo), await read(base_hi)
    if (lo, hi) != (0x11AA_3344, 0):
        problems.append(f"RING_BASE {hi:#x}:{lo:#x} after a masked staged write and a commit with no strobe")
    await write(base_hi, 0x7700_0000, 0x8)
    lo, hi = await read(base_lo), await read(base_hi)
    if (lo, hi) != (0x11AA_3344, 0x7700_0000):
        problems.append(f"RING_BASE {hi:#x}:{lo:#x} after a byte write of the commit word")
    await write(base_lo, 0)
    await write(base_hi, 0)

    # holes of the map and copies at address bits 12 to 15
    before = await read_all(env, table)
    known = {reg.offset for reg in table.values()}
    holes = [addr for addr in range(0, MAP_END, 4) if addr not in known]
    copies = [reg.offset | bit for reg in table.values() for bit in (0x1000, 0x2000, 0x4000, 0x8000)]
    for addr in holes + copies:
        await write(addr | rng.randint(0, 3), FULL)
    for addr in holes + copies:
        seen = await read(addr | rng.randint(0, 3))
        if seen:
            problems.append(f"unmapped {addr:#06x} reads {seen:#x}")
    after = await read_all(env, table)
    compare(problems, before, after, "after writes of all ones outside the map")
    # the histogram snapshot command under strobes, last because its dump waits for the stopped ring
    snaps = table["HIST0_CNT_SNAPSHOTS"].offset
    await write(table["HIST0_CTRL"].offset, 0x101, 0xE)
    await ClockCycles(dut.clk, 20)
    if await read(snaps) != 0 or await read(table["HIST0_CTRL"].offset) != 0x100:
        problems.append("HIST0_CTRL with byte 0's strobe low took a snapshot or changed")
    await write(table["HIST0_CTRL"].offset, 0x1, 0x1)
    await ClockCycles(dut.clk, 20)
    if await read(snaps) != 1 or await read(table["HIST0_CTRL"].offset) != 0x100:
        problems.append("HIST0_CTRL SNAP with byte 0's strobe high: no snapshot, or ENABLE changed")
    # the matcher's FLUSH and RESYNC under strobes, with entries of line A waiting for line B
    env.send_feed_traffic(frames=1, msgs_per_frame=4, ports=(0,))
    await env.wait_idle()
    ctrl, pending = table["MATCH0_CTRL"].offset, table["MATCH0_PENDING"].offset
    flushed, valid = table["MATCH0_CNT_FLUSHED"].offset, table["MATCH0_STATUS"].offset
    steps = []
    for data, strb in ((0x101, 0xE), (0x101, 0x1), (0x102, 0xE), (0x102, 0x1)):
        await write(ctrl, data, strb)
        await ClockCycles(dut.clk, 10)
        steps.append((await read(pending), await read(flushed), await read(valid), await read(ctrl)))
    if steps != [(4, 0, 1, 0x100), (0, 4, 1, 0x100), (0, 4, 1, 0x100), (0, 4, 0, 0x100)]:
        problems.append(f"MATCH0 PENDING, CNT_FLUSHED, STATUS and CTRL after FLUSH and RESYNC with byte 0's strobe "
                        f"low and high: {steps}")
    bad = [f"{addr:#06x}: {resp}" for addr, resp in responses if resp != OKAY]
    if bad:
        problems.append(f"responses other than OKAY: {bad[:8]}")
    dut._log.info(f"{len(holes)} holes, {len(copies)} copies, {len(responses)} accesses, {len(problems)} problems")
    assert not problems, " | ".join(problems[:20])
    env.finish()


@cocotb.test()
async def test_map_interrupts(dut):
    """Interrupt bits 0, 2 to 7, 14 and 15 set by their sources with every enable off, then each enable bit alone
    drives o_irq from its own status bit, and each status bit clears alone by writing one to it."""
    env = await bring_up(dut, 80_000, memory=True)
    csr = env.csr
    problems = []

    # record writer running with no buffer: the matcher queues fill and drop
    await csr.write("LH_DMA_RING_LOG2", 3)
    await csr.write("LH_DMA_RING_BASE_LO", 0x1_0000)
    await csr.write("LH_DMA_RING_BASE_HI", 0)
    await csr.write("LH_DMA_CTRL", 1)
    env.send_feed_traffic(frames=3, ports=(0, 1))
    await env.wait_idle()
    # buffers posted: the records drain and the buffers complete; a histogram dump follows
    await env.setup_ring(ring_base=0x1_0000, buffers=4, buf_len=8192)
    await ClockCycles(dut.clk, 1500)
    await csr.write(reference()["HIST0_CTRL"].offset, 0x101)
    # refused step, snapshot, missing sideband, flagged stamp
    await csr.write("LH_TOD_STEP_NS", 1_000_000_000)
    await csr.write("LH_TOD_STEP_SEC_HI", 0)
    await csr.write("LH_TOD_CTRL", 1)
    env.handler.enabled[2] = False
    env.feeds[2].send(build_frame([1], 1, 0, 2).data, sideband=False)
    await env.wait_idle()
    env.handler.enabled[2] = True
    env.handler.inject(3, 9, 99, 73, feed=1)
    await env.wait_idle()
    # seventeen edges on the event pin: captured, then the FIFO overflows
    await csr.write("LH_PPS_CTRL", csr.r.LH_PPS_CTRL_EVT_ENABLE_MASK)
    await ClockCycles(dut.clk, 5)
    await pin_edge(env, 17)
    await ClockCycles(dut.clk, 3000)

    expected = 0b1100_0000_1111_1101
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status != expected:
        problems.append(f"IRQ_STATUS {status:#06x} with the sources moved, expected {expected:#06x}")
    if sample(dut.irq) != 0:
        problems.append("o_irq high with every enable off")

    # each enable alone
    for bit in range(16):
        await csr.write("LH_GLOBAL_IRQ_ENABLE", 1 << bit)
        await ClockCycles(dut.clk, 3)
        if sample(dut.irq) != status >> bit & 1:
            problems.append(f"o_irq {sample(dut.irq)} with enable bit {bit} alone and IRQ_STATUS {status:#06x}")
    await csr.write("LH_GLOBAL_IRQ_ENABLE", ~status & 0xFFFF)
    await ClockCycles(dut.clk, 3)
    if sample(dut.irq) != 0:
        problems.append("o_irq high with only the clear bits enabled")

    # each status bit cleared alone, reserved bits ignored
    await csr.write("LH_GLOBAL_IRQ_ENABLE", 0xFFFF)
    await csr.write("LH_GLOBAL_IRQ_STATUS", 0xFFFF_0000)
    remaining = status
    for bit in range(16):
        if not status >> bit & 1:
            continue
        await csr.write("LH_GLOBAL_IRQ_STATUS", 1 << bit)
        remaining &= ~(1 << bit)
        seen = await csr.read("LH_GLOBAL_IRQ_STATUS")
        if seen != remaining:
            problems.append(f"IRQ_STATUS {seen:#06x} after clearing bit {bit}, expected {remaining:#06x}")
        if sample(dut.irq) != int(remaining != 0):
            problems.append(f"o_irq {sample(dut.irq)} after clearing bit {bit}, status {remaining:#06x}")
    assert not problems, " | ".join(problems[:20])
    env.finish()


@cocotb.test()
async def test_map_atomic_reads(dut):
    """The full-time read and the snapshot words while the seconds carry from the low into the high word, once in
    TAI and once in UTC (37 s later): every read belongs to one bus time, and the latch and the snapshot hold while
    the time moves on. The pulse-per-second unit's last second is read the same way across its carry. The time
    model keeps 4,000 cycles of bus history for the UTC change, so every TIME_NS read must come within that of the
    UTC write."""
    env = await bring_up(dut, 40_000)
    csr = env.csr
    rng = env.rng
    times = TimeReads(env)
    problems = []
    carry = 0x2_0000_0000
    reads = 0
    await csr.write("LH_TOD_UTC_PENDING", UTC_OFFSET)
    await csr.write("LH_TOD_UTC_APPLY_SEC_LO", 0)
    await csr.write("LH_TOD_UTC_APPLY_SEC_HI", 0)

    # full-time reads and snapshots around each carry
    for start in (carry - 1, carry + UTC_OFFSET - 1):
        await env.set_time(Ts(start, 999_998_500, 0x4000))
        await ClockCycles(dut.clk, 10)
        previous = None
        for index in range(24):
            time, _, utc = await read_full_time(env)
            reads += 1
            if utc != (time.sec - UTC_OFFSET) % (1 << 48):
                problems.append(f"UTC seconds {utc:#x} with TAI {time.sec:#x}")
            if previous is not None and time <= previous:
                problems.append(f"read {index}: {time} after {previous}")
            previous = time
            if index % 3 == 1:
                await csr.write("LH_TOD_CTRL", 1)
                await check_snapshot(env, problems)
            await ClockCycles(dut.clk, rng.randint(0, 12))
        if previous.sec != start + 1:
            problems.append(f"the reads from {start:#x} s ended at {previous}, not past the carry")

    # a latch and a snapshot taken before the carry hold after it; the high words are read first
    await env.set_time(Ts(carry - 1, 999_999_700, 0))
    await csr.write("LH_TOD_CTRL", 1)
    await csr.read("LH_TOD_TIME_NS")
    await ClockCycles(dut.clk, 200)
    for name in ("LH_TOD_TIME_UTC_SEC_HI", "LH_TOD_TIME_SEC_HI", "LH_TOD_TIME_SUBNS", "LH_TOD_TIME_SEC_LO",
                 "LH_TOD_TIME_UTC_SEC_LO"):
        await csr.read(name)
    await check_snapshot(env, problems)

    # the pulse-per-second unit's last claimed second: the low word latches the high word, and the claim of the
    # second after the carry must not show in a high word latched before it. A backward set claims nothing, so we
    # go back first and then forward to claim the second before the carry.
    await env.set_time(Ts(carry - 5, 0, 0))
    await ClockCycles(dut.clk, 20)
    await env.set_time(Ts(carry - 1, 999_999_000, 0))
    await ClockCycles(dut.clk, 20)
    pairs = []
    for wait in (500, 0):
        low = await csr.read("LH_PPS_LAST_SEC_LO")
        await ClockCycles(dut.clk, wait)
        pairs.append((await csr.read("LH_PPS_LAST_SEC_HI")) << 32 | low)
    if pairs != [carry - 1, carry]:
        problems.append(f"PPS_LAST_SEC read as {[hex(pair) for pair in pairs]}, expected {carry - 1:#x} (latched "
                        f"before the carry, read after it) and {carry:#x}")
    if times.errors or times.checked != 6 * reads + 6:
        problems += times.errors[:5] or [f"{times.checked} time words checked, expected {6 * reads + 6}"]
    assert not problems, " | ".join(problems[:20])
    env.finish()


async def check_snapshot(env, problems):
    """The six snapshot words against the bus of the last request's pulse cycle."""
    pulse, bus = env.snapshots[-1]
    utc = env.tod.utc_seconds(pulse)
    want = {"LH_TOD_SNAP_NS": bus.time.ns, "LH_TOD_SNAP_SEC_LO": bus.time.sec & FULL,
            "LH_TOD_SNAP_SEC_HI": bus.time.sec >> 32, "LH_TOD_SNAP_SUBNS": bus.time.subns | bus.epoch << 16,
            "LH_TOD_SNAP_UTC_SEC_LO": utc & FULL, "LH_TOD_SNAP_UTC_SEC_HI": utc >> 32}
    for name, value in want.items():
        seen = await env.csr.read(name)
        if seen != value:
            problems.append(f"{name} {seen:#x} for the request of cycle {pulse}, expected {value:#x}")


async def answer_one_read(dut, resp, log):
    """Take the first descriptor read and answer it with `resp`; take no further read."""
    dut.axi_arready.value = 1
    while True:
        await RisingEdge(dut.clk)
        if sample(dut.axi_arvalid) == 1:
            log.append(sample(dut.axi_araddr))
            break
    dut.axi_arready.value = 0
    dut.axi_rid.value = 0
    dut.axi_rdata.value = 0
    dut.axi_rresp.value = resp
    dut.axi_rlast.value = 1
    dut.axi_rvalid.value = 1
    await RisingEdge(dut.clk)
    log.append(sample(dut.axi_rready))
    dut.axi_rvalid.value = 0
    dut.axi_rlast.value = 0


@cocotb.test()
async def test_map_record_writer_error(dut):
    """A descriptor read answered SLVERR: IRQ_STATUS bit 1 alone, the record writer's STATUS in the error state
    with code 0x32, ERR_ADDR at the descriptor, CNT_RRESP_ERR at 1 and o_irq through its enable. A ring reset
    then clears the state, the code and the address."""
    env = await bring_up(dut, 20_000)
    csr = env.csr
    problems = []
    base = 0x3_8000_1000
    seen = []
    responder = cocotb.start_soon(answer_one_read(dut, 2, seen))
    await csr.write("LH_DMA_RING_BASE_LO", base & FULL)
    await csr.write("LH_DMA_RING_BASE_HI", base >> 32)
    await csr.write("LH_DMA_RING_LOG2", 2)
    await csr.write("LH_DMA_RING_TAIL", 1)
    await csr.write("LH_DMA_CTRL", 1)
    await ClockCycles(dut.clk, 40)
    if not responder.done() or seen != [base, 1]:
        problems.append(f"descriptor read and RREADY {seen}, expected a read of {base:#x} taken with RREADY high")
    words = {name: await csr.read(f"LH_DMA_{name}")
             for name in ("STATUS", "ERR_ADDR_LO", "ERR_ADDR_HI", "CNT_RRESP_ERR", "CNT_BRESP_ERR")}
    want = {"STATUS": 0x3203, "ERR_ADDR_LO": base & FULL, "ERR_ADDR_HI": base >> 32, "CNT_RRESP_ERR": 1,
            "CNT_BRESP_ERR": 0}
    if words != want:
        problems.append(f"record writer registers {words}, expected {want}")
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status != 0x2:
        problems.append(f"IRQ_STATUS {status:#06x} after a read error, expected 0x0002")
    await csr.write("LH_GLOBAL_IRQ_ENABLE", 0x2)
    await ClockCycles(dut.clk, 3)
    if sample(dut.irq) != 1:
        problems.append("o_irq low with DMA_ERR set and enabled")
    await csr.write_beat(csr.r.LH_DMA_CTRL, 0x2, 0xE)
    await ClockCycles(dut.clk, 10)
    state = await csr.read("LH_DMA_STATUS")
    if state != 0x3203:
        problems.append(f"STATUS {state:#x} after RING_RESET with byte 0's strobe low, expected 0x3203")
    await csr.write("LH_DMA_CTRL", 0x2)
    if not await ring_stopped(env):
        problems.append("the record writer did not stop after a ring reset")
    words = {name: await csr.read(f"LH_DMA_{name}") for name in ("STATUS", "ERR_ADDR_LO", "ERR_ADDR_HI")}
    if any(words.values()):
        problems.append(f"record writer registers {words} after the ring reset, expected zero")
    await csr.write("LH_GLOBAL_IRQ_STATUS", 0x2)
    await ClockCycles(dut.clk, 3)
    if sample(dut.irq) != 0 or await csr.read("LH_GLOBAL_IRQ_STATUS"):
        problems.append("DMA_ERR or o_irq still set after the clear")
    assert not problems, " | ".join(problems)
    env.finish()
