"""The register header parses completely and carries the offsets of the register map."""

import pytest

from lh_model.regs import regs

# Offsets as the register map in the interface specification gives them
GLOBAL_MAP = {
    "LH_GLOBAL_ID": 0x000,
    "LH_GLOBAL_VERSION": 0x004,
    "LH_GLOBAL_SCRATCH": 0x008,
    "LH_GLOBAL_IRQ_STATUS": 0x010,
    "LH_GLOBAL_IRQ_ENABLE": 0x014,
    "LH_GLOBAL_BYTE_TIME": 0x020,
    "LH_GLOBAL_LINE_SEL": 0x024,
    "LH_TOD_TIME_NS": 0x100,
    "LH_TOD_TIME_SEC_LO": 0x104,
    "LH_TOD_TIME_SEC_HI": 0x108,
    "LH_TOD_TIME_SUBNS": 0x10C,
    "LH_TOD_TIME_UTC_SEC_LO": 0x110,
    "LH_TOD_TIME_UTC_SEC_HI": 0x114,
    "LH_TOD_ADDEND_FRAC": 0x120,
    "LH_TOD_ADDEND_NS": 0x124,
    "LH_TOD_ADDEND_MIN_FRAC": 0x128,
    "LH_TOD_ADDEND_MIN_NS": 0x12C,
    "LH_TOD_ADDEND_MAX_FRAC": 0x130,
    "LH_TOD_ADDEND_MAX_NS": 0x134,
    "LH_TOD_STEP_SUBNS": 0x140,
    "LH_TOD_STEP_NS": 0x144,
    "LH_TOD_STEP_SEC_LO": 0x148,
    "LH_TOD_STEP_SEC_HI": 0x14C,
    "LH_TOD_SET_SUBNS": 0x150,
    "LH_TOD_SET_NS": 0x154,
    "LH_TOD_SET_SEC_LO": 0x158,
    "LH_TOD_SET_SEC_HI": 0x15C,
    "LH_TOD_SLEW_AMT_LO": 0x160,
    "LH_TOD_SLEW_AMT_HI": 0x164,
    "LH_TOD_SLEW_RATE": 0x168,
    "LH_TOD_SLEW_REMAIN_LO": 0x16C,
    "LH_TOD_SLEW_REMAIN_HI": 0x170,
    "LH_TOD_UTC_OFFSET": 0x178,
    "LH_TOD_UTC_PENDING": 0x17C,
    "LH_TOD_UTC_APPLY_SEC_LO": 0x180,
    "LH_TOD_UTC_APPLY_SEC_HI": 0x184,
    "LH_TOD_CTRL": 0x188,
    "LH_TOD_STATUS": 0x18C,
    "LH_TOD_SNAP_NS": 0x190,
    "LH_TOD_SNAP_SEC_LO": 0x194,
    "LH_TOD_SNAP_SEC_HI": 0x198,
    "LH_TOD_SNAP_SUBNS": 0x19C,
    "LH_TOD_SNAP_UTC_SEC_LO": 0x1A0,
    "LH_TOD_SNAP_UTC_SEC_HI": 0x1A4,
    "LH_TOD_CNT_STEP": 0x1B0,
    "LH_TOD_CNT_SET": 0x1B4,
    "LH_TOD_CNT_STEP_REFUSED": 0x1B8,
    "LH_TOD_CNT_ADDEND_CLAMP": 0x1BC,
    "LH_TOD_ADDEND_CUR_FRAC": 0x1C0,
    "LH_TOD_ADDEND_CUR_NS": 0x1C4,
    "LH_DMA_CTRL": 0x600,
    "LH_DMA_STATUS": 0x604,
    "LH_DMA_RING_BASE_LO": 0x608,
    "LH_DMA_RING_BASE_HI": 0x60C,
    "LH_DMA_RING_LOG2": 0x610,
    "LH_DMA_RING_TAIL": 0x614,
    "LH_DMA_RING_HEAD": 0x618,
    "LH_DMA_FLUSH_TIME": 0x61C,
    "LH_DMA_BUF_TIMEOUT": 0x620,
    "LH_DMA_IRQ_COUNT": 0x624,
    "LH_DMA_IRQ_TIME": 0x628,
    "LH_DMA_ERR_ADDR_LO": 0x62C,
    "LH_DMA_ERR_ADDR_HI": 0x630,
    "LH_DMA_CNT_RECORDS": 0x634,
    "LH_DMA_CNT_LOSS_RECORDS": 0x638,
    "LH_DMA_CNT_DROP0": 0x63C,
    "LH_DMA_CNT_DROP1": 0x640,
    "LH_DMA_CNT_LOST_SRC0": 0x644,
    "LH_DMA_CNT_LOST_SRC3": 0x650,
    "LH_DMA_CNT_BURSTS": 0x654,
    "LH_DMA_CNT_BAD_DESC": 0x658,
    "LH_DMA_CNT_COMPLETIONS": 0x65C,
    "LH_DMA_CNT_BRESP_ERR": 0x660,
    "LH_DMA_CNT_RRESP_ERR": 0x664,
}

