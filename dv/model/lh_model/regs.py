"""Register offsets and fields from the C register header, and the register reference as a table."""

import os
import re
from dataclasses import dataclass

HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "lh_tsu_regs.h")

_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s*(.*?)\s*$")
_LITERAL = re.compile(r"\b(0[xX][0-9A-Fa-f]+|\d+)([uUlL]+)\b")
_CAST = re.compile(r"\(\s*(?:const\s+)?(?:unsigned|signed|u?int(?:8|16|32|64)_t|long|int|char|short)"
                   r"(?:\s+(?:long|int))*\s*\)")


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _to_python(body):
    body = _CAST.sub("", body)
    body = _LITERAL.sub(r"\1", body)
    body = body.replace("&&", " and ").replace("||", " or ")
    body = re.sub(r"!(?!=)", " not ", body)
    return body


class RegisterMap:
    """Every macro of the header, evaluated. Plain macros become ints, function macros callables."""

    def __init__(self, path=HEADER):
        self.path = os.path.abspath(path)
        self.values = {}
        self.unparsed = []
        scope = {"__builtins__": {}}
        with open(self.path, encoding="ascii") as handle:
            text = _strip_comments(handle.read())
        text = text.replace("\\\n", " ")
        for line in text.splitlines():
            match = _DEFINE.match(line)
            if not match:
                continue
            name, has_args, args, body = match.groups()
            if not body:
                continue
            expr = _to_python(body)
            if has_args:
                params = [a.strip() for a in args.split(",") if a.strip()]
                try:
                    func = eval(f"lambda {', '.join(params)}: {expr}", scope)  # noqa: S307
                except SyntaxError:
                    self.unparsed.append(line.strip())
                    continue
                self.values[name] = scope[name] = func
            else:
                try:
                    value = eval(expr, scope)  # noqa: S307
                except Exception:  # a macro that is not a number (include guards, strings, types)
                    self.unparsed.append(line.strip())
                    continue
                if isinstance(value, int) or callable(value):
                    self.values[name] = scope[name] = value
                else:
                    self.unparsed.append(line.strip())

    def __getattr__(self, name):
        try:
            return self.__dict__["values"][name]
        except KeyError:
            raise AttributeError(f"{name} is not defined in the register header") from None

    def __contains__(self, name):
        return name in self.values

    def names(self, prefix=""):
        return sorted(n for n in self.values if n.startswith(prefix))


_MAP = None


def regs():
    global _MAP
    if _MAP is None:
        _MAP = RegisterMap()
    return _MAP


# Register reference table
#
# Unlike the header macros above, these rows are copied from the register reference and, for the timing path
# (0x700 to 0xBFF), from the Registers part of each unit's section, so that a test can hold the header and the
# block against them.

FULL = 0xFFFF_FFFF


@dataclass(frozen=True)
class Reg:
    name: str
    offset: int
    access: str  # RO, RW, W1C, CMD, GRP (staged word), COMMIT (last word of a group), RW+CMD
    reset: int | None  # None for a live value
    bits: int = FULL  # implemented bits, the read-write ones for RW+CMD
    cmd: int = 0  # command bits, which read as zero
    group: str = ""
    signed: int = 0  # width of a field that reads back sign-extended to 32 bits
    header: str = ""  # the header's macro name of the offset

    @property
    def moving(self):
        return self.reset is None


def _row(offset, name, access, reset, bits=FULL, **extra):
    return dict(offset=offset, name=name, access=access, reset=reset, bits=bits, **extra)


GLOBAL_REGS = [
    _row(0x000, "ID", "RO", 0x4C48_5453),
    _row(0x004, "VERSION", "RO", 0x0001_0100),
    _row(0x008, "SCRATCH", "RW", 0),
    _row(0x010, "IRQ_STATUS", "W1C", 0, 0x3FFFF),
    _row(0x014, "IRQ_ENABLE", "RW", 0, 0x3FFFF),
    _row(0x020, "BYTE_TIME", "RW", 5_368_709),
    _row(0x024, "LINE_SEL", "RW", 0xA, 0xF),
]

