"""Tests of the peer delay requester and the delay mechanism, through lh_ptp_engine with a transmitter stand-in."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge
from pdelay_model import DELAY_RESP, PDELAY_FUP, PDELAY_REQ, PDELAY_RESP, RELEASE_CYCLES, SUBNS, Model, units

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

SYNC = 0x0
TWO_STEP = 1 << 9
TX_DELAY_REQ, TX_PDELAY_REQ, TX_PDELAY_RESP, TX_PDELAY_FUP = range(4)

# Packed layouts, most significant field first
MSG_LAYOUT = [
    ("msg_type", 4), ("version", 4), ("msg_len", 16), ("domain", 8), ("flags", 16), ("correction", 64),
    ("src_port", 80), ("seq_id", 16), ("log_interval", 8), ("body_sec", 48), ("body_ns", 32), ("req_port", 80),
    ("sof_sec", 48), ("sof_ns", 32), ("sof_subns", 16), ("sof_epoch", 4), ("sof_ok", 1),
]
CFG_LAYOUT = [
    ("enable", 1), ("restart", 1), ("domain", 8), ("learn", 1), ("master_port", 80), ("dreq_every", 8),
    ("dreq_timeout", 32), ("dreq_seed", 32),
]
PD_CFG_LAYOUT = [("mech", 1), ("log_interval", 8), ("timeout", 32)]
DONE_LAYOUT = [("kind", 2), ("seq_id", 16), ("sec", 48), ("ns", 32), ("subns", 16), ("epoch", 4), ("ok", 1)]
LINK_LAYOUT = [("delay", 64), ("seq_id", 16)]
PCNT_NAMES = [
    "REQ_SENT", "REQ_ABANDONED", "RESP", "FUP", "SAMPLE", "LOST", "STALE", "DUPLICATE", "MULTI", "REQ_PORT",
    "DOMAIN", "FUP_NO_RESP", "EPOCH", "SOF_BAD", "RQ_ANSWER", "RQ_FULL", "RQ_SOF_BAD", "RQ_LOOP", "RESP_SENT",
    "FUP_SENT", "NO_FUP", "FUP_ABANDONED", "E2E_IGNORED", "P2P_DELAY_RESP",
]
DISCARDS = {"REQ_ABANDONED", "LOST", "STALE", "DUPLICATE", "MULTI", "REQ_PORT", "DOMAIN", "FUP_NO_RESP", "EPOCH",
            "SOF_BAD", "RQ_FULL", "RQ_SOF_BAD", "RQ_LOOP", "NO_FUP", "FUP_ABANDONED", "E2E_IGNORED", "P2P_DELAY_RESP"}
TS_FIELDS = [("sec", 48), ("ns", 32), ("subns", 16)]
PD_LAST_LAYOUT = ([("t1_" + n, w) for n, w in TS_FIELDS] + [("t2_" + n, w) for n, w in TS_FIELDS]
                  + [("t3_" + n, w) for n, w in TS_FIELDS] + [("t4_" + n, w) for n, w in TS_FIELDS]
                  + [("corr", 64), ("link", 64), ("seq_id", 16), ("responder", 80)])
PD_STS_LAYOUT = ([("mech_cur", 1), ("req_outstanding", 1), ("sample_seen", 1), ("resp_waiting", 2)]
                 + PD_LAST_LAYOUT + [("cnt_" + name, 32) for name in reversed(PCNT_NAMES)]
                 + [("evt_sample", 1), ("evt_discard", 1)])
ECNT_NAMES = [
    "SYNC", "FOLLOW_UP", "DELAY_RESP", "MEAS", "COARSE", "DREQ", "DREQ_LOST", "DREQ_ABANDONED", "DOMAIN", "MASTER",
    "DUPLICATE", "STALE", "SOF_BAD", "FUP_NO_SYNC", "SYNC_NO_FUP", "RESP_PORT", "RESP_UNKNOWN", "EPOCH_SYNC",
    "EPOCH_DELAY", "RANGE",
]
E_LAST_LAYOUT = ([("t1_" + n, w) for n, w in TS_FIELDS] + [("t2_" + n, w) for n, w in TS_FIELDS]
                 + [("t3_" + n, w) for n, w in TS_FIELDS] + [("t4_" + n, w) for n, w in TS_FIELDS]
                 + [("ms", 64), ("sm", 64), ("seq_id", 16), ("sm_seq_id", 16), ("log_interval", 8), ("epoch", 4),
                    ("coarse", 1), ("sm_fresh", 1)])
STS_LAYOUT = ([("master_known", 1), ("master_learned", 1), ("master_port", 80), ("sync_pending", 1),
               ("dreq_state", 2), ("dreq_due", 1), ("dreq_armed", 1), ("exchange_pending", 1)]
              + [("cnt_" + name, 32) for name in reversed(ECNT_NAMES)] + E_LAST_LAYOUT
              + [("evt_discard", 1), ("evt_dreq_lost", 1)])
SIGNED = {"delay": 64, "corr": 64, "link": 64, "ms": 64, "sm": 64, "log_interval": 8}

MASTER = 0x0011_22FF_FE33_4455_0001
OWN = 0x00AA_BBFF_FECC_DDEE_0001
OWN_MOVED = 0x00AA_BBFF_FECC_DDEE_0002
PEER = 0x0022_33FF_FE44_5566_0001
PEER_B = 0x0022_33FF_FE44_5577_0001

# Interval of 2^8 cycles unless a test says otherwise
LOG_INTERVAL = -20
PERIOD = 1 << (28 + LOG_INTERVAL)


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        value = word & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        values[name] = value
        word >>= width
    return values


def split(value):
    ns_total, subns = divmod(value, SUBNS)
    sec, ns = divmod(ns_total, 1_000_000_000)
    return sec, ns, subns


def peer_msg(msg_type, seq, body=(0, 0), correction=0, src_port=PEER, req_port=OWN, two_step=True,
             sof=(0, 0, 0), sof_epoch=0, sof_ok=1, domain=0):
    """A Pdelay_Resp, Pdelay_Resp_Follow_Up or Pdelay_Req descriptor, with the model's view of it."""
    return {"msg_type": msg_type, "version": 2, "msg_len": 54, "domain": domain,
            "flags": TWO_STEP if two_step and msg_type == PDELAY_RESP else 0, "correction": correction,
            "src_port": src_port, "seq_id": seq, "log_interval": 0x7F, "body_sec": body[0], "body_ns": body[1],
            "req_port": req_port, "sof_sec": sof[0], "sof_ns": sof[1], "sof_subns": sof[2], "sof_epoch": sof_epoch,
            "sof_ok": sof_ok, "two_step": two_step, "body": tuple(body), "sof": tuple(sof)}


