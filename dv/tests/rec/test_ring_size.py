"""Ring size writes in each ring state, with every descriptor read and memory write placed on the expected ring."""

from bisect import bisect_right

import cocotb
from rec_env import BUF_BASE, RING_BASE, Clumps, RecBench, conclude, ring_reset, traffic

from lh_model.recwriter import ST_BAD, RingModel, descriptor_ok

SEED = 61
STOPPED, RUNNING, RESETTING, ERROR = range(4)
LATENCY = 30
BUF_TIMEOUT = 600


class RingWatch:
    """The ring size in use by the rule of the record writer's section, worked out from the register writes, and
    the place of every descriptor read and write burst on that ring."""

    def __init__(self, bench):
        self.bench = bench
        self.register = 1
        self.in_use = 1
        self.frozen = False
        self.reads_seen = 0
        self.writes_seen = 0
        self.head_reads = 0
        self.head_edges = 0
        self.live_from = None  # first cycle of the current ring's use, for the RING_HEAD reads
        self.new_era()
        bench.mem.read_hooks.append(self._read)
        bench.mem.write_hooks.append(self._write)
        bench.env.csr_read_hooks.append(self._head_read)
        self.head_addr = bench.csr.addr("LH_DMA_RING_HEAD")

    @staticmethod
    def acting(value):
        return min(max(value & 0x1F, 1), 16)

    @property
    def size(self):
        return 1 << self.in_use

    def new_era(self):
        self.reads = 0
        self.writebacks = 0
        self.good = {}  # fetch position -> the descriptor keeps the address and length rules
        self.wb_cycles = []  # response cycle of each write-back
        self.data_seq = None  # fetch position of the buffer that the last data burst went into
        self.fill = 0  # address after that burst

    def problem(self, text):
        self.bench.problem(f"ring of {self.size}: {text}")

    # size rule

    def log2_written(self, value):
        self.register = value & 0x1F
        if not self.frozen:
            self.in_use = self.acting(value)

    async def write_log2(self, value):
        await self.bench.write("LH_DMA_RING_LOG2", value)
        self.log2_written(value)
        seen = await self.bench.read("LH_DMA_RING_LOG2")
        if seen != self.register:
            self.problem(f"RING_LOG2 reads {seen} after {value} was written")

    def tail_written(self):
        self.frozen = True

    def hard_reset(self):
        """Every register returns to its reset value, and the memory model forgets its transactions."""
        self.register = 1
        self.in_use = 1
        self.frozen = False
        self.reads_seen = 0
        self.writes_seen = 0
        self.live_from = None
        self.new_era()

    def ring_reset_ended(self):
        self.in_use = self.acting(self.register)
        self.frozen = False
        self.new_era()

    # placement

    def desc_addr(self, position):
        return self.bench.ring.ring_base + 32 * (position % self.size)

    def _read(self, burst):
        self.reads_seen += 1
        ring = self.bench.ring
        index = self.reads % self.size
        if burst.addr != self.desc_addr(self.reads) or burst.beats != 1:
            self.problem(f"read {burst.index} of {burst.beats} beats at {burst.addr:#x}, expected descriptor "
                         f"{index} at {self.desc_addr(self.reads):#x}")
        elif index not in ring.posted:
            self.problem(f"descriptor {index} read at {burst.addr:#x} before it was posted")
        else:
            self.good[self.reads] = descriptor_ok(*ring.posted[index][:2])
        self.reads += 1

    def next_good(self, position):
        """The first fetch position from `position` on whose descriptor is not bad, so takes data."""
        while not self.good.get(position, True):
            position += 1
        return position

    def _write(self, burst):
        self.writes_seen += 1
        ring = self.bench.ring
        if burst.beats == 1 and burst.addr == self.desc_addr(self.writebacks):
            index = self.writebacks % self.size
            if self.writebacks >= self.reads or index not in ring.posted:
                self.problem(f"write-back of descriptor {index} that was not fetched")
            self.writebacks += 1
            self.wb_cycles.append(self.bench.mem.cycle() - 1)
            return
        end = burst.addr + 32 * burst.beats
        current = self.data_seq
        candidates = [self.next_good(0)] if current is None else [current, self.next_good(current + 1)]
        for position in candidates:
            index = position % self.size
            addr, length, _ = ring.posted.get(index, (None, 0, 0))
            if addr is None or not addr <= burst.addr < addr + length:
                continue
            start = self.fill if position == current else addr
            if burst.addr != start or end > addr + length:
                self.problem(f"data burst at {burst.addr:#x} of {burst.beats} beats in buffer {index}, expected "
                             f"it to start at {start:#x}")
            if position >= self.reads:
                self.problem(f"data burst into buffer {index} before its descriptor was read")
            if position < self.writebacks:
                self.problem(f"data burst into buffer {index} after its write-back")
            self.data_seq = position
            self.fill = end
            return
        expected = "descriptor or buffer" if current is None else f"buffer {current % self.size} or the next"
        self.problem(f"write {burst.index} of {burst.beats} beats at {burst.addr:#x} outside the ring's descriptors "
                     f"and posted buffers (after {self.writebacks} write-backs, expected the {expected} or write-back "
                     f"{self.writebacks % self.size} at {self.desc_addr(self.writebacks):#x})")

    def _head_read(self, read):
        """Every RING_HEAD read while the ring is in use: the write-backs whose B handshake came in or before the
        cycle in which the read was accepted, modulo the size."""
        if read.addr != self.head_addr or self.live_from is None or read.ar_cycle < self.live_from:
            return
        self.head_reads += 1
        answered = bisect_right(self.wb_cycles, read.ar_cycle)
        # reads next to a response, where a head one cycle early or late would show
        if bisect_right(self.wb_cycles, read.ar_cycle + 1) != bisect_right(self.wb_cycles, read.ar_cycle - 1):
            self.head_edges += 1
        if read.data != answered % self.size:
            self.problem(f"RING_HEAD {read.data} read in cycle {read.ar_cycle}, expected {answered % self.size} after "
                         f"{answered} write-backs")

    async def check_head(self):
        """RING_HEAD once no write is outstanding."""
        for _ in range(200):
            if self.bench.mem.idle():
                break
            await self.bench.wait_cycles(20)
        else:
            self.problem("memory still busy where the head was to be read")
        head = await self.bench.read("LH_DMA_RING_HEAD")
        if head != self.writebacks % self.size:
            self.problem(f"RING_HEAD {head} after {self.writebacks} write-backs")

    def check_laps(self, laps, since=0):
        if self.writebacks - since <= laps * self.size:
            self.problem(f"test set-up: {self.writebacks - since} write-backs do not wrap the ring {laps} times")

    def finish(self):
        mem = self.bench.mem
        if (self.reads_seen, self.writes_seen) != (mem.stats["ar"], mem.stats["aw"]):
            self.bench.problem(f"placement saw {self.reads_seen} reads and {self.writes_seen} writes, the memory "
                               f"{mem.stats['ar']} and {mem.stats['aw']}")


