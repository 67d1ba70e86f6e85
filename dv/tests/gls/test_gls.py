"""Gate-level tests of the synthesized block, started from X."""

import os
import re
import sys

import cocotb
from cocotb.triggers import ClockCycles

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "rec"))
sys.path.insert(0, os.path.join(HERE, "..", "ptp"))

from env import Env, TestbenchError  # noqa: E402
from ptp_env import PtpBench  # noqa: E402
from rec_env import RecBench, conclude  # noqa: E402
from test_engine import GM_DEFAULTS, syncs  # noqa: E402

from lh_model.matcher import LINE_A, LINE_B  # noqa: E402
from lh_model.ptp import EngineConfig  # noqa: E402
from lh_model.records import REC_PAIR  # noqa: E402

TOP_SOURCE = os.path.join(HERE, "..", "..", "..", "rtl", "top", "lh_tsu.sv")

# Every valid, ready, last, interrupt and pulse-per-second output of lh_tsu
CONTROL_OUTPUTS = (
    "o_feed_tag_valid", "o_tim_tx_tvalid", "o_tim_tx_tlast", "o_evt_ready", "o_stamp_valid",
    "o_axi_awvalid", "o_axi_wvalid", "o_axi_wlast", "o_axi_bready", "o_axi_arvalid", "o_axi_rready",
    "o_csr_awready", "o_csr_wready", "o_csr_bvalid", "o_csr_arready", "o_csr_rvalid",
    "o_pps", "o_irq",
)
CONTROL_NAME = re.compile(r"^o_\w*(valid|ready|last)$|^o_(pps|irq)$")

RESET_CYCLES = 8
IDLE_AFTER_RESET = 32
SEED = 1
LANES = range(16)
# Sync every 2^-19 s (636 cycles), Delay_Req delays of 0 to 511 cycles
LOG_INTERVAL = -19
SYNCS = 2
PROGRESS_CYCLES = 500


def declared_outputs():
    """Output port names of lh_tsu, read from its source."""
    with open(TOP_SOURCE) as handle:
        text = handle.read()
    header = text[text.index("module lh_tsu"):text.index(");")]
    return re.findall(r"output\s+logic\b[^,;]*?(o_\w+)\s*(?:,|$)", header, flags=re.M)


def unknown_bits(handle):
    text = str(handle.value)
    return text if any(bit not in "01" for bit in text) else None


class ControlWatch:
    """Samples the control outputs of the block at each clock edge outside reset and notes any X or Z.

    With ``strict`` every output must be known. Otherwise a last output is checked only while its valid is high,
    as AXI asks, and the other control outputs always.
    """

    QUALIFIERS = {"o_axi_wlast": "o_axi_wvalid", "o_tim_tx_tlast": "o_tim_tx_tvalid"}

    def __init__(self, env, strict=False):
        self.env = env
        self.strict = strict
        top = env.dut.dut
        self.ports = {name: getattr(top, name) for name in CONTROL_OUTPUTS}
        self.unknown = []
        self.samples = 0
        env.cycle_hooks.append(self._sample)

    def _sample(self, edge):
        cycle = edge - 1
        if edge % PROGRESS_CYCLES == 0:
            self.env.dut._log.info(f"cycle {edge}")
        if self.env.rst_low(cycle):
            return
        self.samples += 1
        for name, handle in self.ports.items():
            qualifier = None if self.strict else self.QUALIFIERS.get(name)
            if qualifier is not None and str(self.ports[qualifier].value) != "1":
                continue
            bits = unknown_bits(handle)
            if bits is not None and len(self.unknown) < 40:
                self.unknown.append(f"{name} is {bits} in cycle {cycle}")

    def check(self):
        if self.samples == 0:
            raise TestbenchError("no cycle outside reset was sampled")
        if self.unknown:
            raise TestbenchError(f"control outputs unknown out of reset: {' | '.join(self.unknown)}")


@cocotb.test()
async def test_reset_from_x(dut):
    """Every flop starts at X. After eight reset cycles each control output is known in every one of the next
    32 idle cycles, and the readies and valids are low in reset as the environment checks."""
    declared = {name for name in declared_outputs() if CONTROL_NAME.match(name)}
    if declared != set(CONTROL_OUTPUTS):
        raise TestbenchError(f"control outputs of lh_tsu {sorted(declared)}, the test checks {CONTROL_OUTPUTS}")
    env = Env(dut, seed=SEED)
    watch = ControlWatch(env, strict=True)
    await env.start()
    env.watchdog(RESET_CYCLES + IDLE_AFTER_RESET + 20)
    first = await env.reset(RESET_CYCLES)
    await ClockCycles(dut.clk, IDLE_AFTER_RESET + 1)
    dut._log.info(f"out of reset in cycle {first}, {watch.samples} cycles sampled")
    watch.check()
    env.finish()


