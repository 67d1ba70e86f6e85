"""Closed-loop bench at the top level: the grandmaster on the timing port, the block's own parser, engine,
transmitter and servo, and probes of the time bus and of the servo's measurement and update trace."""

import math
import os
import sys

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "top"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "ptp"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from env import bring_up  # noqa: E402
from probes import TOD_STS, ServoInputs, read_int  # noqa: E402
from lh_model.grandmaster import Grandmaster, clock_cycles, wire_time  # noqa: E402
from lh_model.servo import Meas, Servo, ServoCfg, ServoOrder, phase_correction_ns, wrap_signed  # noqa: E402
from lh_model.tod import ADDEND_NOMINAL, IVAL_PER_SEC  # noqa: E402
from ptp_env import ENG, ENG_CTRL_ENABLE, ENG_CTRL_LEARN, OWN_CLOCK, OWN_PORT_NUMBER, TxConfig  # noqa: E402

# cycles from a measurement to the servo's results
LATENCY_CYCLES = 160
SERVO_BASE = 0x0A00
SERVO = {name: SERVO_BASE + offset for name, offset in (
    ("CTRL", 0x00), ("KP_ACQ", 0x04), ("KI_ACQ", 0x08), ("KP_TRK", 0x0C), ("KI_TRK", 0x10), ("FILTER", 0x14),
    ("STEP_THRESH", 0x18), ("LOCK_WINDOW", 0x1C), ("LOCK_COUNT", 0x20), ("OUTLIER", 0x24),
    ("OUTLIER_FLOOR", 0x28), ("HOLDOVER_TIMEOUT", 0x2C), ("STATUS", 0x40), ("OFFSET_LO", 0x44),
    ("OFFSET_HI", 0x48), ("DELAY_LO", 0x4C), ("DELAY_HI", 0x50), ("CNT_UPDATE", 0x80), ("CNT_STEP", 0x9C))}

# 2026-01-01 00:00:00 UTC as TAI seconds
TAI_2026 = 1_767_225_600 + 37

# Packed layouts, most significant field first
MEAS_FIELDS = (("coarse", 1, False), ("ms", 64, True), ("sm", 64, True), ("sm_fresh", 1, False),
               ("seq_id", 16, False), ("sm_seq_id", 16, False), ("log_interval", 8, True), ("epoch", 4, False),
               ("coarse_sec", 48, True), ("coarse_ns", 32, False), ("coarse_subns", 16, False))
BUS_FIELDS = (("sec", 48, False), ("ns", 32, False), ("subns", 16, False), ("epoch", 4, False),
              ("sec_edge", 1, False), ("stepped", 1, False))
UPD_FIELDS = (("upd_valid", 1, False), ("upd_offset", 64, True), ("upd_freq", 64, True))


def unpack(value, layout):
    total = sum(width for _, width, _ in layout)
    out = {}
    for name, width, signed in layout:
        total -= width
        field = (value >> total) & ((1 << width) - 1)
        out[name] = wrap_signed(field, width) if signed else field
    return out


