"""Smoke tests of lh_ptp_engine with parsed messages driven directly and a stand-in for the transmitter."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge
from lh_model.regs import RegisterMap

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

NS_PER_SEC = 1_000_000_000
SUBNS = 1 << 16
LFSR_SEED_DEFAULT = 0x1F2E3D4C
LFSR_TAPS = 0x80200003

SYNC, FOLLOW_UP, DELAY_RESP = 0x0, 0x8, 0x9
TWO_STEP = 1 << 9

# Packed layouts, most significant field first
MSG_LAYOUT = [
    ("msg_type", 4), ("version", 4), ("msg_len", 16), ("domain", 8), ("flags", 16), ("correction", 64),
    ("src_port", 80), ("seq_id", 16), ("log_interval", 8), ("body_sec", 48), ("body_ns", 32), ("req_port", 80),
    ("sof_sec", 48), ("sof_ns", 32), ("sof_subns", 16), ("sof_epoch", 4), ("sof_ok", 1),
]
DONE_LAYOUT = [("seq_id", 16), ("t3_sec", 48), ("t3_ns", 32), ("t3_subns", 16), ("epoch", 4), ("ok", 1)]
MEAS_LAYOUT = [
    ("coarse", 1), ("ms", 64), ("sm", 64), ("sm_fresh", 1), ("seq_id", 16), ("sm_seq_id", 16),
    ("log_interval", 8), ("epoch", 4), ("coarse_sec", 48), ("coarse_ns", 32), ("coarse_subns", 16),
]
CFG_LAYOUT = [
    ("enable", 1), ("restart", 1), ("domain", 8), ("learn", 1), ("master_port", 80), ("dreq_every", 8),
    ("dreq_timeout", 32), ("dreq_seed", 32),
]
CNT_NAMES = [
    "SYNC", "FOLLOW_UP", "DELAY_RESP", "MEAS", "COARSE", "DREQ", "DREQ_LOST", "DREQ_ABANDONED", "DOMAIN", "MASTER",
    "DUPLICATE", "STALE", "SOF_BAD", "FUP_NO_SYNC", "SYNC_NO_FUP", "RESP_PORT", "RESP_UNKNOWN", "EPOCH_SYNC",
    "EPOCH_DELAY", "RANGE",
]
DISCARD_NAMES = CNT_NAMES[CNT_NAMES.index("DOMAIN"):]
TS_FIELDS = [("sec", 48), ("ns", 32), ("subns", 16)]
LAST_LAYOUT = ([("t1_" + n, w) for n, w in TS_FIELDS] + [("t2_" + n, w) for n, w in TS_FIELDS]
               + [("t3_" + n, w) for n, w in TS_FIELDS] + [("t4_" + n, w) for n, w in TS_FIELDS]
               + [("ms", 64), ("sm", 64), ("seq_id", 16), ("sm_seq_id", 16), ("log_interval", 8), ("epoch", 4),
                  ("coarse", 1), ("sm_fresh", 1)])
STS_LAYOUT = ([("master_known", 1), ("master_learned", 1), ("master_port", 80), ("sync_pending", 1),
               ("dreq_state", 2), ("dreq_due", 1), ("dreq_armed", 1), ("exchange_pending", 1)]
              + [("cnt_" + name, 32) for name in reversed(CNT_NAMES)] + LAST_LAYOUT
              + [("evt_discard", 1), ("evt_dreq_lost", 1)])
SIGNED = {"ms": 64, "sm": 64, "coarse_sec": 48, "log_interval": 8}

MASTER = 0x0011_22FF_FE33_4455_0001
OTHER_MASTER = 0x0011_22FF_FE33_4456_0001
OWN = 0x00AA_BBFF_FECC_DDEE_0001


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


def units(sec, ns, subns=0):
    return (sec * NS_PER_SEC + ns) * SUBNS + subns


def from_units(value):
    ns_total, subns = divmod(value, SUBNS)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return sec, ns, subns


def lfsr_step(state):
    return (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)


def message(msg_type, seq, **fields):
    values = {"msg_type": msg_type, "version": 2, "msg_len": 44, "domain": 0, "src_port": MASTER, "seq_id": seq,
              "log_interval": -16, "sof_ok": 1}
    values.update(fields)
    for prefix in ("body", "sof"):
        if prefix in values:
            sec, ns, subns = values.pop(prefix)
            values[prefix + "_sec"], values[prefix + "_ns"] = sec, ns
            if prefix == "sof":
                values["sof_subns"] = subns
    return values


def sync(seq, origin, sof, two_step=False, correction=0, **fields):
    return message(SYNC, seq, flags=TWO_STEP if two_step else 0, body=origin + (0,), sof=sof,
                   correction=correction, **fields)


def follow_up(seq, precise, correction=0, **fields):
    return message(FOLLOW_UP, seq, body=precise + (0,), correction=correction, sof=(0, 0, 0), **fields)


def delay_resp(seq, receive, correction=0, req_port=OWN, **fields):
    return message(DELAY_RESP, seq, body=receive + (0,), correction=correction, req_port=req_port,
                   sof=(0, 0, 0), **fields)


class Env:
    """One cycle per tick: outputs are read at the falling edge, then the next cycle's inputs are driven."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.cfg = {"enable": 1, "domain": 0, "learn": 0, "master_port": MASTER, "dreq_every": 1,
                    "dreq_timeout": 0, "dreq_seed": 0}
        self.epoch = 0
        self.meas = []
        self.requests = []
        self.sts = None
        # Transmitter stand-in
        self.tx_seq = 0
        self.tx_busy_until = -1
        self.tx_done_at = None
        self.tx_pending = None
        self.tx_delay = 6
        self.tx_ok = True
        self.tx_t3 = (100, 0, 0)
        self.tx_t3_epoch = 0
        # Status of the cycle before, for the event pulses
        self.prev_sts = None

    def drive_idle(self):
        dut = self.dut
        dut.msg_valid.value = 0
        dut.msg_flat.value = 0
        dut.dreq_busy.value = 0
        dut.dreq_sent_valid.value = 0
        dut.dreq_sent_seq.value = 0
        dut.dreq_done_valid.value = 0
        dut.done_flat.value = 0
        dut.own_port.value = OWN
        dut.tod_epoch.value = 0
        dut.cfg_flat.value = pack(CFG_LAYOUT, self.cfg)
        dut.csr_wr_en.value = 0
        dut.csr_wr_addr.value = 0
        dut.csr_wr_data.value = 0
        dut.csr_wr_strb.value = 0
        dut.csr_rd_en.value = 0
        dut.csr_rd_addr.value = 0

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.tx_busy_until = -1
        self.tx_pending = None
        self.prev_sts = None

    def read(self):
        dut = self.dut
        self.sts = unpack(STS_LAYOUT, int(dut.sts_flat.value))
        # Each event pulse rises with the counters it stands for, in every cycle
        if self.prev_sts is not None:
            moved = [name for name in CNT_NAMES if self.sts["cnt_" + name] != self.prev_sts["cnt_" + name]]
            discard = any(name in DISCARD_NAMES for name in moved)
            lost = any(name in ("DREQ_LOST", "DREQ_ABANDONED") for name in moved)
            assert (self.sts["evt_discard"], self.sts["evt_dreq_lost"]) == (int(discard), int(lost)), \
                f"cycle {self.cycle}: events {self.sts['evt_discard']}, {self.sts['evt_dreq_lost']} with {moved}"
        self.prev_sts = self.sts
        if int(dut.meas_valid.value):
            entry = unpack(MEAS_LAYOUT, int(dut.meas_flat.value))
            entry["cycle"] = self.cycle
            entry["last"] = {k: self.sts[k] for k, _ in LAST_LAYOUT}
            self.meas.append(entry)
        if int(dut.dreq_req_q.value):
            assert self.cycle - 1 > self.tx_busy_until, "request while the transmitter was busy"
            self.requests.append(self.cycle - 1)
            self.tx_pending = self.tx_seq
            self.tx_seq = (self.tx_seq + 1) & 0xFFFF
            self.tx_done_at = self.cycle + self.tx_delay if self.tx_delay is not None else None
            self.tx_busy_until = self.tx_done_at if self.tx_done_at is not None else 1 << 60

    async def tick(self, msg=None, restart=False, wr=None, rd=None):
        """Read this cycle's outputs, drive its inputs, and move to the next falling edge. wr is (address, data,
        strobes) and rd an address, for the register group."""
        dut = self.dut
        self.read()
        self.csr_rd_data = int(dut.csr_rd_data.value)
        self.csr_cfg = unpack(CFG_LAYOUT, int(dut.csr_cfg_flat.value))
        dut.csr_wr_en.value = 1 if wr is not None else 0
        if wr is not None:
            dut.csr_wr_addr.value, dut.csr_wr_data.value, dut.csr_wr_strb.value = wr
        dut.csr_rd_en.value = 1 if rd is not None else 0
        dut.csr_rd_addr.value = rd if rd is not None else 0
        dut.msg_valid.value = 1 if msg is not None else 0
        dut.msg_flat.value = pack(MSG_LAYOUT, msg) if msg is not None else 0
        cfg = dict(self.cfg, restart=1 if restart else 0)
        dut.cfg_flat.value = pack(CFG_LAYOUT, cfg)
        dut.tod_epoch.value = self.epoch
        sent = self.requests and self.requests[-1] == self.cycle - 1
        dut.dreq_sent_valid.value = 1 if sent else 0
        dut.dreq_sent_seq.value = self.tx_pending if sent else 0
        done = self.tx_pending is not None and self.tx_done_at == self.cycle
        dut.dreq_done_valid.value = 1 if done else 0
        if done:
            sec, ns, subns = self.tx_t3
            dut.done_flat.value = pack(DONE_LAYOUT, {"seq_id": self.tx_pending, "t3_sec": sec, "t3_ns": ns,
                                                     "t3_subns": subns, "epoch": self.tx_t3_epoch,
                                                     "ok": 1 if self.tx_ok else 0})
        else:
            dut.done_flat.value = 0
        dut.dreq_busy.value = 1 if self.cycle <= self.tx_busy_until else 0
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def send(self, msg, gap=4):
        await self.tick(msg)
        await self.idle(gap - 1)

    async def sent(self, msg):
        """Send one message and wait until its counters show."""
        await self.send(msg)
        await self.idle(3)

    async def write(self, address, data, strobes=0xF):
        await self.tick(wr=(address, data, strobes))

    async def read_reg(self, address):
        await self.tick(rd=address)
        await self.tick()
        return self.csr_rd_data

    def count(self, name):
        return self.sts["cnt_" + name]

    async def settle(self):
        await self.idle(20)


