"""The servo models and the plant against the servo specification and the targets."""

import math

from lh_model.servo import (CYCLE_UNITS, DELAY, FREQ, HOLDOVER, K, K_REAL, RECIP, START, TRACK, UPDATE_COMMIT, Meas,
                            Plant, Servo, ServoCfg, ServoOrder, negate_normalized, normalized_units,
                            phase_correction_ns, run_loop, split_step)
from lh_model.tod import ADDEND_MAX_DEFAULT, ADDEND_NOMINAL, IVAL_PER_SEC


def ns(value):
    return int(round(value * 65536))


def test_constants():
    assert K == round(3 * 2**56 / 10**9)
    assert RECIP[1:] == [16777216, 8388608, 5592405, 4194304, 3355443, 2796203, 2396745, 2097152, 1864135,
                         1677722, 1525201, 1398101, 1290555, 1198373, 1118481, 1048576]
    assert abs(K - K_REAL) < 0.5


def test_normalized_negation():
    assert negate_normalized(5, 0, 0) == (-5, 0, 0)
    assert negate_normalized(5, 250, 0) == (-6, 999_999_750, 0)
    assert negate_normalized(-2, 999_999_999, 1) == (1, 0, 0xFFFF)
    for sec, ns_, subns in ((3, 0, 0), (-7, 12, 0), (1_767_225_637, 5, 0x8001)):
        value = normalized_units(sec, ns_, subns)
        assert normalized_units(*negate_normalized(sec, ns_, subns)) == -value


def test_step_fields():
    assert split_step(-ns(1.5)) == (-1, 999_999_998, 0x8000)
    assert split_step(ns(1.5)) == (0, 1, 0x8000)
    assert split_step(-IVAL_PER_SEC) == (-1, 0, 0)
    assert split_step(3 * IVAL_PER_SEC - 1) == (2, 999_999_999, 0xFFFF)
    assert split_step(-3 * IVAL_PER_SEC) == (-3, 0, 0)
    # beyond the comparisons the ns field is out of range and the counter refuses it
    assert split_step(3 * IVAL_PER_SEC)[1] >= 10**9
    for value in (1, -1, 0x1_2345, -987_654_321_123, 2 * IVAL_PER_SEC + 17):
        assert normalized_units(*split_step(value)) == value


def meas(ms, seq, log_interval=0, **kwargs):
    return Meas(ms=ms, seq_id=seq, log_interval=log_interval, **kwargs)


def test_start_steps_and_anchors():
    servo = Servo(ServoCfg())
    result = servo.measure(meas(ns(2000.25), 1), 0)
    assert result.steps == [split_step(-ns(2000.25))] and result.addends == [ADDEND_NOMINAL]
    assert servo.step_wait and servo.cnt_step == 1 and servo.state == START
    # measurements while the step is pending are dropped for their epoch
    assert servo.measure(meas(ns(1), 2), 0).drop == "epoch"
    servo.step_done(True)
    result = servo.measure(meas(ns(10), 3), 1)
    assert result.drop == "epoch"
    # after a step the next sample anchors whatever its size, and FREQ makes no step check
    result = servo.measure(meas(ns(50_000), 3, epoch=1), 1)
    assert result.drop is None and not result.steps and servo.state == FREQ and servo.seq_a == 3
    result = servo.measure(meas(ns(100_000), 4, epoch=1), 1)
    assert not result.steps and result.addends and servo.state == DELAY
    # a restart clears it: the first sample steps again
    servo.restart(ADDEND_NOMINAL)
    assert servo.measure(meas(ns(50_000), 5, epoch=1), 1).steps


def test_frequency_estimate_exact():
    servo = Servo(ServoCfg())
    servo.measure(meas(ns(100), 10, log_interval=-4), 0)
    result = servo.measure(meas(ns(150), 11, log_interval=-4), 0)
    q = (ns(50) * RECIP[1]) >> 24
    u = (-(q * K)) >> 20
    assert result.addends == [((ADDEND_NOMINAL << 16) + u) >> 16]
    assert servo.fbase == (ADDEND_NOMINAL << 16) + u and servo.state == DELAY and servo.trig_seq == 11