TOD_REGS = [
    _row(0x100, "TIME_NS", "RO", None),
    _row(0x104, "TIME_SEC_LO", "RO", 0),
    _row(0x108, "TIME_SEC_HI", "RO", 0, 0xFFFF),
    _row(0x10C, "TIME_SUBNS", "RO", 0, 0xF_FFFF),
    _row(0x110, "TIME_UTC_SEC_LO", "RO", 0),
    _row(0x114, "TIME_UTC_SEC_HI", "RO", 0, 0xFFFF),
    _row(0x120, "ADDEND_FRAC", "GRP", 0, group="addend"),
    _row(0x124, "ADDEND_NS", "COMMIT", 3, 0xFF, group="addend"),
    _row(0x128, "ADDEND_MIN_FRAC", "GRP", 0xE666_6666, group="clamp"),
    _row(0x12C, "ADDEND_MIN_NS", "GRP", 2, 0xFF, group="clamp"),
    _row(0x130, "ADDEND_MAX_FRAC", "GRP", 0x1999_999A, group="clamp"),
    _row(0x134, "ADDEND_MAX_NS", "COMMIT", 3, 0xFF, group="clamp"),
    _row(0x140, "STEP_SUBNS", "GRP", 0, 0xFFFF, group="step"),
    _row(0x144, "STEP_NS", "GRP", 0, group="step"),
    _row(0x148, "STEP_SEC_LO", "GRP", 0, group="step"),
    _row(0x14C, "STEP_SEC_HI", "COMMIT", 0, 0xFFFF, group="step"),
    _row(0x150, "SET_SUBNS", "GRP", 0, 0xFFFF, group="set"),
    _row(0x154, "SET_NS", "GRP", 0, group="set"),
    _row(0x158, "SET_SEC_LO", "GRP", 0, group="set"),
    _row(0x15C, "SET_SEC_HI", "COMMIT", 0, 0xFFFF, group="set"),
    _row(0x160, "SLEW_AMT_LO", "GRP", 0, group="slew"),
    _row(0x164, "SLEW_AMT_HI", "COMMIT", 0, group="slew"),
    _row(0x168, "SLEW_RATE", "RW", 0x0064_0000),
    _row(0x16C, "SLEW_REMAIN_LO", "RO", 0),
    _row(0x170, "SLEW_REMAIN_HI", "RO", 0),
    _row(0x178, "UTC_OFFSET", "RO", 0, signed=16),
    _row(0x17C, "UTC_PENDING", "GRP", 0, 0xFFFF, group="utc", signed=16),
    _row(0x180, "UTC_APPLY_SEC_LO", "GRP", 0, group="utc"),
    _row(0x184, "UTC_APPLY_SEC_HI", "COMMIT", 0, 0xFFFF, group="utc"),
    _row(0x188, "CTRL", "CMD", 0, 0, cmd=0x1),
    _row(0x18C, "STATUS", "RO", 0, 0x1F3),
    _row(0x190, "SNAP_NS", "RO", 0),
    _row(0x194, "SNAP_SEC_LO", "RO", 0),
    _row(0x198, "SNAP_SEC_HI", "RO", 0, 0xFFFF),
    _row(0x19C, "SNAP_SUBNS", "RO", 0, 0xF_FFFF),
    _row(0x1A0, "SNAP_UTC_SEC_LO", "RO", 0),
    _row(0x1A4, "SNAP_UTC_SEC_HI", "RO", 0, 0xFFFF),
    _row(0x1B0, "CNT_STEP", "RO", 0),
    _row(0x1B4, "CNT_SET", "RO", 0),
    _row(0x1B8, "CNT_STEP_REFUSED", "RO", 0),
    _row(0x1BC, "CNT_ADDEND_CLAMP", "RO", 0),
    _row(0x1C0, "ADDEND_CUR_FRAC", "RO", 0),
    _row(0x1C4, "ADDEND_CUR_NS", "RO", 3, 0xFF),
]

