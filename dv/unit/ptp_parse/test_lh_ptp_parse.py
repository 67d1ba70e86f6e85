"""Unit tests of lh_ptp_parse: frames built with scapy, driven at one beat per cycle and checked in every cycle."""

import os
import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge

from parse_model import (ACCEPT, ANNOUNCE, DELAY_REQ, DELAY_RESP, DROPS, FIELD_STARTS, FOLLOW_UP, IPV6_EXT,
                         MANAGEMENT, NS_PER_SEC, OUTCOMES, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, SIGNALING, SYNC,
                         TPID_CTAG, TPID_STAG, TYPE_LEN, PtpFields, Transport, classify, frame_bytes, intended_fields,
                         ipv4_layer, l2_head, ptp_bytes, random_fields, scapy_pdelay)
from scapy.layers.inet import TCP, UDP, fragment
from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment, IPv6ExtHdrHopByHop,
                                IPv6ExtHdrRouting)
from scapy.layers.l2 import ARP
from scapy.packet import Raw

from lh_model.regs import RegisterMap

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

TAG_SETS = [(), (TPID_CTAG,), (TPID_STAG,), (TPID_CTAG, TPID_CTAG), (TPID_CTAG, TPID_STAG),
            (TPID_STAG, TPID_CTAG), (TPID_STAG, TPID_STAG)]
FORMATS = [Transport("l2"), Transport("ipv4", ihl=5), Transport("ipv4", ihl=6), Transport("ipv4", ihl=15),
           Transport("ipv6")]
PASSED = [SYNC, FOLLOW_UP, DELAY_RESP]
PDELAY = [PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU]

REGS = RegisterMap()


def reg(name):
    return getattr(REGS, name)


PARSE_BASE = reg("LH_PARSE_CTRL")
PARSE_END = PARSE_BASE + 0x80
COUNTER_NAMES = ["frames"] + OUTCOMES
ENABLE_MASKS = [reg("LH_PARSE_CTRL_L2_EN_MASK"), reg("LH_PARSE_CTRL_IPV4_EN_MASK"),
                reg("LH_PARSE_CTRL_IPV6_EN_MASK")]

SIGNED = {"correction": 64, "log_interval": 8}
MSG_SIGNALS = ["msg_type", "version", "msg_len", "domain", "flags", "correction", "src_port", "seq_id",
               "log_interval", "body_sec", "body_ns", "req_port"]


@dataclass
class Frame:
    data: bytes
    user: int = 0
    intent: str | None = None
    fields: dict | None = None
    sof_mode: str = "normal"


@dataclass
class Sent:
    """A frame on the wire: its bytes, the cycles of its first and last beats and its SOF report."""
    frame: Frame
    first: int
    last: int = -1
    sof: dict | None = None


def sext(value, width):
    return value - (1 << width) if value >> (width - 1) else value


