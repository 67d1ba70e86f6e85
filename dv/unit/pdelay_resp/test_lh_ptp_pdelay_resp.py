"""Tests of lh_ptp_pdelay_resp against the reference of its rules, with a transmitter stand-in."""

import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from pdelay_resp_model import (ANSWER_LAYOUT, COUNTERS, DONE_LAYOUT, MASK64, MSG_LAYOUT, PDELAY_REQ, TX_PDELAY_FUP,
                               TX_PDELAY_REQ, TX_PDELAY_RESP, Responder, pack, signed64, unpack)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
NS_PER_SEC = 1_000_000_000

DOMAIN = 24
OWN = 0x00AA_BBFF_FECC_DDEE_0001
PEER = 0x0011_22FF_FE33_4455_0002

# Cycles from a taken request, or the end of the answer before it, to the Pdelay_Resp request, and from the
# report of t3 to the Follow_Up request
RESP_LATENCY = 2
FUP_LATENCY = 3


class Transmitter:
    """Stand-in for the transmitter: one frame at a time, Follow_Up first, then our own request, then Pdelay_Resp,
    and one report per frame."""

    def __init__(self, rng):
        self.rng = rng
        self.frame = None
        self.take_delay = (0, 0)
        self.report_delay = (3, 12)
        self.resp_ok = 1.0
        self.fup_ok = 1.0
        self.step = 0.0
        self.own_rate = 0.0
        self.own_pending = False
        # Pdelay_Resp requests are left waiting while set
        self.hold_off = False
        self.waited = 0
        self.wait = 0
        self.seen_resp = 0
        self.seen_fup = 0
        # Egress time of the next Pdelay_Resp, given by a test, else drawn after t2
        self.next_t3 = []
        self.next_epoch = []
        self.next_ok = []

    def drop(self):
        self.frame = None
        self.own_pending = False
        self.waited = 0

    def ready_after_wait(self, held=False):
        """Counts a cycle with a request in view, and says whether the request is taken in it."""
        if self.waited == 0:
            self.wait = self.draw(self.take_delay)
        self.waited += 1
        if self.waited > self.wait and not held:
            self.waited = 0
            return True
        return False

    def draw(self, bounds):
        low, high = bounds
        return self.rng.randint(low, high)


