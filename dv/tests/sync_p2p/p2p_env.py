"""Closed-loop bench in peer-to-peer mode: the grandmaster as the block's link peer, the peer delay model fed from
the frames on both streams, and the checks of samples, answers and counters against it. FloodBench adds a
neighbour on the same link that floods Pdelay_Req."""

import heapq
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "sync"))

from sync_env import MEAS_FIELDS, LOG_INTERVAL, SyncBench, closed_loop, gm_settings, unpack  # noqa: E402
from lh_model.grandmaster import FLOOD_PORT, _ptp_payload, clock_cycles  # noqa: E402
from lh_model.pdelay import (  # noqa: E402
    PDELAY_COUNTER_OFFSETS, PDELAY_COUNTERS, TX_PDELAY_FUP, TX_PDELAY_REQ, TX_PDELAY_RESP, PdelayModel,
    interval_cycles,
)
from lh_model.ptp import (  # noqa: E402
    DELAY_RESP, PARSE_MSG_DELAY, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, Descriptor, decode,
)
from lh_model.tod import IVAL_PER_SEC, Ts, bytes_to_ival  # noqa: E402
from probes import read_int  # noqa: E402
from ptp_env import (  # noqa: E402
    ENG, ENG_CTRL_ENABLE, ENG_CTRL_LEARN, ENG_CTRL_RESTART, OWN_CLOCK, OWN_PORT, OWN_PORT_NUMBER,
)

PDELAY = {name: 0x0C00 + offset for name, offset in (
    ("DELAY_MECH", 0x00), ("DELAY_MECH_CUR", 0x04), ("PDELAY_INTERVAL", 0x08), ("PDELAY_TIMEOUT", 0x0C),
    ("PDELAY_STATUS", 0x10), ("PDELAY_LAST_SEQ", 0x14), ("PDELAY_LINK_LO", 0x18), ("PDELAY_LINK_HI", 0x1C),
    ("TSTX_CNT_PD_REQ_FRAMES", 0xE0), ("TSTX_CNT_PD_RESP_FRAMES", 0xE4), ("TSTX_CNT_PD_FUP_FRAMES", 0xE8),
    ("TSTX_CNT_PD_ABANDONED", 0xEC), ("TSTX_NEXT_PD_SEQ", 0xF0), ("SERVO_CNT_LINK", 0xF4),
    ("SERVO_CNT_LINK_DROP", 0xF8))}
# the transmitter's counters of the group, by the message type they count
TSTX_FRAME_COUNTERS = {PDELAY_REQ: "TSTX_CNT_PD_REQ_FRAMES", PDELAY_RESP: "TSTX_CNT_PD_RESP_FRAMES",
                       PDELAY_RESP_FU: "TSTX_CNT_PD_FUP_FRAMES"}
LINK_FIELDS = (("delay", 64, True), ("seq_id", 16, False))
# a request taken in cycle r has its first beat in r + 9, and a frame's outcome comes 8 cycles after its sideband
TX_FIRST_BEAT = 9
TX_DONE_AFTER_SIDEBAND = 8
# the model runs this many cycles behind the simulation, so that every frame it needs has been seen whole
MODEL_LAG = 200
# a request is taken within this many cycles of its due time, behind at most one answer frame in flight
TAKE_WINDOW = 120
# the grandmaster's own Pdelay_Req, every 2^-16 s of its time
PEER_INTERVAL = round(1e9 * 2.0**LOG_INTERVAL / 3)
PEER_DELAY_TYPES = (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU, DELAY_RESP)
PEER_DELAY_MAC = bytes.fromhex("0180c200000e")
# the order of the model's events within a cycle
RANK = {"restart": 0, "descriptor": 1, "taken": 2, "done": 3}
# the neighbour's flood: a Pdelay_Req every 10 cycles, the first ones before the restart
FLOOD_SPACING = 10
FLOOD_LEAD = 60


