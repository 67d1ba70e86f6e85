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
from sys_env import STEP_TO_BUS, StepRecBench, TimingWatch  # first: it puts the other benches on the path

from hist_snap import SnapTimes  # noqa: I001
from ptp_env import OWN_CLOCK, OWN_PORT_NUMBER, PtpBench, TxConfig
from rec_env import NS_PER_CYCLE, conclude, sample_of

from lh_model import records as r
from lh_model.matcher import LINE_A, LINE_B
from lh_model.ptp import EngineConfig
from lh_model.tod import Ts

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
    """Frames of 32 messages on all four ports at line rate, the trailing line of each feed (B unless `trailing`
    says otherwise) starting a few frames after the other."""

    def __init__(self, bench, skew=(100, 300), catch_up=False, trailing=(LINE_B, LINE_B)):
        self.bench = bench
        self.catch_up = catch_up
        self.trailing = trailing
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
                trails = line == self.trailing[feed]
                if trails and bench.cycle() < start + self.skew[feed]:
                    busy = True
                    continue
                partner = bench.port_of(feed, 1 - line)
                while len(bench.env.feeds[port].pending) < 3:
                    if not trails and self.stop:
                        break
                    if trails and self.stop and self.sent[port] >= self.sent[partner]:
                        break
                    k = self.sent[port]
                    first = self.base[feed] + 32 * k
                    bench.send(feed, line, [(first + i) % (1 << 32) for i in range(32)], lanes=LANES)
                    self.sent[port] += 1
                    busy = True
                # with catch_up, the trailing line goes on after the stop until it has sent every frame of the other
                if self.catch_up and trails and self.sent[port] < self.sent[partner]:
                    busy = True
            if self.stop and not busy:
                return
            await ClockCycles(bench.dut.clk, 40)


def decode_transmitted(ptp, tx_cfg, name):
    """Every frame taken from the timing transmit port, decoded by tshark as a Delay_Req of our port."""
    try:
        return ptp.gm.check_delay_reqs(name, tx_cfg.clock_id, tx_cfg.port_number, tx_cfg.domain)
    except AssertionError as error:
        ptp.error(f"tshark: {error}")
        return 0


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
    bench = StepRecBench(dut, 71, write_latency=MEM_LATENCY, read_latency=MEM_LATENCY)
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
    first_sync = bench.cycle() + 2
    ptp.gm.offset = 0
    ptp.gm.offset = int(setup["master_ns"] * 65536) - ptp.gm.master_time_at_cycle(first_sync)
    ptp.gm.start_syncs(first_cycle=first_sync)
    # The feeds start once the servo's first step (from the first measurement) is on the bus, so that the first
    # entries are installed in the slot of its mark. The step bench's model reads the mark and the elapsed count.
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
    decoded = decode_transmitted(ptp, tx_cfg, "system_lock")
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
        samples = [sample_of(rec, exp) for rec, exp in out[feed][1].pairs]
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
    extra = watch.errors + bench.elapsed.errors + ptp.errors
    messages = sum(len(o[2]) for o in out)
    line = (f"system: lock after {None if locked_at is None else locked_at + 1} intervals of 2^{LOG_INTERVAL} s "
            f"({setup['freq_ppb'] / 1000:+.0f} ppm), true offset after lock {min(offsets, default=0):.3f} to "
            f"{max(offsets, default=0):.3f} ns, {watch.meas_count} measurements ({watch.drops} dropped), servo "
            f"commands compared {watch.cmd_compared}, {len(watch.steps)} steps, {watch.bus_checked} bus cycles "
            f"checked, {env.checker.checked} stamps, {messages} messages in {reported} record slots, drops "
            f"{counts['drop']}, lost {counts['lost']}, {len(ptp.dreq_frames)} Delay_Reqs ({decoded} decoded by tshark), "
            f"{len(extra)} problems")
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


# Steps under traffic. Line B of feed 0 trails line A by about 40 us and line A of feed 1 trails line B by as
# much, so that pairs of both orders straddle every step. Both lines run on through the step for the lag, the
# age-out and a full scrubber round, and the trailing lines then catch up, so that every message has its partner.