class Peer:
    """Times of one exchange on a link of delay D with a peer whose clock is offset from ours."""

    def __init__(self, rng, delay_units=None, turnaround_ns=None, offset_units=None):
        self.delay = delay_units if delay_units is not None else rng.randrange(300, 900) * SUBNS + rng.randrange(SUBNS)
        self.turn = (turnaround_ns if turnaround_ns is not None else rng.randrange(2_000, 20_000)) * SUBNS \
            + rng.randrange(SUBNS)
        self.offset = offset_units if offset_units is not None else rng.randrange(-(10 ** 9) * SUBNS,
                                                                                  (10 ** 9) * SUBNS)

    def answer(self, t1, seq, two_step=True, src_port=PEER, **fields):
        """Pdelay_Resp and, two-step, its Follow_Up for a request that left at t1, with the true link delay."""
        t1_units = units(*t1)
        t2 = t1_units + self.delay + self.offset
        t3 = t2 + self.turn
        t4 = t3 - self.offset + self.delay
        t2_body, t3_body = split(t2)[:2], split(t3)[:2]
        t2_frac, t3_frac = t2 % SUBNS, t3 % SUBNS
        if two_step:
            resp = peer_msg(PDELAY_RESP, seq, body=t2_body, correction=0, src_port=src_port, sof=split(t4),
                            **fields)
            fup = peer_msg(PDELAY_FUP, seq, body=t3_body, correction=t3_frac - t2_frac, src_port=src_port,
                           req_port=fields.get("req_port", OWN), domain=fields.get("domain", 0))
            return resp, fup
        resp = peer_msg(PDELAY_RESP, seq, body=t2_body, correction=t3 - t2, src_port=src_port, sof=split(t4),
                        two_step=False, **fields)
        return resp, None