class P2pBench(SyncBench):
    """SyncBench with the block in peer-to-peer mode. Every cycle's bus is kept for a while, so that the receive
    and transmit stamps of the peer delay frames can be formed exactly as the block forms them."""

    def __init__(self, env, gm, cfg):
        super().__init__(env, gm, cfg)
        self.model = PdelayModel(domain=gm.domain, own_port=OWN_PORT, log_interval=LOG_INTERVAL)
        self.bus_history = {}
        self.links = []  # (cycle, delay, sequenceId) of each sample the block released
        self.events = []  # heap of (cycle, order, action)
        self.order_count = 0
        self.rx_index = 0
        self.requests = []  # (take cycle, due time) of each of our Pdelay_Req
        self.errors_p2p = []
        self.restart_cycle = None
        self.answering = {}  # the grandmaster's record of each request the responder model holds
        self.stamps_checked = 0
        gm.slave_stamp = self.stamp
        gm.frame_listeners.append(self._on_tx_frame)
        env.csr_write_hooks.append(self._on_csr_write)

    async def program(self):
        """Peer-to-peer mode and the peer delay interval, then the end-to-end bring-up, then a PTP restart that
        puts the mode in force."""
        await self.write(PDELAY["DELAY_MECH"], 1)
        await self.write(PDELAY["PDELAY_INTERVAL"], LOG_INTERVAL & 0xFF)
        await super().program()
        # our first Pdelay_Req follows the restart at once, and its stamps need the bus history
        self.follow_servo()
        await self.before_restart()
        await self.write(ENG["CTRL"], ENG_CTRL_ENABLE | ENG_CTRL_LEARN | ENG_CTRL_RESTART)
        await clock_cycles(self.dut.clk, 4)
        mode = await self.read(PDELAY["DELAY_MECH_CUR"])
        assert mode == 1, f"DELAY_MECH_CUR reads {mode} after the restart"
        self.gm.start_pdelay(first_cycle=self.env.cycle() + 100)

    async def before_restart(self):
        """Called with the bench following the block, right before the restart is written."""

    def _on_csr_write(self, wr):
        if wr.addr & 0xFFFC == ENG["CTRL"] and wr.strb >> 1 & 1 and wr.data & ENG_CTRL_RESTART:
            self.restart_cycle = wr.cycle + 2
            # the servo takes the engine's mode at the re-initialization of this restart
            self.order.p2p = True
            self._push(self.restart_cycle, "restart", self._restart_model)

    def _restart_model(self):
        self.model.restart(self.restart_cycle, p2p=True)
        self.answering.clear()

    # Stamps as the block forms them
    def stamp(self, kind, cycle, lane):
        """The block's time (2^-16 ns) of an SFD: a first beat in `cycle` (kind "rx") or a transmit sideband in
        `cycle` (kind "tx"), on `lane`. The receive and transmit latencies are 0 on this bench."""
        units, _ = self.bus_history[cycle - 1]
        return units + bytes_to_ival(lane, self.gm.byte_time)

    def epoch(self, cycle):
        return self.bus_history[cycle - 1][1]

    # Per cycle
    def on_servo_cycle(self, cycle, bus):
        self.bus_history[cycle] = (bus["sec"] * IVAL_PER_SEC + (bus["ns"] << 16) + bus["subns"], bus["epoch"])
        if cycle % 4096 == 0:
            for old in [c for c in self.bus_history if c < cycle - 40_000]:
                del self.bus_history[old]
        servo = self.top.u_servo
        if read_int(servo.i_link_valid) == 1:
            link = unpack(int(servo.i_link.value), LINK_FIELDS)
            self.links.append((cycle, link["delay"], link["seq_id"]))
            self.order.link(cycle, link["delay"])
        if read_int(self.top.meas_valid) == 1:
            self._check_stamp_rule(unpack(int(self.top.meas.value), MEAS_FIELDS))
        self._collect_rx()
        self._run_model(cycle - MODEL_LAG)

    def _check_stamp_rule(self, meas):
        """The bench forms receive stamps as the Sync measurements show the block doing."""
        if meas["coarse"]:
            return
        sync = next((record for record in reversed(self.gm.syncs[-4:]) if record.seq_id == meas["seq_id"]), None)
        if sync is None or sync.cycle is None:
            return
        expected = self.stamp("rx", sync.cycle, sync.lane) - sync.t1
        if meas["ms"] != expected:
            self.errors_p2p.append(f"Sync {meas['seq_id']}: ms {meas['ms']}, the bench's stamp rule gives {expected}")
        self.stamps_checked += 1

    def _push(self, cycle, kind, action):
        """An event of the model. Within a cycle the descriptors come before the transmitter's takes and reports,
        so that an answer that ends in a request's cycle does not make room for it."""
        self.order_count += 1
        heapq.heappush(self.events, (cycle, RANK[kind], self.order_count, action))

    def _run_model(self, until):
        while self.events and self.events[0][0] <= until:
            cycle, _, _, action = heapq.heappop(self.events)
            self.model.advance(cycle - 1)
            action()

    def _collect_rx(self):
        sent = self.gm.rx.sent
        while self.rx_index < len(sent):
            frame = sent[self.rx_index]
            self.rx_index += 1
            try:
                msg = decode(_ptp_payload(frame.data))
            except (ValueError, IndexError):
                continue
            if msg.msg_type not in PEER_DELAY_TYPES:
                continue
            at = frame.last_cycle + PARSE_MSG_DELAY
            self._push(at, "descriptor", lambda frame=frame, msg=msg, at=at: self._descriptor(frame, msg, at))

    def _descriptor(self, frame, msg, at):
        """A descriptor to the model. A Pdelay_Req of the grandmaster's link should get the answer the model gives
        it: none, a Pdelay_Resp alone, or both frames."""
        record = None
        if msg.msg_type == PDELAY_REQ:
            record = next((r for r in reversed(self.gm.peer_reqs) if r.frame is frame), None)
        if at == self.restart_cycle:
            # dropped uncounted
            if record is not None:
                record.answerable = False
            return
        sof = Ts.from_units(self.stamp("rx", frame.cycle, frame.lane))
        self.model.advance(at)
        outcome = self.model.message(Descriptor(msg, sof, self.epoch(frame.cycle), frame.sideband), at)
        if record is not None:
            record.answerable = outcome == "RQ_ANSWER"
            if record.answerable:
                waiting = self.model.responder.waiting[-1]
                self.answering[id(waiting)] = (waiting, record)

    def _on_tx_frame(self, frame):
        """A frame of the block, with its sideband: the model's take, sequenceId and outcome, and the answer
        frames against the answers the responder model asks for."""
        try:
            msg = decode(_ptp_payload(frame.data))
        except (ValueError, IndexError):
            self.errors_p2p.append(f"cycle {frame.first_cycle}: a transmitted frame that is not PTP")
            return
        taken = frame.first_cycle - TX_FIRST_BEAT
        ok = frame.sideband_cycle is not None
        done = frame.sideband_cycle + TX_DONE_AFTER_SIDEBAND if ok else frame.last_cycle + 2
        if msg.msg_type in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU):
            kind = {PDELAY_REQ: TX_PDELAY_REQ, PDELAY_RESP: TX_PDELAY_RESP, PDELAY_RESP_FU: TX_PDELAY_FUP}[msg.msg_type]
            if frame.data[:6] != PEER_DELAY_MAC:
                self.errors_p2p.append(f"cycle {frame.first_cycle}: a peer delay frame to {frame.data[:6].hex()}")
            if kind == TX_PDELAY_REQ:
                self._push(taken, "taken", lambda: self._request_taken(taken, msg))
            else:
                self._push(taken, "taken", lambda: self._answer_taken(kind, msg, taken))
            self._push(done, "done", lambda: self._frame_done(kind, msg.seq_id, frame, ok, done))
        else:
            self.errors_p2p.append(f"cycle {frame.first_cycle}: a {msg.msg_type:#x} frame in peer-to-peer mode")

    def _frame_done(self, kind, seq, frame, ok, cycle):
        # the bus of the sideband cycle is known by now, which it may not be when the frame is reported
        egress = Ts.from_units(self.stamp("tx", frame.sideband_cycle, frame.lane)) if ok else None
        epoch = self.epoch(frame.sideband_cycle) if ok else None
        waiting = self.model.responder.waiting
        head = waiting[0] if waiting else None
        # a due time in the report's cycle comes first
        self.model.advance(cycle)
        self.model.done(kind, seq, egress, epoch, ok, cycle)
        if head is not None and (not waiting or waiting[0] is not head):
            held, record = self.answering.pop(id(head), (None, None))
            if held is head and kind == TX_PDELAY_RESP:
                # NO_FUP
                record.resp_only = True

    def _request_taken(self, cycle, msg):
        seq = msg.seq_id
        units, _ = self.bus_history[cycle - 1]
        if (msg.body_sec, msg.body_ns) != divmod(units >> 16, 10**9):
            self.errors_p2p.append(f"Pdelay_Req {seq}: originTimestamp {msg.body_sec} s {msg.body_ns} ns, bus time "
                                   f"{Ts.from_units(units)} in its request cycle {cycle}")
        # the due time of this request is the latest one at or before its take
        due = self.model.next_due
        if due is not None and due <= cycle + TAKE_WINDOW:
            self.model.advance(due)
        due = self.model.next_due - interval_cycles(self.model.log_interval)
        self.requests.append((cycle, due))
        if not due <= cycle <= due + TAKE_WINDOW:
            self.errors_p2p.append(f"Pdelay_Req {seq} taken in cycle {cycle}, due in cycle {due}")
        self.model.taken(cycle)
        self.model.sent(seq)

    def _answer_taken(self, kind, msg, cycle):
        responder = self.model.responder
        fields = responder.pending_resp() if kind == TX_PDELAY_RESP else responder.pending_fup()
        seen = dict(seq_id=msg.seq_id, req_port=msg.req_port, body_sec=msg.body_sec, body_ns=msg.body_ns,
                    correction=msg.correction)
        if fields != seen:
            self.errors_p2p.append(f"cycle {cycle}: answer frame {seen}, the responder model asks for {fields}")
            return
        if kind == TX_PDELAY_RESP:
            responder.resp_taken()
        else:
            responder.fup_taken()

    # End of the run
    async def finish_p2p(self, name):
        """Stop the grandmaster's traffic and its answers, let every exchange close, then compare the released
        samples, the answers and every counter of the peer delay group with the model, and put every frame of the
        block through tshark."""
        gm = self.gm
        gm.stop_syncs()
        gm.stop_pdelay()
        gm.answer_pdelay = False
        interval = interval_cycles(LOG_INTERVAL)
        await clock_cycles(self.dut.clk, 2 * interval + MODEL_LAG)
        now = self.env.cycle()
        due = next(at for at in self.model.due_cycles(now + interval) if at >= now)
        # every event up to the due time and the take of the request after it reach the model before the reads
        await clock_cycles(self.dut.clk, due + 2 * MODEL_LAG - now)
        counts = {counter: await self.read(offset) for counter, offset in PDELAY_COUNTER_OFFSETS.items()}
        released = [(delay, seq) for _, delay, seq in self.links]
        expected = [(sample.delay, sample.seq_id) for sample in self.model.samples]
        problems = list(self.errors_p2p)
        if released != expected:
            first = next((i for i, (a, b) in enumerate(zip(released, expected)) if a != b), None)
            problems.append(f"{len(released)} samples released, the model {len(expected)}; first difference at "
                            f"{first}")
        expected_counts = dict(self.model.counts, SERVO_CNT_LINK=self.fixed.cnt_link,
                               SERVO_CNT_LINK_DROP=self.fixed.cnt_link_drop, TSTX_CNT_PD_ABANDONED=0)
        expected_counts.update(dict.fromkeys(TSTX_FRAME_COUNTERS.values(), 0))
        last_seq = None
        for frame in gm.tx.frames:
            msg = decode(_ptp_payload(frame.data))
            if msg.msg_type not in TSTX_FRAME_COUNTERS:
                continue
            expected_counts[TSTX_FRAME_COUNTERS[msg.msg_type]] += 1
            expected_counts["TSTX_CNT_PD_ABANDONED"] += frame.sideband_cycle is None
            if msg.msg_type == PDELAY_REQ:
                last_seq = msg.seq_id
        expected_counts["TSTX_NEXT_PD_SEQ"] = (last_seq + 1) & 0xFFFF
        for register in ("TSTX_CNT_PD_REQ_FRAMES", "TSTX_CNT_PD_RESP_FRAMES", "TSTX_CNT_PD_FUP_FRAMES",
                         "TSTX_CNT_PD_ABANDONED", "TSTX_NEXT_PD_SEQ", "SERVO_CNT_LINK", "SERVO_CNT_LINK_DROP"):
            counts[register] = await self.read(PDELAY[register])
        differ = {counter: (counts[counter], expected_counts[counter]) for counter in counts
                  if counts[counter] != expected_counts[counter]}
        if differ:
            problems.append(f"counters (block, model) {differ}")
        problems += gm.check_peer_answers(settle_cycles=3 * PEER_INTERVAL)
        answered = sum(1 for record in gm.peer_reqs if record.checked)
        try:
            kinds = gm.check_frames(name, OWN_CLOCK, OWN_PORT_NUMBER, LOG_INTERVAL,
                                    answers=self.model.responder.answers)
        except AssertionError as error:
            kinds = {}
            problems.append(str(error))
        links = [sample.delay / 65536 for sample in self.model.samples]
        print(f"peer delay {name}: {len(self.requests)} Pdelay_Req sent, {counts['SAMPLE']} samples (link delay "
              f"{min(links):.3f} to {max(links):.3f} ns), {answered} requests of the link answered and checked, "
              f"{sum(kinds.values())} frames decoded by tshark into {name}.pcap")
        print("peer delay counters: " + ", ".join(f"{counter} {value}" for counter, value in counts.items() if value))
        assert not problems, f"{len(problems)} problems; first: " + " | ".join(str(p) for p in problems[:8])
        assert counts["SAMPLE"] > 0 and answered > 0 and self.stamps_checked > 0
        return counts


