import os
import random
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge

from qdc_tb import ecc_ref
from qdc_tb.device_model import CMD_PRE, CMD_RD, CMD_REFAB, CMD_REFSB, CMD_WR, NUM_RANK, SLOTS, Timing
from qdc_tb.env import (
    BURST_WRAP,
    INT_PHY_FATAL,
    INT_POISONED_FILL,
    INT_UE,
    REG_CTRL,
    REG_INT_STATUS,
    REG_STATUS,
    REG_TIM_ACT,
    REG_TIM_CAS,
    REG_VERSION,
    STATUS_INIT_DONE,
    STATUS_PHY_FATAL,
    VERSION_VALUE,
    Config,
    TopEnv,
    value_of,
)
from qdc_tb.tlm import RESP_DECERR, RESP_OKAY, RESP_SLVERR, STRB_ALL, Tlm

SEED = int(os.environ.get("QDC_SEED", "1"))
RESULTS = os.environ.get("QDC_RESULTS")

WARMUP_CYCLES = 600
WINDOW_CYCLES = 3000
THROUGHPUT_POSTPONE_MAX = 1
REFRESH_CLOSE_CYCLES = 64  # longest a due refresh waits for its rank to close, with margin


async def start(dut, config=None, seed=SEED, enable=True):
    env = TopEnv(dut, config, seed)
    await env.start()
    await env.bring_up(enable)
    return env


def random_line(rng):
    return rng.randbytes(64)


def line_addr(line):
    return line << 6


def record(name, value, target):
    verdict = "PASS" if value >= target else "MISS"
    text = f"{name} {value:.3f} target {target:.2f} {verdict}"
    cocotb.log.info("RESULT %s", text)
    if RESULTS:
        with open(RESULTS, "a") as handle:
            handle.write(text + "\n")
    return value >= target


# DIRECTED


@cocotb.test()
async def test_directed(dut):
    env = await start(dut)
    rng = random.Random(SEED)
    config = env.config
    assert await env.reg_read(REG_VERSION) == VERSION_VALUE

    # Timing registers are locked while enabled, unmapped offsets answer PSLVERR
    timing_word = await env.reg_read(REG_TIM_ACT)
    await env.reg_write(REG_TIM_ACT, 0x01020304, error=True)
    assert await env.reg_read(REG_TIM_ACT) == timing_word
    await env.reg_write(0xFFC, 1, error=True)

    # Full write, read back, and the burst as stored in the device
    line = config.encode(1, 5, 2, 0x1234, 17)
    data = random_line(rng)
    await env.wait([env.write(line_addr(line), data, wid=3)])
    read = env.read(line_addr(line), rid=4)
    await env.wait([read])
    assert read.data == data
    await env.cycles(400)
    key = config.decode(line)
    assert env.device.stored_burst(key) == ecc_ref.encode_line(data), "stored burst differs from the RS(10,8) layout"

    # Partial write
    strb = 0x00FF_0000_FFFF_000F
    patch = random_line(rng)
    await env.wait([env.write(line_addr(line), patch, strb=strb, wid=3)])
    expected = env.tlm.newest(line)
    read = env.read(line_addr(line), rid=4)
    await env.wait([read])
    assert read.data == expected

    # All-zero WSTRB has no memory effect
    write = env.write(line_addr(line), random_line(rng), strb=0, wid=9)
    await env.wait([write])
    assert write.responses == [RESP_OKAY]
    read = env.read(line_addr(line), rid=4)
    await env.wait([read])
    assert read.data == expected

    # Line planted in the device decodes through the controller
    planted = config.encode(0, 3, 1, 0x77, 100)
    planted_data = random_line(rng)
    env.device.store_burst(config.decode(planted), ecc_ref.encode_line(planted_data))
    env.tlm.preload(planted, planted_data)
    read = env.read(line_addr(planted), rid=5)
    await env.wait([read])
    assert read.data == planted_data

    # Unwritten line reads as zeros, the contents the device starts with
    read = env.read(line_addr(config.encode(1, 7, 3, 0x4321, 5)), rid=6)
    await env.wait([read])
    assert read.data == bytes(64)
    await env.drain()


