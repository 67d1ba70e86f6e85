"""Matcher model: the outcome table, the high-water sequence across wrap, flush, resync and record fields."""

from lh_model import records as r
from lh_model.matcher import (LINE_A, LINE_B, MatcherModel, MatchMsg, ScrubFollower, age_threshold, aged_out,
                              _mark_key, compare_records, next_mark, note_mark, rebuilt_seconds)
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


def one_sided_of_each_kind(line):
    """A late, a duplicate, an aged-by-sequence and an aged record, all for messages of `line`."""
    m = MatcherModel(0)
    other = LINE_B if line == LINE_A else LINE_A
    out = []
    m.lookup(msg(10, line, winner=True, flags=4))
    out += m.lookup(msg(10, line, winner=True, flags=4))
    out += m.lookup(msg(10 + 4096, other))
    out += m.lookup(msg(10, line, winner=True, flags=4))
    m.lookup(msg(20 + 4096, line, winner=True, flags=4))
    out += m.retire_all()
    return [rec for rec in out if rec.messages[0].line == line]


def test_one_sided_latency_valid_in_bit_2_for_either_line():
    for line in (LINE_A, LINE_B):
        out = one_sided_of_each_kind(line)
        assert sorted(rec.reasons[0] for rec in out) == sorted(
            [r.REASON_DUPLICATE, r.REASON_AGED_SEQ, r.REASON_LATE, r.REASON_AGED])
        for rec in out:
            flags = rec.fields["flags"]
            assert flags >> r.RF_LAT_A_VALID & 1 and not flags >> r.RF_LAT_B_VALID & 1
            assert flags >> r.RF_LINE_B & 1 == line
            assert flags >> (r.RF_WIN_B if line else r.RF_WIN_A) & 1
            assert not flags >> (r.RF_WIN_A if line else r.RF_WIN_B) & 1
            assert flags >> (r.RF_FLAGS_B if line else r.RF_FLAGS_A) & 7 == 4
            assert flags >> (r.RF_FLAGS_A if line else r.RF_FLAGS_B) & 7 == 0
    # a record with the latency in the bit of line B is reported
    (solo,) = [rec for rec in one_sided_of_each_kind(LINE_B) if rec.reasons == (r.REASON_LATE,)]
    moved = solo.fields["flags"] & ~(1 << r.RF_LAT_A_VALID) | 1 << r.RF_LAT_B_VALID
    seen = r.unpack_record(r.pack_solo(0, solo.seq, Ts(5, 1000, 0x10), 100, r.REASON_LATE, flags=moved))
    assert any("flags" in diff for diff in solo.compare(seen))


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
    m.lookup(msg(1, LINE_A, sec=5, ns=0), now=10 * 1024 + 5)
    # 100,000 ns is 97 slots, so the entry ages at a wait of 98
    assert m.scrub(1, now=(10 + 97) * 1024 + 1023) == []
    (rec,) = m.scrub(1, now=(10 + 98) * 1024)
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


def invalid_entry_msg(seq, line, epoch):
    """A message stamped against an invalid SOF entry: sof_bad, and the stamp of a 600-byte end offset alone
    (192 ns) in the decision epoch."""
    return MatchMsg(0, line, seq, Ts(0, 192, 0), epoch, 0, False, line == LINE_A, 1)


def test_invalid_entry_is_judged_like_any_other_entry():
    m = MatcherModel(0)
    m.lookup(invalid_entry_msg(21, LINE_A, epoch=4))
    (solo,) = m.retire_all(bus_epoch=4, bus_sec=0)
    sof_bad_a = 1 << r.RF_FLAGS_A | 1 << r.RF_WIN_A
    assert solo.fields["epoch"] == 4 and solo.fields["stamp"] == (0, 192, 0) and solo.free_flags == 0
    assert solo.fields["flags"] == sof_bad_a | 1 << r.RF_STAMP_VALID
    m.lookup(invalid_entry_msg(22, LINE_A, epoch=4))
    (solo,) = m.retire_all(bus_epoch=5, bus_sec=0)
    assert solo.fields["flags"] == sof_bad_a and m.counts["stamp_invalid"] == 1
    seen = r.unpack_record(r.pack_solo(0, 22, Ts(0, 192, 0), 0, r.REASON_AGED, flags=sof_bad_a, epoch=4))
    assert solo.compare(seen) == []
    wrong = r.unpack_record(r.pack_solo(0, 22, Ts(0, 192, 0), 0, r.REASON_AGED, flags=sof_bad_a, epoch=9))
    assert any("epoch" in diff for diff in solo.compare(wrong))


