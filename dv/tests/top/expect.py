"""Register offsets by block and the reset value of every register, from the register reference."""

from env import N_FEED_PORTS

from lh_model.regs import PDELAY_REGS, regs

R = regs()


def rx(port, name):
    return R.LH_RX_REG(port, getattr(R, f"LH_RX_{name}"))


def lane_reg(lane, name):
    return R.LH_STAMP_REG(lane, getattr(R, f"LH_STAMP_{name}"))


def match(feed, name):
    return R.LH_MATCH_REG(feed, getattr(R, f"LH_MATCH_{name}"))


def hist(feed, name):
    return R.LH_HIST_REG(feed, getattr(R, f"LH_HIST_{name}"))


def reset_values():
    """Every register of the register reference with its reset value (TIME_NS is live and checked apart)."""
    values = {
        "LH_GLOBAL_ID": 0x4C485453,
        "LH_GLOBAL_VERSION": 0x00010100,
        "LH_GLOBAL_SCRATCH": 0,
        "LH_GLOBAL_IRQ_STATUS": 0,
        "LH_GLOBAL_IRQ_ENABLE": 0,
        "LH_GLOBAL_BYTE_TIME": 5_368_709,
        "LH_GLOBAL_LINE_SEL": 0xA,
        "LH_TOD_TIME_SEC_LO": 0,
        "LH_TOD_TIME_SEC_HI": 0,
        "LH_TOD_TIME_SUBNS": 0,
        "LH_TOD_TIME_UTC_SEC_LO": 0,
        "LH_TOD_TIME_UTC_SEC_HI": 0,
        "LH_TOD_ADDEND_FRAC": 0,
        "LH_TOD_ADDEND_NS": 3,
        "LH_TOD_ADDEND_MIN_FRAC": 0xE6666666,
        "LH_TOD_ADDEND_MIN_NS": 2,
        "LH_TOD_ADDEND_MAX_FRAC": 0x1999999A,
        "LH_TOD_ADDEND_MAX_NS": 3,
        "LH_TOD_STEP_SUBNS": 0,
        "LH_TOD_STEP_NS": 0,
        "LH_TOD_STEP_SEC_LO": 0,
        "LH_TOD_STEP_SEC_HI": 0,
        "LH_TOD_SET_SUBNS": 0,
        "LH_TOD_SET_NS": 0,
        "LH_TOD_SET_SEC_LO": 0,
        "LH_TOD_SET_SEC_HI": 0,
        "LH_TOD_SLEW_AMT_LO": 0,
        "LH_TOD_SLEW_AMT_HI": 0,
        "LH_TOD_SLEW_RATE": 0x00640000,
        "LH_TOD_SLEW_REMAIN_LO": 0,
        "LH_TOD_SLEW_REMAIN_HI": 0,
        "LH_TOD_UTC_OFFSET": 0,
        "LH_TOD_UTC_PENDING": 0,
        "LH_TOD_UTC_APPLY_SEC_LO": 0,
        "LH_TOD_UTC_APPLY_SEC_HI": 0,
        "LH_TOD_CTRL": 0,
        "LH_TOD_STATUS": 0,
        "LH_TOD_SNAP_NS": 0,
        "LH_TOD_SNAP_SEC_LO": 0,
        "LH_TOD_SNAP_SEC_HI": 0,
        "LH_TOD_SNAP_SUBNS": 0,
        "LH_TOD_SNAP_UTC_SEC_LO": 0,
        "LH_TOD_SNAP_UTC_SEC_HI": 0,
        "LH_TOD_CNT_STEP": 0,
        "LH_TOD_CNT_SET": 0,
        "LH_TOD_CNT_STEP_REFUSED": 0,
        "LH_TOD_CNT_ADDEND_CLAMP": 0,
        "LH_TOD_ADDEND_CUR_FRAC": 0,
        "LH_TOD_ADDEND_CUR_NS": 3,
        "LH_DMA_CTRL": 0,
        "LH_DMA_STATUS": 0,
        "LH_DMA_RING_BASE_LO": 0,
        "LH_DMA_RING_BASE_HI": 0,
        "LH_DMA_RING_LOG2": 1,
        "LH_DMA_RING_TAIL": 0,
        "LH_DMA_RING_HEAD": 0,
        "LH_DMA_FLUSH_TIME": 256,
        "LH_DMA_BUF_TIMEOUT": 33_333,
        "LH_DMA_IRQ_COUNT": 1,
        "LH_DMA_IRQ_TIME": 3_333,
        "LH_DMA_ERR_ADDR_LO": 0,
        "LH_DMA_ERR_ADDR_HI": 0,
        "LH_DMA_CNT_RECORDS": 0,
        "LH_DMA_CNT_LOSS_RECORDS": 0,
        "LH_DMA_CNT_DROP0": 0,
        "LH_DMA_CNT_DROP1": 0,
        "LH_DMA_CNT_LOST_SRC0": 0,
        "LH_DMA_CNT_LOST_SRC1": 0,
        "LH_DMA_CNT_LOST_SRC2": 0,
        "LH_DMA_CNT_LOST_SRC3": 0,
        "LH_DMA_CNT_BURSTS": 0,
        "LH_DMA_CNT_BAD_DESC": 0,
        "LH_DMA_CNT_COMPLETIONS": 0,
        "LH_DMA_CNT_BRESP_ERR": 0,
        "LH_DMA_CNT_RRESP_ERR": 0,
    }
    table = {getattr(R, name): (name, value) for name, value in values.items()}
    for port in range(5):
        for name in ("RX_LATENCY", "CNT_FRAMES", "CNT_NO_SIDEBAND", "CNT_STRAY_SIDEBAND", "CNT_MAC_ERR", "LAST_TAG"):
            table[rx(port, name)] = (f"RX{port}_{name}", 0)
    for lane in range(N_FEED_PORTS):
        for name in ("CNT_EVENTS", "CNT_STALE", "CNT_SOF_BAD", "CNT_EPOCH", "FIFO_LEVEL"):
            table[lane_reg(lane, name)] = (f"STAMP{lane}_{name}", 0)
    for feed in range(2):
        for name in ("STATUS", "HIGH_SEQ", "PENDING", "CNT_LOOKUPS", "CNT_PAIRS", "CNT_LATE", "CNT_DUP",
                     "CNT_AGED_SEQ", "CNT_AGED", "CNT_FLUSHED", "CNT_INSTALLS", "CNT_STAMP_INVALID",
                     "CNT_SCRUB_PAUSE"):
            table[match(feed, name)] = (f"MATCH{feed}_{name}", 0)
        table[match(feed, "CTRL")] = (f"MATCH{feed}_CTRL", 0x100)
        table[match(feed, "AGE_OUT_NS")] = (f"MATCH{feed}_AGE_OUT_NS", 100_000)
        for name, value in (("CTRL", 0x100), ("SNAP_PERIOD", 0), ("LAT_BASE", 0), ("LAT_SHIFT", 8),
                            ("SKEW_BASE", 0xFFFFE000), ("SKEW_SHIFT", 10), ("STATUS", 0), ("CNT_SNAPSHOTS", 0),
                            ("CNT_MERGED", 0), ("CNT_LAT_SAMPLES", 0), ("CNT_SKEW_SAMPLES", 0)):
            table[hist(feed, name)] = (f"HIST{feed}_{name}", value)
    for row in PDELAY_REGS:
        table[getattr(R, f"LH_PDELAY_{row['name']}")] = (f"PDELAY_{row['name']}", row["reset"])
    return table