class Env:
    """Outputs are read at the falling edge, checked against the reference, and the next cycle's inputs driven."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.model = Responder(DOMAIN, OWN)
        self.tx = Transmitter(rng)
        self.counts = Counter()
        self.resp_due_for = 0
        self.fup_due_for = 0
        self.max_waiting = 0
        self.last_out = {}
        self.reports_after_clear = 0
        self.in_reset = False

    def drive_idle(self):
        dut = self.dut
        dut.clear.value = 0
        dut.domain.value = DOMAIN
        dut.own_port.value = OWN
        dut.req_valid.value = 0
        dut.req_flat.value = 0
        dut.resp_ready.value = 0
        dut.fup_ready.value = 0
        dut.done_valid.value = 0
        dut.done_flat.value = 0

    def read(self):
        dut = self.dut
        outputs = {
            "resp_valid": int(dut.resp_valid.value),
            "fup_valid": int(dut.fup_valid.value),
            "resp": unpack(ANSWER_LAYOUT, int(dut.resp_flat.value)),
            "fup": unpack(ANSWER_LAYOUT, int(dut.fup_flat.value)),
            "waiting": int(dut.waiting.value),
        }
        if not self.in_reset:
            for name in COUNTERS:
                self.counts[name] += int(getattr(dut, "cnt_" + name.lower()).value)
            assert int(dut.cnt_foreign.value) == 0, f"cycle {self.cycle}: pulse of a counter not the responder's"
        return outputs

    def check(self, out):
        model = self.model
        cycle = self.cycle
        assert out["waiting"] == model.waiting, f"cycle {cycle}: waiting {out['waiting']}, expected {model.waiting}"
        self.max_waiting = max(self.max_waiting, out["waiting"])
        assert not (out["resp_valid"] and out["fup_valid"]), f"cycle {cycle}: both requests at once"
        if out["resp_valid"]:
            assert model.resp_due(), f"cycle {cycle}: Pdelay_Resp asked for in phase {model.phase}"
            assert out["resp"] == model.expected_resp(), f"cycle {cycle}: Pdelay_Resp fields {out['resp']}"
        if out["fup_valid"]:
            assert model.fup_due(), f"cycle {cycle}: Follow_Up asked for in phase {model.phase}"
            assert out["fup"] == model.expected_fup(), f"cycle {cycle}: Follow_Up fields {out['fup']}"
        # A request is asked for exactly its latency after it became due
        if out["resp_valid"] and not self.last_out.get("resp_valid"):
            assert self.resp_due_for == RESP_LATENCY - 1, \
                f"cycle {cycle}: Pdelay_Resp asked for {self.resp_due_for + 1} cycles after it was due"
        if out["fup_valid"] and not self.last_out.get("fup_valid"):
            assert self.fup_due_for == FUP_LATENCY - 1, \
                f"cycle {cycle}: Follow_Up asked for {self.fup_due_for + 1} cycles after it was due"
        self.resp_due_for = self.resp_due_for + 1 if model.resp_due() and not out["resp_valid"] else 0
        self.fup_due_for = self.fup_due_for + 1 if model.fup_due() and not out["fup_valid"] else 0
        assert self.resp_due_for < RESP_LATENCY, f"cycle {cycle}: no Pdelay_Resp asked for a due request"
        assert self.fup_due_for < FUP_LATENCY, f"cycle {cycle}: no Follow_Up asked for after an ok report"
        self.last_out = out

    def transmitter(self, out):
        """Decides this cycle's take and report. Returns (resp_ready, fup_ready, done)."""
        tx = self.tx
        if tx.frame is not None:
            frame = tx.frame
            if self.cycle >= frame["report_at"]:
                tx.frame = None
                return 0, 0, frame["done"]
            return 0, 0, None
        if out["fup_valid"]:
            if tx.ready_after_wait():
                self.hold(TX_PDELAY_FUP, out["fup"])
                tx.seen_fup += 1
                return 0, 1, None
            return 0, 0, None
        if not tx.own_pending and tx.own_rate and self.rng.random() < tx.own_rate:
            tx.own_pending = True
        if tx.own_pending:
            tx.own_pending = False
            self.hold(TX_PDELAY_REQ, {"seq_id": self.rng.getrandbits(16)})
            return 0, 0, None
        if out["resp_valid"]:
            if tx.ready_after_wait(tx.hold_off):
                self.hold(TX_PDELAY_RESP, out["resp"])
                tx.seen_resp += 1
                return 1, 0, None
            return 0, 0, None
        tx.waited = 0
        return 0, 0, None

    def hold(self, kind, answer):
        tx = self.tx
        rng = self.rng
        if kind == TX_PDELAY_RESP:
            ok = tx.next_ok.pop(0) if tx.next_ok else rng.random() < tx.resp_ok
            if tx.next_t3:
                egress = tx.next_t3.pop(0)
            else:
                base = (answer["body_sec"] * NS_PER_SEC + answer["body_ns"]) + rng.randint(100, 5000)
                egress = (base // NS_PER_SEC, base % NS_PER_SEC, rng.getrandbits(16))
            head_epoch = self.model.queue[0]["epoch"] if self.model.queue else 0
            if tx.next_epoch:
                epoch = tx.next_epoch.pop(0)
            elif rng.random() < tx.step:
                epoch = (head_epoch + rng.randint(1, 15)) % 16
            else:
                epoch = head_epoch
        else:
            ok = rng.random() < (tx.fup_ok if kind == TX_PDELAY_FUP else 0.9)
            egress = (rng.getrandbits(32), rng.randrange(NS_PER_SEC), rng.getrandbits(16))
            epoch = rng.getrandbits(4)
        done = {"kind": kind, "seq_id": answer["seq_id"], "sec": egress[0], "ns": egress[1], "subns": egress[2],
                "epoch": epoch, "ok": int(ok)}
        tx.frame = {"done": done, "report_at": self.cycle + tx.draw(tx.report_delay)}

    async def tick(self, msg=None, clear=False):
        """One cycle: read and check the outputs, drive the inputs, and apply them to the reference."""
        dut = self.dut
        model = self.model
        out = self.read()
        self.check(out)
        resp_ready, fup_ready, done = self.transmitter(out)

        dut.clear.value = int(clear)
        dut.req_valid.value = int(msg is not None)
        dut.req_flat.value = pack(MSG_LAYOUT, msg) if msg is not None else 0
        dut.resp_ready.value = resp_ready
        dut.fup_ready.value = fup_ready
        dut.done_valid.value = int(done is not None)
        dut.done_flat.value = pack(DONE_LAYOUT, done) if done is not None else 0

        # Reference: a clear voids the cycle, a descriptor is judged before any finish of the same cycle
        if clear:
            if done is not None and done["kind"] in (TX_PDELAY_RESP, TX_PDELAY_FUP):
                self.reports_after_clear += 1
            model.clear()
        else:
            outcome = model.descriptor(msg) if msg is not None else None
            if resp_ready:
                model.resp_taken(out["resp"], self.cycle)
            if fup_ready:
                model.fup_taken(out["fup"], self.cycle)
            if done is not None:
                before = model.ignored_reports
                model.report(done["kind"], done["ok"], (done["sec"], done["ns"], done["subns"]), done["epoch"])
                self.reports_after_clear += model.ignored_reports - before
            if outcome == "RQ_ANSWER":
                model.keep(msg)

        await FallingEdge(dut.clk)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def hard_reset(self, cycles=3, msg=None):
        """Reset for some cycles; msg goes in the first cycle after it."""
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        self.drive_idle()
        self.tx.drop()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        self.in_reset = False
        self.model.reset()
        self.counts = Counter()
        self.resp_due_for = 0
        self.fup_due_for = 0
        self.last_out = {}
        await self.tick(msg)

    async def drain(self, limit=4000):
        """Runs until nothing waits and the transmitter holds nothing."""
        for _ in range(limit):
            if not self.model.queue and self.tx.frame is None:
                break
            await self.tick()
        assert not self.model.queue, f"cycle {self.cycle}: requests still waiting after {limit} cycles"
        await self.idle(3)

    def check_counts(self):
        expected = {name: self.model.counts[name] for name in COUNTERS}
        seen = {name: self.counts[name] for name in COUNTERS}
        assert seen == expected, f"cycle {self.cycle}: counters {seen}, expected {expected}"


def request(rng, **fields):
    sec = rng.randrange(1, 1 << 40)
    values = {"msg_type": PDELAY_REQ, "version": 2, "msg_len": 54, "domain": DOMAIN, "flags": 0,
              "correction": rng.getrandbits(64), "src_port": PEER, "seq_id": rng.getrandbits(16),
              "log_interval": 0x7F, "sof_sec": sec, "sof_ns": rng.randrange(NS_PER_SEC),
              "sof_subns": rng.getrandbits(16), "sof_epoch": rng.getrandbits(4), "sof_ok": 1}
    values.update(fields)
    return values


async def start(dut, salt):
    rng = random.Random(SEED * 1000 + salt)
    env = Env(dut, rng)
    dut.rst_n.value = 0
    env.drive_idle()
    await FallingEdge(dut.clk)
    await env.hard_reset(4)
    return env


def sva_counts(dut):
    return {name: int(getattr(dut.dut.u_sva, name).value)
            for name in ("fup_sent_seen", "no_fup_seen", "full_seen", "stale_seen")}


@cocotb.test()
async def test_answer_fields(dut):
    """Exact fields of both frames, with positive and negative subns differences and corrections at the limits."""
    env = await start(dut, 1)
    cases = [
        # (request correction, t2 subns, t3 subns)
        (0x0000_0000_0012_3456, 0x1000, 0xF000),
        (0x0000_0000_0012_3456, 0xF000, 0x1000),
        (0, 0xFFFF, 0x0000),
        ((1 << 63) - 5, 0x0000, 0xFFFF),
        (1 << 63, 0xFFFF, 0x0000),
        (MASK64, 0x0001, 0x0000),
        (0x0000_0000_FFFF_FFF0, 0x0000, 0x0100),
        (0xFFFF_FFFF_0000_0010, 0x0100, 0x0000),
    ]
    for correction, t2_subns, t3_subns in cases:
        msg = request(env.rng, correction=correction, sof_subns=t2_subns, sof_epoch=5)
        env.tx.next_t3.append((msg["sof_sec"], (msg["sof_ns"] + 700) % NS_PER_SEC, t3_subns))
        env.tx.next_epoch.append(5)
        await env.tick(msg)
        await env.drain()
        kind, fup, _ = env.model.answers[-1]
        assert kind == "fup"
        expected = signed64(correction + t3_subns - t2_subns)
        assert signed64(fup["correction"]) == expected, f"correction {fup['correction']:#x}, expected {expected}"
    fups = [answer for kind, answer, _ in env.model.answers if kind == "fup"]
    assert len(fups) == len(cases)
    # The wraps at the 64-bit limits are exercised
    assert any(signed64(c) > 0 and signed64(c + t3 - t2) < 0 for c, t2, t3 in cases)
    assert any(signed64(c) < 0 and signed64(c + t3 - t2) > 0 for c, t2, t3 in cases)
    env.check_counts()
    assert env.counts["FUP_SENT"] == len(cases) and env.counts["RESP_SENT"] == len(cases)


@cocotb.test()
async def test_slow_transmitter(dut):
    """The transmitter takes late and reports late, and requests keep arriving meanwhile."""
    env = await start(dut, 2)
    env.tx.take_delay = (20, 60)
    env.tx.report_delay = (100, 300)
    for _ in range(6):
        await env.tick(request(env.rng, src_port=PEER + env.rng.randrange(3)))
        await env.idle(env.rng.randint(3, 200))
    await env.drain(8000)
    env.check_counts()
    assert env.tx.seen_resp == env.counts["RQ_ANSWER"] and env.counts["FUP_SENT"] == env.counts["RQ_ANSWER"]


@cocotb.test()
async def test_resp_abandoned(dut):
    """An abandoned Pdelay_Resp gets no Follow_Up and is counted, and the next request is answered."""
    env = await start(dut, 3)
    env.tx.next_ok = [False, True]
    await env.tick(request(env.rng))
    await env.tick(request(env.rng))
    await env.drain()
    env.check_counts()
    assert env.counts["NO_FUP"] == 1 and env.counts["RESP_SENT"] == 1 and env.counts["FUP_SENT"] == 1
    assert [kind for kind, _, _ in env.model.answers] == ["resp", "resp", "fup"]


@cocotb.test()
async def test_fup_abandoned(dut):
    """An abandoned Follow_Up is counted and finishes its request."""
    env = await start(dut, 4)
    env.tx.fup_ok = 0.0
    await env.tick(request(env.rng))
    await env.tick(request(env.rng))
    await env.drain()
    env.check_counts()
    assert env.counts["FUP_ABANDONED"] == 2 and env.counts["FUP_SENT"] == 0 and env.counts["RESP_SENT"] == 2


@cocotb.test()
async def test_step_between(dut):
    """A step between t2 and t3 gives no Follow_Up, counted, though the Pdelay_Resp was sent."""
    env = await start(dut, 5)
    msg = request(env.rng, sof_epoch=15)
    env.tx.next_epoch = [0]
    await env.tick(msg)
    await env.drain()
    await env.tick(request(env.rng, sof_epoch=3))
    await env.drain()
    env.check_counts()
    assert env.counts["RESP_SENT"] == 2 and env.counts["NO_FUP"] == 1 and env.counts["FUP_SENT"] == 1


@cocotb.test()
async def test_flood(dut):
    """A Pdelay_Req every 4 cycles against a slow transmitter: two wait, the rest are refused, answers in order."""
    env = await start(dut, 6)
    env.tx.take_delay = (2, 6)
    env.tx.report_delay = (20, 40)
    sent = []
    for index in range(80):
        msg = request(env.rng, seq_id=index)
        sent.append(msg)
        await env.tick(msg)
        await env.idle(3)
    await env.drain()
    env.check_counts()
    assert env.max_waiting == 2
    assert env.counts["RQ_FULL"] > 40 and env.counts["RQ_ANSWER"] + env.counts["RQ_FULL"] == 80
    answered = [answer["seq_id"] for kind, answer, _ in env.model.answers if kind == "resp"]
    assert answered == sorted(answered) and len(answered) == env.counts["RQ_ANSWER"]


@cocotb.test()
async def test_refusals(dut):
    """Loopback, foreign domain and invalid SOF time, alone and together, with the first matching check counted."""
    env = await start(dut, 7)
    env.tx.take_delay = (200, 200)
    cases = [
        ({"src_port": OWN}, "RQ_LOOP"),
        ({"domain": DOMAIN + 1}, "DOMAIN"),
        ({"sof_ok": 0}, "RQ_SOF_BAD"),
        ({"domain": 0, "src_port": OWN, "sof_ok": 0}, "DOMAIN"),
        ({"src_port": OWN, "sof_ok": 0}, "RQ_LOOP"),
    ]
    for fields, _ in cases:
        await env.tick(request(env.rng, **fields))
        await env.idle(3)
    assert env.model.waiting == 0 and env.tx.seen_resp == 0
    env.check_counts()
    expected = Counter(outcome for _, outcome in cases)
    assert all(env.counts[name] == expected[name] for name in ("RQ_LOOP", "DOMAIN", "RQ_SOF_BAD"))

    # With two waiting, the earlier checks still win over the full queue
    await env.tick(request(env.rng))
    await env.idle(3)
    await env.tick(request(env.rng))
    await env.idle(3)
    for fields, _ in cases:
        await env.tick(request(env.rng, **fields))
        await env.idle(3)
    await env.tick(request(env.rng))
    await env.idle(3)
    env.check_counts()
    assert env.counts["RQ_FULL"] == 1 and env.tx.seen_resp == 0
    assert env.counts["RQ_LOOP"] == 2 * expected["RQ_LOOP"] and env.counts["DOMAIN"] == 2 * expected["DOMAIN"]
    env.tx.take_delay = (0, 0)
    env.tx.wait = 0
    await env.drain()
    env.check_counts()


@cocotb.test()
async def test_clear_mid_answer(dut):
    """A clear at each point of an answer, with the report after it ignored and a descriptor in the next cycle."""
    env = await start(dut, 8)
    env.tx.report_delay = (15, 15)
    for point in ("resp_due", "resp_out", "fup_due", "fup_out", "take"):
        await env.tick(request(env.rng))
        await env.idle(3)
        await env.tick(request(env.rng))
        phase = {"resp_due": "idle", "take": "idle"}.get(point, point)
        env.tx.hold_off = point == "resp_due"
        for _ in range(200):
            if env.model.queue and env.model.phase == phase and (point != "take" or env.tx.frame is None):
                if point not in ("resp_due", "take") or int(env.dut.resp_valid.value):
                    break
            await env.tick()
        else:
            assert False, f"point {point} not reached"
        # The clear cycle: a descriptor in it is ignored, and in the take case the transmitter takes in it
        taken = env.tx.seen_resp
        await env.tick(request(env.rng), clear=True)
        env.tx.hold_off = False
        assert env.model.waiting == 0
        assert (env.tx.seen_resp > taken) == (point == "take"), f"point {point}: take in the clear cycle"
        await env.tick(request(env.rng, seq_id=0xC1EA))
        await env.drain()
        env.check_counts()
        assert env.model.answers[-1][1]["seq_id"] == 0xC1EA
    assert env.reports_after_clear >= 3, f"only {env.reports_after_clear} reports came after a clear"

    # End-to-end mode holds the clear: nothing is taken or counted
    for _ in range(10):
        await env.tick(request(env.rng), clear=True)
    await env.idle(3)
    env.check_counts()
    assert env.model.waiting == 0


@cocotb.test()
async def test_reset_mid_answer(dut):
    """A hard reset in mid-answer empties the queue, and a descriptor in the first cycle after it is answered."""
    env = await start(dut, 9)
    env.tx.report_delay = (10, 10)
    for cycles in (3, 8, 14, 25):
        await env.tick(request(env.rng))
        await env.tick(request(env.rng))
        await env.idle(cycles)
        await env.hard_reset(2, msg=request(env.rng, seq_id=0x5E7))
        assert env.model.waiting == 1
        await env.drain()
        env.check_counts()
        assert env.model.answers[-1][1]["seq_id"] == 0x5E7 and env.counts["RQ_ANSWER"] == 1


@cocotb.test()
async def test_random(dut):
    """Random traffic, transmitter timing, outcomes, own requests, steps and clears against the reference."""
    env = await start(dut, 10)
    rng = env.rng
    for phase in range(8):
        env.tx.take_delay = rng.choice([(0, 0), (0, 5), (5, 40)])
        env.tx.report_delay = rng.choice([(2, 8), (5, 60), (50, 200)])
        env.tx.resp_ok = rng.choice([1.0, 0.9, 0.5])
        env.tx.fup_ok = rng.choice([1.0, 0.9, 0.5])
        env.tx.step = rng.choice([0.0, 0.1])
        env.tx.own_rate = rng.choice([0.0, 0.01, 0.05])
        gap = rng.choice([(4, 6), (4, 40), (20, 300)])
        for _ in range(60):
            kind = rng.random()
            fields = {"src_port": PEER + rng.randrange(4)}
            if kind < 0.05:
                fields["src_port"] = OWN
            elif kind < 0.10:
                fields["domain"] = rng.getrandbits(8)
            elif kind < 0.15:
                fields["sof_ok"] = 0
            clear = rng.random() < 0.02
            await env.tick(request(rng, **fields), clear=clear)
            await env.idle(rng.randint(*gap) - 1)
        await env.drain(10000)
        env.check_counts()
    seen = sva_counts(dut)
    dut._log.info(f"counters {dict(env.counts)}, max waiting {env.max_waiting}, checker {seen}")
    assert env.counts["RQ_ANSWER"] >= 100 and env.counts["FUP_SENT"] >= 50
    assert env.counts["RQ_FULL"] >= 10 and env.counts["NO_FUP"] >= 10 and env.counts["FUP_ABANDONED"] >= 5
