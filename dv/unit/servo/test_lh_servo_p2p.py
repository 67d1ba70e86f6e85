"""Unit tests of lh_servo in peer-to-peer mode, every update compared with the bit-exact servo and its link rules."""

import random

import cocotb

from lh_model.servo import DELAY, FREQ, HOLDOVER, TRACK, Meas, Plant, ServoCfg, wrap_signed
from servo_p2p import link_sample
from test_lh_servo import HOLD_LATENCY, LATENCY, SEED, bench, ns, true_offsets

LOG_INTERVAL = -8
BASE = ns(300)
ANCHOR = ns(20)
# A link sample of cycle x shows in x + 9 on an idle datapath; a run starts in x + 2 and holds it to x + 8
LINK_SHOW = 9
LINK_START = 2
LINK_COMMIT = 6
UPDATE_LAST = LATENCY - 1
# a dropped sample shows in cnt_link_drop two cycles after the decision
DROP_SHOW = 2
WAIT_SHOW = LATENCY + LINK_COMMIT + 1


def p2p_meas(index, meas):
    """The engine's measurement in peer-to-peer mode: sm carries nothing."""
    return Meas(**{**meas.__dict__, "sm": 0, "sm_fresh": 0, "sm_seq_id": 0})


async def p2p_bench(dut, cfg, **kwargs):
    env = await bench(dut, cfg, **kwargs)
    env.p2p = 1
    await env.restart()
    assert env.get("sts_link_wait") == 1
    return env


def link_status(env):
    return env.get("sts_cnt_link"), env.get("sts_cnt_link_drop"), env.get("sts_delay", 64)


async def run_p2p(env, plant, syncs, turnaround=ns(3_000), rng=None, spread=150, window=(0.2, 0.5), var=0,
                  modify=p2p_meas):
    """Feed Syncs from the plant with one link delay exchange per Sync interval. The exchange starts a random
    fraction (window) of an interval after the Sync in plant time, and its sample reaches the servo at a random
    cycle from the update's results on, so it may meet the next update. Returns the loop records and the samples
    sent."""
    rng = rng or random.Random(SEED)
    sent = []

    async def on_update(index, event, result):
        start = event.arrival + int(plant.interval * rng.uniform(*window))
        var_req = rng.randint(-var, var)
        var_resp = rng.randint(-var, var)

        # computed when it is sent, once the update's commands have reached the plant
        def exchange(start=start, var_req=var_req, var_resp=var_resp):
            value = link_sample(plant, start, turnaround, var_req, var_resp)
            if value is not None:
                sent.append(value)
            return value
        # after the update's commands and the stand-in's step, if any
        cycle = max(env.cycle, env.last_accept + LATENCY) + 10 + rng.randint(0, spread)
        env.link_plan[cycle] = exchange

    records = await env.run_plant(plant, syncs, modify=modify, on_update=on_update)
    env.link_plan.clear()
    await env.idle(LATENCY)
    env.check_status(env.cycle, env.model.status())
    return records, sent


async def p2p_lock(dut, ppm, log_interval):
    env = await p2p_bench(dut, ServoCfg())
    plant = Plant(ppm=ppm, master_start_ns=5_000, delay_ms_ns=400, delay_sm_ns=400, log_interval=log_interval,
                  seed=SEED, epoch=env.epoch)
    records, sent = await run_p2p(env, plant, 200)
    model = env.model
    assert model.locked and model.state == TRACK
    offsets = true_offsets(records)
    assert max(abs(value) for value in offsets[64:]) < 2.0, max(abs(value) for value in offsets[64:])
    true_delay = plant.true_delay() / 65536
    assert abs(model.d / 65536 - true_delay) < 1.0, (model.d / 65536, true_delay)
    assert env.get("sts_cnt_link") == len(sent) and env.get("sts_cnt_link_drop") == 0
    assert env.get("sts_link_wait") == 0
    env.model_check_end()


@cocotb.test()
async def test_p2p_lock_plus_50ppm(dut):
    """Lock in peer-to-peer mode from +50 ppm at a 1 s interval, one link sample per interval."""
    await p2p_lock(dut, 50, 0)


@cocotb.test()
async def test_p2p_lock_minus_50ppm(dut):
    """Lock in peer-to-peer mode from -50 ppm at the 2^-16 s interval of the top-level simulation."""
    await p2p_lock(dut, -50, -16)


