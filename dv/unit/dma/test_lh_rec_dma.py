"""Unit tests of the record writer against the AXI memory model and a software ring model."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dma_env import (ERROR, RESETTING, RUNNING, ST_BAD, ST_DONE, ST_ERROR, ST_RESET, ST_TIMEOUT,
                     STOPPED, RESP_OKAY, RESP_SLVERR, Env, MatcherSource, TbError, enable)


def seed_of(dut, salt):
    return (cocotb.RANDOM_SEED * 7919 + salt) & 0xFFFFFFFF


def init_inputs(dut):
    for name in ("cfg_enable", "cfg_ring_reset", "cfg_tail_wr", "mrec_valid", "hrec_valid",
                 "axi_awready", "axi_wready", "axi_bvalid", "axi_arready", "axi_rvalid"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0


async def start(dut, salt, **kw):
    init_inputs(dut)
    env = Env(dut, seed_of(dut, salt), **kw)
    cocotb.start_soon(env.run())
    await env.hard_reset(10)
    return env


async def ring_reset_and_wait(env, limit=20000):
    env.ring_reset()
    await env.wait_for(lambda: env.status("state") == RESETTING, 10, "resetting state")

    def stopped():
        env.ring.reap()
        return env.status("state") == STOPPED
    await env.wait_for(stopped, limit, "stopped state after ring reset")
    env.ring.reap()


def completions(env):
    return [(idx, count, status) for idx, _, _, count, status in env.ring.completed]


@cocotb.test()
async def test_quiet_feed(dut):
    """Single records at a low rate become visible within the buffer timeout bound."""
    env = await start(dut, 1)
    env.mem.wlat = env.mem.rlat = 40
    env.set_cfg(flush_time=64, buf_timeout=1500, irq_count=1)
    await enable(env, 8)
    bound = 64 + 1500 + 2 * 40 + 40
    for n in range(6):
        src = n % 4
        if src < 2:
            env.m_limit[src] = env.produced[src] + 1
            env.m_rate[src] = 1.0
        else:
            env.h_limit[src - 2] = env.h_wait[src - 2] + 1
            env.h_rate[src - 2] = 1.0
        await env.cycles(2)
        target = env.produced[src]
        start_cycle = env.cycle

        def seen():
            env.ring.reap()
            return len(env.delivered[src]) >= target
        await env.wait_for(seen, bound + 200, f"record of source {src}")
        waited = env.cycle - start_cycle
        assert waited <= bound, f"record visible after {waited} cycles, bound {bound}"
        env.m_rate = [0.0, 0.0]
        env.h_rate = [0.0, 0.0]
    # write-back responses trail the memory update by the write latency
    await env.cycles(100)
    env.ring.reap()
    for idx, count, status in completions(env):
        assert status == ST_DONE | ST_TIMEOUT, f"descriptor {idx} status {status:#x}"
        assert count == 32, f"descriptor {idx} holds {count} bytes"
    assert env.status("cnt_completions") == 6
    assert env.irq_pulses == 6, f"{env.irq_pulses} interrupts for 6 completions"
    assert env.status("head") == 6
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_full_ring_drops(dut):
    """An exhausted ring drops matcher records into loss records; histogram records wait."""
    env = await start(dut, 2, ring_log2=3)
    env.mem.wlat = env.mem.rlat = 30
    env.mem.aw_p = env.mem.w_p = 0.8
    env.set_cfg(flush_time=32, buf_timeout=400)
    await enable(env, 3)
    env.m_rate = [0.5, 0.4]
    env.h_rate = [0.1, 0.1]
    await env.cycles(2500)
    assert env.status("cnt_drop0") > 0 and env.status("cnt_drop1") > 0
    # a pause lets the loss records freeze, then fewer records follow
    env.m_rate = [0.0, 0.0]
    await env.cycles(50)
    env.m_rate = [0.05, 0.05]
    env.auto_repost = 6
    await env.wait_for(lambda: False if env.cycle % 1000 else True, 4000, "time")
    await env.drain()
    env.check_identity()
    env.check_order(strict_gaps=True)
    assert env.lost() == [0, 0, 0, 0]
    for s in range(2):
        assert env.status(f"cnt_drop{s}") == env.loss_delivered[s], \
            f"source {s} dropped {env.status(f'cnt_drop{s}')}, loss records say {env.loss_delivered[s]}"
    n_loss = sum(len(x) for x in env.loss_seen)
    assert env.status("cnt_loss_records") == n_loss
    assert n_loss >= 2


@cocotb.test()
async def test_ring_reset_mid_traffic(dut):
    """Ring resets with bursts in flight and with a queued loss record keep the accounting."""
    env = await start(dut, 3, ring_log2=4)
    env.mem.wlat = env.mem.rlat = 120
    env.mem.aw_p = env.mem.w_p = 0.9
    env.set_cfg(flush_time=40, buf_timeout=3000)
    await enable(env, 10)
    env.m_rate = [0.3, 0.25]
    env.h_rate = [0.05, 0.05]
    env.auto_repost = 10
    await env.wait_for(lambda: env.mem.out_data >= 8, 3000, "bursts in flight")
    env.auto_repost = 0
    await ring_reset_and_wait(env)
    flags = [status for _, _, status in completions(env)]
    assert any(status & ST_RESET for status in flags), "no buffer completed by the reset"
    assert env.status("head") == 0
    env.ring.check_untouched()
    env.ring.reset()

    # second reset with the ring exhausted and a loss record frozen behind a full queue
    await env.cycles(5)
    env.ring.post(2)
    await env.wait_for(lambda: env.status("state") == RUNNING, 50, "running again")
    env.m_rate = [0.6, 0.0]
    env.h_rate = [0.0, 0.0]
    await env.wait_for(lambda: env.status("cnt_drop0") > 40, 5000, "drops")
    env.m_rate = [0.0, 0.0]
    await env.cycles(10)
    drops = env.status("cnt_drop0")
    await ring_reset_and_wait(env)
    lost0 = env.status("cnt_lost0")
    assert lost0 >= drops, f"drop count {drops} not carried into the lost count {lost0}"
    env.ring.reset()

    # traffic after the resets
    await env.cycles(5)
    env.ring.post(6)
    env.auto_repost = 6
    env.m_rate = [0.2, 0.2]
    env.h_rate = [0.05, 0.05]
    await env.cycles(3000)
    await env.drain()
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_bresp_error_ring_order(dut):
    """A failed burst in a full buffer: that buffer keeps the bytes before it, later ones none."""
    env = await start(dut, 4, ring_log2=5)
    env.mem.wlat = env.mem.rlat = 333
    env.set_cfg(flush_time=64, buf_timeout=5000)
    failed_index = 16 * 3 + 6
    env.mem.w_resp = lambda kind, addr, index: (
        RESP_SLVERR if kind == "data" and index == failed_index else RESP_OKAY)
    await enable(env, 16)
    env.auto_repost = 16
    # the feed starts once the first descriptors are in
    await env.cycles(2 * 333 + 20)
    env.m_rate = [0.275, 0.275]
    env.h_rate = [0.02, 0.02]
    out_at_error = []

    def errored():
        if env.status("state") == ERROR and not out_at_error:
            out_at_error.append(env.mem.out_data)
        return env.status("state") == ERROR
    await env.wait_for(errored, 20000, "error state")
    await env.wait_for(lambda: env.mem.out_data == 0 and env.mem.out_wb == 0, 3000, "drain")
    await env.cycles(400)
    env.ring.reap()
    assert out_at_error[0] >= 16, f"only {out_at_error[0]} bursts in flight at the error"
    done = completions(env)
    assert [idx for idx, _, _ in done] == list(range(len(done))), "completions out of ring order"
    for idx, count, status in done[:3]:
        assert status == ST_DONE and count == 4096, f"buffer {idx}: {status:#x} {count}"
    idx, count, status = done[3]
    assert status & ST_ERROR and status & ST_DONE, f"failed buffer status {status:#x}"
    assert count == 6 * 256, f"failed buffer holds {count} bytes"
    assert len(done) >= 5, "no buffer after the failed one was completed"
    for idx, count, status in done[4:]:
        assert status & ST_ERROR and count == 0, f"later buffer {idx}: {status:#x} {count}"
    code = env.status("err_code")
    assert code == 0x12, f"error code {code:#x}"
    assert env.status("err_addr") == env.ring.completed[3][1] + 6 * 256
    assert env.status("cnt_bresp_err") == 1
    # records offered while stopped are counted, histogram records wait
    await env.cycles(300)
    assert env.h_ready_seen_stopped == 0
    await env.quiesce()
    env.set_cfg(enable=0)
    await ring_reset_and_wait(env)
    await env.quiesce()
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_ring_reset_meets_bresp_error(dut):
    """A data burst answered with SLVERR in the cycle of a ring reset pulse: the pulse wins, so the error is
    counted but sets neither the state nor the error report, and the first error of the next run is reported."""
    env = await start(dut, 18, ring_log2=3)
    mem = env.mem
    mem.wlat = mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=2000)
    failing = {}

    def respond(kind, addr, index):
        if kind == "data" and index == failing.get("index"):
            failing["addr"] = addr
            return RESP_SLVERR
        return RESP_OKAY
    mem.w_resp = respond

    # hold an error response back until the testbench releases it
    hold = {"on": True}
    drive = mem.drive

    def drive_held(dut_, cycle):
        drive(dut_, cycle)
        if hold["on"] and mem.b_drive is not None and mem.b_drive[1] != RESP_OKAY:
            mem.b_drive = None
            dut_.axi_bvalid.value = 0
    mem.drive = drive_held

    met = []

    async def watch():
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if (int(dut.cfg_ring_reset.value) and int(dut.axi_bvalid.value) and int(dut.axi_bready.value)
                    and int(dut.axi_bresp.value) == RESP_SLVERR):
                met.append(env.cycle)
    cocotb.start_soon(watch())

    await enable(env, 7)
    env.auto_repost = 7
    env.m_rate = [0.25, 0.25]
    await env.cycles(500)
    failing["index"] = mem.data_index + 4
    await env.wait_for(lambda: bool(mem.b_q) and mem.b_q[0][1] != RESP_OKAY and mem.b_q[0][0] <= env.cycle,
                       3000, "the error response due")
    env.auto_repost = 0
    env.m_rate = [0.0, 0.0]
    env.set_cfg(enable=0)
    env.ring_reset()
    hold["on"] = False
    await env.wait_for(lambda: env.status("state") == RESETTING, 10, "resetting state")

    def stopped():
        env.ring.reap()
        return env.status("state") == STOPPED
    await env.wait_for(stopped, 20000, "stopped state after ring reset")
    env.ring.reap()
    assert len(met) == 1, f"test set-up: the pulse met the error response in cycles {met}"
    assert env.status("cnt_bresp_err") == 1
    assert env.status("err_code") == 0, f"error code {env.status('err_code'):#x} after the ring reset"
    assert env.status("err_addr") == 0, f"error address {env.status('err_addr'):#x} after the ring reset"
    assert any(status & ST_ERROR for _, _, status in completions(env)), "no buffer completed with ERROR"
    env.ring.reset()

    # the next run's first error is reported
    await env.cycles(5)
    await enable(env, 7)
    env.auto_repost = 7
    env.m_rate = [0.25, 0.25]
    await env.cycles(300)
    failing["index"] = mem.data_index + 4
    await env.wait_for(lambda: env.status("state") == ERROR, 3000, "error state")
    assert env.status("err_code") == 0x12, f"error code {env.status('err_code'):#x}"
    assert env.status("err_addr") == failing["addr"]
    assert env.status("cnt_bresp_err") == 2
    env.auto_repost = 0
    env.m_rate = [0.0, 0.0]
    env.set_cfg(enable=0)
    await ring_reset_and_wait(env)
    await env.quiesce()
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_rresp_error(dut):
    """A descriptor read error stops the ring, completes the open buffer and counts the rest."""
    env = await start(dut, 5)
    env.mem.wlat = env.mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=3000)
    env.mem.r_resp = lambda addr, index: RESP_SLVERR if index == 2 else RESP_OKAY
    env.m_rate = [0.1, 0.1]
    await enable(env, 4)
    await env.wait_for(lambda: env.status("state") == ERROR, 2000, "error state")
    code = env.status("err_code")
    assert code == 0x32, f"error code {code:#x}"
    assert env.status("err_addr") == env.ring.desc_addr(2)
    assert env.status("cnt_rresp_err") == 1
    await env.cycles(300)
    env.ring.reap()
    done = completions(env)
    assert len(done) == 1 and done[0][2] & ST_ERROR, f"completions {done}"
    await env.quiesce()
    env.set_cfg(enable=0)
    await ring_reset_and_wait(env)
    await env.quiesce()
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_writeback_error(dut):
    """A failed write-back counts that buffer's records as lost, and the head still moves on."""
    env = await start(dut, 6)
    env.mem.wlat = env.mem.rlat = 50
    env.set_cfg(flush_time=32, buf_timeout=3000)
    env.mem.w_resp = lambda kind, addr, index: (
        RESP_SLVERR if kind == "wb" and index == 1 else RESP_OKAY)
    await enable(env, 6)
    env.m_rate = [0.3, 0.3]
    await env.wait_for(lambda: env.status("state") == ERROR, 5000, "error state")
    assert env.status("err_code") == 0x22
    assert env.status("err_addr") == env.ring.desc_addr(1)
    env.m_rate = [0.0, 0.0]
    await ring_reset_and_wait(env)
    # software skips the descriptor whose write-back failed
    failed = env.ring.cons
    assert failed == 1, f"software stopped at descriptor {failed}"
    env.ring.posted.pop(failed)
    env.ring.cons += 1
    env.ring.reap()
    await env.quiesce()
    assert env.lost()[0] > 0 and env.lost()[1] > 0
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_bad_descriptors(dut):
    """Misaligned, short and ragged buffers complete at once as bad, in ring order."""
    env = await start(dut, 7)
    env.mem.wlat = env.mem.rlat = 25
    env.set_cfg(flush_time=32, buf_timeout=600)
    base = 0x400000
    ring = env.ring
    ring.post(1, base, 4096)
    ring.post(1, base + 0x10080, 4096)
    ring.post(1, base + 0x20000, 4096)
    ring.post(1, base + 0x30000, 2048)
    ring.post(1, base + 0x40000, 4096 + 32)
    ring.post(1, base + 0x50000, 4096)
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")
    env.m_rate = [0.4, 0.4]
    await env.wait_for(lambda: env.status("cnt_bad_desc") == 3, 5000, "bad descriptors")
    env.m_rate = [0.0, 0.0]
    await env.drain()
    done = completions(env)
    assert [idx for idx, _, _ in done] == list(range(6))
    for idx in (1, 3, 4):
        assert done[idx][2] == ST_DONE | ST_BAD and done[idx][1] == 0, f"descriptor {idx}: {done[idx]}"
    for idx in (0, 2):
        assert done[idx][2] == ST_DONE and done[idx][1] == 4096
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_hist_while_stopped(dut):
    """Histogram records wait while the ring is stopped, exhausted or in error, and are never dropped."""
    env = await start(dut, 8, ring_log2=3)
    env.mem.wlat = env.mem.rlat = 40
    env.set_cfg(flush_time=32, buf_timeout=500)
    env.h_rate = [1.0, 1.0]
    env.m_rate = [0.05, 0.0]
    await env.cycles(200)
    assert env.produced[2] == 0 and env.produced[3] == 0, "histogram record taken while stopped"
    assert env.status("cnt_lost0") == env.produced[0] > 0
    # a dump against an exhausted ring
    env.ring.post(2)
    env.set_cfg(enable=1)
    env.m_rate = [0.3, 0.3]
    await env.cycles(3000)
    assert env.status("cnt_drop0") > 0
    assert env.lost()[2:] == [0, 0]
    env.auto_repost = 5
    await env.cycles(1000)
    # a write error in the middle of the dump
    fail_from = env.mem.data_index + 3
    env.mem.w_resp = lambda kind, addr, index: (
        RESP_SLVERR if kind == "data" and index == fail_from else RESP_OKAY)
    await env.wait_for(lambda: env.status("state") == ERROR, 3000, "error state")
    taken = list(env.produced)
    await env.cycles(500)
    assert env.produced[2:] == taken[2:], "histogram record taken in the error state"
    assert env.h_ready_seen_stopped == 0
    env.auto_repost = 0
    await env.quiesce()
    env.set_cfg(enable=0)
    await ring_reset_and_wait(env)
    await env.quiesce()
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_line_rate_latency(dut):
    """0.55 records per cycle with 1 us read and write latency and 4 KB buffers: no drops."""
    env = await start(dut, 9, ring_log2=6, watchdog=90000)
    env.mem.wlat = env.mem.rlat = 333
    env.set_cfg(flush_time=256, buf_timeout=33333, irq_count=4, irq_time=3333)
    await enable(env, 32)
    env.auto_repost = 32
    await env.cycles(2 * 333 + 20)
    env.m_rate = [0.275, 0.275]
    first = env.cycle
    beats0 = env.mem.stats_w_beats
    await env.wait_for(lambda: env.cycle - first >= 12000, 12001, "run time")
    beats = env.mem.stats_w_beats - beats0
    cycles = env.cycle - first
    await env.drain(limit=40000)
    drops = [env.status("cnt_drop0"), env.status("cnt_drop1")]
    dut._log.info("line rate: %d records, W beats %.3f per cycle, %d data and %d write-backs in "
                  "flight at most, drops %s, worst record latency %d cycles",
                  sum(env.produced), beats / cycles, env.mem.max_data_out, env.mem.max_wb_out,
                  drops, env.latency_max)
    assert drops == [0, 0], f"drops {drops}"
    assert env.status("cnt_loss_records") == 0
    assert env.mem.max_data_out <= 32
    assert beats / cycles < 0.6
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_scrubbers_behind_lookups(dut):
    """Two matchers whose scrubbers retire an entry in every free cycle after a step, with lookups at line rate
    and 1 us memory latency: the scrubbers' records must not take the room that lookup records need."""
    env = await start(dut, 17, ring_log2=6, watchdog=60000)
    env.mem.wlat = env.mem.rlat = 333
    env.set_cfg(flush_time=256, buf_timeout=4000, irq_count=4, irq_time=3333)
    await enable(env, 32)
    env.auto_repost = 32
    await env.cycles(2 * 333 + 20)
    env.matchers = [MatcherSource(env.rng, 0.53, phase=0), MatcherSource(env.rng, 0.53, phase=13)]
    sources = list(env.matchers)
    env.h_rate = [0.05, 0.05]
    env.h_limit = [32, 32]
    first = env.cycle
    await env.wait_for(lambda: env.cycle - first >= 5000, 5001, "run time")
    cycles = env.cycle - first
    await env.drain(limit=40000)
    drops = [env.status("cnt_drop0"), env.status("cnt_drop1")]
    lookups = sum(m.lookup_records for m in sources)
    scrubbed = sum(m.scrub_records for m in sources)
    dut._log.info("scrubbers behind lookups: %d lookup and %d scrubber records in %d cycles (%.3f and %.3f per "
                  "cycle), %d paused cycles, %d data bursts in flight at most, drops %s",
                  lookups, scrubbed, cycles, lookups / cycles, scrubbed / cycles,
                  sum(m.paused for m in sources), env.mem.max_data_out, drops)
    assert lookups / cycles < 0.6, "test set-up: lookups alone above the line-rate record load"
    assert scrubbed > 500, f"test set-up: only {scrubbed} scrubber records"
    assert drops == [0, 0], f"drops {drops}"
    assert env.status("cnt_loss_records") == 0
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_hard_reset_mid_traffic(dut):
    """A hard reset in mid-traffic clears everything, and a record in the first cycle after it counts."""
    env = await start(dut, 10)
    env.mem.wlat = env.mem.rlat = 100
    env.mem.aw_p = env.mem.w_p = 0.7
    env.set_cfg(flush_time=32, buf_timeout=2000)
    await enable(env, 8)
    env.auto_repost = 8
    env.m_rate = [0.3, 0.3]
    env.h_rate = [0.1, 0.0]
    await env.wait_for(lambda: env.mem.out_data >= 4, 3000, "bursts in flight")
    # reset, with one record offered in the first cycle out of it
    env.auto_repost = 0
    env.m_rate = [0.0, 0.0]
    env.h_rate = [0.0, 0.0]
    env.set_cfg(enable=0)
    await env.cycles(1)
    env.reset_accounting()
    env.h_hold = [None, None]
    env.m_limit[0] = 1
    env.m_rate[0] = 1.0
    await env.hard_reset(6)
    env.m_rate = [0.0, 0.0]
    env.m_limit = [None, None]
    assert env.status("state") == STOPPED
    await env.cycles(3)
    assert env.produced[0] == 1
    assert env.lost() == [1, 0, 0, 0], f"lost {env.lost()}"
    for name in ("cnt_records", "cnt_bursts", "cnt_completions", "head", "cnt_drop0"):
        assert env.status(name) == 0, f"{name} not cleared"
    assert int(dut.axi_awvalid.value) == 0 and int(dut.axi_wvalid.value) == 0
    # a fresh ring in other memory
    env.ring.base = 0x20000
    env.mem.ring_lo, env.mem.ring_hi = 0x20000, 0x20000 + 32 * env.ring.size
    env.set_cfg(ring_base=0x20000)
    env.ring.reset()
    await env.cycles(2)
    await enable(env, 8)
    env.auto_repost = 8
    env.m_rate = [0.3, 0.3]
    env.h_rate = [0.05, 0.05]
    await env.cycles(3000)
    await env.drain()
    env.check_identity()
    env.check_order(strict_gaps=False)