@cocotb.test()
async def test_pairing(dut):
    """Both feeds at line rate, with line A ahead on feed 0 and line B ahead on feed 1. Every message is stamped,
    paired, and its record read back through the descriptor ring and compared with the model."""
    bench = RecBench(dut, SEED)
    watch = ControlWatch(bench.env)
    await bench.start(10_000)
    await bench.setup_ring(log2=3, flush_time=16, buf_timeout=100)
    bench.line_rate()
    seqs = [range(0x1000, 0x1020), range(0x7FFF_FFF0, 0x8000_0010)]
    bench.send(0, LINE_A, seqs[0], lanes=LANES)
    bench.send(1, LINE_B, seqs[1], lanes=LANES)
    await bench.wait_cycles(40)
    bench.send(0, LINE_B, seqs[0], lanes=LANES)
    bench.send(1, LINE_A, seqs[1], lanes=LANES)
    await bench.wait_traffic()
    out, _ = await conclude(bench, drain=False)
    for feed, (expected, result, _) in enumerate(out):
        pairs = sum(1 for record in expected if record.rtype == REC_PAIR)
        if pairs != len(seqs[feed]):
            bench.problem(f"feed {feed}: the model gives {pairs} pairs of {len(seqs[feed])} (test set-up)")
        if result.matched != len(expected):
            bench.problem(f"feed {feed}: {result.matched} of {len(expected)} records read back")
    watch.check()
    bench.finish()


class PortBench(PtpBench):
    """The PTP bench without its probes of nets inside the block, which the netlist no longer has. Requests are
    checked at the transmit port instead, and measurements through the last-measurement registers."""

    def __init__(self, env, *args, **kwargs):
        # The parent reads its probes from env.dut.dut while it is built, so it sees the harness through a view
        # whose block answers every probe with a handle that never reads 1.
        harness = env.dut
        env.dut = _ProbeFree(harness)
        try:
            super().__init__(env, *args, **kwargs)
        finally:
            env.dut = harness
        self.dut = harness
        self.watch = ControlWatch(env)

    def _sample_probes(self, cycle):
        pass

    def check_probes(self):
        limit = self.model_cycle
        predicted = [cycle for cycle in self.engine.requests if cycle <= limit]
        offered = [cycle for cycle in self.requests_seen if cycle <= limit]
        if predicted != offered:
            self.error(f"Delay_Req first beats 8 cycles after {offered}, model requests in {predicted}")
        self.engine.requests = [cycle for cycle in self.engine.requests if cycle > limit]
        self.requests_seen = [cycle for cycle in self.requests_seen if cycle > limit]
        self.expected_msgs = []

    async def finish(self, name, registers=True):
        await self.settle()
        self.check_probes()
        if registers:
            await self.check_parser("end: ")
            await self.check_engine("end: ")
            await self.check_last("end: ")
            await self.check_timing_rx("end: ")
        self.check_delay_reqs(name)
        for problem in self.gm.tx.protocol_errors:
            self.error(f"transmit stream: {problem}")
        summary = self.env.finish()
        self.watch.check()
        text = (f"{len(self.results)} frames, {len(self.engine.measurements)} measurements, "
                f"{len(self.dreq_frames)} Delay_Reqs decoded, {len(self.errors)} problems")
        self.dut._log.info(text)
        if self.errors:
            raise TestbenchError(f"{text}; first: " + " | ".join(self.errors[:12]))
        return summary, text


class _AbsentNet:
    value = "x"


class _ProbeFree:
    def __init__(self, harness):
        self._harness = harness

    def __getattr__(self, name):
        if name == "dut":
            return _ProbeFreeBlock()
        return getattr(self._harness, name)


class _ProbeFreeBlock:
    def __getattr__(self, name):
        return self if name.startswith("u_") else _AbsentNet()


@cocotb.test()
async def test_ptp_two_step(dut):
    """Two two-step Syncs over L2 with a Delay_Req after each, master 15 ppm fast. The last-measurement registers,
    the counters, every Delay_Req byte for byte and through tshark, and the cycle of every request."""
    engine_cfg = EngineConfig(learn=True, dreq_every=1)
    gm_kwargs = dict(GM_DEFAULTS, two_step=True, freq_ppb=15_000.0, log_interval=LOG_INTERVAL)
    bench = await PortBench.create(dut, 20_000, gm_kwargs=gm_kwargs, engine_cfg=engine_cfg)
    bench.align_master(12_345.5)
    await syncs(bench, SYNCS)
    counts = bench.engine.counts
    bench.expect(counts["MEAS"] == SYNCS and counts["DELAY_RESP"] >= SYNCS // 2, counts)
    bench.expect(any(m.sm_fresh for m in bench.engine.measurements), "no measurement carried a fresh delay")
    await bench.finish("gls_two_step")