@cocotb.test()
async def test_p2p_wait_for_first_sample(dut):
    """Without link samples the servo estimates the frequency and then waits in DELAY, with no rate update and
    link_wait set. A first sample shows exactly 9 cycles after it arrives, the next Sync tracks, and the loop locks.
    When the samples stop, the filtered delay is kept."""
    env = await p2p_bench(dut, ServoCfg())
    plant = Plant(ppm=20, master_start_ns=600, delay_ms_ns=400, delay_sm_ns=400, log_interval=-12, seed=SEED,
                  epoch=env.epoch)
    records = await env.run_plant(plant, 30, modify=p2p_meas)
    assert env.model.state == DELAY and not env.model.d_valid
    assert all(result.upd is None for _, _, result, _ in records)
    assert env.model.cnt_freq_skip == 0 and any(result.addends for _, _, result, _ in records)
    assert env.get("sts_link_wait") == 1 and env.get("sts_delay_valid") == 0 and env.get("sts_state") == DELAY

    # the first sample, on an idle datapath
    await env.until(env.last_accept + LATENCY + 10)
    x = env.cycle
    value = ns(400) + 0x1234
    await env.send_link(value)
    await env.until(x + LINK_SHOW - 1)
    assert (env.get("sts_link_wait"), env.get("sts_delay_valid"), env.get("sts_cnt_link")) == (1, 0, 0)
    await env.tick()
    assert (env.get("sts_link_wait"), env.get("sts_delay_valid"), env.get("sts_cnt_link")) == (0, 1, 1)
    assert env.get("sts_delay", 64) == value

    records, sent = await run_p2p(env, plant, 140)
    assert records[0][2].upd is not None, "the Sync after the first sample does not track"
    assert env.model.locked
    offsets = true_offsets(records)
    assert max(abs(offset) for offset in offsets[64:]) < 2.0
    assert env.get("sts_cnt_link") == len(sent) + 1

    # samples stop: the delay is kept and the loop stays locked
    delay = env.model.d
    records = await env.run_plant(plant, 40, modify=p2p_meas)
    assert env.model.d == delay and env.get("sts_delay", 64) == delay
    assert env.model.locked and all(result.upd is not None for _, _, result, _ in records)
    env.model_check_end()


async def send_spaced(env, **fields):
    """One measurement as soon as the datapath takes it; sm_fresh and sm are set to show that they are ignored."""
    if env.last_accept is not None:
        await env.until(env.last_accept + LATENCY)
    fields.setdefault("sm", ns(5_000))
    fields.setdefault("sm_fresh", 1)
    fields.setdefault("sm_seq_id", fields["seq_id"])
    return await env.send(Meas(log_interval=LOG_INTERVAL, epoch=env.epoch, **fields))


async def enter_track(env):
    """Restart in peer-to-peer mode, anchor and estimate without drift, take a first link sample of BASE and make
    a first tracking update. Returns the next sequence number."""
    await env.restart()
    seq = 100
    await send_spaced(env, ms=ANCHOR, seq_id=seq)
    assert env.model.state == FREQ
    await send_spaced(env, ms=ANCHOR, seq_id=seq + 1)
    assert env.model.state == DELAY
    await env.until(env.last_accept + LATENCY + 2)
    await env.send_link(BASE)
    await env.idle(LINK_SHOW)
    assert env.model.d == BASE and env.model.d_valid
    result = await send_spaced(env, ms=BASE + ns(1), seq_id=seq + 2)
    assert result.upd is not None and env.model.last_offset == ns(1)
    return seq + 3


class FilterCheck:
    """The filter of the servo section, computed here from the samples the test sends, to check the delay that
    the status shows and the offset that each update forms."""

    def __init__(self, env, after_estimate):
        self.d = env.model.d
        self.after_estimate = after_estimate  # samples taken since the frequency estimate
        self.shift = env.cfg.delay_shift

    def take(self, value):
        if self.after_estimate == 1:
            self.d = value
        else:
            self.d = wrap_signed(self.d + ((value - self.d) >> self.shift))
        self.after_estimate += 1
        return self.d


async def idle_datapath(env):
    await env.until(max(env.cycle, env.last_accept + LATENCY + 20))


