"""Registers of the timing path (parser, transmitter, engine, servo, PPS) through the C header's offsets: reset values,
write access with the implemented fields, read-only registers that ignore writes, multi-word groups that commit on
their last word, and the interrupt bits 8 to 15 in the W1C status, the enables and the pin."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from env import bring_up, sample

from lh_model.regs import regs

R = regs()
FULL = 0xFFFF_FFFF


def reg(name):
    return getattr(R, name)


def table():
    """(name, reset, write mask, kind) for every register of the five groups. kind: rw, ro, or ("stage", commit
    name) for a staged word, "commit" for the word that commits a group."""
    rows = [("LH_PARSE_CTRL", 0x7, 0x7, "rw")]
    rows += [(name, 0, 0, "ro") for name in R.names("LH_PARSE_CNT_")]
    # transmitter
    rows += [
        ("LH_TSTX_CTRL", 0, 0x13, "rw"), ("LH_TSTX_VLAN_TCI", 0, 0xEFFF, "rw"),
        ("LH_TSTX_DST_MAC_LO", 0x1900_0000, FULL, ("stage", "LH_TSTX_DST_MAC_HI")),
        ("LH_TSTX_DST_MAC_HI", 0x011B, 0xFFFF, "commit"),
        ("LH_TSTX_SRC_MAC_LO", 0, FULL, ("stage", "LH_TSTX_SRC_MAC_HI")), ("LH_TSTX_SRC_MAC_HI", 0, 0xFFFF, "commit"),
        ("LH_TSTX_SRC_IP4", 0, FULL, "rw"), ("LH_TSTX_DST_IP4", 0xE000_0181, FULL, "rw"),
        ("LH_TSTX_IP_TRAFFIC", 0x100, 0xFF3F, "rw"), ("LH_TSTX_UDP_SRC_PORT", 319, 0xFFFF, "rw"),
        ("LH_TSTX_CLOCK_ID_LO", 0, FULL, ("stage", "LH_TSTX_CLOCK_ID_HI")), ("LH_TSTX_CLOCK_ID_HI", 0, FULL, "commit"),
        ("LH_TSTX_PORT_NUMBER", 1, 0xFFFF, "rw"), ("LH_TSTX_DOMAIN", 0, 0xFF, "rw"),
        ("LH_TSTX_TX_LATENCY", 0, FULL, "rw"), ("LH_TSTX_TIMEOUT", 33_333, FULL, "rw"),
        ("LH_TSTX_STATUS", 0, 0, "ro"),
    ]
    for side, resets in (("SRC", (0, 0, 0, 0)), ("DST", (0x181, 0, 0, 0xFF0E_0000))):
        for n in range(4):
            kind = "commit" if n == 3 else ("stage", f"LH_TSTX_{side}_IP6_3")
            rows.append((f"LH_TSTX_{side}_IP6_{n}", resets[n], FULL, kind))
    rows += [(name, 0, 0, "ro") for name in R.names("LH_TSTX_CNT_")]
    # engine
    rows += [
        ("LH_ENGINE_CTRL", 0x2, 0x3, "rw"), ("LH_ENGINE_DOMAIN", 0, 0xFF, "rw"),
        ("LH_ENGINE_MASTER_CLOCK_LO", 0, FULL, ("stage", "LH_ENGINE_MASTER_PORT")),
        ("LH_ENGINE_MASTER_CLOCK_HI", 0, FULL, ("stage", "LH_ENGINE_MASTER_PORT")),
        ("LH_ENGINE_MASTER_PORT", 0, 0xFFFF, "commit"),
        ("LH_ENGINE_DREQ_EVERY", 1, 0xFF, "rw"), ("LH_ENGINE_DREQ_TIMEOUT", 0, FULL, "rw"),
        ("LH_ENGINE_DREQ_SEED", 0x1F2E_3D4C, FULL, "rw"), ("LH_ENGINE_STATUS", 0, 0, "ro"),
        ("LH_ENGINE_MASTER_USE_CLOCK_LO", 0, 0, "ro"), ("LH_ENGINE_MASTER_USE_CLOCK_HI", 0, 0, "ro"),
        ("LH_ENGINE_MASTER_USE_PORT", 0, 0, "ro"),
    ]
    rows += [(f"LH_ENGINE_CNT({index})", 0, 0, "ro") for index in range(R.LH_ENGINE_CNT_COUNT)]
    rows += [(name, 0, 0, "ro") for name in R.names("LH_ENGINE_LAST_")
             if not name.endswith(("_MASK", "_SHIFT"))]
    # servo
    rows += [
        ("LH_SERVO_CTRL", 0, 0x1, "rw"), ("LH_SERVO_KP_ACQ", 0x6000, 0xFFFF, "rw"),
        ("LH_SERVO_KI_ACQ", 0x1000, 0xFFFF, "rw"), ("LH_SERVO_KP_TRK", 0x0C00, 0xFFFF, "rw"),
        ("LH_SERVO_KI_TRK", 0x0060, 0xFFFF, "rw"), ("LH_SERVO_FILTER", 0x0404, 0x0F0F, "rw"),
        ("LH_SERVO_STEP_THRESH", 1000, FULL, "rw"), ("LH_SERVO_LOCK_WINDOW", 30, FULL, "rw"),
        ("LH_SERVO_LOCK_COUNT", 32, 0xFF, "rw"), ("LH_SERVO_OUTLIER", 0x0440, 0xFFFF, "rw"),
        ("LH_SERVO_OUTLIER_FLOOR", 50, FULL, "rw"), ("LH_SERVO_HOLDOVER_TIMEOUT", 0, FULL, "rw"),
        ("LH_SERVO_STATUS", 0, 0, "ro"), ("LH_SERVO_OFFSET_LO", 0, 0, "ro"), ("LH_SERVO_OFFSET_HI", 0, 0, "ro"),
        ("LH_SERVO_DELAY_LO", 0, 0, "ro"), ("LH_SERVO_DELAY_HI", 0, 0, "ro"),
        ("LH_SERVO_FREQ_FRAC", 0, 0, "ro"), ("LH_SERVO_FREQ_NS", 3, 0, "ro"),
        ("LH_SERVO_FBASE_LO", 0, 0, "ro"), ("LH_SERVO_FBASE_HI", 0x3_0000, 0, "ro"),
        ("LH_SERVO_FAVG_LO", 0, 0, "ro"), ("LH_SERVO_FAVG_HI", 0x3_0000, 0, "ro"),
    ]
    rows += [(name, 0, 0, "ro") for name in R.names("LH_SERVO_CNT_")]
    # pulse per second and event capture
    rows += [
        ("LH_PPS_CTRL", 0, 0x7, "rw"), ("LH_PPS_LEAD", 0, 0xFFF, "rw"), ("LH_PPS_WIDTH", 33_333_333, FULL, "rw"),
        ("LH_PPS_STATUS", 0, 0, "ro"), ("LH_PPS_LAST_SEC_LO", 0, 0, "ro"), ("LH_PPS_LAST_SEC_HI", 0, 0, "ro"),
        ("LH_PPS_EVT_NS", 0, 0, "ro"), ("LH_PPS_EVT_SEC_LO", 0, 0, "ro"), ("LH_PPS_EVT_SEC_HI", 0, 0, "ro"),
        ("LH_PPS_EVT_SUBNS", 0, 0, "ro"),
    ]
    rows += [(name, 0, 0, "ro") for name in R.names("LH_PPS_CNT_")]
    return rows


def address(name):
    if name.startswith("LH_ENGINE_CNT("):
        return R.LH_ENGINE_CNT(int(name[len("LH_ENGINE_CNT("):-1]))
    return reg(name)


def header_reset(name):
    """The header's reset value where it gives one."""
    return getattr(R, f"{name}_RESET", None) if f"{name}_RESET" in R else None