def test_dr11_spacing_from_sequence_ids():
    one = Servo(ServoCfg())
    one.measure(meas(0, 10, -8), 0)
    one.measure(meas(ns(40), 11, -8), 0)
    two = Servo(ServoCfg())
    two.measure(meas(0, 10, -8), 0)
    two.measure(meas(ns(80), 12, -8), 0)  # Sync 11 lost
    assert abs(two.fbase - one.fbase) <= 2
    skip = Servo(ServoCfg())
    skip.measure(meas(0, 10, -8), 0)
    skip.measure(meas(ns(80), 27, -8), 0)
    assert skip.cnt_freq_skip == 1 and skip.state == FREQ and skip.seq_a == 27


def test_delay_gated_by_trigger():
    servo = Servo(ServoCfg())
    servo.measure(meas(ns(500), 1, -8), 0)
    servo.measure(meas(ns(500), 2, -8), 0)
    assert servo.trig_seq == 2
    # the exchange sent after the triggering Sync itself is not used
    servo.measure(meas(ns(500), 3, -8, sm=ns(-500), sm_fresh=1, sm_seq_id=2), 0)
    assert not servo.d_valid and servo.state == DELAY
    servo.measure(meas(ns(510), 4, -8, sm=ns(-490), sm_fresh=1, sm_seq_id=3), 0)
    assert servo.d_valid and servo.d == ns(10) and servo.state == TRACK


def test_outlier_and_interval_drops():
    servo = Servo(ServoCfg(outlier_max=2))
    servo.state = TRACK
    servo.locked = True
    servo.dev = ns(2)
    assert servo.measure(meas(ns(300), 1, -8), 0).outlier
    assert servo.measure(meas(ns(300), 2, -8), 0).outlier
    third = servo.measure(meas(ns(300), 3, -8), 0)
    assert not third.outlier and third.upd is not None and servo.cnt_outlier == 2
    assert servo.measure(meas(0, 4, 4), 0).drop == "interval"
    assert servo.measure(meas(0, 4, -17), 0).drop == "interval"
    assert servo.measure(meas(0, 4, -8), 0, busy=True).drop == "busy"
    assert (servo.cnt_drop_interval, servo.cnt_drop_busy) == (2, 1)


def test_clamp_counts():
    servo = Servo(ServoCfg(), addend_max=ADDEND_NOMINAL + 10)
    servo.state = TRACK
    servo.d_valid = True
    result = servo.measure(meas(-ns(900), 1, -16), 0)
    assert result.addends == [ADDEND_NOMINAL + 10] and servo.cnt_clamp == 1


def test_holdover_keeps_favg_and_reacquires_without_step():
    cfg = ServoCfg(holdover_timeout=4)
    plant = Plant(ppm=20, master_start_ns=2000, delay_ms_ns=300, delay_sm_ns=300, log_interval=-14)
    records, servo, _ = run_loop(cfg, plant, 120, real=False)
    assert servo.locked
    favg = servo.favg
    result = servo.holdover_expire()
    assert result.addends == [favg >> 16] and servo.state == HOLDOVER and servo.holdover
    assert servo.holdover_expire() is None
    steps = servo.cnt_step
    result = servo.measure(plant.sync().meas, plant.epoch_at(plant.next_send))
    assert servo.state == TRACK and not servo.holdover and servo.cnt_step == steps and result.upd is not None


def test_extern_step_and_restart():
    servo = Servo(ServoCfg())
    servo.state = TRACK
    servo.locked = True
    servo.integ = 12345
    servo.d, servo.d_valid = ns(300), True
    servo.extern_step()
    assert servo.state == START and servo.integ == 0 and not servo.locked and servo.d == ns(300)
    servo.restart(ADDEND_MAX_DEFAULT)
    assert servo.fbase == ADDEND_MAX_DEFAULT << 16 and not servo.d_valid and servo.cnt_extern_step == 1