async def meet(env, rng, seq, offsets_from_meas, values):
    """One measurement in cycle a and a link sample in each cycle a + k for k in offsets_from_meas. Returns a, the
    measurement's ms and the next sequence number."""
    await idle_datapath(env)
    a = env.cycle - min([0] + list(offsets_from_meas))
    for k, value in zip(offsets_from_meas, values):
        env.link_plan[a + k] = lambda value=value: value
    ms = BASE + rng.randint(-ns(2), ns(2))
    await env.until(a)
    await send_spaced(env, ms=ms, seq_id=seq)
    assert env.last_accept == a
    await env.until(a + max([0] + list(offsets_from_meas)) + 1)
    return a, ms, seq + 1


async def expect_count(env, cycle, cnt_link, cnt_link_drop=None):
    """The link counters as the status showed them in cycle, from the bench's trace when that cycle is past."""
    if env.cycle <= cycle:
        await env.until(cycle)
        await env.tick()
    got_link, got_drop, _ = env.link_trace[cycle]
    assert got_link == cnt_link, (cycle, got_link, cnt_link)
    if cnt_link_drop is not None:
        assert got_drop == cnt_link_drop, (cycle, got_drop, cnt_link_drop)


def traced_delay(env, cycle):
    return env.link_trace[cycle][2]


@cocotb.test()
async def test_p2p_link_meets_update(dut):
    """A link sample in every cycle from 9 before a Sync measurement to 171 after it: on an idle datapath it shows 9
    cycles after it arrives, a run ended by the update's start or a sample that arrives while the update runs
    shows 7 cycles after the update's results, and a run that commits in the update's start cycle is used by the
    update. Then pairs of samples: one replacing another, a run ended while a newer sample waits or arrives, and a
    sample arriving as the waiting one starts its run."""
    env = await p2p_bench(dut, ServoCfg(lock_count=255), budget=200_000)
    env.link_trace = {}
    rng = random.Random(SEED)
    seq = await enter_track(env)
    check = FilterCheck(env, after_estimate=1)
    taken, drops = link_status(env)[:2]

    for k in range(-9, LATENCY + 12):
        value = BASE + rng.randint(-ns(4), ns(4))
        before = check.d
        a, ms, seq = await meet(env, rng, seq, [k], [value])
        x = a + k
        idle = x + LINK_START + LINK_COMMIT <= a + 1 or x + LINK_START > a + UPDATE_LAST
        show = x + LINK_SHOW if idle else a + WAIT_SHOW
        expected_d = check.take(value)
        # a run that commits in the update's start cycle, a + 1, is used by the update
        used = expected_d if show <= a + 2 else before
        assert env.model.last_offset == wrap_signed(ms - used), k
        await expect_count(env, show - 1, taken, drops)
        await expect_count(env, show, taken + 1, drops)
        assert traced_delay(env, show) == expected_d, k
        taken += 1
    await env.settle()

    # pairs of samples: the offsets, the show cycles of the samples taken, the cycles in which a drop shows
    cases = [
        # the second replaces the first while the update runs
        ((10, 50), [WAIT_SHOW], [51 + DROP_SHOW]),
        # a run ended by the update's start while a newer sample waits
        ((-5, -3), [WAIT_SHOW], [1 + DROP_SHOW]),
        # a run ended by the update's start as a newer sample arrives
        ((-4, 0), [WAIT_SHOW], [1 + DROP_SHOW]),
        # a sample that arrives as the waiting one starts its run waits for that run
        ((157, 159), [WAIT_SHOW, WAIT_SHOW + LINK_COMMIT + 1], []),
    ]
    for offsets_from_meas, shows, dropped in cases:
        values = [BASE + rng.randint(-ns(4), ns(4)) for _ in offsets_from_meas]
        expected = [check.take(value) for value in values[-len(shows):]]
        points = [(show, "taken", index) for index, show in enumerate(shows)] + \
            [(cycle, "drop", index) for index, cycle in enumerate(dropped)]
        a, _, seq = await meet(env, rng, seq, offsets_from_meas, values)
        for cycle, kind, index in sorted(points):
            count_taken = taken + sum(1 for show in shows if show < cycle)
            count_drops = drops + sum(1 for drop in dropped if drop < cycle)
            await expect_count(env, a + cycle - 1, count_taken, count_drops)
            await expect_count(env, a + cycle, count_taken + (kind == "taken"), count_drops + (kind == "drop"))
            if kind == "taken":
                assert traced_delay(env, a + cycle) == expected[index]
        taken += len(shows)
        drops += len(dropped)
        await env.settle()
        assert link_status(env)[:2] == (taken, drops), offsets_from_meas
    env.model_check_end()