@cocotb.test()
async def test_timing_registers(dut):
    """Reset value of every register, then write access: a pattern and its complement on every writable register
    (read back through the implemented fields, then the reset value written back), all ones on every read-only
    register (no change), and each group read back unchanged until its last word is written."""
    env = await bring_up(dut, 200_000)
    csr = env.csr
    rows = table()
    problems = []
    names = {name for name, *_ in rows}
    # every offset the header gives in these groups is in the table
    for prefix in ("LH_PARSE_", "LH_TSTX_", "LH_ENGINE_", "LH_SERVO_", "LH_PPS_"):
        for name in R.names(prefix):
            if name.endswith(("_MASK", "_SHIFT", "_RESET", "_BASE", "_COUNT", "_DEPTH")) or name in names:
                continue
            value = reg(name)
            if callable(value) or not 0x0700 <= value < 0x0C00:
                continue
            if name.startswith("LH_ENGINE_CNT_"):
                continue
            problems.append(f"{name} ({value:#06x}) is not in the register test's table")
    # reset values, against the table and against the header's *_RESET macros
    for name, reset, _, _ in rows:
        seen = await csr.read(address(name))
        if seen != reset:
            problems.append(f"{name}: reset value {seen:#x}, expected {reset:#x}")
        macro = header_reset(name)
        if macro is not None and macro != reset:
            problems.append(f"{name}: header reset {macro:#x} differs from the specification's {reset:#x}")
    # access
    for pattern in (0xA5C3_5A3C, 0x5A3C_A5C3):
        for name, reset, mask, kind in rows:
            addr = address(name)
            if kind == "ro":
                await csr.write(addr, FULL)
                seen = await csr.read(addr)
                if seen != reset:
                    problems.append(f"{name} (read only): {seen:#x} after a write of all ones, expected {reset:#x}")
            elif kind == "rw":
                await csr.write(addr, pattern)
                seen = await csr.read(addr)
                if seen != pattern & mask:
                    problems.append(f"{name}: wrote {pattern:#x}, read {seen:#x}, expected {pattern & mask:#x}")
                await csr.write(addr, reset)
            elif isinstance(kind, tuple):
                commit = kind[1]
                before = await csr.read(addr)
                await csr.write(addr, pattern)
                seen = await csr.read(addr)
                if seen != before:
                    problems.append(f"{name}: staged word reads {seen:#x} before its commit, expected {before:#x}")
                commit_reset = next(row[1] for row in rows if row[0] == commit)
                await csr.write(address(commit), commit_reset)
                seen = await csr.read(addr)
                if seen != pattern & mask:
                    problems.append(f"{name}: {seen:#x} after the commit by {commit}, expected {pattern & mask:#x}")
                await csr.write(addr, reset)
                await csr.write(address(commit), commit_reset)
            elif kind == "commit":
                await csr.write(addr, pattern)
                seen = await csr.read(addr)
                if seen != pattern & mask:
                    problems.append(f"{name}: wrote {pattern:#x}, read {seen:#x}, expected {pattern & mask:#x}")
                await csr.write(addr, reset)
    # everything back at reset
    for name, reset, _, _ in rows:
        seen = await csr.read(address(name))
        if seen != reset:
            problems.append(f"{name}: {seen:#x} after the access test, expected the reset value {reset:#x}")
    # the restart command bit reads as zero
    await csr.write("LH_ENGINE_CTRL", 0x102)
    seen = await csr.read("LH_ENGINE_CTRL")
    if seen != 0x2:
        problems.append(f"ENGINE_CTRL reads {seen:#x} after a write of 0x102, expected 0x2")
    dut._log.info(f"{len(rows)} registers checked, {len(problems)} problems")
    assert not problems, " | ".join(problems[:20])
    env.finish()


