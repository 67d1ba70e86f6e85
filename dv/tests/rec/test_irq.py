"""Completion interrupt of the record writer at the top: moderation by count and by time, and its status bit."""

import cocotb
from cocotb.triggers import RisingEdge
from rec_env import Clumps, RecBench, conclude, ring_reset

from lh_model.recwriter import DESC_CTRL_IRQ, done_pulses, status_and_line

SEED = 81
LATENCY = 30
FLUSH_TIME = 16
BUF_TIMEOUT = 40
DMA_DONE = 1


class IrqWatch:
    """Write-back responses and o_irq in every cycle, and a handler that clears DMA_DONE some time after o_irq
    rises. `check` compares both with the rule of the record writer's section and the register block's timing."""

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.dut = bench.dut
        self.responses = []  # (cycle, descriptor flag) of every write-back response
        self.changes = [(bench.era_first_cycle, 0)]  # (cycle, o_irq) where o_irq changes
        self.status_reads = []  # (accept cycle, data) of IRQ_STATUS reads
        self.status_addr = bench.csr.addr("LH_GLOBAL_IRQ_STATUS")
        self.enabled_from = None
        bench.mem.write_hooks.append(self._write)
        self.env.cycle_hooks.append(self._sample)
        self.env.csr_read_hooks.append(self._read)

    def _write(self, burst):
        if burst.writeback:
            control = self.bench.ring.control_of(burst.addr)
            self.responses.append((self.bench.mem.cycle() - 1, control & DESC_CTRL_IRQ))

    def _sample(self, edge):
        value = int(self.dut.irq.value)
        if value != self.changes[-1][1]:
            self.changes.append((edge - 1, value))

    def _read(self, read):
        if read.addr == self.status_addr:
            self.status_reads.append((read.ar_cycle, read.data))

    async def enable(self):
        await self.bench.write("LH_GLOBAL_IRQ_ENABLE", DMA_DONE)
        self.enabled_from = self.env.csr_writes[-1].cycle + 2

    async def handler(self, max_delay):
        rng = self.bench.rng
        while True:
            if int(self.dut.irq.value) == 0:
                await RisingEdge(self.dut.irq)
            await self.bench.wait_cycles(rng.randrange(max_delay + 1))
            await self.bench.read("LH_GLOBAL_IRQ_STATUS")
            await self.bench.write("LH_GLOBAL_IRQ_STATUS", DMA_DONE)
            if rng.random() < 0.5:
                await self.bench.read("LH_GLOBAL_IRQ_STATUS")
            await self.bench.wait_cycles(4)

    def seen_line(self, first, last):
        """o_irq as sampled, per cycle from `first` to `last`."""
        seen = {}
        changes = self.changes + [(last + 1, None)]
        for (start, value), (end, _) in zip(changes, changes[1:]):
            for cycle in range(max(start, first), min(end, last + 1)):
                seen[cycle] = value
        return seen

    def pending_at(self, cycle, irq_count, irq_time):
        """Completions pending in `cycle` by the rule."""
        before = [r for r in self.responses if r[0] < cycle]
        covered = sum(count for _, _, count in done_pulses(before, irq_count, irq_time, cycle))
        return len(before) - covered

    def check(self, irq_count, irq_time):
        bench = self.bench
        first = bench.era_first_cycle
        last = bench.cycle() - 2
        pulses = done_pulses(self.responses, irq_count, irq_time, last)
        clears = [w.cycle for w in self.env.csr_writes
                  if w.addr == self.status_addr and w.data & DMA_DONE and w.strb & 1 and w.cycle >= first]
        status, line = status_and_line([cycle for cycle, _, _ in pulses], clears, self.enabled_from, first, last)
        seen = self.seen_line(first, last)
        wrong = [c for c in range(first, last + 1) if seen[c] != line[c]]
        if wrong:
            near = [(cycle, reason, covered) for cycle, reason, covered in pulses if cycle >= wrong[0] - 400][:4]
            bench.problem(f"o_irq differs from the interrupt rule in {len(wrong)} cycles, first {wrong[:6]} "
                          f"(o_irq {seen[wrong[0]]}); pulses expected near there {near}")
        for accept, data in self.status_reads:
            if accept + 1 <= last and data & DMA_DONE != status[accept + 1]:
                bench.problem(f"IRQ_STATUS read accepted in cycle {accept} shows DMA_DONE {data & DMA_DONE}, "
                              f"expected {status[accept + 1]}")
        reasons = [reason for _, reason, _ in pulses]
        bench.dut._log.info(f"{len(self.responses)} write-back responses, {len(pulses)} completion pulses "
                            f"({', '.join(f'{r} {reasons.count(r)}' for r in ('count', 'time', 'flag'))}), "
                            f"{len(clears)} clears, {len(self.status_reads)} status reads")
        return pulses


