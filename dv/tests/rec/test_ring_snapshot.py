"""A histogram snapshot in the very cycle in which the record ring fills, by construction.

One buffer is posted, so the ring runs dry under line-rate traffic on both feeds and the record writer starts to
drop matcher records. The first test finds the cycle of the first drop without a snapshot nearby. The sweep then
requests a snapshot of histogram 0 so that it is taken in each cycle from three before to three after that one,
each run from a hard reset with the same stimulus. In every run the snapshot cycle is read from the dump header's
snapshot time and the first drop from the first loss record's drop time, both mapped back to cycles through the time
model, and the first drop is checked again on the interrupt pin. The cover point counts the runs in which the two
cycles are equal and the last test asserts that it was hit. Every run then posts buffers, reads everything back and
checks that records delivered plus counted lost equal records produced and that no dump record was lost."""

import random

import cocotb
from cocotb.triggers import RisingEdge
from hist_snap import CSR_PULSE, SnapTimes
from rec_env import RecBench, _value, conclude

from lh_model import records as r
from lh_model.hist import DUMP_RECORDS
from lh_model.matcher import LINE_A, LINE_B
from lh_model.recwriter import MATCH_SOURCES

SEED = 61
LANES = range(16)
FRAMES = 20
SWEEP = range(-3, 4)
# cycles from reset to the traffic, fixed so that every run sees the same stimulus at the same cycles
TRAFFIC_AT = 600
# a drop in cycle d pulses evt_drop in d + 1, which raises the interrupt pin in d + 3
DROP_TO_IRQ = 3

state = {"drop": None, "latency": None, "runs": [], "hits": 0}


class TimeIndex:
    """The bus copy of every cycle from `first` on, so that a time read from a record names its cycle."""

    def __init__(self, env, first):
        self.env = env
        self.cycle_of = {}
        self.next = first
        env.cycle_hooks.append(self._on_cycle)

    def _on_cycle(self, edge):
        while self.next <= edge - 2:
            time, epoch = self.env.tod.bus(self.next)
            self.cycle_of[(time, epoch)] = self.next
            self.next += 1


def first_drop(bench, index):
    """Cycle of the first drop over both matcher sources, from the first loss record of each."""
    cycles = []
    for source in MATCH_SOURCES:
        for rec in bench.acc.by_source[source]:
            if rec.rtype == r.REC_LOSS:
                key = (rec["first_drop"], rec["hdr"]["epoch"])
                if key not in index.cycle_of:
                    bench.problem(f"source {source}: first drop time {rec['first_drop']} is no bus time of the run")
                else:
                    cycles.append(index.cycle_of[key])
                break
    return min(cycles) if cycles else None