async def state(bench):
    return await bench.read("LH_DMA_STATUS") & 3


async def expect_state(bench, want, where):
    seen = await state(bench)
    if seen != want:
        bench.problem(f"{where}: ring state {seen}, expected {want}")


async def start(dut, seed, watchdog=400_000):
    bench = RecBench(dut, seed, write_latency=LATENCY, read_latency=LATENCY)
    await bench.start(watchdog)
    return bench, RingWatch(bench)


async def setup(bench, watch, log2=None, enable=True, buf_timeout=BUF_TIMEOUT, **kwargs):
    """Post a whole ring and write the tail. With `log2` the size register is written first, and without it
    software takes the size that the rule gives."""
    if log2 is not None:
        await watch.write_log2(log2)
    await bench.setup_ring(log2=watch.in_use, write_log2=False, buf_timeout=buf_timeout, enable=enable, **kwargs)
    watch.tail_written()
    watch.live_from = bench.cycle()


def frames_for(buffers):
    """Frames per line and feed that fill `buffers` buffers of 4 KB, with one to spare. A frame on both feeds
    makes 64 pair records, half a buffer."""
    return 2 * buffers + 2


async def run_traffic(bench, frames, bases):
    await traffic(bench, frames, bases)
    await bench.wait_traffic()
    await bench.flush_dma()