RX_REGS = [
    _row(0x00, "RX_LATENCY", "RW", 0),
    _row(0x04, "CNT_FRAMES", "RO", 0),
    _row(0x08, "CNT_NO_SIDEBAND", "RO", 0),
    _row(0x0C, "CNT_STRAY_SIDEBAND", "RO", 0),
    _row(0x10, "CNT_MAC_ERR", "RO", 0),
    _row(0x14, "LAST_TAG", "RO", 0, 0xFFFF),
]

STAMP_REGS = [
    _row(0x00, "CNT_EVENTS", "RO", 0),
    _row(0x04, "CNT_STALE", "RO", 0),
    _row(0x08, "CNT_SOF_BAD", "RO", 0),
    _row(0x0C, "CNT_EPOCH", "RO", 0),
    _row(0x10, "FIFO_LEVEL", "RO", 0, 0x1F),
]

MATCH_REGS = [
    _row(0x00, "CTRL", "RW+CMD", 0x100, 0x100, cmd=0x3),
    _row(0x04, "AGE_OUT_NS", "RW", 100_000),
    _row(0x08, "STATUS", "RO", 0, 0x1),
    _row(0x0C, "HIGH_SEQ", "RO", 0),
    _row(0x10, "PENDING", "RO", 0, 0x1FFF),
    _row(0x14, "CNT_LOOKUPS", "RO", 0),
    _row(0x18, "CNT_PAIRS", "RO", 0),
    _row(0x1C, "CNT_LATE", "RO", 0),
    _row(0x20, "CNT_DUP", "RO", 0),
    _row(0x24, "CNT_AGED_SEQ", "RO", 0),
    _row(0x28, "CNT_AGED", "RO", 0),
    _row(0x2C, "CNT_FLUSHED", "RO", 0),
    _row(0x30, "CNT_INSTALLS", "RO", 0),
    _row(0x34, "CNT_STAMP_INVALID", "RO", 0),
    _row(0x38, "CNT_SCRUB_PAUSE", "RO", 0),
]

HIST_REGS = [
    _row(0x00, "CTRL", "RW+CMD", 0x100, 0x100, cmd=0x1),
    _row(0x04, "SNAP_PERIOD", "RW", 0, 0xFF),
    _row(0x08, "LAT_BASE", "RW", 0),
    _row(0x0C, "LAT_SHIFT", "RW", 8, 0x1F),
    _row(0x10, "SKEW_BASE", "RW", 0xFFFF_E000),
    _row(0x14, "SKEW_SHIFT", "RW", 10, 0x1F),
    _row(0x18, "STATUS", "RO", 0, 0x1F),
    _row(0x1C, "CNT_SNAPSHOTS", "RO", 0),
    _row(0x20, "CNT_MERGED", "RO", 0),
    _row(0x24, "CNT_LAT_SAMPLES", "RO", 0),
    _row(0x28, "CNT_SKEW_SAMPLES", "RO", 0),
]

DMA_REGS = [
    _row(0x600, "CTRL", "RW+CMD", 0, 0x1, cmd=0x2),
    _row(0x604, "STATUS", "RO", 0, 0xFF03),
    _row(0x608, "RING_BASE_LO", "GRP", 0, group="ring_base"),
    _row(0x60C, "RING_BASE_HI", "COMMIT", 0, group="ring_base"),
    _row(0x610, "RING_LOG2", "RW", 1, 0x1F),
    _row(0x614, "RING_TAIL", "RW", 0, 0xFFFF),
    _row(0x618, "RING_HEAD", "RO", 0, 0xFFFF),
    _row(0x61C, "FLUSH_TIME", "RW", 256, 0xFFFF),
    _row(0x620, "BUF_TIMEOUT", "RW", 33_333),
    _row(0x624, "IRQ_COUNT", "RW", 1, 0xFF),
    _row(0x628, "IRQ_TIME", "RW", 3_333),
    _row(0x62C, "ERR_ADDR_LO", "RO", 0),
    _row(0x630, "ERR_ADDR_HI", "RO", 0),
    _row(0x634, "CNT_RECORDS", "RO", 0),
    _row(0x638, "CNT_LOSS_RECORDS", "RO", 0),
    _row(0x63C, "CNT_DROP0", "RO", 0),
    _row(0x640, "CNT_DROP1", "RO", 0),
    _row(0x644, "CNT_LOST_SRC0", "RO", 0),
    _row(0x648, "CNT_LOST_SRC1", "RO", 0),
    _row(0x64C, "CNT_LOST_SRC2", "RO", 0),
    _row(0x650, "CNT_LOST_SRC3", "RO", 0),
    _row(0x654, "CNT_BURSTS", "RO", 0),
    _row(0x658, "CNT_BAD_DESC", "RO", 0),
    _row(0x65C, "CNT_COMPLETIONS", "RO", 0),
    _row(0x660, "CNT_BRESP_ERR", "RO", 0),
    _row(0x664, "CNT_RRESP_ERR", "RO", 0),
]

