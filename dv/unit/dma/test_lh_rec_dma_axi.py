"""Record writer tests against an AXI4 memory that stalls, delays and fails as a slave may."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dma_env import (DESC_BYTES, ERROR, N_SRC, REC_LOSS, RESP_OKAY, RESP_SLVERR, RUNNING, RESETTING, ST_BAD,
                     ST_DONE, ST_ERROR, STOPPED, AxiMem, Env, Ring, TbError, enable)

RESP_DECERR = 3
STRB_DATA = (1 << 32) - 1
STRB_WB = 0x00FF0000
MAX_AR = 8
RING_BASE = 0x10000
BUF_BASE = 0x100000


class Stretches:
    """A ready or valid that drops for stretches of random length, and is otherwise high with probability p."""

    def __init__(self, rng, start=0.0, shortest=1, longest=1, p=1.0):
        self.rng = rng
        self.start = start
        self.shortest = shortest
        self.longest = longest
        self.p = p
        self.left = 0

    def next(self):
        if self.left:
            self.left -= 1
            return 0
        if self.start and self.rng.random() < self.start:
            self.left = self.rng.randint(self.shortest, self.longest) - 1
            return 0
        return int(self.p >= 1.0 or self.rng.random() < self.p)


class StressMem(AxiMem):
    """AXI4 memory with stalls and per-transaction latency, and a monitor of the rules the record writer keeps.

    Besides the base model's checks it follows every descriptor read, data burst and write-back, so that it can
    tell where each burst may go, what each write-back must say and what the status counters must read.
    """

    def __init__(self, env, ring_lo, ring_hi):
        self.env = env
        super().__init__(env.rng, ring_lo, ring_hi)
        rng = env.rng
        self.aw_ready = Stretches(rng)
        self.w_ready = Stretches(rng)
        self.ar_ready = Stretches(rng)
        self.b_valid = Stretches(rng)
        self.r_valid = Stretches(rng)
        self.b_extra = lambda kind: 0
        self.r_extra = lambda: 0
        self.strict_stream = True
        self.pair_errors = False
        self.errors_with_reset = False
        self.reset_now = False
        self.reset_cycles = []

        # totals since the hard reset
        self.b_errors = 0
        self.failed_writes = []
        self.r_errors = 0
        self.credited_beats = 0
        self.err_cycles = set()
        self.evt_err_cycles = []
        self.stream_seq = [-1] * N_SRC
        self.stream_loss = [0] * N_SRC
        self.stream_loss_records = 0
        self.stream_pending_loss = [0] * N_SRC
        self.ar_out = 0
        self.max_ar_out = 0
        self.first_error = None
        self.early_w = 0
        self.late_w = 0
        self.at_limit = 0
        self.wb_at_limit = 0
        self.state_history = deque([STOPPED] * 3, maxlen=3)
        self.restart_ring(ring_lo, (ring_hi - ring_lo) // DESC_BYTES)

    def reset(self):
        super().reset()
        self.pending = {"aw": None, "w": None, "ar": None}
        self.issued = deque()

    def restart_ring(self, ring_lo, size):
        """Forget the ring at the end of a ring reset, which clears the head, the fetch index and the sticky
        write error. The error report is cleared earlier, by the ring reset pulse."""
        self.ring_lo = ring_lo
        self.ring_hi = ring_lo + DESC_BYTES * size
        self.size = size
        self.next_wb = 0
        self.next_fetch = 0
        self.wb_since_restart = 0
        self.write_error = False
        self.fetch_error = False
        self.buffers = []  # (descriptor address, buffer address, length) of good descriptors in fetch order
        self.desc_map = {}
        self.current = None
        self.next_addr = None
        self.written = {}
        self.credited = {}
        self.errored = {}
        self.closed = set()

    # drive
    def drive(self, dut, cycle):
        dut.axi_awready.value = self.aw_ready.next()
        dut.axi_wready.value = self.w_ready.next()
        dut.axi_arready.value = self.ar_ready.next()

        # Error responses can be held back to meet another error or a ring reset pulse in one cycle
        b_error = bool(self.b_q) and self.b_q[0][0] <= cycle and self.b_q[0][1] != RESP_OKAY
        r_error = bool(self.r_q) and self.r_q[0][0] <= cycle and self.r_q[0][2] != RESP_OKAY
        b_hold = r_hold = force = False
        if self.pair_errors:
            force = b_error and r_error
            b_hold = b_error and not r_error
            r_hold = r_error and not b_error
            self.pair_errors = not force
        if self.errors_with_reset and b_error and self.b_drive is None:
            force = self.reset_now
            b_hold = not self.reset_now
        if self.errors_with_reset and r_error:
            force = self.reset_now
            r_hold = not self.reset_now

        # a raised valid stays up until its handshake
        if (self.b_drive is None and self.b_q and self.b_q[0][0] <= cycle and not b_hold
                and (force or self.b_valid.next())):
            self.b_drive = self.b_q[0]
        dut.axi_bvalid.value = int(self.b_drive is not None)
        dut.axi_bid.value = 0
        dut.axi_bresp.value = self.b_drive[1] if self.b_drive else self.rng.getrandbits(2)

        self.r_drive = None
        if self.r_q and self.r_q[0][0] <= cycle and not r_hold and (force or self.r_valid.next()):
            self.r_drive = self.r_q[0]
        self.drive_r(dut)

    # sample
    def sample(self, dut, cycle):
        self.check_stable(dut, cycle)
        self.state_history.appendleft(int(dut.sts_state.value))
        if int(dut.sts_evt_err.value):
            self.evt_err_cycles.append(cycle)
        if self.out_data >= 32:
            self.at_limit += 1

        if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
            self.accept_aw(dut, cycle)
        if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
            self.w_q.append((int(dut.axi_wdata.value), int(dut.axi_wstrb.value), int(dut.axi_wlast.value), cycle))
            self.stats_w_beats += 1
        self.match_writes(cycle)

        if self.b_drive is not None:
            if not int(dut.axi_bready.value):
                self.violation(f"BREADY low with a response waiting in cycle {cycle}")
            else:
                self.b_q.popleft()
                kind = self.out_kinds.popleft()
                addr = self.out_addrs.popleft()
                if kind == "wb":
                    self.out_wb -= 1
                    self.wb_responses.append((cycle, addr))
                else:
                    self.out_data -= 1
                self.take_b(cycle)
                self.b_drive = None

        # a read answered in the cycle of a new one frees its slot first
        if self.r_drive is not None:
            if not int(dut.axi_rready.value):
                self.violation("RREADY low with a response waiting")
            else:
                self.take_r(cycle)
                self.r_q.popleft()
        if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
            self.accept_ar(dut, cycle)

    def check_stable(self, dut, cycle):
        """A valid without its ready must stay up with the same payload in the next cycle."""
        channels = {
            "aw": ("awvalid", "awready", ("awaddr", "awlen", "awsize", "awburst", "awid", "awlock", "awcache",
                                         "awprot")),
            "w": ("wvalid", "wready", ("wdata", "wstrb", "wlast")),
            "ar": ("arvalid", "arready", ("araddr", "arlen", "arsize", "arburst", "arid", "arlock", "arcache",
                                         "arprot")),
        }
        for name, (valid, ready, fields) in channels.items():
            up = int(getattr(dut, "axi_" + valid).value)
            held = self.pending[name]
            payload = tuple(int(getattr(dut, "axi_" + f).value) for f in fields) if up else None
            if held is not None and payload != held:
                self.violation(f"{name.upper()} payload or valid changed before its handshake in cycle {cycle}")

            # a new address counts as issued in the cycle it is first presented
            if name != "w" and up and held is None:
                if self.state_history[0] == ERROR and self.state_history[1] == ERROR:
                    kind = "descriptor read" if name == "ar" else (
                        "write-back" if self.is_wb(payload[0]) else "data burst")
                    if kind != "write-back":
                        self.violation(f"{kind} presented in cycle {cycle} with the ring in the error state")
            self.pending[name] = payload if up and not int(getattr(dut, "axi_" + ready).value) else None

    # write side
    def accept_aw(self, dut, cycle):
        super().accept_aw(dut, cycle)
        addr, beats, kind = self.aw_q[-1][0], self.aw_q[-1][1], self.aw_q[-1][2]
        self.aw_q[-1].append(cycle)
        entry = {"addr": addr, "beats": beats, "kind": kind, "resp": self.aw_q[-1][3], "buffer": None}
        if kind == "wb":
            self.check_wb_order(addr, cycle)
            if self.out_data >= 32:
                self.wb_at_limit += 1
        else:
            entry["buffer"] = self.place_burst(addr, beats)
        self.issued.append(entry)

    def place_burst(self, addr, beats):
        """Data bursts fill the fetched buffers in fetch order, each from its start and without gaps."""
        end = addr + 32 * beats
        if self.current is not None and addr == self.next_addr:
            _, base, length = self.buffers[self.current]
            if end <= base + length and base not in self.closed:
                self.next_addr = end
                return base
        start = 0 if self.current is None else self.current + 1
        for index in range(start, len(self.buffers)):
            _, base, length = self.buffers[index]
            if base == addr:
                if end > base + length:
                    self.violation(f"burst {addr:#x} x{beats} runs past its {length}-byte buffer")
                self.current = index
                self.next_addr = end
                return base
        self.violation(f"data burst {addr:#x} x{beats} is neither next in its buffer nor at the start of a later one")
        return None

    def check_wb_order(self, addr, cycle):
        want = self.ring_lo + DESC_BYTES * self.next_wb
        if addr != want:
            self.violation(f"write-back to {addr:#x} in cycle {cycle}, ring order wants {want:#x}")
        self.next_wb = (self.next_wb + 1) % self.size
        desc = self.desc_map.get(addr)
        if desc is None:
            self.violation(f"write-back to {addr:#x}, a descriptor never read")
            return
        base = desc[0]
        if any(entry["buffer"] == base for entry in self.issued):
            self.violation(f"write-back of the buffer at {base:#x} before all its bursts were answered")
        self.closed.add(base)

    def match_writes(self, cycle):
        while self.aw_q and self.w_q:
            aw = self.aw_q[0]
            data, strb, last, w_cycle = self.w_q.popleft()
            aw[4].append((data, strb, w_cycle))
            done = len(aw[4]) == aw[1]
            if bool(last) != done:
                self.violation(f"WLAST {last} on beat {len(aw[4])} of {aw[1]}")
            if not done:
                continue
            self.aw_q.popleft()
            addr, beats, kind, resp, beat_list, aw_cycle = aw
            if beat_list[0][2] + 50 <= aw_cycle:
                self.early_w += 1
            if beat_list[-1][2] >= aw_cycle + 50:
                self.late_w += 1
            want_strb = STRB_WB if kind == "wb" else STRB_DATA
            for data, strb, _ in beat_list:
                if strb != want_strb:
                    self.violation(f"WSTRB {strb:#x} on a {kind} beat to {addr:#x}")
            if kind == "wb":
                self.check_wb_data(addr, beat_list[0][0])
            else:
                self.follow_stream(beat_list)
            if resp == RESP_OKAY:
                for i, (d, s, _) in enumerate(beat_list):
                    self.write_line(addr + 32 * i, d, s)
            due = max(cycle, aw_cycle) + max(1, self.wlat) + self.b_extra(kind)
            self.b_q.append((due, resp))

    def follow_stream(self, beat_list):
        """Every record leaves exactly once and in order per source, whatever happens to it later."""
        for data, _, _ in beat_list:
            rtype = data & 0xF
            src = (data >> 4) & 0xF
            field = (data >> 32) & 0xFFFFFFFF
            if src >= N_SRC:
                self.violation(f"record of source {src} on W")
                continue
            if rtype == REC_LOSS:
                self.stream_loss[src] += field
                self.stream_pending_loss[src] += field
                self.stream_loss_records += 1
                continue
            prev = self.stream_seq[src]
            if field <= prev or field >= self.env.produced[src]:
                self.violation(f"source {src} record {field} on W after {prev}, {self.env.produced[src]} offered")
            elif self.strict_stream and field != prev + 1 + self.stream_pending_loss[src]:
                self.violation(f"source {src} record {field} on W after {prev} with "
                               f"{self.stream_pending_loss[src]} reported lost")
            self.stream_seq[src] = field
            self.stream_pending_loss[src] = 0

    def check_wb_data(self, addr, data):
        desc = self.desc_map.get(addr)
        if desc is None:
            return
        base, length, bad = desc
        count = (data >> 128) & 0xFFFFFFFF
        status = (data >> 160) & 0xFFFFFFFF
        if not status & ST_DONE:
            self.violation(f"write-back of {addr:#x} without DONE")
        if bad:
            if not status & ST_BAD or count:
                self.violation(f"bad descriptor {addr:#x} written back as {status:#x} with {count} bytes")
            return
        if count != self.credited.get(base, 0):
            self.violation(f"buffer {base:#x} written back with {count} bytes, {self.credited.get(base, 0)} credited")
        if self.errored.get(base) and not status & ST_ERROR:
            self.violation(f"buffer {base:#x} had a failed burst and was written back as {status:#x}")
        if not status & ST_ERROR and count != self.written.get(base, 0):
            self.violation(f"buffer {base:#x} without ERROR holds {self.written.get(base, 0)} bytes, "
                           f"written back as {count}")

    def take_b(self, cycle):
        entry = self.issued.popleft()
        resp = self.b_drive[1]
        if resp != RESP_OKAY:
            self.b_errors += 1
            self.err_cycles.add(cycle)
            self.failed_writes.append(entry["addr"])
            code = (0x20 if entry["kind"] == "wb" else 0x10) | resp
            if not self.reset_now:
                self.note_error(code, entry["addr"])
        if entry["kind"] == "wb":
            self.wb_since_restart += 1
            if resp != RESP_OKAY:
                self.write_error = True
            return
        base = entry["buffer"]
        nbytes = 32 * entry["beats"]
        self.written[base] = self.written.get(base, 0) + nbytes
        if resp == RESP_OKAY and not self.write_error:
            self.credited[base] = self.credited.get(base, 0) + nbytes
            self.credited_beats += entry["beats"]
        else:
            self.errored[base] = True
            self.write_error = True

    def note_error(self, code, addr):
        if self.first_error is None:
            self.first_error = (code, addr)

    # read side
    def accept_ar(self, dut, cycle):
        addr = int(dut.axi_araddr.value)
        want = self.ring_lo + DESC_BYTES * self.next_fetch
        if addr != want:
            self.violation(f"descriptor read of {addr:#x}, ring order wants {want:#x}")
        self.next_fetch = (self.next_fetch + 1) % self.size
        self.ar_out += 1
        self.max_ar_out = max(self.max_ar_out, self.ar_out)
        if self.ar_out > MAX_AR:
            self.violation(f"{self.ar_out} descriptor reads in flight")
        super().accept_ar(dut, cycle)
        due, data, resp = self.r_q.pop()
        self.r_q.append((due + self.r_extra(), data, resp, addr))

    def take_r(self, cycle):
        _, data, resp, addr = self.r_q[0]
        self.ar_out -= 1
        if resp != RESP_OKAY:
            self.r_errors += 1
            self.err_cycles.add(cycle)
            if not self.reset_now:
                self.note_error(0x30 | resp, addr)
            self.fetch_error = True
            return
        base = data & ((1 << 64) - 1)
        length = (data >> 64) & 0xFFFFFFFF
        bad = bool(base % 256 or length % 256 or length < 4096)
        self.desc_map[addr] = (base, length, bad)
        if not bad and not self.fetch_error:
            self.buffers.append((addr, base, length))


class RaggedRing(Ring):
    """Software ring whose buffers start on any 256-byte boundary and are 4 KB to 8 KB long, so that many
    of them straddle a 4 KB line. Tail writes may carry noise above the ring's index bits."""

    def __init__(self, env, base, log2, buf_base, tail_noise=False):
        super().__init__(env, base, log2, buf_base, 4096)
        self.tail_noise = tail_noise

    def post(self, n, addr=None, length=None, irq=False):
        rng = self.env.rng
        for _ in range(n):
            assert self.free_slots() > 0
            if addr is None:
                blen = 256 * rng.choice((16, 17, 20, 24, 32))
                baddr = self.next_buf + 256 * rng.randrange(16)
                self.next_buf = (baddr + blen + 0xFFF) & ~0xFFF
            else:
                baddr, blen = addr, length
            self.write_desc(baddr, blen, irq)
        noise = rng.getrandbits(16) << self.log2 if self.tail_noise else 0
        self.env.tail_write((self.tail | noise) & 0xFFFF)