class SyncBench:
    """The block in closed loop with the grandmaster. The true offset in cycle c is the bus time of cycle c as
    the receive stamper uses it (the bus of cycle c - 1, the time it gives an SFD at the start of cycle c) minus
    the grandmaster's time at the start of cycle c."""

    def __init__(self, env, gm, cfg):
        self.env = env
        self.dut = env.dut
        self.gm = gm
        self.cfg = cfg
        self.top = env.dut.dut
        self.samples = []  # (cycle, true offset in 2^-16 ns)
        self.updates = []  # (measurement cycle, Meas, exact result, real result, rtl trace)
        self.errors = []
        self.fixed = Servo(cfg, ADDEND_NOMINAL)
        self.real = Servo(cfg, ADDEND_NOMINAL, exact=False)
        self.order = ServoOrder([self.fixed, self.real])
        self.inputs = ServoInputs(env)
        self.freq_prev = None

    @classmethod
    async def create(cls, dut, watchdog, cfg=None, **gm_kwargs):
        env = await bring_up(dut, watchdog)
        gm = Grandmaster(dut, seed=env.seed, **gm_kwargs)
        gm.tx.in_reset = env.rst_low
        bench = cls(env, gm, cfg or ServoCfg())
        gm.start()
        await bench.program()
        return bench

    async def write(self, addr, value):
        await self.env.csr.write(addr, value)

    async def read(self, addr):
        return await self.env.csr.read(addr)

    async def program(self):
        """Transmitter and engine at their defaults with our port identity, the servo's settings, then both
        enabled."""
        for addr, value in TxConfig(clock_id=OWN_CLOCK, port_number=OWN_PORT_NUMBER).writes():
            await self.write(addr, value)
        cfg = self.cfg
        for name, value in (("KP_ACQ", cfg.kp_acq), ("KI_ACQ", cfg.ki_acq), ("KP_TRK", cfg.kp_trk),
                            ("KI_TRK", cfg.ki_trk), ("FILTER", cfg.delay_shift | cfg.favg_shift << 8),
                            ("STEP_THRESH", cfg.step_thresh), ("LOCK_WINDOW", cfg.lock_window),
                            ("LOCK_COUNT", cfg.lock_count), ("OUTLIER", cfg.outlier_mult | cfg.outlier_max << 8),
                            ("OUTLIER_FLOOR", cfg.outlier_floor), ("HOLDOVER_TIMEOUT", cfg.holdover_timeout)):
            await self.write(SERVO[name], value)
        await self.write(SERVO["CTRL"], 1)
        await self.write(ENG["CTRL"], ENG_CTRL_ENABLE | ENG_CTRL_LEARN)
        await ClockCycles(self.dut.clk, 20)

    # Probes
    def bus(self):
        return unpack(int(self.top.tod_bus.value), BUS_FIELDS)

    def true_offset(self):
        """Called right after a rising edge: the values read belong to the cycle before it."""
        edge = self.env.cycle()
        bus = self.bus()
        units = bus["sec"] * IVAL_PER_SEC + (bus["ns"] << 16) + bus["subns"]
        return units - self.gm.master_time(wire_time(edge, 0, self.gm.byte_time))

    def start_probes(self, every):
        cocotb.start_soon(self._sampler(every))
        self.follow_servo()

    def follow_servo(self):
        """Start the servo models' per-cycle hook, once."""
        if self._on_cycle not in self.env.cycle_hooks:
            self.env.cycle_hooks.append(self._on_cycle)

    async def _sampler(self, every):
        while True:
            await clock_cycles(self.dut.clk, every)
            self.samples.append((self.env.cycle(), self.true_offset()))

    def _on_cycle(self, edge):
        """Both servo models follow the servo's inputs of every cycle in the servo's order: its enable and restart,
        ``stepped`` on the bus, the counter's answers to a servo step, and each measurement with the bus epoch of
        its cycle. The servo's update trace is read after the commit cycle of each accepted measurement."""
        env = self.env
        cycle = edge - 1
        order = self.order
        if env.rst_low(cycle):
            order.reset()
            self.inputs.reset(cycle)
            return
        top = self.top
        enable = self.inputs.enable(cycle)
        restart = cycle in self.inputs.restarts
        bus = unpack(int(top.tod_bus.value), BUS_FIELDS)
        taken = refused = False
        addend = ADDEND_NOMINAL
        if order.step_wait or restart or (enable and not order.enable):
            sts = read_int(top.tod_sts)
            if sts is not None:
                flags = TOD_STS.decode(sts, ("evt_servo_taken", "evt_servo_refused", "addend"))
                taken, refused = bool(flags["evt_servo_taken"]), bool(flags["evt_servo_refused"])
                addend = flags["addend"]
        order.cycle(cycle, enable, restart, bool(bus["stepped"]), taken, refused, addend)
        self.on_servo_cycle(cycle, bus)
        if read_int(top.meas_valid) != 1:
            return
        meas = Meas(**unpack(int(top.meas.value), MEAS_FIELDS))
        results = order.measure(cycle, meas, bus["epoch"])
        if results is not None:
            cocotb.start_soon(self._trace(cycle, meas, *results))

    def on_servo_cycle(self, cycle, bus):
        """Called in every cycle out of reset, after the servo models took the cycle's events and before its
        measurement, with the bus of that cycle."""

    async def _trace(self, cycle, meas, fixed, real):
        # right after the edge that ends the commit cycle
        await clock_cycles(self.dut.clk, LATENCY_CYCLES)
        seen = unpack(int(self.top.u_servo.o_sts.value) & ((1 << 129) - 1), UPD_FIELDS)
        if fixed.drop:
            return
        thrown = any(flight.cycle == cycle for flight in self.order.discarded + self.order.abandoned)
        want = None if thrown else fixed.upd
        rtl = (seen["upd_offset"], seen["upd_freq"]) if seen["upd_valid"] else None
        if rtl != want:
            self.errors.append(f"measurement in cycle {cycle}: servo trace {rtl}, bit-exact model {want}")
        if not thrown:
            self.updates.append((cycle, meas, fixed, real, rtl))

    # Figures
    def offsets_from(self, first_cycle):
        return [value / 65536 for cycle, value in self.samples if cycle >= first_cycle]

    def target4(self):
        """Largest difference of the offset estimate and of the phase correction between the fixed-point and the
        real-number servo over every rate update, in ns."""
        worst_offset = worst_phase = 0.0
        previous = None
        count = 0
        for cycle, meas, fixed, real, _ in self.updates:
            if fixed.upd is None or real.upd is None:
                if fixed.upd is not None or real.upd is not None:
                    self.errors.append(f"cycle {cycle}: only one servo made a rate update")
                previous = None
                continue
            count += 1
            worst_offset = max(worst_offset, abs(fixed.upd[0] - real.upd[0]) / 65536)
            if previous is not None:
                fixed_phase = phase_correction_ns(previous[0], fixed.upd[1], meas.log_interval)
                real_phase = phase_correction_ns(previous[1], real.upd[1], meas.log_interval)
                worst_phase = max(worst_phase, abs(fixed_phase - real_phase))
            previous = (fixed.upd[1], real.upd[1])
        return count, worst_offset, worst_phase