class Env:
    """One cycle per tick: outputs are read at the falling edge, then this cycle's inputs are driven."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.cfg = {"enable": 1, "domain": 0, "learn": 0, "master_port": MASTER, "dreq_every": 0,
                    "dreq_timeout": 0, "dreq_seed": 0}
        self.pd_cfg = {"mech": 1, "log_interval": LOG_INTERVAL, "timeout": 0}
        self.own_port = OWN
        self.ports = {}
        self.epoch = 0
        self.model = Model()
        self.links = []
        self.sts = None
        self.ests = None
        self.prev = None
        self.dreq_requests = []
        # Transmitter stand-in
        self.tx_seq = 0x100
        self.busy_until = 0
        self.ready_in_restart = False
        self.take_cycles = []
        self.rises = []
        self.valid_since = None
        self.pending = []
        self.done_delay = 5
        self.done_ok = True
        self.done_epoch = 0
        self.egress = lambda cycle: (5000, 100_000_000 + 3 * cycle, (cycle * 0x1357) & 0xFFFF)
        self.t1 = {}
        self.schedule = {}

    def drive_idle(self):
        dut = self.dut
        dut.msg_valid.value = 0
        dut.msg_flat.value = 0
        dut.preq_ready.value = 0
        dut.pd_sent_valid.value = 0
        dut.pd_sent_kind.value = 0
        dut.pd_sent_seq.value = 0
        dut.pd_done_valid.value = 0
        dut.pd_done_flat.value = 0
        dut.own_port.value = self.own_port
        dut.tod_epoch.value = 0
        dut.cfg_flat.value = pack(CFG_LAYOUT, self.cfg)
        dut.pd_cfg_flat.value = pack(PD_CFG_LAYOUT, self.pd_cfg)

    def read(self):
        dut = self.dut
        if not int(dut.rst_n.value):
            self.prev = None
            return
        self.sts = unpack(PD_STS_LAYOUT, int(dut.pd_sts_flat.value))
        self.ests = unpack(STS_LAYOUT, int(dut.sts_flat.value))
        # Each event pulse rises with the counters it stands for
        if self.prev is not None:
            moved = [name for name in PCNT_NAMES if self.sts["cnt_" + name] != self.prev["cnt_" + name]]
            assert self.sts["evt_sample"] == int("SAMPLE" in moved), f"cycle {self.cycle}: evt_sample with {moved}"
            assert self.sts["evt_discard"] == int(any(name in DISCARDS for name in moved)), \
                f"cycle {self.cycle}: evt_discard {self.sts['evt_discard']} with {moved}"
        self.prev = self.sts
        if int(dut.link_valid.value):
            link = unpack(LINK_LAYOUT, int(dut.link_flat.value))
            self.links.append((self.cycle, link["seq_id"], link["delay"]))
        if int(dut.dreq_req_q.value):
            self.dreq_requests.append(self.cycle - 1)
        valid = int(dut.preq_valid.value)
        if valid and self.valid_since is None:
            self.valid_since = self.cycle
        if int(dut.take_q.value):
            take = self.cycle - 1
            self.take_cycles.append(take)
            self.rises.append(self.valid_since)
            self.valid_since = None
            self.model.take(take, self.ports[take])
            seq = self.tx_seq
            self.tx_seq = (self.tx_seq + 1) & 0xFFFF
            self.pending.append(("sent", self.cycle, seq))
            if self.done_delay is not None:
                self.pending.append(("done", take + self.done_delay, seq, self.done_ok, self.done_epoch))
        elif not valid:
            self.valid_since = None
        # Every counter, every cycle, against the model
        self.model.run(self.cycle)
        counts = self.model.counts(self.cycle)
        got = {name: self.sts["cnt_" + name] for name in PCNT_NAMES if self.sts["cnt_" + name]}
        assert got == counts, f"cycle {self.cycle}: counters {got}, model {counts}"

    async def tick(self, msg=None, restart=False, cfg=None):
        dut = self.dut
        self.read()
        cycle = self.cycle
        if cfg is not None:
            self.cfg.update(cfg)
        if restart:
            self.model.restart(cycle, self.pd_cfg["mech"] == 1, self.pd_cfg["log_interval"], self.pd_cfg["timeout"])
        dut.cfg_flat.value = pack(CFG_LAYOUT, dict(self.cfg, restart=int(restart)))
        dut.pd_cfg_flat.value = pack(PD_CFG_LAYOUT, self.pd_cfg)
        dut.own_port.value = self.own_port
        self.ports[cycle] = self.own_port
        self.ports.setdefault(cycle + 1, self.own_port)
        dut.tod_epoch.value = self.epoch
        if msg is None:
            msg = self.schedule.pop(cycle, None)
        dut.msg_valid.value = int(msg is not None)
        dut.msg_flat.value = pack(MSG_LAYOUT, msg) if msg is not None else 0
        if msg is not None:
            self.model.message(cycle, msg)
        # Transmitter stand-in: ready in a cycle that shows valid, sent the cycle after, done later
        ready = int(dut.preq_valid.value) and cycle >= self.busy_until
        dut.preq_ready.value = int(ready and (self.ready_in_restart or not restart))
        sent = [p for p in self.pending if p[0] == "sent" and p[1] == cycle]
        done = [p for p in self.pending if p[0] == "done" and p[1] == cycle]
        self.pending = [p for p in self.pending if p[1] != cycle]
        dut.pd_sent_valid.value = int(bool(sent))
        dut.pd_sent_kind.value = TX_PDELAY_REQ
        dut.pd_sent_seq.value = sent[0][2] if sent else 0
        if sent:
            self.model.sent(cycle, sent[0][2])
        dut.pd_done_valid.value = int(bool(done))
        if done:
            _, _, seq, ok, epoch = done[0]
            t1 = self.egress(cycle)
            self.t1[seq] = t1
            dut.pd_done_flat.value = pack(DONE_LAYOUT, {"kind": TX_PDELAY_REQ, "seq_id": seq, "sec": t1[0],
                                                        "ns": t1[1], "subns": t1[2], "epoch": epoch, "ok": int(ok)})
            self.model.done(cycle, seq, ok, t1, epoch)
        else:
            dut.pd_done_flat.value = 0
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def until(self, predicate, limit=4000):
        for _ in range(limit):
            if predicate():
                return
            await self.tick()
        raise AssertionError(f"cycle {self.cycle}: condition not met within {limit} cycles")

    async def next_take(self):
        count = len(self.take_cycles)
        await self.until(lambda: len(self.take_cycles) > count)
        return self.take_cycles[-1], (self.tx_seq - 1) & 0xFFFF

    def at(self, cycle, msg):
        assert cycle >= self.cycle and cycle not in self.schedule, f"message slot {cycle} taken or past"
        self.schedule[cycle] = msg

    def count(self, name):
        return self.sts["cnt_" + name]

    def check_model(self):
        """Counters, link samples and request times against the model."""
        model = self.model
        shown = self.cycle - 1
        model.run(shown)
        assert self.ests["cnt_RANGE"] == 0
        assert self.links == model.samples_by(shown), f"link samples {self.links}, model {model.samples_by(shown)}"
        assert self.rises == model.rises, f"requests rose in {self.rises}, model {model.rises}"
        expected = model.last_by(shown)
        if expected is not None:
            last = self.sts
            for name in ("t1", "t2", "t3", "t4"):
                got_ts = (last[name + "_sec"], last[name + "_ns"], last[name + "_subns"])
                assert got_ts == expected[name], f"last {name} {got_ts}, model {expected[name]}"
            for name in ("corr", "link", "seq_id", "responder"):
                assert last[name] == expected[name], f"last {name} {last[name]:#x}, model {expected[name]:#x}"


async def start(dut, p2p=True, log_interval=LOG_INTERVAL, timeout=0, **cfg):
    """Reset, then a restart that puts the mechanism in force. Returns the environment after the restart."""
    rng = random.Random(SEED)
    env = Env(dut, rng)
    env.cfg.update(cfg)
    env.pd_cfg.update(mech=int(p2p), log_interval=log_interval, timeout=timeout)
    dut.rst_n.value = 0
    env.drive_idle()
    for _ in range(4):
        await FallingEdge(dut.clk)
    env.model.reset(-1)
    dut.rst_n.value = 1
    await env.idle(2)
    env.restart_cycle = env.cycle
    await env.tick(restart=True)
    return env


async def exchange(env, peer, two_step=True, gap=6, **fields):
    """One request answered by the peer. Returns the take cycle and sequenceId."""
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, fup = peer.answer(env.t1[seq], seq, two_step=two_step, **fields)
    env.at(env.cycle + 1, resp)
    if fup is not None:
        env.at(env.cycle + 1 + gap, fup)
    return take, seq


@cocotb.test()
async def test_two_step_exchange(dut):
    """A two-step peer gives the exact link delay, held until the next due time and released 8 cycles after it."""
    env = await start(dut)
    peer = Peer(env.rng)
    take, seq = await exchange(env, peer)
    assert take == env.restart_cycle + 3, f"first take {take}, restart {env.restart_cycle}"
    close = env.restart_cycle + 1 + PERIOD
    await env.until(lambda: env.links, limit=2 * PERIOD)
    assert env.links[0] == (close + RELEASE_CYCLES, seq, peer.delay), f"{env.links[0]}, delay {peer.delay}"
    await env.idle(12)
    assert env.sts["sample_seen"] == 1 and env.sts["mech_cur"] == 1
    assert env.sts["req_outstanding"] == 1, "the next request is already out"
    assert env.sts["responder"] == PEER
    env.check_model()
    assert env.count("SAMPLE") == 1 and env.count("RESP") == 1 and env.count("FUP") == 1


@cocotb.test()
async def test_one_step_peer(dut):
    """A one-step peer's turnaround is in its Pdelay_Resp correction, and t3 is taken as t2."""
    env = await start(dut)
    peer = Peer(env.rng)
    for _ in range(3):
        await exchange(env, peer, two_step=False)
    await env.until(lambda: len(env.links) == 3, limit=4 * PERIOD)
    assert [delay for _, _, delay in env.links] == [peer.delay] * 3
    env.check_model()
    assert env.sts["t3_sec"] == env.sts["t2_sec"] and env.sts["t3_ns"] == env.sts["t2_ns"]