@cocotb.test()
async def test_axi_errors(dut):
    # Fourteen row bits put the capacity below the 35-bit address limit, so both DECERR cases show.
    config = Config(row_bits=14)
    env = await start(dut, config)
    rng = random.Random(SEED)
    good = line_addr(config.encode(0, 1, 1, 3, 4))
    beyond = config.capacity << 6
    cases = [
        ("awlen 3", dict(length=3), RESP_SLVERR),
        ("awlen 255", dict(length=255), RESP_SLVERR),
        ("size 5", dict(size=5), RESP_SLVERR),
        ("wrap burst", dict(burst=BURST_WRAP), RESP_SLVERR),
        ("unaligned", dict(addr_offset=8), RESP_SLVERR),
        ("past capacity", dict(addr=beyond), RESP_DECERR),
        ("last line past capacity", dict(addr=(1 << 35) - 64), RESP_DECERR),
        ("address bit 39", dict(addr=(1 << 39) | good), RESP_DECERR),
        ("fixed burst", dict(burst=0), RESP_OKAY),
    ]
    columns_before = len(env.device.column_cycles)
    for name, fields, resp in cases:
        fields = dict(fields)
        addr = fields.pop("addr", good) + fields.pop("addr_offset", 0)
        write = env.write(addr, random_line(rng) if resp != RESP_OKAY else bytes(64), wid=0x21, **fields)
        read = env.read(addr, rid=0x22, **fields)
        await env.wait([write, read], limit=3000)
        assert write.responses == [resp], f"{name}: B {write.responses}"
        beats = fields.get("length", 0) + 1
        assert read.responses == [resp] * beats, f"{name}: R {read.responses}"
        cocotb.log.info("error case %s: %d R beats, B %s", name, beats, write.responses)
    await env.cycles(300)
    columns = [c for c in env.device.trace[columns_before:] if c.code in (CMD_RD, CMD_WR)]
    assert len(columns) <= 2, f"error requests reached the DRAM: {columns}"
    await env.drain()


# RANDOM TRAFFIC


async def random_traffic(env, rng, operations, lines, ids=16, write_share=0.4, partial_share=0.3, keep=12):
    requests = []
    for _ in range(operations):
        line = rng.choice(lines)
        part = rng.randrange(16)
        if rng.random() < write_share:
            kind = rng.random()
            if kind < partial_share:
                strb = rng.randrange(1, STRB_ALL)
            elif kind < partial_share + 0.03:
                strb = 0
            else:
                strb = STRB_ALL
            requests.append(env.write(line_addr(line), random_line(rng), strb=strb, wid=rng.randrange(ids), part=part))
        else:
            requests.append(env.read(line_addr(line), rid=rng.randrange(ids), part=part))
        while len(env.pending_ar) + len(env.pending_aw) > keep:
            await env.cycles(1)
    return requests


async def read_back(env, lines, rid=0x55):
    reads = [env.read(line_addr(line), rid=rid) for line in lines]
    await env.wait(reads)
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"


@cocotb.test()
async def test_random_mix(dut):
    env = await start(dut)
    rng = random.Random(SEED + 10)
    env.set_backpressure(r_ready_percent=70, b_ready_percent=60)
    hot = [env.config.encode(rng.randrange(2), rng.randrange(8), rng.randrange(4), rng.randrange(4), rng.randrange(4))
           for _ in range(12)]
    spread = [rng.randrange(env.config.capacity) for _ in range(200)]
    await random_traffic(env, rng, 900, hot + spread)
    await env.drain()
    env.set_backpressure()
    await read_back(env, sorted(set(hot + spread)))
    cocotb.log.info("random mix: %d reads, %d writes, %d bursts", env.tlm.completed_reads, env.tlm.completed_writes,
                    len(env.device.column_cycles))