async def pin_edge(env, count=1, gap=2):
    dut = env.dut
    for _ in range(count):
        dut.ext_event.value = 1
        await RisingEdge(dut.clk)
        dut.ext_event.value = 0
        await ClockCycles(dut.clk, gap - 1)


@cocotb.test()
async def test_timing_interrupts(dut):
    """IRQ_ENABLE takes bits 8 to 15; the PPS event and overflow bits are set by their sources whatever the
    enable holds, are cleared by writing one, raise the pin only when enabled, and a clear of another bit leaves
    them set."""
    env = await bring_up(dut, 100_000)
    csr = env.csr
    problems = []
    await csr.write("LH_GLOBAL_IRQ_ENABLE", 0xFF00)
    seen = await csr.read("LH_GLOBAL_IRQ_ENABLE")
    if seen != 0xFF00:
        problems.append(f"IRQ_ENABLE reads {seen:#x} after a write of 0xFF00")
    await csr.write("LH_GLOBAL_IRQ_ENABLE", 0)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status:
        problems.append(f"IRQ_STATUS {status:#x} after reset with nothing happening")
    await csr.write("LH_PPS_CTRL", R.LH_PPS_CTRL_EVT_ENABLE_MASK)
    await ClockCycles(env.dut.clk, 5)
    await pin_edge(env)
    await ClockCycles(env.dut.clk, 20)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status != R.LH_IRQ_PPS_EVENT_MASK:
        problems.append(f"IRQ_STATUS {status:#x} after one captured edge, expected {R.LH_IRQ_PPS_EVENT_MASK:#x}")
    if sample(env.dut.irq) != 0:
        problems.append("the interrupt pin is high with every enable off")
    await csr.write("LH_GLOBAL_IRQ_ENABLE", R.LH_IRQ_PPS_EVENT_MASK)
    await ClockCycles(env.dut.clk, 4)
    if sample(env.dut.irq) != 1:
        problems.append("the interrupt pin is low with the PPS event bit set and enabled")
    # sixteen more edges fill the FIFO (one entry is already in it), so the last one overflows
    await pin_edge(env, 16)
    await ClockCycles(env.dut.clk, 20)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    want = R.LH_IRQ_PPS_EVENT_MASK | R.LH_IRQ_PPS_OVERFLOW_MASK
    if status != want:
        problems.append(f"IRQ_STATUS {status:#x} after an overflow, expected {want:#x}")
    overflow = await csr.read("LH_PPS_CNT_OVERFLOW")
    if overflow != 1:
        problems.append(f"CNT_OVERFLOW {overflow} after seventeen edges into sixteen entries")
    # clearing another bit leaves them; clearing the event bit leaves the overflow bit and drops the pin
    await csr.write("LH_GLOBAL_IRQ_STATUS", R.LH_IRQ_SERVO_LOCK_MASK)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status != want:
        problems.append(f"IRQ_STATUS {status:#x} after clearing bit 13 only")
    await csr.write("LH_GLOBAL_IRQ_STATUS", R.LH_IRQ_PPS_EVENT_MASK)
    await ClockCycles(env.dut.clk, 4)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status != R.LH_IRQ_PPS_OVERFLOW_MASK:
        problems.append(f"IRQ_STATUS {status:#x} after clearing the event bit")
    if sample(env.dut.irq) != 0:
        problems.append("the interrupt pin stays high with only a disabled bit set")
    await csr.write("LH_GLOBAL_IRQ_STATUS", 0xFFFF)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status:
        problems.append(f"IRQ_STATUS {status:#x} after clearing every bit")
    assert not problems, " | ".join(problems)
    env.finish()