PARSE_REGS = [_row(0x700, "CTRL", "RW", 0x7, 0x7)] + [
    _row(0x704 + 4 * index, f"CNT_{name}", "RO", 0)
    for index, name in enumerate(("FRAMES", "SYNC", "FOLLOW_UP", "DELAY_RESP", "MAC_ERR", "TRUNCATED", "VERSION",
                                  "BAD_NS", "FRAGMENT", "IPV6_EXT", "NON_PTP", "ANNOUNCE", "SIGNALING",
                                  "MANAGEMENT", "PDELAY", "OTHER_TYPE"))
]

TSTX_REGS = [
    _row(0x00, "CTRL", "RW", 0, 0x13),
    _row(0x04, "VLAN_TCI", "RW", 0, 0xEFFF),
    _row(0x08, "DST_MAC_LO", "GRP", 0x1900_0000, group="dst_mac"),
    _row(0x0C, "DST_MAC_HI", "COMMIT", 0x011B, 0xFFFF, group="dst_mac"),
    _row(0x10, "SRC_MAC_LO", "GRP", 0, group="src_mac"),
    _row(0x14, "SRC_MAC_HI", "COMMIT", 0, 0xFFFF, group="src_mac"),
    _row(0x18, "SRC_IP4", "RW", 0),
    _row(0x1C, "DST_IP4", "RW", 0xE000_0181),
    _row(0x20, "SRC_IP6_0", "GRP", 0, group="src_ip6"),
    _row(0x24, "SRC_IP6_1", "GRP", 0, group="src_ip6"),
    _row(0x28, "SRC_IP6_2", "GRP", 0, group="src_ip6"),
    _row(0x2C, "SRC_IP6_3", "COMMIT", 0, group="src_ip6"),
    _row(0x30, "DST_IP6_0", "GRP", 0x181, group="dst_ip6"),
    _row(0x34, "DST_IP6_1", "GRP", 0, group="dst_ip6"),
    _row(0x38, "DST_IP6_2", "GRP", 0, group="dst_ip6"),
    _row(0x3C, "DST_IP6_3", "COMMIT", 0xFF0E_0000, group="dst_ip6"),
    _row(0x40, "IP_TRAFFIC", "RW", 0x100, 0xFF3F),
    _row(0x44, "UDP_SRC_PORT", "RW", 319, 0xFFFF),
    _row(0x48, "CLOCK_ID_LO", "GRP", 0, group="clock_id"),
    _row(0x4C, "CLOCK_ID_HI", "COMMIT", 0, group="clock_id"),
    _row(0x50, "PORT_NUMBER", "RW", 1, 0xFFFF),
    _row(0x54, "DOMAIN", "RW", 0, 0xFF),
    _row(0x58, "TX_LATENCY", "RW", 0),
    _row(0x5C, "TIMEOUT", "RW", 33_333),
    _row(0x60, "STATUS", "RO", 0, 0xFFFF_0001),
    _row(0x64, "CNT_REQUESTS", "RO", 0),
    _row(0x68, "CNT_FRAMES", "RO", 0),
    _row(0x6C, "CNT_SIDEBANDS", "RO", 0),
    _row(0x70, "CNT_ABANDONED", "RO", 0),
    _row(0x74, "CNT_REFUSED", "RO", 0),
    _row(0x78, "CNT_STRAY", "RO", 0),
]

