"""Message stamps at the top level: SOF times, stamps, ordering and flags, against the model."""

import cocotb
from cocotb.triggers import ClockCycles
from env import N_FEED_PORTS, bring_up

from lh_model.tod import BYTE_TIME_DEFAULT


async def read_counters(env, lane):
    r = env.csr.r
    names = ("CNT_EVENTS", "CNT_STALE", "CNT_SOF_BAD", "CNT_EPOCH")
    return {n: await env.csr.read(r.LH_STAMP_REG(lane, getattr(r, f"LH_STAMP_{n}"))) for n in names}


async def read_rx_counters(env, port):
    r = env.csr.r
    names = ("CNT_FRAMES", "CNT_NO_SIDEBAND", "CNT_STRAY_SIDEBAND", "CNT_MAC_ERR", "LAST_TAG")
    return {n: await env.csr.read(r.LH_RX_REG(port, getattr(r, f"LH_RX_{n}"))) for n in names}


def expected_lane_counts(env, lane):
    accepted = env.handler.accepted[lane]
    return {
        "CNT_EVENTS": len(accepted),
        "CNT_STALE": sum(e.result.stale for e in accepted),
        "CNT_SOF_BAD": sum(e.result.sof_bad for e in accepted),
        "CNT_EPOCH": sum(e.result.epoch_cross for e in accepted),
    }


async def check_counters(env):
    for lane in range(N_FEED_PORTS):
        seen = await read_counters(env, lane)
        exp = expected_lane_counts(env, lane)
        assert seen == exp, f"lane {lane} counters {seen}, expected {exp}"
        rx = await read_rx_counters(env, lane)
        port = env.ports[lane]
        exp_rx = {"CNT_FRAMES": port.frames, "CNT_NO_SIDEBAND": port.no_sideband,
                  "CNT_STRAY_SIDEBAND": sum(1 for p, _ in env.stray_seen if p == lane), "CNT_MAC_ERR": 0,
                  "LAST_TAG": port.last_tag}
        assert rx == exp_rx, f"port {lane} counters {rx}, expected {exp_rx}"


@cocotb.test()
async def test_stamp_line_rate(dut):
    """Four ports at line rate, random SFD lanes and decision delays: every stamp exact, 4 cycles after."""
    env = await bring_up(dut, 12000)
    env.send_feed_traffic(frames=16, seq_base=0x1000)
    await env.wait_idle()
    env.finish()
    assert env.checker.checked == 4 * 16 * 32
    await check_counters(env)


@cocotb.test()
async def test_stamp_full_rate_backpressure(dut):
    """Beats back to back, above line rate, all four lanes addressed to one matcher and each frame's events offered
    back to back, so that the lane FIFOs fill and o_evt_ready drops; stamps stay exact and in order."""
    env = await bring_up(dut, 12000, handler_delay=(1, 4))
    env.handler.batch = True
    # frames faster than the wire overlap in wire time, so stamps of one port may go backward here
    env.checker.monotonic = False
    low_ready = [0] * N_FEED_PORTS

    def count_ready(edge):
        for lane in range(N_FEED_PORTS):
            if env.handler.driven[lane] is not None and getattr(dut, f"evt{lane}_ready").value == 0:
                low_ready[lane] += 1

    env.cycle_hooks.append(count_ready)
    env.send_feed_traffic(frames=12, seq_base=0x2000, line_rate=False, one_feed=True)
    await env.wait_idle()
    env.finish()
    assert env.checker.checked == 4 * 12 * 32
    dut._log.info(f"cycles with a waiting event and o_evt_ready low, per lane: {low_ready}")
    assert all(count > 0 for count in low_ready), low_ready
    await check_counters(env)


@cocotb.test()
async def test_stamp_programmed_byte_time_and_latency(dut):
    """A non-default byte time and a receive latency per port."""
    env = await bring_up(dut, 12000)
    await ClockCycles(dut.clk, 200)  # time well above every receive latency
    await env.write_byte_time(BYTE_TIME_DEFAULT + 123_457)
    for port in range(N_FEED_PORTS):
        await env.write_rx_latency(port, env.rng.randint(0, 150 << 16))
    await ClockCycles(dut.clk, 4)
    env.send_feed_traffic(frames=8, seq_base=0x3000)
    await env.wait_idle()
    env.finish()
    await check_counters(env)