def test_invalid_entry_in_a_pair_takes_its_stamp_and_flag_into_the_skew():
    m = MatcherModel(0)
    m.lookup(invalid_entry_msg(23, LINE_A, epoch=2))
    (pair,) = m.lookup(msg(23, LINE_B, epoch=2, sec=0, ns=1192), bus_epoch=2, bus_sec=0)
    assert pair.fields["epoch"] == 2 and pair.free_flags == 0
    assert pair.fields["flags"] & 3 == 1 << r.RF_STAMP_VALID
    # B at 1,192 ns and 0x10 subns against A at 192 ns: 1,000 ns, floored to 2^-8 ns
    assert pair.fields["skew"] == ((1000 << 16) + 0x10) >> 8 and pair.sample[2] is False
    m.lookup(msg(24, LINE_A, epoch=1))
    (pair,) = m.lookup(invalid_entry_msg(24, LINE_B, epoch=2), bus_epoch=2, bus_sec=5)
    assert pair.fields["epoch"] == 1 and pair.fields["flags"] & 3 == 0
    assert m.counts["stamp_invalid"] == 1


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


def test_age_threshold_is_bits_20_to_10_of_the_clamped_age_out():
    assert age_threshold(100_000) == 97
    assert age_threshold(1023) == 0 and age_threshold(1024) == 1
    assert age_threshold(2_097_151) == 2047
    assert age_threshold(2_097_152) == 2047 and age_threshold(0xFFFF_FFFF) == 2047


def test_age_test_on_slots_across_the_wrap():
    assert not aged_out(4090, (4090 + 97) % 4096, 97)
    assert aged_out(4090, (4090 + 98) % 4096, 97)
    # every wait below 4,096 slots (4.19 ms) is compared exactly, even at the largest threshold
    assert not aged_out(100, 100 + 2047, 2047)
    assert aged_out(100, 100 + 2048, 2047)
    assert aged_out(100, 100 + 4095, 2047)


def test_visit_moves_pointer_and_wraps():
    m = MatcherModel(0, age_out_ns=1023)
    m.lookup(msg(4095, LINE_A, sec=1, ns=0), now=1024 * 4095)
    m.pointer = 4094
    assert m.visit(now=1024 * 4096) == []
    (rec,) = m.visit(now=1024 * 4096 + 1024)
    assert rec.seq == 4095 and rec.reasons == (r.REASON_AGED,) and m.pointer == 0
    identities(m)


def test_step_neither_ages_nor_holds_back():
    """Stamps 400 us apart on either side of a step age alike: only the elapsed count matters."""
    for stamp_ns in (1000, 400_001_000, 999_600_000):
        m = MatcherModel(0)
        m.lookup(msg(3, LINE_A, ns=stamp_ns), now=50_000)
        assert m.scrub(3, now=50_000 + 97 * 1024) == []
        (rec,) = m.scrub(3, now=50_000 + 99 * 1024)
        assert rec.reasons == (r.REASON_AGED,)


def test_no_count_ages_only_by_sequence():
    m = MatcherModel(0)
    m.lookup(msg(5, LINE_A))
    assert m.scrub(5, now=10**9) == []
    m.lookup(msg(5 + 6000, LINE_A))
    (rec,) = m.scrub(5)
    assert rec.seq == 5


def flags_of(rec):
    return rec.fields["flags"] & 3


def test_a_first_pair_across_a_step():
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=2), now=5000)
    (rec,) = m.lookup(msg(9, LINE_B, epoch=3, ns=1400), bus_epoch=3, now=9000, mark=8000)
    assert flags_of(rec) == 0 and rec.free_flags == 0
    assert rec.fields["stamp_a"] == (None, 1000, 0x10) and rec.fields["skew"] is None
    assert rec.sample[2] is False
    assert m.counts["stamp_invalid"] == 1


