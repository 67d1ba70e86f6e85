"""Stamp path tests: receive units, stampers and lane router against the cycle model."""

import cocotb

from ts_bench import N_LANES, N_PORTS, RX_STS_W, SUBNS, StampBench
from ts_model import (FLAG_EPOCH, FLAG_SOF_BAD, FLAG_STALE, NS_PER_SEC, RX_STS_FIELDS, decode, int_to_ts,
                      split_vector, ts_to_int)


def seed_for(offset):
    return cocotb.RANDOM_SEED * 1000 + offset


def random_config(bench, wide=False):
    rng = bench.rng
    if wide:
        bench.byte_time = rng.choice([0, 1, (1 << 32) - 1, rng.randrange(1 << 32)])
        bench.rx_latency = [rng.choice([0, (1 << 32) - 1, rng.randrange(1 << 32)]) for _ in range(N_PORTS)]
    else:
        bench.byte_time = rng.randint(5_000_000, 5_800_000)
        bench.rx_latency = [rng.randrange(200 << 16) for _ in range(N_PORTS)]
    bench.line_sel = rng.randrange(16)


def stamp_summary(bench):
    return ", ".join(f"{name} {value}" for name, value in bench.stats.items())


@cocotb.test()
async def test_random_traffic(dut):
    """Random frames, lanes, offsets, byte time, latency, decision delays and backpressure."""
    bench = StampBench(dut, seed_for(1), max_cycles=40_000)
    rng = bench.rng
    bench.tod_step = 3 * SUBNS + rng.randint(-2000, 2000)
    random_config(bench)
    await bench.reset()
    bench.feed_handler_on_tag(max_events=4, delay=(3, 60), offsets=(0, 16383))
    for port in range(N_PORTS):
        bench.ports[port].bubble_rate = 0.1
        bench.queue_random_frames(port, 400, no_sideband_rate=0.03, mac_err_rate=0.05)

    # Phases of light and heavy backpressure, with configuration changes and steps between them
    for phase in range(8):
        bench.out_ready_rate = rng.choice([1.0, 0.8, 0.6, 0.4])
        await bench.run(rng.randint(300, 900))
        # A short stall fills the lane FIFOs
        bench.out_ready_rate = 0.05
        await bench.run(rng.randint(20, 120))
        if phase % 2:
            random_config(bench, wide=(phase == 5))
        if phase in (2, 6):
            bench.step_time(rng.choice([1, -1]) * rng.randrange(1, 40_000 * SUBNS))
    await bench.drain()
    bench.check_all_delivered()
    bench.check_counters()
    dut._log.info("random traffic: %s", stamp_summary(bench))
    assert bench.stats["stamps"] > 1000
    assert bench.stats["full"] > 0, "lane FIFOs never filled"
    assert bench.stats["lat_valid"] > 500
    assert bench.stats["sof_bad"] > 0 and bench.stats["epoch"] > 0


@cocotb.test()
async def test_config_changes_every_cycle(dut):
    """Byte time and receive latency change on random cycles around first beats and events."""
    bench = StampBench(dut, seed_for(2), max_cycles=20_000)
    rng = bench.rng
    random_config(bench)
    await bench.reset()
    bench.feed_handler_on_tag(max_events=3, delay=(3, 12), offsets=(0, 16383))
    for port in range(N_PORTS):
        bench.queue_random_frames(port, 150, max_beats=6, max_gap=3)
    for _ in range(3000):
        if rng.random() < 0.3:
            random_config(bench, wide=rng.random() < 0.2)
        await bench.tick()
    await bench.drain()
    bench.check_all_delivered()
    bench.check_counters()
    dut._log.info("config churn: %s", stamp_summary(bench))
    assert bench.stats["stamps"] > 300