RX_MAP = {"RX_LATENCY": 0x00, "CNT_FRAMES": 0x04, "CNT_NO_SIDEBAND": 0x08, "CNT_STRAY_SIDEBAND": 0x0C,
          "CNT_MAC_ERR": 0x10, "LAST_TAG": 0x14}
STAMP_MAP = {"CNT_EVENTS": 0x00, "CNT_STALE": 0x04, "CNT_SOF_BAD": 0x08, "CNT_EPOCH": 0x0C, "FIFO_LEVEL": 0x10}
MATCH_MAP = {"CTRL": 0x00, "AGE_OUT_NS": 0x04, "STATUS": 0x08, "HIGH_SEQ": 0x0C, "PENDING": 0x10,
             "CNT_LOOKUPS": 0x14, "CNT_PAIRS": 0x18, "CNT_LATE": 0x1C, "CNT_DUP": 0x20, "CNT_AGED_SEQ": 0x24,
             "CNT_AGED": 0x28, "CNT_FLUSHED": 0x2C, "CNT_INSTALLS": 0x30, "CNT_STAMP_INVALID": 0x34,
             "CNT_SCRUB_PAUSE": 0x38}
HIST_MAP = {"CTRL": 0x00, "SNAP_PERIOD": 0x04, "LAT_BASE": 0x08, "LAT_SHIFT": 0x0C, "SKEW_BASE": 0x10,
            "SKEW_SHIFT": 0x14, "STATUS": 0x18, "CNT_SNAPSHOTS": 0x1C, "CNT_MERGED": 0x20,
            "CNT_LAT_SAMPLES": 0x24, "CNT_SKEW_SAMPLES": 0x28}


def test_header_parses_completely():
    assert regs().unparsed == []


@pytest.mark.parametrize("name", sorted(GLOBAL_MAP))
def test_single_offsets(name):
    assert getattr(regs(), name) == GLOBAL_MAP[name]


@pytest.mark.parametrize(
    "block,count,base,stride,table",
    [("RX", 5, 0x200, 0x20, RX_MAP), ("STAMP", 4, 0x300, 0x20, STAMP_MAP),
     ("MATCH", 2, 0x400, 0x80, MATCH_MAP), ("HIST", 2, 0x500, 0x80, HIST_MAP)],
)
def test_repeated_offsets(block, count, base, stride, table):
    r = regs()
    reg_fn = getattr(r, f"LH_{block}_REG")
    for index in range(count):
        for name, offset in table.items():
            assert reg_fn(index, getattr(r, f"LH_{block}_{name}")) == base + index * stride + offset


def test_lost_source_macro():
    r = regs()
    assert [r.LH_DMA_CNT_LOST_SRC(s) for s in range(4)] == [0x644, 0x648, 0x64C, 0x650]


def test_documented_reset_values():
    r = regs()
    assert r.LH_GLOBAL_ID_RESET == 0x4C485453
    assert r.LH_GLOBAL_VERSION_RESET == 0x00010100
    assert r.LH_GLOBAL_BYTE_TIME_RESET == 5_368_709
    assert r.LH_GLOBAL_LINE_SEL_RESET == 0xA
    # 2.9 ns and 3.1 ns rounded to 2^-32 ns
    assert (r.LH_TOD_ADDEND_MIN_NS_RESET << 32) | r.LH_TOD_ADDEND_MIN_FRAC_RESET == round(2.9 * 2**32)
    assert (r.LH_TOD_ADDEND_MAX_NS_RESET << 32) | r.LH_TOD_ADDEND_MAX_FRAC_RESET == round(3.1 * 2**32)
    assert r.LH_MATCH_AGE_OUT_NS_RESET == 100_000
    assert r.LH_HIST_SKEW_BASE_RESET == (-8192) & 0xFFFF_FFFF
    assert r.LH_DMA_BUF_TIMEOUT_RESET == 33_333
    assert r.LH_DMA_IRQ_TIME_RESET == 3_333