def irq_model(responses, irq_count, irq_time, end_cycle):
    """Interrupt pulses predicted from the write-back responses (cycle, descriptor flag).

    A pending count and a timer follow the rule of the specification: a cycle pulses when its pending count,
    with a response of that cycle counted in, is at or above IRQ_COUNT, or its response carries the flag, and
    the timer, which counts cycles with completions pending, pulses once it has reached IRQ_TIME. A pulse shows
    one cycle later and clears both. irq_count is a value, or a list of (first cycle, value) at each change.
    Returns (pulse cycle, reason, completions covered) for pulses up to end_cycle.
    """
    flags = {}
    for cycle, flag in responses:
        assert cycle not in flags, f"two write-back responses in cycle {cycle}"
        flags[cycle] = flag
    changes = irq_count if isinstance(irq_count, list) else [(0, irq_count)]
    pending = 0
    timer = 0
    pulses = []
    for cycle in range(min(flags, default=end_cycle), end_cycle):
        count = [value for first, value in changes if first <= cycle][-1]
        threshold = count if count else 1
        response = cycle in flags
        reason = None
        if response and flags[cycle]:
            reason = "flag"
        elif pending + int(response) >= threshold:
            reason = "count"
        elif pending and irq_time and timer >= irq_time:
            reason = "time"
        if reason:
            pulses.append((cycle + 1, reason, pending + int(response)))
            pending = 0
            timer = 0
        else:
            if pending:
                timer += 1
            if response:
                pending += 1
            assert pending < 255, f"cycle {cycle}: pending count {pending} without a pulse"
    return pulses