@cocotb.test()
async def test_lane_fifo_full(dut):
    """Events on every cycle while the matchers stall: ready drops, nothing is lost."""
    bench = StampBench(dut, seed_for(3), max_cycles=20_000)
    rng = bench.rng
    await bench.reset()
    for port in range(N_LANES):
        bench.ports[port].add_frame(beats=4, sideband=True, lane=port)
    await bench.run(8)
    for lane in range(N_LANES):
        for _ in range(400):
            bench.handlers[lane].add(0, rng.randrange(1 << 14), rng.randrange(2), bench.next_seq(),
                                     rng.randrange(2), 0)
    bench.out_ready = [0, 0]
    await bench.run(200)
    for lane in range(N_LANES):
        assert bench.lane_models[lane].used == 16 and len(bench.lane_models[lane].fifo) == 16
    bench.out_ready = [1, 0]
    await bench.run(100)
    bench.out_ready_rate = 0.5
    await bench.run(1500)
    await bench.drain()
    bench.check_all_delivered()
    bench.check_counters()
    dut._log.info("FIFO full: %s", stamp_summary(bench))
    assert bench.stats["stamps"] == 4 * 400
    assert bench.stats["not_ready"] > 1000


@cocotb.test()
async def test_stale_tags(dut):
    """An event 64 frames late is stale. One 65,536 frames late aliases the newer frame unflagged."""
    bench = StampBench(dut, seed_for(4), max_cycles=140_000)
    rng = bench.rng
    random_config(bench)
    await bench.reset()
    tag_cycle = {}

    def on_tag(port, tag, cycle):
        if port == 0:
            tag_cycle[tag] = cycle

    bench.on_tag = on_tag
    handler = bench.handlers[0]
    for _ in range(70):
        bench.ports[0].add_frame(beats=1, lane=rng.randrange(16))
    while not bench.ports[0].idle():
        await bench.tick()
    await bench.run(6)

    # Tag 3 was overwritten by tag 67, tag 69 is current
    stale_seq = bench.next_seq()
    fresh_seq = bench.next_seq()
    handler.add(3, 100, 0, stale_seq, 1, bench.cycle)
    handler.add(69, 100, 0, fresh_seq, 1, bench.cycle)
    await bench.run(12)
    assert bench.stamps[stale_seq]["flags"] == FLAG_STALE
    assert bench.stamps[fresh_seq]["flags"] == 0

    # Wrap the tag counter: frames 70 .. 65,541 make tag 5 current again
    for _ in range(65_536 + 5 - 70 + 1):
        bench.ports[0].add_frame(beats=1, lane=rng.randrange(16))
    while not bench.ports[0].idle():
        await bench.tick()
    await bench.run(6)
    alias_seq = bench.next_seq()
    old_seq = bench.next_seq()
    handler.add(5, 200, 1, alias_seq, 0, bench.cycle)
    handler.add(65_536 - 64 + 5, 200, 1, old_seq, 0, bench.cycle)
    await bench.drain()
    alias = bench.stamps[alias_seq]
    assert alias["flags"] == 0, "a tag 65,536 frames back aliases the current frame"
    want = int_to_ts(ts_to_int(bench.rx_models[0].entries[5]["sof"]) + ((200 * bench.byte_time + 128) >> 8))
    assert alias["stamp"] == want
    assert bench.stamps[old_seq]["flags"] == FLAG_STALE
    bench.check_all_delivered()
    bench.check_counters()


@cocotb.test()
async def test_stale_tag_bits(dut):
    """Events whose tag differs from the table entry's in a single bit from 6 to 15 are each stale."""
    bench = StampBench(dut, seed_for(12), max_cycles=3_000)
    rng = bench.rng
    random_config(bench)
    await bench.reset()
    for _ in range(70):
        bench.ports[0].add_frame(beats=1, lane=rng.randrange(16))
    while not bench.ports[0].idle():
        await bench.tick()
    await bench.run(6)

    # Tag 69 is current. Each event below reads its entry, and only a full 16-bit compare flags all of them.
    handler = bench.handlers[0]
    current = 69
    fresh_seq = bench.next_seq()
    handler.add(current, 40, 0, fresh_seq, 1, bench.cycle)
    flipped = {}
    for bit in range(6, 16):
        seq = bench.next_seq()
        flipped[bit] = seq
        handler.add(current ^ (1 << bit), 40, 0, seq, 1, bench.cycle)
    await bench.drain()

    assert bench.stamps[fresh_seq]["flags"] == 0
    unflagged = [bit for bit, seq in flipped.items() if bench.stamps[seq]["flags"] != FLAG_STALE]
    assert not unflagged, f"tag bits {unflagged} flipped, yet not flagged stale"
    bench.check_all_delivered()
    bench.check_counters()