async def reset_ring(bench, watch, while_resetting=None):
    watch.live_from = None
    await ring_reset(bench, restart=False, while_resetting=while_resetting)
    watch.ring_reset_ended()
    # clear the old descriptors, because posting leaves the last one of the new ring as it is
    bench.mem.clear(bench.ring.ring_base, 32 * bench.ring.size)


async def after_tail(dut, seed, first, second):
    """The main case: a size written after the first tail write, while the ring is still stopped, waits for the
    next ring reset."""
    bench, watch = await start(dut, seed)
    await setup(bench, watch, log2=first, enable=False)
    await watch.write_log2(second)
    await expect_state(bench, STOPPED, "after the second size write")
    if watch.size != 1 << first:
        bench.problem(f"model: size {watch.size} in use after the tail write")
    await bench.write("LH_DMA_CTRL", 1)
    await run_traffic(bench, frames_for(2 * watch.size + 1), (0x10_0000, 0x20_0000))
    watch.check_laps(2)
    await watch.check_head()

    await reset_ring(bench, watch)
    if watch.size != 1 << second:
        bench.problem(f"model: size {watch.size} in use after the ring reset")
    await setup(bench, watch)
    await run_traffic(bench, frames_for(watch.size + 1), (0x50_0000, 0x60_0000))
    watch.check_laps(1)
    await watch.check_head()

    await conclude(bench, allow_lost=True)
    watch.finish()
    dut._log.info(f"ring of {1 << first}, then {1 << second}: {watch.reads_seen} descriptor reads, "
                  f"{watch.writes_seen} writes placed")
    bench.finish()


@cocotb.test()
async def test_size_after_tail_larger(dut):
    """RING_LOG2 goes from 2 to 4 after the tail write: the ring of 4 wraps twice, and the ring of 16 takes over
    at the ring reset."""
    await after_tail(dut, SEED, 2, 4)


@cocotb.test()
async def test_size_after_tail_smaller(dut):
    """RING_LOG2 goes from 3 to 2 after the tail write: the ring of 8 wraps twice, and the ring of 4 takes over at
    the ring reset."""
    await after_tail(dut, SEED + 1, 3, 2)


async def while_running(dut, seed, first, second):
    """A size written while the ring runs waits for the next ring reset."""
    bench, watch = await start(dut, seed)
    await setup(bench, watch, log2=first)
    task = cocotb.start_soon(run_traffic(bench, frames_for(4 + 2 * watch.size + 1), (0x10_0000, 0x20_0000)))
    while watch.writebacks < 4:
        await bench.wait_cycles(20)
    await expect_state(bench, RUNNING, "before the size write")
    await watch.write_log2(second)
    written_at = watch.writebacks
    await task
    watch.check_laps(2, since=written_at)
    await watch.check_head()

    await reset_ring(bench, watch)
    await setup(bench, watch)
    await run_traffic(bench, frames_for(max(watch.size, 1 << first) + 1), (0x50_0000, 0x60_0000))
    watch.check_laps(1)
    await watch.check_head()

    await conclude(bench, allow_lost=True)
    watch.finish()
    bench.finish()