@cocotb.test()
async def test_two_responders(dut):
    """A second responder answering after the first one's Follow_Up, before the close, voids the sample."""
    env = await start(dut)
    peer, other = Peer(env.rng), Peer(env.rng)
    take, seq = await exchange(env, peer)
    resp, fup = other.answer(env.t1[seq], seq, src_port=PEER_B)
    env.at(env.cycle + 40, resp)
    env.at(env.cycle + 48, fup)
    # A one-step first peer and a two-step second one
    take, seq = await exchange(env, peer, two_step=False)
    resp, fup = other.answer(env.t1[seq], seq, src_port=PEER_B)
    env.at(env.cycle + 100, resp)
    env.at(env.cycle + 104, fup)
    await env.next_take()
    await env.idle(4)
    assert not env.links
    env.check_model()
    assert env.count("MULTI") == 2 and env.count("SAMPLE") == 0


@cocotb.test()
async def test_duplicate_and_stale(dut):
    """A repeated response or follow-up from the responder is a duplicate, and an answer to a closed request
    or to another sequenceId is stale."""
    env = await start(dut)
    peer = Peer(env.rng)
    take, seq = await exchange(env, peer)
    resp, fup = peer.answer(env.t1[seq], seq)
    env.at(env.cycle + 20, resp)
    env.at(env.cycle + 24, fup)
    old = (seq, resp)
    take, seq = await exchange(env, peer)
    env.at(env.cycle + 20, old[1])
    wrong, _ = peer.answer(env.t1[seq], (seq + 5) & 0xFFFF)
    env.at(env.cycle + 30, wrong)
    await env.next_take()
    await env.idle(12)
    assert len(env.links) == 2
    env.check_model()
    assert env.count("DUPLICATE") == 2 and env.count("STALE") == 2