JUMP_US = 400
STEP_SETTLE = 6  # Sync intervals after the first step before the feeds start
STEP_TRAFFIC = 4  # intervals of traffic before the jump
STEP_LAG = (13_000, 13_400)  # cycles by which the trailing line starts later, 39.0 to 40.2 us
TRAILING = (LINE_B, LINE_A)
# A threshold of 58 slots retires an entry once it has waited 59.4 us, well past the lag. The default 100 us
# would only lengthen the run.
STEP_AGE_OUT_NS = 60_000
# cycles from the cycle the bus shows a step to the end of the run-on: the lag (40.2 us), the age-out (up to
# 61.4 us with the slot) and a scrubber round at line rate, which the test measures
STEP_RUN_ON = 46_000
STEP_WAIT = 12  # intervals allowed for the servo to step after the jump
STEP_AFTER = 2  # intervals of the servo after the run-on, while the trailing lines catch up
SCRUB_ROUND = 4096
SLOT_CYCLES = 342  # cycles in one slot of 1.024 us, rounded up
REGISTER_FILL = 2_000  # cycles of traffic on all four ports before the first register command


def step_value(fields):
    sec, ns, subns = fields
    return (sec * 10**9 + ns) * 65536 + subns


async def read_pauses(bench):
    return [await bench.read(bench.match_reg(feed, "CNT_SCRUB_PAUSE")) for feed in range(2)]