@cocotb.test()
async def test_random_same_line_storm(dut):
    env = await start(dut)
    rng = random.Random(SEED + 20)
    env.set_backpressure(r_ready_percent=50, b_ready_percent=50)

    # Low phy_ready now and then stops command issue without breaking any rule
    env.phy_ready_low.update(c for c in range(env.cycle + 100, env.cycle + 4000) if rng.random() < 0.05)
    lines = [env.config.encode(0, 0, 0, 1, 0), env.config.encode(0, 0, 0, 2, 0), env.config.encode(1, 0, 0, 1, 0)]
    await random_traffic(env, rng, 600, lines, ids=4, write_share=0.5, partial_share=0.6)
    await env.drain()
    env.set_backpressure()
    await read_back(env, lines)


@cocotb.test()
async def test_two_merged_partials(dut):
    env = await start(dut)
    rng = random.Random(SEED + 30)
    line = env.config.encode(1, 2, 3, 0x55, 9)
    base = random_line(rng)
    await env.wait([env.write(line_addr(line), base, wid=1)])
    await env.cycles(300)

    # Two partial writes back to back merge into one entry, then a read hits it
    first = env.write(line_addr(line), random_line(rng), strb=0x0000_0000_FFFF_00FF, wid=1)
    second = env.write(line_addr(line), random_line(rng), strb=0x0F0F_0000_00FF_FF00, wid=2)
    early = env.read(line_addr(line), rid=7)
    await env.wait([first, second])
    late = env.read(line_addr(line), rid=7)
    await env.wait([early, late])
    assert late.data == env.tlm.newest(line)

    # And the same with the first partial write's fill still outstanding
    other = env.config.encode(0, 6, 0, 0x99, 3)
    writes = [env.write(line_addr(other), random_line(rng), strb=mask, wid=4)
              for mask in (0xFF, 0xFF00_0000_0000_0000)]
    reads = [env.read(line_addr(other), rid=8) for _ in range(3)]
    await env.wait(writes + reads)
    read = env.read(line_addr(other), rid=8)
    await env.wait([read])
    assert read.data == env.tlm.newest(other)
    await env.drain()


# RESETS


