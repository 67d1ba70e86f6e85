"""Real line skew at line rate: line B of feed 0 trails line A by 40 us, inside the 4,096-sequence window, and then by
50 us, beyond it. Every record is compared with the matcher model, and the matcher's counters with the model's."""

import cocotb
from rec_env import NS_PER_CYCLE, RecBench, conclude

from lh_model import records as r
from lh_model.matcher import LINE_A, LINE_B, WINDOW

SEED = 51
LANES = range(16)
FEED = 0
COUNTERS = ("lookups", "installs", "pairs", "late", "dup", "aged_seq", "aged")


async def skewed_run(dut, seed, skew_ns, frames, base):
    bench = RecBench(dut, seed)
    await bench.start(40 * frames * 120 + 200_000)
    await bench.setup_ring(log2=6, buf_timeout=1500)
    bench.line_rate()
    skew_cycles = skew_ns // NS_PER_CYCLE
    seqs = [(base + k) % (1 << 32) for k in range(32 * frames)]
    a_frames = [bench.send(FEED, LINE_A, seqs[32 * k : 32 * k + 32], lanes=LANES)[0] for k in range(frames)]
    while a_frames[0].first_cycle is None:
        await bench.wait_cycles(1)
    await bench.wait_cycles(skew_cycles - (bench.cycle() - a_frames[0].first_cycle))
    b_frames = [bench.send(FEED, LINE_B, seqs[32 * k : 32 * k + 32], lanes=LANES)[0] for k in range(frames)]
    await bench.wait_traffic(limit=400_000)
    # the skew each frame actually had on the wire
    skews = [(b.first_cycle - a.first_cycle) * NS_PER_CYCLE for a, b in zip(a_frames, b_frames)]
    out, counts = await conclude(bench)
    expected, _, msgs = out[FEED]
    _, model, _ = bench.run_model(FEED, msgs)
    seen = {}
    for name in COUNTERS:
        seen[name] = await bench.read(bench.match_reg(FEED, f"CNT_{name.upper()}"))
        if seen[name] != model.counts[name]:
            bench.problem(f"matcher {FEED} CNT_{name.upper()} reads {seen[name]}, model {model.counts[name]}")
    kinds = {}
    for exp in expected:
        key = "pair" if exp.rtype == r.REC_PAIR else f"solo {exp.reasons}"
        kinds[key] = kinds.get(key, 0) + 1
    delivered_late = sum(1 for rec in bench.delivered(FEED)
                         if rec.rtype == r.REC_SOLO and rec["hdr"]["reason"] == r.REASON_LATE)
    line = (f"skew {skew_ns} ns: {len(msgs)} messages, wire skew {min(skews)} to {max(skews)} ns, model records "
            f"{kinds}, model counts {model.counts}, registers {seen}, late records read back {delivered_late}")
    dut._log.info(line)
    print(line)
    if min(skews) < skew_ns or max(skews) > skew_ns + 400:
        bench.problem(f"test set-up: wire skew {min(skews)} to {max(skews)} ns, wanted {skew_ns} ns")
    if delivered_late != model.counts["late"]:
        bench.problem(f"{delivered_late} late records read back, model {model.counts['late']}")
    if any(counts["drop"]) or any(counts["lost"]):
        bench.problem(f"records dropped {counts['drop']} or lost {counts['lost']}")
    return bench, model, msgs


@cocotb.test()
async def test_skew_40us_pairs(dut):
    """B 40 us behind A, about 3,800 sequences: every message pairs."""
    bench, model, msgs = await skewed_run(dut, SEED, 40_000, 180, 0x0200_0000)
    if model.counts["pairs"] * 2 != len(msgs) or model.counts["late"]:
        bench.problem(f"not every message paired: model counts {model.counts}")
    bench.finish()


@cocotb.test()
async def test_skew_50us_late(dut):
    """B 50 us behind A, about 4,700 sequences: the B copies behind the window are late one-sided records, the A
    copies they missed are evicted by A's own later sequences, and the last window's worth pairs once A stops."""
    bench, model, msgs = await skewed_run(dut, SEED + 1, 50_000, 200, 0xFFFF_F000)
    per_line = len(msgs) // 2
    if not 0 < model.counts["late"] < per_line or model.counts["pairs"] > WINDOW:
        bench.problem(f"test set-up: model counts {model.counts} for {per_line} messages per line")
    if model.counts["late"] + model.counts["pairs"] != per_line:
        bench.problem(f"late {model.counts['late']} + pairs {model.counts['pairs']} != {per_line} B copies")
    bench.finish()
