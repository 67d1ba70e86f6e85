"""Smoke test of the servo registers: reset values from the C header, writes with byte strobes, the settings
vector, status words and the low-word latch of each pair."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from lh_model.regs import regs as register_map

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
regs = register_map()

# servo_cfg_t and servo_sts_t fields, most significant first
CFG_FIELDS = [
    ("enable", 1), ("kp_acq", 16), ("ki_acq", 16), ("kp_trk", 16), ("ki_trk", 16), ("delay_shift", 4),
    ("favg_shift", 4), ("step_thresh", 32), ("lock_window", 32), ("lock_count", 8), ("outlier_mult", 8),
    ("outlier_floor", 32), ("outlier_max", 8), ("holdover_timeout", 32),
]
COUNTERS = ["cnt_update", "cnt_drop_epoch", "cnt_drop_interval", "cnt_drop_busy", "cnt_freq_skip", "cnt_outlier",
            "cnt_clamp", "cnt_step", "cnt_step_refused", "cnt_extern_step", "cnt_holdover"]
STS_FIELDS = [
    ("state", 3), ("locked", 1), ("holdover", 1), ("step_wait", 1), ("last_offset", 64), ("delay", 64),
    ("delay_valid", 1), ("freq", 40), ("fbase", 64), ("favg", 64), ("integ", 64), ("dev", 32),
] + [(name, 32) for name in COUNTERS] + [
    ("link_wait", 1), ("cnt_link", 32), ("cnt_link_drop", 32), ("evt_holdover", 1), ("evt_step", 1), ("evt_lock", 1), ("upd_valid", 1), ("upd_offset", 64), ("upd_freq", 64),
]

# Settings registers: (register, [(field, shift, width)])
SETTINGS = [
    ("CTRL", [("enable", 0, 1)]),
    ("KP_ACQ", [("kp_acq", 0, 16)]),
    ("KI_ACQ", [("ki_acq", 0, 16)]),
    ("KP_TRK", [("kp_trk", 0, 16)]),
    ("KI_TRK", [("ki_trk", 0, 16)]),
    ("FILTER", [("delay_shift", 0, 4), ("favg_shift", 8, 4)]),
    ("STEP_THRESH", [("step_thresh", 0, 32)]),
    ("LOCK_WINDOW", [("lock_window", 0, 32)]),
    ("LOCK_COUNT", [("lock_count", 0, 8)]),
    ("OUTLIER", [("outlier_mult", 0, 8), ("outlier_max", 8, 8)]),
    ("OUTLIER_FLOOR", [("outlier_floor", 0, 32)]),
    ("HOLDOVER_TIMEOUT", [("holdover_timeout", 0, 32)]),
]
PAIRS = [("OFFSET_LO", "OFFSET_HI", "last_offset", 64), ("DELAY_LO", "DELAY_HI", "delay", 64),
         ("FREQ_FRAC", "FREQ_NS", "freq", 40), ("FBASE_LO", "FBASE_HI", "fbase", 64),
         ("FAVG_LO", "FAVG_HI", "favg", 64)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def reg(name):
    return getattr(regs, "LH_SERVO_" + name)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.sts = {}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.wr_en.value = 0
        dut.wr_addr.value = 0
        dut.wr_data.value = 0
        dut.wr_strb.value = 0
        dut.rd_en.value = 0
        dut.rd_addr.value = 0
        dut.sts.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_sts(self, values):
        self.sts = dict(values)
        self.dut.sts.value = pack(STS_FIELDS, values)

    def cfg(self):
        return unpack(CFG_FIELDS, int(self.dut.cfg.value))

    async def write(self, addr, data, strb=0xF):
        dut = self.dut
        dut.wr_en.value = 1
        dut.wr_addr.value = addr
        dut.wr_data.value = data
        dut.wr_strb.value = strb
        await FallingEdge(dut.clk)
        dut.wr_en.value = 0

    async def read(self, addr):
        dut = self.dut
        dut.rd_en.value = 1
        dut.rd_addr.value = addr
        await FallingEdge(dut.clk)
        dut.rd_en.value = 0
        return int(dut.rd_data.value)


def merge(old, new, strb):
    out = 0
    for lane in range(4):
        source = new if strb >> lane & 1 else old
        out |= source & (0xFF << 8 * lane)
    return out


@cocotb.test()
async def test_settings(dut):
    """Reset values as the header gives them, then random writes with random strobes, read back and seen on the
    settings vector."""
    rng = random.Random(SEED)
    bench = Bench(dut)
    await bench.start()
    shadow = {}
    for name, fields in SETTINGS:
        value = await bench.read(reg(name))
        assert value == getattr(regs, f"LH_SERVO_{name}_RESET"), (name, hex(value))
        shadow[name] = value
    cfg = bench.cfg()
    for name, fields in SETTINGS:
        for field, shift, width in fields:
            assert cfg[field] == shadow[name] >> shift & ((1 << width) - 1), (name, field)

    for _ in range(200):
        name, fields = rng.choice(SETTINGS)
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await bench.write(reg(name), data, strb)
        mask = 0
        for _, shift, width in fields:
            mask |= ((1 << width) - 1) << shift
        shadow[name] = merge(shadow[name], data, strb) & mask
        assert await bench.read(reg(name)) == shadow[name], name
        cfg = bench.cfg()
        for other, other_fields in SETTINGS:
            for field, shift, width in other_fields:
                assert cfg[field] == shadow[other] >> shift & ((1 << width) - 1), (other, field)


@cocotb.test()
async def test_status(dut):
    """Status word, counters, pairs latched by their low word, and zero outside the group."""
    rng = random.Random(SEED + 7)
    bench = Bench(dut)
    await bench.start()
    for _ in range(20):
        values = {name: rng.getrandbits(width) for name, width in STS_FIELDS}
        values["state"] = rng.randrange(5)
        bench.drive_sts(values)
        status = await bench.read(reg("STATUS"))
        assert status & regs.LH_SERVO_STATUS_STATE_MASK == values["state"]
        assert (status & regs.LH_SERVO_STATUS_LOCKED_MASK) >> regs.LH_SERVO_STATUS_LOCKED_SHIFT == values["locked"]
        assert (status & regs.LH_SERVO_STATUS_HOLDOVER_MASK) >> regs.LH_SERVO_STATUS_HOLDOVER_SHIFT == \
            values["holdover"]
        assert (status & regs.LH_SERVO_STATUS_DELAY_VALID_MASK) >> regs.LH_SERVO_STATUS_DELAY_VALID_SHIFT == \
            values["delay_valid"]
        assert (status & regs.LH_SERVO_STATUS_STEP_WAIT_MASK) >> regs.LH_SERVO_STATUS_STEP_WAIT_SHIFT == \
            values["step_wait"]
        assert (status & regs.LH_SERVO_STATUS_LINK_WAIT_MASK) >> regs.LH_SERVO_STATUS_LINK_WAIT_SHIFT == \
            values["link_wait"]
        assert status >> 9 == 0
        for name in COUNTERS:
            assert await bench.read(reg(name.upper())) == values[name], name
        for low, high, field, width in PAIRS:
            first = values[field]
            assert await bench.read(reg(low)) == first & 0xFFFFFFFF, field
            # the status moves on between the two reads; the high word is the one latched with the low word
            values[field] = rng.getrandbits(width)
            bench.drive_sts(values)
            await bench.read(reg("STATUS"))
            assert await bench.read(reg(high)) == first >> 32, field
    # addresses around and inside the group that hold no register
    for offset in (0x030, 0x03C, 0x06C, 0x07C, 0x0AC, 0x0FC):
        assert await bench.read(0x0A00 + offset) == 0, hex(offset)
    assert await bench.read(0x0B00) == 0
    assert await bench.read(0x0900) == 0


@cocotb.test()
async def test_high_words_after_reset(dut):
    """Each high word read straight after reset, before any low word, gives the reset value of its pair, with the
    status at the servo's own reset values (3.0 ns)."""
    bench = Bench(dut)
    await bench.start()
    values = {name: 0 for name, _ in STS_FIELDS}
    values.update(freq=3 << 32, fbase=3 << 48, favg=3 << 48)
    bench.drive_sts(values)
    await FallingEdge(dut.clk)
    for low, high, field, width in PAIRS:
        assert await bench.read(reg(high)) == values[field] >> 32, (high, "before its low word")
    for low, high, field, width in PAIRS:
        assert await bench.read(reg(low)) == values[field] & 0xFFFFFFFF, low
        assert await bench.read(reg(high)) == values[field] >> 32, high
