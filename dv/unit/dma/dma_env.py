"""Testbench pieces for the record writer: AXI memory, software ring, record sources and accounting."""

import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly

REC_BYTES = 32
DESC_BYTES = 32
LINE = 32

ST_DONE = 1 << 0
ST_ERROR = 1 << 1
ST_LOSS = 1 << 2
ST_BAD = 1 << 3
ST_TIMEOUT = 1 << 4
ST_RESET = 1 << 5

REC_SOLO = 2
REC_LOSS = 3
REC_HIST_BINS = 5

STOPPED, RUNNING, RESETTING, ERROR = 0, 1, 2, 3

RESP_OKAY = 0
RESP_SLVERR = 2

N_SRC = 4
MAX_DATA = 32
MAX_WB = 4


class TbError(AssertionError):
    pass


def make_record(src, seq, rng):
    rtype = REC_SOLO if src < 2 else REC_HIST_BINS
    return rtype | (src << 4) | ((seq & 0xFFFFFFFF) << 32) | (rng.getrandbits(192) << 64)


def ts_ns(value, lsb):
    """ns field of a record timestamp that starts at bit lsb."""
    return (value >> lsb) & 0xFFFFFFFF


class MatcherSource:
    """One matcher as the record writer sees it: lookups and scrubber visits share one issue slot, and each
    record leaves seven cycles after its operation starts.

    Lookups come in frames of 32 messages. The first line's frame installs and the second line's frame pairs,
    so every other frame makes a record per message. The scrubber visits in the cycles without a message while
    the matcher's gate is open (level plus P below 8, P as the matcher section defines it), and every visit
    retires an entry, as just after a step has aged the whole table.
    """

    DELAY = 7
    GATE = 8
    FRAME = 32

    def __init__(self, rng, msg_rate, phase=0, scrub=True):
        self.rng = rng
        self.msg_rate = msg_rate
        self.scrub = scrub
        self.messages = phase
        self.history = deque([(False, False)] * 9, maxlen=9)
        self.pipe = deque([False] * self.DELAY)
        self.lookup_records = 0
        self.scrub_records = 0
        self.paused = 0

    def step(self, level):
        """Starts this cycle's operation and tells whether a record leaves in this cycle."""
        leaving = self.pipe.popleft()
        recent = list(self.history)
        in_flight = sum(1 for issued, _ in recent[:2] if issued) + sum(1 for _, rec in recent[2:] if rec)
        issued = record = False
        if self.rng.random() < self.msg_rate:
            issued = True
            record = (self.messages // self.FRAME) % 2 == 1
            self.messages += 1
            self.lookup_records += record
        elif self.scrub and level + in_flight < self.GATE:
            issued = record = True
            self.scrub_records += 1
        elif self.scrub:
            self.paused += 1
        self.history.appendleft((issued, record))
        self.pipe.append(record)
        return leaving


class AxiMem:
    """AXI4 slave memory on the harness signals, with latency, random ready and error injection.

    It checks the rules the record writer promises: 32-byte INCR beats, at most eight per burst, no
    256-byte or 4 KB crossing, WLAST exactly on the last beat, 32 data and 4 write-back writes in flight,
    and on both address channels ID 0, normal (not exclusive) access, AxCACHE 0b0011 and AxPROT 0.
    While RVALID is low it drives random RDATA and RRESP, which AXI allows.
    """

    def __init__(self, rng, ring_lo, ring_hi):
        self.rng = rng
        self.ring_lo = ring_lo
        self.ring_hi = ring_hi
        self.wlat = 10
        self.rlat = 10
        self.aw_p = 1.0
        self.w_p = 1.0
        self.ar_p = 1.0
        self.b_p = 1.0
        self.w_resp = None  # fn(kind, addr, index) -> resp
        self.r_resp = None  # fn(addr, index) -> resp
        self.mem = {}
        self.trace = False
        self.violations = []
        self.reset()
        self.stats_w_beats = 0
        self.stats_data_aw = 0
        self.stats_wb_aw = 0
        self.stats_ar = 0
        self.data_index = 0
        self.wb_index = 0
        self.ar_index = 0
        self.max_data_out = 0
        self.max_wb_out = 0
        self.wb_responses = []  # (cycle of the B handshake, descriptor address)

    def reset(self):
        self.aw_q = deque()
        self.w_q = deque()
        self.b_q = deque()
        self.r_q = deque()
        self.out_data = 0
        self.out_wb = 0
        self.out_kinds = deque()
        self.out_addrs = deque()
        self.b_drive = None
        self.r_drive = None

    def violation(self, text):
        self.violations.append(text)

    def is_wb(self, addr):
        return self.ring_lo <= addr < self.ring_hi

    # memory
    def write_line(self, addr, data, strb):
        line = self.mem.setdefault(addr // LINE, bytearray(LINE))
        raw = data.to_bytes(LINE, "little")
        for i in range(LINE):
            if (strb >> i) & 1:
                line[i] = raw[i]

    def read_line(self, addr):
        line = self.mem.get(addr // LINE)
        return int.from_bytes(line, "little") if line else 0

    def write_bytes(self, addr, raw):
        for off in range(0, len(raw), LINE):
            chunk = raw[off:off + LINE].ljust(LINE, b"\0")
            self.write_line(addr + off, int.from_bytes(chunk, "little"), (1 << LINE) - 1)

    def read_bytes(self, addr, n):
        out = bytearray()
        for off in range(0, n, LINE):
            out += self.read_line(addr + off).to_bytes(LINE, "little")
        return bytes(out[:n])

    # per-cycle drive
    def drive(self, dut, cycle):
        dut.axi_awready.value = int(self.rng.random() < self.aw_p)
        dut.axi_wready.value = int(self.rng.random() < self.w_p)
        dut.axi_arready.value = int(self.rng.random() < self.ar_p)
        self.b_drive = None
        if self.b_q and self.b_q[0][0] <= cycle and self.rng.random() < self.b_p:
            self.b_drive = self.b_q[0]
        dut.axi_bvalid.value = int(self.b_drive is not None)
        dut.axi_bid.value = 0
        dut.axi_bresp.value = self.b_drive[1] if self.b_drive else 0
        self.r_drive = None
        if self.r_q and self.r_q[0][0] <= cycle:
            self.r_drive = self.r_q[0]
        self.drive_r(dut)

    def drive_r(self, dut):
        """R from r_drive, with random data and response while RVALID is low."""
        dut.axi_rvalid.value = int(self.r_drive is not None)
        dut.axi_rid.value = 0
        if self.r_drive:
            dut.axi_rdata.value = self.r_drive[1]
            dut.axi_rresp.value = self.r_drive[2]
        else:
            dut.axi_rdata.value = self.rng.getrandbits(256)
            dut.axi_rresp.value = self.rng.getrandbits(2)
        dut.axi_rlast.value = 1

    # per-cycle sample, after the design settled; returns nothing, records transfers
    def sample(self, dut, cycle):
        if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
            self.accept_aw(dut, cycle)
        if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
            self.w_q.append((int(dut.axi_wdata.value), int(dut.axi_wstrb.value),
                             int(dut.axi_wlast.value)))
            self.stats_w_beats += 1
        self.match_writes(cycle)
        if self.b_drive is not None and int(dut.axi_bready.value):
            self.b_q.popleft()
            kind = self.out_kinds.popleft()
            addr = self.out_addrs.popleft()
            if self.trace:
                print(f"{cycle} B {kind} {self.b_drive[1]}")
            if kind == "wb":
                self.out_wb -= 1
                self.wb_responses.append((cycle, addr))
            else:
                self.out_data -= 1
        if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
            self.accept_ar(dut, cycle)
        if self.r_drive is not None:
            if not int(dut.axi_rready.value):
                self.violation("rready low with a response waiting")
            else:
                self.r_q.popleft()

    def check_attributes(self, dut, channel):
        """Fixed attributes of an address handshake on channel 'aw' or 'ar'."""
        attrs = {name: int(getattr(dut, f"axi_{channel}{name}").value)
                 for name in ("id", "burst", "lock", "cache", "prot")}
        want = {"id": 0, "burst": 1, "lock": 0, "cache": 0b0011, "prot": 0}
        for name, value in want.items():
            if attrs[name] != value:
                self.violation(f"{channel.upper()}{name.upper()} {attrs[name]:#x}, expected {value:#x}")

    def accept_aw(self, dut, cycle):
        self.check_attributes(dut, "aw")
        addr = int(dut.axi_awaddr.value)
        alen = int(dut.axi_awlen.value)
        size = int(dut.axi_awsize.value)
        burst = int(dut.axi_awburst.value)
        beats = alen + 1
        if size != 5 or burst != 1:
            self.violation(f"AW size {size} burst {burst}")
        if addr % 32:
            self.violation(f"AW address {addr:#x} not beat aligned")
        if beats > 8:
            self.violation(f"AW of {beats} beats")
        if (addr % 256) + beats * 32 > 256:
            self.violation(f"AW {addr:#x} x{beats} crosses 256 bytes")
        if (addr % 4096) + beats * 32 > 4096:
            self.violation(f"AW {addr:#x} x{beats} crosses 4 KB")
        if int(dut.axi_awid.value) != 0:
            self.violation("AWID not 0")
        kind = "wb" if self.is_wb(addr) else "data"
        if kind == "wb":
            self.out_wb += 1
            self.stats_wb_aw += 1
            index = self.wb_index
            self.wb_index += 1
            if beats != 1:
                self.violation("write-back of more than one beat")
        else:
            self.out_data += 1
            self.stats_data_aw += 1
            index = self.data_index
            self.data_index += 1
        self.max_data_out = max(self.max_data_out, self.out_data)
        self.max_wb_out = max(self.max_wb_out, self.out_wb)
        if self.out_data > MAX_DATA:
            self.violation(f"{self.out_data} data writes in flight")
        if self.out_wb > MAX_WB:
            self.violation(f"{self.out_wb} write-backs in flight")
        self.out_kinds.append(kind)
        self.out_addrs.append(addr)
        resp = self.w_resp(kind, addr, index) if self.w_resp else RESP_OKAY
        self.aw_q.append([addr, beats, kind, resp, []])
        if self.trace:
            print(f"{cycle} AW {kind} {addr:#x} x{beats} resp {resp}")

    def match_writes(self, cycle):
        while self.aw_q and self.w_q:
            aw = self.aw_q[0]
            data, strb, last = self.w_q.popleft()
            aw[4].append((data, strb))
            done = len(aw[4]) == aw[1]
            if bool(last) != done:
                self.violation(f"WLAST {last} on beat {len(aw[4])} of {aw[1]}")
            if done:
                self.aw_q.popleft()
                if aw[3] == RESP_OKAY:
                    for i, (d, s) in enumerate(aw[4]):
                        self.write_line(aw[0] + 32 * i, d, s)
                self.b_q.append((cycle + max(1, self.wlat), aw[3]))

    def accept_ar(self, dut, cycle):
        self.check_attributes(dut, "ar")
        addr = int(dut.axi_araddr.value)
        if int(dut.axi_arlen.value) != 0 or int(dut.axi_arsize.value) != 5:
            self.violation("AR is not one 32-byte beat")
        if addr % 32:
            self.violation(f"AR {addr:#x} not aligned")
        resp = self.r_resp(addr, self.ar_index) if self.r_resp else RESP_OKAY
        self.ar_index += 1
        self.stats_ar += 1
        data = self.read_line(addr) if resp == RESP_OKAY else 0
        self.r_q.append((cycle + max(1, self.rlat), data, resp))


class Ring:
    """Software side of the descriptor ring."""

    def __init__(self, env, base, log2, buf_base, buf_len):
        self.env = env
        self.base = base
        self.log2 = log2
        self.size = 1 << log2
        self.next_buf = buf_base
        self.buf_len = buf_len
        self.reset()

    def reset(self):
        self.tail = 0
        self.cons = 0
        self.posted = {}
        self.completed = []  # (index, addr, length, byte_count, status)

    def desc_addr(self, idx):
        return self.base + idx * DESC_BYTES

    def free_slots(self):
        return self.size - 1 - len(self.posted)

    def write_desc(self, baddr, blen, irq):
        """One descriptor at the tail, which moves on; the tail register is left to the caller."""
        raw = (baddr.to_bytes(8, "little") + blen.to_bytes(4, "little")
               + int(irq).to_bytes(4, "little") + bytes(16))
        self.env.mem.write_bytes(self.desc_addr(self.tail), raw)
        self.posted[self.tail] = (baddr, blen, int(irq))
        self.tail = (self.tail + 1) % self.size

    def post(self, n, addr=None, length=None, irq=False):
        for _ in range(n):
            assert self.free_slots() > 0
            if addr is None:
                baddr = self.next_buf
                blen = self.buf_len if length is None else length
                self.next_buf += (blen + 0xFFF) & ~0xFFF
            else:
                baddr, blen = addr, length
            self.write_desc(baddr, blen, irq)
        self.env.tail_write(self.tail)

    def reap(self):
        """Take completed descriptors in ring order; returns how many were taken."""
        mem = self.env.mem
        taken = 0
        while self.cons in self.posted:
            word = mem.read_line(self.desc_addr(self.cons))
            status = (word >> 160) & 0xFFFFFFFF
            if not status & ST_DONE:
                break
            count = (word >> 128) & 0xFFFFFFFF
            baddr, blen, control = self.posted.pop(self.cons)
            if (word & ((1 << 128) - 1)) != (baddr | (blen << 64) | (control << 96)):
                raise TbError(f"descriptor {self.cons} address or length overwritten")
            self.completed.append((self.cons, baddr, blen, count, status))
            self.env.deliver(baddr, blen, count, status, self.cons)
            self.cons = (self.cons + 1) % self.size
            taken += 1
        return taken

    def check_untouched(self):
        """No posted descriptor past the consumer has a status yet."""
        for idx in self.posted:
            word = self.env.mem.read_line(self.desc_addr(idx))
            if (word >> 128) & ((1 << 64) - 1):
                raise TbError(f"descriptor {idx} written back out of order")


class Env:
    """Drives the harness every cycle: AXI memory, record sources, configuration pulses."""

    def __init__(self, dut, seed, ring_base=0x10000, ring_log2=5, buf_base=0x100000,
                 buf_len=4096, watchdog=200000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = AxiMem(self.rng, ring_base, ring_base + (DESC_BYTES << ring_log2))
        self.ring = Ring(self, ring_base, ring_log2, buf_base, buf_len)
        self.cycle = 0
        self.watchdog = watchdog
        self.in_reset = True
        self.reset_left = 10
        self.m_rate = [0.0, 0.0]
        self.m_limit = [None, None]
        self.matchers = [None, None]
        self.h_rate = [0.0, 0.0]
        self.h_limit = [None, None]
        self.h_hold = [None, None]
        self.h_wait = [0, 0]
        self.h_ready_seen_stopped = 0
        self.pending_cfg = {}
        self.pulses = {}
        self.irq_pulses = 0
        self.irq_cycles = []
        self.irq_count_log = []  # (first cycle driven, IRQ_COUNT) at each change
        self.first_seen = {}
        self.latency_max = 0
        self.auto_repost = 0
        self.reset_accounting()
        self.cfg = dict(enable=0, ring_base=ring_base, ring_log2=ring_log2, flush_time=64,
                        buf_timeout=2000, irq_count=1, irq_time=0)

    def reset_accounting(self):
        self.produced = [0] * N_SRC
        self.offer_cycle = [dict(), dict(), dict(), dict()]
        self.delivered = [[] for _ in range(N_SRC)]  # list of seq
        self.loss_seen = [[] for _ in range(N_SRC)]  # (position in delivered, count, first, last)
        self.loss_delivered = [0] * N_SRC

    # configuration
    def set_cfg(self, **kw):
        self.cfg.update(kw)

    def tail_write(self, tail):
        self.pulses["tail_wr"] = tail

    def ring_reset(self):
        self.pulses["ring_reset"] = 1

    def apply_cfg(self):
        d = self.dut
        c = self.cfg
        d.cfg_enable.value = c["enable"]
        d.cfg_ring_base.value = c["ring_base"]
        d.cfg_ring_log2.value = c["ring_log2"]
        d.cfg_flush_time.value = c["flush_time"]
        d.cfg_buf_timeout.value = c["buf_timeout"]
        d.cfg_irq_count.value = c["irq_count"]
        if not self.irq_count_log or self.irq_count_log[-1][1] != c["irq_count"]:
            self.irq_count_log.append((self.cycle, c["irq_count"]))
        d.cfg_irq_time.value = c["irq_time"]
        d.cfg_ring_reset.value = self.pulses.pop("ring_reset", 0)
        if "tail_wr" in self.pulses:
            d.cfg_tail.value = self.pulses.pop("tail_wr")
            d.cfg_tail_wr.value = 1
        else:
            d.cfg_tail_wr.value = 0

    # records delivered by software
    def deliver(self, baddr, blen, count, status, idx):
        if count % REC_BYTES or count > blen:
            raise TbError(f"byte count {count} of a {blen}-byte buffer")
        if status & ST_BAD and count:
            raise TbError("bad descriptor with bytes")
        raw = self.mem.read_bytes(baddr, count)
        has_loss = False
        for off in range(0, count, REC_BYTES):
            val = int.from_bytes(raw[off:off + REC_BYTES], "little")
            rtype = val & 0xF
            src = (val >> 4) & 0xF
            field = (val >> 32) & 0xFFFFFFFF
            if src >= N_SRC:
                raise TbError(f"record with source {src} at {baddr + off:#x}")
            if rtype == REC_LOSS:
                has_loss = True
                first = ts_ns(val, 64)
                last = ts_ns(val, 160)
                if field == 0 or last < first or src >= 2:
                    raise TbError(f"malformed loss record {val:#x}")
                self.loss_seen[src].append((len(self.delivered[src]), field, first, last))
                self.loss_delivered[src] += field
            else:
                if field in self.first_seen.get(src, {}):
                    raise TbError(f"source {src} record {field} delivered twice")
                self.first_seen.setdefault(src, {})[field] = self.cycle
                made = self.offer_cycle[src].pop(field, None)
                if made is not None:
                    self.latency_max = max(self.latency_max, self.cycle - made)
                self.delivered[src].append(field)
        if bool(status & ST_LOSS) != has_loss and not status & ST_ERROR:
            raise TbError(f"descriptor {idx} loss flag {status:#x} with loss records {has_loss}")

    # one cycle
    def drive_sources(self):
        d = self.dut
        mvalid = 0
        for s in range(2):
            lim = self.m_limit[s]
            if self.matchers[s] is not None:
                level = int(getattr(d, f"mrec_level{s}").value)
                offer = not self.in_reset and self.matchers[s].step(level)
            else:
                offer = not self.in_reset and self.rng.random() < self.m_rate[s]
            if offer and (lim is None or self.produced[s] < lim):
                seq = self.produced[s]
                self.produced[s] += 1
                self.offer_cycle[s][seq] = self.cycle
                mvalid |= 1 << s
                rec = make_record(s, seq, self.rng)
            else:
                rec = 0
            getattr(d, f"mrec{s}").value = rec
        d.mrec_valid.value = mvalid
        hvalid = 0
        for h in range(2):
            src = 2 + h
            lim = self.h_limit[h]
            if (self.h_hold[h] is None and not self.in_reset and self.rng.random() < self.h_rate[h]
                    and (lim is None or self.h_wait[h] < lim)):
                self.h_hold[h] = (self.h_wait[h], make_record(src, self.h_wait[h], self.rng))
                self.h_wait[h] += 1
            if self.h_hold[h] is not None:
                hvalid |= 1 << h
                getattr(d, f"hrec{h}").value = self.h_hold[h][1]
        d.hrec_valid.value = hvalid

    def sample_sources(self):
        d = self.dut
        ready = int(d.hrec_ready.value)
        state = int(d.sts_state.value)
        for h in range(2):
            if self.h_hold[h] is not None and (ready >> h) & 1:
                if state != RUNNING:
                    self.h_ready_seen_stopped += 1
                seq = self.h_hold[h][0]
                self.produced[2 + h] += 1
                self.offer_cycle[2 + h][seq] = self.cycle
                self.h_hold[h] = None
        if int(d.sts_evt_done.value):
            self.irq_pulses += 1
            self.irq_cycles.append(self.cycle)

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.i_clk)
            self.cycle += 1
            if self.cycle > self.watchdog:
                raise TbError(f"cycle watchdog: {self.watchdog} cycles")
            if self.reset_left > 0:
                self.reset_left -= 1
                self.in_reset = True
                d.i_rst_n.value = 0
                self.mem.reset()
            else:
                self.in_reset = False
                d.i_rst_n.value = 1
            self.apply_cfg()
            self.mem.drive(d, self.cycle)
            self.drive_sources()
            await ReadOnly()
            if not self.in_reset:
                self.mem.sample(d, self.cycle)
                self.sample_sources()
            if self.mem.violations:
                raise TbError("AXI rule broken: " + self.mem.violations[0])

    # helpers used by tests
    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.i_clk)

    async def hard_reset(self, n=8):
        """Hold reset for n cycles; returns at the falling edge of the first cycle out of reset."""
        self.reset_left = n
        await FallingEdge(self.dut.i_clk)
        while self.reset_left > 0 or self.in_reset:
            await FallingEdge(self.dut.i_clk)

    def status(self, name):
        return int(getattr(self.dut, "sts_" + name).value)

    def lost(self):
        return [self.status(f"cnt_lost{s}") for s in range(N_SRC)]

    async def wait_for(self, cond, limit, what):
        for _ in range(limit):
            await FallingEdge(self.dut.i_clk)
            if self.auto_repost:
                self.repost()
            if cond():
                return
        raise TbError(f"waited {limit} cycles for {what}")

    def repost(self):
        self.ring.reap()
        want = self.auto_repost - len(self.ring.posted)
        if want > 0 and self.ring.free_slots() > 0:
            self.ring.post(min(want, self.ring.free_slots()))

    async def drain(self, limit=20000):
        """Stop the sources and wait until every produced record is delivered or counted."""
        self.m_rate = [0.0, 0.0]
        self.h_rate = [0.0, 0.0]
        self.matchers = [None, None]

        def settled():
            self.ring.reap()
            return self.accounting_gap() == [0] * N_SRC and all(h is None for h in self.h_hold)
        await self.wait_for(settled, limit, "all records delivered or counted")

    async def quiesce(self, n=20):
        """Stop the sources and let the counters catch up."""
        self.m_rate = [0.0, 0.0]
        self.h_rate = [0.0, 0.0]
        await self.cycles(n)

    def accounting_gap(self):
        lost = self.lost()
        return [self.produced[s] - len(self.delivered[s]) - self.loss_delivered[s] - lost[s]
                for s in range(N_SRC)]

    def check_identity(self):
        gap = self.accounting_gap()
        if gap != [0] * N_SRC:
            raise TbError(f"accounting: produced {self.produced} delivered "
                          f"{[len(x) for x in self.delivered]} loss {self.loss_delivered} "
                          f"lost {self.lost()} gap {gap}")

    def check_order(self, strict_gaps):
        """Per source, sequences rise, and every gap is covered by the loss record before it."""
        for s in range(N_SRC):
            seqs = self.delivered[s]
            losses = {}
            for pos, cnt, _, _ in self.loss_seen[s]:
                losses[pos] = losses.get(pos, 0) + cnt
            prev = -1
            for pos, seq in enumerate(seqs):
                if seq <= prev:
                    raise TbError(f"source {s} record {seq} after {prev}")
                gap = seq - prev - 1
                covered = losses.get(pos, 0)
                if strict_gaps and gap != covered:
                    raise TbError(f"source {s} gap of {gap} before {seq}, loss record says {covered}")
                if gap < covered:
                    raise TbError(f"source {s} loss record of {covered} over a gap of {gap}")
                if s >= 2 and strict_gaps and gap:
                    raise TbError(f"histogram source {s} lost {gap} records")
                prev = seq


async def enable(env, buffers):
    env.ring.post(buffers)
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")