async def run(dut, offset=None):
    """One run. Returns (start, snapshot cycle, first drop cycle)."""
    # A fixed decision delay, and a random stream of its own for the memory's ready pattern, keep the stimulus of
    # every run the same to the cycle: the shared stream is then drawn only for the lanes, in queue order.
    bench = RecBench(dut, SEED, write_latency=100, read_latency=100, handler_delay=(6, 6))
    bench.mem.rng = random.Random(SEED)
    await bench.start(200_000)
    start = bench.era_first_cycle
    snaps = SnapTimes(bench)
    index = TimeIndex(bench.env, start)
    await bench.write("LH_GLOBAL_IRQ_ENABLE", bench.csr.r.LH_IRQ_DMA_DROP_MASK)
    await bench.setup_ring(log2=4, post=1, buf_timeout=1500)
    bench.harvesting = False
    # the write latency of the register master, from the call to the later handshake, on an idle port
    call = bench.cycle()
    await bench.write("LH_GLOBAL_SCRATCH", 0x5A5A)
    latency = bench.env.csr_writes[-1].cycle - call
    if state["latency"] is None:
        state["latency"] = latency
    elif latency != state["latency"]:
        bench.problem(f"test set-up: register write latency {latency}, the first run had {state['latency']}")
    irq_rise = []

    def watch_irq(edge):
        if not irq_rise and _value(bench.env.dut.irq) == 1:
            irq_rise.append(edge - 1)

    bench.env.cycle_hooks.append(watch_irq)
    while bench.cycle() < start + TRAFFIC_AT:
        await RisingEdge(dut.clk)
    bench.line_rate()
    for feed in range(2):
        for k in range(FRAMES):
            bench.send(feed, LINE_A, range(0x3000 + 32 * k, 0x3000 + 32 * k + 32), lanes=LANES)
    await bench.wait_cycles(150)
    for feed in range(2):
        for k in range(FRAMES):
            bench.send(feed, LINE_B, range(0x3000 + 32 * k, 0x3000 + 32 * k + 32), lanes=LANES)
    target = None
    if offset is not None:
        # snap_req in cycle start + drop + offset: the write's later handshake two cycles before
        target = start + state["drop"] + offset
        handshake = target - CSR_PULSE
        while bench.cycle() < handshake - latency:
            await RisingEdge(dut.clk)
        await bench.write(bench.hist_reg(0, "CTRL"), 0x101)
        if snaps.requests[0][-1][0] != target:
            bench.problem(f"test set-up: snapshot request in cycle {snaps.requests[0][-1][0]}, wanted {target}")
    await bench.wait_traffic()
    await bench.wait_cycles(2_000)
    # software returns: buffers for everything that waited
    bench.harvesting = True
    await bench.harvest_once()
    out, counts = await conclude(bench, allow_lost=True, snapshot=True)
    drop = first_drop(bench, index)
    if drop is None:
        bench.problem(f"test set-up: no drop (counts {counts['drop']})")
    elif not irq_rise or irq_rise[0] != drop + DROP_TO_IRQ:
        bench.problem(f"first drop in cycle {drop} from the loss record, interrupt pin high from "
                      f"{irq_rise[:1]}, expected {drop + DROP_TO_IRQ}")
    problems, checked = snaps.check(0)
    for text in problems:
        bench.problem(text)
    snap = None
    if offset is not None:
        for cycle, seen, _ in checked:
            if cycle == target:
                snap = index.cycle_of.get((seen, snaps.bus_at[cycle][1]))
        if snap is None:
            bench.problem(f"no header checked for the request of cycle {target}")
    # accounting: matcher records delivered or counted lost, and every histogram record delivered
    for feed in range(2):
        if counts["drop"][feed] != bench.acc.reported[feed]:
            bench.problem(f"feed {feed}: cnt_drop {counts['drop'][feed]} != reported {bench.acc.reported[feed]}")
        hist = bench.acc.by_source[r.SRC_HIST0 + feed]
        requests = len(snaps.requests[feed])
        if len(hist) != requests * DUMP_RECORDS or counts["lost"][r.SRC_HIST0 + feed]:
            bench.problem(f"histogram {feed}: {len(hist)} records for {requests} snapshots, "
                          f"{counts['lost'][r.SRC_HIST0 + feed]} lost")
        bench.check_samples_in_dumps(feed, out[feed][0])
    dut._log.info(f"run with offset {offset}: first drop {None if drop is None else drop - start}, snapshot "
                  f"{None if snap is None else snap - start}, interrupt {irq_rise[:1]}, drops {counts['drop']}, "
                  f"lost {counts['lost']}, loss records {counts['CNT_LOSS_RECORDS']}")
    bench.finish()
    return start, snap, drop


@cocotb.test()
async def test_find_fill_cycle(dut):
    """The run without a snapshot near the fill: the first drop, relative to the reset."""
    start, _, drop = await run(dut)
    state["drop"] = drop - start
    dut._log.info(f"the ring fills and the first record is dropped {state['drop']} cycles after reset")


@cocotb.test()
@cocotb.parametrize(offset=list(SWEEP))
async def test_snapshot_around_fill(dut, offset):
    assert state["drop"] is not None, "the fill cycle was not found"
    start, snap, drop = await run(dut, offset)
    state["runs"].append((offset, None if snap is None else snap - drop))
    if snap is not None and snap == drop:
        state["hits"] += 1


@cocotb.test()
async def test_cover_snapshot_in_fill_cycle(dut):
    """Cover point: a snapshot taken in the cycle of the first drop."""
    dut._log.info(f"snapshot minus first drop, by requested offset: {state['runs']}, exact hits {state['hits']}")
    assert state["hits"] >= 1, f"no run took its snapshot in the fill cycle: {state['runs']}"
