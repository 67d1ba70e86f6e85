"""Cycle-level bench for the register block: structure packing, AXI4-Lite agents and the register model."""

import re
from pathlib import Path

import cocotb
from cocotb.triggers import Event, FallingEdge, Timer

REPO = Path(__file__).resolve().parents[3]

# Structure layouts of the shared package, most significant field first
TS = [("sec", 48), ("ns", 32), ("subns", 16)]
TOD_BUS = [("now", TS), ("epoch", 4), ("sec_edge", 1), ("stepped", 1)]
TOD_CFG = [
    ("addend", 40), ("addend_wr", 1), ("addend_min", 40), ("addend_max", 40), ("clamp_wr", 1),
    ("step_sec", 48), ("step_ns", 32), ("step_subns", 16), ("step_wr", 1),
    ("set_time", TS), ("set_wr", 1), ("slew_amt", 64), ("slew_wr", 1), ("slew_rate", 32),
    ("utc_pending", 16), ("utc_apply_sec", 48), ("utc_wr", 1), ("snap_req", 1),
]
TOD_STS = [
    ("addend", 40), ("utc_offset", 16), ("utc_sec", 48), ("utc_pending", 1), ("slew_active", 1),
    ("slew_remain", 64), ("snap_time", TS), ("snap_epoch", 4), ("snap_utc_sec", 48), ("snap_valid", 1),
    ("cnt_step", 32), ("cnt_set", 32), ("cnt_refused", 32), ("cnt_clamp", 32),
    ("evt_refused", 1), ("evt_snap", 1), ("addend_min", 40), ("addend_max", 40), ("evt_servo_taken", 1),
    ("evt_servo_refused", 1),
]
TSRX_CFG = [("rx_latency", 32)]
TSRX_STS = [
    ("last_tag", 16), ("cnt_frames", 32), ("cnt_no_sideband", 32), ("cnt_stray_sideband", 32),
    ("cnt_mac_err", 32), ("evt_err", 1),
]
STAMP_CFG = [("line", 1)]
STAMP_STS = [
    ("fifo_level", 5), ("cnt_events", 32), ("cnt_stale", 32), ("cnt_sof_bad", 32), ("cnt_epoch", 32),
    ("evt_flag", 1),
]
MATCH_CFG = [("flush", 1), ("resync", 1), ("scrub_en", 1), ("age_out_ns", 32)]
MATCH_STS = [
    ("high_valid", 1), ("high_seq", 32), ("pending", 13), ("cnt_lookups", 32), ("cnt_installs", 32),
    ("cnt_pairs", 32), ("cnt_late", 32), ("cnt_dup", 32), ("cnt_aged_seq", 32), ("cnt_aged", 32),
    ("cnt_flushed", 32), ("cnt_stamp_invalid", 32), ("cnt_scrub_pause", 32),
]
HIST_CFG = [
    ("enable", 1), ("snap_req", 1), ("snap_period", 8), ("lat_base", 32), ("lat_shift", 5),
    ("skew_base", 32), ("skew_shift", 5),
]
HIST_STS = [
    ("dump_busy", 1), ("snap_pending", 1), ("active_bank", 1), ("lat_sat", 1), ("skew_sat", 1),
    ("cnt_snapshots", 32), ("cnt_merged", 32), ("cnt_lat_samples", 32), ("cnt_skew_samples", 32),
    ("evt_done", 1),
]
DMA_CFG = [
    ("enable", 1), ("ring_reset", 1), ("ring_base", 64), ("ring_log2", 5), ("tail", 16), ("tail_wr", 1),
    ("flush_time", 16), ("buf_timeout", 32), ("irq_count", 8), ("irq_time", 32),
]
DMA_STS = [
    ("state", 2), ("err_code", 8), ("err_addr", 64), ("head", 16), ("cnt_records", 32),
    ("cnt_loss_records", 32), ("cnt_drop1", 32), ("cnt_drop0", 32), ("cnt_lost3", 32), ("cnt_lost2", 32),
    ("cnt_lost1", 32), ("cnt_lost0", 32), ("cnt_bursts", 32), ("cnt_bad_desc", 32), ("cnt_completions", 32),
    ("cnt_bresp_err", 32), ("cnt_rresp_err", 32), ("evt_done", 1), ("evt_err", 1), ("evt_drop", 1),
]

PDELAY_CFG = [("mech", 1), ("log_interval", 8), ("timeout", 32)]
PDELAY_LAST = [("t1", TS), ("t2", TS), ("t3", TS), ("t4", TS), ("corr", 64), ("link", 64), ("seq_id", 16),
               ("responder", 80)]
N_PCNT = 24
PDELAY_STS = [("mech_cur", 1), ("req_outstanding", 1), ("sample_seen", 1), ("resp_waiting", 2),
              ("last", PDELAY_LAST)] + [(f"cnt{index}", 32) for index in reversed(range(N_PCNT))] + [
              ("evt_sample", 1), ("evt_discard", 1)]
# Transmitter and servo values that the peer delay group shows, driven on their own harness signals
TX_PD = [("next_pd_seq", 16), ("cnt_pd_abandoned", 32), ("cnt_pd_fup_frames", 32), ("cnt_pd_resp_frames", 32),
         ("cnt_pd_req_frames", 32), ("cnt_link", 32), ("cnt_link_drop", 32)]
PCNT_NAMES = ["REQ_SENT", "REQ_ABANDONED", "RESP", "FUP", "SAMPLE", "LOST", "STALE", "DUPLICATE", "MULTI",
              "REQ_PORT", "DOMAIN", "FUP_NO_RESP", "EPOCH", "SOF_BAD", "RQ_ANSWER", "RQ_FULL", "RQ_SOF_BAD",
              "RQ_LOOP", "RESP_SENT", "FUP_SENT", "NO_FUP", "FUP_ABANDONED", "E2E_IGNORED", "P2P_DELAY_RESP"]

N_PORTS = 5
N_FEED_PORTS = 4
N_FEEDS = 2