def test_disable_ends_step_wait():
    servo = Servo(ServoCfg())
    servo.measure(meas(ns(5_000), 1), 0)
    assert servo.step_wait and servo.state == START
    servo.disable()
    assert not servo.step_wait and servo.state == START and servo.after_step and servo.cnt_step == 1
    # measurements are no longer dropped for a wait
    assert servo.measure(meas(ns(1), 2), 0).drop is None


def test_coarse_from_2026():
    tai_2026 = 1_767_225_600 + 37
    plant = Plant(ppm=50, master_start_ns=tai_2026 * 10**9 + 123_456_789, log_interval=-14)
    records, servo, _ = run_loop(ServoCfg(), plant, 150, real=False)
    assert records[0].meas.coarse and records[0].result.steps[0][0] == tai_2026
    assert servo.locked and max(abs(r.offset) for r in records[64:]) < ns(2)


def test_dr17_one_second_delay_without_drift():
    cfg = ServoCfg()
    plant = Plant(ppm=50, master_start_ns=5_000_000, delay_ms_ns=600, delay_sm_ns=600, log_interval=0,
                  dreq_fraction=0.5)
    records, servo, _ = run_loop(cfg, plant, 200, real=False)
    assert servo.locked
    assert abs(servo.d - plant.true_delay()) < ns(3)
    # a plain average of every exchange would carry the drift of the first ones
    samples = [(r.meas.ms + r.meas.sm) / 2 for r in records if r.meas.sm_fresh]
    assert max(abs(value - plant.true_delay()) for value in samples[:3]) > ns(1000)


def test_targets_in_the_model():
    """Targets 2, 3 and 4 with the plant at logSyncInterval -16 and the tuned defaults."""
    for ppm in (50, -50):
        plant = Plant(ppm=ppm, master_start_ns=3000, delay_ms_ns=400, delay_sm_ns=400, log_interval=-16)
        records, _, _ = run_loop(ServoCfg(), plant, 200, real=False)
        assert max(abs(r.offset) for r in records[64:]) < ns(2), ppm
    for seed in (1, 2):
        plant = Plant(ppm=50, master_start_ns=3000, delay_ms_ns=400, delay_sm_ns=400, var_ms_ns=8, var_sm_ns=8,
                      log_interval=-16, seed=seed)
        records, servo, shadow = run_loop(ServoCfg(), plant, 384)
        tail = [r.offset / 65536 for r in records[128:]]
        assert math.sqrt(sum(v * v for v in tail) / len(tail)) < 1.5
        freq_fixed = freq_real = None
        for record in records:
            if record.result.upd is None:
                continue
            assert record.real.upd is not None
            assert abs(record.result.upd[0] - record.real.upd[0]) < ns(0.25)
            if freq_fixed is not None:
                fixed = phase_correction_ns(freq_fixed, record.result.upd[1], -16)
                real = phase_correction_ns(freq_real, record.real.upd[1], -16)
                assert abs(fixed - real) < 0.25
            freq_fixed, freq_real = record.result.upd[1], record.real.upd[1]