async def clear_in(bench, target):
    """A W1C write of DMA_DONE with its later handshake in cycle `target`, timed by a write of 0 just before,
    which clears nothing. Needs the register bus to itself. Returns the cycle reached."""
    writes = bench.env.csr_writes
    called = bench.cycle()
    await bench.write("LH_GLOBAL_IRQ_STATUS", 0)
    lag = writes[-1].cycle - called
    wait = target - lag - bench.cycle()
    if wait < 0:
        return None
    await bench.wait_cycles(wait)
    await bench.write("LH_GLOBAL_IRQ_STATUS", DMA_DONE)
    return writes[-1].cycle


async def response_when(bench, watch, count, limit=3000):
    """The cycle of write-back response number `count`, once it has come."""
    for _ in range(limit // 10):
        if len(watch.responses) > count:
            return watch.responses[count][0]
        await bench.wait_cycles(10)
    bench.problem(f"test set-up: no write-back response {count}")
    return None


async def aimed_clears(bench, watch, clumps, irq_count, irq_time):
    """A lone completion whose time pulse meets a W1C clear performed in the pulse's own cycle, where the set
    wins, and another whose clear is performed one cycle earlier, so that o_irq drops for one cycle."""
    bench.harvesting = False
    await bench.wait_cycles(60)
    aimed = []
    for offset in (0, -1):
        count = len(watch.responses)
        await clumps.send(2)
        response = await response_when(bench, watch, count)
        if response is None:
            break
        future = done_pulses(watch.responses, irq_count, irq_time, response + 2 * irq_time)
        pulse = next(cycle for cycle, _, _ in future if cycle > response)
        reached = await clear_in(bench, pulse - 1 + offset)
        aimed.append((offset, pulse, reached))
        await bench.wait_cycles(irq_time)
    bench.harvesting = True
    bench.dut._log.info(f"W1C clears aimed at pulses (offset, pulse, write): {aimed}")
    for offset, pulse, reached in aimed:
        if reached != pulse - 1 + offset:
            bench.problem(f"test set-up: W1C write in cycle {reached}, aimed at {pulse - 1 + offset} for the pulse "
                          f"in cycle {pulse}")


async def aimed_responses(bench, watch, clumps, irq_count, irq_time):
    """A lone completion, and a second one whose write-back response the memory holds until the cycle in which
    the first one's timer fires: one pulse covers both. Then the same with the second response held until the
    pulse's own cycle, which pends anew."""
    aimed = []
    for shift in (0, 1):
        count = len(watch.responses)
        await clumps.send(2)
        first = await response_when(bench, watch, count)
        if first is None:
            return
        future = done_pulses(watch.responses, irq_count, irq_time, first + 2 * irq_time)
        fire = next(cycle for cycle, _, _ in future if cycle > first) - 1
        bench.mem.b_hold = lambda burst, cycle=fire + shift: cycle if burst.writeback else 0
        await clumps.send(2)
        second = await response_when(bench, watch, count + 1)
        bench.mem.b_hold = None
        aimed.append((shift, fire, second))
        await bench.wait_cycles(2 * irq_time + 100)
    bench.dut._log.info(f"write-back responses aimed at a timer (shift, firing cycle, response): {aimed}")
    for shift, fire, second in aimed:
        if second != fire + shift:
            bench.problem(f"test set-up: write-back response in cycle {second}, aimed at {fire + shift}")


async def start(dut, seed, irq_count, irq_time, log2=4, controls=None):
    bench = RecBench(dut, seed, write_latency=LATENCY, read_latency=LATENCY)
    await bench.start(300_000)
    watch = IrqWatch(bench)
    await bench.write("LH_DMA_IRQ_COUNT", irq_count)
    await bench.write("LH_DMA_IRQ_TIME", irq_time)
    await watch.enable()
    await bench.setup_ring(log2=log2, flush_time=FLUSH_TIME, buf_timeout=BUF_TIMEOUT, poll=20, controls=controls)
    return bench, watch, Clumps(bench)


@cocotb.test()
async def test_irq_count_and_time(dut):
    """IRQ_COUNT 4 with IRQ_TIME 500: lone completions pulse IRQ_TIME + 2 cycles after their response, runs of
    close completions pulse on every fourth, a partial count is flushed by time, and flagged descriptors pulse at
    once. The handler clears DMA_DONE after up to 150 cycles, so some pulses land on a bit still set, two clears
    are aimed at a pulse, and two write-back responses at the cycle a timer fires and the cycle after."""
    irq_count, irq_time = 4, 500
    bench, watch, clumps = await start(dut, SEED, irq_count, irq_time, controls={24: 1, 25: 1})
    handler = cocotb.start_soon(watch.handler(150))
    rng = bench.rng

    for _ in range(3):
        await clumps.send(rng.randint(1, 6), gap=irq_time + 300)
    handler.kill()
    await aimed_clears(bench, watch, clumps, irq_count, irq_time)
    handler = cocotb.start_soon(watch.handler(150))
    await aimed_responses(bench, watch, clumps, irq_count, irq_time)
    for _ in range(16):
        await clumps.send(rng.randint(2, 6), gap=rng.randrange(0, 30))
    for _ in range(2):
        await clumps.send(3, gap=rng.randrange(0, 30))
    await bench.wait_cycles(irq_time + 300)
    for _ in range(10):
        await clumps.send(rng.randint(2, 6), gap=rng.randrange(0, 200))
    await bench.wait_cycles(irq_time + 300)

    handler.kill()
    await conclude(bench, drain=False)
    pulses = watch.check(irq_count, irq_time)
    lone = [p for p in pulses if p[1] == "time" and p[2] == 1]
    partial = [p for p in pulses if p[1] == "time" and p[2] > 1]
    by_count = [p for p in pulses if p[1] == "count"]
    flagged = [p for p in pulses if p[1] == "flag"]
    if len(lone) < 3 or not partial or len(by_count) < 3 or not flagged:
        bench.problem(f"test set-up: {len(lone)} lone and {len(partial)} partial time pulses, {len(by_count)} "
                      f"count pulses, {len(flagged)} flag pulses")
    bench.finish()


@cocotb.test()
async def test_irq_time_off(dut):
    """IRQ_COUNT 3 with IRQ_TIME 0: only the count and the descriptor flag pulse, a partial count waits through
    long quiet stretches, and the count carries through a ring reset, whose write-backs count too."""
    irq_count = 3
    bench, watch, clumps = await start(dut, SEED + 1, irq_count, 0, controls={9: 1})
    handler = cocotb.start_soon(watch.handler(60))
    rng = bench.rng

    for _ in range(14):
        await clumps.send(rng.randint(1, 6), gap=rng.choice((0, 20, 1500)))
    await bench.wait_cycles(2000)
    reset_pulse = await ring_reset(bench, log2=4, flush_time=FLUSH_TIME, buf_timeout=BUF_TIMEOUT, poll=20)
    for _ in range(4):
        await clumps.send(rng.randint(1, 6), gap=rng.choice((0, 1500)))
    # end on a partial count
    for _ in range(irq_count):
        await bench.wait_cycles(300)
        if watch.pending_at(bench.cycle(), irq_count, 0):
            break
        await clumps.send(2)
    await bench.wait_cycles(3000)

    handler.kill()
    await conclude(bench, drain=False, allow_lost=True)
    pulses = watch.check(irq_count, 0)
    reasons = {reason for _, reason, _ in pulses}
    carried = watch.pending_at(reset_pulse, irq_count, 0)
    left = watch.pending_at(bench.cycle(), irq_count, 0)
    if reasons != {"count", "flag"} or not carried or not left:
        bench.problem(f"test set-up: pulses by {sorted(reasons)}, {carried} completions pending at the ring "
                      f"reset and {left} at the end")
    bench.finish()


# IRQ_COUNT written with its last handshake in cycle h reaches the record writer in h + 2
IRQ_COUNT_TO_UNIT = 2


@cocotb.test()
async def test_irq_count_lowered(dut):
    """IRQ_COUNT lowered below the pending count, to it, and to 0 (which acts as 1) with IRQ_TIME off and no
    completion after the write: each write pulses the interrupt one cycle after the record writer sees it."""
    irq_count = 8
    bench, watch, clumps = await start(dut, SEED + 2, irq_count, 0)
    handler = cocotb.start_soon(watch.handler(40))
    settings = [(0, irq_count)]
    lowered = []

    for pending, value in ((3, 2), (2, 2), (1, 0)):
        before = len(watch.responses)
        for _ in range(pending):
            await clumps.send(2, gap=300)
        if len(watch.responses) != before + pending:
            bench.problem(f"test set-up: {len(watch.responses) - before} write-back responses, {pending} wanted "
                          f"before IRQ_COUNT is lowered to {value}")
        await bench.write("LH_DMA_IRQ_COUNT", value)
        written = bench.env.csr_writes[-1].cycle
        settings.append((written + IRQ_COUNT_TO_UNIT, value))
        lowered.append((written, pending, value))
        await bench.wait_cycles(200)
        await bench.write("LH_DMA_IRQ_COUNT", irq_count)
        settings.append((bench.env.csr_writes[-1].cycle + IRQ_COUNT_TO_UNIT, irq_count))
        await bench.wait_cycles(100)

    handler.kill()
    await conclude(bench, drain=False)
    pulses = watch.check(settings, 0)
    for written, pending, value in lowered:
        want = (written + IRQ_COUNT_TO_UNIT + 1, "count", pending)
        if want not in pulses:
            near = [p for p in pulses if written - 50 <= p[0] <= written + 50]
            bench.problem(f"IRQ_COUNT lowered to {value} with {pending} pending, write in cycle {written}: the "
                          f"rule gives pulses {near}, expected {want}")
    bench.finish()
