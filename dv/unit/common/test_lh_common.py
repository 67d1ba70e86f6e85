"""Tests of the common RTL against Python integer arithmetic and plain software models."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NS_PER_SEC = 1_000_000_000
SUBNS_PER_NS = 1 << 16
IVAL_PER_SEC = NS_PER_SEC * SUBNS_PER_NS
SEC_MASK = (1 << 48) - 1
MASK64 = (1 << 64) - 1


def value(signal):
    """Integer value of a signal; fails the test on X or Z."""
    return int(signal.value)


def pack_ts(sec, ns, subns):
    return (sec << 48) | (ns << 16) | subns


def unpack_ts(word):
    return (word >> 48) & SEC_MASK, (word >> 16) & 0xFFFF_FFFF, word & 0xFFFF


def to_signed64(word):
    return word - (1 << 64) if word & (1 << 63) else word


def model_ts_add(sec, ns, subns, ival):
    """Expected (err, (sec, ns, subns)) of timestamp plus interval."""
    if not -IVAL_PER_SEC < ival < IVAL_PER_SEC or ns >= NS_PER_SEC:
        return True, None
    total = (sec * NS_PER_SEC + ns) * SUBNS_PER_NS + subns + ival
    if total < 0:
        return True, None
    out_sec, rest = divmod(total, IVAL_PER_SEC)
    out_ns, out_subns = divmod(rest, SUBNS_PER_NS)
    return False, (out_sec & SEC_MASK, out_ns, out_subns)


def model_ts_sub(a, b):
    """Expected (err, interval) of a minus b."""
    (a_sec, a_ns, a_subns), (b_sec, b_ns, b_subns) = a, b
    if abs(a_sec - b_sec) > 1 or a_ns >= NS_PER_SEC or b_ns >= NS_PER_SEC:
        return True, None
    a_total = (a_sec * NS_PER_SEC + a_ns) * SUBNS_PER_NS + a_subns
    b_total = (b_sec * NS_PER_SEC + b_ns) * SUBNS_PER_NS + b_subns
    return False, a_total - b_total


async def start(dut, idle):
    """Idle the inputs and hold reset for a few cycles."""
    for name, level in idle.items():
        getattr(dut, name).value = level
    dut.i_rst_n.value = 0
    for _ in range(5):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


ADD_IDLE = {"add_valid": 0, "add_ts": 0, "add_ival": 0}
SUB_IDLE = {"sub_valid": 0, "sub_a": 0, "sub_b": 0}


def random_ts(rng):
    sec = rng.choice([0, 1, 2, SEC_MASK, SEC_MASK - 1, rng.getrandbits(48), rng.getrandbits(8)])
    ns = rng.choice([0, 1, NS_PER_SEC - 1, NS_PER_SEC - 2, rng.randrange(NS_PER_SEC)])
    subns = rng.choice([0, 1, 0xFFFF, rng.getrandbits(16)])
    return sec, ns, subns


def random_ival(rng):
    near = [0, 1, -1, IVAL_PER_SEC - 1, -(IVAL_PER_SEC - 1), IVAL_PER_SEC, -IVAL_PER_SEC,
            IVAL_PER_SEC + 1, -(IVAL_PER_SEC + 1), (1 << 63) - 1, -(1 << 63), 1 << 48, -(1 << 48)]
    pick = rng.random()
    if pick < 0.3:
        return rng.choice(near)
    if pick < 0.9:
        return rng.randrange(-(IVAL_PER_SEC - 1), IVAL_PER_SEC)
    return rng.randrange(-(1 << 63), 1 << 63)


def add_corner_cases():
    """Rollover both ways, zero, just below one second, and out of range."""
    top = NS_PER_SEC - 1
    return [
        ((5, top, 0xFFFF), 1),
        ((5, top, 0xFFFF), 0),
        ((5, 0, 0), -1),
        ((5, 0, 0), 0),
        ((0, 0, 0), 0),
        ((0, 0, 0), -1),
        ((0, 0, 1), -1),
        ((1, 0, 0), -1),
        ((0, top, 0xFFFF), IVAL_PER_SEC - 1),
        ((0, 0, 0), IVAL_PER_SEC - 1),
        ((0, 0, 0), IVAL_PER_SEC),
        ((9, 0, 0), -IVAL_PER_SEC),
        ((9, 0, 0), -(IVAL_PER_SEC - 1)),
        ((9, 500_000_000, 0), 500_000_000 * SUBNS_PER_NS),
        ((9, 500_000_000, 0), -500_000_000 * SUBNS_PER_NS),
        ((9, 500_000_000, 0), -500_000_000 * SUBNS_PER_NS - 1),
        ((SEC_MASK, top, 0xFFFF), 1),
        ((3, NS_PER_SEC, 0), 0),
        ((3, 0xFFFF_FFFF, 0), 0),
        ((3, 7, 7), (1 << 63) - 1),
        ((3, 7, 7), -(1 << 63)),
    ]


def sub_corner_cases():
    top = NS_PER_SEC - 1
    return [
        ((5, 0, 0), (5, 0, 0)),
        ((5, 0, 0), (4, top, 0xFFFF)),
        ((4, top, 0xFFFF), (5, 0, 0)),
        ((6, top, 0xFFFF), (5, 0, 0)),
        ((5, 0, 0), (6, top, 0xFFFF)),
        ((7, 0, 0), (5, top, 0xFFFF)),
        ((5, top, 0xFFFF), (7, 0, 0)),
        ((0, 0, 0), (SEC_MASK, 0, 0)),
        ((SEC_MASK, 0, 0), (0, 0, 0)),
        ((SEC_MASK, 3, 0), (SEC_MASK - 1, 2, 0)),
        ((0, 0, 0), (1, 0, 0)),
        ((5, NS_PER_SEC, 0), (5, 0, 0)),
        ((5, 0, 0), (5, NS_PER_SEC, 0)),
    ]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ts_add(dut):
    """Timestamp plus interval, corner cases then random, one per cycle with gaps."""
    rng = random.Random(0xADD)
    await start(dut, {**ADD_IDLE, **SUB_IDLE})
    stimulus = [(ts, ival) for ts, ival in add_corner_cases()]
    stimulus += [(random_ts(rng), random_ival(rng)) for _ in range(3000)]
    expected = {}
    checked = errors_seen = 0
    cycle = 0
    index = 0
    while index < len(stimulus) or expected:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        want = expected.pop(cycle, None)
        assert value(dut.add_out_valid) == (want is not None), f"valid at cycle {cycle}"
        if want is not None:
            err, result = want
            assert value(dut.add_out_err) == int(err), f"err at cycle {cycle}, case {want}"
            if not err:
                assert unpack_ts(value(dut.add_out_ts)) == result, f"sum at cycle {cycle}"
            checked += 1
            errors_seen += err
        await FallingEdge(dut.i_clk)
        if index < len(stimulus) and rng.random() < 0.8:
            ts, ival = stimulus[index]
            index += 1
            dut.add_valid.value = 1
            dut.add_ts.value = pack_ts(*ts)
            dut.add_ival.value = ival & MASK64
            expected[cycle + 2] = model_ts_add(*ts, ival)
        else:
            dut.add_valid.value = 0
            dut.add_ival.value = rng.getrandbits(64)
        cycle += 1
    assert checked == len(stimulus)
    assert 0 < errors_seen < checked


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ts_sub(dut):
    """Timestamp difference, corner cases then random near and far pairs."""
    rng = random.Random(0x5B)
    await start(dut, {**ADD_IDLE, **SUB_IDLE})
    stimulus = sub_corner_cases()
    for _ in range(3000):
        a = random_ts(rng)
        if rng.random() < 0.8:
            b_sec = (a[0] + rng.choice([-1, 0, 0, 1])) & SEC_MASK
            b = (b_sec, rng.randrange(NS_PER_SEC), rng.getrandbits(16))
        else:
            b = random_ts(rng)
        stimulus.append((a, b))
    expected = {}
    checked = errors_seen = 0
    cycle = 0
    index = 0
    while index < len(stimulus) or expected:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        want = expected.pop(cycle, None)
        assert value(dut.sub_out_valid) == (want is not None), f"valid at cycle {cycle}"
        if want is not None:
            err, result = want
            assert value(dut.sub_out_err) == int(err), f"err at cycle {cycle}, case {want}"
            if not err:
                assert to_signed64(value(dut.sub_out_ival)) == result, f"difference at cycle {cycle}"
            checked += 1
            errors_seen += err
        await FallingEdge(dut.i_clk)
        if index < len(stimulus) and rng.random() < 0.8:
            a, b = stimulus[index]
            index += 1
            dut.sub_valid.value = 1
            dut.sub_a.value = pack_ts(*a)
            dut.sub_b.value = pack_ts(*b)
            expected[cycle + 2] = model_ts_sub(a, b)
        else:
            dut.sub_valid.value = 0
        cycle += 1
    assert checked == len(stimulus)
    assert 0 < errors_seen < checked


FIFOS = {"fifo": (16, 5), "fifo4": (8, 4), "fifo_late": (16, 5), "fifo4_late": (8, 4)}
FIFO_IDLE = {f"{name}_{port}": 0 for name in FIFOS for port in ("in_valid", "in_data", "out_ready")}


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fifo(dut):
    """FIFO of depth 5 under random valid and ready, with full, empty and a reset in mid-traffic."""
    await exercise_fifo(dut, "fifo", 0xF1F0)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fifo_depth4(dut):
    """FIFO of a power-of-two depth under the same traffic."""
    await exercise_fifo(dut, "fifo4", 0xF1F4)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fifo_late_push(dut):
    """FIFO of depth 5 with the late-push write style, under the same traffic."""
    await exercise_fifo(dut, "fifo_late", 0xF1F5)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fifo_late_push_depth4(dut):
    """Late-push FIFO of a power-of-two depth under the same traffic."""
    await exercise_fifo(dut, "fifo4_late", 0xF1F6)


async def exercise_fifo(dut, name, seed):
    width, depth = FIFOS[name]
    rng = random.Random(seed)
    in_valid, in_ready, in_data = (getattr(dut, f"{name}_in_{port}") for port in ("valid", "ready", "data"))
    out_valid, out_ready, out_data = (getattr(dut, f"{name}_out_{port}") for port in ("valid", "ready", "data"))
    count = getattr(dut, f"{name}_count")
    await start(dut, FIFO_IDLE)
    model = deque()
    pushed = popped = full_cycles = 0
    # Phases of producer and consumer pressure: balanced, fill, drain
    phases = [(0.5, 0.5), (0.9, 0.2), (0.2, 0.9), (1.0, 1.0), (0.7, 0.7)] * 8
    reset_at = len(phases) // 2
    for phase, (push_rate, pop_rate) in enumerate(phases):
        if phase == reset_at:
            # Reset in mid-traffic: pushes offered during reset are not taken
            dut.i_rst_n.value = 0
            in_valid.value = 1
            out_ready.value = 1
            for _ in range(3):
                await RisingEdge(dut.i_clk)
                await ReadOnly()
                assert value(count) == 0
                assert value(out_valid) == 0
                await FallingEdge(dut.i_clk)
            model.clear()
            dut.i_rst_n.value = 1
        for _ in range(300):
            valid = rng.random() < push_rate
            ready = rng.random() < pop_rate
            data = rng.getrandbits(width)
            in_valid.value = int(valid)
            in_data.value = data
            out_ready.value = int(ready)
            await ReadOnly()
            assert value(count) == len(model)
            assert value(out_valid) == int(bool(model))
            assert value(in_ready) == int(len(model) < depth)
            if model:
                assert value(out_data) == model[0]
            full_cycles += len(model) == depth
            pop = ready and model
            push = valid and len(model) < depth
            await RisingEdge(dut.i_clk)
            if pop:
                model.popleft()
                popped += 1
            if push:
                model.append(data)
                pushed += 1
            await FallingEdge(dut.i_clk)
    assert full_cycles > 50 and popped > 1000


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_fifo_reset_first_cycle(dut):
    """After reset the FIFO is empty, and a push in the first cycle out of reset is taken."""
    await reset_first_cycle(dut, "fifo")


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_fifo_late_push_reset_first_cycle(dut):
    """The same for the late-push write style."""
    await reset_first_cycle(dut, "fifo_late")


async def reset_first_cycle(dut, name):
    in_valid, in_ready, in_data = (getattr(dut, f"{name}_in_{port}") for port in ("valid", "ready", "data"))
    out_valid, out_ready, out_data = (getattr(dut, f"{name}_out_{port}") for port in ("valid", "ready", "data"))
    count = getattr(dut, f"{name}_count")
    await start(dut, FIFO_IDLE)
    in_valid.value = 1
    out_ready.value = 0
    for data in range(4):
        in_data.value = data
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    in_data.value = 0x1234
    await ReadOnly()
    assert value(count) == 0
    assert value(out_valid) == 0
    assert value(in_ready) == 1
    await FallingEdge(dut.i_clk)
    in_valid.value = 0
    in_data.value = 0x5678
    await ReadOnly()
    assert value(count) == 1
    assert value(out_data) == 0x1234
    await FallingEdge(dut.i_clk)
    await ReadOnly()
    assert value(count) == 1
    assert value(out_data) == 0x1234


RAMS = {
    "ram_odd_flop": (24, 40),
    "ram_odd": (100, 320),
    "ram_flop": (40, 64),
    "ram_32": (200, 32),
    "ram_64": (110, 64),
    "ram_deep": (128, 4096),
}


def ram_idle():
    idle = {}
    for name in RAMS:
        idle.update({f"{name}_wr_en": 0, f"{name}_rd_en": 0, f"{name}_wr_addr": 0,
                     f"{name}_rd_addr": 0, f"{name}_wr_data": 0})
    return idle


async def exercise_ram(dut, name, seed, cycles):
    """Fill, then random reads and writes with same-address collisions and idle read cycles."""
    width, depth = RAMS[name]
    rng = random.Random(seed)
    wr_en, wr_addr, wr_data = (getattr(dut, f"{name}_{port}") for port in ("wr_en", "wr_addr", "wr_data"))
    rd_en, rd_addr, rd_data = (getattr(dut, f"{name}_{port}") for port in ("rd_en", "rd_addr", "rd_data"))
    await start(dut, ram_idle())
    model = {}
    for address in range(depth):
        word = rng.getrandbits(width)
        wr_en.value = 1
        wr_addr.value = address
        wr_data.value = word
        model[address] = word
        await FallingEdge(dut.i_clk)
    wr_en.value = 0
    # Addresses on tile edges and a small hot set, so reads meet recent writes
    edges = sorted({a for base in range(0, depth, 32) for a in (base, base + 31) if a < depth})
    hot = [rng.randrange(depth) for _ in range(6)]
    held = None
    collisions = checked = 0
    for _ in range(cycles):
        do_write = rng.random() < 0.6
        do_read = rng.random() < 0.7
        pick = rng.random()
        read_address = rng.choice(hot) if pick < 0.5 else rng.choice(edges) if pick < 0.7 else rng.randrange(depth)
        write_address = read_address if rng.random() < 0.3 else rng.choice(hot + [rng.randrange(depth)])
        word = rng.getrandbits(width)
        wr_en.value = int(do_write)
        wr_addr.value = write_address
        wr_data.value = word
        rd_en.value = int(do_read)
        rd_addr.value = read_address
        if do_read:
            # The read sees the word from before this cycle's write
            held = model[read_address]
            collisions += do_write and write_address == read_address
        if do_write:
            model[write_address] = word
        await FallingEdge(dut.i_clk)
        if held is not None:
            assert value(rd_data) == held, f"{name} read of {read_address:#x}"
            checked += 1
    wr_en.value = 0
    rd_en.value = 0
    assert collisions > 20 and checked > cycles // 2


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_flops_odd_depth(dut):
    """RAM built from flops with a depth that is not a power of two."""
    await exercise_ram(dut, "ram_odd_flop", 15, 3000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_odd_rows(dut):
    """RAM tiled from 64x64 macros in five rows, a count that is not a power of two."""
    await exercise_ram(dut, "ram_odd", 16, 3000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_flops(dut):
    """RAM built from flops: read-old-data on collision, output held between reads."""
    await exercise_ram(dut, "ram_flop", 11, 3000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_32x46_tiles(dut):
    """RAM tiled from 32x46 macros, five columns with a padded last one."""
    await exercise_ram(dut, "ram_32", 12, 3000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_64x64_tiles(dut):
    """RAM tiled from 64x64 macros, two columns."""
    await exercise_ram(dut, "ram_64", 13, 3000)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_ram_deep_tiles(dut):
    """RAM of the pairing table's shape tiled from 64x64 macros, 64 rows of two columns."""
    await exercise_ram(dut, "ram_deep", 14, 6000)