async def start(dut, **cfg):
    env = Env(dut)
    env.cfg.update(cfg)
    dut.rst_n.value = 0
    env.drive_idle()
    await FallingEdge(dut.clk)
    await env.reset()
    await env.idle(2)
    return env


def assert_counts(env, **expected):
    got = {name: env.count(name) for name in expected}
    assert got == expected, f"counters {got}, expected {expected}"


def assert_only(env, **expected):
    """Every counter not named is zero."""
    wrong = {name: env.count(name) for name in CNT_NAMES if env.count(name) != expected.get(name, 0)}
    assert not wrong, f"counters differ: {wrong}, expected {expected}"


@cocotb.test()
async def test_one_step(dut):
    """One-step Sync gives ms = t2 - (origin + correction) 13 cycles after the message."""
    env = await start(dut, dreq_every=0)
    correction = 3 * SUBNS // 2
    origin, sof = (100, 500), (100, 1200, 0x1234)
    start_cycle = env.cycle
    await env.send(sync(1, origin, sof, correction=correction))
    await env.settle()
    assert len(env.meas) == 1
    meas = env.meas[0]
    assert meas["cycle"] - start_cycle == 13, f"latency {meas['cycle'] - start_cycle}"
    t1 = units(*origin) + correction
    assert meas["ms"] == units(*sof) - t1
    assert (meas["coarse"], meas["sm_fresh"], meas["seq_id"], meas["log_interval"]) == (0, 0, 1, -16)
    last = meas["last"]
    assert (last["t1_sec"], last["t1_ns"], last["t1_subns"]) == from_units(t1)
    assert (last["t2_sec"], last["t2_ns"], last["t2_subns"]) == sof
    assert last["ms"] == meas["ms"]
    assert_only(env, SYNC=1, MEAS=1)


