"""Record writer software model: descriptor posting, completion parsing, status rules and accounting."""

from lh_model import records as r
from lh_model.recwriter import (ST_DONE, ST_LOSS, ST_TIMEOUT, Accounting, BusHistory, Completion, RingModel,
                                check_completion, descriptor_ok, done_pulses)
from lh_model.tod import Ts

STEP_CYCLE = 45231


class FakeMemory:
    def __init__(self, size=1 << 20):
        self.size = size
        self.mem = bytearray(size)

    def read(self, addr, length):
        return bytes(self.mem[addr : addr + length])

    def write(self, addr, data):
        self.mem[addr : addr + len(data)] = data

    def clear(self, addr, length):
        self.mem[addr : addr + length] = bytes(length)


def test_descriptor_rules():
    assert descriptor_ok(0x1000, 4096)
    assert not descriptor_ok(0x1010, 4096)
    assert not descriptor_ok(0x1000, 4096 + 32)
    assert not descriptor_ok(0x1000, 3840)


def test_ring_post_and_collect():
    mem = FakeMemory()
    ring = RingModel(mem, 0x100, 2, 0x10000, 4096)
    assert ring.post() == 3 and ring.free_slots() == 0
    # the block writes two records and the status of descriptor 0
    recs = [r.pack_pair(0, 1, Ts(1, 2, 3), 4, 5, 6), r.pack_loss(0, 3, Ts(1, 0, 0), Ts(1, 9, 0))]
    mem.write(0x10000, b"".join(recs))
    desc = bytearray(mem.read(0x100, 32))
    desc[16:24] = (64).to_bytes(4, "little") + (ST_DONE | ST_TIMEOUT | ST_LOSS).to_bytes(4, "little")
    mem.write(0x100, bytes(desc))
    (comp,) = ring.collect(1)
    assert comp.written_back and comp.byte_count == 64 and len(comp.records) == 2
    assert check_completion(comp) == []
    acc = Accounting()
    acc.add(comp)
    assert acc.delivered[0] == 1 and acc.reported[0] == 3
    assert acc.identity([4, 0, 0, 0], [0, 0, 0, 0]) == []
    assert acc.identity([5, 0, 0, 0], [0, 0, 0, 0])
    assert ring.post() == 0


def test_status_rules():
    full = Completion(0, 0, 0x1000, 4096, 0, ST_DONE, 4000)
    assert any("full" in p for p in check_completion(full))
    loss_flag = Completion(0, 0, 0x1000, 4096, 0, ST_DONE | ST_TIMEOUT | ST_LOSS, 0)
    assert any("LOSS" in p for p in check_completion(loss_flag))
    bad = Completion(0, 0, 0x1010, 4096, 0, ST_DONE, 0)
    assert any("BAD" in p for p in check_completion(bad))


def stepped_bus(first=45200, last=45260, step_ns=-415):
    """The record writer's copy of the bus, 3 ns a cycle, with a step of `step_ns` seen from STEP_CYCLE on that
    moves the epoch from 6 to 7."""
    bus = BusHistory()
    start = Ts(232370659581, 523234464, 0x31CA).units() - 3 * 19 * (1 << 16)
    for cycle in range(first, last):
        units = start + 3 * (cycle - first) * (1 << 16) + (cycle - first) * 0x1003
        epoch = 6
        if cycle >= STEP_CYCLE:
            units += step_ns * (1 << 16)
            epoch = 7
        bus.add(cycle, Ts.from_units(units), epoch)
    return bus


def time_at(bus, cycle):
    return next(Ts(*key) for key, seen in bus.cycles.items() if any(c == cycle for c, _ in seen))


def loss_checks(bus, *intervals):
    """Loss records of source 1, each (first drop cycle, last drop cycle, epoch), through the accounting."""
    acc = Accounting()
    recs = [r.pack_loss(1, 1 + k, time_at(bus, a), time_at(bus, b), epoch=e) for k, (a, b, e) in enumerate(intervals)]
    acc.add(Completion(0, 0, 0, 4096, 0, ST_DONE | ST_LOSS, 32 * len(recs),
                       records=[r.unpack_record(rec) for rec in recs]))
    return acc.loss_record_checks(bus)


def test_loss_record_across_a_backward_step():
    bus = stepped_bus()
    assert time_at(bus, 45219) > time_at(bus, STEP_CYCLE)
    assert loss_checks(bus, (45219, STEP_CYCLE, 7), (45240, 45250, 7)) == []
    assert loss_checks(bus, (45205, 45210, 6), (45219, 45230, 6)) == []


def test_loss_record_with_swapped_times_fails():
    bus = stepped_bus()
    (problem,) = loss_checks(bus, (45240, 45235, 7))
    assert "matches no two bus cycles" in problem
    assert loss_checks(bus, (45212, 45208, 6))
    assert loss_checks(bus, (45219, 45240, 7), (45245, 45244, 7))


def test_loss_record_epoch_is_that_of_the_last_drop():
    bus = stepped_bus()
    assert loss_checks(bus, (45219, STEP_CYCLE, 6))
    assert loss_checks(bus, (45219, 45225, 7))


def test_loss_records_of_a_source_keep_their_order():
    bus = stepped_bus()
    assert loss_checks(bus, (45210, 45220, 6), (45215, 45225, 6))
    assert loss_checks(bus, (45240, 45245, 7), (45205, 45208, 6))


def test_loss_record_time_off_the_bus_fails():
    bus = stepped_bus()
    acc = Accounting()
    rec = r.pack_loss(0, 2, time_at(bus, 45210), time_at(bus, 45212) + 1, epoch=6)
    acc.add(Completion(0, 0, 0, 4096, 0, ST_DONE | ST_LOSS, 32, records=[r.unpack_record(rec)]))
    assert acc.loss_record_checks(bus)
    assert BusHistory().place_interval(Ts(1, 0, 0), Ts(1, 0, 0), 0) is None


def test_bus_history_forgets_an_earlier_era():
    bus = BusHistory()
    bus.add(10, Ts(0, 30, 0), 0)
    bus.add(500, Ts(0, 30, 0), 0)
    assert bus.place_interval(Ts(0, 30, 0), Ts(0, 30, 0), 0) == (10, 10)
    bus.forget_before(400)
    assert bus.place_interval(Ts(0, 30, 0), Ts(0, 30, 0), 0) == (500, 500)


def test_irq_count_compared_in_every_cycle():
    responses = [(100, 0), (110, 0), (120, 0)]
    # three pending below a count of 8, then the count lowered to 2 from cycle 500: a pulse in 501 covers all three
    assert done_pulses(responses, 8, 0, 1000) == []
    assert done_pulses(responses, [(0, 8), (500, 2)], 0, 1000) == [(501, "count", 3)]
    # lowered to 0, which acts as 1, and a later response pulses on its own
    assert done_pulses(responses + [(700, 0)], [(0, 8), (500, 0)], 0, 1000) == [(501, "count", 3),
                                                                                  (701, "count", 1)]
    # a constant count pulses on the response that reaches it
    assert done_pulses(responses, 2, 0, 1000) == [(111, "count", 2)]
