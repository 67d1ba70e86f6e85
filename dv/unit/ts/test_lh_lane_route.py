"""Lane router tests against the cycle model: round robin per feed, blocking, backpressure, reset."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from ts_bench import Watchdog, pack
from ts_model import SMSG_FIELDS, RouterModel, layout_width, split_vector

N_LANES = 4
N_FEEDS = 2
SMSG_W = layout_width(SMSG_FIELDS)
# The feed field is the top bit of smsg_t
FEED_SHIFT = SMSG_W - 1


class RouteBench:
    def __init__(self, dut, seed, max_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.rst_n = 0
        self.queues = [[] for _ in range(N_LANES)]
        self.out_ready = [1] * N_FEEDS
        self.model = RouterModel(N_LANES, N_FEEDS)
        self.pops = []
        self.delivered = []
        self.next_id = 0

    def make_msg(self, feed):
        """A random message with a unique sequence number, carried as its full bit pattern."""
        self.next_id += 1
        bits = self.rng.getrandbits(SMSG_W)
        bits &= ~(1 << FEED_SHIFT)
        bits |= feed << FEED_SHIFT
        seq_shift = SMSG_W - 2 - 32
        bits &= ~(((1 << 32) - 1) << seq_shift)
        bits |= self.next_id << seq_shift
        return dict(feed=feed, bits=bits, id=self.next_id)

    async def tick(self):
        if self.cycle >= self.max_cycles:
            raise Watchdog(f"cycle watchdog expired at {self.cycle}")
        dut = self.dut
        await FallingEdge(dut.clk)
        heads = [queue[0] if queue else None for queue in self.queues]
        dut.rst_n.value = self.rst_n
        dut.in_valid.value = pack([head is not None for head in heads], 1)
        dut.in_msg.value = pack([head["bits"] if head else 0 for head in heads], SMSG_W)
        dut.out_ready.value = pack(self.out_ready, 1)
        await ReadOnly()
        if self.rst_n:
            out_valid = int(dut.out_valid.value)
            out_bits = split_vector(str(dut.out_msg.value), N_FEEDS, SMSG_W)
            for feed in range(N_FEEDS):
                want = self.model.out[feed]
                assert ((out_valid >> feed) & 1) == int(want is not None), (
                    f"cycle {self.cycle} feed {feed}: output valid, model {want}")
                if want is not None:
                    assert int(out_bits[feed], 2) == want["bits"], f"cycle {self.cycle} feed {feed}: data"
        in_ready = int(dut.in_ready.value)
        if not self.rst_n:
            assert in_ready == 0, f"cycle {self.cycle}: lane popped in reset"
        pops, left = self.model.step(self.rst_n, heads, self.out_ready)
        if self.rst_n:
            got = in_ready & pack([head is not None for head in heads], 1)
            assert got == pack(pops, 1), f"cycle {self.cycle}: pops {got:04b}, model {pack(pops, 1):04b}"
        for lane in range(N_LANES):
            if pops[lane]:
                self.pops.append((self.cycle, lane, self.queues[lane].pop(0)))
        for feed, msg in enumerate(left):
            if msg is not None:
                self.delivered.append((self.cycle, feed, msg))
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()


@cocotb.test()
async def test_round_robin_order(dut):
    """Four lanes asking for one feed are served 0, 1, 2, 3 and around again."""
    bench = RouteBench(dut, cocotb.RANDOM_SEED, 2000)
    await bench.run(3)
    bench.rst_n = 1
    for lane in range(N_LANES):
        bench.queues[lane] = [bench.make_msg(0) for _ in range(20)]
    await bench.run(90)
    lanes = [lane for _, lane, _ in bench.pops]
    assert lanes == [0, 1, 2, 3] * 20, f"grant order {lanes[:12]}"
    cycles = [cycle for cycle, _, _ in bench.pops]
    assert cycles == list(range(cycles[0], cycles[0] + 80)), "one message per cycle"

    # Lanes 1 and 3 only: they alternate, and the pointer carries on from the last grant
    bench.pops.clear()
    bench.queues[1] = [bench.make_msg(0) for _ in range(5)]
    bench.queues[3] = [bench.make_msg(0) for _ in range(5)]
    await bench.run(14)
    assert [lane for _, lane, _ in bench.pops] == [1, 3] * 5


@cocotb.test()
async def test_blocked_lane(dut):
    """A head waiting for a stalled feed holds its own lane only."""
    bench = RouteBench(dut, cocotb.RANDOM_SEED + 1, 2000)
    await bench.run(3)
    bench.rst_n = 1
    bench.out_ready = [0, 1]
    bench.queues[0] = [bench.make_msg(0), bench.make_msg(0), bench.make_msg(1), bench.make_msg(1)]
    for lane in (1, 2, 3):
        bench.queues[lane] = [bench.make_msg(1) for _ in range(30)]
    await bench.run(100)
    lane0 = [msg for _, lane, msg in bench.pops if lane == 0]
    assert len(lane0) == 1, "lane 0 passed its stalled head"
    assert len(bench.queues[0]) == 3
    feed1 = [cycle for cycle, feed, _ in bench.delivered if feed == 1]
    assert len(feed1) == 90, f"feed 1 delivered {len(feed1)} of 90"
    assert feed1 == list(range(feed1[0], feed1[0] + 90)), "feed 1 lost throughput behind the stall"
    bench.out_ready = [1, 1]
    await bench.run(10)
    assert not bench.queues[0]
    ids = [msg["id"] for _, _, msg in bench.delivered]
    assert len(ids) == len(set(ids)) == 94


@cocotb.test()
async def test_random_backpressure_and_reset(dut):
    """Random arrivals and matcher stalls, with resets in mid-traffic, checked cycle by cycle."""
    bench = RouteBench(dut, cocotb.RANDOM_SEED + 2, 30_000)
    rng = bench.rng
    await bench.run(3)
    bench.rst_n = 1
    lost = 0
    for phase in range(12):
        arrival = rng.choice([0.1, 0.5, 0.9])
        ready_rate = rng.choice([1.0, 0.7, 0.3])
        skew = rng.random()
        for _ in range(rng.randint(200, 600)):
            for lane in range(N_LANES):
                if rng.random() < arrival and len(bench.queues[lane]) < 16:
                    bench.queues[lane].append(bench.make_msg(int(rng.random() < skew)))
            bench.out_ready = [int(rng.random() < ready_rate) for _ in range(N_FEEDS)]
            await bench.tick()
        if phase in (3, 8):
            # Reset drops what sits in the output registers. The lane queues stay, so the first
            # cycle after reset already has heads waiting.
            lost += sum(out is not None for out in bench.model.out)
            for queue in bench.queues:
                queue.append(bench.make_msg(rng.randrange(N_FEEDS)))
            bench.rst_n = 0
            await bench.run(rng.randint(1, 4))
            bench.rst_n = 1
            assert all(bench.queues)
            before = len(bench.pops)
            await bench.tick()
            assert len(bench.pops) > before, "no lane served in the first cycle after reset"
    bench.out_ready = [1, 1]
    while any(bench.queues) or any(out is not None for out in bench.model.out):
        await bench.tick()
    await bench.run(2)
    popped = [msg["id"] for _, _, msg in bench.pops]
    delivered = [msg["id"] for _, _, msg in bench.delivered]
    assert len(popped) == len(set(popped))
    assert len(delivered) == len(set(delivered))
    assert len(delivered) + lost == len(popped), f"{len(popped)} popped, {len(delivered)} out, {lost} reset"
    dut._log.info("router: %d messages, %d dropped by resets", len(delivered), lost)