class Bench:
    """Drives one cycle at a time on the falling edge and checks every output of the cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.cfg = (1, 1, 1)
        self.cfg_at = {}
        self.sof_at = {}
        self.judge_at = {}
        self.pending = []
        self.tally = Counter()
        self.cfg = (1, 1, 1)
        self.rd_expect = 0
        self.current = None
        self.first_cycles = set()
        self.stray_sof = 0.0
        self.read_rate = 0.0
        self.rd_expect = 0
        self.rd_pending = None
        self.reads = 0
        self.descriptors = 0
        self.judged = 0
        # Outputs are undefined until the first reset edge
        self.live = False

    # Outputs

    def read_msg(self):
        got = {}
        for name in MSG_SIGNALS:
            signal = name if name.startswith("msg_") else "msg_" + name
            value = int(getattr(self.dut, signal).value)
            got[name] = sext(value, SIGNED[name]) if name in SIGNED else value
        return got

    def reg_value(self, offset):
        """Register contents in this cycle, from the spec's register table."""
        if offset == reg("LH_PARSE_CTRL"):
            return sum(mask for mask, on in zip(ENABLE_MASKS, self.cfg) if on)
        for name in COUNTER_NAMES:
            if offset == reg("LH_PARSE_CNT_" + name.upper()):
                return self.tally[name] & 0xFFFF_FFFF
        return 0

    def check(self):
        dut = self.dut
        got_cfg = (int(dut.cfg_l2_en.value), int(dut.cfg_ipv4_en.value), int(dut.cfg_ipv6_en.value))
        assert got_cfg == self.cfg, f"cycle {self.cycle}: enables {got_cfg}, expected {self.cfg}"
        got_rd = int(dut.csr_rd_data.value)
        assert got_rd == self.rd_expect, f"cycle {self.cycle}: read data {got_rd:#x}, expected {self.rd_expect:#x}"
        sent = self.judge_at.pop(self.cycle, None)
        valid = int(dut.msg_valid.value)
        drop = int(dut.evt_drop.value)
        if sent is None:
            assert valid == 0, f"cycle {self.cycle}: descriptor without a frame"
            assert drop == 0, f"cycle {self.cycle}: drop pulse without a frame"
        else:
            self.judged += 1
            outcome = classify(sent.frame.data, sent.frame.user, self.cfg_at[self.cycle - 1])
            if sent.frame.intent is not None and self.cfg_at[self.cycle - 1] == (1, 1, 1):
                assert outcome.name == sent.frame.intent, \
                    f"test frame built for {sent.frame.intent} but the rules give {outcome.name}"
            accepted = bool(outcome.fields)
            assert valid == int(accepted), \
                f"cycle {self.cycle}: o_msg_valid {valid}, expected outcome {outcome.name} ({sent.frame.data.hex()})"
            assert drop == int(outcome.name in DROPS), f"cycle {self.cycle}: evt_drop {drop} for {outcome.name}"
            if accepted:
                self.descriptors += 1
                got = self.read_msg()
                expected = dict(outcome.fields)
                if sent.frame.fields is not None:
                    assert expected == sent.frame.fields, "rules and build disagree on the fields"
                wrong = {k: (got[k], expected[k]) for k in expected if got[k] != expected[k]}
                assert not wrong, f"cycle {self.cycle}: (rtl, expected) {wrong}"
                sof = sent.sof if sent.sof is not None and sent.first + 3 <= sent.last else None
                got_sof = (int(dut.msg_sof_sec.value), int(dut.msg_sof_ns.value), int(dut.msg_sof_subns.value),
                           int(dut.msg_sof_epoch.value), int(dut.msg_sof_ok.value))
                want_sof = (sof["sec"], sof["ns"], sof["subns"], sof["epoch"], sof["ok"]) if sof else (0,) * 5
                assert got_sof == want_sof, f"cycle {self.cycle}: SOF {got_sof}, expected {want_sof}"
            self.pending.append((self.cycle + 1, outcome.name))
        # Counters show a frame from the cycle after its outcome
        still = []
        for visible, name in self.pending:
            if visible <= self.cycle:
                self.tally[name] += 1
                self.tally["frames"] += 1
            else:
                still.append((visible, name))
        self.pending = still
        for name in ["frames"] + OUTCOMES:
            got = int(getattr(dut, "cnt_" + name).value)
            assert got == self.tally[name], f"cycle {self.cycle}: cnt_{name} {got}, expected {self.tally[name]}"

    # Inputs

    def drive_idle_beat(self):
        self.dut.rx_tvalid.value = 0
        self.dut.rx_tdata.value = self.rng.getrandbits(128)
        self.dut.rx_tkeep.value = self.rng.getrandbits(16)
        self.dut.rx_tlast.value = self.rng.getrandbits(1)
        self.dut.rx_tuser.value = self.rng.getrandbits(1)

    def drive_sof(self):
        dut = self.dut
        report = self.sof_at.pop(self.cycle, None)
        stray = report is None and (self.cycle - 3) not in self.first_cycles and self.rng.random() < self.stray_sof
        if report is None and not stray:
            dut.sof_info_valid.value = 0
            return
        sent, values = report if report else (None, self.random_sof())
        dut.sof_info_valid.value = 1
        dut.sof_info_sec.value = values["sec"]
        dut.sof_info_ns.value = values["ns"]
        dut.sof_info_subns.value = values["subns"]
        dut.sof_info_epoch.value = values["epoch"]
        dut.sof_info_ok.value = values["ok"]
        dut.sof_info_tag.value = self.rng.getrandbits(16)
        if sent is not None and report[0] is not None:
            sent.sof = values

    def random_sof(self):
        return {"sec": self.rng.getrandbits(48), "ns": self.rng.randrange(NS_PER_SEC),
                "subns": self.rng.getrandbits(16), "epoch": self.rng.getrandbits(4), "ok": self.rng.getrandbits(1)}

    def drive_csr(self, csr):
        """A write ('w', offset, data, strb) or a read ('r', offset) in this cycle. Returns the enables of the
        next cycle."""
        dut = self.dut
        if csr is None and self.rng.random() < self.read_rate:
            csr = ("r", self.rng.choice([PARSE_BASE + 4 * self.rng.randrange(32), self.rng.randrange(0x10000) & ~3]))
        dut.csr_wr_en.value = 0
        dut.csr_rd_en.value = 0
        dut.csr_wr_addr.value = self.rng.getrandbits(16)
        dut.csr_wr_data.value = self.rng.getrandbits(32)
        dut.csr_wr_strb.value = self.rng.getrandbits(4)
        dut.csr_rd_addr.value = self.rng.getrandbits(16)
        cfg = self.cfg
        if csr is not None and csr[0] == "w":
            _, offset, data, strb = csr
            dut.csr_wr_en.value = 1
            dut.csr_wr_addr.value = offset
            dut.csr_wr_data.value = data
            dut.csr_wr_strb.value = strb
            if offset & ~3 == reg("LH_PARSE_CTRL"):
                old = self.reg_value(offset & ~3)
                merged = sum(((data if strb >> lane & 1 else old) & (0xFF << 8 * lane)) for lane in range(4))
                cfg = tuple(int(bool(merged & mask)) for mask in ENABLE_MASKS)
        elif csr is not None:
            dut.csr_rd_en.value = 1
            dut.csr_rd_addr.value = csr[1]
            self.rd_pending = self.reg_value(csr[1] & ~3) if PARSE_BASE <= csr[1] < PARSE_END else 0
            self.reads += 1
        return cfg

    async def tick(self, beat=None, rst_n=1, csr=None):
        """Check this cycle, drive its inputs and move on. beat is (sent, index, data, keep, last, user)."""
        if self.live:
            self.check()
        dut = self.dut
        dut.rst_n.value = rst_n
        self.cfg_at[self.cycle] = self.cfg
        self.rd_pending = None
        cfg_next = self.drive_csr(csr)
        self.drive_sof()
        if beat is None:
            self.drive_idle_beat()
        else:
            sent, index, data, keep, last, user = beat
            dut.rx_tvalid.value = 1
            dut.rx_tdata.value = data
            dut.rx_tkeep.value = keep
            dut.rx_tlast.value = last
            dut.rx_tuser.value = user
            if rst_n and index == 0:
                sent.first = self.cycle
                self.first_cycles.add(self.cycle)
                if sent.frame.sof_mode == "normal":
                    self.sof_at[self.cycle + 3] = (sent, self.random_sof())
                elif sent.frame.sof_mode in ("early", "late"):
                    shift = 2 if sent.frame.sof_mode == "early" else 4
                    self.sof_at.setdefault(self.cycle + shift, (None, self.random_sof()))
            if rst_n and last:
                sent.last = self.cycle
                self.judge_at[self.cycle + 4] = sent
        if self.rd_pending is not None:
            self.rd_expect = self.rd_pending
        self.cfg = cfg_next
        if not rst_n:
            self.apply_reset()
            self.live = True
        await FallingEdge(dut.clk)
        self.cycle += 1

    def apply_reset(self):
        """A reset in this cycle cancels every frame not yet judged, the pending reports and the counters."""
        self.judge_at = {c: s for c, s in self.judge_at.items() if c <= self.cycle}
        self.sof_at = {}
        self.pending = []
        self.tally = Counter()
        self.cfg = (1, 1, 1)
        self.rd_expect = 0

    def beats(self, frame):
        data = frame.data
        sent = Sent(frame, first=-1)
        count = max(1, (len(data) + 15) // 16)
        for index in range(count):
            chunk = data[16 * index:16 * index + 16]
            last = index == count - 1
            keep = 0xFFFF if not last else (1 << len(chunk)) - 1
            # Lanes past the frame carry junk
            word = int.from_bytes(chunk + self.rng.randbytes(16 - len(chunk)), "little")
            yield (sent, index, word, keep, int(last), frame.user if last else self.rng.getrandbits(1))

    async def send(self, frames, gap=0.0, inner_gap=0.0, max_gap=3):
        for frame in frames:
            for beat in self.beats(frame):
                if beat[1] > 0 and self.rng.random() < inner_gap:
                    for _ in range(self.rng.randint(1, max_gap)):
                        await self.tick()
                await self.tick(beat)
            if self.rng.random() < gap:
                for _ in range(self.rng.randint(1, max_gap)):
                    await self.tick()

    async def drain(self, cycles=8):
        for _ in range(cycles):
            await self.tick()
        assert not self.judge_at and not self.pending

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await self.tick(rst_n=0)


async def start(dut, seed_offset=0):
    rng = random.Random(SEED * 1000 + seed_offset)
    bench = Bench(dut, rng)
    dut.rst_n.value = 0
    bench.drive_idle_beat()
    dut.sof_info_valid.value = 0
    dut.csr_wr_en.value = 0
    dut.csr_rd_en.value = 0
    await FallingEdge(dut.clk)
    await bench.reset(4)
    return bench


def message(rng, transport, msg_type, **overrides):
    fields = random_fields(rng, msg_type)
    for key, value in overrides.items():
        setattr(fields, key, value)
    data, _ = frame_bytes(transport, ptp_bytes(fields))
    return Frame(data, intent=ACCEPT[msg_type], fields=intended_fields(fields))


def all_formats():
    for base in FORMATS:
        for tags in TAG_SETS:
            yield Transport(base.kind, tags, base.ihl)


@cocotb.test()
async def test_format_matrix(dut):
    """Every format, IHL and tag combination with each passed type, back to back and with gaps."""
    bench = await start(dut, 1)
    rng = bench.rng
    frames = []
    for transport in all_formats():
        for msg_type in PASSED:
            if transport.kind != "l2":
                transport = Transport(transport.kind, transport.tags, transport.ihl, rng.choice([319, 320]))
            frames.append(message(rng, transport, msg_type))
    await bench.send(frames)
    await bench.send(frames, gap=0.5, inner_gap=0.3)
    await bench.drain()
    assert bench.descriptors == 2 * len(frames)


@cocotb.test()
async def test_truncation(dut):
    """A cut at every PTP field boundary, inside every header, and against messageLength."""
    bench = await start(dut, 2)
    rng = bench.rng
    frames = []
    for transport in all_formats():
        for msg_type in PASSED:
            fields = random_fields(rng, msg_type)
            payload = ptp_bytes(fields)
            data, start_at = frame_bytes(transport, payload)
            for cut in [k for k in FIELD_STARTS if k < TYPE_LEN[msg_type]] + [TYPE_LEN[msg_type] - 1]:
                expect = "truncated"
                frames.append(Frame(data[:start_at + cut], intent=expect))
            # Cuts in front of the PTP header
            for cut in sorted({12, 13, 14, start_at - 8, start_at - 6, start_at - 4, start_at - 1}):
                if 0 < cut < start_at:
                    frames.append(Frame(data[:cut], intent="non_ptp"))
            # messageLength longer than the frame, and shorter than the type
            longer = PtpFields(**{**fields.__dict__, "extra": bytes(8)})
            whole, start_at = frame_bytes(transport, ptp_bytes(longer))
            frames.append(Frame(whole[:-1], intent="truncated"))
            frames.append(Frame(whole, intent=None))
            short = PtpFields(**{**fields.__dict__, "msg_len": TYPE_LEN[msg_type] - 1})
            frames.append(Frame(frame_bytes(transport, ptp_bytes(short))[0], intent="truncated"))
    rng.shuffle(frames)
    await bench.send(frames, gap=0.3, inner_gap=0.1)
    await bench.drain()


@cocotb.test()
async def test_discards(dut):
    """Bad version, bad nanoseconds, MAC errors, fragments, extension headers, other types and non-PTP frames."""
    bench = await start(dut, 3)
    rng = bench.rng
    frames = []
    for transport in [Transport("l2"), Transport("ipv4", (TPID_STAG,), 7), Transport("ipv6", (TPID_CTAG,))]:
        for version in [0, 1, 3, 15]:
            fields = random_fields(rng, SYNC)
            fields.version = version
            frames.append(Frame(frame_bytes(transport, ptp_bytes(fields))[0], intent="version"))
        for body_ns, intent in [(NS_PER_SEC, "bad_ns"), (0xFFFF_FFFF, "bad_ns"), (NS_PER_SEC - 1, None),
                                (0, None)]:
            for msg_type in PASSED:
                frame = message(rng, transport, msg_type, body_ns=body_ns)
                frame.intent = intent or frame.intent
                frame.fields = None if intent else frame.fields
                frames.append(frame)
        for msg_type, intent in [(ANNOUNCE, "announce"), (SIGNALING, "signaling"), (MANAGEMENT, "management"),
                                 (PDELAY_REQ, "pdelay"), (PDELAY_RESP, "pdelay"), (PDELAY_RESP_FU, "pdelay"),
                                 (DELAY_REQ, "other_type"), (0x4, "other_type"), (0x7, "other_type"),
                                 (0xE, "other_type"), (0xF, "other_type")]:
            fields = random_fields(rng, msg_type)
            frames.append(Frame(frame_bytes(transport, ptp_bytes(fields))[0], intent=intent))
        # MAC error on a good message
        frame = message(rng, transport, SYNC)
        frames.append(Frame(frame.data, user=1, intent="mac_err"))
    payload = ptp_bytes(random_fields(rng, SYNC))
    # IPv4 fragments
    for tags in [(), (TPID_CTAG, TPID_STAG)]:
        whole = ipv4_layer(5, proto=17) / UDP(sport=319, dport=319) / Raw(payload)
        for piece in fragment(whole, fragsize=24):
            frames.append(Frame(bytes(l2_head(tags, 0x0800) / piece), intent="fragment"))
        more = ipv4_layer(9, proto=17, flags="MF") / UDP(sport=319, dport=319) / Raw(payload)
        frames.append(Frame(bytes(l2_head(tags, 0x0800) / more), intent="fragment"))
        offset = ipv4_layer(5, proto=17, frag=1) / Raw(payload)
        frames.append(Frame(bytes(l2_head(tags, 0x0800) / offset), intent="fragment"))
        # A fragment of another protocol is not PTP
        frames.append(Frame(bytes(l2_head(tags, 0x0800) / ipv4_layer(5, proto=6, frag=3) / Raw(payload)),
                            intent="non_ptp"))
    # IPv6 extension headers
    for ext in [IPv6ExtHdrHopByHop(), IPv6ExtHdrDestOpt(), IPv6ExtHdrRouting(), IPv6ExtHdrFragment()]:
        pkt = l2_head((TPID_STAG,), 0x86DD) / IPv6(src="fe80::1", dst="ff02::6b") / ext / \
            UDP(sport=319, dport=319) / Raw(payload)
        frames.append(Frame(bytes(pkt), intent="ipv6_ext"))
    for next_header in sorted(IPV6_EXT) + [59, 6, 58, 16, 18]:
        pkt = l2_head((), 0x86DD) / IPv6(src="fe80::1", dst="ff02::6b", nh=next_header) / Raw(bytes(48))
        frames.append(Frame(bytes(pkt), intent="ipv6_ext" if next_header in IPV6_EXT else "non_ptp"))
    # Not PTP
    others = [
        l2_head((), 0x0806) / ARP(),
        l2_head((), 0x0800) / ipv4_layer(5) / TCP(dport=319) / Raw(payload),
        l2_head((TPID_CTAG,), 0x0800) / ipv4_layer(6, proto=17) / UDP(sport=319, dport=321) / Raw(payload),
        l2_head((), 0x86DD) / IPv6(src="fe80::1", dst="ff02::6b", nh=6) / Raw(payload),
        l2_head((), 0x86DD) / IPv6(src="fe80::1", dst="ff02::6b", nh=17) / UDP(dport=123) / Raw(payload),
        l2_head((TPID_CTAG, TPID_STAG, TPID_CTAG), 0x88F7) / Raw(payload),
        l2_head((), 0x88F8) / Raw(payload),
    ]
    frames += [Frame(bytes(pkt), intent="non_ptp") for pkt in others]
    bad_ip = bytearray(frame_bytes(Transport("ipv4"), payload)[0])
    bad_ip[14] = 0x44
    frames.append(Frame(bytes(bad_ip), intent="non_ptp"))
    bad_ip[14] = 0x55
    frames.append(Frame(bytes(bad_ip), intent="non_ptp"))
    bad_ip6 = bytearray(frame_bytes(Transport("ipv6"), payload)[0])
    bad_ip6[14] = 0x40
    frames.append(Frame(bytes(bad_ip6), intent="non_ptp"))
    # MAC error on frames that are not PTP at all
    frames.append(Frame(bytes(others[0]), user=1, intent="mac_err"))
    frames.append(Frame(bytes(16), user=1, intent="mac_err"))
    rng.shuffle(frames)
    await bench.send(frames, gap=0.3, inner_gap=0.1)
    await bench.drain()
    for name in ["version", "bad_ns", "fragment", "ipv6_ext", "non_ptp", "announce", "signaling", "management",
                 "pdelay", "other_type", "mac_err"]:
        assert bench.tally[name] > 0, f"no frame reached {name}"


@cocotb.test()
async def test_back_to_back_minimum(dut):
    """Minimum frames with no idle cycle, mixed with runts of one to three beats, each with its own SOF report."""
    bench = await start(dut, 4)
    rng = bench.rng
    frames = []
    for _ in range(300):
        pick = rng.random()
        if pick < 0.6:
            frame = message(rng, Transport("l2", rng.choice(TAG_SETS[:3])), rng.choice([SYNC, FOLLOW_UP]))
            frame.data = frame.data.ljust(60, b"\0")
        elif pick < 0.7:
            frame = message(rng, Transport("l2"), DELAY_RESP)
        else:
            size = rng.randint(1, 48)
            frame = Frame(rng.randbytes(size))
            if rng.random() < 0.5:
                frame.data = message(rng, Transport("l2"), SYNC).data[:size]
        frames.append(frame)
    await bench.send(frames)
    await bench.drain()
    assert bench.descriptors >= 150


@cocotb.test()
async def test_sof_reports(dut):
    """Missing, early, late and stray SOF reports never attach to a frame."""
    bench = await start(dut, 5)
    rng = bench.rng
    bench.stray_sof = 0.3
    frames = []
    for _ in range(120):
        frame = message(rng, rng.choice(list(all_formats())), rng.choice(PASSED))
        frame.sof_mode = rng.choice(["normal", "normal", "none", "early", "late"])
        frames.append(frame)
        if rng.random() < 0.3:
            frames.append(Frame(rng.randbytes(rng.randint(1, 40))))
    await bench.send(frames, gap=0.3, inner_gap=0.2)
    await bench.drain()


@cocotb.test()
async def test_enables(dut):
    """A transport switched off counts its frames as not PTP."""
    bench = await start(dut, 6)
    rng = bench.rng
    for cfg in [(0, 1, 1), (1, 0, 1), (1, 1, 0), (0, 0, 0), (1, 1, 1)]:
        value = sum(mask for mask, on in zip(ENABLE_MASKS, cfg) if on)
        await bench.tick(csr=("w", reg("LH_PARSE_CTRL"), value, 0xF))
        assert bench.cfg == cfg
        frames = [message(rng, transport, rng.choice(PASSED)) for transport in all_formats()]
        for frame in frames:
            frame.intent = None
        await bench.send(frames, gap=0.2)
        await bench.drain()


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-frame and in the cycles after a last beat, of one cycle or more, and a frame right after it."""
    bench = await start(dut, 7)
    rng = bench.rng
    for round_index in range(60):
        frames = [message(rng, rng.choice(list(all_formats())), rng.choice(PASSED)) for _ in range(3)]
        stop_after = rng.randrange(sum((len(f.data) + 15) // 16 for f in frames) + 5)
        count = 0
        done = False
        for frame in frames:
            for beat in bench.beats(frame):
                if count == stop_after:
                    done = True
                    break
                await bench.tick(beat)
                count += 1
            if done:
                break
        else:
            for _ in range(rng.randrange(6)):
                await bench.tick()
        await bench.reset(rng.choice([1, 1, 2, 5]))
        # A frame whose first beat is in the first cycle after reset
        await bench.send([message(rng, rng.choice(list(all_formats())), rng.choice(PASSED))])
        await bench.drain()
    assert bench.descriptors >= 60


def mutate(rng, data):
    """A frame with a few header bytes changed to values the parser looks at."""
    data = bytearray(data)
    spots = [12, 13, 14, 16, 17, 18, 20, 21, 22, 23, 24, 25, 27, 28, 29, 31]
    for _ in range(rng.randint(1, 3)):
        pos = rng.choice(spots + list(range(len(data))))
        if pos < len(data):
            data[pos] = rng.choice([0x00, 0x11, 0x17, 0x2C, 0x40, 0x45, 0x4F, 0x60, 0x81, 0x86, 0x88, 0xA8, 0xDD,
                                    0xF7, 0x08, 0x3F, 0x01, 0x02, rng.randrange(256)])
    return bytes(data)


@cocotb.test()
async def test_random(dut):
    """Random formats, types, cuts and header changes, judged by the rules alone, with gaps and MAC errors."""
    bench = await start(dut, 8)
    rng = bench.rng
    bench.stray_sof = 0.05
    frames = []
    types = PASSED * 4 + PDELAY * 2 + [ANNOUNCE, SIGNALING, MANAGEMENT, DELAY_REQ, 0x5]
    for _ in range(1500):
        transport = rng.choice(list(all_formats()))
        if transport.kind != "l2":
            transport.dport = rng.choice([319, 320, 319, 320, 318, 321])
        fields = random_fields(rng, rng.choice(types))
        fields.version = rng.choice([2] * 8 + [1, 3])
        fields.body_ns = rng.choice([fields.body_ns] * 6 + [NS_PER_SEC - 1, NS_PER_SEC, 0xFFFF_FFFF])
        if rng.random() < 0.2:
            fields.extra = rng.randbytes(rng.randint(1, 40))
        if rng.random() < 0.1:
            fields.msg_len = rng.randrange(80)
        data, _ = frame_bytes(transport, ptp_bytes(fields))
        if rng.random() < 0.2:
            data = data[:rng.randint(1, len(data))]
        if rng.random() < 0.2:
            data = mutate(rng, data)
        if rng.random() < 0.1:
            data = data.ljust(60, b"\0")
        frames.append(Frame(data, user=int(rng.random() < 0.05)))
    await bench.send(frames, gap=0.2, inner_gap=0.05)
    await bench.drain()
    assert bench.judged == len(frames)
    assert len([name for name in OUTCOMES if bench.tally[name]]) >= 10, bench.tally


@cocotb.test()
async def test_registers(dut):
    """Reads of every register while frames are counted, enable writes with byte strobes, and accesses in the
    first cycle after reset."""
    bench = await start(dut, 9)
    rng = bench.rng
    # Reset values, read in the first cycle after reset
    await bench.tick(csr=("r", reg("LH_PARSE_CTRL")))
    assert int(dut.csr_rd_data.value) == reg("LH_PARSE_CTRL_RESET")
    for name in COUNTER_NAMES:
        await bench.tick(csr=("r", reg("LH_PARSE_CNT_" + name.upper())))
    bench.read_rate = 0.5
    for _ in range(6):
        frames = [message(rng, rng.choice(list(all_formats())), rng.choice(PASSED)) for _ in range(20)]
        frames += [Frame(rng.randbytes(rng.randint(1, 90)), user=rng.getrandbits(1)) for _ in range(10)]
        rng.shuffle(frames)
        await bench.send(frames, gap=0.3)
        await bench.drain()
        # Enable writes, some with a strobe that leaves byte 0 alone, and writes that miss the register
        for _ in range(4):
            await bench.tick(csr=("w", reg("LH_PARSE_CTRL"), rng.getrandbits(32), rng.getrandbits(4)))
            await bench.tick(csr=("w", PARSE_BASE + 4 * rng.randrange(1, 32), rng.getrandbits(32), 0xF))
            await bench.tick(csr=("r", reg("LH_PARSE_CTRL")))
        # With the stream idle every counter reads as the number of frames of its outcome
        bench.read_rate = 0.0
        for name in COUNTER_NAMES:
            await bench.tick(csr=("r", reg("LH_PARSE_CNT_" + name.upper())))
            assert int(dut.csr_rd_data.value) == bench.tally[name]
        bench.read_rate = 0.5
    # A write in the first cycle after reset, then a read of it
    await bench.reset(1)
    await bench.tick(csr=("w", reg("LH_PARSE_CTRL"), 0x2, 0x1))
    await bench.tick(csr=("r", reg("LH_PARSE_CTRL")))
    assert int(dut.csr_rd_data.value) == 0x2
    assert (int(dut.cfg_l2_en.value), int(dut.cfg_ipv4_en.value), int(dut.cfg_ipv6_en.value)) == (0, 1, 0)
    assert bench.reads > 500


@cocotb.test()
async def test_long_message(dut):
    """A Sync with the largest messageLength, whole and one byte short, so the length compares span every bit."""
    bench = await start(dut, 10)
    rng = bench.rng
    frames = []
    # The IPv4 total length caps the message under IPv4
    for transport, size in [(Transport("l2", (TPID_STAG, TPID_CTAG)), 0xFFFF),
                            (Transport("ipv4", (), 15), 0xFFFF - 68)]:
        fields = random_fields(rng, SYNC)
        fields.extra = rng.randbytes(size - 44)
        whole = frame_bytes(transport, ptp_bytes(fields))[0]
        frames.append(Frame(whole, intent="sync", fields=intended_fields(fields)))
        frames.append(Frame(whole[:-1], intent="truncated"))
    await bench.send(frames)
    await bench.drain()
    assert bench.descriptors == 2


def pdelay_frame(rng, transport, msg_type, tail=None, **overrides):
    """A peer delay message built by scapy's PTP layer under the given transport, with the descriptor fields that
    the message was built from."""
    fields = random_fields(rng, msg_type)
    for key, value in overrides.items():
        setattr(fields, key, value)
    data, _ = frame_bytes(transport, scapy_pdelay(fields, tail))
    return Frame(data, intent="pdelay", fields=intended_fields(fields)), fields


@cocotb.test()
async def test_pdelay_formats(dut):
    """Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up in every format, IHL and tag combination, each a descriptor
    with its body timestamp and, for the two answers, its requestingPortIdentity."""
    bench = await start(dut, 11)
    rng = bench.rng
    frames = []
    for transport in all_formats():
        if transport.kind != "l2":
            transport = Transport(transport.kind, transport.tags, transport.ihl, rng.choice([319, 320]))
        for msg_type in PDELAY:
            # The Pdelay_Req's reserved bytes 44 to 53 carry junk that must not reach req_port
            tail = rng.randbytes(10) if msg_type == PDELAY_REQ else None
            frame, _ = pdelay_frame(rng, transport, msg_type, tail)
            frames.append(frame)
    # Extreme body values and port identities
    for msg_type in PDELAY:
        for body_sec, body_ns, req_port in [(0, 0, 0), ((1 << 48) - 1, NS_PER_SEC - 1, (1 << 80) - 1),
                                            (0x8000_0000_0001, 1, 0x8000_0000_0000_0000_0001)]:
            frame, _ = pdelay_frame(rng, Transport(rng.choice(["l2", "ipv4", "ipv6"]), (TPID_CTAG,)), msg_type,
                                    body_sec=body_sec, body_ns=body_ns, req_port=req_port)
            frames.append(frame)
    await bench.send(frames)
    await bench.send(frames, gap=0.5, inner_gap=0.3)
    await bench.drain()
    assert bench.descriptors == 2 * len(frames)
    assert bench.tally["pdelay"] == 2 * len(frames)


@cocotb.test()
async def test_pdelay_length(dut):
    """A messageLength of 53, frames cut short of 54 message bytes or of messageLength, and the shortest frames
    that pass, over Ethernet, IPv4 and IPv6 with and without tags."""
    bench = await start(dut, 12)
    rng = bench.rng
    frames = []
    transports = [Transport("l2"), Transport("l2", (TPID_STAG, TPID_CTAG)), Transport("ipv4", (), 5),
                  Transport("ipv4", (TPID_CTAG,), 8, 320), Transport("ipv6"), Transport("ipv6", (TPID_STAG,))]
    for transport in transports:
        for msg_type in PDELAY:
            frame, fields = pdelay_frame(rng, transport, msg_type)
            frames.append(frame)
            data, start_at = frame_bytes(transport, scapy_pdelay(fields))
            # Cut at every field boundary and one byte short of the message
            for cut in [k for k in FIELD_STARTS if k < 54] + [53]:
                frames.append(Frame(data[:start_at + cut], intent="truncated"))
            # messageLength below 54, with the whole 54 bytes in the frame
            for length in (53, 44, 34, 0):
                short = PtpFields(**{**fields.__dict__, "msg_len": length})
                frames.append(Frame(frame_bytes(transport, scapy_pdelay(short))[0], intent="truncated"))
            # messageLength past 54: the frame must hold all of it
            longer = PtpFields(**{**fields.__dict__, "extra": rng.randbytes(rng.randint(1, 30))})
            whole, _ = frame_bytes(transport, scapy_pdelay(longer))
            frames.append(Frame(whole, intent="pdelay", fields=intended_fields(longer)))
            frames.append(Frame(whole[:-1], intent="truncated"))
    rng.shuffle(frames)
    await bench.send(frames, gap=0.3, inner_gap=0.1)
    await bench.drain()
    assert bench.tally["pdelay"] == 2 * len(transports) * len(PDELAY)
    assert bench.tally["truncated"] == len(frames) - bench.tally["pdelay"]


@cocotb.test()
async def test_pdelay_body_ns(dut):
    """Nanoseconds of 10^9 or more drop a Pdelay_Resp or Pdelay_Resp_Follow_Up as a bad timestamp, while a
    Pdelay_Req passes with its originTimestamp as sent."""
    bench = await start(dut, 13)
    rng = bench.rng
    frames = []
    for transport in [Transport("l2"), Transport("ipv4", (TPID_STAG,), 6), Transport("ipv6", (TPID_CTAG,))]:
        for body_ns in (NS_PER_SEC, NS_PER_SEC + 1, 0xFFFF_FFFF, NS_PER_SEC - 1):
            for msg_type in PDELAY:
                frame, _ = pdelay_frame(rng, transport, msg_type, body_ns=body_ns)
                if body_ns >= NS_PER_SEC and msg_type != PDELAY_REQ:
                    frame.intent, frame.fields = "bad_ns", None
                frames.append(frame)
    await bench.send(frames, gap=0.3)
    await bench.drain()
    assert bench.tally["bad_ns"] == 3 * 3 * 2
    assert bench.tally["pdelay"] == 3 * 4 + 3 * 2