ENGINE_COUNTERS = ("SYNC", "FOLLOW_UP", "DELAY_RESP", "MEAS", "COARSE", "DREQ", "DREQ_LOST", "DREQ_ABANDONED",
                   "DOMAIN", "MASTER", "DUPLICATE", "STALE", "SOF_BAD", "FUP_NO_SYNC", "SYNC_NO_FUP", "RESP_PORT",
                   "RESP_UNKNOWN", "EPOCH_SYNC", "EPOCH_DELAY", "RANGE")

ENGINE_REGS = [
    _row(0x800, "CTRL", "RW+CMD", 0x2, 0x3, cmd=0x100),
    _row(0x804, "DOMAIN", "RW", 0, 0xFF),
    _row(0x808, "MASTER_CLOCK_LO", "GRP", 0, group="master"),
    _row(0x80C, "MASTER_CLOCK_HI", "GRP", 0, group="master"),
    _row(0x810, "MASTER_PORT", "COMMIT", 0, 0xFFFF, group="master"),
    _row(0x814, "DREQ_EVERY", "RW", 1, 0xFF),
    _row(0x818, "DREQ_TIMEOUT", "RW", 0),
    _row(0x81C, "DREQ_SEED", "RW", 0x1F2E_3D4C),
    _row(0x820, "STATUS", "RO", 0, 0x3F7),
    _row(0x824, "MASTER_USE_CLOCK_LO", "RO", 0),
    _row(0x828, "MASTER_USE_CLOCK_HI", "RO", 0),
    _row(0x82C, "MASTER_USE_PORT", "RO", 0, 0xFFFF),
] + [_row(0x840 + 4 * index, f"CNT_{name}", "RO", 0) for index, name in enumerate(ENGINE_COUNTERS)] + [
    _row(0x900 + 0x10 * index + 4 * word, f"LAST_T{index + 1}_{name}", "RO", 0, bits)
    for index in range(4) for word, (name, bits) in enumerate((("NS", FULL), ("SEC_LO", FULL), ("SEC_HI", 0xFFFF),
                                                              ("SUBNS", 0xFFFF)))
] + [
    _row(0x940, "LAST_MS_LO", "RO", 0),
    _row(0x944, "LAST_MS_HI", "RO", 0),
    _row(0x948, "LAST_SM_LO", "RO", 0),
    _row(0x94C, "LAST_SM_HI", "RO", 0),
    _row(0x950, "LAST_SEQ", "RO", 0),
    _row(0x954, "LAST_INFO", "RO", 0, 0xFFF3),
]

SERVO_REGS = [
    _row(0xA00, "CTRL", "RW", 0, 0x1),
    _row(0xA04, "KP_ACQ", "RW", 0x6000, 0xFFFF),
    _row(0xA08, "KI_ACQ", "RW", 0x1000, 0xFFFF),
    _row(0xA0C, "KP_TRK", "RW", 0x0C00, 0xFFFF),
    _row(0xA10, "KI_TRK", "RW", 0x0060, 0xFFFF),
    _row(0xA14, "FILTER", "RW", 0x0404, 0x0F0F),
    _row(0xA18, "STEP_THRESH", "RW", 1000),
    _row(0xA1C, "LOCK_WINDOW", "RW", 30),
    _row(0xA20, "LOCK_COUNT", "RW", 32, 0xFF),
    _row(0xA24, "OUTLIER", "RW", 0x0440, 0xFFFF),
    _row(0xA28, "OUTLIER_FLOOR", "RW", 50),
    _row(0xA2C, "HOLDOVER_TIMEOUT", "RW", 0),
    _row(0xA40, "STATUS", "RO", 0, 0x1F7),
    _row(0xA44, "OFFSET_LO", "RO", 0),
    _row(0xA48, "OFFSET_HI", "RO", 0),
    _row(0xA4C, "DELAY_LO", "RO", 0),
    _row(0xA50, "DELAY_HI", "RO", 0),
    _row(0xA54, "FREQ_FRAC", "RO", 0),
    _row(0xA58, "FREQ_NS", "RO", 3, 0xFF),
    _row(0xA5C, "FBASE_LO", "RO", 0),
    _row(0xA60, "FBASE_HI", "RO", 0x3_0000),
    _row(0xA64, "FAVG_LO", "RO", 0),
    _row(0xA68, "FAVG_HI", "RO", 0x3_0000),
] + [
    _row(0xA80 + 4 * index, f"CNT_{name}", "RO", 0)
    for index, name in enumerate(("UPDATE", "DROP_EPOCH", "DROP_INTERVAL", "DROP_BUSY", "FREQ_SKIP", "OUTLIER",
                                  "CLAMP", "STEP", "STEP_REFUSED", "EXTERN_STEP", "HOLDOVER"))
]

