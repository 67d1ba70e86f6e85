"""Record and descriptor formats: round trips, the interface's word positions, and the package layout."""

import pytest
from pkg_parse import parse_package

from lh_model import records as r
from lh_model.tod import Ts


def test_pair_record_words():
    stamp = Ts(0x1234_5678_9ABC, 999_999_999, 0xBEEF)
    data = r.pack_pair(r.SRC_MATCH1, 0xDEAD_BEEF, stamp, -300, 77, 0xFFFF_FFFF, flags=0x1C3, epoch=5)
    w = r.words(data)
    assert len(data) == 32
    assert w[0] == r.REC_PAIR | (1 << 4) | (5 << 8) | (0x1C3 << 16)
    assert w[1] == 0xDEAD_BEEF
    assert w[2] == 999_999_999
    assert w[3] == 0x5678_9ABC
    assert w[4] == (0x1234 << 16) | 0xBEEF
    assert w[5] == (-300) & 0xFFFF_FFFF
    assert w[6] == 77
    assert w[7] == 0xFFFF_FFFF
    rec = r.unpack_record(data)
    assert rec.rtype == r.REC_PAIR and rec.source == 1
    assert rec["stamp_a"] == stamp and rec["skew"] == -300 and rec["lat_b"] == 0xFFFF_FFFF


def test_solo_record_words():
    stamp = Ts(3, 5, 6)
    data = r.pack_solo(r.SRC_MATCH0, 42, stamp, 1000, r.REASON_AGED_SEQ, flags=1 << r.RF_LINE_B, epoch=2)
    w = r.words(data)
    assert w[0] & 0xF == r.REC_SOLO and (w[0] >> 12) & 0xF == 3 and w[0] >> 16 == 1 << 6
    assert w[5] == 0 and w[6] == 1000 and w[7] == 0
    assert r.unpack_record(data)["stamp"] == stamp


def test_loss_record_words():
    first, last = Ts(1, 2, 3), Ts(4, 5, 6)
    data = r.pack_loss(r.SRC_MATCH0, 17, first, last)
    w = r.words(data)
    assert w[1] == 17 and w[2] == 2 and w[3] == 1 and w[4] == 3 and w[5] == 5 and w[6] == 4 and w[7] == 6
    rec = r.unpack_record(data)
    assert rec["first_drop"] == first and rec["last_drop"] == last


def test_hist_header_words():
    data = r.pack_hist_hdr(r.SRC_HIST1, Ts(9, 8, 7), (0xAB << 32) | 5, (0xCD << 32) | 6, 0x1234, 3, flags=2)
    w = r.words(data)
    assert w[0] & 0xFF == r.REC_HIST_HDR | (3 << 4)
    assert w[4] == 5 and w[5] == 6
    # bits 15:0 zero, 23:16 latency total bits 39:32, 31:24 skew total bits 39:32
    assert w[6] == 0xCDAB_0000
    assert w[7] == (3 << 16) | 0x1234
    rec = r.unpack_record(data)
    assert rec["lat_total"] == (0xAB << 32) | 5 and rec["skew_total"] == (0xCD << 32) | 6


def test_hist_bins_record():
    counts = [1, 2, (1 << 40) - 1, 0, 5, 6]
    data = r.pack_hist_bins(r.SRC_HIST0, True, 60, counts)
    word = r.from_bytes(data)
    assert word & 0xF == r.REC_HIST_BINS
    assert (word >> 4) & 0xF == 2
    assert (word >> 8) & 1 == 1
    assert (word >> 10) & 0x3F == 60
    for i, count in enumerate(counts):
        assert (word >> (16 + 40 * i)) & ((1 << 40) - 1) == count
    assert r.unpack_record(data)["counts"] == counts


def test_descriptor_words():
    data = r.pack_desc(0x1_2345_6700, 8192, control=1, byte_count=4096, status=0x5)
    w = r.words(data)
    assert w == [0x2345_6700, 1, 8192, 1, 4096, 5, 0, 0]
    assert r.unpack_desc(data)["addr"] == 0x1_2345_6700


def test_pack_refuses_overflow():
    with pytest.raises(ValueError):
        r.REC_HDR.pack(rtype=16)


# The package layouts must agree with the formats the specification gives.
PKG_NAMES = {
    "ts_t": r.TS,
    "stamp_flags_t": r.STAMP_FLAGS,
    "evt_t": r.EVT,
    "stamp_t": r.STAMP,
    "sof_entry_t": r.SOF_ENTRY,
    "sof_info_t": r.SOF_INFO,
    "smsg_t": r.SMSG,
    "hist_smp_t": r.HIST_SMP,
    "rec_ts_t": r.REC_TS,
    "rec_hdr_t": r.REC_HDR,
    "rec_pair_t": r.REC_PAIR_L,
    "rec_solo_t": r.REC_SOLO_L,
    "rec_loss_t": r.REC_LOSS_L,
    "rec_hist_hdr_t": r.REC_HIST_HDR_L,
    "desc_t": r.DESC,
}


@pytest.mark.parametrize("name", sorted(PKG_NAMES))
def test_package_layout_matches(name):
    _, types, structs = parse_package()
    layout = PKG_NAMES[name]
    assert types[name] == layout.width
    for field_name, offset, bits, _ in layout.fields:
        assert structs[name][field_name] == (offset, bits), f"{name}.{field_name}"


def test_package_hist_bins_layout():
    _, types, structs = parse_package()
    pkg = structs["rec_hist_bins_t"]
    assert types["rec_hist_bins_t"] == 256
    assert pkg["counts"] == (16, 240)
    for name in ("rtype", "source", "skew_hist", "reserved", "first_bin"):
        assert pkg[name] == r.REC_HIST_BINS_L.field(name)