@cocotb.test()
async def test_two_step_and_exchange(dut):
    """Two-step pairing, a learned master, a Delay_Req at the seeded delay and a fresh sm on the next Sync."""
    env = await start(dut, learn=1, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3 = (201, 10, 0x100)
    sof = (200, 999_999_000, 7)
    await env.sent(sync(10, (0, 0), sof, two_step=True, correction=5 * SUBNS, src_port=OTHER_MASTER))
    assert env.sts["master_learned"] == 1 and env.sts["master_port"] == OTHER_MASTER
    assert env.sts["sync_pending"] == 1
    await env.send(follow_up(10, (200, 999_990_000), correction=-2 * SUBNS, src_port=OTHER_MASTER))
    await env.settle()
    assert len(env.meas) == 1
    t1 = units(200, 999_990_000) + 3 * SUBNS
    assert env.meas[0]["ms"] == units(*sof) - t1
    # The Sync decided in cycle d arms 0x10 & 0xFFF cycles, the request follows at d + 2 + 16
    assert len(env.requests) == 1
    await env.idle(10)
    assert env.sts["dreq_state"] == 3
    correction = 0x12345
    await env.send(delay_resp(0, (201, 20_000), correction=correction, src_port=OTHER_MASTER))
    await env.settle()
    assert env.sts["exchange_pending"] == 1
    await env.send(sync(11, (201, 40_000), (201, 41_000, 0), src_port=OTHER_MASTER))
    await env.settle()
    assert len(env.meas) == 2
    meas = env.meas[1]
    sm = units(201, 20_000) - correction - units(201, 10, 0x100)
    assert (meas["sm_fresh"], meas["sm"], meas["sm_seq_id"]) == (1, sm, 10)
    assert meas["ms"] == units(201, 41_000) - units(201, 40_000)
    last = meas["last"]
    assert (last["t3_sec"], last["t3_ns"], last["t3_subns"]) == (201, 10, 0x100)
    assert (last["t4_sec"], last["t4_ns"], last["t4_subns"]) == from_units(units(201, 20_000) - correction)
    assert last["sm"] == sm and last["sm_fresh"] == 1
    assert_only(env, SYNC=2, FOLLOW_UP=1, DELAY_RESP=1, MEAS=2, DREQ=2)


@cocotb.test()
async def test_request_delay(dut):
    """The delay is the LFSR masked to 2^(28 + L) - 1, and the LFSR steps once per arming."""
    seed = 0x0000_0235
    env = await start(dut, dreq_seed=seed, dreq_every=2)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = 4
    state = seed
    for index in range(4):
        await env.send(sync(2 * index, (0, 0), (0, 0, 0), log_interval=-20))
        assert len(env.requests) == index, "request before the Nth Sync"
        decide = env.cycle + 3
        await env.send(sync(2 * index + 1, (0, 0), (0, 0, 0), log_interval=-20))
        delay = state & 0xFF
        state = lfsr_step(state)
        await env.idle(delay + 8)
        assert len(env.requests) == index + 1
        assert env.requests[-1] == decide + 2 + delay, f"request at {env.requests[-1]}, decided {decide}"
    assert_counts(env, DREQ=4, DREQ_LOST=3)


@cocotb.test()
async def test_discards(dut):
    """Each discard reason moves its own counter and nothing else."""
    env = await start(dut, dreq_every=0, domain=5)
    base = dict(domain=5)
    await env.sent(sync(1, (0, 0), (0, 1, 0), domain=4))
    assert_only(env, DOMAIN=1)
    await env.sent(sync(1, (0, 0), (0, 1, 0), src_port=OTHER_MASTER, **base))
    assert_only(env, DOMAIN=1, MASTER=1)
    await env.sent(sync(1, (0, 0), (0, 1, 0), sof_ok=0, **base))
    assert_only(env, DOMAIN=1, MASTER=1, SOF_BAD=1)
    await env.send(sync(5, (0, 0), (0, 1, 0), two_step=True, **base))
    await env.send(sync(5, (0, 0), (0, 1, 0), two_step=True, **base))
    await env.send(sync(4, (0, 0), (0, 1, 0), **base))
    await env.send(sync(5 + 0x8000, (0, 0), (0, 1, 0), **base))
    await env.idle(4)
    assert_only(env, DOMAIN=1, MASTER=1, SOF_BAD=1, SYNC=1, DUPLICATE=1, STALE=2)
    # Sync 6 replaces Sync 5 whose Follow_Up never came, and Follow_Up 5 then has no Sync
    await env.send(sync(6, (0, 0), (0, 1, 0), two_step=True, **base))
    await env.send(follow_up(5, (0, 0), **base))
    await env.idle(4)
    assert_only(env, DOMAIN=1, MASTER=1, SOF_BAD=1, SYNC=2, DUPLICATE=1, STALE=2, SYNC_NO_FUP=1, FUP_NO_SYNC=1)
    assert env.sts["sync_pending"] == 1
    await env.send(follow_up(6, (0, 0), **base))
    await env.send(follow_up(6, (0, 0), **base))
    await env.send(follow_up(6, (0, 0), src_port=OTHER_MASTER, **base))
    await env.send(delay_resp(0, (0, 0), req_port=OTHER_MASTER, **base))
    await env.send(delay_resp(0, (0, 0), **base))
    await env.settle()
    assert_only(env, DOMAIN=1, MASTER=2, SOF_BAD=1, SYNC=2, DUPLICATE=2, STALE=2, SYNC_NO_FUP=1,
                FUP_NO_SYNC=1, FOLLOW_UP=1, MEAS=1, RESP_PORT=1, RESP_UNKNOWN=1)
    assert len(env.meas) == 1


@cocotb.test()
async def test_expiry_abandon_timeout(dut):
    """An unanswered request is lost at the next due time, an abandoned one is counted once, and the timeout
    ends a request exactly T cycles after it."""
    env = await start(dut, dreq_seed=1)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = 3
    await env.send(sync(1, (0, 0), (0, 0, 0)))
    await env.idle(10)
    assert env.requests and env.sts["dreq_state"] == 3
    await env.send(sync(2, (0, 0), (0, 0, 0)))
    await env.idle(10)
    assert len(env.requests) == 2
    assert_counts(env, DREQ=2, DREQ_LOST=1, DREQ_ABANDONED=0)
    # A response for the expired request is unknown
    await env.send(delay_resp(0, (0, 0)))
    await env.idle(4)
    assert_counts(env, RESP_UNKNOWN=1)
    # Abandoned by the transmitter
    env.tx_ok = False
    await env.send(sync(3, (0, 0), (0, 0, 0)))
    await env.idle(10)
    assert_counts(env, DREQ=3, DREQ_LOST=2, DREQ_ABANDONED=1)
    await env.send(sync(4, (0, 0), (0, 0, 0)))
    await env.idle(10)
    assert_counts(env, DREQ=4, DREQ_LOST=2, DREQ_ABANDONED=2)
    # Timeout of 7 cycles, with the transmitter never reporting
    env.tx_ok = True
    env.cfg["dreq_timeout"] = 7
    env.tx_delay = None
    await env.send(sync(5, (0, 0), (0, 0, 0)))
    for _ in range(20):
        await env.tick()
        if env.count("DREQ_LOST") == 3:
            break
    # Request in cycle q, lost in q + 7, counted from q + 9
    assert env.cycle - 1 == env.requests[-1] + 9, f"lost seen at {env.cycle - 1}, request {env.requests[-1]}"
    assert env.sts["dreq_state"] == 0


@cocotb.test()
async def test_coarse(dut):
    """Seconds of t2 and t1 more than one apart give a normalized coarse value and nothing else."""
    env = await start(dut, dreq_every=0)
    await env.send(sync(1, (50, 250_000_000), (100, 0, 0), correction=SUBNS // 2))
    await env.send(sync(2, (10, 1), (5, 0, 0)))
    await env.settle()
    assert len(env.meas) == 2
    first, second = env.meas
    assert (first["coarse"], first["coarse_sec"], first["coarse_ns"], first["coarse_subns"]) == \
        (1, 49, 749_999_999, 0x8000)
    assert (first["ms"], first["sm"], first["sm_fresh"]) == (0, 0, 0)
    assert (second["coarse"], second["coarse_sec"], second["coarse_ns"], second["coarse_subns"]) == \
        (1, -6, 999_999_999, 0)
    assert_only(env, SYNC=2, MEAS=2, COARSE=2)


@cocotb.test()
async def test_epoch(dut):
    """A step while the Follow_Up is in flight discards that measurement, and an exchange from an older epoch is
    dropped at the next measurement."""
    env = await start(dut, dreq_seed=2)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3_epoch = 0
    env.tx_t3 = (0, 50, 0)
    await env.send(sync(1, (0, 0), (0, 10, 0), two_step=True))
    env.epoch = 1
    await env.idle(4)
    await env.send(follow_up(1, (0, 0)))
    await env.settle()
    assert env.meas == []
    assert_counts(env, EPOCH_SYNC=1, FOLLOW_UP=1)
    assert env.sts["dreq_state"] == 3
    await env.send(delay_resp(0, (0, 100)))
    await env.settle()
    await env.send(sync(2, (0, 0), (0, 10, 0), sof_epoch=1))
    await env.settle()
    assert len(env.meas) == 1
    assert (env.meas[0]["sm_fresh"], env.meas[0]["sm"], env.meas[0]["epoch"]) == (0, 0, 1)
    assert_counts(env, EPOCH_DELAY=1, DELAY_RESP=1, MEAS=1)


@cocotb.test()
async def test_restart_mid_exchange(dut):
    """A restart ends the outstanding request without a count, forgets the learned master and the pending Sync."""
    env = await start(dut, learn=1, dreq_seed=3)
    await env.tick(restart=True)
    await env.idle(2)
    await env.send(sync(1, (0, 0), (0, 10, 0), two_step=True))
    await env.idle(20)
    assert env.sts["dreq_state"] == 3 and env.sts["master_learned"] == 1 and env.sts["sync_pending"] == 1
    await env.tick(restart=True)
    await env.idle(3)
    assert env.sts["dreq_state"] == 0 and env.sts["master_learned"] == 0 and env.sts["sync_pending"] == 0
    await env.send(follow_up(1, (0, 0)))
    await env.send(delay_resp(0, (0, 100)))
    await env.settle()
    assert_only(env, SYNC=1, DREQ=1, MASTER=2)
    # Learning again from the first Sync
    await env.send(sync(1, (0, 0), (0, 10, 0), two_step=True, src_port=OTHER_MASTER))
    await env.send(follow_up(1, (0, 0), src_port=OTHER_MASTER))
    await env.settle()
    assert len(env.meas) == 1 and env.sts["master_port"] == OTHER_MASTER


@cocotb.test()
async def test_restart_voids_queue(dut):
    """A message in the restart cycle, and those not yet decided, are dropped without a count."""
    env = await start(dut, dreq_every=0)
    await env.tick(sync(1, (0, 0), (0, 10, 0)))
    await env.tick(sync(2, (0, 0), (0, 10, 0)))
    await env.tick(restart=True)
    await env.settle()
    # Message 1 was popped in its next cycle and compared in the one after, which was the restart cycle
    assert_only(env)
    assert env.meas == []


@cocotb.test()
async def test_line_rate(dut):
    """Messages every four cycles, the parser's closest spacing, are each counted exactly once. The engine's
    assertion on its queue checks that none finds it full."""
    rng = random.Random(SEED)
    env = await start(dut, dreq_every=0)
    sent = 300
    for seq in range(sent):
        if rng.random() < 0.5:
            msg = sync(seq, (0, 0), (0, 10, 0))
        else:
            msg = sync(seq, (0, 0), (0, 10, 0), domain=1)
        await env.send(msg, gap=4)
    await env.settle()
    assert env.count("SYNC") + env.count("DOMAIN") == sent
    assert len(env.meas) == env.count("SYNC")
    assert_only(env, SYNC=env.count("SYNC"), DOMAIN=env.count("DOMAIN"), MEAS=env.count("SYNC"))


@cocotb.test()
async def test_reset_mid_exchange(dut):
    """A reset in mid-exchange clears everything, and a message in the first cycle after it is taken."""
    env = await start(dut, dreq_seed=1)
    await env.tick(restart=True)
    await env.send(sync(1, (0, 0), (0, 10, 0), two_step=True))
    await env.idle(8)
    assert env.sts["dreq_state"] != 0
    await env.reset(cycles=1)
    await env.tick(sync(7, (0, 0), (0, 10, 0)))
    await env.settle()
    # Reset loads the default LFSR seed, whose first delay (0xD4C cycles) is longer than this test
    assert_only(env, SYNC=1, MEAS=1)
    assert len(env.meas) == 1 and env.meas[0]["seq_id"] == 7


# Register offsets from the C header
REGS = RegisterMap().values
REG = {name: REGS["LH_ENGINE_" + name] for name in (
    "CTRL", "DOMAIN", "MASTER_CLOCK_LO", "MASTER_CLOCK_HI", "MASTER_PORT", "DREQ_EVERY", "DREQ_TIMEOUT", "DREQ_SEED",
    "STATUS", "MASTER_USE_CLOCK_LO", "MASTER_USE_CLOCK_HI", "MASTER_USE_PORT", "CNT_BASE", "LAST_T1_NS")}
REG["CNT"] = REG.pop("CNT_BASE")
REG["LAST"] = REG.pop("LAST_T1_NS")
assert REGS["LH_ENGINE_CNT_COUNT"] == len(CNT_NAMES)
assert all(REGS["LH_ENGINE_CNT_" + name] == REG["CNT"] + 4 * index for index, name in enumerate(CNT_NAMES))


def last_words(last):
    words = []
    for prefix in ("t1_", "t2_", "t3_", "t4_"):
        words += [last[prefix + "ns"], last[prefix + "sec"] & 0xFFFFFFFF, last[prefix + "sec"] >> 32,
                  last[prefix + "subns"]]
    words += [last["ms"] & 0xFFFFFFFF, (last["ms"] >> 32) & 0xFFFFFFFF, last["sm"] & 0xFFFFFFFF,
              (last["sm"] >> 32) & 0xFFFFFFFF, (last["sm_seq_id"] << 16) | last["seq_id"],
              ((last["log_interval"] & 0xFF) << 8) | (last["epoch"] << 4) | (last["sm_fresh"] << 1) | last["coarse"]]
    return words


@cocotb.test()
async def test_registers(dut):
    """Register reset values, writes with strobes, the master commit, the restart pulse, counters, status, the
    latched groups and unmapped words."""
    env = await start(dut, dreq_every=0)
    expected = {"CTRL": 0x2, "DOMAIN": 0, "MASTER_CLOCK_LO": 0, "MASTER_CLOCK_HI": 0, "MASTER_PORT": 0,
                "DREQ_EVERY": 1, "DREQ_TIMEOUT": 0, "DREQ_SEED": LFSR_SEED_DEFAULT}
    for name, value in expected.items():
        got = await env.read_reg(REG[name])
        assert got == value, f"{name} reads {got:#x} after reset, expected {value:#x}"
    assert env.csr_cfg["enable"] == 0 and env.csr_cfg["learn"] == 1 and env.csr_cfg["dreq_seed"] == LFSR_SEED_DEFAULT

    # Settings and byte strobes
    await env.write(REG["CTRL"], 0x1)
    await env.write(REG["DOMAIN"], 0x1234_5677)
    await env.write(REG["DREQ_EVERY"], 0x0000_0103)
    await env.write(REG["DREQ_TIMEOUT"], 0x1122_3344)
    await env.write(REG["DREQ_TIMEOUT"], 0xAABB_CCDD, 0b0010)
    await env.write(REG["DREQ_SEED"], 0x5)
    await env.tick()
    cfg = env.csr_cfg
    assert (cfg["enable"], cfg["learn"], cfg["domain"], cfg["dreq_every"], cfg["dreq_timeout"], cfg["dreq_seed"]) == \
        (1, 0, 0x77, 0x03, 0x1122_CC44, 0x5), cfg
    assert await env.read_reg(REG["DOMAIN"]) == 0x77
    assert await env.read_reg(REG["DREQ_TIMEOUT"]) == 0x1122_CC44

    # The master identity commits on the port word
    await env.write(REG["MASTER_CLOCK_LO"], 0x33_4455 << 8 | 0x66)
    await env.write(REG["MASTER_CLOCK_HI"], 0x0011_22FF)
    await env.tick()
    assert env.csr_cfg["master_port"] == 0
    await env.write(REG["MASTER_PORT"], 0xABCD_0007)
    await env.tick()
    assert env.csr_cfg["master_port"] == (0x0011_22FF << 48) | (0x3344_5566 << 16) | 0x0007
    assert await env.read_reg(REG["MASTER_PORT"]) == 0x0007
    assert await env.read_reg(REG["MASTER_CLOCK_LO"]) == 0x3344_5566

    # Restart: one pulse in the cycle after the write, and the bit reads as zero
    await env.tick(wr=(REG["CTRL"], 0x101, 0xF))
    pulses = []
    for _ in range(3):
        await env.tick()
        pulses.append(env.csr_cfg["restart"])
    assert pulses == [1, 0, 0], pulses
    assert await env.read_reg(REG["CTRL"]) == 0x1

    # Counters and the last measurement, from the engine's status
    await env.send(sync(1, (100, 500), (100, 1200, 0x1234), correction=SUBNS))
    await env.send(sync(2, (0, 0), (0, 0, 0), domain=3))
    await env.settle()
    for index, name in enumerate(CNT_NAMES):
        got = await env.read_reg(REG["CNT"] + 4 * index)
        assert got == env.count(name), f"counter {name} reads {got}, status {env.count(name)}"
    assert env.count("SYNC") == 1 and env.count("DOMAIN") == 1
    first = dict(env.meas[-1]["last"])
    words = [await env.read_reg(REG["LAST"])]
    # A newer measurement does not change the latched words
    await env.send(sync(2, (101, 500), (101, 900, 0)))
    await env.settle()
    assert env.meas[-1]["last"]["seq_id"] == 2
    for index in range(1, 22):
        words.append(await env.read_reg(REG["LAST"] + 4 * index))
    assert words == last_words(first), f"{[hex(w) for w in words]} {first}"
    again = [await env.read_reg(REG["LAST"] + 4 * index) for index in range(22)]
    assert again == last_words(env.meas[-1]["last"])

    # Status and the identity in use
    status = await env.read_reg(REG["STATUS"])
    assert status & 0x3 == 0x1, hex(status)
    use = [await env.read_reg(REG["MASTER_USE_CLOCK_LO"] + 4 * index) for index in range(3)]
    port = env.sts["master_port"]
    assert use == [(port >> 16) & 0xFFFFFFFF, port >> 48, port & 0xFFFF]

    # Words of the group that hold no register, and a word outside it
    for address in (0x830, 0x83C, 0x890, 0x894, 0x8FC, 0x958, 0x9FC, 0x0A00, 0x07FC):
        assert await env.read_reg(address) == 0, hex(address)


@cocotb.test()
async def test_resp_meets_due(dut):
    """A Delay_Resp decided in the cycle the next request falls due completes its request, and one decided a cycle
    later finds the request already lost."""
    env = await start(dut, dreq_seed=0x40)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3 = (0, 50, 0)
    delays = [0x40, lfsr_step(0x40) & 0xFFF, lfsr_step(lfsr_step(0x40)) & 0xFFF]
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.idle(delays[0] + 20)
    assert env.sts["dreq_state"] == 3 and len(env.requests) == 1

    # Sync in cycle s is decided in s + 3 and the request falls due in s + 4 + D; a message in cycle r is
    # decided in r + 3
    before = meetings(dut)
    start_cycle = env.cycle
    await env.tick(sync(2, (0, 0), (0, 10, 0)))
    await env.idle(start_cycle + 1 + delays[1] - env.cycle)
    await env.tick(delay_resp(0, (0, 100)))
    await env.settle()
    assert_met(dut, before, meet_resp_due=1)
    assert_counts(env, DELAY_RESP=1, DREQ_LOST=0, DREQ=2, RESP_UNKNOWN=0)
    assert env.sts["exchange_pending"] == 1
    # The request pulse follows the due cycle, which is the response's decision cycle
    assert env.requests[1] == start_cycle + 5 + delays[1], (env.requests, start_cycle)
    await env.idle(20)
    assert env.sts["dreq_state"] == 3

    start_cycle = env.cycle
    await env.tick(sync(3, (0, 0), (0, 10, 0)))
    await env.idle(start_cycle + 2 + delays[2] - env.cycle)
    await env.tick(delay_resp(1, (0, 100)))
    await env.settle()
    assert_counts(env, DELAY_RESP=1, DREQ_LOST=1, DREQ=3, RESP_UNKNOWN=1)
    assert_met(dut, before, meet_resp_due=1)


MEETINGS = ("meet_restart_decide", "meet_resp_due", "meet_resp_timeout", "meet_done_due", "meet_done_timeout",
            "meet_resp_done")


def meetings(dut):
    return {name: int(getattr(dut, name).value) for name in MEETINGS}


def assert_met(dut, before, **expected):
    """The harness probes saw exactly the named meetings since before, each in one cycle."""
    after = meetings(dut)
    got = {name: after[name] - before[name] for name in MEETINGS}
    want = {name: expected.get(name, 0) for name in MEETINGS}
    assert got == want, f"meetings {got}, expected {want}"


@cocotb.test()
async def test_timeout_lowered(dut):
    """A timeout lowered to the age of the outstanding request or below ends it in the first cycle the engine
    sees the new value, and one lowered to a value above the age ends it when the age reaches that value."""
    env = await start(dut, dreq_seed=1)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = None

    async def one_request(seq):
        env.tx_busy_until = -1
        env.cfg["dreq_timeout"] = 0
        lost = env.count("DREQ_LOST")
        await env.send(sync(seq, (0, 0), (0, 0, 0)))
        await env.idle(8)
        assert env.requests and env.sts["dreq_state"] == 2 and env.count("DREQ_LOST") == lost
        return env.requests[-1], lost

    async def lower_at(request, age, timeout):
        """Write the timeout in the cycle the request is age cycles old, and return the harness cycle then."""
        await env.idle(request + age - env.cycle)
        env.cfg["dreq_timeout"] = timeout
        written = int(dut.cycles.value)
        await env.tick()
        return written

    # Below the age: lost in the cycle of the write
    request, lost = await one_request(1)
    written = await lower_at(request, 50, 20)
    assert int(dut.expire_cycle.value) == written, (int(dut.expire_cycle.value), written)
    await env.tick()
    assert env.sts["dreq_state"] == 0
    await env.idle(2)
    assert_counts(env, DREQ_LOST=lost + 1, DREQ_ABANDONED=0)

    # Equal to the age
    request, lost = await one_request(2)
    written = await lower_at(request, 30, 30)
    assert int(dut.expire_cycle.value) == written
    await env.idle(3)
    assert_counts(env, DREQ_LOST=lost + 1)

    # Above the age: lost at request + 40
    request, lost = await one_request(3)
    written = await lower_at(request, 10, 40)
    await env.idle(45)
    assert int(dut.expire_cycle.value) == written + 30, (int(dut.expire_cycle.value), written)
    assert_counts(env, DREQ_LOST=lost + 1)
    assert env.sts["dreq_state"] == 0


@cocotb.test()
async def test_restart_meets_decision(dut):
    """A restart in the cycle a Sync is decided wins: the Sync leaves no count, no master, no measurement and
    no timer, and the same Sync afterwards is accepted as the first one."""
    env = await start(dut, learn=1, dreq_seed=0x30)
    await env.tick(restart=True)
    await env.idle(2)
    before = meetings(dut)
    # A message in cycle m is decided in m + 3
    await env.tick(sync(1, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    await env.idle(2)
    await env.tick(restart=True)
    await env.settle()
    assert_met(dut, before, meet_restart_decide=1)
    assert_only(env)
    assert env.meas == [] and env.requests == []
    assert (env.sts["master_learned"], env.sts["dreq_armed"], env.sts["dreq_due"]) == (0, 0, 0)

    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.settle()
    assert_met(dut, before, meet_restart_decide=1)
    assert_only(env, SYNC=1, MEAS=1)
    assert env.sts["master_port"] == MASTER and env.sts["dreq_armed"] == 1


@cocotb.test()
async def test_resp_meets_timeout(dut):
    """A Delay_Resp decided in the cycle the timeout ends its request completes it, and nothing is lost."""
    timeout = 40
    env = await start(dut, dreq_seed=0x10, dreq_timeout=timeout)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = 3
    env.tx_t3 = (0, 50, 0)
    before = meetings(dut)
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.idle(0x10 + 8)
    assert len(env.requests) == 1 and env.sts["dreq_state"] == 3
    request = env.requests[0]
    # Decided in r + 3 = request + timeout
    await env.idle(request + timeout - 3 - env.cycle)
    await env.tick(delay_resp(0, (0, 100)))
    await env.settle()
    assert_met(dut, before, meet_resp_timeout=1)
    assert_counts(env, DELAY_RESP=1, DREQ_LOST=0, DREQ=1, RESP_UNKNOWN=0)
    assert env.sts["exchange_pending"] == 1 and env.sts["dreq_state"] == 0


async def done_at_timeout(dut, ok):
    timeout = 40
    env = await start(dut, dreq_seed=0x10, dreq_timeout=timeout)
    await env.tick(restart=True)
    await env.idle(2)
    # The report comes tx_delay cycles after the cycle that follows the request
    env.tx_delay = timeout - 1
    env.tx_ok = ok
    before = meetings(dut)
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.idle(0x10 + timeout + 10)
    assert len(env.requests) == 1
    assert_met(dut, before, meet_done_timeout=1)
    assert env.sts["dreq_state"] == 0
    return env


async def done_at_due(dut, ok):
    seed = 0x40
    env = await start(dut, dreq_seed=seed)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = None
    env.tx_ok = ok
    before = meetings(dut)
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.idle(seed + 10)
    assert len(env.requests) == 1 and env.sts["dreq_state"] == 2
    # Sync in cycle s falls due in s + 4 + D, and the transmitter reports in that cycle
    delay = lfsr_step(seed) & 0xFFF
    start_cycle = env.cycle
    env.tx_done_at = env.tx_busy_until = start_cycle + 4 + delay
    await env.tick(sync(2, (0, 0), (0, 10, 0)))
    await env.idle(delay + 10)
    assert_met(dut, before, meet_done_due=1)
    assert env.requests[1] == start_cycle + 5 + delay, (env.requests, start_cycle)
    return env


@cocotb.test()
async def test_abandon_meets_timeout(dut):
    """An abandon report in the cycle of the timeout is counted once, as abandoned."""
    env = await done_at_timeout(dut, ok=False)
    assert_counts(env, DREQ=1, DREQ_LOST=0, DREQ_ABANDONED=1)


@cocotb.test()
async def test_sent_meets_timeout(dut):
    """A t3 report in the cycle of the timeout is too late: the request is counted lost and its response is
    unknown."""
    env = await done_at_timeout(dut, ok=True)
    assert_counts(env, DREQ=1, DREQ_LOST=1, DREQ_ABANDONED=0)
    await env.sent(delay_resp(0, (0, 100)))
    assert_counts(env, DELAY_RESP=0, RESP_UNKNOWN=1)


@cocotb.test()
async def test_abandon_meets_due(dut):
    """An abandon report in the cycle the next request falls due is counted once, as abandoned, and the new
    request follows."""
    env = await done_at_due(dut, ok=False)
    assert_counts(env, DREQ=2, DREQ_LOST=0, DREQ_ABANDONED=1)


@cocotb.test()
async def test_sent_meets_due(dut):
    """A t3 report in the cycle the next request falls due is counted lost, and its t3 is not used."""
    env = await done_at_due(dut, ok=True)
    assert_counts(env, DREQ=2, DREQ_LOST=1, DREQ_ABANDONED=0)
    assert env.sts["dreq_state"] != 3
    await env.sent(delay_resp(0, (0, 100)))
    assert_counts(env, DELAY_RESP=0, RESP_UNKNOWN=1)


@cocotb.test()
async def test_range_errors(dut):
    """A correction sum of one second or more, a sum that overflows 64 bits, a t1 before time zero and an sm across
    more than one second are range errors, each counted once with evt_discard, with no measurement or exchange."""
    env = await start(dut, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    second = units(1, 0)
    env.tx_t3 = (100, 0, 0)
    await env.send(sync(1, (10, 0), (10, 5, 0), correction=second - 1))
    env.cfg["dreq_every"] = 0
    await env.send(sync(2, (10, 0), (11, 0, 0), correction=second))
    await env.send(sync(3, (10, 0), (9, 0, 0), correction=-second))
    await env.send(sync(4, (0, 5), (0, 10, 0), correction=-6 * SUBNS))
    # Both corrections at the top of the range wrap to -2 subns, which only the overflow test catches
    top = (1 << 63) - 1
    await env.send(sync(5, (10, 0), (10, 5, 0), two_step=True, correction=top))
    await env.send(follow_up(5, (10, 0), correction=top))
    await env.settle()
    assert [meas["seq_id"] for meas in env.meas] == [1]
    assert env.meas[0]["ms"] == units(10, 5) - (units(10, 0) + second - 1)
    assert_only(env, SYNC=5, FOLLOW_UP=1, MEAS=1, RANGE=4, DREQ=1)

    # t4 two seconds after t3
    assert env.sts["dreq_state"] == 3
    await env.send(delay_resp(0, (102, 0)))
    await env.settle()
    assert env.sts["exchange_pending"] == 0 and env.sts["dreq_state"] == 0
    assert_only(env, SYNC=5, FOLLOW_UP=1, MEAS=1, RANGE=5, DREQ=1, DELAY_RESP=1)
    await env.send(sync(6, (10, 0), (10, 5, 0)))
    await env.settle()
    assert (env.meas[-1]["sm_fresh"], env.meas[-1]["sm"]) == (0, 0)


@cocotb.test()
async def test_resp_meets_done(dut):
    """A Delay_Resp decided in the cycle the transmitter reports t3 for its request sees the request still SENT, so
    it is unknown, and the request waits in TIMED for the next response."""
    env = await start(dut, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = None
    env.tx_t3 = (0, 50, 0)
    before = meetings(dut)
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.idle(0x10 + 8)
    assert len(env.requests) == 1 and env.sts["dreq_state"] == 2
    # A message in cycle r is decided in r + 3, the cycle of the report
    env.tx_done_at = env.tx_busy_until = env.cycle + 3
    await env.tick(delay_resp(0, (0, 100)))
    await env.idle(6)
    assert_met(dut, before, meet_resp_done=1)
    assert env.sts["dreq_state"] == 3
    assert_only(env, SYNC=1, MEAS=1, DREQ=1, RESP_UNKNOWN=1)
    await env.send(delay_resp(0, (0, 100)))
    await env.settle()
    assert env.sts["dreq_state"] == 0 and env.sts["exchange_pending"] == 1
    assert_only(env, SYNC=1, MEAS=1, DREQ=1, RESP_UNKNOWN=1, DELAY_RESP=1)


@cocotb.test()
async def test_coarse_keeps_exchange(dut):
    """A coarse measurement leaves the pending exchange in place, and the next normal one carries it fresh."""
    env = await start(dut, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3 = (100, 10, 0)
    await env.send(sync(1, (100, 0), (100, 5, 0)))
    env.cfg["dreq_every"] = 0
    await env.idle(0x10 + 12)
    assert len(env.requests) == 1 and env.sts["dreq_state"] == 3
    await env.send(delay_resp(0, (100, 400)))
    await env.settle()
    assert env.sts["exchange_pending"] == 1
    await env.send(sync(2, (50, 0), (100, 0, 0)))
    await env.settle()
    assert env.meas[-1]["coarse"] == 1 and env.sts["exchange_pending"] == 1
    await env.send(sync(3, (100, 1000), (100, 3000, 0)))
    await env.settle()
    meas = env.meas[-1]
    sm = units(100, 400) - units(100, 10)
    assert (meas["coarse"], meas["sm_fresh"], meas["sm"], meas["sm_seq_id"]) == (0, 1, sm, 1)
    assert env.sts["exchange_pending"] == 0
    assert_only(env, SYNC=3, DELAY_RESP=1, MEAS=3, COARSE=1, DREQ=1)


@cocotb.test()
async def test_newer_exchange_replaces(dut):
    """Two exchanges before a measurement: the newer replaces the pending one and the measurement carries it."""
    env = await start(dut, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3 = (0, 50, 0)
    await env.send(sync(1, (0, 0), (0, 10, 0), two_step=True))
    await env.idle(0x10 + 12)
    assert env.sts["dreq_state"] == 3
    await env.send(delay_resp(0, (0, 100)))
    await env.settle()
    assert env.sts["exchange_pending"] == 1
    env.tx_t3 = (0, 60, 0)
    await env.send(sync(2, (0, 0), (0, 10, 0), two_step=True))
    await env.idle(lfsr_step(0x10) + 12)
    assert env.sts["dreq_state"] == 3
    await env.send(delay_resp(1, (0, 200)))
    await env.settle()
    await env.send(follow_up(2, (0, 0)))
    await env.settle()
    assert len(env.meas) == 1
    meas = env.meas[0]
    assert (meas["sm_fresh"], meas["sm"], meas["sm_seq_id"], meas["ms"]) == (1, 140 * SUBNS, 2, 10 * SUBNS)
    assert env.sts["exchange_pending"] == 0
    assert_only(env, SYNC=2, SYNC_NO_FUP=1, FOLLOW_UP=1, DELAY_RESP=2, MEAS=1, DREQ=2)


@cocotb.test()
async def test_pending_sync_replaced_across_step(dut):
    """Sync n + 1 replaces pending Sync n with a step between them: n is counted without its Follow_Up, and n + 1
    pends with its own epoch, so its Follow_Up gives a measurement in that epoch."""
    env = await start(dut, dreq_every=0)
    await env.send(sync(1, (0, 0), (5, 10, 0), two_step=True))
    env.epoch = 1
    await env.idle(4)
    await env.send(sync(2, (0, 0), (5, 20, 0), two_step=True, sof_epoch=1))
    await env.send(follow_up(1, (5, 0)))
    await env.send(follow_up(2, (5, 0)))
    await env.settle()
    assert len(env.meas) == 1
    meas = env.meas[0]
    assert (meas["seq_id"], meas["epoch"], meas["ms"]) == (2, 1, 20 * SUBNS)
    assert_only(env, SYNC=2, SYNC_NO_FUP=1, FUP_NO_SYNC=1, FOLLOW_UP=1, MEAS=1)


@cocotb.test()
async def test_enable_low(dut):
    """While enable is low the engine takes no message, requests nothing and ignores the transmitter, the counters
    keep their values, and with enable high again it starts as after a restart."""
    env = await start(dut, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = None
    await env.send(sync(1, (0, 0), (0, 10, 0), two_step=True))
    await env.idle(0x10 + 8)
    assert len(env.requests) == 1 and env.sts["dreq_state"] == 2 and env.sts["sync_pending"] == 1
    env.cfg["enable"] = 0
    await env.tick()
    env.tx_done_at = env.tx_busy_until = env.cycle + 2
    await env.send(follow_up(1, (0, 0)))
    await env.send(sync(2, (0, 0), (0, 10, 0)))
    await env.idle(0x10 + 20)
    assert len(env.requests) == 1 and env.meas == []
    assert (env.sts["dreq_state"], env.sts["sync_pending"], env.sts["dreq_armed"], env.sts["dreq_due"]) == (0, 0, 0, 0)
    assert_only(env, SYNC=1, DREQ=1)
    env.cfg["enable"] = 1
    await env.idle(2)
    start_cycle = env.cycle
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await env.idle(0x10 + 10)
    assert len(env.meas) == 1
    # The LFSR starts again from the seed
    assert env.requests[1] == start_cycle + 5 + 0x10, (env.requests, start_cycle)
    assert_only(env, SYNC=2, DREQ=2, MEAS=1)


@cocotb.test()
async def test_delay_mask_bounds(dut):
    """The delay mask is 2^k - 1 with k = 28 + L held to 0..32, at both ends and across them."""
    env = await start(dut, dreq_every=0)
    cases = ((-128, 0), (-29, 0), (-28, 0), (-27, 1), (-16, 12), (0, 28), (3, 31), (4, 32), (5, 32), (127, 32))
    for seq, (log_interval, k) in enumerate(cases):
        await env.sent(sync(seq, (0, 0), (0, 10, 0), log_interval=log_interval))
        mask = int(dut.sync_mask.value)
        assert mask == (1 << k) - 1, f"L {log_interval}: mask {mask:#x}, expected k = {k}"
    await env.settle()
    assert_only(env, SYNC=len(cases), MEAS=len(cases))


@cocotb.test()
async def test_learn_and_sequence_bounds(dut):
    """A Sync with a bad SOF still teaches the master. Across the 16-bit wrap a sequenceId 0x7FFF ahead is new, one
    0x8000 ahead is stale and the same one is a duplicate."""
    env = await start(dut, learn=1, dreq_every=0)
    await env.tick(restart=True)
    await env.idle(2)
    first = 0xFFF0
    await env.sent(sync(first, (0, 0), (0, 10, 0), sof_ok=0, src_port=OTHER_MASTER))
    assert env.sts["master_learned"] == 1 and env.sts["master_port"] == OTHER_MASTER
    assert_only(env, SOF_BAD=1)
    await env.sent(sync(first, (0, 0), (0, 10, 0)))
    await env.sent(sync(first, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    ahead = (first + 0x7FFF) & 0xFFFF
    await env.sent(sync(ahead, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    await env.sent(sync((ahead + 0x8000) & 0xFFFF, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    await env.sent(sync(ahead, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    await env.settle()
    assert [meas["seq_id"] for meas in env.meas] == [first, ahead]
    assert_only(env, SOF_BAD=1, MASTER=1, SYNC=2, MEAS=2, STALE=1, DUPLICATE=1)


@cocotb.test()
async def test_restart_meets_result(dut):
    """A restart in the cycle a measurement leaves the arithmetic pipeline drops it with no count and no status
    change, and one a cycle later finds the measurement already out and counted."""
    for offset, seen in ((12, 0), (13, 1)):
        env = await start(dut, dreq_every=0)
        start_cycle = env.cycle
        await env.tick(sync(1, (0, 0), (0, 10, 0)))
        await env.idle(start_cycle + offset - env.cycle)
        await env.tick(restart=True)
        await env.settle()
        assert len(env.meas) == seen, f"restart at m + {offset}: {len(env.meas)} measurements"
        assert_only(env, SYNC=1, MEAS=seen)
        assert env.sts["seq_id"] == seen


@cocotb.test()
async def test_reset_clears_status(dut):
    """A one-cycle reset with a master learned, a Sync pending, an exchange pending and a current one, and the timer
    armed leaves every status field, counter and last-measurement word at zero, and the LFSR at its reset seed."""
    env = await start(dut, learn=1, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3 = (0, 50, 0)
    await env.send(sync(1, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    await env.idle(0x10 + 12)
    await env.send(delay_resp(0, (0, 100), src_port=OTHER_MASTER))
    await env.settle()
    await env.send(sync(2, (0, 0), (0, 10, 0), src_port=OTHER_MASTER))
    await env.idle(lfsr_step(0x10) + 12)
    await env.send(delay_resp(1, (0, 120), src_port=OTHER_MASTER))
    await env.settle()
    await env.send(sync(3, (0, 0), (0, 10, 0), two_step=True, src_port=OTHER_MASTER))
    await env.idle(4)
    sts = env.sts
    assert (sts["master_learned"], sts["sync_pending"], sts["exchange_pending"], sts["dreq_armed"]) == (1, 1, 1, 1)
    assert env.meas[-1]["last"]["t3_ns"] == 50
    await env.reset(cycles=1)
    await env.tick()
    wrong = {name: value for name, value in env.sts.items() if value != 0}
    assert not wrong, f"status after reset: {wrong}"

    # The next Sync is learned afresh, carries no exchange, and arms the reset seed's delay
    start_cycle = env.cycle
    await env.send(sync(4, (0, 0), (0, 10, 0)))
    await env.settle()
    meas = env.meas[-1]
    assert (meas["seq_id"], meas["sm"], meas["sm_seq_id"], meas["sm_fresh"]) == (4, 0, 0, 0)
    assert env.sts["master_port"] == MASTER
    delay = LFSR_SEED_DEFAULT & 0xFFF
    await env.idle(start_cycle + 5 + delay + 2 - env.cycle)
    assert env.requests[-1] == start_cycle + 5 + delay, (env.requests, start_cycle)


@cocotb.test()
async def test_epoch_in_decision_cycle(dut):
    """The bus epoch of a decision is the engine's registered copy: a step that reaches i_tod in the cycle a one-step
    Sync is decided leaves its measurement, and one that reaches it a cycle earlier discards it."""
    for lead, discarded in ((0, 0), (1, 1)):
        env = await start(dut, dreq_every=0)
        start_cycle = env.cycle
        await env.tick(sync(1, (0, 0), (0, 10, 0)))
        await env.idle(start_cycle + 3 - lead - env.cycle)
        env.epoch = 1
        await env.settle()
        assert len(env.meas) == 1 - discarded, f"step {lead} cycles before the decision"
        assert_only(env, SYNC=1, MEAS=1 - discarded, EPOCH_SYNC=discarded)


@cocotb.test()
async def test_counter_timing(dut):
    """A message in cycle m moves its counter in cycle m + 5, for an acceptance and for a discard."""
    env = await start(dut, dreq_every=0)
    for msg, name in ((sync(1, (0, 0), (0, 10, 0)), "SYNC"), (sync(2, (0, 0), (0, 10, 0), domain=9), "DOMAIN")):
        start_cycle = env.cycle
        await env.tick(msg)
        seen = []
        for _ in range(8):
            await env.tick()
            seen.append(env.count(name))
        # seen[i] is the count in cycle m + 1 + i
        assert seen.index(seen[-1]) == 4 and seen[3] == seen[-1] - 1, (name, seen, start_cycle)


def expected_t1(body, corrections):
    """t1 in interval units, or None for a range error: a sum outside 64 bits, a sum of one second or more, or a
    time before zero."""
    total = sum(corrections)
    if not -(1 << 63) <= total < (1 << 63) or abs(total) >= units(1, 0):
        return None
    value = units(*body) + total
    return value if value >= 0 else None


def expected_difference(later, earlier):
    """(coarse, value) of later - earlier by the seconds rule, or None when coarse is not allowed."""
    later_sec, earlier_sec = from_units(later)[0], from_units(earlier)[0]
    return abs(later_sec - earlier_sec) > 1, later - earlier


@cocotb.test()
async def test_random_arithmetic(dut):
    """One-step and two-step Syncs at the parser's closest spacing, with t1 and t2 near second and nanosecond edges
    and corrections near one second and near the ends of 64 bits, against the rules of the Times section."""
    rng = random.Random(SEED * 7 + 3)
    env = await start(dut, dreq_every=0)
    second = units(1, 0)
    edges = [0, 1, rng.randrange(NS_PER_SEC), NS_PER_SEC - 2, NS_PER_SEC - 1]
    small = [0, 1, -1, rng.randrange(-10 ** 6, 10 ** 6)]
    near_second = [second - 1, second, second + 1, -second + 1, -second, -second - 1]
    top = [(1 << 63) - 1, -(1 << 63), (1 << 62)]
    expected = {}
    seq = 0
    while seq < 240:
        seq += 1
        t2 = (1000, rng.choice(edges), rng.randrange(SUBNS))
        body = (1000 + rng.choice([-3, -2, -1, 0, 1, 2, 3]), rng.choice(edges))
        if rng.random() < 0.5:
            correction = rng.choice(small + near_second + [rng.randrange(-second, second)])
            corrections = [correction]
            await env.send(sync(seq, body, t2, correction=correction))
        else:
            pick = rng.random()
            if pick < 0.2:
                corrections = [rng.choice(top), rng.choice(top)]
            elif pick < 0.6:
                corrections = [rng.choice(near_second), rng.choice(small + near_second)]
            else:
                corrections = [rng.randrange(-second, second), rng.randrange(-second, second)]
            await env.send(sync(seq, (0, 0), t2, two_step=True, correction=corrections[0]))
            await env.send(follow_up(seq, body, correction=corrections[1]))
        t1 = expected_t1(body, corrections)
        expected[seq] = None if t1 is None else (t1, expected_difference(units(*t2), t1))
    await env.settle()

    got = {meas["seq_id"]: meas for meas in env.meas}
    assert sorted(got) == sorted(seq for seq, want in expected.items() if want is not None)
    coarse_count = 0
    for seq, meas in got.items():
        t1, (coarse, difference) = expected[seq]
        last = meas["last"]
        assert (last["t1_sec"], last["t1_ns"], last["t1_subns"]) == from_units(t1), seq
        if coarse:
            coarse_count += 1
            sec, ns, subns = divmod(difference, second)[0], *divmod(difference % second, SUBNS)
            assert (meas["coarse"], meas["ms"], meas["coarse_sec"], meas["coarse_ns"], meas["coarse_subns"]) == \
                (1, 0, sec, ns, subns), (seq, meas)
        else:
            assert (meas["coarse"], meas["ms"], meas["coarse_sec"], meas["coarse_ns"]) == (0, difference, 0, 0), \
                (seq, meas)
    ranges = sum(want is None for want in expected.values())
    assert coarse_count > 20 and ranges > 20 and len(got) - coarse_count > 20
    assert_counts(env, RANGE=ranges, COARSE=coarse_count, MEAS=len(got))


@cocotb.test()
async def test_random_delay_arithmetic(dut):
    """Delay exchanges with t3 and t4 near second and nanosecond edges and Delay_Resp corrections near one second and
    the ends of 64 bits: each next measurement carries sm = t4 - t3 fresh, or the exchange is a range error."""
    rng = random.Random(SEED * 7 + 4)
    env = await start(dut, dreq_seed=1)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_delay = 3
    second = units(1, 0)
    edges = [0, 1, rng.randrange(NS_PER_SEC), NS_PER_SEC - 1]
    corrections = [0, 1, -1, second - 1, second, -second + 1, -second, (1 << 63) - 1, -(1 << 63), -(1 << 62)]
    # L = -28 gives a delay of 0, so every Sync is followed by its request, whose t3 is set before the Sync
    fast = dict(log_interval=-28)
    current = (0, 0)
    fresh_count = ranges = 0
    seq = 1
    env.tx_t3 = (500, rng.choice(edges), rng.randrange(SUBNS))
    await env.send(sync(seq, (500, 0), (500, 10, 0), **fast))
    for index in range(60):
        await env.idle(8)
        assert env.sts["dreq_state"] == 3, index
        t3 = env.tx_t3
        receive = (500 + rng.choice([-2, -1, 0, 1, 2]), rng.choice(edges))
        correction = rng.choice(corrections + [rng.randrange(-second, second)])
        await env.send(delay_resp(index, receive, correction=correction))
        await env.idle(12)
        t4 = expected_t1(receive, [-correction])
        if t4 is not None and abs(from_units(t4)[0] - t3[0]) > 1:
            t4 = None
        seq += 1
        env.tx_t3 = (500, rng.choice(edges), rng.randrange(SUBNS))
        await env.send(sync(seq, (500, 0), (500, 10, 0), **fast))
        await env.idle(12)
        meas = env.meas[-1]
        assert meas["seq_id"] == seq
        if t4 is None:
            ranges += 1
            assert (meas["sm_fresh"], meas["sm"], meas["sm_seq_id"]) == (0, *current), (index, meas)
        else:
            fresh_count += 1
            current = (t4 - units(*t3), seq - 1)
            assert (meas["sm_fresh"], meas["sm"], meas["sm_seq_id"]) == (1, *current), (index, meas)
            last = meas["last"]
            assert (last["t3_sec"], last["t3_ns"], last["t3_subns"]) == t3
            assert (last["t4_sec"], last["t4_ns"], last["t4_subns"]) == from_units(t4)
    assert fresh_count > 10 and ranges > 10
    assert_counts(env, DELAY_RESP=60, RANGE=ranges, DREQ_LOST=0, RESP_UNKNOWN=0)


class RuleModel:
    """The message rules of the engine's section, with Delay_Reqs off, so that no Delay_Resp finds its request."""

    def __init__(self, learn):
        self.learn = learn
        self.learned = None
        self.history = {SYNC: None, FOLLOW_UP: None, DELAY_RESP: None}
        self.pending = None
        self.counts = {name: 0 for name in CNT_NAMES}
        self.measured = []

    def take(self, msg):
        kind, seq, src = msg["msg_type"], msg["seq_id"], msg["src_port"]
        master = self.learned if self.learn else MASTER
        if msg["domain"] != 0:
            return self.count("DOMAIN")
        if kind == SYNC:
            if master is not None and src != master:
                return self.count("MASTER")
            if master is None:
                self.learned = src
            if not msg["sof_ok"]:
                return self.count("SOF_BAD")
        elif master is None or src != master:
            return self.count("MASTER")
        if kind == DELAY_RESP and msg["req_port"] != OWN:
            return self.count("RESP_PORT")
        last = self.history[kind]
        if last is not None and seq == last:
            return self.count("DUPLICATE")
        if last is not None and (seq - last) & 0xFFFF >= 0x8000:
            return self.count("STALE")
        if kind == SYNC:
            self.count("SYNC")
            if self.pending is not None:
                self.count("SYNC_NO_FUP")
            self.history[SYNC] = seq
            self.pending = (seq, src) if msg["flags"] & TWO_STEP else None
            if not msg["flags"] & TWO_STEP:
                self.measure(seq)
        elif kind == FOLLOW_UP:
            if self.pending != (seq, src):
                return self.count("FUP_NO_SYNC")
            self.count("FOLLOW_UP")
            self.history[FOLLOW_UP] = seq
            self.pending = None
            self.measure(seq)
        else:
            self.count("RESP_UNKNOWN")

    def count(self, name):
        self.counts[name] += 1

    def measure(self, seq):
        self.measured.append(seq)
        self.count("MEAS")


@cocotb.test()
async def test_random_rules(dut):
    """Random Syncs, Follow_Ups and Delay_Resps at the parser's closest spacing, with other domains and masters, bad
    SOFs, duplicate, stale and wrapping sequenceIds, against the rule tables, with a programmed and a learned
    master."""
    rng = random.Random(SEED * 7 + 5)
    env = await start(dut, dreq_every=0)
    total = {name: 0 for name in CNT_NAMES}
    measured = []
    for learn in (0, 1):
        env.cfg["learn"] = learn
        await env.tick(restart=True)
        await env.idle(2)
        model = RuleModel(learn)
        seq = rng.randrange(1 << 16)
        for _ in range(200):
            seq = (seq + rng.choice([0, 1, 1, 1, 2, -1, 0x7FFF, 0x8000, rng.randrange(1 << 16)])) & 0xFFFF
            kind = rng.choice([SYNC, SYNC, FOLLOW_UP, FOLLOW_UP, DELAY_RESP])
            fields = dict(domain=0 if rng.random() < 0.9 else 1,
                          src_port=MASTER if rng.random() < 0.85 else OTHER_MASTER)
            if kind == SYNC:
                msg = sync(seq, (7, 0), (7, 100, 0), two_step=rng.random() < 0.6,
                           sof_ok=int(rng.random() < 0.9), **fields)
            elif kind == FOLLOW_UP:
                msg = follow_up(seq, (7, 0), **fields)
            else:
                msg = delay_resp(seq, (7, 0), req_port=OWN if rng.random() < 0.9 else OTHER_MASTER, **fields)
            model.take(msg)
            await env.send(msg)
        await env.settle()
        for name in CNT_NAMES:
            total[name] += model.counts[name]
        measured += model.measured
        assert [meas["seq_id"] for meas in env.meas] == measured
        wrong = {name: (env.count(name), total[name]) for name in CNT_NAMES if env.count(name) != total[name]}
        assert not wrong, f"learn {learn}: counters (engine, model) {wrong}"
    assert all(total[name] > 0 for name in ("SYNC", "FOLLOW_UP", "DOMAIN", "MASTER", "DUPLICATE", "STALE", "SOF_BAD",
                                            "FUP_NO_SYNC", "SYNC_NO_FUP", "RESP_PORT", "RESP_UNKNOWN")), total


@cocotb.test()
async def test_random_restarts(dut):
    """Random traffic with restart pulses and stretches of enable low at random cycles. A message in cycle m is
    decided in m + 3 against the state left by the last clear before it, is dropped without a count by a clear in
    m to m + 3, and loses its measurement to a clear up to cycle m + 12, the cycle before it would appear."""
    rng = random.Random(SEED * 7 + 6)
    env = await start(dut, dreq_every=0, learn=1)
    await env.tick(restart=True)
    await env.idle(2)
    messages = []
    clears = set()
    last_msg = -10
    low_until = -1
    seq = 1
    for _ in range(1600):
        cycle = env.cycle
        msg = None
        if cycle - last_msg >= 4 and rng.random() < 0.4:
            seq = (seq + rng.choice([0, 1, 1, 1, 2, 0x8000])) & 0xFFFF
            kind = rng.choice([SYNC, SYNC, FOLLOW_UP])
            src = MASTER if rng.random() < 0.8 else OTHER_MASTER
            if kind == SYNC:
                msg = sync(seq, (7, 0), (7, 100, 0), two_step=rng.random() < 0.6, src_port=src)
            else:
                msg = follow_up(seq, (7, 0), src_port=src)
            messages.append((cycle, msg))
            last_msg = cycle
        restart = rng.random() < 0.02
        if low_until < cycle and rng.random() < 0.005:
            low_until = cycle + rng.randrange(1, 6)
        env.cfg["enable"] = 0 if cycle <= low_until else 1
        if restart or cycle <= low_until:
            clears.add(cycle)
        await env.tick(msg, restart=restart)
    env.cfg["enable"] = 1
    await env.settle()

    model = RuleModel(learn=1)
    applied = -1
    for cycle, msg in messages:
        decide = cycle + 3
        if any(applied < clear < decide for clear in clears):
            applied = max(clear for clear in clears if clear < decide)
            counts, measured = model.counts, model.measured
            model = RuleModel(learn=1)
            model.counts, model.measured = counts, measured
        if any(cycle <= clear <= decide for clear in clears):
            continue
        before = len(model.measured)
        model.take(msg)
        if len(model.measured) > before and any(decide < clear <= cycle + 12 for clear in clears):
            model.measured.pop()
            model.counts["MEAS"] -= 1
    dropped = sum(any(cycle <= clear <= cycle + 3 for clear in clears) for cycle, _ in messages)
    assert dropped > 5 and len(clears) > 20
    assert [meas["seq_id"] for meas in env.meas] == model.measured
    wrong = {name: (env.count(name), model.counts[name]) for name in CNT_NAMES if env.count(name) != model.counts[name]}
    assert not wrong, f"counters (engine, model) {wrong}"


@cocotb.test()
async def test_follow_up_takes_sync_fields(dut):
    """A two-step measurement takes the Sync's logMessageInterval, SOF time and epoch, not the Follow_Up's."""
    env = await start(dut, dreq_every=0)
    await env.send(sync(3, (0, 0), (40, 700, 0x55), two_step=True, log_interval=-3, sof_epoch=0,
                        correction=2 * SUBNS))
    await env.send(message(FOLLOW_UP, 3, body=(40, 500, 0), correction=SUBNS, log_interval=2, sof=(9, 9, 9),
                           sof_epoch=5))
    await env.settle()
    assert len(env.meas) == 1
    meas = env.meas[0]
    assert (meas["seq_id"], meas["log_interval"], meas["epoch"]) == (3, -3, 0)
    assert meas["ms"] == units(40, 700, 0x55) - units(40, 503)
    assert (meas["last"]["t2_sec"], meas["last"]["t2_ns"], meas["last"]["t2_subns"]) == (40, 700, 0x55)
    assert_only(env, SYNC=1, FOLLOW_UP=1, MEAS=1)


@cocotb.test()
async def test_seconds_carry_bounds(dut):
    """ms and the coarse seconds where the seconds of t2 and t1 straddle the carries of bits 24, 32 and 47 and the
    wrap at 2^48, which is never taken as one second apart."""
    rng = random.Random(SEED * 7 + 7)
    env = await start(dut, dreq_every=0)
    second = units(1, 0)
    pairs = [(1 << 24, (1 << 24) - 1), ((1 << 24) - 1, 1 << 24), ((1 << 24) + 2, (1 << 24) - 3),
             ((1 << 24) - 3, (1 << 24) + 2), (1 << 32, (1 << 32) - 1), ((1 << 32) + 1, (1 << 32) - 1),
             (1 << 47, (1 << 47) - 1), ((1 << 47) - 1, 1 << 47), ((1 << 48) - 1, (1 << 48) - 2),
             ((1 << 48) - 2, (1 << 48) - 1), (0, (1 << 48) - 1), ((1 << 48) - 1, 0), ((1 << 48) - 1, 1 << 47)]
    expected = {}
    seq = 0
    for t2_sec, t1_sec in pairs:
        for _ in range(3):
            seq += 1
            t2 = (t2_sec, rng.choice([0, NS_PER_SEC - 1, rng.randrange(NS_PER_SEC)]), rng.randrange(SUBNS))
            t1 = (t1_sec, rng.choice([0, NS_PER_SEC - 1, rng.randrange(NS_PER_SEC)]))
            await env.send(sync(seq, t1, t2))
            expected[seq] = (abs(t2_sec - t1_sec) > 1, units(*t2) - units(*t1))
    await env.settle()
    assert [meas["seq_id"] for meas in env.meas] == list(expected)
    for meas in env.meas:
        coarse, difference = expected[meas["seq_id"]]
        if coarse:
            sec = divmod(difference, second)[0] % (1 << 48)
            sec -= (1 << 48) if sec >> 47 else 0
            ns, subns = divmod(difference % second, SUBNS)
            want = (1, 0, sec, ns, subns)
        else:
            want = (0, difference, 0, 0, 0)
        got = (meas["coarse"], meas["ms"], meas["coarse_sec"], meas["coarse_ns"], meas["coarse_subns"])
        assert got == want, (meas["seq_id"], got, want)
    assert_only(env, SYNC=seq, MEAS=seq, COARSE=sum(coarse for coarse, _ in expected.values()))


@cocotb.test()
async def test_identity_write_between_request_and_response(dut):
    """A Delay_Resp is compared with the port identity of its request's cycle. A write of the identity while the
    request is outstanding still lets the response to the old identity through and turns away one addressed to the
    new identity. With nothing outstanding the compare follows the identity at once."""
    renamed = OWN + 1
    moved = OWN ^ (0x1234 << 16)
    env = await start(dut, dreq_seed=0x10)
    await env.tick(restart=True)
    await env.idle(2)
    env.tx_t3 = (0, 50, 0)

    async def request(in_cycle, after):
        """Wait for the next request to fall due, drive in_cycle as the identity of its cycle and after from the
        cycle that follows, and wait until the request is timed."""
        for _ in range(0x1000 + 20):
            if unpack(STS_LAYOUT, int(dut.sts_flat.value))["dreq_due"]:
                break
            await env.tick()
        else:
            raise AssertionError("no request fell due")
        due_cycle = env.cycle
        dut.own_port.value = in_cycle
        await env.tick()
        dut.own_port.value = after
        await env.idle(12)
        assert env.requests[-1] == due_cycle, f"request in cycle {env.requests[-1]}, due in {due_cycle}"
        assert env.sts["dreq_state"] == 3

    async def respond(seq, identity, state):
        await env.sent(delay_resp(seq, (0, 100), req_port=identity))
        assert env.sts["dreq_state"] == state

    # Identity written in the cycle after the request, and again while it waits for its response
    await env.send(sync(1, (0, 0), (0, 10, 0)))
    await request(OWN, renamed)
    dut.own_port.value = moved
    await respond(0, renamed, 3)
    await respond(0, moved, 3)
    assert_only(env, SYNC=1, MEAS=1, DREQ=1, RESP_PORT=2)
    await respond(0, OWN, 0)
    await env.settle()
    assert_only(env, SYNC=1, MEAS=1, DREQ=1, RESP_PORT=2, DELAY_RESP=1)
    assert env.sts["exchange_pending"] == 1

    # Nothing outstanding, so the registers decide
    await respond(1, OWN, 0)
    await respond(1, moved, 0)
    assert_only(env, SYNC=1, MEAS=1, DREQ=1, RESP_PORT=3, RESP_UNKNOWN=1, DELAY_RESP=1)

    # Identity written in the request's own cycle goes with that request
    await env.send(sync(2, (0, 0), (0, 10, 0)))
    await request(renamed, renamed)
    await respond(1, moved, 3)
    await respond(1, renamed, 0)
    await env.settle()
    assert_only(env, SYNC=2, MEAS=2, DREQ=2, RESP_PORT=4, RESP_UNKNOWN=1, DELAY_RESP=2)
    assert env.sts["exchange_pending"] == 1
