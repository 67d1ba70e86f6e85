"""Record writer software model: descriptor posting, completion parsing, status rules and accounting."""

from lh_model import records as r
from lh_model.recwriter import (ST_DONE, ST_LOSS, ST_TIMEOUT, Accounting, Completion, RingModel, check_completion,
                                descriptor_ok)
from lh_model.tod import Ts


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