@cocotb.test()
async def test_p2p_link_meets_holdover(dut):
    """With holdover_timeout 1, a link sample in each cycle from 9 before the holdover entry to 15 after its start:
    a run ended by the entry, or a sample arriving during it, shows 7 cycles after the entry's results. A sample
    taken in holdover updates the delay and leaves the servo in HOLDOVER, and the next Sync tracks."""
    env = await p2p_bench(dut, ServoCfg(holdover_timeout=1, lock_count=255), budget=200_000)
    env.link_trace = {}
    rng = random.Random(SEED)
    seq = await enter_track(env)
    check = FilterCheck(env, after_estimate=1)
    taken = link_status(env)[0]
    holdovers = env.model.cnt_holdover
    for k in range(-9, HOLD_LATENCY):
        await idle_datapath(env)
        await send_spaced(env, ms=BASE + rng.randint(-ns(2), ns(2)), seq_id=seq)
        seq += 1
        assert env.model.state == TRACK
        h = env.hold_at
        x = h + k
        value = BASE + rng.randint(-ns(4), ns(4))
        await env.until(x)
        await env.send_link(value)
        held = x + LINK_START + LINK_COMMIT - 1 >= h and x + LINK_START <= h + HOLD_LATENCY - 1
        show = h + HOLD_LATENCY + LINK_COMMIT + 1 if held else x + LINK_SHOW
        await expect_count(env, show - 1, taken)
        await expect_count(env, show, taken + 1)
        assert traced_delay(env, show) == check.take(value)
        taken += 1
        await env.until(max(env.cycle, h + HOLD_LATENCY + 1))
        assert env.get("sts_state") == HOLDOVER and env.model.state == HOLDOVER
        holdovers += 1
        assert env.model.cnt_holdover == holdovers
    result = await send_spaced(env, ms=BASE + ns(1), seq_id=seq)
    assert result.upd is not None and env.model.state == TRACK
    await env.settle()
    env.model_check_end()