def test_b_first_pair_across_a_step_keeps_a_exact():
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_B, epoch=2, ns=1400), now=5000)
    (rec,) = m.lookup(msg(9, LINE_A, epoch=3), bus_epoch=3, now=9000, mark=8000)
    assert flags_of(rec) == 1 << r.RF_STAMP_VALID and rec.free_flags == 0
    assert rec.fields["stamp_a"] == (5, 1000, 0x10) and rec.fields["epoch"] == 3
    assert rec.sample[2] is False
    assert m.counts["stamp_invalid"] == 0


def test_entry_installed_in_the_slot_of_a_crowded_mark_is_not_exact():
    count = 20 * 1024 + 700
    for crowded in (False, True):
        mark = next_mark((20 * 1024 + 3, False), count) if crowded else next_mark(None, count)
        assert mark == (count, crowded)
        for installed, exact in ((19 * 1024 + 5, False), (20 * 1024, not crowded), (20 * 1024 + 1023, not crowded),
                                 (21 * 1024, True)):
            for entry_line in (LINE_A, LINE_B):
                m = MatcherModel(0)
                m.lookup(msg(9, entry_line, epoch=4), now=installed)
                (rec,) = m.lookup(msg(9, 1 - entry_line, epoch=4), bus_epoch=4, now=30 * 1024, mark=mark)
                if entry_line == LINE_A:
                    assert flags_of(rec) == (3 if exact else 0)
                else:
                    assert flags_of(rec) == (3 if exact else 1)
                assert (rec.fields["skew"] is not None) == exact


def test_a_mark_in_another_slot_than_the_one_before_is_not_crowded():
    assert next_mark((19 * 1024 + 1023, True), 20 * 1024) == (20 * 1024, False)
    assert next_mark((20 * 1024, False), 20 * 1024 + 1023) == (20 * 1024 + 1023, True)
    assert next_mark((20 * 1024, False), None) is None


def test_note_mark_adds_an_entry_only_when_the_raw_mark_changes():
    marks = []
    note_mark(marks, 5, None)
    note_mark(marks, 6, None)
    assert marks == [(5, None)]
    for cycle, count in ((7, 20 * 1024 + 3), (8, 20 * 1024 + 3), (9, 20 * 1024 + 700), (10, 21 * 1024)):
        note_mark(marks, cycle, count)
    note_mark(marks, 11, None)
    note_mark(marks, 12, None)
    assert marks == [(5, None), (7, (20 * 1024 + 3, False)), (9, (20 * 1024 + 700, True)), (10, (21 * 1024, False)),
                     (11, None)]
    first = []
    note_mark(first, 3, 20 * 1024)
    assert first == [(3, (20 * 1024, False))]


def test_install_slot_straddling_the_mark_leaves_the_flags_open():
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=4), now=(20 * 1024 - 3, 20 * 1024 + 3))
    crowded = (20 * 1024 - 1, True)
    (rec,) = m.lookup(msg(9, LINE_B, epoch=4), bus_epoch=4, now=30 * 1024, mark=crowded)
    assert rec.free_flags == 1 << r.RF_STAMP_VALID | 1 << r.RF_SKEW_VALID
    m.lookup(msg(10, LINE_B, epoch=4), now=(20 * 1024 - 3, 20 * 1024 + 3))
    (rec,) = m.lookup(msg(10, LINE_A, epoch=4), bus_epoch=4, now=30 * 1024, mark=crowded)
    assert rec.free_flags == 1 << r.RF_SKEW_VALID and flags_of(rec) == 1
    # the same install range beside a mark alone in its slot is exact either way
    m.lookup(msg(11, LINE_A, epoch=4), now=(20 * 1024 - 3, 20 * 1024 + 3))
    (rec,) = m.lookup(msg(11, LINE_B, epoch=4), bus_epoch=4, now=30 * 1024, mark=(20 * 1024 - 1, False))
    assert rec.free_flags == 0 and flags_of(rec) == 3