class FloodBench(P2pBench):
    """P2pBench with a neighbour on the grandmaster's link that floods Pdelay_Req from its own port identity, from
    just before the restart to the end of the run."""

    def __init__(self, env, gm, cfg):
        super().__init__(env, gm, cfg)
        self.flood = None

    async def before_restart(self):
        self.flood = self.gm.flood_pdelay(FLOOD_PORT, FLOOD_SPACING, first_cycle=self.env.cycle() + 4)
        await clock_cycles(self.dut.clk, FLOOD_LEAD)

    def check_intervals(self, until):
        """Our Pdelay_Req taken exactly once in every interval from the restart to cycle `until`. Returns the
        number of intervals."""
        interval = interval_cycles(LOG_INTERVAL)
        takes = [cycle for cycle, _ in self.requests]
        low = self.restart_cycle + 1
        count = 0
        while low + interval <= until:
            inside = [cycle for cycle in takes if low <= cycle < low + interval]
            if len(inside) != 1:
                self.errors_p2p.append(f"Pdelay_Req taken in cycles {inside} of the interval from cycle {low}")
            low += interval
            count += 1
        return count

    async def finish_p2p(self, name):
        """Stop the flood, check our requests' intervals up to there, then the checks of every run. Returns the
        counters."""
        self.flood.cancel()
        intervals = self.check_intervals(self.env.cycle() - MODEL_LAG - TAKE_WINDOW)
        flood = sum(1 for record in self.gm.peer_reqs if record.port == FLOOD_PORT and record.frame.cycle is not None)
        print(f"flood: {flood} Pdelay_Req from the neighbour, our own Pdelay_Req checked in {intervals} intervals")
        counts = await super().finish_p2p(name)
        assert counts["RQ_FULL"] > 0, "the flood never found both slots full"
        # every exchange of ours closes with a sample, but for those a phase step crosses and the last ones
        assert counts["SERVO_CNT_LINK"] > 0 and counts["SAMPLE"] >= intervals - counts["EPOCH"] - 2, counts
        return counts


async def p2p_run(dut, syncs, freq_ppb, variation_ns=0, two_step=True, bench_class=P2pBench):
    """A closed-loop run in peer-to-peer mode: the grandmaster answers our Pdelay_Req (two-step or one-step) and
    sends its own every 2^-16 s."""
    settings = gm_settings(freq_ppb, variation_ns)
    settings.update(peer_two_step=two_step, peer_interval=PEER_INTERVAL, peer_log_interval=LOG_INTERVAL)
    return await closed_loop(dut, syncs, total_syncs=syncs + 8, bench_class=bench_class, **settings)