@cocotb.test()
async def test_identity_change(dut):
    """The response is compared with the identity stored at the take, not the one of the moment."""
    env = await start(dut)
    peer = Peer(env.rng)
    take, seq = await env.next_take()
    env.own_port = OWN_MOVED
    await env.until(lambda: seq in env.t1)
    resp, fup = peer.answer(env.t1[seq], seq, req_port=OWN_MOVED)
    env.at(env.cycle + 1, resp)
    resp, fup = peer.answer(env.t1[seq], seq, req_port=OWN)
    env.at(env.cycle + 6, resp)
    env.at(env.cycle + 12, fup)
    # The next request stores the new identity
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, fup = peer.answer(env.t1[seq], seq, req_port=OWN_MOVED)
    env.at(env.cycle + 1, resp)
    env.at(env.cycle + 6, fup)
    await env.next_take()
    await env.idle(12)
    env.check_model()
    assert env.count("REQ_PORT") == 1 and env.count("SAMPLE") == 2


@cocotb.test()
async def test_foreign_domain_and_fup_without_resp(dut):
    """Messages of another domain, and follow-ups that match no taken two-step response, are discarded."""
    env = await start(dut, domain=7)
    env.model.domain = 7
    peer = Peer(env.rng)
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, fup = peer.answer(env.t1[seq], seq, domain=3)
    env.at(env.cycle + 1, fup)
    env.at(env.cycle + 6, resp)
    good, fup_good = peer.answer(env.t1[seq], seq, domain=7)
    env.at(env.cycle + 12, fup_good)
    env.at(env.cycle + 18, good)
    other_fup = dict(fup_good, src_port=PEER_B)
    env.at(env.cycle + 24, other_fup)
    env.at(env.cycle + 30, fup_good)
    await env.next_take()
    await env.idle(12)
    env.check_model()
    assert env.count("DOMAIN") == 2 and env.count("FUP_NO_RESP") == 2 and env.count("SAMPLE") == 1