@cocotb.test()
async def test_sideband_faults(dut):
    """A first beat without its pulse, stray pulses and MAC errors are counted and flagged."""
    bench = StampBench(dut, seed_for(5), max_cycles=5_000)
    random_config(bench)
    await bench.reset()
    port = 1
    driver = bench.ports[port]
    driver.add_frame(beats=3, sideband=True, lane=7, gap=4)
    driver.add_frame(beats=5, sideband=False, lane=0, gap=4)
    driver.add_frame(beats=4, sideband=True, lane=2, mac_err=True, gap=2)
    driver.add_frame(beats=1, sideband=False, gap=2)
    timing = bench.ports[4]
    timing.add_frame(beats=2, sideband=False, gap=3)
    timing.add_frame(beats=2, sideband=True, lane=9)
    # Stray pulses: idle before the third frame and on its second beat
    start = bench.cycle
    driver.stray_at = {start + 14, start + 17}
    timing.stray_at = {start + 3}
    seqs = {}

    def on_tag(bench_port, tag, cycle):
        if bench_port == port:
            seqs[tag] = bench.next_seq()
            bench.handlers[port].add(tag, 60, 1, seqs[tag], 1, cycle + 5)

    bench.on_tag = on_tag
    await bench.run(60)
    await bench.drain()
    assert sorted(seqs) == [0, 1, 2, 3]
    flags = [bench.stamps[seqs[tag]]["flags"] for tag in range(4)]
    assert flags == [0, FLAG_SOF_BAD, 0, FLAG_SOF_BAD], f"stamp flags {flags}"
    counters = bench.rx_models[port].counters
    assert counters["cnt_no_sideband"] == 2 and counters["cnt_stray_sideband"] == 2
    assert counters["cnt_mac_err"] == 1 and counters["cnt_frames"] == 4
    timing_counters = bench.rx_models[4].counters
    assert timing_counters["cnt_no_sideband"] == 1 and timing_counters["cnt_stray_sideband"] == 1
    bench.check_all_delivered()
    bench.check_counters()