@cocotb.test()
async def test_stamp_sideband_faults(dut):
    """Frames without the sideband and stray pulses: stamps flagged SOF bad, counters step."""
    env = await bring_up(dut, 12000)
    from lh_model.frames import build_frame

    for port in range(N_FEED_PORTS):
        env.feeds[port].line_rate()
        for index in range(8):
            frame = build_frame(range(index * 4, index * 4 + 4), port // 2, port & 1, port)
            sideband = index % 3 != 1
            strays = (2,) if index % 4 == 2 else ()
            env.feeds[port].send(frame.data, lane=env.rng.randint(0, 15), sideband=sideband, stray_beats=strays)
    await env.wait_idle()
    env.finish()
    assert env.checker.flagged > 0
    await check_counters(env)


def ns(value):
    return int(round(value * 65536))


@cocotb.test()
async def test_stamp_phase_step_mid_traffic(dut):
    """A forward and a backward phase step while all four ports carry traffic."""
    env = await bring_up(dut, 16000)
    env.send_feed_traffic(frames=14, seq_base=0x4000)
    await ClockCycles(dut.clk, 400)
    await env.step(ns(2500.25))
    await ClockCycles(dut.clk, 450)
    await env.step(-ns(1700.5))
    await env.wait_idle()
    env.finish()
    crossed = sum(e.result.epoch_cross for lane in range(N_FEED_PORTS) for e in env.handler.accepted[lane])
    epochs = {s.epoch for lane in range(N_FEED_PORTS) for s in env.handler.stamps[lane]}
    assert crossed > 0, "no event straddled a step"
    assert epochs == {0, 1, 2}, f"stamp epochs {epochs}"
    assert await env.csr.read("LH_TOD_CNT_STEP") == 2
    await check_counters(env)


async def slew_across_rollover(dut, before_ns, amount, rate, frames, msgs, cycles):
    env = await bring_up(dut, cycles)
    from lh_model.tod import Ts

    await env.set_time(Ts(7, 1_000_000_000 - before_ns, 0))
    await ClockCycles(dut.clk, 8)  # the bus shows the set five cycles after the command
    env.send_feed_traffic(frames=frames, msgs_per_frame=msgs, seq_base=0x5000)
    await ClockCycles(dut.clk, 20)
    slew_start = env.cycle()
    await env.slew(amount, rate=rate)
    await ClockCycles(dut.clk, 60)
    active = await env.csr.read("LH_TOD_STATUS")
    assert active & env.csr.r.LH_TOD_STATUS_SLEW_ACTIVE_MASK
    await env.wait_idle(limit=cycles)
    # the rollover happened inside the slew, and the whole slew ran
    env.finish()
    stamps = [s for lane in range(N_FEED_PORTS) for s in env.handler.stamps[lane]]
    assert {s.time.sec for s in stamps} == {7, 8}
    assert env.tod.slew_remaining(env.cycle()) == 0
    assert await env.csr.read("LH_TOD_STATUS") & env.csr.r.LH_TOD_STATUS_SLEW_ACTIVE_MASK == 0
    return env, slew_start


@cocotb.test()
async def test_stamp_negative_slew_across_rollover(dut):
    """A negative slew of 20 ns at 2^-8 ns a cycle that runs across the ns-to-seconds rollover."""
    env, slew_start = await slew_across_rollover(dut, 8000, -ns(20), 0x0100_0000, 150, 8, 12000)
    # 20 ns at 2^-8 ns a cycle takes 5,120 cycles, and the rollover falls about halfway
    assert env.cycle() - slew_start > 5120
    env.finish()
    await check_counters(env)


@cocotb.test()
async def test_stamp_order_under_max_slew(dut):
    """A negative slew with SLEW_RATE above the counter's limit (1/512 of the addend), across the rollover, under
    worst-case frames at line rate: stamps exact, and those of one port never backward."""
    env, slew_start = await slew_across_rollover(dut, 3000, -ns(10), 0xFFFF_FFFF, 20, 32, 16000)
    # 10 ns at the limit of 0x0180_0000 (3/512 ns) a cycle takes 1,707 cycles
    assert env.cycle() - slew_start > 1707
    env.finish()
    await check_counters(env)


@cocotb.test()
async def test_stamp_stale_tags(dut):
    """Events whose tag is 64 frames old are flagged stale; 65,472 frames back too; 65,536 back aliases."""
    env = await bring_up(dut, 120000)
    from lh_model.frames import build_frame

    # port 0: 70 short frames, then events naming tags 64 and 65 frames back
    env.feeds[0].line_rate()
    for index in range(70):
        env.feeds[0].send(build_frame([index], 0, 0, 0).data, lane=env.rng.randint(0, 15))
    await env.wait_idle()
    env.handler.inject(0, 69 - 64, 0x900, 73)
    env.handler.inject(0, 69 - 65, 0x901, 73)
    env.handler.inject(0, 69, 0x902, 73)
    await env.wait_idle()
    flags = [e.result.flags for e in env.handler.accepted[0][-3:]]
    assert flags == [2, 2, 0], f"flags {flags}"

    # port 1: one frame, then 65,536 one-beat frames, then late events for the first frame
    env.feeds[1].send(build_frame([7], 0, 1, 1).data, lane=3)
    env.handler.enabled[1] = False
    await env.wait_idle()
    first_frame = env.feeds[1].frames[-1]
    assert first_frame.dut_tag == 0
    first, last = await env.runt_burst(1, 65_536)
    assert (first, last) == (1, 0)
    await ClockCycles(dut.clk, 8)  # the last runt's entry is readable from four cycles after its beat
    env.handler.inject(1, 0, 7, 73)  # 65,536 frames back: finds the last runt's entry, no flag
    env.handler.inject(1, 1, 8, 73)  # 65,535 frames back: the entry of tag 65,473, stale
    env.handler.inject(1, 0xFFC0, 9, 73)  # 64 frames back from the last runt, stale
    await env.wait_idle()
    late = env.handler.accepted[1][-3:]
    assert [e.result.flags for e in late] == [0, 2, 2]
    assert late[0].result.time == env.ports[1].lookup(0).time + (73 * 5_368_709 + 128 >> 8)
    env.finish()
    await check_counters(env)


@cocotb.test()
async def test_stamp_stale_tag_bits(dut):
    """Events whose tag differs from the current frame's in one bit from 6 to 15 are each flagged stale."""
    env = await bring_up(dut, 20000)
    from lh_model.frames import build_frame

    env.feeds[2].line_rate()
    for index in range(70):
        env.feeds[2].send(build_frame([index], 1, 0, 0).data, lane=env.rng.randint(0, 15))
    await env.wait_idle()
    current = 69
    env.handler.inject(2, current, 0xA00, 73)
    for bit in range(6, 16):
        env.handler.inject(2, current ^ (1 << bit), 0xA00 + bit, 73)
    await env.wait_idle()
    flags = [e.result.flags for e in env.handler.accepted[2][-11:]]
    assert flags == [0] + [2] * 10, f"flags {flags}"
    # the stamps themselves are compared with the model in finish
    env.finish()
    await check_counters(env)
