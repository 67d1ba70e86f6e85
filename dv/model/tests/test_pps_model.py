"""The PPS model against the examples and rules of its specification."""

from lh_model.pps import ADDEND_NOMINAL, Bus, PpsCfg, PpsModel
from lh_model.tod import IVAL_PER_SEC, Ts

CYCLE_UNITS = 3 << 16


def run(start_units, cfg, cycles, steps=None, pins=()):
    """A bus that starts at `start_units` and counts 3 ns a cycle; `steps` maps a cycle to a jump in units."""
    times = []
    units = start_units
    epoch = 0
    for x in range(cycles):
        stepped = False
        if steps and x in steps:
            units += steps[x]
            epoch += 1
            stepped = True
        times.append(Bus(Ts.from_units(units), epoch, stepped))
        units += CYCLE_UNITS
    pin_set = set(pins)
    return PpsModel(lambda x: times[x], lambda x: ADDEND_NOMINAL, lambda x: cfg, lambda x: False,
                    lambda x: x in pin_set), times


def first_of_second(times, sec):
    return next(x for x, bus in enumerate(times) if bus.time.sec == sec)


def test_pulse_rises_lead_cycles_before_the_second():
    for lead in (0, 1, 10, 4095):
        cfg = PpsCfg(enable=True, lead=lead, width=5)
        model, times = run(IVAL_PER_SEC * 7 - 5000 * CYCLE_UNITS, cfg, 5100)
        _, pulses = model.pulses(5090)
        assert pulses == [(first_of_second(times, 7) - lead, 5)]


def test_width_zero_gives_one_cycle_and_disabled_gives_none():
    model, times = run(IVAL_PER_SEC - 300 * CYCLE_UNITS, PpsCfg(enable=True, width=0), 400)
    assert model.pulses(390)[1] == [(first_of_second(times, 1), 1)]
    model, _ = run(IVAL_PER_SEC - 300 * CYCLE_UNITS, PpsCfg(enable=False), 400)
    claims, pulses = model.pulses(390)
    assert pulses == [] and [c.second for c in claims] == [1]
    model, _ = run(IVAL_PER_SEC - 300 * CYCLE_UNITS, PpsCfg(enable=True, lock_gate=True), 400)
    assert model.pulses(390)[1] == []


def test_forward_step_across_a_boundary_pulses_once():
    # at cycle 100 the bus jumps 20 us forward, past the boundary of second 3 and outside the next window
    model, times = run(3 * IVAL_PER_SEC - 10_000 * 65536, PpsCfg(enable=True, width=4), 400, {100: 20_000 * 65536})
    _, pulses = model.pulses(390)
    assert pulses == [(104, 4)]


def test_capture_example_of_the_specification():
    # a pin that rises in the cycle in which the bus reads 5.000000300 s is stamped 5.000000300 s
    start = 5 * IVAL_PER_SEC + 300 * 65536 - 50 * CYCLE_UNITS
    model, times = run(start, PpsCfg(evt_enable=True), 120, pins=[50])
    captures = model.captures(100)
    assert len(captures) == 1 and captures[0].stored
    assert captures[0].time == Ts(5, 300, 0) == times[50].time


def test_burst_of_twenty_stores_sixteen():
    model, _ = run(IVAL_PER_SEC, PpsCfg(evt_enable=True), 200, pins=[10 + 2 * k for k in range(20)])
    captures = model.captures(150)
    assert [c.stored for c in captures] == [True] * 16 + [False] * 4