async def in_error_and_resetting(dut, seed, first, in_error, resetting):
    """A size written in the error state waits for the next ring reset, and one written while the ring resets
    takes effect at the end of that reset."""
    bench, watch = await start(dut, seed, watchdog=500_000)
    await setup(bench, watch, log2=first)
    task = cocotb.start_soon(run_traffic(bench, frames_for(10), (0x10_0000, 0x20_0000)))
    while watch.writebacks < 6:
        await bench.wait_cycles(20)

    # fail the next data bursts, and hold every response so that write-backs are still due after the size write
    ring = bench.ring
    bench.mem.write_latency = 400
    bench.mem.b_error_ranges = [(ring.buf_base, ring.buf_base + ring.size * ring.buf_len)]
    for _ in range(500):
        if await state(bench) == ERROR:
            break
        await bench.wait_cycles(10)
    bench.mem.b_error_ranges = []
    await expect_state(bench, ERROR, "after a data burst failed")
    await watch.write_log2(in_error)
    written_at = watch.writebacks
    await task
    bench.mem.write_latency = LATENCY
    if watch.writebacks <= written_at:
        bench.problem("test set-up: no write-back in the error state after the size write")
    await watch.check_head()

    await reset_ring(bench, watch)
    await setup(bench, watch)
    # hold the writes again so that the next ring reset waits for them
    bench.mem.write_latency = 400
    task = cocotb.start_soon(run_traffic(bench, frames_for(12), (0x50_0000, 0x60_0000)))
    while watch.writebacks < (1 << first) + 1:
        await bench.wait_cycles(20)

    async def size_write():
        await watch.write_log2(resetting)
        if await state(bench) != RESETTING:
            bench.problem("test set-up: the ring reset ended before the size write")

    await reset_ring(bench, watch, while_resetting=size_write)
    await task
    bench.mem.write_latency = LATENCY
    await setup(bench, watch)
    await run_traffic(bench, frames_for(watch.size + 1), (0x90_0000, 0xA0_0000))
    watch.check_laps(1)
    await watch.check_head()

    await conclude(bench, allow_lost=True)
    watch.finish()
    bench.finish()


@cocotb.test()
async def test_size_while_running(dut):
    """RING_LOG2 goes from 3 to 5 while the ring runs. The ring of 8 wraps twice more, and the ring of 32 takes
    over at the ring reset."""
    await while_running(dut, SEED + 2, 3, 5)


@cocotb.test()
async def test_size_in_error_and_resetting(dut):
    """A data burst fails on the ring of 4, and RING_LOG2 is written with 4 in the error state. The buffers are
    written back on the ring of 4, and the ring of 16 takes over at the ring reset. In a later ring reset with
    bursts in flight RING_LOG2 is written with 3, and the ring of 8 takes over at its end."""
    await in_error_and_resetting(dut, SEED + 3, 2, 4, 3)


@cocotb.test()
async def test_size_before_tail(dut):
    """The usual flow: sizes written after a hard reset, and after a ring reset with the ring enabled, before the
    tail write take effect, the last one written counting. RING_LOG2 0 acts as 1 and 17 as 16."""
    bench, watch = await start(dut, SEED + 4)
    await watch.write_log2(4)
    await watch.write_log2(0)
    await setup(bench, watch)
    if watch.size != 2:
        bench.problem(f"model: size {watch.size} in use for RING_LOG2 0")
    await run_traffic(bench, frames_for(2 * watch.size + 1), (0x10_0000, 0x20_0000))
    watch.check_laps(2)
    await watch.check_head()

    # a ring of 65536 descriptors, of which six are posted and kept posted, far from the buffers. The sizes are
    # written with the ring enabled before the tail write, which leaves it unused.
    await reset_ring(bench, watch)
    await bench.write("LH_DMA_CTRL", 1)
    await expect_state(bench, RUNNING, "enabled before the tail write")
    await watch.write_log2(1)
    await watch.write_log2(17)
    await setup(bench, watch, ring_base=0x80_0000, post=6)
    bench.harvesting = False
    await run_traffic(bench, frames_for(3), (0x50_0000, 0x60_0000))
    await bench.harvest_once(repost=False)
    if watch.writebacks < 3:
        bench.problem(f"test set-up: {watch.writebacks} buffers used on the ring of 65536")
    await watch.check_head()

    await conclude(bench, allow_lost=True)
    watch.finish()
    bench.finish()