@cocotb.test()
async def test_lost_follow_up_and_no_answer(dut):
    """An exchange whose Follow_Up or response never comes closes as lost."""
    env = await start(dut)
    peer = Peer(env.rng)
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, _ = peer.answer(env.t1[seq], seq)
    env.at(env.cycle + 1, resp)
    await env.next_take()
    await env.next_take()
    await env.idle(4)
    env.check_model()
    assert env.count("LOST") == 2 and not env.links


@cocotb.test()
async def test_abandoned(dut):
    """A request that the transmitter abandons ends at once, and a late answer to it is stale."""
    env = await start(dut)
    peer = Peer(env.rng)
    env.done_ok = False
    take, seq = await env.next_take()
    await env.idle(env.done_delay + 2)
    assert env.sts["req_outstanding"] == 0
    resp, fup = peer.answer(env.egress(take + env.done_delay), seq)
    env.at(env.cycle + 1, resp)
    env.done_ok = True
    await env.next_take()
    await env.idle(4)
    env.check_model()
    assert env.count("REQ_ABANDONED") == 1 and env.count("STALE") == 1


@cocotb.test()
async def test_answer_at_abandonment(dut):
    """An answer that reaches the engine in the cycle the transmitter reports the abandonment is stale, and one
    that reached it before is still decided for the request."""
    env = await start(dut)
    peer, other = Peer(env.rng), Peer(env.rng)
    env.done_ok = False
    env.done_delay = 10
    take, seq = await env.next_take()
    t1 = env.egress(take + env.done_delay)
    resp, _ = peer.answer(t1, seq)
    late, _ = other.answer(t1, seq, src_port=PEER_B)
    env.at(take + 6, resp)
    env.at(take + env.done_delay, late)
    env.done_ok = True
    await env.next_take()
    await env.idle(4)
    env.check_model()
    assert env.count("RESP") == 1 and env.count("STALE") == 1 and env.count("REQ_ABANDONED") == 1


@cocotb.test()
async def test_epoch_and_sof(dut):
    """A step between t1 and t4, or a response whose SOF time is invalid, voids the exchange."""
    env = await start(dut)
    peer = Peer(env.rng)
    env.done_epoch = 3
    await exchange(env, peer, sof_epoch=4)
    env.done_epoch = 0
    await exchange(env, peer, sof_ok=0)
    await env.next_take()
    await env.idle(4)
    env.check_model()
    assert env.count("EPOCH") == 1 and env.count("SOF_BAD") == 1 and not env.links


@cocotb.test()
async def test_seconds_apart_and_saturation(dut):
    """A turnaround whose seconds are more than one apart voids the exchange as a step would, and corrections
    that push the sample past 64 bits saturate it."""
    env = await start(dut)
    peer = Peer(env.rng)
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, fup = peer.answer(env.t1[seq], seq)
    fup["body_sec"] += 2
    fup["body"] = (fup["body_sec"], fup["body_ns"])
    env.at(env.cycle + 1, resp)
    env.at(env.cycle + 6, fup)
    # Corrections of -2^63 each, and of 2^63 - 1 each with a turnaround 2 us longer than the round trip
    for correction, longer in ((-(1 << 63), 0), ((1 << 63) - 1, 2_000)):
        take, seq = await env.next_take()
        await env.until(lambda: seq in env.t1)
        resp, fup = peer.answer(env.t1[seq], seq)
        resp["correction"] = correction
        fup["correction"] = correction
        ns_total = fup["body_sec"] * 1_000_000_000 + fup["body_ns"] + longer
        fup["body_sec"], fup["body_ns"] = divmod(ns_total, 1_000_000_000)
        fup["body"] = (fup["body_sec"], fup["body_ns"])
        env.at(env.cycle + 1, resp)
        env.at(env.cycle + 6, fup)
    await env.next_take()
    await env.idle(12)
    env.check_model()
    assert env.count("EPOCH") == 1 and env.count("SAMPLE") == 2
    assert [delay for _, _, delay in env.links] == [(1 << 63) - 1, -(1 << 63)]


@cocotb.test()
async def test_answer_at_the_close(dut):
    """An answer that reaches the engine in the cycle before the timeout counts, although it is decided after
    the close, and one that reaches it in the close cycle is stale."""
    timeout = 40
    env = await start(dut, timeout=timeout)
    peer = Peer(env.rng)
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, _ = peer.answer(env.t1[seq], seq, two_step=False)
    env.at(take + timeout - 1, resp)
    closes = int(dut.close_count.value)
    await env.idle(take + timeout + 20 - env.cycle)
    assert int(dut.close_count.value) == closes + 1
    assert len(env.links) == 1 and env.links[0][0] == take + timeout + RELEASE_CYCLES
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, _ = peer.answer(env.t1[seq], seq, two_step=False)
    env.at(take + timeout, resp)
    await env.next_take()
    await env.idle(4)
    assert int(dut.meet_close_arrive.value) == 1
    env.check_model()
    assert env.count("STALE") == 1 and env.count("LOST") == 1 and env.count("SAMPLE") == 1


