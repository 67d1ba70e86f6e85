"""Random traffic on the proved units with the proof properties bound in as concurrent assertions.

The assertions fail the run in the simulator. The test also keeps its own scoreboards of the FIFOs and
the lane router, and checks that the followed items of the assertion checkers were seen often enough
for the assertions to have meant something.
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CYCLES = 12000
# Width of the transmitter's answer fields: sequenceId, requestingPortIdentity, seconds, ns and correction
ANSWER_BITS = 16 + 80 + 48 + 32 + 64
RESET_AT = (4000, 8500)
CYCLE_NS = 3
N_LANES = 4
N_FEEDS = 2
MAIN_DEPTH = 64
# Decode event (tag, end offset, feed, sequence, winner). An SOF entry is a time above 15 bits of epoch,
# tag high bits and ok.
EVT_W = 16 + 14 + 1 + 32 + 1
HIST_LAT_BASE = 1000
HIST_LAT_SHIFT = 2
HIST_SKEW_BASE = -300
HIST_SKEW_SHIFT = 3

# Stamped message fields, most significant first
SMSG_FIELDS = (("feed", 1), ("line", 1), ("seq", 32), ("stamp", 96), ("epoch", 4), ("latency", 32),
               ("lat_valid", 1), ("winner", 1), ("flags", 3))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def field(fields, word, wanted):
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        if name == wanted:
            return (word >> shift) & ((1 << width) - 1)
    raise KeyError(wanted)


def stamp_of(sec, ns):
    return (sec << 48) | (ns << 16)


def tod_of(sec, ns):
    # now, epoch, sec_edge, stepped
    return stamp_of(sec, ns) << 6


def elapsed_of(count, mark):
    # count, mark_valid, mark
    if mark is None:
        return count << 65
    return (count << 65) | (1 << 64) | mark


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(f"formal-sva-{cocotb.RANDOM_SEED}")
        self.sec = 7
        self.ns = 999_990_000
        # The matcher's elapsed count, moved on now and then by whole slots, from a stream of its own
        self.elapsed_rng = random.Random(f"formal-sva-elapsed-{cocotb.RANDOM_SEED}")
        self.elapsed = self.elapsed_rng.getrandbits(40)
        self.mark = None
        self.fifo_models = [deque(), deque()]
        self.lane_heads = [None] * N_LANES
        self.route_expect = [deque() for _ in range(N_FEEDS)]
        self.route_seen = 0
        self.fifo_seen = 0
        self.hrec = [None] * N_FEEDS
        self.q_count = 0
        self.seq_base = 0x9000_0000
        self.arb_req = 0
        self.tx = None
        self.tx_seq = 0
        self.sync_seq = 0
        self.dreq_timeout = 40
        # The port identity moves now and then, from a stream of its own
        self.port_rng = random.Random(f"formal-sva-port-{cocotb.RANDOM_SEED}")
        self.own_port = self.port_rng.getrandbits(80)
        self.evt = None
        self.late_model = deque()
        self.late_seen = 0
        self.bw_writes = deque()
        self.bw_running = True
        self.df_reads = 0
        self.df_mask = 7
        self.df_posted = 0
        self.df_tail = 0
        self.df_running = False
        self.df_unused = True
        self.cp_running = True
        self.cp_mask = 3

    def drive_idle(self):
        dut = self.dut
        for name in ("fifo_in_valid", "fifo_out_ready", "arb_req", "arb_accept", "ram_wr_en", "ram_rd_en",
                     "running", "mrec_valid", "hrec_valid", "lane_valid", "route_ready", "flush",
                     "resync", "match_valid", "dreq_clear", "sync_accept", "resp_accept", "dreq_busy",
                     "dreq_sent_valid", "dreq_done_valid", "tod_addend_wr", "tod_step_wr", "tod_set_wr",
                     "tod_slew_wr", "tod_utc_wr", "snap_req", "evt_valid", "sof_rd_valid", "stamp_msg_ready",
                     "hist_enable", "hist_snap_req", "hist_smp_valid", "hist_rec_ready",
                     "fifo_late_in_valid", "fifo_late_out_ready", "fifo_late_in_data",
                     "bw_running", "bw_resetting",
                     "bw_head_valid", "bw_head_bad", "bw_table_room", "bw_wb_valid", "bw_b_data", "bw_b_wb",
                     "bw_push", "bw_awready", "bw_wready", "df_running", "df_clear", "df_tail_wr",
                     "df_arready", "df_rvalid", "df_head_pop",
                     "cp_running", "cp_resetting", "cp_clear", "cp_head_valid", "cp_head_bad", "cp_push",
                     "cp_awready", "cp_wready", "cp_bvalid"):
            getattr(dut, name).value = 0
        dut.fifo_in_data.value = 0
        dut.ram_wr_addr.value = 0
        dut.ram_rd_addr.value = 0
        dut.ram_wr_data.value = 0
        dut.mrec.value = 0
        dut.hrec.value = 0
        dut.q_count.value = 0
        dut.lane_msg.value = 0
        dut.scrub_en.value = 1
        dut.age_out_ns.value = 3000
        dut.tod.value = tod_of(self.sec, self.ns)
        dut.elapsed.value = elapsed_of(self.elapsed, self.mark)
        dut.match_msg.value = 0
        dut.match_rec_level.value = 0
        dut.dreq_every.value = 1
        dut.dreq_timeout.value = self.dreq_timeout
        dut.dreq_seed.value = 0
        dut.dreq_own_port.value = self.own_port
        dut.sync_mask.value = 0x3F
        dut.last_sync_seq.value = 0
        dut.dreq_sent_seq.value = 0
        dut.dreq_done.value = 0
        dut.tod_addend.value = 3 << 32
        dut.tod_step_sec.value = 0
        dut.tod_step_ns.value = 0
        dut.tod_set_sec.value = 0
        dut.tod_set_ns.value = 0
        dut.tod_slew_amt.value = 0
        dut.tod_slew_rate.value = 0
        dut.tod_utc_pending.value = 0
        dut.tod_utc_apply_sec.value = 0
        dut.byte_time.value = 0x1_47AE
        dut.stamp_line.value = 0
        dut.evt.value = 0
        dut.sof_rd_data.value = 0
        dut.hist_lat_base.value = HIST_LAT_BASE
        dut.hist_lat_shift.value = HIST_LAT_SHIFT
        dut.hist_skew_base.value = HIST_SKEW_BASE & 0xFFFF_FFFF
        dut.hist_skew_shift.value = HIST_SKEW_SHIFT
        dut.hist_lat_valid.value = 0
        dut.hist_latency.value = 0
        dut.hist_skew_valid.value = 0
        dut.hist_skew.value = 0
        dut.bw_head_addr.value = 0
        dut.bw_head_length.value = 0
        dut.bw_alloc_slot.value = 0
        dut.bw_push_data.value = 0
        dut.df_ring_mask.value = self.df_mask
        dut.df_tail.value = 0
        dut.df_rresp.value = 0
        dut.cp_ring_mask.value = self.cp_mask
        dut.cp_push_data.value = 0
        dut.cp_bresp.value = 0

    def reset_models(self):
        self.mark = None
        self.fifo_models = [deque(), deque()]
        self.lane_heads = [None] * N_LANES
        self.route_expect = [deque() for _ in range(N_FEEDS)]
        self.hrec = [None] * N_FEEDS
        self.q_count = 0
        self.arb_req = 0
        self.tx = None
        self.evt = None
        self.late_model = deque()
        self.bw_writes = deque()
        self.bw_running = True
        self.df_reads = 0
        self.df_posted = 0
        self.df_tail = 0
        self.df_running = False
        self.df_unused = True
        self.cp_running = True

    # Outputs of the cycle that has just ended, sampled before its rising edge
    def sample(self, in_reset):
        dut = self.dut
        if in_reset:
            return
        if int(dut.bw_trk_valid.value):
            self.bw_writes.append(int(dut.bw_trk_wb.value))
        if int(dut.bw_b_data.value) or int(dut.bw_b_wb.value):
            self.bw_writes.popleft()
        if int(dut.df_clear.value):
            self.df_posted = 0
            self.df_tail = 0
            self.df_unused = True
        else:
            self.df_posted -= int(dut.u_fetch.ar_issue.value)
            if int(dut.df_tail_wr.value):
                self.df_posted += (int(dut.df_tail.value) - self.df_tail) & self.df_mask
                self.df_tail = int(dut.df_tail.value) & self.df_mask
                self.df_unused = False
        self.df_reads += int(dut.df_arvalid.value) and int(dut.df_arready.value)
        self.df_reads -= int(dut.df_rvalid.value)
        in_valid = int(dut.fifo_in_valid.value)
        in_ready = int(dut.fifo_in_ready.value)
        out_valid = int(dut.fifo_out_valid.value)
        out_ready = int(dut.fifo_out_ready.value)
        in_data = int(dut.fifo_in_data.value)
        out_data = int(dut.fifo_out_data.value)
        for index in range(2):
            if (out_valid >> index) & 1 and (out_ready >> index) & 1:
                got = (out_data >> (8 * index)) & 0xFF
                assert self.fifo_models[index], f"FIFO {index} popped while the model is empty"
                want = self.fifo_models[index].popleft()
                assert got == want, f"FIFO {index} gave {got:#x}, expected {want:#x}"
                self.fifo_seen += 1
            if (in_valid >> index) & 1 and (in_ready >> index) & 1:
                self.fifo_models[index].append((in_data >> (8 * index)) & 0xFF)

        # Lane router: every popped head appears once at its own feed, in pop order
        lane_ready = int(dut.lane_ready.value)
        route_valid = int(dut.route_valid.value)
        route_ready = int(dut.route_ready.value)
        route_msg = int(dut.route_msg.value)
        msg_width = sum(width for _, width in SMSG_FIELDS)
        for feed in range(N_FEEDS):
            if (route_valid >> feed) & 1 and (route_ready >> feed) & 1:
                got = (route_msg >> (msg_width * feed)) & ((1 << msg_width) - 1)
                assert self.route_expect[feed], f"feed {feed} delivered a message never popped"
                want = self.route_expect[feed].popleft()
                assert got == want, f"feed {feed} delivered {got:#x}, expected {want:#x}"
                self.route_seen += 1
        for lane in range(N_LANES):
            if (lane_ready >> lane) & 1:
                head = self.lane_heads[lane]
                assert head is not None, f"lane {lane} popped with no head"
                self.route_expect[field(SMSG_FIELDS, head, "feed")].append(head)
                self.lane_heads[lane] = None

        # Arbiter requests stay up until granted
        if int(dut.arb_accept.value):
            self.arb_req &= ~int(dut.arb_gnt.value)

        # Histogram inputs leave only when granted; the main FIFO count follows pushes and pops
        hrec_ready = int(dut.hrec_ready.value)
        for feed in range(N_FEEDS):
            if (hrec_ready >> feed) & 1:
                self.hrec[feed] = None
        self.q_count += int(dut.q_push.value)

        # Delay_Req transmitter: busy from the request until its outcome
        if int(dut.dreq_req.value):
            assert self.tx is None, "Delay_Req requested while the transmitter is busy"
            self.tx_seq = (self.tx_seq + 1) & 0xFFFF
            self.tx = ["wait", self.rng.randrange(1, 6), self.tx_seq]
        elif self.tx is not None:
            self.tx[1] -= 1
            if self.tx[1] == 0:
                if self.tx[0] == "wait":
                    self.tx = ["sent", self.rng.randrange(1, 40), self.tx[2]]
                else:
                    self.tx = None
        # Late-push FIFO against its own model
        if int(dut.fifo_late_out_valid.value) and int(dut.fifo_late_out_ready.value):
            got = int(dut.fifo_late_out_data.value)
            assert self.late_model, "late-push FIFO popped while the model is empty"
            want = self.late_model.popleft()
            assert got == want, f"late-push FIFO gave {got:#x}, expected {want:#x}"
            self.late_seen += 1
        if int(dut.fifo_late_in_valid.value) and int(dut.fifo_late_in_ready.value):
            self.late_model.append(int(dut.fifo_late_in_data.value))

        # Stamper events leave when taken
        if int(dut.evt_valid.value) and int(dut.evt_ready.value):
            self.evt = None

    def drive(self, rng):
        dut = self.dut

        # FIFOs
        dut.fifo_in_valid.value = rng.getrandbits(2)
        dut.fifo_in_data.value = rng.getrandbits(16)
        dut.fifo_out_ready.value = rng.getrandbits(2) | (rng.getrandbits(2) & rng.getrandbits(2))

        # Arbiter: requests held until granted
        self.arb_req |= rng.getrandbits(4) & rng.getrandbits(4)
        dut.arb_req.value = self.arb_req
        dut.arb_accept.value = int(rng.random() < 0.7)

        # RAMs on a few addresses so that reads meet writes
        dut.ram_wr_en.value = rng.getrandbits(2)
        dut.ram_rd_en.value = rng.getrandbits(2)
        dut.ram_wr_addr.value = rng.randrange(4) | (rng.randrange(4) << 6)
        dut.ram_rd_addr.value = rng.randrange(4) | (rng.randrange(4) << 6)
        dut.ram_wr_data.value = rng.getrandbits(111)

        # Record intake: bursts that overflow the matcher queues, ring stopped at times
        dut.running.value = int(rng.random() < 0.9)
        dut.mrec_valid.value = rng.getrandbits(2) | rng.getrandbits(2)
        dut.mrec.value = rng.getrandbits(512)
        for feed in range(N_FEEDS):
            if self.hrec[feed] is None and rng.random() < 0.3:
                self.hrec[feed] = rng.getrandbits(256)
        dut.hrec_valid.value = sum((self.hrec[f] is not None) << f for f in range(N_FEEDS))
        dut.hrec.value = sum((self.hrec[f] or 0) << (256 * f) for f in range(N_FEEDS))
        if self.q_count and rng.random() < 0.45:
            self.q_count -= 1
        dut.q_count.value = min(self.q_count, MAIN_DEPTH)

        # Lane router: heads held until popped
        msg_width = sum(width for _, width in SMSG_FIELDS)
        lanes = 0
        for lane in range(N_LANES):
            if self.lane_heads[lane] is None and rng.random() < 0.6:
                self.lane_heads[lane] = pack(SMSG_FIELDS, {
                    "feed": rng.getrandbits(1), "line": lane & 1, "seq": rng.getrandbits(32),
                    "stamp": rng.getrandbits(96), "latency": rng.getrandbits(32)})
            lanes |= (self.lane_heads[lane] or 0) << (msg_width * lane)
        dut.lane_valid.value = sum((self.lane_heads[l] is not None) << l for l in range(N_LANES))
        dut.lane_msg.value = lanes
        dut.route_ready.value = rng.getrandbits(2) | rng.getrandbits(2)

        # Matcher: a sliding window of sequences on both lines, both ends of a pair close together
        self.ns += CYCLE_NS
        if self.ns >= 1_000_000_000:
            self.ns -= 1_000_000_000
            self.sec += 1
        dut.tod.value = tod_of(self.sec, self.ns)
        self.elapsed += CYCLE_NS
        if self.elapsed_rng.random() < 0.002:
            self.elapsed += self.elapsed_rng.randrange(1, 4) << 10
        # Steps and sets as marks, often two within one slot
        if self.elapsed_rng.random() < 0.006:
            self.mark = self.elapsed
        dut.elapsed.value = elapsed_of(self.elapsed, self.mark)
        if rng.random() < 0.004:
            self.seq_base = (self.seq_base + rng.randrange(1, 24)) & 0xFFFF_FFFF
        offered = rng.random() < 0.6
        dut.match_valid.value = int(offered)
        seq = (self.seq_base + rng.randrange(0, 12)) & 0xFFFF_FFFF
        if rng.random() < 0.03:
            seq = (seq + 0x1000 * rng.randrange(1, 3)) & 0xFFFF_FFFF
        back = rng.randrange(0, 4000)
        if self.ns >= back:
            sec, ns = self.sec, self.ns - back
        else:
            sec, ns = self.sec - 1, self.ns + 1_000_000_000 - back
        dut.match_msg.value = pack(SMSG_FIELDS, {
            "feed": 0, "line": rng.getrandbits(1), "seq": seq, "stamp": stamp_of(sec, ns),
            "latency": rng.getrandbits(12), "lat_valid": 1, "winner": rng.getrandbits(1)})
        dut.match_rec_level.value = rng.randrange(0, 12)
        dut.flush.value = int(rng.random() < 0.003)
        dut.resync.value = int(rng.random() < 0.001)
        dut.scrub_en.value = int(rng.random() < 0.95)

        # Delay_Req scheduler: a short Sync mask so that requests come often, outcomes of every kind, and
        # the timeout register moved under outstanding requests
        dut.dreq_clear.value = int(rng.random() < 0.0005)
        sync = rng.random() < 0.02
        dut.sync_accept.value = int(sync)
        if sync:
            self.sync_seq = (self.sync_seq + 1) & 0xFFFF
        dut.last_sync_seq.value = self.sync_seq
        dut.dreq_every.value = rng.choice((1, 1, 2, 3))
        state = int(dut.dreq_state.value)
        if rng.random() < 0.01:
            self.dreq_timeout = rng.choice((0, 8, 20, 30, 60, 200))
        dut.dreq_timeout.value = self.dreq_timeout
        tx = self.tx
        dut.dreq_busy.value = int(tx is not None)
        dut.dreq_sent_valid.value = int(tx is not None and tx[0] == "wait" and tx[1] == 1)
        dut.dreq_sent_seq.value = tx[2] if tx is not None else 0
        done = tx is not None and tx[0] == "sent" and tx[1] == 1
        dut.dreq_done_valid.value = int(done and rng.random() < 0.9)
        ok = int(rng.random() < 0.85)
        dut.dreq_done.value = ((tx[2] if tx is not None else 0) << (96 + 4 + 1)) | (rng.getrandbits(96) << 5) | ok
        dut.resp_accept.value = int(state == 3 and rng.random() < 0.1)
        if self.port_rng.random() < 0.02:
            self.own_port = self.port_rng.getrandbits(80)
        dut.dreq_own_port.value = self.own_port

        # Counter: addends around nominal, small steps both ways, sets just before a second or the seconds
        # wrap, slews at rates above and below the limit, UTC changes and snapshots
        dut.tod_addend_wr.value = int(rng.random() < 0.01)
        dut.tod_addend.value = (3 << 32) + rng.randrange(-(1 << 30), 1 << 30)
        step = rng.random() < 0.004
        dut.tod_step_wr.value = int(step)
        if rng.random() < 0.5:
            dut.tod_step_sec.value = 0
            dut.tod_step_ns.value = rng.randrange(0, 1000)
        else:
            dut.tod_step_sec.value = (1 << 48) - 1
            dut.tod_step_ns.value = 1_000_000_000 - rng.randrange(1, 1000)
        dut.tod_set_wr.value = int(not step and rng.random() < 0.001)
        dut.tod_set_sec.value = rng.choice((5, (1 << 48) - 1, rng.getrandbits(48)))
        dut.tod_set_ns.value = 1_000_000_000 - rng.randrange(1, 3000)
        dut.tod_slew_wr.value = int(rng.random() < 0.003)
        dut.tod_slew_amt.value = rng.randrange(-(1 << 30), 1 << 30) & ((1 << 64) - 1)
        dut.tod_slew_rate.value = rng.choice((1 << 20, 1 << 22, 1 << 24, 0xFFFF_FFFF))
        dut.tod_utc_wr.value = int(rng.random() < 0.002)
        dut.tod_utc_pending.value = rng.randrange(-40, 40) & 0xFFFF
        dut.tod_utc_apply_sec.value = int(dut.tod_bus.value) >> (96 + 6 - 48) & ((1 << 48) - 1)
        dut.snap_req.value = int(rng.random() < 0.02)
        # Late-push FIFO: new data in every cycle, pushed or not
        dut.fifo_late_in_valid.value = int(rng.random() < 0.5)
        dut.fifo_late_in_data.value = rng.getrandbits(8)
        dut.fifo_late_out_ready.value = int(rng.random() < 0.45)

        # Stamper: events held until taken, a lane FIFO drained slowly enough to fill, random SOF entries
        if self.evt is None and rng.random() < 0.7:
            self.evt = rng.getrandbits(EVT_W)
        dut.evt_valid.value = int(self.evt is not None)
        dut.evt.value = self.evt or 0
        dut.sof_rd_valid.value = int(rng.random() < 0.9)
        sof_time = stamp_of(rng.getrandbits(40), rng.randrange(1_000_000_000)) | rng.getrandbits(16)
        dut.sof_rd_data.value = (sof_time << 15) | rng.getrandbits(15)
        dut.stamp_msg_ready.value = int(rng.random() < 0.5)

        # Histograms: samples over every bin and past both ends, snapshots that often meet a dump
        dut.hist_enable.value = int(rng.random() < 0.97)
        dut.hist_snap_req.value = int(rng.random() < 0.012)
        dut.hist_smp_valid.value = int(rng.random() < 0.6)
        dut.hist_lat_valid.value = int(rng.random() < 0.8)
        # Half of the samples land in the checker's followed bin, so that it sees back-to-back updates
        pick = int(dut.u_hist.u_sva.pick_r.value)
        aimed = rng.random() < 0.5
        lat_spread = rng.randrange(-40, 68 << HIST_LAT_SHIFT)
        skew_spread = rng.randrange(-40, 68 << HIST_SKEW_SHIFT)
        lat_aimed = (pick << HIST_LAT_SHIFT) + rng.randrange(1 << HIST_LAT_SHIFT)
        skew_aimed = (pick << HIST_SKEW_SHIFT) + rng.randrange(1 << HIST_SKEW_SHIFT)
        dut.hist_latency.value = HIST_LAT_BASE + (lat_aimed if aimed else lat_spread)
        dut.hist_skew_valid.value = int(rng.random() < 0.8)
        dut.hist_skew.value = (HIST_SKEW_BASE + (skew_aimed if aimed else skew_spread)) & 0xFFFF_FFFF
        dut.hist_rec_ready.value = int(rng.random() < 0.7)

        # Burst writer: records in runs, buffers of a few bursts, a slow and stalling memory, write-backs
        # now and then, and the ring stopped at times so that queued records are discarded
        if rng.random() < (0.002 if self.bw_running else 0.02):
            self.bw_running = not self.bw_running
        dut.bw_running.value = int(self.bw_running)
        dut.bw_resetting.value = rng.getrandbits(1)
        dut.bw_head_valid.value = int(rng.random() < 0.8)
        dut.bw_head_addr.value = rng.randrange(1, 1 << 20) << 8
        dut.bw_head_length.value = rng.choice((256, 512, 1024, 4096))
        dut.bw_head_bad.value = int(rng.random() < 0.05)
        dut.bw_table_room.value = int(rng.random() < 0.9)
        dut.bw_alloc_slot.value = rng.randrange(8)
        dut.bw_wb_valid.value = int(rng.random() < 0.05)
        dut.bw_push.value = int(rng.random() < 0.5)
        dut.bw_push_data.value = rng.getrandbits(259)
        dut.bw_awready.value = int(rng.random() < 0.7)
        dut.bw_wready.value = int(rng.random() < 0.8)
        answer = bool(self.bw_writes) and rng.random() < 0.15
        dut.bw_b_data.value = int(answer and self.bw_writes[0] == 0)
        dut.bw_b_wb.value = int(answer and self.bw_writes[0] == 1)

        # Descriptor fetch: the tail moved forward by up to the free ring, runs and stops, a clear once a
        # stopped ring has drained, and new ring sizes while the ring is unused, as the top gives them
        drained = self.df_reads == 0 and not int(dut.df_arvalid.value)
        clear = not self.df_running and drained and rng.random() < 0.05
        if rng.random() < (0.003 if self.df_running else 0.05):
            self.df_running = not self.df_running
        if clear:
            self.df_running = False
        if self.df_unused and rng.random() < 0.3:
            self.df_mask = rng.choice((3, 7, 15, 63))
        dut.df_clear.value = int(clear)
        dut.df_running.value = int(self.df_running)
        dut.df_ring_mask.value = self.df_mask
        room = self.df_mask - self.df_posted
        step = rng.randrange(0, room + 1) if room > 0 else 0
        dut.df_tail_wr.value = int(not clear and rng.random() < 0.1)
        dut.df_tail.value = (self.df_tail + step) | (rng.getrandbits(16) & ~self.df_mask & 0xFFFF)
        dut.df_arready.value = int(rng.random() < 0.6)
        dut.df_rvalid.value = int(self.df_reads > 0 and rng.random() < 0.3)
        dut.df_rresp.value = rng.choice((0, 0, 0, 0, 0, 0, 0, 2))
        dut.df_head_pop.value = int(rng.random() < 0.3)

        # Completion unit: a burst writer in front of it, a memory that answers each logged write after a
        # random wait and fails one in a hundred, the ring stopped after a failure, and a clear with a new
        # ring size of 2, 4 or 8 once the stopped ring has drained
        drained = (not self.cp_running and int(dut.cp_burst_idle.value) and int(dut.cp_idle.value)
                   and not int(dut.cp_q_valid.value))
        clear = drained and rng.random() < 0.1
        if clear:
            self.cp_mask = rng.choice((1, 3, 7))
        elif rng.random() < (0.002 if self.cp_running else 0.01):
            self.cp_running = not self.cp_running
        answer = int(dut.cp_bready.value) and rng.random() < 0.3
        failed = answer and rng.random() < 0.01
        if failed:
            self.cp_running = False
        dut.cp_clear.value = int(clear)
        dut.cp_ring_mask.value = self.cp_mask
        dut.cp_running.value = int(self.cp_running)
        dut.cp_resetting.value = rng.getrandbits(1)
        dut.cp_head_valid.value = int(rng.random() < 0.6)
        dut.cp_head_addr.value = rng.randrange(1, 1 << 20) << 8
        dut.cp_head_length.value = rng.choice((256, 512, 1024))
        dut.cp_head_bad.value = int(rng.random() < 0.05)
        dut.cp_push.value = int(rng.random() < 0.5)
        dut.cp_push_data.value = rng.getrandbits(259)
        dut.cp_awready.value = int(rng.random() < 0.7)
        dut.cp_wready.value = int(rng.random() < 0.8)
        dut.cp_bvalid.value = int(answer)
        dut.cp_bresp.value = rng.choice((2, 3)) if failed else 0


class RecordWriter:
    """Record writer top: records from both matchers and both histogram inputs, a software ring of eight
    descriptors, and a memory whose ready, latency and errors change at random. It draws from its own
    random stream, so the other units see the same traffic as without it."""

    RING_BASE = 0x1000_0000
    RING_SIZE = 8
    BUF_BASE = 0x2000_0000

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(f"formal-sva-rec-dma-{cocotb.RANDOM_SEED}")
        self.slow = False
        self.reset()

    def reset(self):
        self.tail = 0
        self.aw_taken = 0
        self.w_done = 0
        self.answered = 0
        self.bvalid = False
        self.bresp = 0
        self.reads = deque()
        self.rvalid = False
        self.rdata = 0
        self.rresp = 0
        self.hrec_valid = [False] * N_FEEDS
        self.enable = True

    def drive_idle(self):
        dut = self.dut
        for name in ("rd_enable", "rd_ring_reset", "rd_tail", "rd_tail_wr", "rd_mrec_valid", "rd_mrec",
                     "rd_hrec_valid", "rd_hrec", "rd_awready", "rd_wready", "rd_bvalid", "rd_bresp",
                     "rd_arready", "rd_rvalid", "rd_rdata", "rd_rresp"):
            getattr(dut, name).value = 0

    def descriptor(self, address):
        index = (address - self.RING_BASE) >> 5
        length = 0x80 if self.rng.random() < 0.05 else 4096
        return (self.BUF_BASE + (index << 12)) | (length << 64)

    # Handshakes of the cycle about to end
    def sample(self, in_reset):
        dut = self.dut
        if in_reset:
            return
        if int(dut.rd_awvalid.value) and int(dut.rd_awready.value):
            self.aw_taken += 1
        if int(dut.rd_wvalid.value) and int(dut.rd_wready.value) and int(dut.rd_wlast.value):
            self.w_done += 1
        if self.bvalid and int(dut.rd_bready.value):
            self.answered += 1
            self.bvalid = False
        if int(dut.rd_arvalid.value) and int(dut.rd_arready.value):
            self.reads.append(int(dut.rd_araddr.value))
        if self.rvalid and int(dut.rd_rready.value):
            self.rvalid = False
        for feed in range(N_FEEDS):
            if self.hrec_valid[feed] and (int(dut.rd_hrec_ready.value) >> feed) & 1:
                self.hrec_valid[feed] = False

    def drive(self):
        dut = self.dut
        rng = self.rng
        state = int(dut.rd_state.value)
        head = int(dut.rd_head.value)

        # Memory speed changes now and then, so that the queues fill and drop
        if rng.random() < 0.002:
            self.slow = not self.slow
        dut.rd_awready.value = int(rng.random() < (0.2 if self.slow else 0.8))
        dut.rd_wready.value = int(rng.random() < (0.1 if self.slow else 0.9))
        dut.rd_arready.value = int(rng.random() < 0.7)

        # B for a write whose address and last beat were taken, held until accepted
        if not self.bvalid and min(self.aw_taken, self.w_done) > self.answered:
            if rng.random() < (0.05 if self.slow else 0.4):
                self.bvalid = True
                self.bresp = 2 if rng.random() < 0.012 else 0
        dut.rd_bvalid.value = int(self.bvalid)
        dut.rd_bresp.value = self.bresp

        # Descriptor reads answered in order, held until accepted
        if not self.rvalid and self.reads and rng.random() < 0.5:
            self.rvalid = True
            self.rdata = self.descriptor(self.reads.popleft())
            self.rresp = 2 if rng.random() < 0.002 else 0
        dut.rd_rvalid.value = int(self.rvalid)
        dut.rd_rdata.value = self.rdata
        dut.rd_rresp.value = self.rresp

        # Software: ring resets on errors and now and then, pauses, and posts behind the head
        stop_rate = 0.008 if self.slow else 0.0005
        ring_reset = (state == 3 and rng.random() < 0.02) or (state == 1 and rng.random() < stop_rate)
        if state == 0 and rng.random() < 0.01:
            self.enable = not self.enable
        if state == 2:
            self.tail = 0
        dut.rd_ring_reset.value = int(ring_reset)
        dut.rd_enable.value = int(self.enable)
        posted = (self.tail - head) % self.RING_SIZE
        room = self.RING_SIZE - 1 - posted
        write = state in (0, 1) and not ring_reset and room > 0 and rng.random() < 0.05
        if write:
            self.tail = (self.tail + rng.randrange(1, room + 1)) % self.RING_SIZE
        dut.rd_tail.value = self.tail
        dut.rd_tail_wr.value = int(write)

        # Records: matchers at random, histogram records held until taken
        rate = 0.45 if self.slow else 0.3
        dut.rd_mrec_valid.value = sum(int(rng.random() < rate) << feed for feed in range(N_FEEDS))
        dut.rd_mrec.value = rng.getrandbits(256 * N_FEEDS)
        for feed in range(N_FEEDS):
            if not self.hrec_valid[feed] and rng.random() < 0.05:
                self.hrec_valid[feed] = True
        dut.rd_hrec_valid.value = sum(int(valid) << feed for feed, valid in enumerate(self.hrec_valid))
        dut.rd_hrec.value = rng.getrandbits(256 * N_FEEDS)


class TimingPath:
    """PTP parser and timing transmitter: frames of every format and outcome on the receive stream, and requests
    of every kind with a stalling MAC, late or missing sidebands and register changes on the transmit side. It
    draws from its own random stream, so the other units see the same traffic as without it."""

    PTP_TYPES = (0x0, 0x8, 0x9, 0x0, 0x8, 0x9, 0xB, 0xC, 0xD, 0x2, 0x1, 0x5)

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(f"formal-sva-timing-{cocotb.RANDOM_SEED}")
        self.timeout = 10
        self.transport = 0
        self.vlan = 0
        self.domain = 0
        self.writing = False
        self.pd_rng = random.Random(f"formal-sva-pdelay-{cocotb.RANDOM_SEED}")
        self.reset()

    def reset(self):
        self.beats = deque()
        self.tx_armed = False
        self.sof_in = None
        self.preq = False
        self.resp = None
        self.fup = None
        self.fup_due = False
        self.fup_early = False

    def drive_idle(self):
        dut = self.dut
        for name in ("parse_tvalid", "parse_tdata", "parse_tkeep", "parse_tlast", "parse_tuser", "tstx_req",
                     "tstx_tready", "tstx_sof_valid", "tstx_sof_lane", "tstx_preq_valid", "tstx_resp_valid",
                     "tstx_resp", "tstx_fup_valid", "tstx_fup"):
            getattr(dut, name).value = 0
        dut.parse_enables.value = 7
        dut.tstx_transport.value = self.transport
        dut.tstx_vlan_en.value = self.vlan
        dut.tstx_domain.value = self.domain
        dut.tstx_timeout.value = self.timeout

    def ptp_message(self):
        rng = self.rng
        kind = rng.choice(self.PTP_TYPES)
        length = 54 if kind == 0x9 else 44
        ns = rng.randrange(1_000_000_000) if rng.random() < 0.9 else rng.randrange(1_000_000_000, 1 << 32)
        msg = bytearray(length)
        msg[0] = kind
        msg[1] = 2 if rng.random() < 0.95 else 1
        msg[2:4] = (length if rng.random() < 0.95 else length - 2).to_bytes(2, "big")
        msg[4] = rng.randrange(4)
        msg[30:32] = rng.getrandbits(16).to_bytes(2, "big")
        msg[34:40] = rng.getrandbits(48).to_bytes(6, "big")
        msg[40:44] = ns.to_bytes(4, "big")
        return bytes(msg)

    def frame(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.1:
            return bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 80)))
        head = bytes(12)
        for _ in range(rng.choice((0, 0, 1, 2))):
            head += rng.choice((0x8100, 0x88A8)).to_bytes(2, "big") + rng.getrandbits(16).to_bytes(2, "big")
        msg = self.ptp_message()
        transport = rng.randrange(3)
        port = 319 if rng.random() < 0.6 else (320 if rng.random() < 0.8 else 1234)
        udp = port.to_bytes(2, "big") * 2 + (8 + len(msg)).to_bytes(2, "big") + bytes(2)
        if transport == 0:
            body = (0x88F7).to_bytes(2, "big") + msg
        elif transport == 1:
            ihl = rng.choice((5, 5, 6))
            frag = 0x2000 if rng.random() < 0.05 else 0x4000
            ip = bytes((0x40 | ihl, 0)) + (20 + 8 + len(msg)).to_bytes(2, "big") + bytes(2) + frag.to_bytes(2, "big")
            ip += bytes((64, 17 if rng.random() < 0.95 else 6)) + bytes(2 + 8) + bytes(4 * (ihl - 5))
            body = (0x0800).to_bytes(2, "big") + ip + udp + msg
        else:
            next_header = 17 if rng.random() < 0.9 else rng.choice((0, 43, 6))
            ip = bytes((0x60, 0, 0, 0)) + (8 + len(msg)).to_bytes(2, "big") + bytes((next_header, 1)) + bytes(32)
            body = (0x86DD).to_bytes(2, "big") + ip + udp + msg
        frame = head + body
        if rng.random() < 0.1:
            frame = frame[:rng.randrange(1, len(frame))]
        return frame

    def queue_frame(self):
        frame = self.frame()
        user = int(self.rng.random() < 0.04)
        for start in range(0, len(frame), 16):
            chunk = frame[start:start + 16]
            last = start + 16 >= len(frame)
            keep = (1 << len(chunk)) - 1 if last else 0xFFFF
            self.beats.append((int.from_bytes(chunk.ljust(16, b"\0"), "little"), keep, int(last), user if last else 0))

    # Handshakes of the cycle about to end
    def sample(self, in_reset):
        dut = self.dut
        if in_reset:
            return
        if int(dut.parse_tvalid.value):
            self.beats.popleft()
        if int(dut.tstx_tvalid.value) and int(dut.tstx_tready.value) and not self.tx_armed:
            self.tx_armed = True
            self.sof_in = self.rng.choice((0, 1, 3, 8, 20, 40, None))
        if int(dut.tstx_done_valid.value) or int(dut.tstx_pd_done_valid.value):
            self.tx_armed = False
            self.sof_in = None
        # Peer delay requests leave once taken, and an ok Pdelay_Resp report lets its Follow_Up come
        if int(dut.tstx_preq_ready.value):
            self.preq = False
        if int(dut.tstx_resp_ready.value):
            self.resp = None
        if int(dut.tstx_fup_ready.value):
            self.fup = None
        if int(dut.tstx_pd_done_valid.value) and int(dut.tstx_pd_done_kind.value) == 2:
            self.fup_due = bool(int(dut.tstx_pd_done_ok.value)) and self.fup is None

    def drive(self):
        dut = self.dut
        rng = self.rng

        # Receive stream: frames with gaps between beats, now and then back to back
        if not self.beats and rng.random() < 0.5:
            self.queue_frame()
        if self.beats and rng.random() < 0.85:
            data, keep, last, user = self.beats[0]
            dut.parse_tvalid.value = 1
            dut.parse_tdata.value = data
            dut.parse_tkeep.value = keep
            dut.parse_tlast.value = last
            dut.parse_tuser.value = user
        else:
            dut.parse_tvalid.value = 0
            dut.parse_tdata.value = rng.getrandbits(128)
            dut.parse_tlast.value = rng.getrandbits(1)
        if rng.random() < 0.002:
            dut.parse_enables.value = rng.choice((7, 7, 3, 5, 6))

        # Transmitter: frame register changes in runs of every cycle, a stalling MAC, and sidebands late,
        # missing or stray
        if rng.random() < 0.002:
            self.writing = not self.writing
        if rng.random() < (0.5 if self.writing else 0.004):
            self.transport = rng.randrange(4)
            self.vlan = rng.getrandbits(1)
        if rng.random() < (1.0 if self.writing else 0.004):
            self.domain = rng.getrandbits(8)
        if rng.random() < 0.01:
            self.timeout = rng.choice((0, 1, 4, 10, 30))
        dut.tstx_transport.value = self.transport
        dut.tstx_vlan_en.value = self.vlan
        dut.tstx_domain.value = self.domain
        dut.tstx_timeout.value = self.timeout
        dut.tstx_req.value = int(rng.random() < 0.1)
        dut.tstx_tready.value = int(rng.random() < 0.6)
        sof = rng.random() < 0.005
        if self.sof_in is not None:
            if self.sof_in == 0:
                sof = True
                self.sof_in = None
            else:
                self.sof_in -= 1
        dut.tstx_sof_valid.value = int(sof)
        dut.tstx_sof_lane.value = rng.randrange(16)

        # Peer delay requests, held with their fields until taken. A Follow_Up comes after an ok Pdelay_Resp
        # report, and now and then one comes early, which must wait for the next such report.
        pd_rng = self.pd_rng
        if not self.preq and pd_rng.random() < 0.03:
            self.preq = True
        if self.resp is None and (self.fup is None or self.fup_early) and not self.fup_due and \
                pd_rng.random() < 0.05:
            self.resp = pd_rng.getrandbits(ANSWER_BITS)
        if self.fup is None and (self.fup_due or pd_rng.random() < 0.002):
            self.fup = pd_rng.getrandbits(ANSWER_BITS)
            self.fup_early = not self.fup_due
            self.fup_due = False
        dut.tstx_preq_valid.value = int(self.preq)
        dut.tstx_resp_valid.value = int(self.resp is not None)
        dut.tstx_resp.value = self.resp or 0
        dut.tstx_fup_valid.value = int(self.fup is not None)
        dut.tstx_fup.value = self.fup or 0


def counter(handle):
    return int(handle.value)


class PeerDelay:
    """Peer delay requester: a transmitter stand-in that takes, reports and abandons requests, and answers from
    one or two peers that match the open request or not. It draws from its own random stream."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(f"formal-sva-pdelay-{cocotb.RANDOM_SEED}")
        self.own_port = 0x00AA_BBFF_FECC_DDEE_0001
        self.reset()

    def reset(self):
        self.seq = 0x40
        self.events = {}
        self.quiet = 0
        self.log_interval = -24
        self.timeout = 0

    def drive_idle(self):
        dut = self.dut
        for name in ("pdreq_clear", "pdreq_msg_valid", "pdreq_msg", "pdreq_ready", "pdreq_sent_valid",
                     "pdreq_sent_seq", "pdreq_done_valid", "pdreq_done"):
            getattr(dut, name).value = 0
        dut.pdreq_log_interval.value = self.log_interval
        dut.pdreq_timeout.value = self.timeout
        dut.pdreq_own_port.value = self.own_port

    def answer(self):
        """A ptp_msg_t: type, version, length, domain, flags with twoStepFlag, correction, source, sequenceId,
        interval, body, requestingPortIdentity, SOF time, SOF epoch and SOF valid."""
        rng = self.rng
        fields = [
            (rng.choice((0x3, 0x3, 0xA)), 4), (2, 4), (54, 16), (0 if rng.random() < 0.95 else 1, 8),
            ((rng.random() < 0.7) << 9, 16), (rng.getrandbits(20), 64), (rng.choice((1, 2)), 80),
            ((self.seq - 1) & 0xFFFF if rng.random() < 0.8 else rng.getrandbits(16), 16), (0, 8),
            (rng.choice((100, 101, 103)), 48), (rng.randrange(1_000_000_000), 32),
            (self.own_port if rng.random() < 0.9 else 5, 80), (100, 48), (rng.randrange(1_000_000_000), 32),
            (rng.getrandbits(16), 16), (rng.randrange(2), 4), (rng.random() < 0.95, 1),
        ]
        word = 0
        for value, width in fields:
            word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def drive(self):
        dut = self.dut
        rng = self.rng
        self.events = {delay - 1: items for delay, items in self.events.items()}
        cycle_events = self.events.pop(0, [])
        if rng.random() < 0.002:
            self.log_interval = rng.choice((-28, -26, -25, -24, -24, -20))
            self.timeout = rng.choice((0, 0, 3, 9, 14))
        clear = rng.random() < 0.001
        dut.pdreq_clear.value = int(clear)
        dut.pdreq_log_interval.value = self.log_interval
        dut.pdreq_timeout.value = self.timeout
        if rng.random() < 0.005:
            self.own_port ^= 1
        dut.pdreq_own_port.value = self.own_port
        dut.pdreq_ready.value = int(int(dut.pdreq_valid.value) and rng.random() < 0.5)
        sent = [item for item in cycle_events if item[0] == "sent"]
        done = [item for item in cycle_events if item[0] == "done"]
        dut.pdreq_sent_valid.value = int(bool(sent))
        dut.pdreq_sent_seq.value = sent[0][1] if sent else 0
        dut.pdreq_done_valid.value = int(bool(done))
        if done:
            ok = int(rng.random() < 0.9)
            # tx_done_t: kind, sequenceId, egress (seconds 100), epoch, ok
            egress = (100 << 48 | rng.randrange(1_000_000_000) << 16) | rng.getrandbits(16)
            dut.pdreq_done.value = ((1 << 16 | done[0][1]) << 101) | (egress << 5) | (rng.randrange(2) << 1) | ok
        else:
            dut.pdreq_done.value = 0
        self.quiet = max(self.quiet - 1, 0)
        talk = self.quiet == 0 and rng.random() < 0.3
        dut.pdreq_msg_valid.value = int(talk)
        dut.pdreq_msg.value = self.answer() if talk else 0
        if talk:
            self.quiet = 4

    def sample(self, in_reset):
        dut = self.dut
        if in_reset:
            return
        if int(dut.pdreq_valid.value) and int(dut.pdreq_ready.value) and not int(dut.pdreq_clear.value):
            self.events.setdefault(1, []).append(("sent", self.seq))
            self.events.setdefault(self.rng.choice((2, 3, 6, 12)), []).append(("done", self.seq))
            self.seq = (self.seq + 1) & 0xFFFF