async def post_next_to_size_write(bench, watch, value, size_first):
    """Post a whole ring, then write RING_LOG2 and RING_TAIL without waiting between them, in the order given.
    Returns the cycles of the two register writes."""
    if size_first:
        watch.log2_written(value)
        watch.tail_written()
    else:
        watch.tail_written()
        watch.log2_written(value)
    bench.ring = RingModel(bench.mem, RING_BASE, watch.in_use, BUF_BASE, 4096)
    bench.mem.wb_region = (RING_BASE, RING_BASE + 32 * bench.ring.size)
    await bench.write("LH_DMA_RING_BASE_LO", RING_BASE)
    await bench.write("LH_DMA_RING_BASE_HI", 0)
    await bench.write("LH_DMA_BUF_TIMEOUT", BUF_TIMEOUT)
    tail = bench.ring.post()
    writes = [("LH_DMA_RING_LOG2", value), ("LH_DMA_RING_TAIL", tail)]
    if not size_first:
        writes.reverse()
    count = len(bench.env.csr_writes)
    tasks = [cocotb.start_soon(bench.write(reg, data)) for reg, data in writes]
    for task in tasks:
        await task
    done = bench.env.csr_writes[count:]
    names = [bench.csr.addr(reg) for reg, _ in writes]
    if [w.addr for w in done] != names:
        bench.problem(f"test set-up: register writes {[hex(w.addr) for w in done]}, expected {names}")
    await bench.write("LH_DMA_CTRL", 1)
    bench.start_harvest()
    return [w.cycle for w in done]


@cocotb.test()
async def test_size_write_next_to_tail(dut):
    """RING_LOG2 and RING_TAIL written as close together as the register bus allows. With the size first, the
    tail write is masked with the new size (a ring of 4 after 5 was written). With the tail first, after a ring
    reset, the size written right after it (3) waits for the next ring reset."""
    bench, watch = await start(dut, SEED + 5)
    await watch.write_log2(5)
    cycles = await post_next_to_size_write(bench, watch, 2, size_first=True)
    dut._log.info(f"RING_LOG2 then RING_TAIL in cycles {cycles}")
    await run_traffic(bench, frames_for(2 * watch.size + 1), (0x10_0000, 0x20_0000))
    watch.check_laps(2)
    await watch.check_head()

    await reset_ring(bench, watch)
    cycles = await post_next_to_size_write(bench, watch, 3, size_first=False)
    dut._log.info(f"RING_TAIL then RING_LOG2 in cycles {cycles}")
    if watch.size != 4:
        bench.problem(f"model: size {watch.size} in use after the tail write")
    await run_traffic(bench, frames_for(2 * watch.size + 1), (0x50_0000, 0x60_0000))
    watch.check_laps(2)
    await watch.check_head()

    await reset_ring(bench, watch)
    await setup(bench, watch)
    await run_traffic(bench, frames_for(watch.size + 1), (0x90_0000, 0xA0_0000))
    watch.check_laps(1)
    await watch.check_head()

    await conclude(bench, allow_lost=True)
    watch.finish()
    bench.finish()


# Clumps of a few pairs with gaps longer than these timeouts close most buffers with a burst or two, so that large
# rings wrap in few records
CLUMP_FLUSH = 8
CLUMP_TIMEOUT = 24


async def clumped_setup(bench, watch, log2=None, enable=True, **kwargs):
    await setup(bench, watch, log2=log2, enable=enable, flush_time=CLUMP_FLUSH, buf_timeout=CLUMP_TIMEOUT, **kwargs)


async def clumps_until(bench, watch, clumps, writebacks, full_every=0, limit=2000):
    """Send clumps until the ring has written back `writebacks` buffers since its last reset. Every `full_every`
    clumps one is large enough to fill a whole buffer of 128 records and run into the next."""
    rng = bench.rng
    for number in range(1, limit + 1):
        if watch.writebacks >= writebacks:
            return
        count = 64 if full_every and number % full_every == 0 else rng.randint(1, 6)
        await clumps.send(count, gap=rng.randrange(24, 60))
    bench.problem(f"test set-up: {watch.writebacks} write-backs after {limit} clumps, {writebacks} wanted")


async def settle(bench, watch):
    await bench.flush_dma()
    await watch.check_head()


