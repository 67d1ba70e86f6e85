"""Time formats and interval conversions."""

from fractions import Fraction

import pytest

from lh_model.tod import (
    BYTE_TIME_DEFAULT,
    IVAL_PER_SEC,
    Ts,
    bytes_to_ival,
    ival_to_rival,
    ival_to_rlat,
)


def test_units_round_trip():
    ts = Ts(5, 999_999_999, 0xFFFF)
    assert Ts.from_units(ts.units()) == ts
    assert Ts.from_bits(ts.to_bits()) == ts
    assert ts.to_bits() == (5 << 48) | (999_999_999 << 16) | 0xFFFF


def test_add_carries_into_seconds():
    ts = Ts(7, 999_999_999, 0xC000)
    later = ts + (1 << 15)  # half a ns
    assert later == Ts(8, 0, 0x4000)


def test_subtract_borrows_from_seconds():
    ts = Ts(8, 0, 0x4000)
    assert ts - (1 << 15) == Ts(7, 999_999_999, 0xC000)
    assert Ts(8, 0, 0) - Ts(7, 999_999_999, 0) == 1 << 16


def test_negative_time_is_refused():
    with pytest.raises(ValueError):
        Ts(0, 0, 5) - 6


def test_field_ranges():
    with pytest.raises(ValueError):
        Ts(0, 1_000_000_000, 0)
    with pytest.raises(ValueError):
        Ts(0, 0, 1 << 16)


def half_up(value):
    return int((value + Fraction(1, 2)).__floor__())


@pytest.mark.parametrize("count", [0, 1, 3, 9, 15, 73, 1065, 16383])
def test_bytes_to_interval_rounds_half_up(count):
    exact = Fraction(count * BYTE_TIME_DEFAULT, 1 << 8)
    assert bytes_to_ival(count) == half_up(exact)


def test_byte_time_is_a_third_of_a_ns():
    # 0.32 ns per byte at 25 Gb/s, to within one interval unit per byte
    assert abs(bytes_to_ival(1000) - 320 * 65536) < 1000


def test_record_interval_floor_and_saturation():
    assert ival_to_rival(255) == 0
    assert ival_to_rival(-1) == -1
    assert ival_to_rival(-256) == -1
    assert ival_to_rival(-257) == -2
    assert ival_to_rival(1 << 50) == (1 << 31) - 1
    assert ival_to_rival(-(1 << 50)) == -(1 << 31)
    assert ival_to_rlat(-5000) == 0
    assert ival_to_rlat(512) == 2
    assert ival_to_rlat(1 << 45) == (1 << 32) - 1


def test_second_in_units():
    assert Ts(1, 0, 0).units() == IVAL_PER_SEC == 10**9 * 65536