class FlaggedRing:
    """Posts descriptors one at a time and remembers each one's interrupt flag in ring order."""

    def __init__(self, env):
        self.env = env
        self.flags = []  # (descriptor address, flag) in ring order

    def post(self, flag=False, addr=None, length=None):
        ring = self.env.ring
        ring.reap()
        self.flags.append((ring.desc_addr(ring.tail), flag))
        ring.post(1, addr, length, irq=flag)

    def responses(self):
        """Write-back responses as (cycle, flag), checked against the posting order."""
        got = self.env.mem.wb_responses
        assert len(got) <= len(self.flags), f"{len(got)} write-backs for {len(self.flags)} descriptors"
        out = []
        for (cycle, addr), (want_addr, flag) in zip(got, self.flags):
            assert addr == want_addr, f"write-back to {addr:#x}, expected {want_addr:#x}"
            out.append((cycle, flag))
        return out


async def run_for(env, n):
    """Let n cycles pass while software keeps reposting."""
    end = env.cycle + n
    await env.wait_for(lambda: env.cycle >= end, n + 1, "run time")


async def lone_record(env, src=0):
    env.m_limit[src] = env.produced[src] + 1
    env.m_rate[src] = 1.0
    await env.cycles(2)
    env.m_rate[src] = 0.0
    env.m_limit[src] = None