def test_pair_of_two_exact_stamps_from_two_epochs_has_no_skew_sample():
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=5, ns=1000), now=40 * 1024)
    (rec,) = m.lookup(msg(9, LINE_B, epoch=4, ns=1300), bus_epoch=5, now=41 * 1024, mark=30 * 1024)
    assert flags_of(rec) == 1 << r.RF_STAMP_VALID
    assert rec.fields["skew"] == (300 << 16) >> 8 and rec.sample[2] is False


def test_sixteen_sets_bring_the_epoch_back_but_the_mark_does_not():
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=3), now=1000)
    (solo,) = m.retire_all(bus_epoch=3, mark=90_000)
    assert not solo.fields["flags"] & 1 and solo.fields["stamp"][0] is None
    m.lookup(msg(10, LINE_A, epoch=3), now=100_000)
    (solo,) = m.retire_all(bus_epoch=3, mark=90_000)
    assert solo.fields["flags"] & 1 and solo.fields["stamp"][0] == 5


def test_table_stamp_seconds_are_rebuilt_on_the_bus_seconds():
    # an A-first pair across a set from second 5 to second 1,000: A's seconds rebuilt to 773, whose low 8 bits are 5
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=2, sec=5, ns=1000), now=5000)
    (rec,) = m.lookup(msg(9, LINE_B, epoch=3, sec=1000, ns=1400), bus_epoch=3, now=9000, mark=8000, bus_sec=1000)
    assert flags_of(rec) == 0
    assert rec.fields["stamp_a"] == (773, 1000, 0x10)
    assert rec.fields["skew"] == 0x7FFF_FFFF and rec.sample[2] is False
    # a B-first pair: A keeps its own stamp, and B's rebuilt stamp gives the skew
    m.lookup(msg(10, LINE_B, epoch=2, sec=5, ns=1400), now=5000)
    (rec,) = m.lookup(msg(10, LINE_A, epoch=3, sec=3, ns=1000), bus_epoch=3, now=9000, mark=8000, bus_sec=3)
    assert rec.fields["stamp_a"] == (3, 1000, 0x10)
    # B rebuilt to 5 - 256 (the window on bus second 3 is -251 to 4) wraps the 48-bit seconds, so the sign of the
    # saturated skew is open
    assert rec.fields["skew"] == frozenset({-(1 << 31), (1 << 31) - 1})
    # an exact entry still takes the rebuild, which is its own seconds unless it is ahead of the bus
    m.lookup(msg(11, LINE_A, epoch=3, sec=7, ns=999_999_000), now=9100)
    (rec,) = m.lookup(msg(11, LINE_B, epoch=3, sec=8, ns=500), bus_epoch=3, now=9200, mark=8000, bus_sec=8)
    assert flags_of(rec) == 0b11 and rec.fields["stamp_a"] == (7, 999_999_000, 0x10)
    assert rec.fields["skew"] == (1500 << 16) >> 8
    # a retired entry is rebuilt on the bus seconds too, here to 556 on either of two bus seconds
    m.lookup(msg(12, LINE_A, epoch=2, sec=300, ns=1000), now=5000)
    (solo,) = m.retire_all(bus_epoch=3, mark=8000, bus_sec={556, 557})
    assert solo.fields["stamp"] == (556, 1000, 0x10) and not solo.fields["flags"] & 1


def test_rebuild_window_runs_from_254_behind_to_one_ahead():
    # the section's example: with S = 1,000, low bits 233 give 1,001 and low bits 235 give 747
    assert rebuilt_seconds(1001, 1000) == (1001, 1001)
    assert rebuilt_seconds(235, 1000) == (747, 747)
    assert rebuilt_seconds(1000 - 254, 1000)[0] == 746 and rebuilt_seconds(1000 - 255, 1000)[0] == 1001
    # near time zero the window reaches below zero, where the 48-bit seconds wrap
    assert rebuilt_seconds(200, 3) == ((1 << 48) - 56, -56)
    # an entry one second ahead of the bus keeps its seconds
    m = MatcherModel(0)
    m.lookup(msg(15, LINE_A, epoch=2, sec=1001, ns=5), now=5000)
    (pair,) = m.lookup(msg(15, LINE_B, epoch=2, sec=1001, ns=505), bus_epoch=2, now=6000, bus_sec=1000)
    assert pair.fields["stamp_a"] == (1001, 5, 0x10) and pair.fields["skew"] == (500 << 16) >> 8