def width(fields):
    return sum(f if isinstance(f, int) else width(f) for _, f in fields)


def pack(fields, values):
    word = 0
    for name, field in fields:
        if isinstance(field, int):
            bits = field
            value = values.get(name, 0)
        else:
            bits = width(field)
            value = pack(field, values.get(name, {}))
        word = (word << bits) | (value & ((1 << bits) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, field in reversed(fields):
        bits = field if isinstance(field, int) else width(field)
        part = word & ((1 << bits) - 1)
        values[name] = part if isinstance(field, int) else unpack(field, part)
        word >>= bits
    return values


def pack_array(fields, items):
    bits = width(fields)
    return sum(pack(fields, item) << (index * bits) for index, item in enumerate(items))


def unpack_array(fields, word, count):
    bits = width(fields)
    return [unpack(fields, (word >> (index * bits)) & ((1 << bits) - 1)) for index in range(count)]


def read_header():
    """Numeric #defines of the C register header."""
    defines = {}
    pattern = re.compile(r"^#define\s+(LH_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    for line in (REPO / "sw" / "lh_tsu_regs.h").read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


def merge(old, data, strb):
    out = 0
    for lane in range(4):
        source = data if (strb >> lane) & 1 else old
        out |= source & (0xFF << (8 * lane))
    return out


def ones(data, strb):
    out = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            out |= data & (0xFF << (8 * lane))
    return out


def ts_words(value):
    """A timestamp as its four register words: ns, seconds 31:0, seconds 47:32, subns."""
    return [value["ns"], value["sec"] & 0xFFFF_FFFF, value["sec"] >> 32, value["subns"]]


def exchange_words(last):
    """The latched words of one peer delay exchange, by header name."""
    words = {"LINK_LO": last["link"] & 0xFFFF_FFFF, "LINK_HI": last["link"] >> 32,
             "CORR_LO": last["corr"] & 0xFFFF_FFFF, "CORR_HI": last["corr"] >> 32,
             "RESP_CLOCK_LO": last["responder"] >> 16 & 0xFFFF_FFFF, "RESP_CLOCK_HI": last["responder"] >> 48,
             "RESP_PORT": last["responder"] & 0xFFFF}
    for index in range(4):
        for name, value in zip(("NS", "SEC_LO", "SEC_HI", "SUBNS"), ts_words(last[f"t{index + 1}"])):
            words[f"T{index + 1}_{name}"] = value
    return {"LH_PDELAY_" + name: value for name, value in words.items()}


EXCHANGE_WORDS = list(exchange_words(unpack(PDELAY_LAST, 0)))


def sext16(value):
    value &= 0xFFFF
    return value | 0xFFFF0000 if value & 0x8000 else value


class RegModel:
    """Register map as the specification describes it, built from the header's offsets."""

    def __init__(self, header):
        self.h = header
        h = header
        self.regs = {}
        self.groups = {}

        def add(addr, kind, mask=0xFFFFFFFF, reset=0, **extra):
            self.regs[addr] = dict(kind=kind, mask=mask, reset=reset, **extra)

        add(h["LH_GLOBAL_ID"], "const", reset=h["LH_GLOBAL_ID_RESET"])
        add(h["LH_GLOBAL_VERSION"], "const", reset=h["LH_GLOBAL_VERSION_RESET"])
        add(h["LH_GLOBAL_SCRATCH"], "rw")
        add(h["LH_GLOBAL_IRQ_STATUS"], "w1c", mask=h["LH_IRQ_ALL_MASK"])
        add(h["LH_GLOBAL_IRQ_ENABLE"], "rw", mask=h["LH_IRQ_ALL_MASK"])
        add(h["LH_GLOBAL_BYTE_TIME"], "rw", reset=h["LH_GLOBAL_BYTE_TIME_RESET"])
        add(h["LH_GLOBAL_LINE_SEL"], "rw", mask=h["LH_GLOBAL_LINE_SEL_MASK"], reset=h["LH_GLOBAL_LINE_SEL_RESET"])

        # Time of day
        for name in ("TIME_NS", "TIME_SEC_LO", "TIME_SEC_HI", "TIME_SUBNS", "TIME_UTC_SEC_LO", "TIME_UTC_SEC_HI"):
            add(h["LH_TOD_" + name], "time", word=name)
        self._group("addend", [("ADDEND_FRAC", 0xFFFFFFFF, h["LH_TOD_ADDEND_FRAC_RESET"])],
                    ("ADDEND_NS", 0xFF, h["LH_TOD_ADDEND_NS_RESET"]), "addend_wr")
        self._group("clamp", [("ADDEND_MIN_FRAC", 0xFFFFFFFF, h["LH_TOD_ADDEND_MIN_FRAC_RESET"]),
                              ("ADDEND_MIN_NS", 0xFF, h["LH_TOD_ADDEND_MIN_NS_RESET"]),
                              ("ADDEND_MAX_FRAC", 0xFFFFFFFF, h["LH_TOD_ADDEND_MAX_FRAC_RESET"])],
                    ("ADDEND_MAX_NS", 0xFF, h["LH_TOD_ADDEND_MAX_NS_RESET"]), "clamp_wr")
        self._group("step", [("STEP_SUBNS", 0xFFFF, 0), ("STEP_NS", 0xFFFFFFFF, 0), ("STEP_SEC_LO", 0xFFFFFFFF, 0)],
                    ("STEP_SEC_HI", 0xFFFF, 0), "step_wr")
        self._group("set", [("SET_SUBNS", 0xFFFF, 0), ("SET_NS", 0xFFFFFFFF, 0), ("SET_SEC_LO", 0xFFFFFFFF, 0)],
                    ("SET_SEC_HI", 0xFFFF, 0), "set_wr")
        self._group("slew", [("SLEW_AMT_LO", 0xFFFFFFFF, 0)], ("SLEW_AMT_HI", 0xFFFFFFFF, 0), "slew_wr")
        self._group("utc", [("UTC_PENDING", 0xFFFF, 0), ("UTC_APPLY_SEC_LO", 0xFFFFFFFF, 0)],
                    ("UTC_APPLY_SEC_HI", 0xFFFF, 0), "utc_wr")
        add(h["LH_TOD_SLEW_RATE"], "rw", reset=h["LH_TOD_SLEW_RATE_RESET"])
        add(h["LH_TOD_CTRL"], "ctrl", mask=0, pulses={0: ("tod", "snap_req")})
        for name, source in (
            ("SLEW_REMAIN_LO", lambda s: s["tod"]["slew_remain"] & 0xFFFFFFFF),
            ("SLEW_REMAIN_HI", lambda s: s["tod"]["slew_remain"] >> 32),
            ("UTC_OFFSET", lambda s: sext16(s["tod"]["utc_offset"])),
            ("STATUS", lambda s: s["tod"]["slew_active"] | s["tod"]["utc_pending"] << 1
             | s["epoch"] << 4 | s["tod"]["snap_valid"] << 8),
            ("SNAP_NS", lambda s: s["tod"]["snap_time"]["ns"]),
            ("SNAP_SEC_LO", lambda s: s["tod"]["snap_time"]["sec"] & 0xFFFFFFFF),
            ("SNAP_SEC_HI", lambda s: s["tod"]["snap_time"]["sec"] >> 32),
            ("SNAP_SUBNS", lambda s: s["tod"]["snap_time"]["subns"] | s["tod"]["snap_epoch"] << 16),
            ("SNAP_UTC_SEC_LO", lambda s: s["tod"]["snap_utc_sec"] & 0xFFFFFFFF),
            ("SNAP_UTC_SEC_HI", lambda s: s["tod"]["snap_utc_sec"] >> 32),
            ("CNT_STEP", lambda s: s["tod"]["cnt_step"]),
            ("CNT_SET", lambda s: s["tod"]["cnt_set"]),
            ("CNT_STEP_REFUSED", lambda s: s["tod"]["cnt_refused"]),
            ("CNT_ADDEND_CLAMP", lambda s: s["tod"]["cnt_clamp"]),
            ("ADDEND_CUR_FRAC", lambda s: s["tod"]["addend"] & 0xFFFFFFFF),
            ("ADDEND_CUR_NS", lambda s: s["tod"]["addend"] >> 32),
        ):
            add(h["LH_TOD_" + name], "ro", source=source)

        # Receive ports and stamp lanes
        for port in range(N_PORTS):
            base = h["LH_RX_BASE"] + port * h["LH_RX_STRIDE"]
            add(base + h["LH_RX_RX_LATENCY"], "rw", cfg=("tsrx", port, "rx_latency"))
            for reg, field in (("CNT_FRAMES", "cnt_frames"), ("CNT_NO_SIDEBAND", "cnt_no_sideband"),
                               ("CNT_STRAY_SIDEBAND", "cnt_stray_sideband"), ("CNT_MAC_ERR", "cnt_mac_err"),
                               ("LAST_TAG", "last_tag")):
                add(base + h["LH_RX_" + reg], "ro", source=lambda s, p=port, f=field: s["tsrx"][p][f])
        for lane in range(N_FEED_PORTS):
            base = h["LH_STAMP_BASE"] + lane * h["LH_STAMP_STRIDE"]
            for reg, field in (("CNT_EVENTS", "cnt_events"), ("CNT_STALE", "cnt_stale"),
                               ("CNT_SOF_BAD", "cnt_sof_bad"), ("CNT_EPOCH", "cnt_epoch"),
                               ("FIFO_LEVEL", "fifo_level")):
                add(base + h["LH_STAMP_" + reg], "ro", source=lambda s, n=lane, f=field: s["stamp"][n][f])

        # Matchers and histograms
        for feed in range(N_FEEDS):
            base = h["LH_MATCH_BASE"] + feed * h["LH_MATCH_STRIDE"]
            add(base + h["LH_MATCH_CTRL"], "ctrl", mask=h["LH_MATCH_CTRL_SCRUB_EN_MASK"],
                reset=h["LH_MATCH_CTRL_RESET"], pulses={0: ("match", feed, "flush"), 1: ("match", feed, "resync")})
            add(base + h["LH_MATCH_AGE_OUT_NS"], "rw", reset=h["LH_MATCH_AGE_OUT_NS_RESET"])
            for reg, field in (("STATUS", "high_valid"), ("HIGH_SEQ", "high_seq"), ("PENDING", "pending"),
                               ("CNT_LOOKUPS", "cnt_lookups"), ("CNT_PAIRS", "cnt_pairs"), ("CNT_LATE", "cnt_late"),
                               ("CNT_DUP", "cnt_dup"), ("CNT_AGED_SEQ", "cnt_aged_seq"), ("CNT_AGED", "cnt_aged"),
                               ("CNT_FLUSHED", "cnt_flushed"), ("CNT_INSTALLS", "cnt_installs"),
                               ("CNT_STAMP_INVALID", "cnt_stamp_invalid"), ("CNT_SCRUB_PAUSE", "cnt_scrub_pause")):
                add(base + h["LH_MATCH_" + reg], "ro", source=lambda s, n=feed, f=field: s["match"][n][f])
            base = h["LH_HIST_BASE"] + feed * h["LH_HIST_STRIDE"]
            add(base + h["LH_HIST_CTRL"], "ctrl", mask=h["LH_HIST_CTRL_ENABLE_MASK"], reset=h["LH_HIST_CTRL_RESET"],
                pulses={0: ("hist", feed, "snap_req")})
            add(base + h["LH_HIST_SNAP_PERIOD"], "rw", mask=h["LH_HIST_SNAP_PERIOD_MASK"])
            add(base + h["LH_HIST_LAT_BASE"], "rw", reset=h["LH_HIST_LAT_BASE_RESET"])
            add(base + h["LH_HIST_LAT_SHIFT"], "rw", mask=h["LH_HIST_LAT_SHIFT_MASK"],
                reset=h["LH_HIST_LAT_SHIFT_RESET"])
            add(base + h["LH_HIST_SKEW_BASE"], "rw", reset=h["LH_HIST_SKEW_BASE_RESET"])
            add(base + h["LH_HIST_SKEW_SHIFT"], "rw", mask=h["LH_HIST_SKEW_SHIFT_MASK"],
                reset=h["LH_HIST_SKEW_SHIFT_RESET"])
            add(base + h["LH_HIST_STATUS"], "ro", source=lambda s, n=feed: (
                s["hist"][n]["dump_busy"] | s["hist"][n]["snap_pending"] << 1 | s["hist"][n]["active_bank"] << 2
                | s["hist"][n]["lat_sat"] << 3 | s["hist"][n]["skew_sat"] << 4))
            for reg, field in (("CNT_SNAPSHOTS", "cnt_snapshots"), ("CNT_MERGED", "cnt_merged"),
                               ("CNT_LAT_SAMPLES", "cnt_lat_samples"), ("CNT_SKEW_SAMPLES", "cnt_skew_samples")):
                add(base + h["LH_HIST_" + reg], "ro", source=lambda s, n=feed, f=field: s["hist"][n][f])

        # Record writer
        add(h["LH_DMA_CTRL"], "ctrl", mask=h["LH_DMA_CTRL_ENABLE_MASK"], reset=h["LH_DMA_CTRL_RESET"],
            pulses={1: ("dma", "ring_reset")})
        add(h["LH_DMA_STATUS"], "ro", source=lambda s: s["dma"]["state"] | s["dma"]["err_code"] << 8)
        self._group("ring_base", [("RING_BASE_LO", 0xFFFFFFFF, 0)], ("RING_BASE_HI", 0xFFFFFFFF, 0), None,
                    prefix="LH_DMA_")
        add(h["LH_DMA_RING_LOG2"], "rw", mask=h["LH_DMA_RING_LOG2_MASK"], reset=h["LH_DMA_RING_LOG2_RESET"])
        add(h["LH_DMA_RING_TAIL"], "rw", mask=h["LH_DMA_RING_PTR_MASK"], write_pulse=("dma", "tail_wr"))
        add(h["LH_DMA_FLUSH_TIME"], "rw", mask=h["LH_DMA_FLUSH_TIME_MASK"], reset=h["LH_DMA_FLUSH_TIME_RESET"])
        add(h["LH_DMA_BUF_TIMEOUT"], "rw", reset=h["LH_DMA_BUF_TIMEOUT_RESET"])
        add(h["LH_DMA_IRQ_COUNT"], "rw", mask=h["LH_DMA_IRQ_COUNT_MASK"], reset=h["LH_DMA_IRQ_COUNT_RESET"])
        add(h["LH_DMA_IRQ_TIME"], "rw", reset=h["LH_DMA_IRQ_TIME_RESET"])
        for reg, source in (
            ("RING_HEAD", lambda s: s["dma"]["head"]),
            ("ERR_ADDR_LO", lambda s: s["dma"]["err_addr"] & 0xFFFFFFFF),
            ("ERR_ADDR_HI", lambda s: s["dma"]["err_addr"] >> 32),
            ("CNT_RECORDS", lambda s: s["dma"]["cnt_records"]),
            ("CNT_LOSS_RECORDS", lambda s: s["dma"]["cnt_loss_records"]),
            ("CNT_DROP0", lambda s: s["dma"]["cnt_drop0"]),
            ("CNT_DROP1", lambda s: s["dma"]["cnt_drop1"]),
            ("CNT_LOST_SRC0", lambda s: s["dma"]["cnt_lost0"]),
            ("CNT_LOST_SRC1", lambda s: s["dma"]["cnt_lost1"]),
            ("CNT_LOST_SRC2", lambda s: s["dma"]["cnt_lost2"]),
            ("CNT_LOST_SRC3", lambda s: s["dma"]["cnt_lost3"]),
            ("CNT_BURSTS", lambda s: s["dma"]["cnt_bursts"]),
            ("CNT_BAD_DESC", lambda s: s["dma"]["cnt_bad_desc"]),
            ("CNT_COMPLETIONS", lambda s: s["dma"]["cnt_completions"]),
            ("CNT_BRESP_ERR", lambda s: s["dma"]["cnt_bresp_err"]),
            ("CNT_RRESP_ERR", lambda s: s["dma"]["cnt_rresp_err"]),
        ):
            add(h["LH_DMA_" + reg], "ro", source=source)

        # Peer delay
        add(h["LH_PDELAY_DELAY_MECH"], "rw", mask=h["LH_PDELAY_DELAY_MECH_P2P_MASK"],
            reset=h["LH_PDELAY_DELAY_MECH_RESET"])
        add(h["LH_PDELAY_INTERVAL"], "rw", mask=h["LH_PDELAY_INTERVAL_MASK"], reset=h["LH_PDELAY_INTERVAL_RESET"])
        add(h["LH_PDELAY_TIMEOUT"], "rw", reset=h["LH_PDELAY_TIMEOUT_RESET"])
        for reg, source in (
            ("DELAY_MECH_CUR", lambda s: s["pdelay"]["mech_cur"]),
            ("STATUS", lambda s: s["pdelay"]["req_outstanding"] << h["LH_PDELAY_STATUS_REQ_OUTSTANDING_SHIFT"]
             | s["pdelay"]["sample_seen"] << h["LH_PDELAY_STATUS_SAMPLE_SEEN_SHIFT"]
             | s["pdelay"]["resp_waiting"] << h["LH_PDELAY_STATUS_RESP_WAITING_SHIFT"]),
            ("LAST_SEQ", lambda s: s["pdelay"]["last"]["seq_id"]),
            ("TSTX_CNT_PD_REQ_FRAMES", lambda s: s["tx_pd"]["cnt_pd_req_frames"]),
            ("TSTX_CNT_PD_RESP_FRAMES", lambda s: s["tx_pd"]["cnt_pd_resp_frames"]),
            ("TSTX_CNT_PD_FUP_FRAMES", lambda s: s["tx_pd"]["cnt_pd_fup_frames"]),
            ("TSTX_CNT_PD_ABANDONED", lambda s: s["tx_pd"]["cnt_pd_abandoned"]),
            ("TSTX_NEXT_PD_SEQ", lambda s: s["tx_pd"]["next_pd_seq"]),
            ("SERVO_CNT_LINK", lambda s: s["tx_pd"]["cnt_link"]),
            ("SERVO_CNT_LINK_DROP", lambda s: s["tx_pd"]["cnt_link_drop"]),
        ):
            add(h["LH_PDELAY_" + reg], "ro", source=source)
        for index, name in enumerate(PCNT_NAMES):
            assert h["LH_PDELAY_CNT_" + name] == h["LH_PDELAY_CNT_BASE"] + 4 * index
            add(h["LH_PDELAY_CNT_" + name], "ro", source=lambda s, i=index: s["pdelay"][f"cnt{i}"])
        for name in EXCHANGE_WORDS:
            add(h[name], "exchange", word=name)
        self.reset()

    def _group(self, name, staged, commit, pulse, prefix="LH_TOD_"):
        addrs = []
        for reg, mask, reset in staged:
            addr = self.h[prefix + reg]
            self.regs[addr] = dict(kind="staged", mask=mask, reset=reset, group=name)
            addrs.append(addr)
        reg, mask, reset = commit
        addr = self.h[prefix + reg]
        self.regs[addr] = dict(kind="commit", mask=mask, reset=reset, group=name, pulse=pulse)
        self.groups[name] = dict(staged=addrs, commit=addr)

    def reset(self):
        self.value = {addr: reg["reset"] for addr, reg in self.regs.items()}
        self.staged = {addr: reg["reset"] for addr, reg in self.regs.items() if reg["kind"] == "staged"}

    def writable(self):
        return [addr for addr, reg in self.regs.items() if reg["kind"] in ("rw", "staged", "commit", "ctrl", "w1c")]

    def write(self, addr, data, strb):
        """Apply a write; returns the pulses it raises as (unit, [index,] field) tuples."""
        pulses = []
        reg = self.regs.get(addr & ~3)
        if reg is None:
            return pulses
        addr &= ~3
        kind = reg["kind"]
        if kind == "rw":
            self.value[addr] = merge(self.value[addr], data, strb) & reg["mask"]
            if "write_pulse" in reg:
                pulses.append(reg["write_pulse"])
        elif kind == "w1c":
            self.value[addr] &= ~ones(data, strb) & reg["mask"]
        elif kind == "ctrl":
            self.value[addr] = merge(self.value[addr], data, strb) & reg["mask"]
            for bit, pulse in reg["pulses"].items():
                if (ones(data, strb) >> bit) & 1:
                    pulses.append(pulse)
        elif kind == "staged":
            self.staged[addr] = merge(self.staged[addr], data, strb) & reg["mask"]
        elif kind == "commit":
            self.value[addr] = merge(self.value[addr], data, strb) & reg["mask"]
            for staged in self.groups[reg["group"]]["staged"]:
                self.value[staged] = self.staged[staged]
            if reg["pulse"]:
                pulses.append(("tod", reg["pulse"]))
        return pulses

    def set_irq(self, bits):
        addr = self.h["LH_GLOBAL_IRQ_STATUS"]
        self.value[addr] |= bits

    def read(self, addr, status, latch, values=None):
        """Expected read data; status holds the unit status values, latch the full-time latch, and values the
        register contents to use instead of the current ones."""
        values = self.value if values is None else values
        reg = self.regs.get(addr & ~3)
        if reg is None:
            return 0
        addr &= ~3
        kind = reg["kind"]
        if kind == "ro":
            return reg["source"](status) & 0xFFFFFFFF
        if kind == "time":
            return latch[reg["word"]]
        if kind == "exchange":
            return exchange_words(latch["PDELAY"])[reg["word"]]
        if addr == self.h["LH_TOD_UTC_PENDING"]:
            return sext16(values[addr])
        return values[addr]

    def word(self, name):
        return self.value[self.h[name]]

    def expected_cfg(self):
        """Configuration outputs implied by the register values."""
        h = self.h
        w = self.word
        tod = dict(
            addend=w("LH_TOD_ADDEND_NS") << 32 | w("LH_TOD_ADDEND_FRAC"),
            addend_min=w("LH_TOD_ADDEND_MIN_NS") << 32 | w("LH_TOD_ADDEND_MIN_FRAC"),
            addend_max=w("LH_TOD_ADDEND_MAX_NS") << 32 | w("LH_TOD_ADDEND_MAX_FRAC"),
            step_sec=w("LH_TOD_STEP_SEC_HI") << 32 | w("LH_TOD_STEP_SEC_LO"),
            step_ns=w("LH_TOD_STEP_NS"), step_subns=w("LH_TOD_STEP_SUBNS"),
            set_time=dict(sec=w("LH_TOD_SET_SEC_HI") << 32 | w("LH_TOD_SET_SEC_LO"), ns=w("LH_TOD_SET_NS"),
                          subns=w("LH_TOD_SET_SUBNS")),
            slew_amt=w("LH_TOD_SLEW_AMT_HI") << 32 | w("LH_TOD_SLEW_AMT_LO"),
            slew_rate=w("LH_TOD_SLEW_RATE"), utc_pending=w("LH_TOD_UTC_PENDING"),
            utc_apply_sec=w("LH_TOD_UTC_APPLY_SEC_HI") << 32 | w("LH_TOD_UTC_APPLY_SEC_LO"),
        )
        tsrx = [dict(rx_latency=self.value[h["LH_RX_BASE"] + port * h["LH_RX_STRIDE"]]) for port in range(N_PORTS)]
        line_sel = w("LH_GLOBAL_LINE_SEL")
        stamp = [dict(line=(line_sel >> lane) & 1) for lane in range(N_FEED_PORTS)]
        match = []
        hist = []
        for feed in range(N_FEEDS):
            mbase = h["LH_MATCH_BASE"] + feed * h["LH_MATCH_STRIDE"]
            hbase = h["LH_HIST_BASE"] + feed * h["LH_HIST_STRIDE"]
            match.append(dict(scrub_en=(self.value[mbase] >> 8) & 1,
                              age_out_ns=self.value[mbase + h["LH_MATCH_AGE_OUT_NS"]]))
            hist.append(dict(
                enable=(self.value[hbase] >> 8) & 1,
                snap_period=self.value[hbase + h["LH_HIST_SNAP_PERIOD"]],
                lat_base=self.value[hbase + h["LH_HIST_LAT_BASE"]],
                lat_shift=self.value[hbase + h["LH_HIST_LAT_SHIFT"]],
                skew_base=self.value[hbase + h["LH_HIST_SKEW_BASE"]],
                skew_shift=self.value[hbase + h["LH_HIST_SKEW_SHIFT"]],
            ))
        dma = dict(
            enable=w("LH_DMA_CTRL") & 1,
            ring_base=w("LH_DMA_RING_BASE_HI") << 32 | w("LH_DMA_RING_BASE_LO"),
            ring_log2=w("LH_DMA_RING_LOG2"), tail=w("LH_DMA_RING_TAIL"), flush_time=w("LH_DMA_FLUSH_TIME"),
            buf_timeout=w("LH_DMA_BUF_TIMEOUT"), irq_count=w("LH_DMA_IRQ_COUNT"), irq_time=w("LH_DMA_IRQ_TIME"),
        )
        pdelay = dict(mech=w("LH_PDELAY_DELAY_MECH"), log_interval=w("LH_PDELAY_INTERVAL"),
                      timeout=w("LH_PDELAY_TIMEOUT"))
        return dict(tod=tod, byte_time=w("LH_GLOBAL_BYTE_TIME"), tsrx=tsrx, stamp=stamp, match=match, hist=hist,
                    dma=dma, pdelay=pdelay)


TOD_PULSES = ("addend_wr", "clamp_wr", "step_wr", "set_wr", "slew_wr", "utc_wr", "snap_req")


class WriteOp:
    def __init__(self, addr, data, strb=0xF, aw_delay=0, w_delay=0, b_delay=0):
        self.addr, self.data, self.strb = addr, data, strb
        self.aw_delay, self.w_delay, self.b_delay = aw_delay, w_delay, b_delay
        self.start = None
        self.aw_hs = self.w_hs = self.b_rise = self.b_hs = None
        self.resp = None
        self.done = Event()

    def request_taken_before(self, cycle):
        return self.aw_hs is not None and self.w_hs is not None and max(self.aw_hs, self.w_hs) < cycle

    def step_request(self, cycle, out, drive):
        if self.start is None:
            self.start = cycle
        if self.aw_hs is None and cycle >= self.start + self.aw_delay:
            drive["csr_awvalid"] = 1
            drive["csr_awaddr"] = self.addr
            if out["csr_awready"]:
                self.aw_hs = cycle
        if self.w_hs is None and cycle >= self.start + self.w_delay:
            drive["csr_wvalid"] = 1
            drive["csr_wdata"] = self.data
            drive["csr_wstrb"] = self.strb
            if out["csr_wready"]:
                self.w_hs = cycle

    def step(self, cycle, out, drive):
        self.step_request(cycle, out, drive)
        if out["csr_bvalid"]:
            if self.aw_hs is None or self.w_hs is None:
                raise AssertionError(f"BVALID in cycle {cycle} before the write was accepted")
            if self.b_rise is None:
                self.b_rise = cycle
            if cycle >= self.b_rise + self.b_delay:
                drive["csr_bready"] = 1
                self.b_hs = cycle
                self.resp = out["csr_bresp"]
                self.done.set()
                return True
        return False


class ReadOp:
    def __init__(self, addr, ar_delay=0, r_delay=0):
        self.addr = addr
        self.ar_delay, self.r_delay = ar_delay, r_delay
        self.start = None
        self.ar_hs = self.r_rise = self.r_hs = None
        self.data = None
        self.resp = None
        self.first_data = None
        self.done = Event()

    def request_taken_before(self, cycle):
        return self.ar_hs is not None and self.ar_hs < cycle

    def step_request(self, cycle, out, drive):
        if self.start is None:
            self.start = cycle
        if self.ar_hs is None and cycle >= self.start + self.ar_delay:
            drive["csr_arvalid"] = 1
            drive["csr_araddr"] = self.addr
            if out["csr_arready"]:
                self.ar_hs = cycle

    def step(self, cycle, out, drive):
        self.step_request(cycle, out, drive)
        if out["csr_rvalid"]:
            if self.ar_hs is None:
                raise AssertionError(f"RVALID in cycle {cycle} before the read was accepted")
            if self.r_rise is None:
                self.r_rise = cycle
                self.first_data = out["csr_rdata"]
            elif out["csr_rdata"] != self.first_data:
                raise AssertionError(f"RDATA changed while RVALID waited for RREADY (cycle {cycle})")
            if cycle >= self.r_rise + self.r_delay:
                drive["csr_rready"] = 1
                self.r_hs = cycle
                self.data = out["csr_rdata"]
                self.resp = out["csr_rresp"]
                self.done.set()
                return True
        return False


class Bench:
    """Drives every input just after the falling edge and samples every output there, one cycle at a time."""

    OUTPUTS = ("csr_awready", "csr_wready", "csr_bvalid", "csr_bresp", "csr_arready", "csr_rvalid", "csr_rdata",
               "csr_rresp", "irq")

    def __init__(self, dut, rng, watchdog=20000):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.watchdog = watchdog
        self.timed_out = False
        self.write_queue = []
        self.read_queue = []
        self.irq_plan = {}
        self.cfg_log = {}
        self.exchange_log = []
        self.pulses = []
        self.irq_log = {}
        self.cfg = None
        self.rst_n = 0
        self.reset_log = []
        self.header = read_header()
        self.model = RegModel(self.header)
        self.tod_base_ns = 999_990_000
        self.tod_base_sec = 0x1234_5678_9A
        self.utc_offset = 37
        self.status = self.random_status()
        self.status_dirty = True
        self.stop = False
        self.tick = Event()

    # Time driven on the bus in a cycle. It runs at 3 ns per cycle from just below a second boundary, and the
    # seconds also step every five cycles so that a latch taken one cycle early or late shows in every field.
    def tod_at(self, cycle):
        total = self.tod_base_ns + 3 * cycle
        sec = self.tod_base_sec + total // 1_000_000_000 + cycle // 5
        return dict(now=dict(sec=sec, ns=total % 1_000_000_000,
                             subns=(cycle * 0x2F1) & 0xFFFF),
                    epoch=(cycle // 97) & 0xF, sec_edge=0, stepped=0)

    def utc_at(self, cycle):
        return self.tod_at(cycle)["now"]["sec"] - self.utc_offset

    def random_status(self):
        r = self.rng.getrandbits

        def fill(fields):
            return {name: (r(f) if isinstance(f, int) else fill(f)) for name, f in fields}

        status = dict(
            tod=fill(TOD_STS),
            tsrx=[fill(TSRX_STS) for _ in range(N_PORTS)],
            stamp=[fill(STAMP_STS) for _ in range(N_FEED_PORTS)],
            match=[fill(MATCH_STS) for _ in range(N_FEEDS)],
            hist=[fill(HIST_STS) for _ in range(N_FEEDS)],
            dma=fill(DMA_STS),
            pdelay=fill(PDELAY_STS),
            tx_pd=fill(TX_PD),
        )
        for unit in ("tod", "dma", "pdelay"):
            for name in list(status[unit]):
                if name.startswith("evt_"):
                    status[unit][name] = 0
        for unit in ("tsrx", "stamp", "hist"):
            for item in status[unit]:
                for name in list(item):
                    if name.startswith("evt_"):
                        item[name] = 0
        return status

    def set_status(self, status):
        self.status = status
        self.status_dirty = True

    def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("csr_awvalid", "csr_wvalid", "csr_bready", "csr_arvalid", "csr_rready"):
            getattr(dut, name).value = 0
        dut.csr_awaddr.value = 0
        dut.csr_araddr.value = 0
        dut.csr_wdata.value = 0
        dut.csr_wstrb.value = 0
        dut.csr_awprot.value = 0
        dut.csr_arprot.value = 0
        self.drive_status(0, 0, force=True)
        cocotb.start_soon(self.run())

    def drive_status(self, cycle, irq_bits, force=False):
        """Status vectors for one cycle; irq_bits are one-cycle event pulses by interrupt source."""
        dut = self.dut
        tod_sts = dict(self.status["tod"])
        tod_sts["utc_sec"] = self.utc_at(cycle)
        tod_sts["evt_refused"] = (irq_bits >> self.header["LH_IRQ_TOD_REFUSED_SHIFT"]) & 1
        tod_sts["evt_snap"] = (irq_bits >> self.header["LH_IRQ_TOD_SNAP_SHIFT"]) & 1
        dut.tod.value = pack(TOD_BUS, self.tod_at(cycle))
        dut.tod_sts.value = pack(TOD_STS, tod_sts)
        if self.status_dirty or irq_bits or self.last_irq_bits or force:
            h = self.header
            dma = dict(self.status["dma"])
            dma["evt_done"] = (irq_bits >> h["LH_IRQ_DMA_DONE_SHIFT"]) & 1
            dma["evt_err"] = (irq_bits >> h["LH_IRQ_DMA_ERR_SHIFT"]) & 1
            dma["evt_drop"] = (irq_bits >> h["LH_IRQ_DMA_DROP_SHIFT"]) & 1
            hist = [dict(item) for item in self.status["hist"]]
            hist[cycle % N_FEEDS]["evt_done"] = (irq_bits >> h["LH_IRQ_HIST_DONE_SHIFT"]) & 1
            tsrx = [dict(item) for item in self.status["tsrx"]]
            tsrx[cycle % N_PORTS]["evt_err"] = (irq_bits >> h["LH_IRQ_SOF_ERR_SHIFT"]) & 1
            stamp = [dict(item) for item in self.status["stamp"]]
            stamp[cycle % N_FEED_PORTS]["evt_flag"] = (irq_bits >> h["LH_IRQ_STAMP_FLAG_SHIFT"]) & 1
            dut.dma_sts.value = pack(DMA_STS, dma)
            dut.hist_sts.value = pack_array(HIST_STS, hist)
            dut.tsrx_sts.value = pack_array(TSRX_STS, tsrx)
            dut.stamp_sts.value = pack_array(STAMP_STS, stamp)
            dut.match_sts.value = pack_array(MATCH_STS, self.status["match"])
            pdelay = dict(self.status["pdelay"])
            pdelay["evt_discard"] = (irq_bits >> h["LH_IRQ_PDELAY_DISCARD_SHIFT"]) & 1
            pdelay["evt_sample"] = (irq_bits >> h["LH_IRQ_PDELAY_SAMPLE_SHIFT"]) & 1
            dut.pdelay_sts.value = pack(PDELAY_STS, pdelay)
            tx_pd = self.status["tx_pd"]
            dut.tstx_next_pd_seq.value = tx_pd["next_pd_seq"]
            dut.tstx_pd_cnt.value = (tx_pd["cnt_pd_abandoned"] << 96 | tx_pd["cnt_pd_fup_frames"] << 64
                                     | tx_pd["cnt_pd_resp_frames"] << 32 | tx_pd["cnt_pd_req_frames"])
            dut.servo_cnt_link.value = tx_pd["cnt_link"]
            dut.servo_cnt_link_drop.value = tx_pd["cnt_link_drop"]
            # Exchanges by the cycle from which they are driven
            if not self.exchange_log or self.exchange_log[-1][1] != self.status["pdelay"]["last"]:
                self.exchange_log.append((cycle, self.status["pdelay"]["last"]))
            self.status_dirty = False
        self.last_irq_bits = irq_bits

    last_irq_bits = 0

    def sample(self):
        """Outputs of the current cycle; an unknown value reads as None (only possible before the first reset)."""
        out = {}
        for name in self.OUTPUTS:
            value = getattr(self.dut, name).value
            out[name] = int(value) if value.is_resolvable else None
        return out

    def sample_cfg(self):
        dut = self.dut
        return dict(
            tod=unpack(TOD_CFG, int(dut.tod_cfg.value)),
            byte_time=int(dut.byte_time.value),
            tsrx=unpack_array(TSRX_CFG, int(dut.tsrx_cfg.value), N_PORTS),
            stamp=unpack_array(STAMP_CFG, int(dut.stamp_cfg.value), N_FEED_PORTS),
            match=unpack_array(MATCH_CFG, int(dut.match_cfg.value), N_FEEDS),
            hist=unpack_array(HIST_CFG, int(dut.hist_cfg.value), N_FEEDS),
            dma=unpack(DMA_CFG, int(dut.dma_cfg.value)),
            pdelay=unpack(PDELAY_CFG, int(dut.pdelay_cfg.value)),
        )

    def pulses_of(self, cfg):
        seen = []
        for name in TOD_PULSES:
            if cfg["tod"][name]:
                seen.append(("tod", name))
        for feed in range(N_FEEDS):
            for name in ("flush", "resync"):
                if cfg["match"][feed][name]:
                    seen.append(("match", feed, name))
            if cfg["hist"][feed]["snap_req"]:
                seen.append(("hist", feed, "snap_req"))
        for name in ("ring_reset", "tail_wr"):
            if cfg["dma"][name]:
                seen.append(("dma", name))
        return seen

    async def run(self):
        dut = self.dut
        start = self.cycle
        while not self.stop:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            # Reset first, so that the outputs sampled below are the ones the next rising edge sees
            dut.rst_n.value = self.rst_n
            await Timer(1, "ps")
            out = self.sample()
            if self.rst_n:
                cfg = self.sample_cfg()
                self.cfg = cfg
                self.cfg_log[cycle] = cfg["pdelay"]
                for pulse in self.pulses_of(cfg):
                    self.pulses.append((cycle, pulse))
            else:
                self.reset_log.append((cycle, out))
            self.irq_log[cycle] = out["irq"]
            drive = dict(csr_awvalid=0, csr_wvalid=0, csr_bready=0, csr_arvalid=0, csr_rready=0)
            for queue in (self.write_queue, self.read_queue):
                if not queue:
                    continue
                head = queue[0]
                finished = head.step(cycle, out, drive)
                # The next request is presented once the head's own request has been taken
                if len(queue) > 1 and head.request_taken_before(cycle):
                    queue[1].step_request(cycle, out, drive)
                if finished:
                    queue.pop(0)
            for name, value in drive.items():
                getattr(dut, name).value = value
            self.drive_status(cycle, self.irq_plan.pop(cycle, 0))
            tick = self.tick
            self.tick = Event()
            if cycle - start > self.watchdog:
                self.timed_out = True
                for op in self.write_queue + self.read_queue:
                    op.done.set()
                tick.set()
                raise AssertionError(f"cycle watchdog: {self.watchdog} cycles")
            tick.set()

    async def cycles(self, count):
        """Return after the bench has processed count more cycles."""
        for _ in range(count):
            await self.tick.wait()
            if self.timed_out:
                raise AssertionError("cycle watchdog")

    async def reset(self, cycles=8):
        self.rst_n = 0
        await self.cycles(cycles)
        self.rst_n = 1
        self.model.reset()
        self.write_queue.clear()
        self.read_queue.clear()
        await self.cycles(2)

    async def wait(self, op):
        await op.done.wait()
        if self.timed_out:
            raise AssertionError("cycle watchdog")
        return op

    def post_write(self, addr, data, strb=0xF, **delays):
        op = WriteOp(addr, data, strb, **delays)
        self.write_queue.append(op)
        return op

    def post_read(self, addr, **delays):
        op = ReadOp(addr, **delays)
        self.read_queue.append(op)
        return op

    async def write(self, addr, data, strb=0xF, **delays):
        """Write, check the response and its timing, update the model, and check the pulses it raised."""
        op = await self.wait(self.post_write(addr, data, strb, **delays))
        assert op.resp == 0, f"write 0x{addr:03x}: BRESP {op.resp}"
        assert op.b_rise == max(op.aw_hs, op.w_hs) + 2, (
            f"write 0x{addr:03x}: BVALID in cycle {op.b_rise}, handshakes {op.aw_hs} {op.w_hs}")
        expected = sorted(self.model.write(addr, data, strb), key=str)
        await self.cycles(1)
        seen = sorted((p for c, p in self.pulses if c == op.b_rise), key=str)
        assert seen == expected, f"write 0x{addr:03x}: pulses {seen} in cycle {op.b_rise}, expected {expected}"
        stray = [(c, p) for c, p in self.pulses if c != op.b_rise]
        assert not stray, f"pulses outside a commit cycle: {stray}"
        self.pulses.clear()
        return op

    async def read(self, addr, **delays):
        op = await self.wait(self.post_read(addr, **delays))
        assert op.resp == 0, f"read 0x{addr:03x}: RRESP {op.resp}"
        assert op.r_rise == op.ar_hs + 3, f"read 0x{addr:03x}: RVALID in cycle {op.r_rise}, AR in {op.ar_hs}"
        return op
