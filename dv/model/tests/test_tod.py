"""The counter model against the worked examples and rules of the time-of-day specification."""

from lh_model.tod import ADDEND_NOMINAL, IVAL_PER_SEC, Elapsed, TodModel, Ts, step_fields


def ns_units(ns):
    return int(ns * 65536)


def test_count_from_reset():
    tod = TodModel()
    tod.reset(100)
    # the bus reads 0 in cycles 0 to 4, 3 ns in cycle 5, 6 ns in cycle 6
    for m in range(5):
        assert tod.now(100 + m).time == Ts(0, 0, 0)
    assert tod.now(105).time == Ts(0, 3, 0)
    assert tod.now(106).time == Ts(0, 6, 0)
    assert tod.now(100 + 1004).time == Ts(0, 3000, 0)
    # a consumer sees it one cycle later
    assert tod.bus(106) == (Ts(0, 3, 0), 0)


def test_set_example():
    # a set to 5 s in cycle 10 shows 5.000000000 s in cycles 15 to 17 and 5.000000003 s in cycle 18
    tod = TodModel()
    tod.pulse(10, "set", sec=5, ns=0, subns=0)
    assert tod.now(14).time == Ts(0, 30, 0)
    for m in (15, 16, 17):
        assert tod.now(m).time == Ts(5, 0, 0)
    assert tod.now(15).stepped and not tod.now(16).stepped
    assert tod.now(15).epoch == 1
    assert tod.now(18).time == Ts(5, 3, 0)
    assert tod.cnt_set == 1


def test_step_timing_and_minus_one_and_a_half():
    tod = TodModel()
    sec, ns, subns = step_fields(-ns_units(1.5))
    assert (sec, ns, subns) == (-1, 999_999_998, 0x8000)
    tod.pulse(20, "step", sec=sec, ns=ns, subns=subns)
    # bus shows P(m-4); the step lands in O(23) and shows from cycle 27
    assert tod.now(26).time == Ts(0, 3 * 22, 0)
    assert tod.now(27).time == Ts(0, 3 * 23, 0) - ns_units(1.5)
    assert tod.now(27).stepped and tod.now(27).epoch == 1
    assert tod.cnt_step == 1


def test_step_below_zero_refused():
    tod = TodModel()
    tod.pulse(10, "step", sec=-1, ns=999_999_000, subns=0)  # -1000 ns with the bus at 18 ns
    assert tod.now(40).time == Ts(0, 3 * 36, 0)
    assert tod.refusals == [(13, "step below zero")]


def test_step_below_zero_after_the_seconds_wrap():
    tod = TodModel()
    tod.pulse(10, "set", sec=(1 << 48) - 1, ns=999_999_990, subns=0)
    # the bus wraps to 0 s between cycles 20 and 21
    assert tod.now(20).time == Ts((1 << 48) - 1, 999_999_999, 0)
    assert tod.now(21).time == Ts(0, 2, 0)
    # at cycle 40 the bus reads 59 ns, so -1 s is below zero
    assert tod.now(40).time == Ts(0, 59, 0)
    tod.pulse(40, "step", sec=-1, ns=0, subns=0)
    # at cycle 50 it reads 89 ns, and -89 ns reaches exactly zero
    sec, ns, subns = step_fields(-ns_units(89))
    tod.pulse(50, "step", sec=sec, ns=ns, subns=subns)
    assert tod.now(56).time == Ts(0, 107, 0)
    assert tod.now(57).time == Ts(0, 21, 0) and tod.now(57).stepped
    assert tod.refusals == [(43, "step below zero")]
    assert tod.cnt_step == 1


def test_busy_refusal():
    tod = TodModel()
    tod.pulse(10, "step", sec=0, ns=100, subns=0)
    tod.pulse(16, "step", sec=0, ns=100, subns=0)  # busy 11..16
    tod.pulse(17, "step", sec=0, ns=100, subns=0)
    assert tod.now(40).time == Ts(0, 3 * 36 + 200, 0)
    assert (17, "step busy") in tod.refusals


def test_slew_example():
    # nominal addend, rate 2^-8 ns: a slew of -10 ns runs 2,560 cycles with increments of 2.99609375 ns
    tod = TodModel()
    tod.set_rate_input(0, 0x0100_0000)
    tod.pulse(10, "slew", amount=-ns_units(10))
    base = [tod.now(m).time for m in range(0, 2600)]
    # first slewed increment between bus cycles 18 and 19
    assert base[18] - base[17] == ns_units(3)
    assert base[19] - base[18] == ns_units(2.99609375)
    assert base[18 + 2560] - base[18 + 2559] == ns_units(2.99609375)
    assert base[19 + 2560] - base[18 + 2560] == ns_units(3)
    assert base[2590] == Ts(0, 3 * 2586 - 10, 0)