@cocotb.test()
async def test_p2p_restart_changes_mode(dut):
    """End-to-end lock with link samples on the port, which are counted and ignored; a restart into peer-to-peer
    mode clears the delay and waits for a link sample; a sample waiting at a restart, or in its run, is counted,
    one in the restart pulse's cycle is not seen; a peer-to-peer lock; back to end-to-end by a restart with the
    mode input changing one cycle after the pulse, and a lock again. While enable is low, samples are neither
    taken nor counted."""
    env = await bench(dut, ServoCfg(), budget=600_000)
    env.link_trace = {}
    rng = random.Random(SEED + 7)
    plant = Plant(ppm=30, master_start_ns=2_000, delay_ms_ns=350, delay_sm_ns=350, log_interval=-13, seed=SEED)
    records, sent = await run_p2p(env, plant, 130, rng=rng, modify=None)
    assert env.model.locked and env.model.state == TRACK
    e2e_delay = env.model.d
    assert link_status(env)[:2] == (0, len(sent))
    drops = len(sent)

    # into peer-to-peer mode with samples in the cycles r - 1 (seen in the old mode), r (not seen) and r + 1
    await env.idle(LATENCY)
    r = env.cycle + 1
    for cycle, value in ((r - 1, ns(350)), (r, ns(351)), (r + 1, ns(352))):
        env.link_plan[cycle] = lambda value=value: value
    await env.tick()
    env.p2p = 1
    await env.restart()
    await env.until(r + 2)
    assert env.get("sts_link_wait") == 1 and env.get("sts_delay_valid") == 0 and env.get("sts_delay", 64) == 0
    drops += 1
    await expect_count(env, r + 1 + LINK_SHOW - 1, 0, drops)
    await expect_count(env, r + 1 + LINK_SHOW, 1, drops)
    assert traced_delay(env, r + 1 + LINK_SHOW) == ns(352)

    # a restart pulse in cycle r meets a sample that waits (from r - 1) and one whose run is in progress (from r - 3)
    for distance in (1, 3):
        await env.idle(20)
        r = env.cycle + distance
        env.link_plan[r - distance] = lambda: ns(353)
        await env.until(r)
        await env.restart()
        drops += 1
        assert link_status(env)[:2] == (1, drops), distance
        assert env.get("sts_delay_valid") == 0 and env.get("sts_link_wait") == 1

    plant = Plant(ppm=-30, master_start_ns=2_000, delay_ms_ns=350, delay_sm_ns=350, log_interval=-13, seed=SEED,
                  epoch=env.epoch)
    records, sent = await run_p2p(env, plant, 130, rng=rng)
    assert env.model.locked and max(abs(value) for value in true_offsets(records)[64:]) < 2.0
    assert link_status(env)[:2] == (1 + len(sent), drops)
    taken = 1 + len(sent)

    # enable low: samples neither taken nor counted; the rising enable starts over in the same mode
    env.cfg.enable = 0
    env.drive_cfg()
    await env.idle(3)
    for _ in range(3):
        await env.send_link(ns(360))
        await env.idle(30)
    assert link_status(env)[:2] == (taken, drops)
    env.cfg.enable = 1
    env.drive_cfg()
    await env.tick()
    env.model.restart(env.addend)
    env.last_accept = None
    await env.idle(4)
    env.check_status(env.cycle, env.model.status())
    assert env.get("sts_link_wait") == 1

    # back to end-to-end mode, with the engine's mode switching one cycle after the restart pulse
    env.restart_pulse = 1
    await env.tick()
    env.p2p = 0
    env.model.p2p = False
    env.model.restart(env.addend)
    env.last_accept = None
    env.undo = None
    await env.idle(4)
    env.check_status(env.cycle, env.model.status())
    assert env.get("sts_link_wait") == 0
    plant = Plant(ppm=10, master_start_ns=2_000, delay_ms_ns=350, delay_sm_ns=350, log_interval=-13, seed=SEED,
                  epoch=env.epoch)
    records, sent = await run_p2p(env, plant, 130, rng=rng, modify=None)
    assert env.model.locked and env.model.d_valid
    assert abs(env.model.d - e2e_delay) < ns(2)
    assert link_status(env)[:2] == (taken, drops + len(sent))
    env.model_check_end()


@cocotb.test()
async def test_p2p_slow_peer(dut):
    """A peer that answers after 10 ms, at a 2^-6 s interval from 50 ppm: samples measured before the frequency
    estimate are 250 ns long. The filter starts again at the second sample after the estimate, so after 64 samples
    the delay is within 0.5 ns and the loop locks, where a filter started only by the first sample would still be
    off by more than 2 ns."""
    env = await p2p_bench(dut, ServoCfg())
    plant = Plant(ppm=50, master_start_ns=600, delay_ms_ns=400, delay_sm_ns=400, log_interval=-6, seed=SEED,
                  epoch=env.epoch)
    records, sent = await run_p2p(env, plant, 90, turnaround=ns(10_000_000), window=(0.1, 0.3))
    assert env.model.locked
    assert max(abs(value) for value in true_offsets(records)[64:]) < 2.0
    # the first sample, and the second one taken after the estimate (the first or second sample after the first)
    starts = [index for index, (_, _, fresh) in enumerate(env.link.taken) if fresh]
    assert len(starts) == 2 and starts[0] == 0 and starts[1] in (1, 2), starts
    true_delay = plant.true_delay()
    assert abs(env.model.d - true_delay) < ns(0.5), (env.model.d / 65536, true_delay / 65536)
    assert abs(sent[0] - true_delay) > ns(200)

    # the first 64 samples through the filter with its second start, and through one that only the first started
    values = [value for _, value, _ in env.link.taken][:64]
    started_again = only_first = values[0]
    for index, value in enumerate(values[1:], 1):
        only_first += (value - only_first) >> env.cfg.delay_shift
        if index == starts[1]:
            started_again = value
        else:
            started_again += (value - started_again) >> env.cfg.delay_shift
    assert abs(started_again - true_delay) < ns(0.5), started_again / 65536
    assert abs(only_first - true_delay) > ns(2), only_first / 65536
    env.model_check_end()
