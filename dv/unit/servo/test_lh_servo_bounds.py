"""Unit tests of lh_servo at the exact boundary of each offset comparison, one LSB (2^-16 ns) either side."""

import copy

import cocotb

from lh_model.servo import DELAY, FREQ, HOLDOVER, START, Meas, ServoCfg
from test_lh_servo import HOLD_LATENCY, LATENCY, STEPPED_DELAY, TAKEN_DELAY, bench, ns

LOG_INTERVAL = -8
# Delay of the hand-made exchanges, and the offset of the anchor and frequency samples
BASE = ns(300)
ANCHOR = ns(20)


async def send_spaced(env, **fields):
    """One measurement as soon as the datapath takes it, in the bus epoch of its cycle."""
    if env.last_accept is not None:
        await env.until(env.last_accept + LATENCY)
    return await env.send(Meas(log_interval=LOG_INTERVAL, epoch=env.epoch, **fields))


async def enter_track(env, offset):
    """Restart, anchor and estimate without drift, then set the delay to BASE with a first tracking update
    whose offset is exactly offset. Returns its result and the next sequence number."""
    await env.restart()
    seq = 100
    await send_spaced(env, ms=ANCHOR, seq_id=seq)
    assert env.model.state == FREQ
    await send_spaced(env, ms=ANCHOR, seq_id=seq + 1)
    assert env.model.state == DELAY
    result = await send_spaced(env, ms=BASE + offset, sm=BASE - offset, sm_fresh=1, sm_seq_id=seq + 2,
                               seq_id=seq + 2)
    assert env.model.d == BASE and env.model.last_offset == offset
    return result, seq + 3


async def track(env, seq, offset):
    result = await send_spaced(env, ms=BASE + offset, seq_id=seq)
    assert env.model.last_offset == offset
    return result, seq + 1


@cocotb.test()
async def test_step_threshold_at_start(dut):
    """The first sample after a restart steps only when its offset is beyond step_thresh: at the threshold and
    one LSB inside it the sample anchors, one LSB beyond it steps, for either sign."""
    cfg = ServoCfg(step_thresh=400)
    env = await bench(dut, cfg)
    limit = cfg.step_thresh << 16
    cases = [limit - 1, limit, limit + 1, -(limit - 1), -limit, -(limit + 1)]
    for seq, offset in enumerate(cases, start=10):
        await env.restart()
        result = await send_spaced(env, ms=offset, seq_id=seq)
        stepped = abs(offset) > limit
        assert bool(result.steps) == stepped, (offset, result.steps)
        assert env.model.state == (START if stepped else FREQ)
        await env.settle()
    assert env.model.cnt_step == 2
    env.model_check_end()