def check_irq(env, flagged, irq_count, irq_time):
    """Every evt_done pulse so far against the model; returns the model's pulses."""
    end = env.cycle
    want = irq_model(flagged.responses(), irq_count, irq_time, end)
    got = [cycle for cycle in env.irq_cycles if cycle <= end]
    assert got == [cycle for cycle, _, _ in want], \
        f"interrupt pulses at {got}, expected {[(c, r) for c, r, _ in want]}"
    return want


@cocotb.test()
async def test_irq_time(dut):
    """IRQ_TIME moderation: lone and grouped completions by time, a run of completions by count."""
    irq_count, irq_time = 6, 150
    env = await start(dut, 11, ring_log2=5)
    env.mem.wlat = env.mem.rlat = 20
    env.set_cfg(flush_time=8, buf_timeout=60, irq_count=irq_count, irq_time=irq_time)
    flagged = FlaggedRing(env)
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")

    # lone completions, far apart: each pulses IRQ_TIME + 2 cycles after its response
    for _ in range(3):
        flagged.post()
        await lone_record(env)
        await env.cycles(500)
    responses = flagged.responses()
    assert len(responses) == 3
    for (cycle, _), pulse in zip(responses, env.irq_cycles):
        assert pulse == cycle + irq_time + 2, f"response {cycle}, pulse {pulse}"
    check_irq(env, flagged, irq_count, irq_time)

    # completions closer than IRQ_TIME share a pulse timed from the first of them
    for _ in range(3):
        flagged.post()
        await lone_record(env)
        await env.cycles(90)
    await env.cycles(500)
    check_irq(env, flagged, irq_count, irq_time)

    # a run of bad descriptors completes quickly and pulses by count
    base = 0x800000
    for n in range(8):
        flagged.post(addr=base + n * 0x1000, length=2048)
    await env.cycles(600)
    assert env.status("cnt_bad_desc") == 8

    # traffic into full and timed-out buffers, with some flagged descriptors
    for n in range(20):
        flagged.post(flag=(env.rng.random() < 0.25))
    env.m_rate = [0.25, 0.25]
    env.h_rate = [0.02, 0.02]
    await env.cycles(3000)
    await env.drain()
    await env.cycles(irq_time + 100)
    want = check_irq(env, flagged, irq_count, irq_time)
    reasons = [(reason, covered) for _, reason, covered in want]
    dut._log.info("interrupts: %d pulses for %d completions, %s", len(want),
                  len(flagged.responses()),
                  {r: sum(1 for x, _ in reasons if x == r) for r in ("time", "count", "flag")})
    assert ("time", 1) in reasons, "no pulse by time for a lone completion"
    assert any(r == "time" and c > 1 for r, c in reasons), "no pulse by time for grouped completions"
    assert any(r == "count" for r, _ in reasons), "no pulse by count"
    assert env.status("cnt_completions") == len(flagged.responses())
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_desc_irq_flag(dut):
    """The descriptor's interrupt bit pulses at once and restarts the count; IRQ_TIME 0 never pulses."""
    irq_count = 4
    env = await start(dut, 12, ring_log2=4)
    env.mem.wlat = env.mem.rlat = 30
    env.mem.aw_p = env.mem.w_p = 0.8
    env.set_cfg(flush_time=16, buf_timeout=80, irq_count=irq_count, irq_time=0)
    flagged = FlaggedRing(env)
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")

    # three completions below the count stay pending with the timer off
    for _ in range(3):
        flagged.post()
        await lone_record(env, 1)
        await env.cycles(300)
    await env.cycles(2000)
    assert len(flagged.responses()) == 3
    assert env.irq_cycles == [], f"pulses {env.irq_cycles} with the count not reached"

    # a flagged buffer pulses one cycle after its write-back response and clears the count
    flagged.post(flag=True)
    await lone_record(env, 0)
    await env.cycles(300)
    responses = flagged.responses()
    assert len(responses) == 4
    assert env.irq_cycles == [responses[3][0] + 1], f"pulses {env.irq_cycles}, response {responses[3]}"

    # the count starts again: three completions pend, the fourth pulses
    for n in range(4):
        flagged.post()
        await lone_record(env, n % 2)
        await env.cycles(300)
        assert len(env.irq_cycles) == (1 if n < 3 else 2), f"pulses {env.irq_cycles} after {n + 1}"
    responses = flagged.responses()
    assert env.irq_cycles[1] == responses[7][0] + 1

    # flagged and unflagged bad descriptors, then traffic with random flags
    flagged.post(addr=0x900000, length=1024)
    flagged.post(flag=True, addr=0x901000, length=1024)
    flagged.post(addr=0x902080, length=4096)
    await env.cycles(400)
    for n in range(12):
        flagged.post(flag=(env.rng.random() < 0.3))
    env.m_rate = [0.2, 0.2]
    await env.cycles(3000)
    await env.drain()
    await env.cycles(200)
    want = check_irq(env, flagged, irq_count, 0)
    assert all(reason != "time" for _, reason, _ in want)
    assert sum(1 for _, reason, _ in want if reason == "flag") >= 3
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_min_latency(dut):
    """Responses one cycle after the last W beat and after every descriptor read, with random ready."""
    env = await start(dut, 13, ring_log2=4)
    env.mem.wlat = env.mem.rlat = 1
    env.mem.aw_p = env.mem.w_p = 0.7
    env.mem.b_p = 0.8
    env.set_cfg(flush_time=12, buf_timeout=200, irq_count=2, irq_time=50)
    await enable(env, 8)
    env.auto_repost = 8
    env.m_rate = [0.25, 0.25]
    env.h_rate = [0.05, 0.05]
    await run_for(env, 2000)
    env.mem.b_p = 1.0
    env.mem.aw_p = env.mem.w_p = 1.0
    await run_for(env, 2000)
    await env.drain()
    assert env.status("cnt_drop0") == 0 and env.status("cnt_drop1") == 0
    env.check_identity()
    env.check_order(strict_gaps=True)


