"""Receive units and message stamps."""

from lh_model.stamper import ReceivePort, stamp_event
from lh_model.tod import Ts, bytes_to_ival


def test_sof_example():
    # 100 s 999,999,990 ns, lane 5, default byte time, 200 ns receive latency
    port = ReceivePort(0, rx_latency=0x00C8_0000)
    tag, entry = port.first_beat(Ts(100, 999_999_990, 0), 3, True, 5, cycle=10)
    assert tag == 0
    assert entry.time == Ts(100, 999_999_791, 39_322)
    assert entry.ok and entry.epoch == 3 and entry.tag_hi == 0


def test_missing_sideband_uses_lane_zero_and_is_not_ok():
    port = ReceivePort(1, rx_latency=100)
    _, entry = port.first_beat(Ts(5, 0, 0), 0, False, 9, cycle=0)
    assert entry.time == Ts(5, 0, 0) - 100 and not entry.ok
    assert port.no_sideband == 1


def test_sof_below_zero_is_not_ok():
    port = ReceivePort(0, rx_latency=0x00C8_0000)
    _, entry = port.first_beat(Ts(0, 150, 0), 0, True, 0, cycle=0)
    assert not entry.ok


def test_sof_and_stamp_wrap_with_the_seconds():
    last = (1 << 48) - 1
    port = ReceivePort(0)
    # lane 15 moves the SOF time past the wrap
    _, entry = port.first_beat(Ts(last, 999_999_998, 0), 2, True, 15, cycle=0)
    assert entry.ok and entry.time == Ts(0, 2, 52_429)
    # a message 100 bytes into a frame that started 10 ns before the wrap
    _, entry = port.first_beat(Ts(last, 999_999_990, 0), 2, True, 0, cycle=10)
    stamp = stamp_event(entry, 1, 7, 100, Ts(0, 40, 0), 2)
    assert stamp.time == Ts(0, 22, 0) and stamp.flags == 0
    assert stamp.lat_valid and stamp.latency == 18 << 8


def test_table_write_visible_from_c_plus_4():
    port = ReceivePort(0)
    port.first_beat(Ts(1, 0, 0), 0, True, 0, cycle=100)
    assert port.lookup(0, 103) is None
    assert port.lookup(0, 104).time == Ts(1, 0, 0)


def test_tags_wrap_and_stale_check():
    port = ReceivePort(0)
    for i in range(65):
        port.first_beat(Ts(1, i * 400, 0), 0, True, 0, cycle=i * 200)
    newest = port.lookup(64)
    assert newest.tag_hi == 1
    # tag 0 now finds the entry of tag 64
    stale = stamp_event(port.lookup(0), 0, 7, 100, Ts(1, 40_000, 0), 0)
    assert stale.stale and not stale.sof_bad
    good = stamp_event(newest, 64, 7, 100, Ts(1, 40_000, 0), 0)
    assert not good.flags
    assert good.time == Ts(1, 64 * 400, 0) + bytes_to_ival(100)


def test_epoch_crossing_flag():
    port = ReceivePort(0)
    port.first_beat(Ts(1, 0, 0), 2, True, 0, cycle=0)
    res = stamp_event(port.lookup(0), 0, 1, 50, Ts(1, 500, 0), 3)
    assert res.epoch_cross and res.epoch == 2 and res.flags == 4


def test_invalid_entry():
    # read as SOF time 0 in the decision epoch: 600 bytes at the default byte time are 192 ns
    res = stamp_event(None, 5, 1, 600, Ts(1, 500, 0), 3)
    assert res.sof_bad and res.flags == 1 and not res.lat_valid and res.latency == 0
    assert res.time == Ts(0, 192, 0) and res.epoch == 3


def test_invalid_entry_reads_as_time_zero_in_the_decision_epoch():
    # the section's example: an end offset of 600 at the default byte time is 192 ns
    res = stamp_event(None, 5, 1, 600, Ts(7, 500, 0), 9)
    assert res.time == Ts(0, 192, 0) and res.epoch == 9
    assert res.flags == 1 and not res.lat_valid and res.latency == 0


def test_latency_example():
    port = ReceivePort(0, rx_latency=0x00C8_0000)
    port.first_beat(Ts(100, 999_999_990, 0), 0, True, 5, cycle=0)
    res = stamp_event(port.lookup(0, 10), 0, 1, 600, Ts(101, 0, 4096), 0)
    assert res.time == Ts(100, 999_999_983, 39_322)
    assert res.lat_valid and res.latency == 4214


def test_stale_carries_no_other_flag():
    port = ReceivePort(0)
    port.first_beat(Ts(1, 0, 0), 1, False, 0, cycle=0)
    res = stamp_event(port.lookup(64, 10), 64, 1, 50, Ts(1, 500, 0), 2)
    assert res.stale and not res.sof_bad and not res.epoch_cross and res.flags == 2
    assert res.time == Ts(1, 0, 0) + bytes_to_ival(50) and res.epoch == 1


def test_sof_bad_and_epoch_cross_together():
    port = ReceivePort(0)
    port.first_beat(Ts(1, 0, 0), 1, False, 0, cycle=0)
    res = stamp_event(port.lookup(0, 10), 0, 1, 50, Ts(1, 500, 0), 2)
    assert res.flags == 5 and not res.lat_valid and res.latency == 0


def test_latency_seconds_rule():
    port = ReceivePort(0)
    port.first_beat(Ts(1, 999_999_000, 0), 0, True, 0, cycle=0)
    late = stamp_event(port.lookup(0, 10), 0, 1, 0, Ts(3, 0, 0), 0)
    assert not late.lat_valid and late.latency == 0
    early = stamp_event(port.lookup(0, 10), 0, 1, 0, Ts(1, 999_998_000, 0), 0)
    assert early.lat_valid and early.latency == 0
