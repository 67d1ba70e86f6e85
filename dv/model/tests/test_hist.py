"""Histogram model: binning edges, saturation, and the records of a dump."""

from lh_model import records as r
from lh_model.hist import HistConfig, HistModel, bin_of, expected_dump_records, parse_dump


def test_bins():
    assert bin_of(0, 0, 8, False) == 0
    assert bin_of(255, 0, 8, False) == 0
    assert bin_of(256, 0, 8, False) == 1
    assert bin_of(0xFFFF_FFFF, 0, 8, False) == 63
    assert bin_of(5, 10, 0, False) == 0
    # skew defaults: base -8192, shift 10, 4 ns bins
    assert bin_of(-8193 & 0xFFFF_FFFF, -8192, 10, True) == 0
    assert bin_of(-8192, -8192, 10, True) == 0
    assert bin_of(0, -8192, 10, True) == 8
    assert bin_of(220 * 256, -8192, 10, True) == 63
    assert bin_of(0x7FFF_FFFF, -0x8000_0000, 31, True) == 1
    assert bin_of(0x7FFF_FFFF, -0x8000_0000, 0, True) == 63


def test_saturation_and_totals():
    m = HistModel(0, cnt_w=3)
    for _ in range(9):
        m.sample(True, 0, False, 0)
    assert m.lat.counts[0] == 7 and m.lat.saturated and m.lat.total == 9
    assert not m.skew.saturated and m.skew.total == 0


def test_disabled_ignores_samples():
    m = HistModel(0, HistConfig(enable=False))
    m.sample(True, 5, True, 5)
    assert m.lat.total == 0 and m.skew.total == 0


def test_dump_round_trip():
    m = HistModel(1)
    for k in range(200):
        m.sample(True, k * 300, k % 3 == 0, (k - 100) * 512)
    raw = expected_dump_records(1, m, r.rec_to_ts({"ns": 5, "sec_lo": 1, "subns": 0, "sec_hi": 0}), 7, 2)
    dump = parse_dump([r.unpack_record(x) for x in raw])
    assert dump["source"] == r.SRC_HIST1 and dump["snap_index"] == 7 and dump["merged"] == 2
    assert dump["lat"] == m.lat.counts and dump["skew"] == m.skew.counts
    assert dump["lat_total"] == 200 and sum(dump["lat"]) == 200