async def wrap_large(dut, seed, log2, laps, base_bits=0):
    bench, watch = await start(dut, seed)
    bench.tail_noise = True
    await clumped_setup(bench, watch, log2=log2, enable=False)
    if base_bits:
        # the low five bits of RING_BASE are ignored, so the descriptors stay where they are
        await bench.write("LH_DMA_RING_BASE_LO", RING_BASE | base_bits)
        await bench.write("LH_DMA_RING_BASE_HI", 0)
    await bench.write("LH_DMA_CTRL", 1)
    clumps = Clumps(bench, skew=20)
    await clumps_until(bench, watch, clumps, laps * watch.size + 1, full_every=40)
    await settle(bench, watch)
    watch.check_laps(laps)
    if watch.head_reads < laps * 8:
        bench.problem(f"test set-up: {watch.head_reads} RING_HEAD reads checked")
    await conclude(bench, drain=False)
    watch.finish()
    dut._log.info(f"ring of {watch.size}: {watch.writebacks} write-backs, {watch.head_reads} head reads checked "
                  f"({watch.head_edges} with a response in their cycle or the next), "
                  f"{sum(1 for c in bench.completions if c.byte_count == 4096)} full buffers")
    bench.finish()


@cocotb.test()
async def test_wrap_32(dut):
    """A ring of 32 wraps three times, with random bits above the index in every RING_TAIL write: every
    descriptor read, data burst and write-back lands on the ring of 32 and every RING_HEAD read follows the
    write-backs."""
    await wrap_large(dut, SEED + 6, 5, 3)


@cocotb.test()
async def test_wrap_64(dut):
    """A ring of 64 wraps three times, as for the ring of 32, with the low five bits of RING_BASE set."""
    await wrap_large(dut, SEED + 7, 6, 3, base_bits=0x1F)


@cocotb.test()
async def test_head_read_at_every_response(dut):
    """RING_HEAD read back to back while a ring of 16 wraps twice, so that many write-back responses have a read
    in their own cycle or the next. Each read must show every write-back answered up to the cycle it was
    accepted in, and none after."""
    bench, watch = await start(dut, SEED + 10)
    await clumped_setup(bench, watch, log2=4)
    polling = True

    async def poll():
        while polling:
            await bench.read("LH_DMA_RING_HEAD")

    poller = cocotb.start_soon(poll())
    clumps = Clumps(bench, skew=20)
    await clumps_until(bench, watch, clumps, 2 * watch.size + 1)
    polling = False
    await poller
    await settle(bench, watch)
    watch.check_laps(2)
    if watch.head_edges < watch.writebacks // 4:
        bench.problem(f"test set-up: {watch.head_edges} head reads next to one of {watch.writebacks} responses")
    await conclude(bench, drain=False)
    watch.finish()
    dut._log.info(f"ring of {watch.size}: {watch.writebacks} write-backs, {watch.head_reads} head reads checked "
                  f"({watch.head_edges} with a response in their cycle or the next)")
    bench.finish()


async def hard_reset(bench, watch, cycles):
    """A hard reset with the memory side idle, then RING_LOG2, the state and RING_HEAD as reset leaves them."""
    bench.harvesting = False
    await bench.wait_cycles(100)
    watch.live_from = None
    first = await bench.env.reset(cycles)
    bench.era_first_cycle = first
    bench.env.checker.last_good = [None] * 4
    bench.acc = type(bench.acc)()
    bench.completions = []
    bench.bus_log.clear()
    watch.hard_reset()
    seen = await bench.read("LH_DMA_RING_LOG2")
    if seen != 1:
        bench.problem(f"RING_LOG2 reads {seen} after a hard reset, expected its reset value 1")
    await expect_state(bench, STOPPED, "after the hard reset")
    head = await bench.read("LH_DMA_RING_HEAD")
    if head:
        bench.problem(f"RING_HEAD {head} after a hard reset")