ARB_N = 4


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_rr_arb(dut):
    """Round-robin grant against a pointer model, with and without accept."""
    rng = random.Random(0xA4B)
    await start(dut, {"arb_req": 0, "arb_accept": 0})
    pointer = 0
    grants = [0] * ARB_N
    for step in range(3000):
        request = 0b1111 if step < 200 else rng.getrandbits(ARB_N)
        accept = rng.random() < 0.7
        dut.arb_req.value = request
        dut.arb_accept.value = int(accept)
        await ReadOnly()
        winner = None
        for offset in range(ARB_N):
            index = (pointer + offset) % ARB_N
            if request >> index & 1:
                winner = index
                break
        if winner is None:
            assert value(dut.arb_gnt) == 0
        else:
            assert value(dut.arb_gnt) == 1 << winner, f"step {step}"
            assert value(dut.arb_gnt_idx) == winner
            if accept:
                pointer = (winner + 1) % ARB_N
                grants[winner] += 1
        await FallingEdge(dut.i_clk)
    assert min(grants) > 300


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_sync2(dut):
    """Synchronizer: reset value, then the input two cycles late."""
    rng = random.Random(0x5C)
    await start(dut, {"sync_in": 0})
    dut.i_rst_n.value = 0
    dut.sync_in.value = 0b010
    await FallingEdge(dut.i_clk)
    assert value(dut.sync_out) == 0b101
    dut.i_rst_n.value = 1
    history = deque([0b101, 0b101], maxlen=2)
    for _ in range(500):
        level = rng.getrandbits(3)
        dut.sync_in.value = level
        await FallingEdge(dut.i_clk)
        history.append(level)
        assert value(dut.sync_out) == history[0]


@cocotb.test(timeout_time=1, timeout_unit="us")
async def test_ram_tiling(dut):
    """Each RAM shape is built the way its size calls for: flops, or a grid of the expected macro."""
    assert hasattr(dut.u_ram_flop, "g_flops")
    assert hasattr(dut.u_ram_odd_flop.g_flops, "g_read_mux")
    assert hasattr(dut.u_ram_odd.g_macros.g_rows, "g_out_mux")
    shapes = {"u_ram_odd": ("g_64x64", 5, 2), "u_ram_32": ("g_32x46", 1, 5), "u_ram_64": ("g_64x64", 1, 2), "u_ram_deep": ("g_64x64", 64, 2)}
    for name, (kind, rows, cols) in shapes.items():
        macros = getattr(dut, name).g_macros
        for row in range(rows):
            for col in range(cols):
                tile = macros.g_row[row].g_col[col]
                assert hasattr(tile, kind), f"{name} tile {row},{col} is not {kind}"
        assert len(macros.g_row) == rows and len(macros.g_row[0].g_col) == cols