@cocotb.test()
async def test_timing_path_interrupt_sources(dut):
    """Interrupt bits 8 to 12 from their sources on the timing port: a frame with the MAC error flag (PARSE_DROP),
    a Sync of another domain (PTP_DISCARD), a Delay_Req that never gets its sideband (DREQ_LOST), Syncs from a
    master 1 ms ahead that make the servo step (SERVO_STEP) and then estimate the frequency, and the silence after
    them (SERVO_HOLDOVER). Bit 13 stays clear without a lock, and writing ones clears them all."""
    from lh_model.grandmaster import Grandmaster
    from lh_model.ptp import SYNC, PtpMsg, frame_for

    env = await bring_up(dut, 100_000)
    csr = env.csr
    gm = Grandmaster(dut, seed=env.seed, log_interval=-16, delay_ms=600 << 16, delay_sm=600 << 16)
    gm.tx.withhold = lambda index: True
    gm.start()
    gm.offset = 1_000_000 << 16
    problems = []
    await csr.write("LH_TSTX_TIMEOUT", 100)
    await csr.write("LH_ENGINE_CTRL", R.LH_ENGINE_CTRL_ENABLE_MASK | R.LH_ENGINE_CTRL_LEARN_MASK)
    await csr.write("LH_SERVO_HOLDOVER_TIMEOUT", 2)
    await csr.write("LH_SERVO_CTRL", R.LH_SERVO_CTRL_ENABLE_MASK)
    gm.rx.send(frame_for(PtpMsg(SYNC, 1, 0, gm.port, 0, 0, -16, body_sec=1, body_ns=2)), mac_err=True)
    await ClockCycles(dut.clk, 50)
    await gm.sync(domain=7)
    await ClockCycles(dut.clk, 200)
    for _ in range(3):
        await gm.sync()
        await ClockCycles(dut.clk, 2_500)
    await ClockCycles(dut.clk, 3 * 1024)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    want = (R.LH_IRQ_PARSE_DROP_MASK | R.LH_IRQ_PTP_DISCARD_MASK | R.LH_IRQ_DREQ_LOST_MASK
            | R.LH_IRQ_SERVO_HOLDOVER_MASK | R.LH_IRQ_SERVO_STEP_MASK)
    servo = await csr.read("LH_SERVO_STATUS")
    counts = {name: await csr.read(name) for name in ("LH_PARSE_CNT_MAC_ERR", "LH_ENGINE_CNT_DOMAIN",
                                                      "LH_TSTX_CNT_ABANDONED", "LH_SERVO_CNT_STEP",
                                                      "LH_SERVO_CNT_HOLDOVER")}
    if status & 0xFF00 != want:
        problems.append(f"IRQ_STATUS {status:#x}, expected bits {want:#x} in 15:8 (servo status {servo:#x}, "
                        f"counters {counts})")
    await csr.write("LH_GLOBAL_IRQ_STATUS", 0xFFFF)
    status = await csr.read("LH_GLOBAL_IRQ_STATUS")
    if status:
        problems.append(f"IRQ_STATUS {status:#x} after clearing every bit")
    dut._log.info(f"servo status {servo:#x}, counters {counts}")
    assert not problems, " | ".join(problems)
    env.finish()