@cocotb.test()
async def test_core_reset_mid_traffic(dut):
    env = await start(dut)
    rng = random.Random(SEED + 40)
    lines = [rng.randrange(env.config.capacity // 2) for _ in range(64)]
    await random_traffic(env, rng, 150, lines, keep=20)
    await env.cycles(40)
    await env.core_reset()

    # First cycle after the reset: an AR, an AW and an APB write are presented at once
    env.tlm = Tlm()
    fresh = [env.config.capacity // 2 + rng.randrange(env.config.capacity // 2) for _ in range(32)]
    read = env.read(line_addr(fresh[0]), rid=1, raw=True)
    write = env.write(line_addr(fresh[1]), random_line(rng), wid=2, raw=True)
    env._present_read(env.pending_ar.pop())
    env._present_write(env.pending_aw.pop())
    result = await env.apb_access(REG_TIM_CAS, True, 44 | 40 << 8 | 78 << 16 | 20 << 24)
    assert result[0] == 0, "APB write in the first cycle after the core reset got PSLVERR"
    assert await env.reg_read(REG_TIM_CAS) & 0xFF == 44
    await env.cycles(50)
    assert read.record is None and write.record is None, "AXI request accepted before CTRL.ENABLE"
    assert await env.reg_read(REG_STATUS) & STATUS_INIT_DONE == 0

    env.device.timing = replace(env.device.timing, cl=44)
    env.config.timing = env.device.timing
    await env.bring_up()
    await env.wait([read, write])
    await random_traffic(env, rng, 200, fresh)
    await env.drain()
    await read_back(env, fresh)


@cocotb.test()
async def test_apb_reset_mid_traffic(dut):
    env = await start(dut)
    rng = random.Random(SEED + 50)
    lines = [rng.randrange(env.config.capacity) for _ in range(64)]
    before = await env.reg_read(REG_TIM_ACT)
    traffic = cocotb.start_soon(random_traffic(env, rng, 300, lines))

    # Reset the APB side in the middle of a read, then access in the first cycle after it ends
    await env.cycles(100)
    cut = {"now": False}
    access = cocotb.start_soon(env.apb_access(REG_STATUS, False, abort=lambda: cut["now"]))
    for _ in range(3):
        await RisingEdge(dut.pclk)
    cut["now"] = True
    await env.apb_reset()
    await access
    result = await env.apb_access(REG_TIM_ACT, False)
    assert result == (0, before), f"first APB access after APB reset: {result}, expected (0, {before:#x})"
    result = await env.apb_access(REG_INT_STATUS, True, 0)
    assert result[0] == 0

    # An odd number of transfers and a second reset, then a write that must land once
    await env.reg_read(REG_VERSION)
    await env.apb_reset()
    result = await env.apb_access(REG_CTRL, False)
    assert result == (0, 1), f"CTRL after APB reset {result}"
    await traffic
    await env.drain()
    await read_back(env, sorted(set(lines)))
    assert value_of(dut.rst_ni) == 1


# ECC


ENABLE_QUIET_CYCLES = 3000  # more than two tREFI at the reset timing
MAINTENANCE_LANE = 3


def all_ready_low(entry):
    return not any(entry[1:])


def first_outstanding(tlm):
    reads = [read for queue in tlm.reads.values() for read in queue]
    return list(tlm.writes)[:2] + reads[:2]


@cocotb.test()
async def test_enable_cleared_under_traffic(dut):
    env = await start(dut)
    rng = random.Random(SEED + 55)
    config = env.config
    lines = [rng.randrange(config.capacity) for _ in range(48)]
    env.ready_trace = []
    traffic = cocotb.start_soon(random_traffic(env, rng, 1000, lines, keep=16))
    await env.cycles(300)

    # Clear ENABLE while requests are queued, presented and in flight
    written = env.cycle
    result = await env.apb_access(REG_CTRL, True, config.ctrl & ~1)
    answered = env.cycle
    assert result[0] == 0, "CTRL write clearing ENABLE got PSLVERR"
    env.axi_may_accept = False
    dropped = next((entry[0] for entry in env.ready_trace if entry[0] >= written and all_ready_low(entry)), None)
    assert dropped is not None and dropped <= answered, (
        f"ready outputs still high when PREADY of the CTRL write was seen in cycle {answered}")
    in_flight = env.tlm.outstanding()
    cocotb.log.info("ENABLE cleared: write from cycle %d, ready outputs low from %d, PREADY by %d, %d requests "
                    "outstanding", written, dropped, answered, in_flight)
    assert in_flight, "nothing was in flight when ENABLE was cleared"

    # Everything accepted completes and every written line reaches the DRAM
    limit = env.cycle + 5000
    while env.tlm.outstanding():
        await env.cycles(1)
        assert env.cycle < limit, (f"{env.tlm.outstanding()} accepted requests not complete with ENABLE clear: "
                                   f"{first_outstanding(env.tlm)}")
    written_lines = sorted({request.addr >> 6 for request in env.accepted if request.write and request.strb})

    def stored(line):
        return env.device.stored_burst(config.decode(line)) == ecc_ref.encode_line(env.tlm.newest(line))

    while not all(stored(line) for line in written_lines):
        await env.cycles(20)
        assert env.cycle < limit, "accepted writes not in the DRAM with ENABLE clear"
    settled = env.cycle

    # Then only refresh, RFM and their precharges, or idle-timeout precharges
    await env.cycles(ENABLE_QUIET_CYCLES)
    late = [command for command in env.device.trace if command.cycle >= settled]
    wrong = [command for command in late if command.lane != MAINTENANCE_LANE and command.code != CMD_PRE]
    assert not wrong, f"commands with ENABLE clear after the queues drained: {wrong[:4]}"
    refreshes = [command for command in late if command.code in (CMD_REFAB, CMD_REFSB)]
    assert refreshes, f"no refresh in {ENABLE_QUIET_CYCLES} cycles with ENABLE clear"
    assert all(all_ready_low(entry) for entry in env.ready_trace if entry[0] >= dropped), \
        "a ready output rose with ENABLE clear"

    # An AR and an AW wait on the channels when ENABLE is set again
    if not env.presented_ar:
        env.read(line_addr(lines[0]), rid=7, raw=True)
    if not env.presented_aw:
        env.write(line_addr(lines[1]), random_line(rng), wid=7, raw=True)
    await env.cycles(4)
    assert env.presented_ar and env.presented_aw
    first_read, first_write = env.presented_ar[0], env.presented_aw[0]
    env.axi_may_accept = True
    enabled = env.cycle
    result = await env.apb_access(REG_CTRL, True, config.ctrl)
    assert result[0] == 0, "CTRL write setting ENABLE got PSLVERR"
    await env.wait([first_read, first_write], limit=2000)
    rose = next(entry for entry in env.ready_trace if entry[0] >= enabled and not all_ready_low(entry))
    cocotb.log.info("ENABLE set: ready outputs high from cycle %d, AR taken in %d, AW in %d", rose[0],
                    first_read.accept_cycle, first_write.accept_cycle)
    assert rose[1] and rose[2] and rose[3], f"ready outputs in the first enabled cycle {rose}"
    assert first_read.accept_cycle == rose[0] and first_write.accept_cycle == rose[0], \
        "the waiting AR or AW was not taken in the first cycle with ENABLE set"
    assert await env.reg_read(REG_STATUS) & STATUS_INIT_DONE, "INIT_DONE fell after ENABLE was cleared"

    await traffic
    await env.drain()
    await read_back(env, sorted(set(lines)))


@cocotb.test()
async def test_single_device_failures(dut):
    env = await start(dut)
    rng = random.Random(SEED + 60)
    config = env.config
    for device in range(10):
        for mode in ("stuck", "random"):
            line = config.encode(device & 1, device % 8, device % 4, 0x100 + device, 2 * device + (mode == "stuck"))
            data = random_line(rng)
            await env.wait([env.write(line_addr(line), data, wid=device)])
            await env.cycles(300)
            key = config.decode(line)
            env.device.corrupt(device, mode, value=0xFFFF_FFFF_FFFF_FFFF, address=key)
            read = env.read(line_addr(line), rid=device)
            await env.wait([read])
            assert read.responses == [RESP_OKAY], f"device {device} {mode}: {read.responses}"
            assert read.data == data, f"device {device} {mode}: data not corrected"
            env.device.clear_corruptions()

    # One device broken on every line
    env.device.corrupt(4, "random")
    lines = [rng.randrange(config.capacity) for _ in range(40)]
    await random_traffic(env, rng, 200, lines)
    await env.drain()
    await read_back(env, sorted(set(lines)))
    env.device.clear_corruptions()
    assert await env.reg_read(REG_INT_STATUS) & INT_UE == 0


@cocotb.test()
async def test_two_device_failure(dut):
    env = await start(dut)
    rng = random.Random(SEED + 70)
    config = env.config
    pairs = [(0, 1), (3, 8), (8, 9), (2, 7)]
    for index, (first, second) in enumerate(pairs):
        line = config.encode(index & 1, index, 1, 0x200 + index, index)
        data = random_line(rng)
        await env.wait([env.write(line_addr(line), data, wid=1)])
        await env.cycles(300)
        key = config.decode(line)
        while True:
            env.device.clear_corruptions()
            env.device.corrupt(first, "stuck", value=rng.randrange(1 << 64), address=key)
            env.device.corrupt(second, "stuck", value=rng.randrange(1 << 64), address=key)
            if ecc_ref.decode_burst(env.device.stored_burst_as_read(key)).ue:
                break
        read = env.read(line_addr(line), rid=2, resp={RESP_SLVERR})
        await env.wait([read])
        env.device.clear_corruptions()
        clean = env.read(line_addr(line), rid=2)
        await env.wait([clean])
        assert clean.data == data
    status = await env.reg_read(REG_INT_STATUS)
    assert status & INT_UE, f"INT_STATUS {status:#x} without UE"
    assert value_of(dut.irq) == 1
    await env.reg_write(REG_INT_STATUS, INT_UE)
    await env.cycles(20)
    assert await env.reg_read(REG_INT_STATUS) & INT_UE == 0


@cocotb.test()
async def test_poisoned_fill(dut):
    env = await start(dut)
    rng = random.Random(SEED + 75)
    config = env.config
    line = config.encode(1, 4, 2, 0x2AB, 33)
    key = config.decode(line)
    await env.wait([env.write(line_addr(line), random_line(rng), wid=1)])
    await env.cycles(300)

    # A partial write whose fill is uncorrectable leaves the line poisoned
    env.device.corrupt(2, "stuck", value=0x0123_4567_89AB_CDEF, address=key)
    env.device.corrupt(6, "stuck", value=0xFEDC_BA98_7654_3210, address=key)
    assert ecc_ref.decode_burst(env.device.stored_burst_as_read(key)).ue
    await env.wait([env.write(line_addr(line), random_line(rng), strb=0xFFFF, wid=1)])
    await env.cycles(400)
    env.device.clear_corruptions()
    stored = env.device.stored_burst(key)
    for word in ecc_ref.codewords_from_slices(ecc_ref.device_slices(stored)):
        s1, s2 = ecc_ref.syndromes(word)
        assert s1 == 0 and s2 != 0, "written line does not carry the poison pattern"
    assert await env.reg_read(REG_INT_STATUS) & INT_POISONED_FILL
    read = env.read(line_addr(line), rid=2, resp={RESP_SLVERR})
    await env.wait([read])

    # A partial write does not clear it, a write of every byte does
    await env.wait([env.write(line_addr(line), random_line(rng), strb=0xFF00, wid=1)])
    read = env.read(line_addr(line), rid=2, resp={RESP_SLVERR})
    await env.wait([read])
    await env.wait([env.write(line_addr(line), random_line(rng), wid=1)])
    read = env.read(line_addr(line), rid=2)
    await env.wait([read])
    await env.cycles(400)
    read = env.read(line_addr(line), rid=2)
    await env.wait([read])
    assert read.data == env.tlm.newest(line)
    await env.drain()


# PHY FATAL


async def phy_fatal(dut, drop):
    env = await start(dut)
    rng = random.Random(SEED + 80 + int(drop))
    lines = [rng.randrange(env.config.capacity) for _ in range(200)]
    for line in lines[:40]:
        env.write(line_addr(line), random_line(rng), wid=1)
    await env.drain()

    # One burst of a read stream comes a cycle late, or never
    reads = []
    for line in lines[:20]:
        reads.append(env.read(line_addr(line), rid=rng.randrange(8), resp={RESP_OKAY, RESP_SLVERR}))
    await env.cycles(30)
    if drop:
        env.device.drop_read(3)
    else:
        env.device.delay_read(3, 1)
    for line in lines[20:80]:
        reads.append(env.read(line_addr(line), rid=rng.randrange(8), resp={RESP_OKAY, RESP_SLVERR}))
        await env.cycles(1)
    await env.wait(reads, limit=5000)
    assert env.device.fault_cycles, "the faulty burst was never issued"
    fault = env.device.fault_cycles[0]

    # From the missing burst on, every R beat is SLVERR and no command goes out
    late_okay = [(cycle, resp) for cycle, resp in env.r_beats if cycle > fault + 8 and resp == RESP_OKAY]
    assert not late_okay, f"R beats with OKAY after the fatal error (due cycle {fault}): {late_okay[:4]}"
    late_commands = [c for c in env.command_cycles if c > fault + 4]
    assert not late_commands, f"commands issued after the fatal error: cycles {late_commands[:8]}"
    status = await env.reg_read(REG_STATUS)
    assert status & STATUS_PHY_FATAL
    assert await env.reg_read(REG_INT_STATUS) & INT_PHY_FATAL
    assert value_of(dut.irq) == 1
    after = [env.read(line_addr(line), rid=3, resp={RESP_SLVERR}) for line in lines[80:90]]
    await env.wait(after, limit=3000)


@cocotb.test()
async def test_phy_fatal_late_burst(dut):
    await phy_fatal(dut, drop=False)


@cocotb.test()
async def test_phy_fatal_missing_burst(dut):
    await phy_fatal(dut, drop=True)


# RANK SWITCHES


@cocotb.test()
async def test_rank_switch_in_faw(dut):
    # tFAW above four tRRD_S, so that the window binds while the ranks alternate
    timing = Timing(t_faw=48)
    env = await start(dut, Config(timing=timing))
    rng = random.Random(SEED + 90)
    config = env.config
    lines = []
    for index in range(96):
        rank = index & 1
        lines.append(config.encode(rank, (index >> 1) % 8, (index >> 4) % 4, 0x300 + index, index % 128))
    for line in lines:
        env.write(line_addr(line), random_line(rng), wid=5)
    await env.drain()
    await env.cycles(200)
    reads = [env.read(line_addr(line), rid=rng.randrange(16)) for line in lines]
    await env.wait(reads)
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line)
    cocotb.log.info("ACTs with the other rank inside tFAW: %d", env.device.rank_switches_in_faw)
    assert env.device.rank_switches_in_faw > 10


# THROUGHPUT


async def measure(env, make_request, depth=8):
    """Keeps the AXI side saturated and counts data-bus bursts and REFabs in a window after warm-up."""
    start = env.cycle
    first = start + WARMUP_CYCLES
    end = first + WINDOW_CYCLES
    while env.cycle < end:
        while len(env.pending_ar) + len(env.pending_aw) < depth:
            make_request()
        await env.cycles(1)
    env.pending_ar.clear()
    env.pending_aw.clear()
    bursts = env.device.bursts_between(first, end)
    refreshes = [sum(1 for command in env.device.trace if command.code == CMD_REFAB and command.rank == rank
                     and first <= command.cycle < end) for rank in range(NUM_RANK)]
    return bursts / WINDOW_CYCLES, refreshes, refreshes_owed(env, first, end)


def refreshes_owed(env, first, end):
    """REFabs that each saturated rank must issue in cycles first to end.

    From t0, the clock of the first command after CTRL.ENABLE, a refresh is owed at t0 and at every tREFI boundary
    after it. A saturated rank always has requests queued, so it keeps exactly POSTPONE_MAX refreshes postponed, and
    with a budget of one every boundary t0 + k * tREFI (k >= 1) makes a refresh due at once. Each boundary in the
    window therefore owes one REFab, issued within the time the rank takes to close. At the reset tREFI of 10,140
    clocks (1,267.5 cycles) the boundaries fall 1,267.5 and 2,535 cycles after t0, so a window from 600 to 3,600
    cycles after bring-up owes two REFabs per rank.
    """
    t_refi = env.config.timing.t_refi
    t0 = env.device.first_clock
    assert env.config.timing.postpone_max == 1 and t0 is not None
    owed = 0
    boundary = t0 + t_refi
    while boundary + SLOTS * REFRESH_CLOSE_CYCLES <= SLOTS * end:
        owed += boundary >= SLOTS * first
        boundary += t_refi
    return owed


def check_refreshes(name, refreshes, owed):
    cocotb.log.info("%s: REFabs in the window per rank %s, owed %d each", name, refreshes, owed)
    assert owed >= 2, f"the window owes {owed} REFabs per rank, so it does not show the refresh cost"
    for rank, count in enumerate(refreshes):
        assert count >= owed, f"rank {rank} issued {count} REFabs in the window, which owes {owed}"


def throughput_config():
    return Config(timing=Timing(postpone_max=THROUGHPUT_POSTPONE_MAX))


def random_reads(env, rng, ids=256):
    capacity = env.config.capacity
    return lambda: env.read(line_addr(rng.randrange(capacity)), rid=rng.randrange(ids), part=rng.randrange(16))


@cocotb.test()
async def test_throughput_random_read(dut):
    env = await start(dut, throughput_config())
    rng = random.Random(SEED + 100)
    figure, refreshes, owed = await measure(env, random_reads(env, rng))
    await env.drain()
    check_refreshes("random reads", refreshes, owed)
    assert record("random_read", figure, 0.70), f"random 64-byte reads reach {figure:.3f} of peak, target 0.70"


# Traffic seeds run back to back, with a core reset and a new bring-up between them. They gave the three lowest
# figures of seeds 0 to 303.
RANDOM_PARTITION_SEEDS = (27, 92, 118)
SLICE_CYCLES = 300


@cocotb.test()
async def test_throughput_random_partitions(dut):
    """Random reads on 64 IDs, each with a random partition, presented four deep."""
    env = await start(dut, throughput_config())
    figures = []
    for traffic_seed in RANDOM_PARTITION_SEEDS:
        if figures:
            await env.core_reset()
            env.tlm = Tlm(env.log)
            await env.bring_up()
        rng = random.Random(1000 * SEED + 3400 + traffic_seed)
        start_cycle = env.cycle + WARMUP_CYCLES
        figure, refreshes, owed = await measure(env, random_reads(env, rng, ids=64), depth=4)
        check_refreshes(f"traffic seed {traffic_seed}", refreshes, owed)
        slices = [env.device.bursts_between(first, first + SLICE_CYCLES) / SLICE_CYCLES
                  for first in range(start_cycle, start_cycle + WINDOW_CYCLES, SLICE_CYCLES)]
        cocotb.log.info("traffic seed %d: %.3f of peak, slices of %d cycles %s", traffic_seed, figure, SLICE_CYCLES,
                        " ".join(f"{value:.2f}" for value in slices))
        figures.append((figure, traffic_seed))
    await env.drain()
    low, worst_seed = min(figures)
    assert record("random_read_random_partitions", low, 0.70), \
        f"random reads with random partitions reach {low:.3f} of peak on traffic seed {worst_seed}, target 0.70"


@cocotb.test()
async def test_throughput_sequential_read(dut):
    env = await start(dut, throughput_config())
    position = {"line": 0}

    def next_read():
        # One ID, so the return buffer must stream same-ID reads back to back
        env.read(line_addr(position["line"]), rid=0, part=0)
        position["line"] += 1

    figure, refreshes, owed = await measure(env, next_read)
    await env.drain()
    check_refreshes("sequential reads", refreshes, owed)
    assert record("sequential_read", figure, 0.90), f"sequential reads reach {figure:.3f} of peak, target 0.90"


@cocotb.test()
async def test_throughput_read_write(dut):
    env = await start(dut, throughput_config())
    rng = random.Random(SEED + 110)
    capacity = env.config.capacity

    def next_request():
        line = rng.randrange(capacity)
        if rng.randrange(3) == 2:
            env.write(line_addr(line), random_line(rng), wid=rng.randrange(256), part=rng.randrange(16))
        else:
            env.read(line_addr(line), rid=rng.randrange(256), part=rng.randrange(16))

    figure, refreshes, owed = await measure(env, next_request)
    await env.drain()
    check_refreshes("random 2:1 reads and writes", refreshes, owed)
    assert record("read_write_2_1", figure, 0.60), f"random 2:1 read:write reaches {figure:.3f} of peak, target 0.60"
