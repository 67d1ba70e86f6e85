"""Unit tests of the peer delay register group inside the register block, against the register model of csr_bench."""

import cocotb

from csr_bench import EXCHANGE_WORDS, PCNT_NAMES, PDELAY_LAST, exchange_words, unpack
from test_lh_csr import Checker, check_cfg, make_bench

SETTINGS = ("LH_PDELAY_DELAY_MECH", "LH_PDELAY_INTERVAL", "LH_PDELAY_TIMEOUT")
CFG_FIELD = {"LH_PDELAY_DELAY_MECH": "mech", "LH_PDELAY_INTERVAL": "log_interval", "LH_PDELAY_TIMEOUT": "timeout"}


def group_addresses(bench):
    return sorted(addr for addr in bench.model.regs if 0xC00 <= addr < 0xD00)


def random_exchange(rng, seq_id):
    last = unpack(PDELAY_LAST, rng.getrandbits(1 << 10))
    last["seq_id"] = seq_id
    return last


def new_status(bench, **pdelay):
    status = bench.random_status()
    status["pdelay"].update(pdelay)
    bench.set_status(status)
    return status


@cocotb.test()
async def test_pdelay_reset_values(dut):
    """After reset the settings and o_pdelay_cfg are zero and the exchange words read zero, whatever the live
    exchange holds, until PDELAY_LAST_SEQ is read."""
    bench = make_bench(dut)
    status = new_status(bench)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    for name in SETTINGS:
        assert h[name + "_RESET"] == 0
        assert bench.cfg["pdelay"][CFG_FIELD[name]] == 0, name
    assert status["pdelay"]["last"]["link"] != 0 or status["pdelay"]["last"]["responder"] != 0
    for addr in group_addresses(bench):
        if addr != h["LH_PDELAY_LAST_SEQ"]:
            await checker.check_read(addr)
    for name in EXCHANGE_WORDS:
        op = await bench.read(h[name])
        assert op.data == 0, f"{name} reads {op.data:#x} before any PDELAY_LAST_SEQ read"
    await checker.check_read(h["LH_PDELAY_LAST_SEQ"])
    for name in EXCHANGE_WORDS:
        await checker.check_read(h[name])
    assert any(checker.latch["PDELAY"][field] for field in ("link", "corr", "responder"))