def test_slew_limit_is_a_512th_of_the_addend():
    tod = TodModel()
    tod.set_rate_input(0, 0xFFFF_FFFF)
    tod.pulse(0, "slew", amount=-ns_units(1000))
    times = [tod.now(m).time for m in range(0, 100)]
    steps = {times[i + 1] - times[i] for i in range(10, 99)}
    # 0x0180_0000 in 2^-32 ns is the limit at 3.0 ns, and the bus truncates to 2^-16 ns
    limit = 0x0180_0000 / 2**32
    assert all(abs(step - ns_units(3 - limit)) <= 1 for step in steps)


def test_negative_slew_across_rollover():
    tod = TodModel()
    tod.set_rate_input(0, 0x0100_0000)
    tod.pulse(5, "set", sec=9, ns=999_999_000, subns=0)
    tod.pulse(20, "slew", amount=-ns_units(5))
    prev = None
    for m in range(20, 1600):
        now = tod.now(m).time
        if prev is not None:
            assert now >= prev
        prev = now
    # after the slew the time is 5 ns behind the unslewed count
    assert tod.now(1600).time == Ts(9, 999_999_000, 0) + ns_units(3 * (1600 - 12) - 5)
    assert tod.now(1600).time.sec == 10


def test_addend_change_latency():
    tod = TodModel()
    new = ADDEND_NOMINAL + (1 << 28)  # 3.0625 ns, inside the range
    tod.pulse(30, "addend", value=new)
    assert tod.addend_in_use(32) == new and tod.addend_in_use(31) == ADDEND_NOMINAL
    times = [tod.now(m).time for m in range(30, 45)]
    # the bus increment from k+8 to k+9 is the first at the new rate
    assert times[8] - times[7] == ns_units(3)
    assert times[9] - times[8] == ns_units(3.0625)


def test_addend_clamped():
    tod = TodModel()
    tod.pulse(3, "addend", value=4 << 32)
    assert tod.addend_in_use(10) == 0x3_1999_999A
    assert tod.cnt_clamp == 1


def test_seconds_unit():
    assert Ts(2, 0, 0).units() == 2 * IVAL_PER_SEC


def test_utc_change_at_second():
    tod = TodModel()
    tod.pulse(5, "set", sec=41, ns=999_999_700, subns=0)
    tod.pulse(20, "utc", value=37, apply_sec=42)
    # bus shows the set from cycle 10: 41.999999700 + 3 ns per cycle from cycle 12 on
    assert tod.utc_state(20) == (0, False)
    assert tod.utc_state(21) == (0, True)
    edge = next(m for m in range(10, 400) if tod.now(m).time.sec == 42)
    assert tod.now(edge).sec_edge
    assert tod.utc_state(edge - 1) == (0, True)
    assert tod.utc_state(edge) == (37, False)
    assert tod.utc_seconds(edge) == 5


def test_elapsed_from_reset_and_set_example():
    # 0 in cycles 0 to 3, then 3 ns a cycle, and a set in cycle 10 shown in 15 marks the count of cycle 15
    tod = TodModel()
    tod.reset(100)
    tod.pulse(110, "set", sec=5, ns=0, subns=0)
    assert [tod.elapsed(100 + m).count for m in range(7)] == [0, 0, 0, 0, 3, 6, 9]
    assert tod.elapsed(114) == Elapsed(33, False, 0)
    assert tod.elapsed(115) == Elapsed(36, True, 36)
    assert tod.elapsed(140) == Elapsed(111, True, 36)


def test_elapsed_ignores_steps_and_slews_and_follows_the_addend():
    tod = TodModel()
    tod.pulse(10, "step", sec=3, ns=0, subns=0)
    tod.pulse(30, "slew", amount=-1000 << 16)
    tod.pulse(40, "step", sec=-10, ns=0, subns=0)  # refused, below zero
    tod.pulse(50, "addend", value=7 << 32)
    tod.pulse(50, "clamp", min=0, max=8 << 32)
    # the step shows in cycle 17 and marks that cycle's count, the refused one leaves it
    assert tod.elapsed(17) == Elapsed(42, True, 42)
    assert tod.elapsed(56).count == 3 * 53
    # the new addend is in use from cycle 52 and moves the count from cycle 56 to 57
    assert tod.elapsed(57).count == 3 * 53 + 7
    assert tod.elapsed(60) == Elapsed(3 * 53 + 4 * 7, True, 42)
    assert tod.refusals == [(43, "step below zero")]