@cocotb.test()
async def test_step_threshold_in_track(dut):
    """While tracking and not locked, an offset at step_thresh is tracked and one LSB beyond it steps."""
    cfg = ServoCfg(step_thresh=400, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    limit = cfg.step_thresh << 16
    for sign in (1, -1):
        result, seq = await enter_track(env, sign * (limit - 1))
        assert result.upd is not None and not result.steps
        result, seq = await track(env, seq, sign * limit)
        assert result.upd is not None and not result.steps, (sign, result)
        result, seq = await track(env, seq, sign * (limit + 1))
        assert result.steps and result.upd is None, (sign, result)
        assert env.model.state == START
        await env.settle()
    assert env.model.cnt_step == 2
    env.model_check_end()


@cocotb.test()
async def test_lock_window(dut):
    """With lock_count 2, offsets one LSB outside, at and one LSB inside lock_window: the first leaves the count
    at zero, the next two count and the second of them takes the lock, for either sign."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=2)
    env = await bench(dut, cfg)
    window = cfg.lock_window << 16
    for sign in (1, -1):
        result, seq = await enter_track(env, sign * (window + 1))
        assert env.model.lock_cnt == 0 and not env.model.locked
        result, seq = await track(env, seq, -sign * window)
        assert env.model.lock_cnt == 1 and not env.model.locked, sign
        result, seq = await track(env, seq, sign * (window - 1))
        assert result.evt_lock and env.model.locked, sign
        await env.settle()
    env.model_check_end()


@cocotb.test()
async def test_outlier_floor(dut):
    """Locked with a small deviation, so only outlier_floor decides: one LSB inside and at the floor the sample is
    tracked, one LSB beyond it is an outlier, for either sign."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=1, outlier_mult=0x40, outlier_floor=50)
    env = await bench(dut, cfg)
    floor = cfg.outlier_floor << 16
    for sign in (1, -1):
        result, seq = await enter_track(env, 0)
        assert env.model.locked and env.model.dev == 0
        for offset in (floor - 1, floor):
            # the deviation test alone would call it an outlier
            assert offset * 16 > env.model.dev * cfg.outlier_mult
            result, seq = await track(env, seq, sign * offset)
            assert not result.outlier and result.upd is not None, (sign, offset)
        assert (floor + 1) * 16 > env.model.dev * cfg.outlier_mult
        result, seq = await track(env, seq, sign * (floor + 1))
        assert result.outlier and env.model.out_cnt == 1, sign
        await env.settle()
    assert env.model.cnt_outlier == 2
    env.model_check_end()


@cocotb.test()
async def test_outlier_deviation(dut):
    """Locked with a deviation built up before the lock and a floor of 1 ns, so only outlier_mult decides: the
    largest offset whose 16 times is not above the deviation times the multiple is tracked, one LSB more is an
    outlier. With 0x40 that edge lies exactly on the product, and 0x41 makes the comparison drop the low bits of
    the product."""
    cfg = ServoCfg(step_thresh=1000, lock_window=200, lock_count=3, outlier_mult=0x40, outlier_floor=1)
    env = await bench(dut, cfg)
    for sign, mult in ((1, 0x40), (-1, 0x40), (1, 0x41), (-1, 0x41)):
        env.cfg.outlier_mult = mult
        env.model.cfg.outlier_mult = mult
        env.drive_cfg()
        result, seq = await enter_track(env, sign * ns(150))
        for _ in range(2):
            result, seq = await track(env, seq, sign * ns(150))
        assert env.model.locked and env.model.dev > 0
        edge = env.model.dev * mult // 16
        assert edge > cfg.outlier_floor << 16
        result, seq = await track(env, seq, sign * edge)
        assert not result.outlier and result.upd is not None, (sign, mult, edge)
        edge = env.model.dev * mult // 16
        result, seq = await track(env, seq, sign * (edge + 1))
        assert result.outlier and result.upd is None, (sign, mult, edge)
        await env.settle()
    assert env.model.cnt_outlier == 4
    env.model_check_end()


@cocotb.test()
async def test_coarse_forms(dut):
    """Coarse offsets of each form the negation distinguishes (whole seconds, whole ns, a subns part), and ones
    below a second, whose negated seconds are -1. Each gives exactly one step of the negated time."""
    env = await bench(dut, ServoCfg())
    # step seconds as the bench reads them, signed over 48 bits
    cases = [
        ((5, 0, 0), (-5, 0, 0)),
        ((5, 7, 0), (-6, 999_999_993, 0)),
        ((5, 7, 3), (-6, 999_999_992, 0xFFFD)),
        ((0, 1, 0), (-1, 999_999_999, 0)),
        ((0, 0, 1), (-1, 999_999_999, 0xFFFF)),
        ((1_767_225_637, 999_999_999, 0xFFFF), (-1_767_225_638, 0, 1)),
    ]
    for seq, ((sec, nsec, subns), step) in enumerate(cases, start=20):
        await env.restart()
        result = await send_spaced(env, coarse=1, coarse_sec=sec, coarse_ns=nsec, coarse_subns=subns, seq_id=seq)
        assert result.steps == [step], ((sec, nsec, subns), result.steps)
        await env.settle()
        assert env.model.state == START and not env.model.step_wait
    assert env.model.cnt_step == len(cases)
    env.model_check_end()


@cocotb.test()
async def test_delay_sequence_window(dut):
    """A fresh slave-to-master difference feeds the delay only when its sequenceId lies 1 to 32767 after the Sync
    of the frequency estimate: 0, 32768 and 65535 after it are ignored, 32767 starts the delay and 1 updates it."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    await env.restart()
    seq = 300
    await send_spaced(env, ms=ANCHOR, seq_id=seq)
    await send_spaced(env, ms=ANCHOR, seq_id=seq + 1)
    assert env.model.state == DELAY and env.model.trig_seq == seq + 1
    trig = seq + 1
    for distance in (0, 0x8000, 0xFFFF):
        await send_spaced(env, ms=BASE, sm=BASE, sm_fresh=1, sm_seq_id=(trig + distance) & 0xFFFF, seq_id=seq + 2)
        assert env.model.state == DELAY and not env.model.d_valid, distance
    await send_spaced(env, ms=BASE, sm=BASE, sm_fresh=1, sm_seq_id=(trig + 0x7FFF) & 0xFFFF, seq_id=seq + 3)
    assert env.model.d_valid and env.model.d == BASE
    await send_spaced(env, ms=BASE + ns(64), sm=BASE + ns(64), sm_fresh=1, sm_seq_id=trig + 1, seq_id=seq + 4)
    assert env.model.d == BASE + (ns(64) >> cfg.delay_shift)
    await env.settle()
    env.model_check_end()


@cocotb.test()
async def test_anchor_spacing(dut):
    """The frequency estimate spans at most 16 Sync intervals: a spacing of 0 or 17 replaces the anchor, and one
    of exactly 16 gives an estimate with the reciprocal of 16."""
    env = await bench(dut, ServoCfg())
    await env.restart()
    seq = 500
    await send_spaced(env, ms=ANCHOR, seq_id=seq)
    assert env.model.state == FREQ
    await send_spaced(env, ms=ANCHOR + ns(40), seq_id=seq)
    await send_spaced(env, ms=ANCHOR + ns(80), seq_id=seq + 17)
    assert env.model.state == FREQ and env.model.cnt_freq_skip == 2 and env.model.seq_a == seq + 17
    result = await send_spaced(env, ms=ANCHOR + ns(80) + ns(1600), seq_id=seq + 17 + 16)
    assert env.model.state == DELAY and len(result.addends) == 1 and result.addends[0] != 3 << 32
    await env.settle()
    env.model_check_end()


async def step_around_commit(env, distance):
    """Reach TRACK, then a tracking measurement with a bus step the servo did not command distance cycles after
    it. The step discards the update when it comes before the update's results show, in cycle LATENCY."""
    result, seq = await enter_track(env, ns(2))
    arrival = max(env.cycle, env.last_accept + LATENCY)
    env.actions.setdefault(arrival + distance, []).append(("extern", None))
    updates = env.model.cnt_update
    dropped = env.model.cnt_drop_epoch
    steps = env.model.cnt_extern_step
    await send_spaced(env, ms=BASE + ns(3), seq_id=seq)
    assert env.cycle == arrival + 1
    await env.idle(LATENCY + 10)
    await env.settle()
    assert env.model.cnt_extern_step == steps + 1 and env.model.state == START
    discarded = distance < LATENCY
    assert env.model.cnt_update == updates + (0 if discarded else 1), distance
    assert env.model.cnt_drop_epoch == dropped + (1 if discarded else 0), distance


@cocotb.test()
async def test_register_step_around_commit(dut):
    """Bus steps in the first cycle after the measurement and two cycles before its results show discard the
    update; one in the cycle the results show, or after it, finds the update committed."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    for distance in (1, LATENCY - 2, LATENCY, LATENCY + 1):
        await step_around_commit(env, distance)
    env.model_check_end()


@cocotb.test()
async def test_register_step_before_results(dut):
    """A bus step in the cycle before the update's results show, while the update is still in progress, discards
    it like any earlier step."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    await step_around_commit(env, LATENCY - 1)
    env.model_check_end()


@cocotb.test()
async def test_restart_around_commit(dut):
    """A restart pulse two cycles before an update's results show abandons the update. One in the cycle before
    they show comes after the commit, so the update is counted and its addend goes out while the servo starts
    over from the addend before it. With enable going low in that cycle instead, the update is kept and counted but
    its addend is not sent."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    for distance, kind in ((LATENCY - 2, "restart"), (LATENCY - 1, "restart"), (LATENCY - 1, "enable")):
        result, seq = await enter_track(env, ns(2))
        updates = env.model.cnt_update
        result = await send_spaced(env, ms=BASE + ns(3), seq_id=seq)
        assert result.addends and result.upd is not None
        commit, before = env.undo
        arrival = commit - LATENCY
        await env.until(arrival + distance)
        kept = distance == LATENCY - 1
        if not kept:
            env.expected.pop(commit, None)
            env.status_checks.pop(commit, None)
            env.model = before
        if kind == "restart":
            env.restart_pulse = 1
            await env.tick()
            env.model.restart(env.addend)
        else:
            env.cfg.enable = 0
            env.drive_cfg()
            env.expected[commit] = [item for item in env.expected[commit] if item[0] not in ("addend", "step")]
            await env.tick()
        env.undo = None
        env.last_accept = None
        await env.idle(LATENCY)
        env.check_status(env.cycle, env.model.status())
        assert env.model.cnt_update == updates + (1 if kept else 0), (distance, kind)
        if kind == "enable":
            assert not any(cycle >= commit for cycle, _ in env.steps_seen)
            env.cfg.enable = 1
            env.drive_cfg()
            await env.tick()
            env.model.restart(env.addend)
            await env.idle(4)
            env.check_status(env.cycle, env.model.status())
    env.model_check_end()



async def holdover_meets(env, kind, offset):
    """Reach DELAY with holdover_timeout 1, then a bus step, a restart pulse or enable going low offset cycles
    from the cycle in which holdover starts."""
    await env.restart()
    await send_spaced(env, ms=ns(20), seq_id=1)
    await send_spaced(env, ms=ns(21), seq_id=2)
    assert env.model.state == DELAY
    start = env.hold_at
    entries = env.model.cnt_holdover
    await env.until(start + min(offset, 0))
    before = copy.deepcopy(env.model)
    if offset == 0 and kind == "step":
        # the entry comes first in the ideal order, and the bench takes a step before its own timer
        env._holdover(start)
    if offset > 0:
        await env.until(start + offset)
    entered = env.model.cnt_holdover > entries
    if kind == "step":
        env.actions.setdefault(env.cycle, []).append(("extern", None))
        await env.tick()
        # the step shows two cycles after the bus, so one 15 after the start leaves the entry's own status in view
        if entered and offset < HOLD_LATENCY - 1:
            env.status_checks[start + HOLD_LATENCY] = env.model.status()
    elif kind == "restart":
        if entered and offset < HOLD_LATENCY - 1:
            env.expected.pop(start + HOLD_LATENCY, None)
            env.status_checks.pop(start + HOLD_LATENCY, None)
            env.model = before
            env.hold_busy = None
        env.restart_pulse = 1
        await env.tick()
        env.model.restart(env.addend)
    else:
        env.cfg.enable = 0
        env.drive_cfg()
        commit = start + HOLD_LATENCY
        env.expected[commit] = [item for item in env.expected[commit] if item[0] != "addend"]
        await env.tick()
    env.last_accept = None
    await env.until(start + HOLD_LATENCY + 8)
    env.check_status(env.cycle, env.model.status())
    if kind == "enable":
        env.cfg.enable = 1
        env.drive_cfg()
        await env.tick()
        env.model.restart(env.addend)
        await env.idle(4)
        env.check_status(env.cycle, env.model.status())
    return env.model.cnt_holdover - entries


@cocotb.test()
async def test_holdover_meets_step_and_restart(dut):
    """The holdover entry against a bus step the servo did not command, a restart pulse and enable going low, at
    the cycles the servo section gives. A bus step in the cycle before the start prevents the entry, and one from
    the start on finds it made and then puts the servo in START. A restart from the cycle before the start to 14
    after it abandons the entry, and one 15 after it comes after the entry. Enable low 15 after the start keeps the
    entry but not its addend write."""
    env = await bench(dut, ServoCfg(holdover_timeout=1))
    cases = [("step", -1, 0, START), ("step", 0, 1, START), ("step", 8, 1, START), ("step", 14, 1, START),
             ("step", 15, 1, START),
             ("restart", -1, 0, START), ("restart", 14, 0, START), ("restart", 15, 1, START),
             ("enable", 15, 1, START)]
    for kind, offset, entries, state in cases:
        assert await holdover_meets(env, kind, offset) == entries, (kind, offset)
        assert env.model.state == state and not env.model.holdover, (kind, offset)
    env.model_check_end()


@cocotb.test()
async def test_saturated_offsets(dut):
    """Offsets beyond 2^47 (about 2.15 s) with a step threshold above them, at the shortest and the longest
    interval: the anchor difference and the offset saturate before their products, the rate terms saturate, the
    deviation takes 2^32 - 1 and the addend stops at the clamp bounds, all as the bit-exact model has it."""
    cfg = ServoCfg(step_thresh=0xFFFF_FFFF, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    big = ns(2_500_000_000)
    for log_interval in (-16, 3):
        for sign in (1, -1):
            await env.restart()
            fields = dict(log_interval=log_interval, epoch=env.epoch)
            if env.last_accept is not None:
                await env.until(env.last_accept + LATENCY)
            await env.send(Meas(ms=-sign * big, seq_id=1, **fields))
            await env.until(env.last_accept + LATENCY)
            result = await env.send(Meas(ms=sign * big, seq_id=2, **fields))
            assert env.model.state == DELAY and len(result.addends) == 1
            assert result.addends[0] == (env.addend_min if sign > 0 else env.addend_max), (log_interval, sign)
            for index, offset in enumerate((sign * big, -sign * big, sign * ns(3_000_000_000))):
                await env.until(env.last_accept + LATENCY)
                result = await env.send(Meas(ms=BASE + offset, sm=BASE - offset, sm_fresh=1, sm_seq_id=3 + index,
                                             seq_id=3 + index, **fields))
                assert result.upd is not None and not result.steps, (log_interval, sign, index)
                if index == 0:
                    assert env.model.dev == 0xFFFF_FFFF >> 4
            await env.settle()
    env.model_check_end()


@cocotb.test()
async def test_step_outside_three_seconds(dut):
    """A tracking offset beyond 3 s, which the engine would have sent as coarse: the step fields take -3 or 2
    seconds and a step_ns of 10^9 or more, and the counter's refusal ends the wait."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    env.refuse = 1
    for sign in (1, -1):
        result, seq = await enter_track(env, 0)
        result, seq = await track(env, seq, sign * ns(3_500_000_000))
        assert len(result.steps) == 1, sign
        sec, nsec, subns = result.steps[0]
        assert sec == (-3 if sign > 0 else 2) and nsec >= 1_000_000_000, (sign, result.steps)
        await env.settle()
        assert not env.model.step_wait and env.model.state == START
    assert env.model.cnt_step_refused == 2
    env.refuse = None
    env.model_check_end()


def command_fields(dut):
    return tuple(int(getattr(dut, name).value) for name in ("cmd_addend", "cmd_step_sec", "cmd_step_ns",
                                                               "cmd_step_subns"))


@cocotb.test()
async def test_command_fields_hold_without_pulse(dut):
    """With enable going low in the commit cycle of a tracking update and of a step, neither the addend nor the
    step fields of the command change, because no pulse goes out with them."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    for offset in (ns(3), ns(5_000)):
        result, seq = await enter_track(env, ns(2))
        result = await send_spaced(env, ms=BASE + offset, seq_id=seq)
        assert result.addends and bool(result.steps) == (offset > ns(1_000))
        commit, before = env.undo
        await env.until(commit - 1)
        held = command_fields(dut)
        env.cfg.enable = 0
        env.drive_cfg()
        env.expected[commit] = [item for item in env.expected[commit] if item[0] not in ("addend", "step")]
        env.status_checks.pop(commit, None)
        await env.tick()
        env.undo = None
        env.last_accept = None
        await env.idle(4)
        assert command_fields(dut) == held, (offset, held, command_fields(dut))
        env.cfg.enable = 1
        env.drive_cfg()
        await env.tick()
        env.model.restart(env.addend)
        await env.idle(4)
        env.check_status(env.cycle, env.model.status())
    env.model_check_end()


@cocotb.test()
async def test_step_wait_while_disabled(dut):
    """Enable going low while a step of the servo waits for the counter: the servo then ignores the counter's
    answers, so enable going low ends the wait as a restart does, and step_wait shows 0 two cycles after enable
    falls."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    result, seq = await enter_track(env, 0)
    result = await send_spaced(env, ms=BASE + ns(5_000), seq_id=seq)
    assert result.steps
    commit, _ = env.undo
    await env.until(commit + 1)
    assert int(dut.sts_step_wait.value) == 1
    env.cfg.enable = 0
    env.drive_cfg()
    await env.tick()
    env.undo = None
    env.last_accept = None
    assert int(dut.sts_step_wait.value) == 1, "step_wait cleared before the servo acts on enable"
    for _ in range(3):
        await env.tick()
        assert int(dut.sts_step_wait.value) == 0, f"cycle {env.cycle}: step_wait set while the servo is disabled"
    assert not env.model.step_wait


async def step_from_track(env):
    """Reach TRACK and send an offset beyond step_thresh. Returns the cycle in which the step goes out and the next
    sequence number."""
    result, seq = await enter_track(env, 0)
    result, seq = await track(env, seq, ns(5_000))
    assert result.steps
    commit, _ = env.undo
    return commit, seq


async def set_enable(env, value):
    env.cfg.enable = value
    env.drive_cfg()
    await env.tick()
    env.undo = None
    env.last_accept = None
    if value:
        env.model.restart(env.addend)


@cocotb.test()
async def test_unsent_step_starts_no_wait(dut):
    """Enable going low in the commit cycle of a step: the step keeps its state changes and counts but is not
    sent, so no wait starts and step_wait stays 0 from the cycle its results show."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    commit, seq = await step_from_track(env)
    steps = env.model.cnt_step
    await env.until(commit - 1)
    env.expected[commit] = [item for item in env.expected[commit] if item[0] not in ("addend", "step")]
    env.cfg.enable = 0
    env.drive_cfg()
    await env.tick()
    assert not env.model.step_wait and env.model.cnt_step == steps and env.model.state == START
    env.status_checks[commit] = env.model.status()
    for _ in range(4):
        assert int(dut.sts_step_wait.value) == 0, f"cycle {env.cycle}: step_wait for a step that was not sent"
        await env.tick()
    assert not env.steps_seen or env.steps_seen[-1][0] < commit
    await set_enable(env, 1)
    await env.idle(4)
    env.check_status(env.cycle, env.model.status())
    env.model_check_end()


@cocotb.test()
async def test_answers_after_restart(dut):
    """Counter answers to a servo step that arrive after a restart find no wait. A refusal is not counted. The
    stepped cycle, with the restart before the counter takes the step or between taking and stepped, is a bus step
    the servo did not command, and it discards the update of a measurement sent after the restart."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)

    # refusal after the restart
    env.refuse = TAKEN_DELAY
    commit, seq = await step_from_track(env)
    refused = env.model.cnt_step_refused
    await env.until(commit + 1)
    await env.restart()
    await env.settle()
    assert env.model.cnt_step_refused == refused and not env.model.step_wait
    env.refuse = None

    # stepped after the restart
    for restart_at, measure in ((1, True), (TAKEN_DELAY + 2, False)):
        commit, seq = await step_from_track(env)
        await env.until(commit + restart_at)
        externs = env.model.cnt_extern_step
        updates = env.model.cnt_update
        dropped = env.model.cnt_drop_epoch
        await env.restart()
        if measure:
            assert env.cycle < commit + STEPPED_DELAY
            result = await send_spaced(env, ms=ANCHOR, seq_id=seq)
            assert result.drop is None
        await env.settle()
        assert env.model.cnt_extern_step == externs + 1, restart_at
        assert env.model.cnt_update == updates and env.model.state == START, restart_at
        assert env.model.cnt_drop_epoch == dropped + (1 if measure else 0), restart_at
        assert not env.model.step_wait
    env.model_check_end()


@cocotb.test()
async def test_answers_while_disabled(dut):
    """Counter answers to a servo step after enable has gone low find no wait. A refusal while disabled is not
    counted, a stepped cycle while disabled is ignored, and one that comes once enable is back is a bus step the
    servo did not command."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    cases = [(TAKEN_DELAY, STEPPED_DELAY + 2, 0), (None, STEPPED_DELAY + 2, 0), (None, TAKEN_DELAY + 1, 1)]
    for refuse, enable_at, counted in cases:
        env.refuse = refuse
        commit, seq = await step_from_track(env)
        refused = env.model.cnt_step_refused
        externs = env.model.cnt_extern_step
        await env.until(commit + 1)
        await set_enable(env, 0)
        await env.until(commit + enable_at)
        await set_enable(env, 1)
        await env.idle(4)
        env.check_status(env.cycle, env.model.status())
        await env.settle()
        assert env.model.cnt_step_refused == refused, (refuse, enable_at)
        assert env.model.cnt_extern_step == externs + counted, (refuse, enable_at)
        assert not env.model.step_wait and env.model.state == START
    env.refuse = None
    env.model_check_end()


@cocotb.test()
async def test_step_in_measurement_cycle(dut):
    """A bus step in the cycle a measurement arrives drops the measurement for its epoch, and the datapath stays
    free, so a measurement of the new epoch in the next cycle is accepted. With an update in flight the step
    discards that update too, and the epoch drop count moves by two at once."""
    cfg = ServoCfg(step_thresh=1000, lock_window=30, lock_count=200)
    env = await bench(dut, cfg)
    result, seq = await enter_track(env, 0)

    # datapath free
    await env.until(env.last_accept + LATENCY)
    dropped = env.model.cnt_drop_epoch
    env.actions.setdefault(env.cycle, []).append(("extern", None))
    result = await send_spaced(env, ms=BASE, seq_id=seq)
    assert result.drop == "epoch"
    result = await send_spaced(env, ms=BASE, seq_id=seq + 1)
    assert result.drop is None
    await env.settle()
    assert env.model.cnt_drop_epoch == dropped + 1 and env.model.cnt_update > 0

    # update in flight
    result, seq = await enter_track(env, 0)
    result = await send_spaced(env, ms=BASE + ns(2), seq_id=seq)
    assert result.drop is None
    await env.idle(50)
    dropped = env.model.cnt_drop_epoch
    updates = env.model.cnt_update
    env.actions.setdefault(env.cycle, []).append(("extern", None))
    result = await env.send(Meas(ms=BASE, seq_id=seq + 1, log_interval=LOG_INTERVAL, epoch=env.epoch))
    assert result.drop == "epoch"
    await env.idle(1)
    env.check_status(env.cycle, env.model.status())
    assert env.model.cnt_drop_epoch == dropped + 2 and env.model.cnt_update == updates - 1
    await env.settle()
    env.model_check_end()