@cocotb.test()
async def test_pdelay_settings(dut):
    """Writes to DELAY_MECH, PDELAY_INTERVAL and PDELAY_TIMEOUT, whole and with byte strobes, reach o_pdelay_cfg in
    the cycle BVALID rises and not before, and read back. Writes to the read-only words change nothing."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    rng = bench.rng
    values = [("LH_PDELAY_DELAY_MECH", 1), ("LH_PDELAY_DELAY_MECH", 0), ("LH_PDELAY_DELAY_MECH", 0xFFFF_FFFE),
              ("LH_PDELAY_DELAY_MECH", 0xFFFF_FFFF), ("LH_PDELAY_INTERVAL", (-16) & 0xFFFF_FFFF),
              ("LH_PDELAY_INTERVAL", 0x7F), ("LH_PDELAY_INTERVAL", 0x80), ("LH_PDELAY_INTERVAL", 0xFFFF_FF00),
              ("LH_PDELAY_TIMEOUT", 0xFFFF_FFFF), ("LH_PDELAY_TIMEOUT", 33_333), ("LH_PDELAY_TIMEOUT", 0)]
    values += [(rng.choice(SETTINGS), rng.getrandbits(32)) for _ in range(40)]
    for name, data in values:
        strb = 0xF if rng.random() < 0.6 else rng.randrange(16)
        before = dict(bench.cfg["pdelay"])
        op = await bench.write(h[name], data, strb)
        await bench.cycles(2)
        field = CFG_FIELD[name]
        assert bench.cfg_log[op.b_rise - 1] == before, f"{name}: o_pdelay_cfg moved before BVALID"
        expected = bench.model.expected_cfg()["pdelay"]
        assert bench.cfg_log[op.b_rise] == expected, (
            f"{name} = {data:#x} strobes {strb:x}: o_pdelay_cfg {bench.cfg_log[op.b_rise]}, expected {expected}")
        for other, other_field in CFG_FIELD.items():
            if other != name:
                assert bench.cfg_log[op.b_rise][other_field] == before[other_field], f"{name} moved {other_field}"
        if strb == 0xF:
            mask = h[name + "_MASK"] if name + "_MASK" in h else 0xFFFF_FFFF
            assert bench.cfg_log[op.b_rise][field] == data & (1 if field == "mech" else mask)
        await checker.check_read(h[name])
    # The log interval reaches the engine as the signed value written
    await bench.write(h["LH_PDELAY_INTERVAL"], (-16) & 0xFF)
    assert bench.cfg["pdelay"]["log_interval"] == 0xF0
    # Read-only words ignore writes
    settled = dict(bench.cfg["pdelay"])
    for addr in group_addresses(bench):
        if bench.model.regs[addr]["kind"] in ("ro", "exchange"):
            await bench.write(addr, 0xFFFF_FFFF)
            await bench.write(addr, 0)
    assert bench.cfg["pdelay"] == settled
    for addr in group_addresses(bench):
        await checker.check_read(addr)
    check_cfg(bench)


@cocotb.test()
async def test_pdelay_status_reads(dut):
    """Every status field of i_pdelay_sts and the transmitter's and servo's peer delay values, read from random
    status and field by field."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    ro = [addr for addr in group_addresses(bench) if bench.model.regs[addr]["kind"] in ("ro", "exchange")]
    for _ in range(6):
        new_status(bench)
        await bench.cycles(2)
        await checker.check_read(h["LH_PDELAY_LAST_SEQ"])
        for addr in ro:
            await checker.check_read(addr)
    # Each STATUS field alone, and the mode in force
    for req, seen, waiting in [(1, 0, 0), (0, 1, 0), (0, 0, 1), (0, 0, 2), (0, 0, 3), (1, 1, 3), (0, 0, 0)]:
        new_status(bench, req_outstanding=req, sample_seen=seen, resp_waiting=waiting)
        await bench.cycles(2)
        want = req | seen << 1 | waiting << 4
        assert await checker.check_read(h["LH_PDELAY_STATUS"]) == want
    for mech in (1, 0):
        new_status(bench, mech_cur=mech)
        await bench.cycles(2)
        assert await checker.check_read(h["LH_PDELAY_DELAY_MECH_CUR"]) == mech
    # Counters in index order: each one holds its own index
    status = bench.random_status()
    for index in range(len(PCNT_NAMES)):
        status["pdelay"][f"cnt{index}"] = 0xC0DE_0000 | index
    bench.set_status(status)
    await bench.cycles(2)
    for index, name in enumerate(PCNT_NAMES):
        assert await checker.check_read(h["LH_PDELAY_CNT_" + name]) == 0xC0DE_0000 | index, name


@cocotb.test()
async def test_pdelay_untorn(dut):
    """The exchange changes every few cycles while software reads PDELAY_LAST_SEQ and then the exchange words in any
    order and at any pace. Every word belongs to the exchange whose sequenceId the PDELAY_LAST_SEQ read returned."""
    bench = make_bench(dut, watchdog=200_000)
    await bench.reset()
    h = bench.header
    rng = bench.rng
    by_seq = {}
    changed_under = 0
    stop = False

    async def churn():
        seq_id = 0
        while not stop:
            seq_id = (seq_id + 1) & 0xFFFF
            status = dict(bench.status)
            status["pdelay"] = dict(status["pdelay"], last=random_exchange(rng, seq_id))
            by_seq[seq_id] = status["pdelay"]["last"]
            bench.set_status(status)
            await bench.cycles(rng.randint(1, 40))

    task = cocotb.start_soon(churn())
    await bench.cycles(3)
    for round_index in range(60):
        first = await bench.read(h["LH_PDELAY_LAST_SEQ"], r_delay=rng.randrange(3))
        # The read is decoded at the edge after its handshake, which samples the status driven one cycle later
        live = [last for cycle, last in bench.exchange_log if cycle <= first.ar_hs + 1][-1]
        assert first.data == live["seq_id"], "PDELAY_LAST_SEQ must read the live sequenceId"
        expected = exchange_words(by_seq[first.data])
        names = list(EXCHANGE_WORDS)
        if round_index % 2:
            rng.shuffle(names)
        for name in names:
            if rng.random() < 0.3:
                await bench.cycles(rng.randint(1, 60))
            op = await bench.read(h[name], ar_delay=rng.randrange(3), r_delay=rng.randrange(4))
            assert op.data == expected[name], (
                f"{name} read {op.data:#x} in the exchange of sequenceId {first.data}, expected {expected[name]:#x}")
        if bench.exchange_log[-1][1]["seq_id"] != first.data:
            changed_under += 1
    stop = True
    await task
    # The test is only worth something if the exchange moved under most of the read sequences
    assert changed_under > 40, f"the exchange changed under only {changed_under} read sequences"