def rms(values):
    return math.sqrt(sum(v * v for v in values) / len(values))


# The Sync interval is shortened for simulation to 2^-16 s (15.26 us, 5,086 cycles), the shortest the servo
# supports, so that a run of a few hundred intervals fits in minutes.
LOG_INTERVAL = -16
INTERVAL_CYCLES = round(1e9 * 2.0**LOG_INTERVAL / 3)
DELAY_NS = 400
# the true offset is sampled this many times per Sync interval
SAMPLES_PER_INTERVAL = 8
TARGET2_NS = 2.0
TARGET3_RMS_NS = 1.5
TARGET4_NS = 0.25
# Syncs of a target 2 run, and the first steady-state interval and updates of a target 3 run
TARGET2_SYNCS = 196
TARGET3_STEADY_FROM = 128
TARGET3_UPDATES = 260


def gm_settings(freq_ppb, variation_ns=0):
    """A grandmaster at a 2026 date (the counter starts at zero, so the first measurement is coarse), two-step,
    with a uniform variation of +-variation_ns per direction around the path delay."""
    units = 1 << 16
    return dict(freq_ppb=freq_ppb, offset=TAI_2026 * IVAL_PER_SEC + 250_000_000 * units,
                delay_ms=(DELAY_NS - variation_ns) * units, delay_sm=(DELAY_NS - variation_ns) * units,
                var_ms=2 * variation_ns * units, var_sm=2 * variation_ns * units, log_interval=LOG_INTERVAL,
                two_step=True)


async def closed_loop(dut, syncs, total_syncs=None, bench_class=SyncBench, **gm):
    """Bring the block up with the grandmaster, run `syncs` Syncs and return. The cycle watchdog allows
    `total_syncs` intervals (default `syncs`) plus some margin for the whole test."""
    watchdog = ((total_syncs or syncs) + 40) * INTERVAL_CYCLES
    bench = await bench_class.create(dut, watchdog, **gm)
    bench.start_probes(INTERVAL_CYCLES // SAMPLES_PER_INTERVAL)
    first = bench.env.cycle() + 4
    bench.gm.start_syncs(count=syncs, first_cycle=first)
    await clock_cycles(dut.clk, syncs * INTERVAL_CYCLES + 400)
    return bench, first


def check_target4(bench, label):
    count, worst_offset, worst_phase = bench.target4()
    print(f"FIGURE target 4 {label}: {count} rate updates, fixed against real-number servo: offset estimate "
          f"within {worst_offset:.4f} ns, phase correction within {worst_phase:.4f} ns (limit {TARGET4_NS} ns)")
    assert count > 0, "no rate update"
    assert worst_offset < TARGET4_NS and worst_phase < TARGET4_NS


def check_delay_reqs(bench, name):
    count = bench.gm.check_delay_reqs(name, OWN_CLOCK, OWN_PORT_NUMBER)
    print(f"{count} Delay_Reqs decoded by tshark into {name}.pcap")


def check_trace(bench):
    assert not bench.errors, f"{len(bench.errors)} errors; first: {bench.errors[:5]}"
    assert bench.updates, "no measurement reached the servo"


async def target2(dut, freq_ppb, label, name):
    bench, first = await closed_loop(dut, TARGET2_SYNCS, **gm_settings(freq_ppb))
    await check_target2(bench, first, label)
    check_delay_reqs(bench, name)
    bench.env.finish()


async def check_target2(bench, first, label):
    """Target 2 (and target 4) of a run started at `first`, with the figures printed."""
    tail = bench.offsets_from(first + 64 * INTERVAL_CYCLES)
    worst = max(abs(value) for value in tail)
    intervals = len(tail) // SAMPLES_PER_INTERVAL
    print(f"FIGURE target 2 {label}: max |true offset| {worst:.3f} ns from Sync interval 64 through {intervals} "
          f"intervals at 2^{LOG_INTERVAL} s (limit {TARGET2_NS} ns)")
    check_target4(bench, label)
    check_trace(bench)
    status = await bench.read(SERVO["STATUS"])
    assert status & 0x10, f"not locked, status {status:#x}"
    assert intervals >= 128
    assert worst < TARGET2_NS, f"max |true offset| {worst:.3f} ns"


def check_target3(bench, first, label, steady_from=TARGET3_STEADY_FROM):
    """Target 3 (and target 4) of a run started at `first`: the RMS of the true offset from Sync interval
    `steady_from` on, with the figures printed."""
    start = first + steady_from * INTERVAL_CYCLES
    tail = bench.offsets_from(start)
    value = rms(tail)
    steady = sum(1 for cycle, *_ in bench.updates if cycle >= start)
    print(f"FIGURE target 3{label}: RMS true offset {value:.3f} ns over {steady} steady-state updates, max "
          f"{max(abs(v) for v in tail):.3f} ns, +-8 ns per direction at 2^{LOG_INTERVAL} s (limit {TARGET3_RMS_NS} ns)")
    check_target4(bench, "+-8 ns variation" + label)
    check_trace(bench)
    assert steady >= 256
    assert value < TARGET3_RMS_NS, f"RMS {value:.3f} ns"


