"""The whole block: the servo locks to the grandmaster from a 50 ppm frequency error while all four feed ports carry
worst-case frames (32 messages each) at line rate and the memory answers after 1 us.

The Sync interval is 2^-16 s (5,086 cycles), the shortest the servo takes and the interval its reset gains were
tuned for, so that the lock fits in a simulation of a few minutes. Seed 1 starts the master 50 ppm fast, seed 2
50 ppm slow and at a calendar date, so that its first measurement is coarse; both start it 62 intervals before the end
of a second. The pulse per second runs with the lock gate, so that second boundary must pulse if the servo has
locked by then and must not otherwise. The path delays are equal. Every stamp is compared
with the stamp model, whose time model follows the addend writes and steps the servo actually commands; the time
bus is compared with that model in every cycle; every servo command is compared with the bit-exact servo model fed
with the measurements seen between the engine and the servo; every record is compared with the matcher model. The
feeds start right after the servo's first step, the one that brings the counter to the master's time, so the whole
frequency acquisition and the lock run under the traffic. The
three invariants are checked throughout: the bus never goes backward except where a commanded step shows on it,
each message gets exactly one stamp and is reported by at most one record, and the accounting identity holds with
no record dropped or lost."""

import cocotb
from cocotb.triggers import ClockCycles
from sys_env import TimingWatch  # first: it puts the other benches on the path

from hist_snap import SnapTimes  # noqa: I001
from ptp_env import OWN_CLOCK, OWN_PORT_NUMBER, PtpBench, TxConfig
from rec_env import RecBench, conclude

from lh_model import records as r
from lh_model.matcher import LINE_A, LINE_B
from lh_model.ptp import EngineConfig

MEM_LATENCY = 334  # cycles, 1.002 us
LOG_INTERVAL = -16
LOCK_LIMIT = 160  # Sync intervals allowed for the lock
AFTER_LOCK = 8  # intervals checked after the lock
SNAP_EVERY = 12  # intervals between register snapshots of both histograms
LOCK_WINDOW_NS = 30  # SERVO_LOCK_WINDOW reset value
LANES = range(16)


BOUNDARY_SYNC = 62  # the master's second ends about this many Sync intervals after the first Sync
PPS_WIDTH = 1_000
LOCK_LATENCY = 200  # an update, and with it the lock, finishes within 200 cycles of its measurement


def seed_setup(seed):
    """The master's frequency error and its time at the first Sync: 915 us before the end of a second, so that
    the pulse per second, gated by the lock, has one boundary to mark after the lock."""
    before_end = 10**9 - round(BOUNDARY_SYNC * 10**9 * 2.0**LOG_INTERVAL)
    if seed % 2:
        return dict(freq_ppb=50_000.0, master_ns=before_end + 0.25)
    # 1,767,225,600 s: a calendar date far beyond the slave's zero, so the first measurement is coarse
    return dict(freq_ppb=-50_000.0, master_ns=1_767_225_600 * 10**9 + before_end + 0.5)


class Traffic:
    """Frames of 32 messages on all four ports at line rate, line B of each feed trailing line A by a few frames."""

    def __init__(self, bench, skew=(100, 300)):
        self.bench = bench
        self.base = [0x1000_0000, 0xFFFF_0000]
        self.sent = [0] * 4
        self.stop = False
        self.skew = [bench.rng.randint(*skew) for _ in range(2)]
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        bench.line_rate()
        start = bench.cycle()
        ports = [(feed, line, bench.port_of(feed, line)) for feed in range(2) for line in (LINE_A, LINE_B)]
        while True:
            busy = False
            for feed, line, port in ports:
                if line == LINE_B and bench.cycle() < start + self.skew[feed]:
                    busy = True
                    continue
                partner = bench.port_of(feed, LINE_A)
                while len(bench.env.feeds[port].pending) < 3:
                    if line == LINE_A and self.stop:
                        break
                    if line == LINE_B and self.stop and self.sent[port] >= self.sent[partner]:
                        break
                    k = self.sent[port]
                    first = self.base[feed] + 32 * k
                    bench.send(feed, line, [(first + i) % (1 << 32) for i in range(32)], lanes=LANES)
                    self.sent[port] += 1
                    busy = True
            if self.stop and not busy:
                return
            await ClockCycles(bench.dut.clk, 40)


