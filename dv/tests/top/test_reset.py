"""Hard reset at the top level: alone, in mid-traffic, and with accesses in the first cycle after it."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from env import N_FEED_PORTS, TestbenchError, bring_up, sample
from expect import R, reset_values
from test_csr import TimeReads, read_full_time

from lh_model import records as rec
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
    env = await bring_up(dut, 40000, memory=True)
    rng = env.rng
    await env.setup_ring(buffers=14, buf_len=8192, log2=4)
    env.send_feed_traffic(frames=24, seq_base=0x10000)
    stop = [False]
    register_errors = []

    async def register_traffic():
        expected = 0
        while not stop[0]:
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
    await ClockCycles(dut.clk, rng.randint(700, 1000))
    first = await env.reset(rng.randint(3, 12))
    reset_start = env.reset_windows[-1][0]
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
        feed = record.source
        copies = sorted(((lane, post[(lane, record["seq"])]) for lane in (2 * feed, 2 * feed + 1)),
                        key=lambda item: item[1].accept_cycle)
        model = MatcherModel(feed)
        for lane, exp in copies:
            res = exp.result
            made = model.lookup(MatchMsg(feed, lane & 1, res.seq, res.time, res.epoch, res.latency, res.lat_valid,
                                         bool(exp.event.winner), res.flags), bus_epoch=0, bus_sec=0)
        (want,) = made
        want.line_b_free = copies[0][1].accept_cycle == copies[1][1].accept_cycle
        for text in want.compare(record):
            problems.append(f"pair {record['seq']:#x} of copies stamped from an invalid entry: {text}")
    assert status["LH_DMA_CNT_DROP0"] == 0
    assert not problems, problems[:8]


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
    dut.csr_araddr.value = R.LH_GLOBAL_SCRATCH
    dut.csr_arvalid.value = 1
    dut.csr_rready.value = 1
    dut.csr_awaddr.value = R.LH_GLOBAL_IRQ_ENABLE
    dut.csr_awvalid.value = 1
    dut.csr_wdata.value = 0x3
    dut.csr_wstrb.value = 0xF
    dut.csr_wvalid.value = 1
    dut.csr_bready.value = 1
    first = await reset_task
    # a one-beat frame whose first beat is in the first cycle after reset
    await env.runt_burst(1, 1, lane=4, now=True)
    seen = {"ar": None, "aw": None, "w": None, "r": None, "b": None, "rdata": None}
    for _ in range(12):
        await RisingEdge(dut.clk)
        cycle = env.cycle() - 1
        if sample(dut.csr_arvalid) and sample(dut.csr_arready):
            seen["ar"] = cycle
            dut.csr_arvalid.value = 0
        if sample(dut.csr_awvalid) and sample(dut.csr_awready):
            seen["aw"] = cycle
            dut.csr_awvalid.value = 0
        if sample(dut.csr_wvalid) and sample(dut.csr_wready):
            seen["w"] = cycle
            dut.csr_wvalid.value = 0
        if sample(dut.csr_rvalid) and seen["r"] is None:
            seen["r"] = cycle
            seen["rdata"] = sample(dut.csr_rdata)
        if sample(dut.csr_bvalid) and seen["b"] is None:
            seen["b"] = cycle
    env.csr.master.read_if.r_channel.clear()
    env.csr.master.write_if.b_channel.clear()
    env.events_in_reset = False
    # the register port takes them one cycle after the first cycle, as specified
    assert seen["ar"] == first + 1 and seen["aw"] == first + 1 and seen["w"] == first + 1, seen
    assert seen["r"] == first + 4 and seen["rdata"] == 0, seen
    assert seen["b"] == first + 3, seen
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