PPS_REGS = [
    _row(0xB00, "CTRL", "RW", 0, 0x7),
    _row(0xB04, "LEAD", "RW", 0, 0xFFF),
    _row(0xB08, "WIDTH", "RW", 33_333_333),
    _row(0xB0C, "STATUS", "RO", 0, 0x1F07),
    _row(0xB10, "LAST_SEC_LO", "RO", 0),
    _row(0xB14, "LAST_SEC_HI", "RO", 0, 0xFFFF),
    _row(0xB20, "EVT_NS", "RO", 0),
    _row(0xB24, "EVT_SEC_LO", "RO", 0),
    _row(0xB28, "EVT_SEC_HI", "RO", 0, 0xFFFF),
    _row(0xB2C, "EVT_SUBNS", "RO", 0, 0x800F_FFFF),
    _row(0xB30, "CNT_PULSES", "RO", 0),
    _row(0xB34, "CNT_EVENTS", "RO", 0),
    _row(0xB38, "CNT_OVERFLOW", "RO", 0),
]

PDELAY_REGS = [
    _row(0xC00, "DELAY_MECH", "RW", 0, 0x1),
    _row(0xC04, "DELAY_MECH_CUR", "RO", 0, 0x1),
    _row(0xC08, "INTERVAL", "RW", 0, 0xFF),
    _row(0xC0C, "TIMEOUT", "RW", 0),
    _row(0xC10, "STATUS", "RO", 0, 0x33),
    _row(0xC14, "LAST_SEQ", "RO", 0, 0xFFFF),
    _row(0xC18, "LINK_LO", "RO", 0),
    _row(0xC1C, "LINK_HI", "RO", 0),
] + [
    _row(0xC20 + 0x10 * index + offset, f"T{index + 1}_{name}", "RO", 0, bits)
    for index in range(4)
    for offset, name, bits in ((0x0, "NS", FULL), (0x4, "SEC_LO", FULL), (0x8, "SEC_HI", 0xFFFF),
                               (0xC, "SUBNS", 0xFFFF))
] + [
    _row(0xC60, "CORR_LO", "RO", 0),
    _row(0xC64, "CORR_HI", "RO", 0),
    _row(0xC68, "RESP_CLOCK_LO", "RO", 0),
    _row(0xC6C, "RESP_CLOCK_HI", "RO", 0),
    _row(0xC70, "RESP_PORT", "RO", 0, 0xFFFF),
] + [
    _row(0xC80 + 4 * index, f"CNT_{name}", "RO", 0)
    for index, name in enumerate(("REQ_SENT", "REQ_ABANDONED", "RESP", "FUP", "SAMPLE", "LOST", "STALE", "DUPLICATE",
                                  "MULTI", "REQ_PORT", "DOMAIN", "FUP_NO_RESP", "EPOCH", "SOF_BAD", "RQ_ANSWER",
                                  "RQ_FULL", "RQ_SOF_BAD", "RQ_LOOP", "RESP_SENT", "FUP_SENT", "NO_FUP",
                                  "FUP_ABANDONED", "E2E_IGNORED", "P2P_DELAY_RESP"))
] + [
    _row(0xCE0, "TSTX_CNT_PD_REQ_FRAMES", "RO", 0),
    _row(0xCE4, "TSTX_CNT_PD_RESP_FRAMES", "RO", 0),
    _row(0xCE8, "TSTX_CNT_PD_FUP_FRAMES", "RO", 0),
    _row(0xCEC, "TSTX_CNT_PD_ABANDONED", "RO", 0),
    _row(0xCF0, "TSTX_NEXT_PD_SEQ", "RO", 0, 0xFFFF),
    _row(0xCF4, "SERVO_CNT_LINK", "RO", 0),
    _row(0xCF8, "SERVO_CNT_LINK_DROP", "RO", 0),
]