def seed_of(salt):
    return (cocotb.RANDOM_SEED * 7919 + 1000 + salt) & 0xFFFFFFFF


async def start(dut, salt, log2=3, cfg_log2=None, watchdog=60000, tail_noise=False):
    for name in ("cfg_enable", "cfg_ring_reset", "cfg_tail_wr", "mrec_valid", "hrec_valid",
                 "axi_awready", "axi_wready", "axi_bvalid", "axi_arready", "axi_rvalid"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    env = Env(dut, seed_of(salt), ring_base=RING_BASE, ring_log2=log2, buf_base=BUF_BASE, watchdog=watchdog)
    env.mem = StressMem(env, RING_BASE, RING_BASE + (DESC_BYTES << log2))
    env.ring = RaggedRing(env, RING_BASE, log2, BUF_BASE, tail_noise)
    env.set_cfg(ring_log2=log2 if cfg_log2 is None else cfg_log2, irq_count=1, irq_time=0)
    apply_cfg = env.apply_cfg

    def apply_and_note():
        env.mem.reset_now = bool(env.pulses.get("ring_reset"))
        if env.mem.reset_now:
            env.mem.reset_cycles.append(env.cycle)
        apply_cfg()
    env.apply_cfg = apply_and_note
    cocotb.start_soon(env.run())
    await env.hard_reset(10)
    return env


def pulse_ring_reset(env):
    """Ring reset pulse with the enable dropped, so that the ring stays stopped afterwards."""
    env.set_cfg(enable=0)
    env.ring_reset()
    env.mem.first_error = None


async def wait_stopped(env, limit=20000):
    """Wait for STOPPED, reaping completions on the way."""
    def stopped():
        env.ring.reap()
        return env.status("state") == STOPPED
    await env.wait_for(stopped, limit, "stopped state after the ring reset")
    env.ring.reap()


async def ring_reset(env, limit=20000):
    """Ring reset with the enable dropped, so that the ring stays stopped; completions are reaped on the way."""
    pulse_ring_reset(env)
    await env.wait_for(lambda: env.status("state") == RESETTING, 10, "resetting state")
    await wait_stopped(env, limit)


async def settle(env, limit=20000, quiet=60):
    """Wait until no channel has had anything in flight for quiet cycles, so that a write-back that follows
    the last data response has been issued and answered, and the counters have caught up."""
    mem = env.mem
    idle = [0]

    def quiet_for():
        busy = mem.out_data or mem.out_wb or mem.ar_out or mem.aw_q or mem.w_q
        idle[0] = 0 if busy else idle[0] + 1
        return idle[0] >= quiet
    await env.wait_for(quiet_for, limit, "AXI idle")


def check_registers(env, state, lossless):
    """The status view against what the memory saw. Call it with the unit idle."""
    mem = env.mem
    dut = env.dut
    assert not mem.violations, mem.violations[0]
    got = env.status("state")
    assert got == state, f"state {got}, expected {state}"
    want = {
        "head": mem.wb_since_restart % mem.size,
        "cnt_completions": len(mem.wb_responses),
        "cnt_bursts": mem.stats_data_aw,
        "cnt_records": mem.credited_beats,
        "cnt_bresp_err": mem.b_errors,
        "cnt_rresp_err": mem.r_errors,
    }
    if mem.first_error is None:
        want["err_code"] = 0
    else:
        want["err_code"], want["err_addr"] = mem.first_error
    if lossless:
        want["cnt_drop0"], want["cnt_drop1"] = mem.stream_loss[0], mem.stream_loss[1]
        want["cnt_loss_records"] = mem.stream_loss_records
        for s in range(N_SRC):
            want[f"cnt_lost{s}"] = 0
    for name, value in want.items():
        got = env.status(name)
        assert got == value, f"{name} reads {got:#x}, expected {value:#x}"

    # evt_err two cycles after each cycle with an error response, evt_done one after each write-back response
    now = env.cycle - 3
    want_err = sorted(c + 2 for c in mem.err_cycles if c + 2 <= now)
    got_err = [c for c in mem.evt_err_cycles if c <= now]
    assert got_err == want_err, f"evt_err in cycles {got_err}, expected {want_err}"
    want_done = [c + 1 for c, _ in mem.wb_responses if c + 1 <= now]
    got_done = [c for c in env.irq_cycles if c <= now]
    assert got_done == want_done, f"evt_done in cycles {got_done[:20]}, expected {want_done[:20]}"
    dut._log.info("registers: head %d, %d completions, %d bursts, %d records, %d loss records, errors %d B %d R",
                  want["head"], want["cnt_completions"], want["cnt_bursts"], want["cnt_records"],
                  env.status("cnt_loss_records"), mem.b_errors, mem.r_errors)


def stall_everything(mem, longest):
    """Ready and response valid stalls on every channel, up to longest cycles."""
    rng = mem.rng
    mem.aw_ready = Stretches(rng, 0.005, 1, longest, 0.8)
    mem.w_ready = Stretches(rng, 0.005, 1, longest, 0.8)
    mem.ar_ready = Stretches(rng, 0.02, 1, longest // 2, 0.6)
    mem.b_valid = Stretches(rng, 0.02, 1, longest // 2, 0.8)
    mem.r_valid = Stretches(rng, 0.02, 1, longest // 2, 0.8)
    mem.b_extra = lambda kind: rng.choice((0, 0, rng.randrange(40), rng.randrange(longest)))
    mem.r_extra = lambda: rng.choice((0, rng.randrange(60), rng.randrange(longest)))


@cocotb.test()
async def test_ready_stalls(dut):
    """AWREADY and WREADY low for long random stretches, each on its own, so that write data goes long before
    and long after its address, with delayed responses and read gaps. Drops at the stalls must come back as
    loss records that cover every gap exactly."""
    env = await start(dut, 1, log2=3, tail_noise=True)
    mem = env.mem
    mem.wlat = mem.rlat = 30
    stall_everything(mem, 300)
    env.set_cfg(flush_time=48, buf_timeout=600)
    await enable(env, 7)
    env.auto_repost = 7
    env.m_rate = [0.2, 0.2]
    env.h_rate = [0.03, 0.03]
    end = env.cycle + 6000
    await env.wait_for(lambda: env.cycle >= end, 6001, "run time")
    await env.drain(limit=20000)
    await settle(env)
    env.ring.reap()
    dut._log.info("ready stalls: %d records, %d data bursts, %d with W 50 cycles before AW, %d with W 50 after, "
                  "drops %d and %d", sum(env.produced), mem.stats_data_aw, mem.early_w, mem.late_w,
                  env.status("cnt_drop0"), env.status("cnt_drop1"))
    assert mem.early_w > 0 and mem.late_w > 0, "test set-up: W never far from its AW"
    check_registers(env, RUNNING, lossless=True)
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_burst_limit(dut):
    """Back-to-back full bursts against responses held for about 2 us: the writer must stop at 32 data bursts
    in flight, then at 4 write-backs once those are held longer still."""
    env = await start(dut, 2, log2=4)
    mem = env.mem
    mem.wlat = mem.rlat = 20
    mem.b_extra = lambda kind: 650 + mem.rng.randrange(50)
    env.set_cfg(flush_time=256, buf_timeout=4000)
    await enable(env, 15)
    env.auto_repost = 15
    await env.cycles(60)
    env.m_rate = [0.3, 0.3]
    end = env.cycle + 2500
    await env.wait_for(lambda: env.cycle >= end, 2501, "run time")
    data_limit = mem.at_limit
    assert mem.max_data_out == 32, f"at most {mem.max_data_out} data bursts in flight"

    # Short buffers closed by the timeout, data responses late and write-back responses later still. Responses
    # come in AW order, so a buffer's bursts must be issued before the previous write-back for its own
    # write-back to join it in flight.
    env.m_rate = [0.0, 0.0]
    await env.drain(limit=20000)
    env.set_cfg(flush_time=8, buf_timeout=30)
    mem.b_extra = lambda kind: 1500 if kind == "wb" else 600
    for _ in range(24):
        env.m_limit = [env.produced[0] + env.rng.randrange(1, 12), None]
        env.m_rate = [0.5, 0.0]
        await env.cycles(80)
    env.m_limit = [None, None]
    await env.drain(limit=20000)
    await settle(env)
    env.ring.reap()
    dut._log.info("burst limit: %d cycles at 32 data bursts in flight, %d write-backs issued there, at most %d "
                  "write-backs in flight, drops %d and %d", mem.at_limit, mem.wb_at_limit, mem.max_wb_out,
                  env.status("cnt_drop0"), env.status("cnt_drop1"))
    assert data_limit > 200, f"test set-up: only {data_limit} cycles at the data burst limit"
    assert mem.max_wb_out == 4, f"at most {mem.max_wb_out} write-backs in flight"
    check_registers(env, RUNNING, lossless=True)
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_ring_wrap_sizes(dut):
    """The ring wraps at least twice at each of several sizes, RING_LOG2 0 acting as 1, with the head checked
    after every completion, noise above the index bits of every tail write and the low five bits of RING_BASE
    set. A ring reset between sizes leaves the head at 0."""
    env = await start(dut, 3, log2=1, cfg_log2=0, tail_noise=True)
    mem = env.mem
    mem.wlat = mem.rlat = 25
    mem.aw_ready = Stretches(mem.rng, 0.01, 1, 40, 0.9)
    mem.b_extra = lambda kind: mem.rng.randrange(30)
    env.set_cfg(flush_time=16, buf_timeout=40)
    phases = [(0, 1, 0x10000), (1, 1, 0x20040), (2, 2, 0x30000), (4, 4, 0x40000)]
    for number, (cfg_log2, log2, base) in enumerate(phases):
        if number:
            await ring_reset(env)
            assert env.status("head") == 0, f"head {env.status('head')} after the ring reset"
            env.ring = RaggedRing(env, base, log2, env.ring.next_buf, tail_noise=True)
            mem.restart_ring(base, 1 << log2)
            env.set_cfg(ring_log2=cfg_log2, ring_base=base | (0x1F if number % 2 else 0))
            await env.cycles(4)
        size = 1 << log2
        await enable(env, size - 1)
        env.auto_repost = size - 1
        done_before = len(mem.wb_responses)
        while len(mem.wb_responses) - done_before < 2 * size + 1:
            # a clump of records, then quiet until its buffer times out; some clumps fill a buffer
            count = env.rng.choice((env.rng.randrange(1, 40), env.rng.randrange(100, 300)))
            env.m_limit = [env.produced[0] + count, env.produced[1] + count // 3]
            env.m_rate = [0.4, 0.2]
            env.h_rate = [0.02, 0.0]
            await env.wait_for(lambda: env.produced[0] >= env.m_limit[0], 2000, "clump offered")
            env.h_rate = [0.0, 0.0]
            await env.cycles(env.rng.randrange(60, 200))
            # Software may see a status in memory before its response, so the head is compared with the
            # responses, once none is in flight.
            await env.wait_for(lambda: mem.out_wb == 0, 2000, "write-back responses")
            await env.cycles(3)
            head = env.status("head")
            assert head == mem.wb_since_restart % size, f"head {head} after {mem.wb_since_restart} responses"
        env.m_limit = [None, None]
        await env.drain()
        await settle(env)
        env.ring.reap()
        assert env.status("head") == env.ring.cons == mem.wb_since_restart % size
        dut._log.info("ring of %d (RING_LOG2 %d): %d completions", size, cfg_log2,
                      len(mem.wb_responses) - done_before)
        check_registers(env, RUNNING, lossless=True)
    env.check_identity()
    env.check_order(strict_gaps=True)


def completions(env):
    return [(idx, base, count, status) for idx, base, _, count, status in env.ring.completed]


async def idle_after_error(env):
    await env.wait_for(lambda: env.status("state") == ERROR, 20000, "error state")
    await settle(env)
    env.ring.reap()


async def restart(env, buffers):
    """Ring reset after an error, checked to clear the error report, then a fresh software ring."""
    await ring_reset(env)
    assert env.status("err_code") == 0 and env.status("err_addr") == 0, "error report not cleared by the ring reset"
    assert env.status("head") == 0
    env.ring.reset()
    env.mem.restart_ring(env.ring.base, env.ring.size)
    await enable(env, buffers)


@cocotb.test()
async def test_bresp_errors(dut):
    """DECERR and then SLVERR on data bursts with every channel stalling, a ring reset, then DECERR on a
    write-back. Each buffer's byte count and flags, the error report, the counters and evt_err are checked."""
    env = await start(dut, 4, log2=4)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 60
    stall_everything(mem, 120)
    env.set_cfg(flush_time=32, buf_timeout=800)
    await enable(env, 12)
    env.auto_repost = 12
    failed = 40
    plan = {failed: RESP_DECERR, failed + 1: RESP_SLVERR, failed + 2: RESP_SLVERR}
    mem.w_resp = lambda kind, addr, index: plan.get(index, RESP_OKAY) if kind == "data" else RESP_OKAY
    env.m_rate = [0.25, 0.25]
    env.h_rate = [0.02, 0.02]
    await idle_after_error(env)
    assert mem.first_error[0] == 0x13, f"first error {mem.first_error}"
    assert mem.b_errors >= 2, f"test set-up: {mem.b_errors} failed bursts"
    done = completions(env)
    assert [idx for idx, _, _, _ in done] == [n % 16 for n in range(len(done))], "completions out of ring order"
    failed_at = next(n for n, (_, _, _, status) in enumerate(done) if status & ST_ERROR)
    for idx, base, count, status in done[failed_at:]:
        assert status & ST_ERROR, f"buffer {idx} at {base:#x} after the failed burst completed as {status:#x}"
    await env.quiesce()
    check_registers(env, ERROR, lossless=False)

    # a write-back error after the ring reset
    env.auto_repost = 0
    await restart(env, 12)
    env.auto_repost = 12
    mem.w_resp = lambda kind, addr, index: RESP_DECERR if kind == "wb" and index == mem.wb_index_fail else RESP_OKAY
    mem.wb_index_fail = mem.wb_index + 2
    env.m_rate = [0.25, 0.25]
    await idle_after_error(env)
    code, addr = mem.first_error
    assert code == 0x23 and addr == env.ring.desc_addr(2), f"first error {code:#x} at {addr:#x}"
    env.auto_repost = 0
    await env.quiesce()
    check_registers(env, ERROR, lossless=False)
    await ring_reset(env)

    # software never sees the failed descriptor's status and steps over it
    assert env.ring.cons == 2, f"software stopped at descriptor {env.ring.cons}"
    env.ring.posted.pop(2)
    env.ring.cons = 3
    env.ring.reap()
    await env.quiesce()
    assert env.status("err_code") == 0
    mem.restart_ring(env.ring.base, env.ring.size)
    check_registers(env, STOPPED, lossless=False)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_rresp_gaps_and_error(dut):
    """Descriptor reads answered after long and uneven delays with RVALID gaps, then one read answered with
    DECERR in mid-traffic: no buffer from that descriptor on is used, issued bursts are credited, and the ring
    runs again after a ring reset."""
    env = await start(dut, 5, log2=4)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 40
    mem.ar_ready = Stretches(mem.rng, 0.02, 1, 100, 0.7)
    mem.r_valid = Stretches(mem.rng, 0.05, 1, 150, 0.6)
    mem.r_extra = lambda: mem.rng.choice((0, mem.rng.randrange(100), mem.rng.randrange(400)))
    mem.b_extra = lambda kind: mem.rng.randrange(30)
    env.set_cfg(flush_time=32, buf_timeout=300)
    await enable(env, 3)
    env.auto_repost = 3
    env.m_rate = [0.15, 0.15]
    env.h_rate = [0.02, 0.02]
    await env.cycles(1500)
    fail_at = mem.ar_index + 3
    mem.r_resp = lambda addr, index: RESP_DECERR if index == fail_at else RESP_OKAY
    await env.wait_for(lambda: mem.ar_index > fail_at, 5000, "the failing descriptor read")
    failed_addr = env.ring.desc_addr(fail_at % 16)
    env.auto_repost = 15
    await idle_after_error(env)
    assert mem.first_error == (0x33, failed_addr), f"first error {mem.first_error}"
    done = completions(env)
    assert done and done[-1][3] & ST_ERROR, "the buffer open at the error did not complete with ERROR"
    assert all(not status & ST_ERROR for _, _, _, status in done[:-1]), f"completions {done}"
    env.auto_repost = 0
    await env.quiesce()
    dut._log.info("descriptor reads: at most %d in flight, %d completions before the error", mem.max_ar_out, len(done))
    check_registers(env, ERROR, lossless=False)

    # after the ring reset the ring runs again, with the whole ring posted at once
    await restart(env, 15)
    env.auto_repost = 15
    env.m_rate = [0.15, 0.15]
    await env.cycles(2000)
    await env.drain()
    await settle(env)
    env.ring.reap()
    check_registers(env, RUNNING, lossless=False)
    dut._log.info("descriptor reads: at most %d in flight", mem.max_ar_out)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_error_during_ring_reset(dut):
    """A burst issued before a ring reset is answered with SLVERR while the ring resets. The error is the
    first since the ring reset, so it is reported and counted, but the ring was not running, so it ends in
    STOPPED, and the sticky write error is gone when it runs again."""
    env = await start(dut, 6, log2=3)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=2000)
    await enable(env, 7)
    env.auto_repost = 7
    env.m_rate = [0.25, 0.25]
    await env.cycles(400)
    failed = mem.data_index + 8
    mem.w_resp = lambda kind, addr, index: RESP_SLVERR if kind == "data" and index == failed else RESP_OKAY
    mem.b_extra = lambda kind: 400
    await env.wait_for(lambda: mem.data_index > failed + 2, 3000, "the failing burst issued")
    assert mem.b_errors == 0
    env.auto_repost = 0
    env.m_rate = [0.0, 0.0]
    await ring_reset(env)
    assert mem.b_errors == 1, f"test set-up: {mem.b_errors} failed bursts during the ring reset"
    errored = [(idx, status) for idx, _, _, status in completions(env) if status & ST_ERROR]
    assert len(errored) == 1, f"completions with ERROR {errored}"
    mem.restart_ring(env.ring.base, env.ring.size)
    await env.cycles(10)
    check_registers(env, STOPPED, lossless=False)

    # the next run credits every burst
    env.ring.reset()
    mem.b_extra = lambda kind: 0
    credited = mem.credited_beats
    await enable(env, 7)
    env.auto_repost = 7
    env.m_rate = [0.25, 0.25]
    await env.cycles(1500)
    await env.drain()
    await settle(env)
    env.ring.reap()
    assert mem.credited_beats > credited + 100
    check_registers(env, RUNNING, lossless=False)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_b_and_r_errors_in_one_cycle(dut):
    """A data burst answered with SLVERR in the cycle in which a descriptor read is answered with DECERR.
    Both are counted, and evt_err pulses once. Which of the two the error report names is not specified."""
    env = await start(dut, 7, log2=4)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 40
    env.set_cfg(flush_time=32, buf_timeout=1000)
    await enable(env, 3)
    env.auto_repost = 3
    env.m_rate = [0.2, 0.2]
    await env.cycles(600)
    # The read fails first and is held. The first burst issued after it fails too, so that neither waits on
    # the other: the writer keeps writing into cached buffers while the read is out.
    fail_read = mem.ar_index
    fail_burst = []

    def burst_response(kind, addr, index):
        if kind == "data" and mem.ar_index > fail_read and not fail_burst:
            fail_burst.append(index)
            return RESP_SLVERR
        return RESP_OKAY
    mem.r_resp = lambda addr, index: RESP_DECERR if index == fail_read else RESP_OKAY
    mem.w_resp = burst_response
    mem.pair_errors = True
    env.auto_repost = 0
    env.ring.post(4)
    await idle_after_error(env)
    assert not mem.pair_errors, "test set-up: the two errors did not meet"
    assert mem.b_errors == 1 and mem.r_errors == 1 and len(mem.err_cycles) == 1, \
        f"test set-up: {mem.b_errors} B and {mem.r_errors} R errors in cycles {sorted(mem.err_cycles)}"
    code, addr = env.status("err_code"), env.status("err_addr")
    read_addr = env.ring.desc_addr(fail_read % 16)
    assert (code, addr) == mem.first_error or (code, addr) == (0x33, read_addr), \
        f"error report {code:#x} at {addr:#x}, the burst was {mem.first_error}, the read at {read_addr:#x}"
    mem.first_error = (code, addr)
    done = completions(env)
    assert done and done[-1][3] & ST_ERROR, f"the buffer with the failed burst did not complete, completions {done}"
    await env.quiesce()
    check_registers(env, ERROR, lossless=False)
    await ring_reset(env)
    mem.restart_ring(env.ring.base, env.ring.size)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_ring_reset_meets_error(dut):
    """A data burst answered with SLVERR in the cycle of a ring reset pulse. The ring reset wins, so the ring
    resets instead of stopping on the error, and the error report stays clear. The response is still an error,
    so it is counted, pulses evt_err and fails its buffer."""
    env = await start(dut, 8, log2=3)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=2000)
    await enable(env, 7)
    env.auto_repost = 7
    env.m_rate = [0.25, 0.25]
    await env.cycles(500)
    failed = mem.data_index + 4
    mem.w_resp = lambda kind, addr, index: RESP_SLVERR if kind == "data" and index == failed else RESP_OKAY
    mem.errors_with_reset = True
    await env.wait_for(lambda: mem.b_q and mem.b_q[0][1] != RESP_OKAY and mem.b_q[0][0] <= env.cycle, 3000,
                       "the failing response due")
    env.auto_repost = 0
    env.m_rate = [0.0, 0.0]
    pulse_ring_reset(env)
    await env.wait_for(lambda: env.status("state") != RUNNING, 10, "the ring reset")
    assert mem.b_errors == 1 and sorted(mem.err_cycles) == mem.reset_cycles[-1:], \
        f"test set-up: failed bursts in cycles {sorted(mem.err_cycles)}, ring reset pulses in {mem.reset_cycles}"
    assert env.status("state") == RESETTING, f"state {env.status('state')} after the ring reset met the error"
    await wait_stopped(env)
    errored = [idx for idx, _, _, status in completions(env) if status & ST_ERROR]
    assert len(errored) == 1, f"completions with ERROR {errored}"
    mem.restart_ring(env.ring.base, env.ring.size)
    await env.cycles(10)
    burst = mem.failed_writes[0]
    dut._log.info("ring reset met a failed burst to %#x in cycle %d: error report %#x at %#x, evt_err in %s, "
                  "%d B errors counted", burst, sorted(mem.err_cycles)[0], env.status("err_code"),
                  env.status("err_addr"), mem.evt_err_cycles, env.status("cnt_bresp_err"))
    check_registers(env, STOPPED, lossless=False)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_ring_reset_meets_read_error(dut):
    """A descriptor read answered with DECERR in the cycle of a ring reset pulse. As with a write error, the
    ring reset wins and the error report stays clear, but the error is counted and pulses evt_err."""
    env = await start(dut, 10, log2=3)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=2000)
    await enable(env, 3)
    env.auto_repost = 0
    env.m_rate = [0.25, 0.25]
    await env.cycles(300)
    failed = mem.ar_index
    mem.r_resp = lambda addr, index: RESP_DECERR if index == failed else RESP_OKAY
    mem.errors_with_reset = True
    env.ring.post(2)
    await env.wait_for(lambda: mem.r_q and mem.r_q[0][2] != RESP_OKAY and mem.r_q[0][0] <= env.cycle, 3000,
                       "the failing read response due")
    env.m_rate = [0.0, 0.0]
    pulse_ring_reset(env)
    await env.wait_for(lambda: env.status("state") != RUNNING, 10, "the ring reset")
    assert mem.r_errors == 1 and sorted(mem.err_cycles) == mem.reset_cycles[-1:], \
        f"test set-up: failed reads in cycles {sorted(mem.err_cycles)}, ring reset pulses in {mem.reset_cycles}"
    assert env.status("state") == RESETTING, f"state {env.status('state')} after the ring reset met the error"
    await wait_stopped(env)
    mem.restart_ring(env.ring.base, env.ring.size)
    await env.cycles(10)
    dut._log.info("ring reset met a failed descriptor read in cycle %d: error report %#x at %#x, evt_err in %s, "
                  "%d R errors counted", sorted(mem.err_cycles)[0], env.status("err_code"), env.status("err_addr"),
                  mem.evt_err_cycles, env.status("cnt_rresp_err"))
    check_registers(env, STOPPED, lossless=False)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_tail_write_while_resetting(dut):
    """A tail write during a ring reset is lost, so nothing is fetched until software writes the tail again
    after the ring has stopped. Fetching then starts at descriptor 0."""
    env = await start(dut, 9, log2=3)
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=2000)
    await enable(env, 5)
    env.auto_repost = 5
    env.m_rate = [0.25, 0.25]
    await env.cycles(500)
    mem.b_extra = lambda kind: 300
    await env.cycles(200)
    env.auto_repost = 0
    env.m_rate = [0.0, 0.0]
    pulse_ring_reset(env)
    await env.wait_for(lambda: env.status("state") == RESETTING, 10, "resetting state")
    env.tail_write(3)
    await env.cycles(4)
    assert env.status("state") == RESETTING, "test set-up: the tail write came after the ring reset ended"
    await wait_stopped(env)
    await env.cycles(10)
    env.ring.reap()

    # descriptors posted without a tail write
    env.ring.reset()
    mem.restart_ring(env.ring.base, env.ring.size)
    env.ring.post(3)
    env.pulses.pop("tail_wr")
    mem.b_extra = lambda kind: 0
    reads = mem.ar_index
    env.set_cfg(enable=1)
    await env.cycles(300)
    assert mem.ar_index == reads, f"{mem.ar_index - reads} descriptors read after a lost tail write"
    env.tail_write(env.ring.tail)
    env.auto_repost = 5
    env.m_rate = [0.25, 0.25]
    await env.cycles(1000)
    await env.drain()
    await settle(env)
    env.ring.reap()
    assert env.ring.completed, "nothing completed after the tail was written again"
    check_registers(env, RUNNING, lossless=False)
    env.check_identity()
    env.check_order(strict_gaps=False)


def size_mask(log2):
    """Index mask of a RING_LOG2 value, 0 acting as 1 and values above 16 as 16."""
    return (1 << min(max(log2, 1), 16)) - 1


class RingSizeModel:
    """The ring size in use as the specification gives it, compared with the unit's in every cycle.

    The size follows ring_log2 one cycle late while the ring is unused, which it is from a hard reset or the
    end of a ring reset (the RESETTING cycle before STOPPED) up to the first tail write. Otherwise it holds.
    """

    def __init__(self, env):
        self.env = env
        self.mask = None
        self.unused = False
        self.last = None
        self.log2_changed = None
        self.tail_gap = None
        self.checked = 0
        self.changes = 0

    def step(self, state_now):
        reset, log2, tail_wr, state = self.last
        clear = not reset and state == RESETTING and state_now == STOPPED
        if reset or clear or (self.unused and not tail_wr):
            mask = size_mask(log2)
            self.unused = True
        else:
            mask = self.mask
            self.unused = self.unused and not tail_wr
        if self.mask is not None and mask != self.mask:
            self.changes += 1
        self.mask = mask

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            now = (not int(dut.i_rst_n.value), int(dut.cfg_ring_log2.value), int(dut.cfg_tail_wr.value),
                   int(dut.sts_state.value))
            if self.last is not None:
                self.step(now[3])
                if now[1] != self.last[1]:
                    self.log2_changed = self.env.cycle
            if now[2] and self.log2_changed is not None:
                self.tail_gap = self.env.cycle - self.log2_changed
            if self.mask is not None:
                got = int(dut.u_dut.ring_mask_r.value)
                if got != self.mask:
                    raise TbError(f"ring size {got + 1} in use in cycle {self.env.cycle}, expected {self.mask + 1}")
                self.checked += 1
            self.last = now


async def start_sized(dut, salt, log2):
    """A unit whose ring size is followed by the model from a hard reset on."""
    env = await start(dut, salt, log2=log2, tail_noise=True)
    model = RingSizeModel(env)
    cocotb.start_soon(model.run())
    mem = env.mem
    mem.strict_stream = False
    mem.wlat = mem.rlat = 20
    mem.b_extra = lambda kind: mem.rng.randrange(20)
    env.set_cfg(flush_time=16, buf_timeout=40)
    await env.hard_reset(3)
    return env, model


async def expect_size(model, size, what):
    """The model's size, two cycles on so that it has seen the cycle that the test has just reached."""
    await model.env.cycles(2)
    assert model.mask == size - 1, f"{what}: the specification gives a ring of {model.mask + 1}, the test {size}"


def new_ring(env, log2):
    """Software's ring and the memory's view of it at a new size, with noise above the index bits of every
    tail write so that a tail masked with the wrong size reads other descriptors."""
    env.ring = RaggedRing(env, RING_BASE, log2, env.ring.next_buf, tail_noise=True)
    env.mem.restart_ring(RING_BASE, 1 << log2)


async def wrap_ring(env, size, wraps=2):
    """Traffic until the ring has wrapped, the memory checking every descriptor read and write-back address
    against a ring of size entries, then the head."""
    mem = env.mem
    env.auto_repost = size - 1
    done_before = len(mem.wb_responses)
    env.m_rate = [0.3, 0.1]
    await env.wait_for(lambda: len(mem.wb_responses) - done_before >= wraps * size + 1, 40000, "ring wraps")
    env.auto_repost = 0
    await env.drain()
    await settle(env)
    env.ring.reap()
    assert not mem.violations, mem.violations[0]
    assert env.status("head") == env.ring.cons == mem.wb_since_restart % size


@cocotb.test()
async def test_ring_size_before_use(dut):
    """While the ring is unused the size follows RING_LOG2 one cycle late, checked in every cycle: after a hard
    reset, after a ring reset with ENABLE set before the first tail write, and with the tail written one cycle
    after the size, the earliest the register block allows. A size that changes in the cycle of the first tail
    write is not taken. Each size is then run until the ring wraps twice."""
    env, model = await start_sized(dut, 20, log2=3)

    # stopped after a hard reset
    for log2 in (0, 5, 17, 16, 2, 4):
        env.set_cfg(ring_log2=log2)
        await env.cycles(3)
        await expect_size(model, 1 << min(max(log2, 1), 16), f"RING_LOG2 {log2} while stopped")
    env.set_cfg(ring_log2=2)
    await env.cycles(1)
    new_ring(env, 2)
    env.ring.post(3)
    await env.cycles(2)
    assert model.tail_gap == 1, f"test set-up: tail written {model.tail_gap} cycles after the size"
    env.set_cfg(ring_log2=4)
    await env.cycles(3)
    await expect_size(model, 4, "RING_LOG2 after the first tail write")
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")
    await wrap_ring(env, 4)
    check_registers(env, RUNNING, lossless=False)

    # running before the first tail write after a ring reset
    await ring_reset(env)
    await expect_size(model, 16, "end of the ring reset")
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")
    env.set_cfg(ring_log2=1)
    await env.cycles(5)
    await expect_size(model, 2, "RING_LOG2 while running and unused")
    new_ring(env, 1)
    await wrap_ring(env, 2)

    # a size written in the cycle of the first tail write
    await ring_reset(env)
    new_ring(env, 1)
    env.set_cfg(ring_log2=3)
    env.ring.post(1)
    await env.cycles(3)
    assert model.tail_gap == 0, f"test set-up: tail written {model.tail_gap} cycles after the size"
    await expect_size(model, 2, "RING_LOG2 in the cycle of the first tail write")
    env.set_cfg(enable=1)
    await wrap_ring(env, 2)
    check_registers(env, RUNNING, lossless=False)
    assert model.changes >= 8, f"only {model.changes} size changes seen"
    dut._log.info("ring size checked in %d cycles, %d changes", model.checked, model.changes)
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_ring_size_held_after_tail_write(dut):
    """After the first tail write a RING_LOG2 write leaves the size in use alone while the ring is stopped,
    running or in error, and the end of the next ring reset takes the value then written. A write during
    RESETTING is taken at its end. The size is checked in every cycle and each one run until the ring wraps."""
    env, model = await start_sized(dut, 21, log2=2)
    mem = env.mem
    new_ring(env, 2)

    # stopped after a tail write, then running
    env.ring.post(3)
    await env.cycles(4)
    env.set_cfg(ring_log2=1)
    await env.cycles(10)
    await expect_size(model, 4, "RING_LOG2 while stopped after a tail write")
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")
    await wrap_ring(env, 4)
    env.set_cfg(ring_log2=3)
    env.m_rate = [0.3, 0.1]
    await env.cycles(200)
    await expect_size(model, 4, "RING_LOG2 while running")
    await wrap_ring(env, 4)
    check_registers(env, RUNNING, lossless=False)
    await ring_reset(env)
    await expect_size(model, 8, "end of the ring reset after a write while running")
    new_ring(env, 3)

    # in error after a failed descriptor read
    env.set_cfg(enable=1)
    await wrap_ring(env, 8, wraps=1)
    fail_at = mem.ar_index + 2
    mem.r_resp = lambda addr, index: RESP_DECERR if index == fail_at else RESP_OKAY
    env.auto_repost = 7
    env.m_rate = [0.3, 0.1]
    await env.wait_for(lambda: env.status("state") == ERROR, 10000, "error state")
    env.auto_repost = 0
    env.set_cfg(ring_log2=1)
    await idle_after_error(env)
    await expect_size(model, 8, "RING_LOG2 in the error state")
    mem.r_resp = None
    await ring_reset(env)
    await expect_size(model, 2, "end of the ring reset after a write in error")
    new_ring(env, 1)
    env.set_cfg(enable=1)
    await wrap_ring(env, 2)

    # resetting, held there by slow write responses
    env.auto_repost = 1
    env.m_rate = [0.3, 0.1]
    mem.b_extra = lambda kind: 300
    await env.cycles(300)
    env.auto_repost = 0
    pulse_ring_reset(env)
    await env.wait_for(lambda: env.status("state") == RESETTING, 10, "resetting state")
    env.set_cfg(ring_log2=2)
    await env.cycles(5)
    assert env.status("state") == RESETTING, "test set-up: the ring reset ended before the write"
    await expect_size(model, 2, "RING_LOG2 during RESETTING")
    mem.b_extra = lambda kind: mem.rng.randrange(20)
    await wait_stopped(env)
    await expect_size(model, 4, "end of a ring reset with a write during it")
    new_ring(env, 2)
    env.set_cfg(enable=1)
    await wrap_ring(env, 4)
    check_registers(env, RUNNING, lossless=False)
    assert model.changes >= 3, f"only {model.changes} size changes seen"
    dut._log.info("ring size checked in %d cycles, %d changes", model.checked, model.changes)
    env.check_identity()
    env.check_order(strict_gaps=False)
