"""Unit tests of lh_servo with the addend range written in every cycle of an update."""

import copy

import cocotb

from lh_model.servo import Meas, ServoCfg, clamp
from test_lh_servo import ADDEND_STS_DELAY, LATENCY, bench, ns
from test_lh_servo_bounds import BASE, LOG_INTERVAL, enter_track, track

# Offsets of the update before each case and of the case itself. With the acquire gains the case's first clamp
# input x then lies above the addend in use and its second y below it (or the other way round for negative
# offsets), some 600 and 3,000 addend LSBs away.
PREP_OFFSET = ns(1)
CASE_OFFSET = ns(3)
# a second range commit two register writes after the first, at the port's full rate of a write every three cycles
STAGGER = 6
ADDEND_MASK = (1 << 40) - 1
BUDGET = 150_000


def sweep_cfg():
    # lock_window 0 keeps every update on the acquire gains, so the case is the same at every offset
    return ServoCfg(step_thresh=1000, lock_window=0, lock_count=200)


def follow_requests(env):
    """Keep the servo's last addend request, which the counter clamps again with every new range."""
    stand_in = env._stand_in_addend
    env.requested = env.addend

    def take(c, value):
        env.requested = value
        stand_in(c, value)
    env._stand_in_addend = take


def write_range(env, low, high):
    """The range shows in i_tod_sts from this cycle on, and the counter's addend in use one cycle later."""
    env.addend_min, env.addend_max = low, high
    env.actions.setdefault(env.cycle + 1, []).append(("addend", clamp(env.requested, low, high)))


async def new_bench(dut):
    env = await bench(dut, sweep_cfg(), budget=BUDGET)
    follow_requests(env)
    _, seq = await enter_track(env, PREP_OFFSET)
    return env, seq


def clamp_inputs(env, meas):
    """x and y of the update's two clamps, from a copy of the model with no range."""
    model = copy.deepcopy(env.model)
    model.addend_min, model.addend_max = 0, ADDEND_MASK
    result = model.measure(meas, env.epoch)
    return model.fbase + model.integ, result.upd[1]


def range_writes(sign, staggered, used, x, low, high):
    """The ranges of one case, as (cycles after the first write, low, high). The bound on the side the update
    moves to goes just past the addend in use. In the staggered form the minimum moves first and the maximum
    STAGGER cycles later, and the other bound goes halfway between the addend in use and x, so that every mix
    of old and new bounds gives the update a result of its own."""
    if sign > 0:
        near = used + 1
        if not staggered:
            return [(0, near, high)]
        far = near + (x - near) // 2
        return [(0, near, high), (STAGGER, near, far)]
    near = used - 1
    if not staggered:
        return [(0, low, near)]
    far = x + 1 + (near - x - 1) // 2
    return [(0, far, high), (STAGGER, far, near)]


def pulses(env):
    """Command and event pulses of this cycle, as the bench lists them."""
    seen = []
    if env.get("cmd_step_wr"):
        seen.append(("step", (env.get("cmd_step_sec", 48), env.get("cmd_step_ns"), env.get("cmd_step_subns"))))
    if env.get("cmd_addend_wr"):
        seen.append(("addend", env.get("cmd_addend")))
    for kind in ("evt_step", "evt_lock", "evt_holdover"):
        if env.get("sts_" + kind):
            seen.append((kind, None))
    if env.get("sts_upd_valid"):
        seen.append(("upd", (env.get("sts_upd_offset", 64), env.get("sts_upd_freq", 64))))
    return sorted(seen, key=repr)


def check_results(env, expected, status, bounds):
    """Faults of the update's results in this cycle, against the model and the bounds of the measurement's
    cycle."""
    faults = []
    seen = pulses(env)
    addends = [value for kind, value in seen if kind == "addend"]
    low, high = bounds
    if len(addends) != 1:
        faults.append(f"{len(addends)} addend writes")
    elif not low <= addends[0] <= high:
        faults.append(f"addend {addends[0]:#x} outside {low:#x} .. {high:#x}")
    if seen != expected:
        faults.append(f"pulses {seen}, model {expected}")
    try:
        env.check_status(env.cycle, status)
    except AssertionError as error:
        faults.append(str(error))

    # The pulses were compared above, so the bench's own comparison of this cycle is given what was seen and
    # the sweep goes on to the next offset.
    env.expected[env.cycle] = seen
    return faults