def check_one_record_per_message(bench):
    """No message of the traffic is reported by two records."""
    seen = {}
    for feed in range(2):
        for rec in bench.delivered(feed):
            if rec.rtype == r.REC_PAIR:
                keys = [(feed, rec["seq"], LINE_A), (feed, rec["seq"], LINE_B)]
            elif rec.rtype == r.REC_SOLO:
                line = LINE_B if rec["hdr"]["flags"] >> r.RF_LINE_B & 1 else LINE_A
                keys = [(feed, rec["seq"], line)]
            else:
                continue
            for key in keys:
                seen[key] = seen.get(key, 0) + 1
    twice = [key for key, count in seen.items() if count > 1]
    for key in twice[:10]:
        bench.problem(f"message {key} is reported by {seen[key]} records")
    return len(seen)


@cocotb.test()
async def test_servo_lock_under_line_rate(dut):
    setup = seed_setup(int(cocotb.RANDOM_SEED or 1))
    bench = RecBench(dut, 71, write_latency=MEM_LATENCY, read_latency=MEM_LATENCY)
    interval = round(10**9 * 2.0**LOG_INTERVAL / 3)
    await bench.start((LOCK_LIMIT + AFTER_LOCK + 30) * interval)
    env = bench.env
    watch = TimingWatch(env)
    snaps = SnapTimes(bench)
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER)
    engine_cfg = EngineConfig(learn=True, dreq_every=1, own_port=tx_cfg.own_port)
    # equal path delays, so that the true offset the servo can remove goes to zero
    gm_kwargs = dict(log_interval=LOG_INTERVAL, freq_ppb=setup["freq_ppb"], delay_ms=600 << 16, delay_sm=600 << 16,
                     two_step=True)
    ptp = PtpBench(env, gm_kwargs, engine_cfg, tx_cfg)
    ptp.gm.start()
    await ptp.program()
    regs = bench.csr.r
    await bench.write("LH_GLOBAL_IRQ_ENABLE", 0xFF00)
    await bench.write("LH_PPS_WIDTH", PPS_WIDTH)
    await bench.write("LH_PPS_CTRL", regs.LH_PPS_CTRL_ENABLE_MASK | regs.LH_PPS_CTRL_LOCK_GATE_MASK)
    await bench.setup_ring(log2=6, buf_len=4096, buf_timeout=4000, poll=60)
    await bench.wait_cycles(3 * MEM_LATENCY)
    # the servo takes the counter, then the grandmaster starts from its offset and frequency error
    await bench.write("LH_SERVO_CTRL", regs.LH_SERVO_CTRL_ENABLE_MASK)
    enabled_at = env.csr_writes[-1].cycle + 2
    watch.enable_servo(enabled_at)
    first_sync = bench.cycle() + 2
    ptp.gm.offset = 0
    ptp.gm.offset = int(setup["master_ns"] * 65536) - ptp.gm.master_time_at_cycle(first_sync)
    ptp.gm.start_syncs(first_cycle=first_sync)
    # The feeds start once the servo's first step (from the first measurement) is on the bus. A step ages every
    # pending matcher entry at once and the scrubber then retires each one when it next visits its slot, which the
    # record bench's matcher model does not follow, so no pairing straddles that step.
    for _ in range(interval // 10):
        await bench.wait_cycles(10)
        if watch.steps and bench.cycle() > watch.steps[0][0] + 20:
            break
    else:
        bench.problem("test set-up: no servo step within the first Sync interval")
    traffic = Traffic(bench)
    locked_at = None
    offsets = []
    for count in range(LOCK_LIMIT + AFTER_LOCK):
        await bench.wait_cycles(interval)
        status = await bench.read("LH_SERVO_STATUS")
        locked = bool(status & regs.LH_SERVO_STATUS_LOCKED_MASK)
        if count % 8 == 0:
            ptp.check_probes()
            dut._log.info(f"Sync interval {count}: servo status {status:#x}, {env.checker.checked} stamps checked, "
                          f"{len(watch.errors) + len(ptp.errors) + len(bench.problems)} problems so far")
        if count % SNAP_EVERY == SNAP_EVERY - 1:
            await bench.hist_snapshot()
        if locked_at is None and locked:
            locked_at = count
            dut._log.info(f"servo locked after {count + 1} Sync intervals, status {status:#x}")
        if locked_at is not None:
            cycle = bench.cycle()
            time, _ = env.tod.bus(cycle)
            offset = (time.units() - ptp.gm.master_time_at_cycle(cycle)) / 65536
            offsets.append(offset)
            if not locked:
                bench.problem(f"lock lost in interval {count} (status {status:#x})")
            if abs(offset) > LOCK_WINDOW_NS:
                bench.problem(f"true offset {offset:.3f} ns in interval {count}, beyond the lock window")
            if count >= max(locked_at + AFTER_LOCK, BOUNDARY_SYNC + 3):
                break
    if locked_at is None:
        bench.problem(f"no lock within {LOCK_LIMIT} Sync intervals")
    ptp.gm.stop_syncs()
    traffic.stop = True
    await traffic.task
    await bench.wait_traffic(limit=400_000)
    await ptp.settle()
    ptp.check_probes()
    await ptp.check_parser("end: ")
    await ptp.check_engine("end: ")
    ptp.check_delay_reqs("system")
    for problem in ptp.gm.tx.protocol_errors:
        ptp.error(f"transmit stream: {problem}")
    # servo registers against the model
    servo = watch.servo
    for name, reg in (("cnt_update", "LH_SERVO_CNT_UPDATE"), ("cnt_step", "LH_SERVO_CNT_STEP"),
                      ("cnt_freq_skip", "LH_SERVO_CNT_FREQ_SKIP"), ("cnt_drop_epoch", "LH_SERVO_CNT_DROP_EPOCH"),
                      ("cnt_outlier", "LH_SERVO_CNT_OUTLIER"), ("cnt_clamp", "LH_SERVO_CNT_CLAMP")):
        seen = await bench.read(reg)
        if seen != getattr(servo, name) & 0xFFFF_FFFF:
            bench.problem(f"{reg} reads {seen}, servo model {getattr(servo, name)}")
    irq = await bench.read("LH_GLOBAL_IRQ_STATUS")
    for bit in ("LH_IRQ_SERVO_STEP_MASK", "LH_IRQ_SERVO_LOCK_MASK"):
        if not irq & getattr(regs, bit):
            bench.problem(f"IRQ_STATUS {irq:#x} lacks {bit}")
    if _int_irq(dut) != 1:
        bench.problem("the interrupt pin is low with enabled status bits set")
    # records: everything read back and compared, then the invariants
    out, counts = await conclude(bench, snapshot=True)
    for feed in range(2):
        samples = [exp.sample for _, exp in out[feed][1].pairs]
        bench.check_hist(feed, samples)
        problems, _ = snaps.check(feed)
        for text in problems:
            bench.problem(text)
    reported = check_one_record_per_message(bench)
    if any(counts["drop"]) or any(counts["lost"]) or counts["CNT_LOSS_RECORDS"]:
        bench.problem(f"records dropped {counts['drop']} or lost {counts['lost']}")
    pending = watch.pending_commands()
    if any(seen or model for seen, model in pending.values()):
        bench.problem(f"servo commands left unmatched (seen, model): {pending}")
    extra = watch.errors + ptp.errors
    messages = sum(len(o[2]) for o in out)
    line = (f"system: lock after {None if locked_at is None else locked_at + 1} intervals of 2^{LOG_INTERVAL} s "
            f"({setup['freq_ppb'] / 1000:+.0f} ppm), true offset after lock {min(offsets, default=0):.3f} to "
            f"{max(offsets, default=0):.3f} ns, {watch.meas_count} measurements ({watch.drops} dropped), servo "
            f"commands compared {watch.cmd_compared}, {len(watch.steps)} steps, {watch.bus_checked} bus cycles "
            f"checked, {env.checker.checked} stamps, {messages} messages in {reported} record slots, drops "
            f"{counts['drop']}, lost {counts['lost']}, {len(ptp.dreq_frames)} Delay_Reqs, {len(extra)} problems")
    dut._log.info(line)
    print(line)
    if locked_at is not None and not watch.steps:
        bench.problem("test set-up: the servo made no step")
    check_pps(bench, watch, enabled_at)
    bench.finish(extra)


def check_pps(bench, watch, enabled_at):
    """With the lock gate on, a second boundary after the lock pulses in its first bus cycle (lead 0) and one
    before it does not; no pulse comes anywhere else."""
    marked = 0
    edges = [m for m in watch.second_edges if m > enabled_at]
    rises = dict(watch.pps_rises)
    for m in edges:
        lock = watch.lock_cycle
        # the decision for a boundary in m reads the lock of cycle m - 2
        if lock is not None and lock + LOCK_LATENCY < m - 2:
            if rises.get(m) != PPS_WIDTH:
                bench.problem(f"no pulse of {PPS_WIDTH} cycles at the second boundary in cycle {m} after the lock "
                              f"(servo model locked in {lock}), pulses {watch.pps_rises}")
            marked += 1
        elif lock is None or m - 2 < lock:
            if m in rises:
                bench.problem(f"pulse at the boundary in cycle {m} before the lock")
    for start, _ in watch.pps_rises:
        if start not in edges:
            bench.problem(f"pulse in cycle {start}, not at a second boundary")
    bench.dut._log.info(f"pulse per second: boundaries {edges}, pulses {watch.pps_rises}, lock {watch.lock_cycle}")
    if not edges:
        bench.problem("test set-up: no second boundary after the servo started")
    return marked


def _int_irq(dut):
    try:
        return int(dut.irq.value)
    except ValueError:
        return None