# (name prefix, base, stride, copies, rows, header block, header offset macro prefix)
BLOCKS = [
    ("GLOBAL", 0x000, 0, 1, GLOBAL_REGS, None, "LH_GLOBAL_"),
    ("TOD", 0x000, 0, 1, TOD_REGS, None, "LH_TOD_"),
    ("RX", 0x200, 0x20, 5, RX_REGS, "LH_RX_REG", "LH_RX_"),
    ("STAMP", 0x300, 0x20, 4, STAMP_REGS, "LH_STAMP_REG", "LH_STAMP_"),
    ("MATCH", 0x400, 0x80, 2, MATCH_REGS, "LH_MATCH_REG", "LH_MATCH_"),
    ("HIST", 0x500, 0x80, 2, HIST_REGS, "LH_HIST_REG", "LH_HIST_"),
    ("DMA", 0x000, 0, 1, DMA_REGS, None, "LH_DMA_"),
    ("PARSE", 0x000, 0, 1, PARSE_REGS, None, "LH_PARSE_"),
    ("TSTX", 0x780, 0, 1, TSTX_REGS, None, "LH_TSTX_"),
    ("ENGINE", 0x000, 0, 1, ENGINE_REGS, None, "LH_ENGINE_"),
    ("SERVO", 0x000, 0, 1, SERVO_REGS, None, "LH_SERVO_"),
    ("PPS", 0x000, 0, 1, PPS_REGS, None, "LH_PPS_"),
    ("PDELAY", 0x000, 0, 1, PDELAY_REGS, None, "LH_PDELAY_"),
]


def reference():
    """Every register of the reference, by name (RX2_CNT_FRAMES, TOD_TIME_NS, DMA_CTRL), in address order."""
    table = {}
    for prefix, base, stride, copies, rows, _, header in BLOCKS:
        for index in range(copies):
            tag = prefix if copies == 1 else f"{prefix}{index}"
            for row in rows:
                fields = dict(row)
                fields["offset"] = base + index * stride + row["offset"]
                fields["name"] = f"{tag}_{row['name']}"
                if fields.get("group"):
                    fields["group"] = f"{tag}_{fields['group']}"
                fields["header"] = header + row["name"]
                table[fields["name"]] = Reg(**fields)
    return dict(sorted(table.items(), key=lambda item: item[1].offset))


def header_disagreements(reg_map=None):
    """Rows whose offset the C header gives differently, as text."""
    reg_map = reg_map or regs()
    problems = []
    for prefix, base, stride, copies, rows, macro, header in BLOCKS:
        for index in range(copies):
            for row in rows:
                name = header + row["name"]
                if name not in reg_map:
                    problems.append(f"{name} is missing from the header")
                    continue
                offset = getattr(reg_map, name)
                if macro:
                    offset = getattr(reg_map, macro)(index, offset)
                want = base + index * stride + row["offset"]
                if offset != want:
                    problems.append(f"{name} copy {index}: header {offset:#05x}, reference {want:#05x}")
                reset = reg_map.values.get(f"{name}_RESET")
                if index == 0 and reset is not None and row["reset"] is not None and reset != row["reset"]:
                    problems.append(f"{name}: header reset {reset:#x}, reference {row['reset']:#x}")
    return problems