def test_plant_offsets():
    plant = Plant(ppm=0, master_start_ns=1000, slave_start_ns=0, delay_ms_ns=100, delay_sm_ns=100, log_interval=-10)
    event = plant.sync()
    assert event.meas.ms == plant.offset_at(event.arrival) + ns(100)
    plant.apply_step(event.cycle + 10, ns(1000))
    assert abs(plant.offset_at((event.cycle + 20) * CYCLE_UNITS)) <= 1
    second = plant.sync()
    assert second.meas.sm_fresh == 1 and second.meas.epoch == 1
    assert second.meas.ms + second.meas.sm == 2 * ns(100)
    # a step between the Delay_Req and the next Sync: the exchange is not fresh
    plant.apply_step((second.arrival + plant.interval * 3 // 4) // CYCLE_UNITS, ns(50))
    third = plant.sync()
    assert third.meas.sm_fresh == 0 and third.meas.epoch == 2


# The order rules of a cycle, through ServoOrder


def _order_enabled():
    order = ServoOrder([Servo(ServoCfg())])
    order.cycle(0, True)
    return order, order.servos[0]


def _idle(order, first, last, **events):
    for c in range(first, last + 1):
        order.cycle(c, True, **events)


def test_order_bus_step_in_the_commit_cycle_discards_the_update():
    order, servo = _order_enabled()
    _idle(order, 1, 9)
    assert order.measure(10, Meas(ms=1000 << 16, log_interval=-16), 0)[0].drop is None
    _idle(order, 11, 10 + UPDATE_COMMIT - 1)
    assert order.cycle(10 + UPDATE_COMMIT, True, stepped=True) is None
    assert servo.state == START and servo.cnt_update == 0 and servo.cnt_drop_epoch == 1
    assert servo.cnt_extern_step == 1 and order.discarded and order.discarded[0].cycle == 10
    # still busy until the discarded update's commit cycle, free after it
    assert order.measure(10 + UPDATE_COMMIT, Meas(log_interval=-16, epoch=1), 1)[0].drop == "busy"
    order.cycle(10 + UPDATE_COMMIT + 1, True)
    assert order.measure(10 + UPDATE_COMMIT + 1, Meas(ms=5 << 16, log_interval=-16, epoch=1), 1)[0].drop is None


def test_order_bus_step_after_the_commit_cycle_finds_the_update_made():
    order, servo = _order_enabled()
    _idle(order, 1, 9)
    order.measure(10, Meas(ms=1000 << 16, log_interval=-16), 0)
    _idle(order, 11, 10 + UPDATE_COMMIT - 1)
    flight, sent = order.cycle(10 + UPDATE_COMMIT, True)
    assert sent and flight.cycle == 10
    order.cycle(10 + UPDATE_COMMIT + 1, True, stepped=True)
    assert servo.cnt_update == 1 and servo.cnt_drop_epoch == 0 and servo.cnt_extern_step == 1
    assert servo.ms_a == 1000 << 16 and servo.state == START


def _commanded_step(order, servo, a=10):
    _idle(order, 1, a - 1)
    result = order.measure(a, Meas(coarse=1, coarse_sec=-5, log_interval=-16), 0)[0]
    assert result.steps and not servo.step_wait
    _idle(order, a + 1, a + UPDATE_COMMIT - 1)
    return a + UPDATE_COMMIT


def test_order_step_wait_ends_at_the_stepped_cycle_after_taken():
    order, servo = _order_enabled()
    commit = _commanded_step(order, servo)
    order.cycle(commit, True)
    assert servo.step_wait
    order.cycle(commit + 4, True, taken=True)
    assert servo.step_wait
    order.cycle(commit + 8, True, stepped=True)
    assert not servo.step_wait and servo.cnt_extern_step == 0 and servo.cnt_step == 1
    # any later stepped cycle is a step the servo did not command
    order.cycle(commit + 20, True, stepped=True)
    assert servo.cnt_extern_step == 1


def test_order_refusal_and_a_bus_step_before_the_answer():
    order, servo = _order_enabled()
    commit = _commanded_step(order, servo)
    order.cycle(commit, True)
    # a register step shows before the counter answers: not the end of the wait
    order.cycle(commit + 2, True, stepped=True)
    assert servo.step_wait and servo.cnt_extern_step == 1
    order.cycle(commit + 4, True, refused=True)
    assert not servo.step_wait and servo.cnt_step_refused == 1


def test_order_enable_low_ends_a_step_wait():
    order, servo = _order_enabled()
    commit = _commanded_step(order, servo)
    order.cycle(commit, True)
    assert servo.step_wait
    order.cycle(commit + 2, False)
    assert not servo.step_wait
    # the answer while enable is low is ignored, and the stepped cycle after enable returns is an extern step
    order.cycle(commit + 4, False, taken=True)
    order.cycle(commit + 5, True)
    order.cycle(commit + 8, True, stepped=True)
    assert servo.cnt_extern_step == 1 and servo.cnt_step_refused == 0 and not servo.step_wait


def test_order_enable_low_in_the_commit_cycle_keeps_the_step_unsent():
    order, servo = _order_enabled()
    commit = _commanded_step(order, servo)
    flight, sent = order.cycle(commit, False)
    assert not sent and flight.results[0].steps
    assert servo.cnt_step == 1 and servo.cnt_update == 1 and not servo.step_wait and servo.after_step


def test_order_enable_low_before_the_commit_abandons_the_update():
    order, servo = _order_enabled()
    commit = _commanded_step(order, servo)
    assert order.cycle(commit - 1, False) is None
    assert servo.cnt_step == 0 and servo.cnt_update == 0 and not servo.after_step and order.abandoned


# Peer-to-peer mode


def test_p2p_takes_its_delay_from_link_samples_only():
    servo = Servo(ServoCfg(delay_shift=4), p2p=True)
    servo.measure(Meas(ms=ns(500), sm=ns(300), sm_fresh=1, sm_seq_id=1, seq_id=1, log_interval=-16), 0)
    assert not servo.d_valid and servo.last_offset == ns(500) and servo.link_wait
    servo.link(ns(100))
    assert servo.d == ns(100) and servo.d_valid and not servo.link_wait
    servo.link(ns(100) + 35)
    assert servo.d == ns(100) + (35 >> 4)
    servo.link(ns(100) - 35)
    assert servo.d == ns(100) + (35 >> 4) + ((-35 - (35 >> 4)) >> 4)
    assert servo.cnt_link == 3
    # an end-to-end measurement with a fresh exchange leaves the link delay alone
    servo.trig_valid, servo.trig_seq = True, 0
    before = servo.d
    servo.measure(Meas(ms=ns(500), sm=ns(300), sm_fresh=1, sm_seq_id=1, seq_id=2, log_interval=-16), 0)
    assert servo.d == before


def test_p2p_filter_starts_again_at_the_second_sample_after_the_estimate():
    servo = Servo(ServoCfg(delay_shift=4), p2p=True)
    servo.link(ns(90))
    servo.link(ns(110))
    assert servo.d == ns(90) + (ns(20) >> 4)
    servo.trig_valid = True
    before = servo.d
    servo.link(ns(120))
    assert servo.link_seen and not servo.link_clean and servo.d == before + ((ns(120) - before) >> 4)
    servo.link(ns(101))
    assert servo.d == ns(101) and servo.link_clean
    servo.link(ns(117))
    assert servo.d == ns(101) + (ns(16) >> 4)
    servo.restart(ADDEND_NOMINAL)
    assert not (servo.d_valid or servo.link_seen or servo.link_clean) and servo.link_wait


def test_p2p_waits_in_delay_until_the_first_sample():
    servo = Servo(ServoCfg(), p2p=True)
    for seq in range(3):
        servo.measure(Meas(ms=ns(400) + seq * 100, seq_id=seq, log_interval=-16), 0)
    assert servo.state == DELAY
    servo.measure(Meas(ms=ns(400), seq_id=3, log_interval=-16), 0)
    assert servo.state == DELAY and servo.cnt_update == 4
    servo.link(ns(390))
    result = servo.measure(Meas(ms=ns(400), seq_id=4, log_interval=-16), 0)
    assert servo.state == TRACK and result.upd[0] == ns(10)


def _order_p2p():
    order = ServoOrder([Servo(ServoCfg()), Servo(ServoCfg(), exact=False)], p2p=True)
    order.cycle(0, True)
    return order, order.servos[0]


def test_p2p_link_sample_on_an_idle_datapath_commits_eight_cycles_later():
    order, servo = _order_p2p()
    _idle(order, 1, 9)
    assert order.link(10, ns(50))
    _idle(order, 11, 17)
    assert not servo.d_valid
    _idle(order, 18, 18)
    assert servo.d == ns(50) and order.servos[1].d == ns(50) and servo.cnt_link == 1


def test_p2p_update_ends_a_run_and_the_sample_waits_for_the_commit():
    order, servo = _order_p2p()
    _idle(order, 1, 9)
    order.link(10, ns(50))
    _idle(order, 11, 13)
    order.measure(13, Meas(ms=ns(60), log_interval=-16), 0)
    _idle(order, 14, 13 + UPDATE_COMMIT + 6)
    assert not servo.d_valid
    _idle(order, 13 + UPDATE_COMMIT + 7, 13 + UPDATE_COMMIT + 7)
    assert servo.d == ns(50) and servo.cnt_link_drop == 0


def test_p2p_run_committing_in_the_update_start_cycle_is_used():
    order, servo = _order_p2p()
    _idle(order, 1, 9)
    order.link(10, ns(50))
    _idle(order, 11, 17)
    results = order.measure(17, Meas(ms=ns(60), log_interval=-16), 0)
    assert servo.d == ns(50) and servo.last_offset == ns(10) and results[1].drop is None


def test_p2p_replaced_dropped_and_kept_samples():
    order, servo = _order_p2p()
    _idle(order, 1, 9)
    order.measure(10, Meas(ms=ns(60), log_interval=-16), 0)
    order.link(20, ns(50))
    order.cycle(21, True)
    order.link(21, ns(70))
    assert servo.cnt_link_drop == 1
    # a bus step discards the update, which still holds the datapath, and leaves the waiting sample alone
    _idle(order, 22, 29)
    order.cycle(30, True, stepped=True)
    _idle(order, 31, 10 + UPDATE_COMMIT + 6)
    assert not servo.d_valid and servo.state == START
    _idle(order, 10 + UPDATE_COMMIT + 7, 10 + UPDATE_COMMIT + 7)
    assert servo.d == ns(70) and servo.cnt_link == 1
    # a restart drops a waiting sample, and end-to-end mode drops every sample
    order.link(200, ns(80))
    order.p2p = False
    order.cycle(201, True, restart=True)
    assert servo.cnt_link_drop == 2 and not servo.p2p and not servo.d_valid
    order.cycle(202, True)
    order.link(202, ns(80))
    _idle(order, 203, 220)
    assert servo.cnt_link_drop == 3 and not servo.d_valid and servo.cnt_link == 1


def test_p2p_targets_in_the_model():
    """Targets 2, 3 and 4 in peer-to-peer mode with the plant at -16 for both intervals."""
    for ppm in (50, -50):
        plant = Plant(ppm=ppm, master_start_ns=3000, delay_ms_ns=400, delay_sm_ns=400, log_interval=-16)
        records, servo, _ = run_loop(ServoCfg(), plant, 200, real=False, p2p=True)
        assert servo.locked and max(abs(r.offset) for r in records[64:]) < ns(2), ppm
    plant = Plant(ppm=50, master_start_ns=3000, delay_ms_ns=400, delay_sm_ns=400, var_ms_ns=8, var_sm_ns=8,
                  log_interval=-16, seed=1)
    records, servo, shadow = run_loop(ServoCfg(), plant, 384, p2p=True)
    tail = [r.offset / 65536 for r in records[128:]]
    assert math.sqrt(sum(v * v for v in tail) / len(tail)) < 1.5
    assert abs(servo.d - ns(400)) < ns(2)
    for record in records:
        if record.result.upd is not None:
            assert abs(record.result.upd[0] - record.real.upd[0]) < ns(0.25)