@cocotb.test()
async def test_short_reset_drop_times(dut):
    """A one-cycle reset while the bus runs and records drop, a record in the first cycle after it, then drops
    as soon as the queues fill again.

    The harness bus restarts from zero with the reset, as at the top level. Every loss record made after the
    reset must carry drop times from after it, never the time from before it.
    """
    env = await start(dut, 15, ring_log2=3)
    env.mem.wlat = env.mem.rlat = 30
    env.set_cfg(flush_time=32, buf_timeout=400)
    await enable(env, 2)
    env.m_rate = [0.6, 0.6]
    await env.cycles(3000)
    assert env.status("cnt_drop0") > 0 and env.status("cnt_drop1") > 0, "no drops before the reset"
    before_ns = int(dut.cycle_ns_r.value)
    # One reset cycle with a record offered right after it, then the ring runs with no buffer at once
    env.m_rate = [0.0, 0.0]
    env.reset_accounting()
    env.m_limit[0] = 1
    env.m_rate[0] = 1.0
    env.ring.base = 0x20000
    env.mem.ring_lo, env.mem.ring_hi = 0x20000, 0x20000 + 32 * env.ring.size
    env.set_cfg(ring_base=0x20000, enable=0)
    env.ring.reset()
    await env.hard_reset(1)
    reset_cycle = env.cycle
    await env.cycles(3)
    assert env.produced[0] == 1 and env.lost() == [1, 0, 0, 0], f"lost {env.lost()}"
    env.m_limit = [None, None]
    env.set_cfg(enable=1)
    env.m_rate = [1.0, 1.0]
    await env.wait_for(lambda: env.status("cnt_drop0") > 0 and env.status("cnt_drop1") > 0, 500,
                       "drops after the reset")
    await env.cycles(20)
    env.m_rate = [0.0, 0.0]
    await env.cycles(50)
    env.auto_repost = 8
    await env.drain()
    end_ns = 3 * (env.cycle - reset_cycle)
    assert end_ns < before_ns, "the test ran too short to tell the times apart"
    losses = [loss for s in range(2) for loss in env.loss_seen[s]]
    assert len(losses) >= 2, f"loss records after the reset {losses}"
    for _, count, first, last in losses:
        assert last <= end_ns, (
            f"loss record of {count} with drop times {first}..{last} ns, bus after the reset ran to {end_ns} ns, "
            f"before it {before_ns} ns")
    # Records offered before the ring runs again are counted lost, so gaps are only bounded here
    env.check_identity()
    env.check_order(strict_gaps=False)


