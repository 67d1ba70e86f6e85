"""Matcher model: the outcome table, the high-water sequence across wrap, flush, resync and record fields."""

from lh_model import records as r
from lh_model.matcher import LINE_A, LINE_B, MatcherModel, MatchMsg, compare_records
from lh_model.tod import Ts


def msg(seq, line, ns=1000, sec=5, epoch=0, winner=None, flags=0, latency=100):
    if winner is None:
        winner = line == LINE_A
    return MatchMsg(0, line, seq, Ts(sec, ns, 0x10), epoch, latency, True, winner, flags)


def identities(m):
    c = m.counts
    assert c["lookups"] == c["installs"] + c["pairs"] + c["late"] + c["dup"]
    assert m.pending == c["installs"] - c["pairs"] - c["aged_seq"] - c["aged"] - c["flushed"]


def test_pair_either_order_and_skew():
    m = MatcherModel(0)
    assert m.lookup(msg(10, LINE_A, ns=1000)) == []
    (rec,) = m.lookup(msg(10, LINE_B, ns=1300))
    assert rec.rtype == r.REC_PAIR and rec.seq == 10
    assert rec.fields["skew"] == (300 << 16) >> 8
    assert rec.fields["stamp_a"] == (5, 1000, 0x10)
    flags = rec.fields["flags"]
    assert flags & 0b11 == 0b11 and flags >> r.RF_LINE_B & 1
    assert flags >> r.RF_WIN_A & 1 and not flags >> r.RF_WIN_B & 1
    assert rec.sample == (True, 100, True, (300 << 16) >> 8)
    m2 = MatcherModel(0)
    m2.lookup(msg(10, LINE_B, ns=1300))
    (rec2,) = m2.lookup(msg(10, LINE_A, ns=1000))
    assert rec2.fields["skew"] == rec.fields["skew"]
    assert not rec2.fields["flags"] >> r.RF_LINE_B & 1
    identities(m)


def test_negative_skew_floor():
    m = MatcherModel(0)
    m.lookup(msg(1, LINE_B, ns=1000))
    (rec,) = m.lookup(MatchMsg(0, LINE_A, 1, Ts(5, 1000, 0x11), 0, 1, True, True, 0))
    # B - A = -1 unit of 2^-16 ns, floor of -1/256 is -1
    assert rec.fields["skew"] == -1


def test_duplicates_and_third_copy_after_pair():
    m = MatcherModel(0)
    m.lookup(msg(7, LINE_A))
    (dup,) = m.lookup(msg(7, LINE_A))
    assert dup.rtype == r.REC_SOLO and dup.reasons == (r.REASON_DUPLICATE,)
    (pair,) = m.lookup(msg(7, LINE_B))
    assert pair.rtype == r.REC_PAIR
    (third,) = m.lookup(msg(7, LINE_A))
    assert third.reasons == (r.REASON_DUPLICATE,)
    assert m.retire_all() == []  # nothing pending, so no second record later (DR-09)
    identities(m)


def test_late_and_aged_by_sequence():
    m = MatcherModel(0)
    m.lookup(msg(100, LINE_A))
    out = m.lookup(msg(100 + 4096, LINE_A))
    assert len(out) == 1 and out[0].seq == 100 and out[0].reasons == (r.REASON_AGED_SEQ,)
    (late,) = m.lookup(msg(100, LINE_B))
    assert late.reasons == (r.REASON_LATE,)
    assert not m.is_late(101) and m.is_late(100)
    identities(m)


def test_first_lookup_after_reset_and_resync_installs():
    for start in (0x9000_0000, 0xFFFF_F000):
        m = MatcherModel(0)
        assert m.lookup(msg(start, LINE_A)) == []
        assert m.high_valid and m.high == start
        (pair,) = m.lookup(msg(start, LINE_B))
        assert pair.rtype == r.REC_PAIR
        m.flush(resync=True)
        assert not m.high_valid
        assert m.lookup(msg(0x10, LINE_A)) == []
        identities(m)


def test_wrap():
    m = MatcherModel(0)
    seqs = [(0xFFFF_FFF0 + k) % (1 << 32) for k in range(40)]
    for s in seqs:
        m.lookup(msg(s, LINE_A))
    assert m.high == seqs[-1]
    for s in seqs:
        (rec,) = m.lookup(msg(s, LINE_B))
        assert rec.rtype == r.REC_PAIR and rec.seq == s


def test_flush_counts_pending_and_keeps_high():
    m = MatcherModel(0)
    for s in range(5):
        m.lookup(msg(s, LINE_A))
    m.flush()
    assert m.counts["flushed"] == 5 and m.pending == 0 and m.high_valid
    assert m.lookup(msg(3, LINE_B)) == []  # installs against the emptied table
    identities(m)


def test_scrub_out_of_window_and_age():
    m = MatcherModel(0)
    m.lookup(msg(1, LINE_A, sec=5, ns=0))
    assert m.scrub(1, cutoff_ns=5 * 10**9) == []
    (rec,) = m.scrub(1, cutoff_ns=5 * 10**9 + 1)
    assert rec.reasons == (r.REASON_AGED,)
    m.lookup(msg(2, LINE_A))
    m.lookup(msg(2 + 5000, LINE_A))
    (rec,) = m.scrub(2)
    assert rec.seq == 2 and rec.reasons == (r.REASON_AGED,)
    identities(m)


def test_entry_from_older_epoch_is_not_exact():
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=0))
    (rec,) = m.lookup(msg(9, LINE_B, epoch=1), bus_epoch=1)
    assert not rec.fields["flags"] & 1 and not rec.fields["flags"] >> 1 & 1
    assert rec.fields["stamp_a"][0] is None and rec.fields["skew"] is None
    assert m.counts["stamp_invalid"] == 1
    m.lookup(msg(11, LINE_A, epoch=0))
    (solo,) = m.retire_all(bus_epoch=1)
    assert not solo.fields["flags"] & 1


def test_compare_records_finds_field_errors():
    m = MatcherModel(1)
    m.lookup(MatchMsg(1, LINE_A, 5, Ts(1, 2, 3), 0, 10, True, True, 0))
    (exp,) = m.lookup(MatchMsg(1, LINE_B, 5, Ts(1, 2, 4), 0, 20, True, False, 0))
    good = r.unpack_record(r.pack_pair(1, 5, Ts(1, 2, 3), 0, 10, 20, flags=exp.fields["flags"]))
    bad = r.unpack_record(r.pack_pair(1, 5, Ts(1, 2, 3), 0, 11, 20, flags=exp.fields["flags"]))
    assert compare_records([exp], [good]).errors == []
    result = compare_records([exp], [bad])
    assert result.errors and "lat_a" in result.errors[0]
    assert compare_records([exp], []).missing == [exp]