async def update_with_range_writes(env, seq, sign, k, staggered):
    """A tracking update of offset sign * CASE_OFFSET with the range written k cycles after its measurement,
    after an update of sign * PREP_OFFSET. Returns the next sequence number and the faults of the update."""
    low, high = env.addend_min, env.addend_max
    result, seq = await track(env, seq, sign * PREP_OFFSET)
    await env.until(env.last_accept + LATENCY + ADDEND_STS_DELAY + 1)
    used = result.addends[-1]
    assert env.addend == used

    meas = Meas(ms=BASE + sign * CASE_OFFSET, seq_id=seq, log_interval=LOG_INTERVAL, epoch=env.epoch)
    x, y = (value >> 16 for value in clamp_inputs(env, meas))
    assert sign * (x - used) > 2 and sign * (used - y) > 2, (sign, x, used, y)

    a = env.cycle
    writes = {a + k + delay: (new_low, new_high)
              for delay, new_low, new_high in range_writes(sign, staggered, used, x, low, high)}
    bounds = writes.get(a, (low, high))
    if a in writes:
        write_range(env, *writes.pop(a))
    env.model.addend_min, env.model.addend_max = bounds
    kind = "minimum" if sign > 0 else "maximum"
    env.dut._log.info(f"{kind} case, range write {k} cycles into the update, addend in use {used:#x}")
    await env.send(meas)

    commit = a + LATENCY
    expected = sorted(env.expected.pop(commit), key=repr)
    status = env.status_checks.pop(commit)
    faults = []
    while env.cycle <= max([commit, *writes]):
        if env.cycle in writes:
            write_range(env, *writes.pop(env.cycle))
        if env.cycle == commit:
            faults = check_results(env, expected, status, bounds)
        await env.tick()

    write_range(env, low, high)
    env.model.addend_min, env.model.addend_max = low, high
    await env.idle(ADDEND_STS_DELAY)
    return seq + 1, faults


def spans(offsets):
    runs = []
    for k in sorted(offsets):
        if runs and k == runs[-1][1] + 1:
            runs[-1][1] = k
        else:
            runs.append([k, k])
    return ", ".join(f"{first}" if first == last else f"{first}-{last}" for first, last in runs)


async def sweep(dut, staggered):
    """Every offset from the measurement's cycle to the cycle after the commit, for both bounds."""
    env, seq = await new_bench(dut)
    failed = {1: [], -1: []}
    updates = 0
    for k in range(LATENCY + 1):
        for sign in (1, -1):
            seq, faults = await update_with_range_writes(env, seq, sign, k, staggered)
            updates += 1
            if faults:
                failed[sign].append(k)
                kind = "minimum" if sign > 0 else "maximum"
                dut._log.warning(f"{kind} case, range write {k} cycles into the update: {'; '.join(faults)}")
                # counters such as cnt_clamp now differ from the model's for good, so the unit is reset
                env, seq = await new_bench(dut)
    assert updates == 2 * (LATENCY + 1)
    assert not failed[1] and not failed[-1], \
        f"updates that differ from the model or its bounds, by offset: minimum case {spans(failed[1]) or 'none'}, " \
        f"maximum case {spans(failed[-1]) or 'none'}"


@cocotb.test()
async def test_range_write_in_update(dut):
    """The minimum moved just above the addend in use, or the maximum just below it, in one write at every
    offset from the measurement's cycle to the cycle after the update's commit. Each update must clamp with the
    bounds of its measurement's cycle, as the model does, and write an addend inside them."""
    await sweep(dut, staggered=False)


@cocotb.test()
async def test_range_write_staggered_in_update(dut):
    """As test_range_write_in_update, with the minimum and the maximum moving six cycles apart, the first of
    them at every offset, so that an update could see old and new bounds mixed."""
    await sweep(dut, staggered=True)