def test_rebuilt_seconds_set_is_compared_as_a_set():
    m = MatcherModel(0)
    m.lookup(msg(14, LINE_A, epoch=2, sec=45, ns=1000), now=5000)
    (solo,) = m.retire_all(bus_epoch=3, mark=8000, bus_sec={299, 300})
    assert solo.fields["stamp"] == (frozenset({45, 301}), 1000, 0x10)
    hdr = dict(source=0, reason=r.REASON_AGED, epoch=2, flags=solo.fields["flags"])
    good = r.Record(r.REC_SOLO, 0, dict(hdr=hdr, seq=14, stamp=Ts(301, 1000, 0x10), latency=100, reserved_w5=0,
                                        reserved_w7=0))
    assert solo.compare(good) == []
    good.fields["stamp"] = Ts(46, 1000, 0x10)
    assert solo.compare(good) == ["stamp seconds 46 != {45, 301}"]


def test_mark_rule_compares_the_12_bit_age_with_the_held_mark_age():
    # installed in slot 100, the step in slot 200, judged in slot 4,246: the entry's age reads 50 slots and the
    # mark's 4,046, so the entry counts as younger than the step, though it was installed before it
    judged = 4246 * 1024
    m = MatcherModel(0)
    m.lookup(msg(9, LINE_A, epoch=3), now=100 * 1024)
    (rec,) = m.lookup(msg(9, LINE_B, epoch=3), bus_epoch=3, now=judged, mark=200 * 1024, bus_sec=5)
    assert flags_of(rec) == 0b11
    # at full width, as without a count, it is older than the step
    m.lookup(msg(10, LINE_A, epoch=3), now=100 * 1024)
    (rec,) = m.lookup(msg(10, LINE_B, epoch=3), bus_epoch=3, mark=200 * 1024, bus_sec=5)
    assert flags_of(rec) == 0
    # within 4,096 slots both give the same
    m.lookup(msg(11, LINE_A, epoch=3), now=100 * 1024)
    (rec,) = m.lookup(msg(11, LINE_B, epoch=3), bus_epoch=3, now=4000 * 1024, mark=200 * 1024, bus_sec=5)
    assert flags_of(rec) == 0
    # the mark's age is held to 4,096 slots: a step 5,000 slots back and an entry 4,100 slots old (age 4)
    m.lookup(msg(12, LINE_A, epoch=3), now=1000 * 1024)
    (rec,) = m.lookup(msg(12, LINE_B, epoch=3), bus_epoch=3, now=5100 * 1024, mark=100 * 1024, bus_sec=5)
    assert flags_of(rec) == 0b11
    # equal ages: the crowded mark decides
    for seq, crowded in ((13, False), (14, True)):
        m.lookup(msg(seq, LINE_A, epoch=3), now=(200 * 1024, 200 * 1024 + 1023))
        (rec,) = m.lookup(msg(seq, LINE_B, epoch=3), bus_epoch=3, now=300 * 1024, mark=(200 * 1024 + 5, crowded),
                          bus_sec=5)
        assert flags_of(rec) == (0 if crowded else 0b11)


# Line A is looked up every third cycle and line B trails by 31 cycles; the other cycles are free for the
# scrubber. The elapsed count enters a new slot in cycle 45, which ages every entry installed before it at an
# age-out below one slot, and the bus steps in cycle 60, which marks every entry installed in that slot.

SLOT_CYCLE = 45
STEP_CYCLE = 60
STEP_NS = 1_000_000
AGE_OUT = 1000


def step_time(cycle):
    return 5 * 10**9 + 3 * cycle + (STEP_NS if cycle >= STEP_CYCLE else 0)


def step_count(cycle):
    return 5 * 1024 + 3 * (cycle - SLOT_CYCLE)


def step_epoch(cycle):
    return int(cycle >= STEP_CYCLE)


def step_mark(cycle):
    return step_count(STEP_CYCLE) if cycle >= STEP_CYCLE else None