@cocotb.test()
async def test_hard_reset_with_size_waiting(dut):
    """A size written after the tail write is still waiting when a hard reset comes. The reset returns RING_LOG2
    to 1, so the next ring is the ring of 2 unless software writes the size again. A one-cycle reset comes with
    the ring running, and an eight-cycle one with it stopped after its tail write."""
    bench, watch = await start(dut, SEED + 8)
    clumps = Clumps(bench, skew=20)
    await clumped_setup(bench, watch, log2=3)
    await clumps_until(bench, watch, clumps, 4)
    await watch.write_log2(5)
    await clumps_until(bench, watch, clumps, 2 * watch.size + 1)
    await settle(bench, watch)
    watch.check_laps(2)
    await conclude(bench, drain=False)
    watch.finish()

    await hard_reset(bench, watch, 1)
    await clumped_setup(bench, watch)
    if watch.size != 2:
        bench.problem(f"model: size {watch.size} in use after the hard reset")
    clumps = Clumps(bench, bases=(0x50_0000, 0x60_0000), skew=20)
    await clumps_until(bench, watch, clumps, 2 * watch.size + 1)
    await settle(bench, watch)
    watch.check_laps(2)
    await conclude(bench, drain=False, since_cycle=bench.era_first_cycle)
    watch.finish()

    # a ring reset leaves the ring unused with RING_LOG2 still 1, then a tail write and a new size while stopped
    await reset_ring(bench, watch)
    await clumped_setup(bench, watch, enable=False)
    await watch.write_log2(4)
    await expect_state(bench, STOPPED, "before the second hard reset")
    await hard_reset(bench, watch, 8)
    await watch.write_log2(5)
    await clumped_setup(bench, watch)
    clumps = Clumps(bench, bases=(0x90_0000, 0xA0_0000), skew=20)
    await clumps_until(bench, watch, clumps, watch.size + 1)
    await settle(bench, watch)
    watch.check_laps(1)
    await conclude(bench, drain=False, since_cycle=bench.era_first_cycle)
    watch.finish()
    bench.finish()


@cocotb.test()
async def test_bad_descriptors_with_size_change(dut):
    """Bad descriptors of every kind on a ring of 8 while a new size of 32 waits, then on the ring of 32 after
    the ring reset: at its first and last index, at index 8 past the old ring, and three in a row. Each is
    written back in its own place with BAD and no bytes, and no data goes to it."""
    bench, watch = await start(dut, SEED + 9)
    clumps = Clumps(bench, skew=20)
    first_plan = {2: "misaligned", 7: "short", 8: "ragged", 13: "empty", 14: "misaligned"}
    await clumped_setup(bench, watch, log2=3, shapes=first_plan)
    await clumps_until(bench, watch, clumps, 4)
    await watch.write_log2(5)
    await clumps_until(bench, watch, clumps, 2 * watch.size + 1)
    await settle(bench, watch)
    watch.check_laps(2)
    await bench.harvest_once()
    first_ring = list(bench.completions)

    await reset_ring(bench, watch)
    if watch.size != 32:
        bench.problem(f"model: size {watch.size} in use after the ring reset")
    second_plan = {0: "ragged", 8: "misaligned", 15: "short", 16: "empty", 17: "ragged", 31: "misaligned",
                   32: "short"}
    await clumped_setup(bench, watch, shapes=second_plan)
    await clumps_until(bench, watch, clumps, watch.size + 2)
    await settle(bench, watch)
    await bench.harvest_once()
    second_ring = bench.completions[len(first_ring):]

    for name, plan, done in (("ring of 8", first_plan, first_ring), ("ring of 32", second_plan, second_ring)):
        marked = sorted(c.serial for c in done if c.status & ST_BAD)
        planned = sorted(p for p in plan if p < len(done))
        if marked != planned or len(planned) != len(plan):
            bench.problem(f"{name}: BAD on completions {marked}, planned {planned} of {sorted(plan)}")
    out, counts = await conclude(bench, drain=False, allow_lost=True)
    bad = sum(1 for c in bench.completions if c.status & ST_BAD)
    if counts["CNT_BAD_DESC"] != bad:
        bench.problem(f"CNT_BAD_DESC {counts['CNT_BAD_DESC']}, {bad} BAD write-backs")
    watch.finish()
    bench.finish()