@cocotb.test()
async def proof_properties_under_random_traffic(dut):
    """The units run random traffic with two mid-traffic resets, the bound assertions watching."""
    bench = Bench(dut)
    rng = bench.rng
    bench.drive_idle()
    writer = RecordWriter(dut)
    writer.drive_idle()
    timing = TimingPath(dut)
    timing.drive_idle()
    pdelay = PeerDelay(dut)
    pdelay.drive_idle()
    dut.i_rst_n.value = 0
    for _ in range(6):
        await RisingEdge(dut.i_clk)

    reset_left = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        if cycle in RESET_AT:
            reset_left = 3
        in_reset = reset_left > 0
        if in_reset:
            reset_left -= 1
            dut.i_rst_n.value = 0
            bench.reset_models()
            bench.drive_idle()
            writer.reset()
            writer.drive_idle()
            timing.reset()
            timing.drive_idle()
            pdelay.reset()
            pdelay.drive_idle()
        else:
            dut.i_rst_n.value = 1
            bench.drive(rng)
            writer.drive()
            timing.drive()
            pdelay.drive()
        await ReadOnly()
        bench.sample(in_reset)
        writer.sample(in_reset)
        timing.sample(in_reset)
        pdelay.sample(in_reset)

    # Our own scoreboards saw traffic
    assert bench.fifo_seen > 2000, f"only {bench.fifo_seen} FIFO pops"
    assert bench.route_seen > 2000, f"only {bench.route_seen} routed messages"
    assert bench.late_seen > 2000, f"only {bench.late_seen} late-push FIFO pops"

    # The followed items of the assertion checkers came out often enough to mean something
    seen = {
        "small FIFO entries": counter(dut.u_fifo_small.u_sva.tracked_count),
        "arbiter grants after the full bound": counter(dut.u_arb.u_sva.bound_hits),
        "large FIFO entries": counter(dut.u_fifo_large.u_sva.tracked_count),
        "matcher queue records": counter(dut.u_intake.g_srcq[0].u_srcq.u_sva.tracked_records),
        "matcher queue loss records": counter(dut.u_intake.g_srcq[0].u_srcq.u_sva.tracked_losses),
        "routed messages": counter(dut.u_route.u_sva.tracked_count),
        "flop RAM reads": counter(dut.u_ram_flops.u_sva.checked_count),
        "macro RAM reads": counter(dut.u_ram_tiles.u_sva.checked_count),
        "matcher slot reads": counter(dut.u_match.u_sva.fwd_checks),
        "matcher marks after one in the same slot": counter(dut.u_match.u_sva.crowded_checks),
        "matcher marks after one in another slot": counter(dut.u_match.u_sva.alone_checks),
        "Delay_Req outcomes": counter(dut.u_dreq.u_sva.requests_seen),
        "Delay_Req timeouts": counter(dut.u_dreq.u_sva.timeouts_seen),
        "Delay_Resps accepted after an identity write": counter(dut.u_dreq.u_sva.moved_seen),
        "counter steps and sets": counter(dut.u_tod.u_sva.steps_seen),
        "slew steps at the limit": counter(dut.u_tod.u_sva.slew_limit_seen),
        "counter snapshots": counter(dut.u_tod.u_sva.snaps_seen),
        "stamped events": counter(dut.u_stamp.u_sva.stamp_count),
        "histogram bin dumps": counter(dut.u_hist.u_sva.dump_count),
        "late-push FIFO entries": counter(dut.u_fifo_late.u_sva.tracked_count),
        "records written by the burst writer": counter(dut.u_burst.u_sva.tracked_written),
        "records discarded by the burst writer": counter(dut.u_burst.u_sva.tracked_discarded),
        "descriptor fetches held at the tail": counter(dut.u_fetch.u_sva.stops_seen),
        "descriptor ring size changes": counter(dut.u_fetch.u_sva.resizes_seen),
        "bursts credited by the completion unit": counter(dut.u_cpl.u_sva.bursts_credited),
        "bursts lost by the completion unit": counter(dut.u_cpl.u_sva.bursts_lost),
        "buffers written back with bytes": counter(dut.u_cpl.u_sva.buffers_written),
        "buffers written back with an error": counter(dut.u_cpl.u_sva.buffers_failed),
        "main FIFO entries": counter(dut.u_rec_dma.u_main_fifo.u_sva.tracked_count),
        "records from the record writer's inputs to W": counter(dut.u_rec_dma.u_e2e_sva.written_count),
        "records from the record writer's inputs to a discard": counter(dut.u_rec_dma.u_e2e_sva.discarded_count),
        "record writer discards": counter(dut.u_rec_dma.u_sva.discards_seen),
        "record writer loss record discards": counter(dut.u_rec_dma.u_sva.loss_discards_seen),
        "record writer losses from responses": counter(dut.u_rec_dma.u_sva.cpl_losses_seen),
        "record writer data bursts answered": counter(dut.u_rec_dma.u_sva.data_answered),
        "record writer write-backs answered": counter(dut.u_rec_dma.u_sva.wb_answered),
        "parser descriptors": counter(dut.u_parse.u_sva.messages_seen),
        "parser drops": counter(dut.u_parse.u_sva.drops_seen),
        "parser frames counted": counter(dut.u_parse.u_sva.frames_seen),
        "transmitted frames with t3": counter(dut.u_tstx.u_sva.reports_ok),
        "transmitted frames abandoned": counter(dut.u_tstx.u_sva.reports_abandoned),
        "transmitted first beats at the bound": counter(dut.u_tstx.u_sva.bounds_met),
        "transmitted beats stalled": counter(dut.u_tstx.u_sva.stalls_seen),
        "transmitter reports of frames built under register writes": counter(dut.u_tstx.u_sva.written_reports),
        "Delay_Req reports": counter(dut.u_tstx.u_sva.kind_reports[0]),
        "Pdelay_Req reports": counter(dut.u_tstx.u_sva.kind_reports[1]),
        "Pdelay_Resp reports": counter(dut.u_tstx.u_sva.kind_reports[2]),
        "Pdelay_Resp_Follow_Up reports": counter(dut.u_tstx.u_sva.kind_reports[3]),
        "transmitter requests taken while others waited": counter(dut.u_tstx.u_sva.contested_takes),
        "peer delay exchanges ended": counter(dut.u_pdreq.u_sva.exchanges_seen),
        "peer delay samples": counter(dut.u_pdreq.u_sva.samples_seen),
        "peer delay exchanges held past an interval": counter(dut.u_pdreq.u_sva.long_seen),
    }
    dut._log.info("followed items: %s", seen)
    for name, count in seen.items():
        assert count >= 10, f"only {count} {name} followed"

    # The matcher's traffic here leaves few entries pending where its scrubber visits, and none long enough to
    # age out, because flushes and resyncs come every few hundred cycles. These counts are only logged, and the
    # matcher's unit tests check the age rule with both outcomes.
    dut._log.info("matcher age checks %d, retirements by age %d", counter(dut.u_match.u_sva.age_checks),
                  counter(dut.u_match.u_sva.aged_retires))