@cocotb.test()
async def test_pdelay_interrupts(dut):
    """evt_discard sets IRQ_STATUS bit 16 and evt_sample bit 17, each alone, with its enable bit driving o_irq, a
    write of one clearing it, and a set winning over a clear in the same cycle."""
    bench = make_bench(dut)
    await bench.reset()
    checker = Checker(bench)
    h = bench.header
    status_addr = h["LH_GLOBAL_IRQ_STATUS"]
    enable_addr = h["LH_GLOBAL_IRQ_ENABLE"]
    assert h["LH_IRQ_PDELAY_DISCARD_MASK"] == 1 << 16 and h["LH_IRQ_PDELAY_SAMPLE_MASK"] == 1 << 17
    for name in ("LH_IRQ_PDELAY_DISCARD_MASK", "LH_IRQ_PDELAY_SAMPLE_MASK"):
        bit = h[name]
        pulse_cycle = bench.cycle + 2
        bench.irq_plan[pulse_cycle] = bit
        await bench.cycles(4)
        bench.model.set_irq(bit)
        assert await checker.check_read(status_addr) == bit
        assert bench.irq_log[pulse_cycle + 2] == 0, "irq without enable"
        await bench.write(enable_addr, bit)
        assert await checker.check_read(enable_addr) == bit
        await bench.cycles(3)
        assert bench.irq_log[bench.cycle] == 1, f"irq low with {name} set and enabled"
        # A clear written to byte 2 alone
        clear = await bench.write(status_addr, bit, strb=0x4)
        await bench.cycles(3)
        assert bench.irq_log[clear.b_rise + 1] == 0, "irq must fall one cycle after the clear"
        assert await checker.check_read(status_addr) == 0
        # A pulse in the cycle the clear is performed keeps the bit
        accept = bench.cycle + 1
        bench.irq_plan[accept + 1] = bit
        op = await bench.wait(bench.post_write(status_addr, 0xFFFF_FFFF))
        assert op.aw_hs == accept and op.w_hs == accept
        await bench.cycles(2)
        bench.model.write(status_addr, 0xFFFF_FFFF, 0xF)
        bench.model.set_irq(bit)
        assert await checker.check_read(status_addr) == bit, "set must win over a clear in the same cycle"
        await bench.write(status_addr, bit)
        await bench.write(enable_addr, 0)
    # Both at once, with every enable
    await bench.write(enable_addr, h["LH_IRQ_ALL_MASK"])
    assert await checker.check_read(enable_addr) == h["LH_IRQ_ALL_MASK"]
    both = h["LH_IRQ_PDELAY_DISCARD_MASK"] | h["LH_IRQ_PDELAY_SAMPLE_MASK"]
    pulse_cycle = bench.cycle + 2
    bench.irq_plan[pulse_cycle] = both
    await bench.cycles(5)
    assert bench.irq_log[pulse_cycle + 1] == 0 and bench.irq_log[pulse_cycle + 2] == 1
    bench.model.set_irq(both)
    assert await checker.check_read(status_addr) == both


@cocotb.test()
async def test_pdelay_version(dut):
    """VERSION reads the map version of the grown map, and the interrupt mask covers bits 0 to 17."""
    bench = make_bench(dut)
    await bench.reset()
    h = bench.header
    assert h["LH_GLOBAL_VERSION_RESET"] == 0x0001_0100
    assert h["LH_IRQ_ALL_MASK"] == 0x3_FFFF
    op = await bench.read(h["LH_GLOBAL_VERSION"])
    assert op.data == 0x0001_0100
    await bench.write(h["LH_GLOBAL_IRQ_ENABLE"], 0xFFFF_FFFF)
    op = await bench.read(h["LH_GLOBAL_IRQ_ENABLE"])
    assert op.data == 0x3_FFFF