def step_lookups(count=40):
    out = []
    for k in range(count):
        for line, cycle in ((LINE_A, 3 * k), (LINE_B, 3 * k + 31)):
            sec, ns = divmod(step_time(cycle), 10**9)
            m = MatchMsg(0, line, 100 + k, Ts(sec, ns, 0), step_epoch(cycle), 50, True, line == LINE_A, 0)
            m.lookup_cycle = cycle
            out.append(m)
    return sorted(out, key=lambda m: m.lookup_cycle)


def cycle_by_cycle(lookups, pointer, end=200):
    """The matcher one cycle at a time: a lookup when there is one, else a visit."""
    m = MatcherModel(0, age_out_ns=AGE_OUT)
    m.pointer = pointer
    by_cycle = {msg.lookup_cycle: msg for msg in lookups}
    out = []
    for cycle in range(end):
        view = dict(bus_epoch=step_epoch(cycle), mark=step_mark(cycle))
        if cycle in by_cycle:
            out += m.lookup(by_cycle[cycle], now=step_count(cycle), **view)
        else:
            out += m.visit(now=step_count(cycle), **view)
    return out, m


class Seen(dict):
    """A record as it would be read back, enough for the follower."""

    def __init__(self, exp):
        super().__init__(hdr={"source": exp.source, "reason": exp.reasons[0] if exp.reasons else 0}, seq=exp.seq)
        self.rtype = exp.rtype


def span(function):
    return lambda first, last: (min(map(function, range(first, last + 1))), max(map(function, range(first, last + 1))))


def follow(lookups, seen, end=200, count=step_count):
    follower = ScrubFollower(
        MatcherModel(0, age_out_ns=AGE_OUT), span(count), lambda first, last: (0, 0),
        lambda first, last: {(step_epoch(c), step_mark(c)) for c in range(first, last + 1)})
    expected = follower.run(lookups, seen, end)
    return follower, expected


def test_follower_places_retirements_by_the_elapsed_count():
    lookups = step_lookups()
    ref, ref_model = cycle_by_cycle(lookups, pointer=83)
    aged = [e.seq for e in ref if e.reasons == (r.REASON_AGED,)]
    # 106 and 107 met their B copies first, 115 was installed in the new slot
    assert aged == list(range(108, 115))
    follower, expected = follow(lookups, [Seen(e) for e in ref])
    assert follower.errors == []
    assert [e.key() + (e.reasons,) for e in expected] == [e.key() + (e.reasons,) for e in ref]
    assert [e.fields for e in expected] == [e.fields for e in ref]
    assert follower.model.counts == ref_model.counts
    assert follower.retired == [(seq, seq) for seq in range(108, 115)]
    pairs = {e.seq: e.fields["flags"] & 3 for e in expected if e.rtype == r.REC_PAIR}
    assert pairs[100] == 3 and pairs[106] == 3  # paired before the step
    assert pairs[115] == 0  # A from before the step
    # A installed in the slot of the mark, after the step, in the bus epoch: the mark is alone in its slot
    assert next(m for m in lookups if m.seq == 121).epoch == 1 and pairs[121] == 3


def test_follower_finds_retirements_out_of_order():
    lookups = step_lookups()
    ref, _ = cycle_by_cycle(lookups, pointer=83)
    seen = [Seen(e) for e in ref]
    first, second = (next(k for k, s in enumerate(seen) if s["seq"] == seq and s.rtype == r.REC_SOLO)
                     for seq in (108, 109))
    seen[first], seen[second] = seen[second], seen[first]
    follower, _ = follow(lookups, seen)
    assert follower.errors


def test_follower_finds_a_skipped_entry():
    lookups = step_lookups()
    ref, _ = cycle_by_cycle(lookups, pointer=83)
    seen = [Seen(e) for e in ref if not (e.seq == 110 and e.rtype == r.REC_SOLO)]
    follower, _ = follow(lookups, seen)
    assert any("slot 0x6e" in text and "without retiring" in text for text in follower.errors)