@cocotb.test()
async def test_4gb_line(dut):
    """Buffers across a 4 GB line of the address: the bursts after the line go above it."""
    env = await start(dut, 16, ring_log2=3)
    env.mem.wlat = env.mem.rlat = 20
    env.set_cfg(flush_time=32, buf_timeout=400)
    lines = [(0xFFFF_F000, 8192), (0x3_FFFF_FF00, 4096)]
    for addr, length in lines:
        env.ring.post(1, addr=addr, length=length)
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")
    env.m_limit = [170, 170]
    env.m_rate = [0.4, 0.4]
    await env.wait_for(lambda: env.produced[:2] == env.m_limit, 2000, "records offered")
    await env.drain()
    env.ring.reap()
    done = [(count, status) for _, count, status in completions(env)]
    assert done == [(8192, ST_DONE), (2688, ST_DONE | ST_TIMEOUT)], f"completions {completions(env)}"
    for addr, length in lines:
        line = ((addr >> 32) + 1) << 32
        assert (line // 32) in env.mem.mem, f"nothing written at {line:#x}"
        assert ((line - (1 << 32)) // 32) not in env.mem.mem, f"a write wrapped below {line:#x}"
    env.check_identity()
    env.check_order(strict_gaps=True)


async def watch(env, names, log):
    """Each cycle's value of the named harness signals, sampled where the memory model samples."""
    while True:
        await FallingEdge(env.dut.i_clk)
        await ReadOnly()
        log[env.cycle] = {name: int(getattr(env.dut, name).value) for name in names}


@cocotb.test()
async def test_irq_count_lowered(dut):
    """IRQ_COUNT lowered to the pending count or below pulses one cycle after the unit sees it, with IRQ_TIME off
    and no further completion. At 255 the 255th completion pulses, so the pending count never saturates. RING_HEAD
    moves on in the cycle after each write-back response."""
    env = await start(dut, 14, ring_log2=4)
    env.mem.wlat = env.mem.rlat = 12
    env.set_cfg(flush_time=8, buf_timeout=40, irq_count=8, irq_time=0)
    flagged = FlaggedRing(env)
    log = {}
    cocotb.start_soon(watch(env, ("sts_head",), log))
    env.set_cfg(enable=1)
    await env.wait_for(lambda: env.status("state") == RUNNING, 100, "running state")

    # five completions pend below a count of 8, and lowering the count to five pulses at once
    for n in range(5):
        flagged.post()
        await lone_record(env, n % 2)
        await env.cycles(200)
    assert len(flagged.responses()) == 5 and env.irq_cycles == [], f"pulses {env.irq_cycles}"
    env.set_cfg(irq_count=5)
    await env.cycles(10)
    changed = env.irq_count_log[-1][0]
    assert env.irq_cycles == [changed + 1], f"pulses {env.irq_cycles}, IRQ_COUNT 5 from cycle {changed}"

    # two pend below a count of 4, and a count of 0, which acts as 1, pulses at once
    env.set_cfg(irq_count=4)
    for n in range(2):
        flagged.post()
        await lone_record(env, n % 2)
        await env.cycles(200)
    assert len(flagged.responses()) == 7 and len(env.irq_cycles) == 1, f"pulses {env.irq_cycles}"
    env.set_cfg(irq_count=0)
    await env.cycles(10)
    changed = env.irq_count_log[-1][0]
    assert env.irq_cycles[1:] == [changed + 1], f"pulses {env.irq_cycles}, IRQ_COUNT 0 from cycle {changed}"

    # at a count of 255, 254 bad descriptors pend and the 255th pulses
    env.set_cfg(irq_count=255)
    await env.cycles(4)
    done = len(flagged.responses())
    posted = 0
    while posted < 255:
        env.ring.reap()
        for _ in range(min(env.ring.free_slots(), 255 - posted)):
            flagged.post(addr=0x800000 + posted * 0x1000, length=2048)
            posted += 1
        await env.wait_for(lambda: len(flagged.responses()) == done + posted, 3000, "bad descriptor write-backs")
        await env.cycles(2)
        assert len(env.irq_cycles) == (2 if posted < 255 else 3), f"{len(env.irq_cycles)} pulses after {posted}"
    last = flagged.responses()[-1][0]
    assert env.irq_cycles[2] == last + 1, f"pulse {env.irq_cycles[2]}, last response {last}"
    check_irq(env, flagged, env.irq_count_log, 0)

    # RING_HEAD moves in exactly the cycles after the write-back responses
    moves = [cycle for cycle in sorted(log) if cycle - 1 in log
             and log[cycle]["sts_head"] != log[cycle - 1]["sts_head"]]
    responses = [cycle for cycle, _ in env.mem.wb_responses]
    assert moves == [cycle + 1 for cycle in responses], f"head moves {moves[:8]}, responses {responses[:8]}"
    for cycle in responses:
        assert log[cycle + 1]["sts_head"] == (log[cycle]["sts_head"] + 1) % 16, f"head at {cycle + 1}"
    env.ring.reap()
    assert env.status("cnt_completions") == len(responses) == 262


@cocotb.test()
async def test_error_stop_latency(dut):
    """A data burst answered with an error, and in a second run a failed descriptor read: the state is ERROR two
    cycles after the response, and no data burst or descriptor read is first presented after that cycle."""
    env = await start(dut, 15, ring_log2=5)
    env.mem.wlat = env.mem.rlat = 40
    env.set_cfg(flush_time=8, buf_timeout=3000)
    names = ("sts_state", "axi_awvalid", "axi_awready", "axi_awaddr", "axi_arvalid", "axi_arready",
             "axi_bvalid", "axi_bready", "axi_bresp", "axi_rvalid", "axi_rresp")
    ring_lo, ring_hi = 0x10000, 0x10000 + 32 * 32

    async def run_to_error(what):
        log = {}
        task = cocotb.start_soon(watch(env, names, log))
        env.m_rate = [0.3, 0.3]
        await env.wait_for(lambda: env.status("state") == ERROR, 20000, "error state")
        await env.cycles(60)
        task.cancel()
        cycles = sorted(log)
        errors = [c for c in cycles if log[c]["sts_state"] == RUNNING and (
            (log[c]["axi_bvalid"] and log[c]["axi_bready"] and log[c]["axi_bresp"])
            or (log[c]["axi_rvalid"] and log[c]["axi_rresp"]))]
        assert errors, f"{what}: no error response while running"
        first = errors[0]
        states = [log[first + k]["sts_state"] for k in range(4)]
        assert states == [RUNNING, RUNNING, ERROR, ERROR], f"{what}: response in {first}, states {states}"
        new = {"aw": [], "ar": []}
        for c in cycles[1:]:
            for channel in ("aw", "ar"):
                now, before = log[c], log[c - 1]
                held = before[f"axi_{channel}valid"] and not before[f"axi_{channel}ready"]
                if now[f"axi_{channel}valid"] and not held:
                    new[channel].append(c)
        late_data = [c for c in new["aw"] if c > first + 2 and not ring_lo <= log[c]["axi_awaddr"] < ring_hi]
        late_reads = [c for c in new["ar"] if c > first + 2]
        assert not late_data and not late_reads, \
            f"{what}: response in {first}, new data bursts in {late_data}, descriptor reads in {late_reads}"
        issued = [c for c in new["aw"] + new["ar"] if first - 40 <= c <= first + 2]
        dut._log.info("%s: response in cycle %d, new AW or AR in the 40 cycles before and up to %d: %s", what,
                      first, first + 2, issued)
        env.auto_repost = 0
        await env.quiesce(400)
        env.ring.reap()
        env.set_cfg(enable=0)
        await ring_reset_and_wait(env)
        env.ring.reset()
        await env.quiesce()

    env.mem.w_resp = lambda kind, addr, index: RESP_SLVERR if kind == "data" and index == 40 else RESP_OKAY
    await enable(env, 24)
    env.auto_repost = 24
    await run_to_error("write error")
    env.mem.w_resp = None
    failed_read = env.mem.ar_index + 12
    env.mem.r_resp = lambda addr, index: RESP_SLVERR if index == failed_read else RESP_OKAY
    await enable(env, 24)
    env.auto_repost = 24
    await run_to_error("read error")
    env.check_identity()
    env.check_order(strict_gaps=False)