def check_scrub_round(bench, msgs, shown, end, pauses):
    """A full scrubber round must fit after the lag and the age-out of the step shown in cycle `shown`, before the
    run-on ends in cycle `end`: the cycles without a lookup there, less every paused cycle since the step."""
    after = shown + (STEP_LAG[1] + STEP_AGE_OUT_NS // NS_PER_CYCLE) + 2 * SLOT_CYCLES
    rounds = []
    for feed in range(2):
        lookups = sum(1 for m in msgs[feed] if after <= m.lookup_cycle < end)
        paused = (pauses[1][feed] - pauses[0][feed]) % (1 << 32)
        visits = (end - after) - lookups - paused
        rounds.append(visits)
        if visits < SCRUB_ROUND:
            bench.problem(f"test set-up: feed {feed} has room for {visits} scrubber visits after the step shown in "
                          f"cycle {shown} has aged out ({lookups} lookups and {paused} paused cycles in cycles "
                          f"{after} to {end}), less than a round")
    return rounds


def check_every_partner_paired(bench, out):
    """Every message whose copy on the other line was accepted too is reported by a pair record."""
    unpaired = 0
    for feed in range(2):
        lines = [set(), set()]
        for m in out[feed][2]:
            lines[m.line].add(m.seq % (1 << 32))
        partnered = lines[0] & lines[1]
        paired = {rec["seq"] for rec in bench.delivered(feed) if rec.rtype == r.REC_PAIR}
        missing = sorted(partnered - paired)
        solo = [rec for rec in bench.delivered(feed) if rec.rtype == r.REC_SOLO]
        if missing or solo:
            bench.problem(f"feed {feed}: {len(missing)} of {len(partnered)} partnered sequences without a pair "
                          f"record (first {[hex(q) for q in missing[:6]]}), {len(solo)} one-sided records")
        unpaired += len(missing)
    return unpaired


def check_straddling(bench, out):
    """Pairs whose two messages carry different epochs: when A was pending its stamp is not exact and the skew is
    invalid, and when B was pending A's own stamp is kept with its seconds and the skew is invalid. Returns the
    count per (later epoch, A first)."""
    found = {}
    for feed in range(2):
        for rec, exp in out[feed][1].pairs:
            if rec.rtype != r.REC_PAIR:
                continue
            a, b = sorted(exp.messages, key=lambda m: m.line)
            if a.epoch == b.epoch:
                continue
            flags = rec["hdr"]["flags"]
            a_first = bool(flags >> r.RF_LINE_B & 1)
            valid = flags & (1 << r.RF_STAMP_VALID | 1 << r.RF_SKEW_VALID)
            key = (max(a.epoch, b.epoch), a_first)
            found[key] = found.get(key, 0) + 1
            if a_first and valid:
                bench.problem(f"feed {feed} seq {rec['seq']:#x}: A-first pair across a step with flags {flags:#06x}")
            if not a_first:
                stamp = rec["stamp_a"]
                if valid != 1 << r.RF_STAMP_VALID or (stamp.sec, stamp.ns, stamp.subns) != \
                        (a.stamp.sec, a.stamp.ns, a.stamp.subns):
                    bench.problem(f"feed {feed} seq {rec['seq']:#x}: B-first pair across a step with flags "
                                  f"{flags:#06x} and A's stamp {stamp}, A was stamped {a.stamp}")
    return found


def check_skew_samples(bench):
    """The skew histograms hold exactly the pair records with a valid skew."""
    for feed in range(2):
        valid = sum(1 for rec in bench.delivered(feed)
                    if rec.rtype == r.REC_PAIR and rec["hdr"]["flags"] >> r.RF_SKEW_VALID & 1)
        total = sum(dump["skew_total"] for dump in bench.hist_dumps(feed))
        if total != valid:
            bench.problem(f"histogram {feed}: {total} skew samples in the dumps, {valid} pair records with the "
                          f"skew valid")


def check_straddling_seen(bench, found, epochs):
    """Test set-up: pairs of both orders straddle each step or set that leads into `epochs`."""
    for epoch in epochs:
        for a_first in (True, False):
            if not found.get((epoch, a_first)):
                bench.problem(f"test set-up: no {'A' if a_first else 'B'}-first pair straddles the step into epoch "
                              f"{epoch}")


def open_flags(out):
    """Records whose stamp or skew validity the model leaves open."""
    return sum(1 for feed in range(2) for _, exp in out[feed][1].pairs if exp.sample[2] is None or
               getattr(exp, "free_flags", 0) or any(getattr(o, "free_flags", 0) for o in getattr(exp, "options", ())))


def check_records(bench, out, counts, snaps):
    """The checks that every step case makes on the records, after conclude."""
    for feed in range(2):
        samples = [sample_of(rec, exp) for rec, exp in out[feed][1].pairs]
        bench.check_hist(feed, samples)
        problems, _ = snaps.check(feed)
        for text in problems:
            bench.problem(text)
    check_skew_samples(bench)
    reported = check_one_record_per_message(bench)
    if any(counts["drop"]) or any(counts["lost"]) or counts["CNT_LOSS_RECORDS"]:
        bench.problem(f"records dropped {counts['drop']} or lost {counts['lost']}")
    unpaired = check_every_partner_paired(bench, out)
    retired = sum(len(follower.retired) for follower in bench.followers)
    if retired:
        bench.problem(f"the scrubber retired {retired} entries whose partners came within the lag")
    inexact = sum(1 for feed in range(2) for rec in bench.delivered(feed)
                  if not rec["hdr"]["flags"] >> r.RF_STAMP_VALID & 1)
    if not inexact:
        bench.problem("test set-up: no record with a stamp that is not exact")
    return reported, unpaired, inexact


async def servo_step_case(dut, direction):
    seed = int(cocotb.RANDOM_SEED or 1)
    bench = StepRecBench(dut, 72 + (direction < 0), write_latency=MEM_LATENCY, read_latency=MEM_LATENCY)
    interval = round(10**9 * 2.0**LOG_INTERVAL / 3)
    await bench.start((STEP_SETTLE + STEP_TRAFFIC + STEP_WAIT + STEP_AFTER + 40) * interval + STEP_RUN_ON)
    env = bench.env
    watch = TimingWatch(env)
    elapsed = bench.elapsed
    snaps = SnapTimes(bench)
    tx_cfg = TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER)
    engine_cfg = EngineConfig(learn=True, dreq_every=1, own_port=tx_cfg.own_port)
    freq_ppb = 3_000.0 if seed % 2 else -3_000.0
    gm_kwargs = dict(log_interval=LOG_INTERVAL, freq_ppb=freq_ppb, delay_ms=600 << 16, delay_sm=600 << 16,
                     two_step=True)
    ptp = PtpBench(env, gm_kwargs, engine_cfg, tx_cfg)
    ptp.gm.start()
    await ptp.program()
    await bench.setup_ring(log2=6, buf_len=4096, buf_timeout=4000, poll=60)
    await bench.set_age_out(STEP_AGE_OUT_NS)
    await bench.wait_cycles(3 * MEM_LATENCY)
    regs = bench.csr.r
    await bench.write("LH_SERVO_CTRL", regs.LH_SERVO_CTRL_ENABLE_MASK)
    first_sync = bench.cycle() + 2
    ptp.gm.offset = 0
    ptp.gm.offset = int((1_000 * 10**9 + 0.25) * 65536) - ptp.gm.master_time_at_cycle(first_sync)
    ptp.gm.start_syncs(first_cycle=first_sync)

    # the servo takes the master's time, then tracks it with the feeds running
    await bench.wait_cycles(STEP_SETTLE * interval)
    if not watch.steps:
        bench.problem("test set-up: the servo made no first step")
    traffic = Traffic(bench, skew=STEP_LAG, catch_up=True, trailing=TRAILING)
    await bench.wait_cycles(STEP_TRAFFIC * interval)

    # the jump, the servo's step after it, and both lines on through the lag, the age-out and a scrubber round
    before = len(watch.steps)
    jump_cycle = bench.cycle()
    ptp.gm.offset += direction * JUMP_US * 1_000 * 65536
    for _ in range(STEP_WAIT * interval // 100):
        await bench.wait_cycles(100)
        if len(watch.steps) > before:
            break
    else:
        bench.problem(f"no servo step within {STEP_WAIT} Sync intervals of the master's jump")
    shown = watch.steps[-1][0] + STEP_TO_BUS
    pauses = [await read_pauses(bench)]
    await bench.wait_cycles(max(0, shown + STEP_RUN_ON - bench.cycle()))
    pauses.append(await read_pauses(bench))
    run_on_end = bench.cycle()
    traffic.stop = True
    await bench.hist_snapshot()
    await bench.wait_cycles(STEP_AFTER * interval)
    steps = [(cycle, step_value(value)) for cycle, value in watch.steps if cycle > jump_cycle]
    big = [value for _, value in steps if direction * value > (JUMP_US // 2) * 1_000 * 65536]
    if not big:
        bench.problem(f"test set-up: no servo step of more than {JUMP_US // 2} us in the jump's direction "
                      f"(steps {[v / 65536 for _, v in steps]} ns)")

    ptp.gm.stop_syncs()
    await traffic.task
    await bench.wait_traffic(limit=400_000)
    await ptp.settle()
    ptp.check_probes()
    await ptp.check_parser("end: ")
    await ptp.check_engine("end: ")
    ptp.check_delay_reqs("system")
    for problem in ptp.gm.tx.protocol_errors:
        ptp.error(f"transmit stream: {problem}")
    decoded = decode_transmitted(ptp, tx_cfg, f"system_step_{'forward' if direction > 0 else 'backward'}")

    # every record against the model that follows the scrubber, then the invariants
    out, counts = await conclude(bench, snapshot=True)
    reported, unpaired, inexact = check_records(bench, out, counts, snaps)
    rounds = check_scrub_round(bench, [o[2] for o in out], shown, run_on_end, pauses)
    found = check_straddling(bench, out)
    check_straddling_seen(bench, found, [bench.bus_at(shown + 20)[1]])
    pending = watch.pending_commands()
    if any(seen or model for seen, model in pending.values()):
        bench.problem(f"servo commands left unmatched (seen, model): {pending}")
    extra = watch.errors + elapsed.errors + ptp.errors
    messages = sum(len(o[2]) for o in out)
    line = (f"system step {'forward' if direction > 0 else 'backward'}: steps {[round(v / 65536) for _, v in steps]} "
            f"ns, {watch.bus_checked} bus cycles checked, {elapsed.checked} elapsed counts checked, "
            f"{env.checker.checked} stamps, {messages} messages in {reported} record slots, {unpaired} partnered "
            f"messages unpaired, straddling pairs (epoch, A first) {found}, {inexact} records not exact, "
            f"{open_flags(out)} with the validity left open, scrubber visits possible after the age-out {rounds}, "
            f"servo commands compared {watch.cmd_compared}, {decoded} Delay_Reqs decoded by tshark, drops "
            f"{counts['drop']}, lost {counts['lost']}, {len(extra)} problems")
    dut._log.info(line)
    print(line)
    bench.finish(extra)


async def register_steps_case(dut):
    """A register phase step forward, one backward and an absolute set, one after another under the same traffic,
    each followed by the lag, the age-out and a scrubber round."""
    bench = StepRecBench(dut, 74, write_latency=MEM_LATENCY, read_latency=MEM_LATENCY)
    await bench.start(3 * STEP_RUN_ON + 200_000)
    env = bench.env
    watch = TimingWatch(env)
    elapsed = bench.elapsed
    snaps = SnapTimes(bench)
    await bench.setup_ring(log2=6, buf_len=4096, buf_timeout=4000, poll=60)
    await bench.set_age_out(STEP_AGE_OUT_NS)
    await bench.wait_cycles(3 * MEM_LATENCY)
    traffic = Traffic(bench, skew=STEP_LAG, catch_up=True, trailing=TRAILING)
    await bench.wait_cycles(STEP_LAG[1] + REGISTER_FILL)

    rng = bench.rng
    commands = [("step", ((JUMP_US * 1_000 + rng.randint(-5_000, 5_000)) << 16) + rng.randrange(1 << 16)),
                ("step", -((JUMP_US * 1_000 + rng.randint(-5_000, 5_000)) << 16) - rng.randrange(1 << 16)),
                ("set", Ts(1_767_225_600, 250_000_000 + rng.randint(0, 10**6), rng.randrange(1 << 16)))]
    windows = []
    for kind, value in commands:
        pauses = [await read_pauses(bench)]
        marks = len(elapsed.marks)
        if kind == "step":
            await env.step(value)
        else:
            await env.set_time(value)
        await bench.wait_cycles(20)
        if len(elapsed.marks) == marks:
            bench.problem(f"the mark did not move with the register {kind}")
        shown = elapsed.marks[-1][0]
        await bench.wait_cycles(max(0, shown + STEP_RUN_ON - bench.cycle()))
        pauses.append(await read_pauses(bench))
        windows.append((shown, bench.cycle(), pauses))
    traffic.stop = True
    await traffic.task
    await bench.wait_traffic(limit=400_000)

    out, counts = await conclude(bench, snapshot=True)
    reported, unpaired, inexact = check_records(bench, out, counts, snaps)
    msgs = [o[2] for o in out]
    rounds = [check_scrub_round(bench, msgs, shown, end, pauses) for shown, end, pauses in windows]
    found = check_straddling(bench, out)
    check_straddling_seen(bench, found, [bench.bus_at(shown + 20)[1] for shown, _, _ in windows])
    if env.tod.cnt_step != 2 or env.tod.cnt_set != 1:
        bench.problem(f"test set-up: {env.tod.cnt_step} steps and {env.tod.cnt_set} sets taken, 2 and 1 commanded")
    extra = watch.errors + elapsed.errors
    messages = sum(len(m) for m in msgs)
    shown_commands = [(kind, value if kind == "set" else round(value / 65536)) for kind, value in commands]
    line = (f"system register steps and set: {shown_commands}, {watch.bus_checked} bus cycles checked, "
            f"{elapsed.checked} elapsed counts checked, {env.checker.checked} stamps, {messages} messages in "
            f"{reported} record slots, {unpaired} partnered messages unpaired, straddling pairs (epoch, A first) "
            f"{found}, {inexact} records not exact, {open_flags(out)} with the validity left open, scrubber visits "
            f"possible after each age-out {rounds}, drops {counts['drop']}, lost {counts['lost']}, "
            f"{len(extra)} problems")
    dut._log.info(line)
    print(line)
    bench.finish(extra)