def test_follower_finds_an_early_retirement():
    lookups = step_lookups()
    ref, _ = cycle_by_cycle(lookups, pointer=83)
    seen = [Seen(e) for e in ref]
    # an aged record for 106 before its slot was old enough
    early = MatcherModel(0)
    early.lookup(next(m for m in lookups if m.seq == 106))
    (fake,) = early.retire_all()
    seen.insert(0, Seen(fake))
    follower, _ = follow(lookups, seen)
    assert follower.errors


def test_follower_finds_visits_without_free_cycles():
    lookups = []
    for k, seq in enumerate([200, 205] + list(range(300, 320))):
        sec, ns = divmod(step_time(0), 10**9)
        m = MatchMsg(0, LINE_A, seq, Ts(sec, ns, 0), 1, 50, True, True, 0)
        m.lookup_cycle = 50 + k
        lookups.append(m)
    aged = MatcherModel(0)
    aged.lookup(lookups[0])
    aged.lookup(lookups[1])
    retired = aged.retire_all()
    # a new slot in every cycle, so that only the free cycles limit the visits
    follower, _ = follow(lookups, [Seen(e) for e in retired], end=71, count=lambda cycle: 1024 * cycle)
    assert any("cycles free of lookups" in text for text in follower.errors)


def test_record_made_while_the_epoch_changes_may_take_either():
    lookups = [msg(1, LINE_A, ns=1000), msg(1, LINE_B, ns=1300)]
    for cycle, m in zip((0, 10), lookups):
        m.lookup_cycle = cycle
    exact = MatcherModel(0)
    exact.lookup(lookups[0])
    (as_exact,) = exact.lookup(lookups[1], bus_epoch=0)
    stale = MatcherModel(0)
    stale.lookup(lookups[0])
    (as_stale,) = stale.lookup(lookups[1], bus_epoch=1)
    assert as_exact.fields["flags"] != as_stale.fields["flags"]
    seen = []
    for flags in (as_exact.fields["flags"], as_stale.fields["flags"], as_stale.fields["flags"] ^ 0x30):
        seen.append(r.unpack_record(r.pack_pair(0, 1, Ts(5, 1000, 0x10), as_exact.fields["skew"], 100, 100,
                                                flags=flags)))
    for rec, good in zip(seen, (True, True, False)):
        follower = ScrubFollower(MatcherModel(0), lambda first, last: (0, 0), lambda first, last: (0, 0),
                                 lambda first, last: {(0, None), (1, None)} if last >= 10 else {(0, None)})
        expected = follower.run(lookups, [rec], 20)
        assert follower.errors == []
        assert (compare_records(expected, [rec]).errors == []) == good


def test_follower_places_a_visit_after_a_lookup_without_record():
    # old entries that the count reaches only from cycle 6, visited in cycle 6 after a lookup in cycle 5
    lookups = []
    for seq, cycle in ((1, 0), (2, 5), (3, 8)):
        m = msg(seq, LINE_A, sec=5, ns=1000 * seq)
        m.lookup_cycle = cycle
        lookups.append(m)

    def count(cycle):
        return 1024 * cycle if cycle >= 6 else 0

    ref = MatcherModel(0, age_out_ns=AGE_OUT)
    ref.pointer = 4093
    out = []
    for cycle in range(10):
        here = [m for m in lookups if m.lookup_cycle == cycle]
        out += ref.lookup(here[0], now=count(cycle)) if here else ref.visit(now=count(cycle))
    assert [e.seq for e in out] == [1, 2, 3]
    follower = ScrubFollower(MatcherModel(0, age_out_ns=AGE_OUT), span(count), lambda first, last: (0, 0),
                             lambda first, last: {(0, None)})
    follower.run(lookups, [Seen(e) for e in out], 9)
    assert follower.errors == []
    assert [seq for _, seq in follower.retired] == [1, 2, 3]


def test_views_sort_with_and_without_a_mark():
    views = [(3, (20 * 1024, True)), (3, None), (3, (20 * 1024, False)), (2, 5)]
    ordered = sorted(views, key=lambda view: (view[0], _mark_key(view[1])))
    assert ordered == [(2, 5), (3, None), (3, (20 * 1024, False)), (3, (20 * 1024, True))]