@cocotb.test()
async def test_response_before_t1(dut):
    """A response that arrives before the transmitter reports t1 is taken, and the sample is formed with t1."""
    env = await start(dut)
    peer = Peer(env.rng)
    env.done_delay = 60
    take, seq = await env.next_take()
    resp, fup = peer.answer(env.egress(take + env.done_delay), seq)
    env.at(take + 10, resp)
    env.at(take + 20, fup)
    await env.until(lambda: env.links, limit=2 * PERIOD)
    assert env.links[0][2] == peer.delay
    await env.idle(4)
    env.check_model()


@cocotb.test()
async def test_due_while_waiting(dut):
    """A due time while our request still waits to be taken adds nothing, so after a timeout the next request
    waits for the next due time."""
    env = await start(dut, timeout=30)
    first = env.restart_cycle + 3
    env.busy_until = first + PERIOD + PERIOD // 2
    take, seq = await env.next_take()
    assert take == env.busy_until
    await env.next_take()
    await env.idle(4)
    env.check_model()
    assert env.take_cycles[1] == env.restart_cycle + 1 + 2 * PERIOD + 2
    assert env.count("LOST") == 1


@cocotb.test()
async def test_restart_mid_exchange(dut):
    """A restart drops the open exchange without an outcome, and a response in the first cycle after it is
    stale. The first request follows the restart by three cycles."""
    env = await start(dut)
    peer = Peer(env.rng)
    take, seq = await env.next_take()
    await env.until(lambda: seq in env.t1)
    resp, fup = peer.answer(env.t1[seq], seq)
    env.at(env.cycle + 1, resp)
    await env.idle(8)
    assert env.sts["req_outstanding"] == 1
    restart = env.cycle
    await env.tick(restart=True)
    env.at(env.cycle, fup)
    await env.tick()
    take, seq = await env.next_take()
    assert take == restart + 3
    assert env.sts["req_outstanding"] == 1
    await env.idle(PERIOD + 4)
    env.check_model()
    assert env.count("STALE") == 1 and env.count("LOST") == 1 and env.count("RESP") == 1


@cocotb.test()
async def test_restart_while_asking(dut):
    """A restart withdraws a request that waits to be taken, a ready in the restart cycle takes nothing, and the
    first request after the restart follows it by three cycles."""
    env = await start(dut)
    await env.next_take()
    env.busy_until = env.restart_cycle + PERIOD + 40
    await env.idle(PERIOD + 10 - (env.cycle - env.restart_cycle))
    assert int(dut.preq_valid.value) == 1, "the next request waits to be taken"
    env.ready_in_restart = True
    env.busy_until = 0
    restart = env.cycle
    await env.tick(restart=True)
    take, seq = await env.next_take()
    assert take == restart + 3 and len(env.take_cycles) == 2
    await env.idle(4)
    env.check_model()


@cocotb.test()
async def test_hard_reset_mid_exchange(dut):
    """A hard reset in mid-exchange returns the mechanism to end-to-end and zeroes the counters and status."""
    env = await start(dut)
    peer = Peer(env.rng)
    await exchange(env, peer)
    await env.until(lambda: env.links, limit=2 * PERIOD)
    take, seq = await env.next_take()
    await env.idle(8)
    env.pending = []
    dut.rst_n.value = 0
    await env.idle(3)
    env.model.reset(env.cycle - 1)
    dut.rst_n.value = 1
    env.pending = []
    env.links = []
    env.rises = []
    env.prev = None
    # A message in the first cycle after the reset is counted as ignored, because end-to-end is in force
    resp, _ = peer.answer(env.t1[seq], seq)
    await env.tick(msg=resp)
    await env.idle(PERIOD + 10)
    assert int(dut.p2p.value) == 0 and env.sts["mech_cur"] == 0
    assert env.sts["sample_seen"] == 0 and env.sts["link"] == 0 and env.sts["t1_sec"] == 0
    assert len(env.take_cycles) == 2, "a request after the reset"
    env.check_model()
    assert env.count("E2E_IGNORED") == 1