@cocotb.test()
async def test_epoch_crossing(dut):
    """A step between a frame's first beat and its event flags the stamp and voids the latency."""
    bench = StampBench(dut, seed_for(6), max_cycles=5_000)
    random_config(bench)
    await bench.reset()
    bench.ports[2].add_frame(beats=2, lane=4)
    await bench.run(8)
    before = bench.next_seq()
    bench.handlers[2].add(0, 10, 0, before, 1, bench.cycle)
    await bench.run(6)
    bench.step_time(5 * SUBNS)
    await bench.run(2)
    after = bench.next_seq()
    bench.handlers[2].add(0, 10, 0, after, 1, bench.cycle)
    await bench.drain()
    assert bench.stamps[before]["flags"] == 0
    assert bench.stamps[after]["flags"] == FLAG_EPOCH
    assert bench.stamps[after]["stamp"] == bench.stamps[before]["stamp"]
    bench.check_all_delivered()
    bench.check_counters()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic: ready low in reset, no pre-reset SOF entry used as good, tags restart."""
    bench = StampBench(dut, seed_for(7), max_cycles=30_000)
    rng = bench.rng
    random_config(bench)

    # An event in the first cycle after the power-up reset finds every entry invalid
    first = bench.next_seq()
    bench.handlers[0].add(rng.randrange(1 << 16), 5, 0, first, 0, 0)
    await bench.reset(cycles=3)
    await bench.run(8)
    assert bench.accept_cycle[first] == 3
    assert bench.stamps[first]["flags"] == FLAG_SOF_BAD

    bench.feed_handler_on_tag(max_events=4, delay=(3, 30), offsets=(0, 4000))
    for port in range(N_PORTS):
        bench.queue_random_frames(port, 250, max_beats=8, max_gap=3)
    for round_index in range(4):
        bench.out_ready_rate = rng.choice([1.0, 0.3, 0.0])
        await bench.run(rng.randint(400, 900))
        # Reset with events queued at the feed handler for frames from before the reset
        for handler in bench.handlers:
            handler.flush()
        reset_cycles = rng.randint(1, 6)
        for lane in range(N_LANES):
            for tag in rng.sample(range(64), 3):
                bench.handlers[lane].add(tag, rng.randrange(1000), rng.randrange(2), bench.next_seq(), 0,
                                         bench.cycle)
        first_after = bench.handlers[0].queue[0]["seq"]
        await bench.reset(cycles=reset_cycles)
        bench.out_ready_rate = 1.0
        bench.out_ready = [1, 1]
        await bench.run(10)
        assert bench.accept_cycle[first_after] == bench.cycle - 10
        assert bench.stamps[first_after]["flags"] == FLAG_SOF_BAD
    await bench.drain()
    for seq, stamp in bench.stamps.items():
        if stamp["flags"] == 0:
            assert stamp["stamp"] is not None
    bench.check_all_delivered()
    bench.check_counters()
    dut._log.info("reset: %s, events lost in resets %d", stamp_summary(bench), bench.reset_losses)
    assert bench.reset_losses > 0


@cocotb.test()
async def test_short_resets(dut):
    """Resets of one and two cycles in mid-traffic, after a step and with a byte time and receive latencies
    away from their reset values. Frames run back to back, so every port has a beat in the first cycle after
    the reset, and that frame must take time 0 in epoch 0 with the reset configuration."""
    bench = StampBench(dut, seed_for(9), max_cycles=30_000)
    rng = bench.rng
    random_config(bench)
    await bench.reset()
    bench.feed_handler_on_tag(max_events=4, delay=(3, 12), offsets=(0, 600))
    for port in range(N_PORTS):
        bench.queue_random_frames(port, 1000, max_beats=6, max_gap=0)
    resets = 0
    for round_index in range(10):
        bench.out_ready_rate = rng.choice([1.0, 0.5])
        await bench.run(rng.randint(100, 300))
        bench.step_time(rng.randrange(1, 1000) * SUBNS)
        random_config(bench)
        await bench.run(rng.randint(0, 6))
        for handler in bench.handlers:
            handler.flush()
        # Events for frames from before the reset, taken from the first cycle after it
        for lane in range(N_LANES):
            for tag in rng.sample(range(64), 2):
                bench.handlers[lane].add(tag, rng.randrange(600), rng.randrange(2), bench.next_seq(), 0,
                                         bench.cycle)
        first_after = [handler.queue[0]["seq"] for handler in bench.handlers]
        await bench.reset(cycles=1 + round_index % 2)
        resets += 1
        bench.out_ready_rate = 1.0
        bench.out_ready = [1, 1]
        await bench.run(12)
        for lane in range(N_LANES):
            assert bench.accept_cycle[first_after[lane]] == bench.cycle - 12
            assert bench.stamps[first_after[lane]]["flags"] == FLAG_SOF_BAD
        # The first frame after the reset, as the model has it after checking every SOF info pulse
        for port in range(N_LANES):
            entry = bench.rx_models[port].entries[0]
            assert entry["tag"] == 0 and entry["epoch"] == 0, f"port {port}: first frame {entry}"
            assert entry["sof"] is not None and entry["sof"][0] == 0, f"port {port}: first frame {entry}"
    await bench.drain()
    bench.check_all_delivered()
    bench.check_counters()
    dut._log.info("short resets: %d, %s, events lost in resets %d", resets, stamp_summary(bench),
                  bench.reset_losses)
    assert bench.stats["stamps"] > 500 and bench.stats["lat_valid"] > 100


@cocotb.test()
async def test_second_rollover(dut):
    """SOF times, stamps and latencies across a second boundary and with the bus near zero."""
    bench = StampBench(dut, seed_for(8), max_cycles=20_000)
    rng = bench.rng
    bench.tod = (77, NS_PER_SEC - 3_000, 0)
    random_config(bench)
    bench.rx_latency = [rng.randrange(4000 << 16) for _ in range(N_PORTS)]
    await bench.reset()
    bench.feed_handler_on_tag(max_events=4, delay=(3, 200), offsets=(0, 16383))
    for port in range(N_PORTS):
        bench.queue_random_frames(port, 200, max_beats=4, max_gap=4)
    await bench.run(3000)
    # A set close to zero makes SOF times negative for a while
    bench.tod = (0, 1_000, 0)
    bench.tod_epoch = (bench.tod_epoch + 1) % 16
    for port in range(N_PORTS):
        bench.queue_random_frames(port, 100, max_beats=4, max_gap=4)
    await bench.drain(limit=8000)
    bench.check_all_delivered()
    bench.check_counters()
    negatives = sum(model.negatives for model in bench.rx_models)
    dut._log.info("rollover: %s, negative SOF times %d", stamp_summary(bench), negatives)
    assert negatives > 0


@cocotb.test()
async def test_event_meets_table_write(dut):
    """An event in the cycle of its frame's table write reads the entry as it was before the write, and one a cycle
    later reads the frame's own entry. Before the table has wrapped the old entry is invalid, after it the entry of
    the frame 64 tags earlier is stale."""
    bench = StampBench(dut, seed_for(10), max_cycles=3_000)
    rng = bench.rng
    random_config(bench)
    await bench.reset()
    # Cycles from the tag to the event: the tag shows in c + 1 and the table write is in c + 3
    delays = {0: 2, 1: 3, 66: 1, 67: 2, 68: 3}
    seqs = {}
    tag_cycles = {}

    def on_tag(port, tag, cycle):
        if port == 0 and tag in delays:
            tag_cycles[tag] = cycle
            seqs[tag] = bench.next_seq()
            bench.handlers[0].add(tag, 100, 0, seqs[tag], 1, cycle + delays[tag])

    bench.on_tag = on_tag
    for _ in range(70):
        bench.ports[0].add_frame(beats=1, lane=rng.randrange(16), gap=4)
    await bench.drain()
    flags = {tag: bench.stamps[seqs[tag]]["flags"] for tag in delays}
    assert flags == {0: FLAG_SOF_BAD, 1: 0, 66: FLAG_STALE, 67: FLAG_STALE, 68: 0}, flags
    # Each event was taken in the cycle it aimed at
    for tag, delay in delays.items():
        assert bench.accept_cycle[seqs[tag]] == tag_cycles[tag] + delay, tag
    bench.check_all_delivered()
    bench.check_counters()


@cocotb.test()
async def test_counter_and_error_timing(dut):
    """Every receive unit's counters show a beat from two cycles after it and evt_err pulses in the cycle after a
    beat that steps an error counter, checked in every cycle under sideband faults, stray pulses and MAC errors.
    The frame tag and last_tag hold the latest frame's tag from the cycle after its first beat."""
    bench = StampBench(dut, seed_for(11), max_cycles=3_000)
    rng = bench.rng
    random_config(bench)
    await bench.reset()
    start = bench.cycle
    for port in range(N_PORTS):
        bench.queue_random_frames(port, 60, max_beats=5, max_gap=3, no_sideband_rate=0.2, mac_err_rate=0.2)
        bench.ports[port].stray_at = {start + rng.randrange(600) for _ in range(40)}
    errors = ("cnt_no_sideband", "cnt_stray_sideband", "cnt_mac_err")
    history = {}
    pulses = 0
    while bench.cycle < start + 700:
        await bench.tick()
        cycle = bench.cycle - 1
        history[cycle] = [dict(model.counters, last_tag=model.last_tag) for model in bench.rx_models]
        if cycle < start + 2:
            continue
        got = [decode(bits, RX_STS_FIELDS) for bits in split_vector(str(dut.rx_sts.value), N_PORTS, RX_STS_W)]
        tags = [int(bits, 2) for bits in split_vector(str(dut.tag.value), N_PORTS, 16)]
        for port in range(N_PORTS):
            shown = dict(history[cycle - 2][port], last_tag=history[cycle - 1][port]["last_tag"])
            stepped = any(history[cycle - 1][port][name] != shown[name] for name in errors)
            want = dict(shown, evt_err=int(stepped))
            have = {name: got[port][name] for name in want}
            assert have == want, f"cycle {cycle} port {port}: {have}, model {want}"
            assert tags[port] == (shown["last_tag"] if port < N_LANES else 0), f"cycle {cycle} port {port}: tag"
            pulses += int(stepped)
    assert pulses > 50
    await bench.drain()
    bench.check_counters()