@cocotb.test()
async def test_mode_at_restart(dut):
    """The mechanism written takes effect only at a restart, in both directions."""
    env = await start(dut, p2p=False)
    await env.idle(PERIOD)
    assert not env.take_cycles and int(dut.p2p.value) == 0
    env.pd_cfg["mech"] = 1
    await env.idle(2 * PERIOD)
    assert not env.take_cycles and env.sts["mech_cur"] == 0
    await env.tick(restart=True)
    await env.tick()
    assert int(dut.p2p.value) == 1 and env.sts["mech_cur"] == 1
    await env.next_take()
    env.pd_cfg["mech"] = 0
    await env.idle(2 * PERIOD - 10)
    assert len(env.take_cycles) == 2 and int(dut.p2p.value) == 1
    await env.tick(restart=True)
    await env.tick()
    assert int(dut.p2p.value) == 0
    await env.idle(2 * PERIOD)
    assert len(env.take_cycles) == 2
    env.check_model()
    assert env.count("LOST") == 1


@cocotb.test()
async def test_other_mechanism_counted(dut):
    """Delay_Resps are counted and dropped in peer-to-peer mode, where no Delay_Req goes out, and every peer
    delay message is counted and ignored in end-to-end mode, where Delay_Reqs go out as before."""
    env = await start(dut, dreq_every=1)
    sync = {"msg_type": SYNC, "version": 2, "msg_len": 44, "src_port": MASTER, "seq_id": 1, "log_interval": -20,
            "sof_ok": 1}
    delay_resp = {"msg_type": DELAY_RESP, "version": 2, "msg_len": 54, "src_port": MASTER, "req_port": OWN,
                  "seq_id": 0}
    for index in range(3):
        await env.tick(msg=dict(sync, seq_id=index + 1))
        await env.idle(5)
        await env.tick(msg=delay_resp)
        await env.idle(5)
    await env.idle(300)
    assert not env.dreq_requests
    assert env.ests["cnt_SYNC"] == 3 and env.ests["cnt_DELAY_RESP"] == 0 and env.ests["cnt_RESP_UNKNOWN"] == 0
    env.pd_cfg["mech"] = 0
    await env.tick(restart=True)
    for kind in (PDELAY_REQ, PDELAY_RESP, PDELAY_FUP):
        await env.tick(msg=peer_msg(kind, 1))
        await env.idle(5)
    await env.tick(msg=dict(sync, seq_id=10))
    await env.idle(300)
    assert len(env.dreq_requests) == 1
    await env.tick(msg=delay_resp)
    await env.idle(10)
    assert env.ests["cnt_RESP_UNKNOWN"] == 1
    env.check_model()
    assert env.count("P2P_DELAY_RESP") == 3 and env.count("E2E_IGNORED") == 3


@cocotb.test()
async def test_random_traffic(dut):
    """Random answers from one or two peers, with duplicates, stray follow-ups, identity writes, abandonments,
    steps and a short timeout, against the model."""
    rng = random.Random(SEED * 7919)
    env = await start(dut, timeout=rng.choice((0, 90, 160)))
    peers = [Peer(rng), Peer(rng)]
    slot = env.cycle
    for _ in range(40):
        env.done_ok = rng.random() > 0.1
        env.done_delay = rng.choice((2, 3, 5, 9, 30))
        env.done_epoch = rng.choice((0, 0, 0, 1))
        if rng.random() < 0.1:
            env.own_port = rng.choice((OWN, OWN_MOVED))
        take, seq = await env.next_take()
        await env.idle(env.done_delay + 1)
        t1 = env.egress(take + env.done_delay)
        stored = env.ports[take]
        slot = max(slot + 4, env.cycle + 1)
        answers = []
        for index, peer in enumerate(peers[:rng.choice((1, 1, 1, 2))]):
            resp, fup = peer.answer(t1, rng.choice((seq, seq, seq, (seq - 1) & 0xFFFF)),
                                    two_step=rng.random() < 0.7, src_port=(PEER, PEER_B)[index],
                                    req_port=stored if rng.random() < 0.9 else OWN ^ OWN_MOVED ^ stored,
                                    sof_ok=int(rng.random() > 0.05))
            answers.append(resp)
            if fup is not None and rng.random() < 0.9:
                answers.append(fup)
            if rng.random() < 0.1:
                answers.append(resp)
        for msg in answers:
            env.at(slot, msg)
            slot += rng.choice((4, 4, 5, 8, 20, 60))
    await env.next_take()
    await env.idle(PERIOD + 20)
    env.check_model()
    dut._log.info("random traffic counters %s", {n: env.count(n) for n in PCNT_NAMES if env.count(n)})
    assert env.count("SAMPLE") > 0
