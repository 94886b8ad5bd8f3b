import os
import random

import cocotb

from qdc_tb import ecc_ref
from qdc_tb.device_model import CMD_RD, CMD_WR
from qdc_tb.env import (
    INT_PHY_FATAL,
    INT_POISONED_FILL,
    INT_UE,
    REG_INT_STATUS,
    REG_STATUS,
    STATUS_PHY_FATAL,
    Config,
    value_of,
)
from qdc_tb.obs_model import (
    ACTS,
    CAPPED,
    DRAM_TIME,
    LOG_CLEAR_ALL,
    NUM_PART,
    READS,
    REG_ECC_CE_ADDR,
    REG_ECC_CE_COUNT,
    REG_ECC_CE_INFO,
    REG_ECC_LOG_CLEAR,
    REG_ECC_UE_ADDR,
    REG_ECC_UE_COUNT,
    REG_ECC_UE_INFO,
    REG_SCRUB_CTRL,
    REG_SCRUB_INTERVAL,
    REG_SCRUB_PASSES,
    REG_SCRUB_POS,
    SCRUB_ENABLE,
    SOURCE_SCRUB,
    WRITES,
    BankCharges,
    apb_read,
    apb_transfer,
    ce_info,
    flip_stored,
    handshake_counts,
    log_address,
    read_counters,
    start_env,
    stored_decode,
    ue_info,
)
from qdc_tb.part_model import AcctCfg
from qdc_tb.tlm import RESP_SLVERR, STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))

LINE_FIELD_MASK = (1 << 29) - 1
INTERVAL_MASK = (1 << 24) - 1
IDLE_TIMEOUT = 255
STEP_LIMIT = 3000  # cycles any single scrub step may take on an idle controller
MOVE_INTERVAL = 100  # cycles, above the length of one APB write


def line_addr(line):
    return line << 6


def column_key(command):
    return (command.rank, command.bg, command.ba, command.row, command.col >> 4)


def columns(env, code, first_cycle, key=None):
    """Column commands of one code since a cycle, optionally to one line."""
    return [command for command in env.device.trace
            if command.code == code and command.cycle >= first_cycle and (key is None or column_key(command) == key)]


async def wait_until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        await env.cycles(1)
        assert env.cycle - start <= limit, f"{what} not seen within {limit} cycles (cycle {env.cycle})"


async def scrub_from(env, line, interval):
    """Starts the walk. Returns the cycle before ENABLE was written, since a read can issue before the write ends."""
    await env.reg_write(REG_SCRUB_INTERVAL, interval)
    await env.reg_write(REG_SCRUB_POS, line)
    first = env.cycle
    await env.reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE)
    return first


async def scrub_off(env):
    await env.reg_write(REG_SCRUB_CTRL, 0)
    return env.cycle


async def wait_scrub_read(env, first_cycle, line, what=None):
    key = env.config.decode(line)
    await wait_until(env, lambda: columns(env, CMD_RD, first_cycle, key), STEP_LIMIT,
                     what or f"scrub RD of line {line:#x}")


async def fill_lines(env, rng, lines):
    """Host writes of random data to every line, then time for every WR to reach the device."""
    data = {line: rng.randbytes(64) for line in lines}
    await env.wait([env.write(line_addr(line), data[line], wid=1) for line in lines])
    await env.drain()
    await env.cycles(300)
    for line in lines:
        assert env.device.stored_burst(env.config.decode(line)) == ecc_ref.encode_line(data[line])
    return data


async def clear_log(env):
    await env.reg_write(REG_ECC_LOG_CLEAR, LOG_CLEAR_ALL)
    await env.reg_write(REG_INT_STATUS, 0xF)
    await env.cycles(8)


def soft_error(env, rng, line, device):
    """Flips bits of one device of the stored line and returns the decode of what a read will see."""
    key = env.config.decode(line)
    flip_stored(env.device, key, device, rng.randrange(1, 1 << 64))
    result = stored_decode(env.device, key)
    assert result.ce and result.device == device, f"flipped device {device} of line {line:#x} reads as {result}"
    return result


def base_line(env, row=0x40, ba=1):
    """Column 0 of one row of rank 0: the next 1,024 lines walk every bank group and column of that bank."""
    return env.config.encode(0, 0, ba, row, 0)


# CORRECTION


@cocotb.test()
async def test_scrub_corrects_single_device(dut):
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 2000)
    base = base_line(env)
    lines = list(range(base, base + 16))
    data = await fill_lines(env, rng, lines)
    target = base + 5
    key = env.config.decode(target)
    device = 3
    expected = soft_error(env, rng, target, device)
    await clear_log(env)

    first = await scrub_from(env, base, 4)
    await wait_until(env, lambda: columns(env, CMD_WR, first, key), STEP_LIMIT, "write-back of the corrected line")
    await wait_scrub_read(env, first, base + 12)
    stop = await scrub_off(env)
    await env.cycles(200)

    # The line is repaired, the clean ones are read and left alone
    assert env.device.stored_burst(key) == ecc_ref.encode_line(data[target]), "stored line not corrected"
    reads = columns(env, CMD_RD, first, key)
    assert len(reads) >= 2, f"scrub read and write-back fill expected, {len(reads)} RDs of the line"
    for line in lines:
        if line == target:
            continue
        other = env.config.decode(line)
        assert env.device.stored_burst(other) == ecc_ref.encode_line(data[line])
        assert not columns(env, CMD_WR, first, other), f"clean line {line:#x} was written back"
    for line in range(base, base + 13):
        assert columns(env, CMD_RD, first, env.config.decode(line)), f"line {line:#x} was skipped by the walk"

    # Scrub read and fill both logged as corrected, SOURCE 2
    assert await apb_read(env, REG_ECC_CE_COUNT) == 2
    assert await apb_read(env, REG_ECC_UE_COUNT) == 0
    assert await apb_read(env, REG_ECC_CE_ADDR) == log_address(*key)
    info = await apb_read(env, REG_ECC_CE_INFO)
    assert info == ce_info(device, expected.syndrome, SOURCE_SCRUB), \
        f"ECC_CE_INFO {info:#x}, expected {ce_info(device, expected.syndrome, SOURCE_SCRUB):#x}"
    assert await apb_read(env, REG_INT_STATUS) & (INT_UE | INT_POISONED_FILL) == 0
    position = await apb_read(env, REG_SCRUB_POS)
    assert position >= base + 13, f"SCRUB_POS {position:#x} behind the last line read"
    assert await apb_read(env, REG_SCRUB_PASSES) == 0

    # A host read now finds a clean line
    read = env.read(line_addr(target), rid=2)
    await env.wait([read])
    assert read.data == data[target]
    assert await apb_read(env, REG_ECC_CE_COUNT) == 2, "the host read of the repaired line was corrected again"
    late = [command for command in columns(env, CMD_RD, stop + 50) if command.cycle < read.accept_cycle]
    assert not late, f"scrub reads after ENABLE low: {[str(command) for command in late[:4]]}"


@cocotb.test()
async def test_scrub_read_auto_precharge(dut):
    """In auto-precharge mode a scrub read, alone in its row, carries auto-precharge."""
    env = await start_env(dut, config=Config(auto_precharge=True), seed=SEED)
    rng = random.Random(SEED + 2050)
    base = base_line(env)
    lines = list(range(base, base + 4))  # four bank groups of one row
    await fill_lines(env, rng, lines)

    first = await scrub_from(env, base, 4)
    await wait_scrub_read(env, first, lines[-1])
    await scrub_off(env)
    for line in lines:
        reads = columns(env, CMD_RD, first, env.config.decode(line))
        assert reads, f"no scrub RD of line {line:#x}"
        assert all(command.ap for command in reads), \
            f"scrub RD of line {line:#x} without auto-precharge: {[str(command) for command in reads]}"


@cocotb.test()
async def test_scrub_host_write_before_write_back(dut):
    """Host writes land between a scrub read of a corrected line and its write-back, and every byte survives."""
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 2100)
    base = base_line(env)
    lines = list(range(base, base + 40))
    await fill_lines(env, rng, lines)

    # (line, byte mask, RD of the line that triggers the write, cycles after it)
    cases = [
        (base + 2, 0x0000_FFFF_0000_00FF, 1, 0),
        (base + 10, STRB_ALL, 1, 0),
        (base + 18, 0xFF00_0000_0F0F_0000, 2, 0),
        (base + 26, STRB_ALL, 2, 0),
        (base + 34, 0x0000_0000_FFFF_FFFF, 1, 6),
    ]
    for index, (line, _, _, _) in enumerate(cases):
        soft_error(env, rng, line, (index * 3) % 10)
    await clear_log(env)

    first = await scrub_from(env, base, 30)
    writes = {}

    async def write_in_flight(line, strb, nth_read, delay):
        key = env.config.decode(line)
        await wait_until(env, lambda: len(columns(env, CMD_RD, first, key)) >= nth_read, 4 * STEP_LIMIT,
                         f"RD {nth_read} of line {line:#x}")
        await env.cycles(delay)
        writes[line] = env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=3)

    tasks = [cocotb.start_soon(write_in_flight(*case)) for case in cases]
    for task in tasks:
        await task
    await env.wait(list(writes.values()))
    await wait_scrub_read(env, first, base + 36)
    await scrub_off(env)
    await env.drain()
    await env.cycles(400)

    for line, strb, nth_read, delay in cases:
        key = env.config.decode(line)
        write = writes[line]
        scrub_read = columns(env, CMD_RD, first, key)[0]
        last_wr = columns(env, CMD_WR, first, key)[-1]
        cocotb.log.info("line %#x: scrub RD in cycle %d, host write taken in cycle %d, last WR in cycle %d",
                        line, scrub_read.cycle, write.accept_cycle, last_wr.cycle)
        assert write.accept_cycle > scrub_read.cycle, f"line {line:#x}: host write before the scrub read"
        stored = env.device.stored_burst(key)
        assert stored == ecc_ref.encode_line(env.tlm.newest(line)), \
            f"line {line:#x} (mask {strb:#x}): stored line is not the corrected old data under the host bytes"
    reads = [env.read(line_addr(line), rid=4) for line, _, _, _ in cases]
    await env.wait(reads)
    for (line, _, _, _), read in zip(cases, reads):
        assert read.data == env.tlm.newest(line)
    assert await apb_read(env, REG_INT_STATUS) & (INT_UE | INT_POISONED_FILL) == 0
    assert await apb_read(env, REG_ECC_UE_COUNT) == 0


@cocotb.test()
async def test_scrub_uncorrectable_left_in_place(dut):
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 2200)
    base = base_line(env)
    lines = list(range(base, base + 8))
    await fill_lines(env, rng, lines)
    target = base + 3
    key = env.config.decode(target)
    while True:
        flip_stored(env.device, key, 2, rng.randrange(1, 1 << 64))
        flip_stored(env.device, key, 7, rng.randrange(1, 1 << 64))
        result = stored_decode(env.device, key)
        if result.ue:
            break
    broken = env.device.stored_burst(key)
    await clear_log(env)

    first = await scrub_from(env, base, 4)
    await wait_scrub_read(env, first, base + 7)
    await scrub_off(env)
    await env.cycles(300)

    assert columns(env, CMD_RD, first, key), "the uncorrectable line was not read"
    assert not columns(env, CMD_WR, first, key), "the uncorrectable line was written"
    assert env.device.stored_burst(key) == broken, "the uncorrectable line changed in memory"
    assert await apb_read(env, REG_ECC_UE_COUNT) == 1
    assert await apb_read(env, REG_ECC_CE_COUNT) == 0
    assert await apb_read(env, REG_ECC_UE_ADDR) == log_address(*key)
    info = await apb_read(env, REG_ECC_UE_INFO)
    assert info == ue_info(result.syndrome, SOURCE_SCRUB), \
        f"ECC_UE_INFO {info:#x}, expected {ue_info(result.syndrome, SOURCE_SCRUB):#x}"
    status = await apb_read(env, REG_INT_STATUS)
    assert status & INT_UE and not status & INT_POISONED_FILL, f"INT_STATUS {status:#x}"
    assert value_of(dut.irq) == 1
    read = env.read(line_addr(target), rid=1, resp={RESP_SLVERR})
    await env.wait([read])


@cocotb.test()
async def test_scrub_fill_uncorrectable(dut):
    """A second device fails between the scrub read and the write-back's fill, so the line is written poisoned."""
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 2250)
    base = base_line(env)
    lines = list(range(base, base + 8))
    await fill_lines(env, rng, lines)
    target = base + 4
    key = env.config.decode(target)
    first_error = soft_error(env, rng, target, 1)
    await clear_log(env)

    first = await scrub_from(env, base, 4)
    await wait_until(env, lambda: columns(env, CMD_RD, first, key), STEP_LIMIT, "scrub RD of the line")
    while True:
        flip_stored(env.device, key, 6, rng.randrange(1, 1 << 64))
        second_error = stored_decode(env.device, key)
        if second_error.ue:
            break
    await wait_until(env, lambda: columns(env, CMD_WR, first, key), STEP_LIMIT, "write-back of the line")
    await wait_scrub_read(env, first, base + 7)
    await scrub_off(env)
    await env.cycles(300)

    for word in ecc_ref.codewords_from_slices(ecc_ref.device_slices(env.device.stored_burst(key))):
        s1, s2 = ecc_ref.syndromes(word)
        assert s1 == 0 and s2 != 0, "the line is not written with the poison pattern"
    assert await apb_read(env, REG_ECC_CE_COUNT) == 1
    assert await apb_read(env, REG_ECC_UE_COUNT) == 1
    assert await apb_read(env, REG_ECC_CE_INFO) == ce_info(1, first_error.syndrome, SOURCE_SCRUB)
    assert await apb_read(env, REG_ECC_UE_ADDR) == log_address(*key)
    info = await apb_read(env, REG_ECC_UE_INFO)
    assert info == ue_info(second_error.syndrome, SOURCE_SCRUB), \
        f"ECC_UE_INFO {info:#x}, expected {ue_info(second_error.syndrome, SOURCE_SCRUB):#x}"
    status = await apb_read(env, REG_INT_STATUS)
    assert status & INT_UE and status & INT_POISONED_FILL, f"INT_STATUS {status:#x}"
    read = env.read(line_addr(target), rid=1, resp={RESP_SLVERR})
    await env.wait([read])


@cocotb.test()
async def test_scrub_read_lost_to_phy_fatal(dut):
    """A scrub read whose burst never comes is logged as lost, and the walk stops with the fatal error."""
    env = await start_env(dut, seed=SEED)
    base = base_line(env)
    await clear_log(env)
    env.device.drop_read(3)
    first = await scrub_from(env, base, 0)
    await wait_until(env, lambda: env.device.fault_cycles, STEP_LIMIT, "the dropped scrub read")
    fault = env.device.fault_cycles[0]
    await env.cycles(200)
    lost = columns(env, CMD_RD, first)[3]

    assert await apb_read(env, REG_STATUS) & STATUS_PHY_FATAL
    status = await apb_read(env, REG_INT_STATUS)
    assert status & INT_UE and status & INT_PHY_FATAL, f"INT_STATUS {status:#x}"
    assert not status & INT_POISONED_FILL
    assert await apb_read(env, REG_ECC_UE_COUNT) == 1
    assert await apb_read(env, REG_ECC_UE_ADDR) == log_address(*column_key(lost))
    info = await apb_read(env, REG_ECC_UE_INFO)
    assert info == ue_info(0, SOURCE_SCRUB, lost=True), \
        f"ECC_UE_INFO {info:#x}, expected {ue_info(0, SOURCE_SCRUB, lost=True):#x}"
    late = [command for command in env.device.trace if command.cycle > fault + 4]
    assert not late, f"commands after the fatal error: {[str(command) for command in late[:4]]}"
    position = await apb_read(env, REG_SCRUB_POS)
    await env.cycles(300)
    assert await apb_read(env, REG_SCRUB_POS) == position, "the walk goes on after the fatal error"
    read = env.read(line_addr(base), rid=1, resp={RESP_SLVERR})
    await env.wait([read])


# WALK


def scrub_lines(env, first_cycle):
    """Lines of the RDs since a cycle, in order, on a controller with no host traffic."""
    inverse = {}
    lines = []
    for command in columns(env, CMD_RD, first_cycle):
        key = column_key(command)
        if key not in inverse:
            inverse[key] = env.config.encode(*key)
        lines.append(inverse[key])
    return lines


@cocotb.test()
async def test_scrub_walk_wraps_and_moves(dut):
    config = Config(row_bits=10, two_ranks=False)
    env = await start_env(dut, config, seed=SEED)
    capacity = config.capacity

    # Reset values and field widths
    for addr in (REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_SCRUB_POS, REG_SCRUB_PASSES):
        assert await apb_read(env, addr) == 0, f"register {addr:#x} not zero after reset"
    await env.reg_write(REG_SCRUB_POS, 0xFFFF_FFFF)
    assert await apb_read(env, REG_SCRUB_POS) == LINE_FIELD_MASK
    await env.reg_write(REG_SCRUB_INTERVAL, 0xFFFF_FFFF)
    assert await apb_read(env, REG_SCRUB_INTERVAL) == INTERVAL_MASK
    error, _ = await apb_transfer(env, REG_SCRUB_PASSES, True, 5)
    assert error, "write to SCRUB_PASSES without PSLVERR"
    await env.cycles(200)
    assert not columns(env, CMD_RD, 0), "RDs with SCRUB_CTRL.ENABLE low"

    # From the last line the walk wraps to line 0 and counts a pass
    first = await scrub_from(env, capacity - 1, 2)
    await wait_scrub_read(env, first, 3)
    await scrub_off(env)
    await env.cycles(100)
    seen = scrub_lines(env, first)
    assert seen[:5] == [capacity - 1, 0, 1, 2, 3], f"walk from the last line: {[hex(line) for line in seen[:6]]}"
    assert await apb_read(env, REG_SCRUB_PASSES) == 1

    # A SCRUB_POS write moves a running walk, after at most the one read already requested. The interval is
    # longer than an APB write, so at most one more read of the old walk can issue while the write crosses.
    first = await scrub_from(env, 5, MOVE_INTERVAL)
    await wait_scrub_read(env, first, 7)
    writing = env.cycle
    await env.reg_write(REG_SCRUB_POS, 1000)
    written = env.cycle
    await wait_scrub_read(env, written, 1002)
    after = scrub_lines(env, writing)
    jump = after.index(1000)
    old_after_write = [command for command in columns(env, CMD_RD, written)
                       if env.config.encode(*column_key(command)) < 1000]
    assert jump <= 2 and len(old_after_write) <= 1, \
        f"reads of the old walk after the SCRUB_POS write: {after[:jump]}, {len(old_after_write)} after it ended"
    assert after[jump:jump + 3] == [1000, 1001, 1002], f"walk after the move: {after[:6]}"
    before = scrub_lines(env, first)
    assert before[:3] == [5, 6, 7], f"walk from line 5: {before[:4]}"

    # A position at or past the capacity wraps at the next read
    moved = env.cycle
    await env.reg_write(REG_SCRUB_POS, capacity + 7)
    await wait_scrub_read(env, moved, 1)
    after = scrub_lines(env, moved)
    assert after[after.index(0):after.index(0) + 2] == [0, 1], f"walk after a position past the capacity: {after}"
    assert max(after) < capacity
    await scrub_off(env)
    await env.cycles(100)
    assert await apb_read(env, REG_SCRUB_PASSES) == 2

    # And a second walk over the end counts again
    first = await scrub_from(env, capacity - 2, 0)
    await wait_scrub_read(env, first, 0)
    await scrub_off(env)
    await env.cycles(100)
    assert scrub_lines(env, first)[:3] == [capacity - 2, capacity - 1, 0]
    assert await apb_read(env, REG_SCRUB_PASSES) == 3


@cocotb.test()
async def test_scrub_enable_and_interval(dut):
    env = await start_env(dut, seed=SEED)

    # Nothing is read while ENABLE is low, whatever the interval
    await env.reg_write(REG_SCRUB_INTERVAL, 0)
    idle = env.cycle
    await env.cycles(1500)
    issued = [command for command in env.device.trace if command.lane != 3 and command.cycle >= idle]
    assert not issued, f"commands with scrub disabled and no host traffic: {[str(c) for c in issued[:4]]}"
    assert await apb_read(env, REG_SCRUB_POS) == 0

    # INTERVAL cycles pass between one read's result and the next read
    interval = 200
    first = await scrub_from(env, 0, interval)
    await wait_scrub_read(env, first, 4)
    reads = columns(env, CMD_RD, first)
    gaps = [later.cycle - earlier.cycle for earlier, later in zip(reads, reads[1:])]
    cocotb.log.info("scrub RD spacing with INTERVAL %d: %s", interval, gaps)
    assert scrub_lines(env, first)[:5] == [0, 1, 2, 3, 4]
    assert all(interval < gap <= interval + 200 for gap in gaps[:4]), f"RD spacing {gaps} with INTERVAL {interval}"

    # ENABLE low stops the walk after the read in progress
    stop = await scrub_off(env)
    await env.cycles(1200)
    late = columns(env, CMD_RD, stop)
    assert len(late) <= 1, f"{len(late)} scrub RDs after ENABLE went low"

    # INTERVAL 0 scrubs back to back
    first = await scrub_from(env, 64, 0)
    await env.cycles(600)
    await scrub_off(env)
    count = len(columns(env, CMD_RD, first))
    cocotb.log.info("%d scrub reads in 600 cycles with INTERVAL 0", count)
    assert count >= 15, f"only {count} scrub reads in 600 cycles with INTERVAL 0"


# SCRUB BESIDE HOST TRAFFIC


GROUP_OWNER = {0: 1, 1: 3, 2: 4, 3: 7, 4: 10, 5: 15}


@cocotb.test()
async def test_scrub_not_charged(dut):
    """Host traffic in rank 1 with the walk running in rank 0: the counters see the host alone."""
    config = Config(idle_timeout=IDLE_TIMEOUT)
    acct = AcctCfg(act_cost=11, pre_cost=5)
    env = await start_env(dut, config, acct=acct, seed=SEED)
    rng = random.Random(SEED + 2400)
    first = await scrub_from(env, env.config.encode(0, 0, 0, 0x50, 0), 0)
    owners = sorted(GROUP_OWNER.values())
    requests = []
    for _ in range(400):
        part = rng.choice(owners)
        bg = next(group for group, owner in GROUP_OWNER.items() if owner == part)
        line = env.config.encode(1, bg, 0, rng.choice((0x10, 0x11)), rng.randrange(128))
        if rng.random() < 0.5:
            requests.append(env.read(line_addr(line), rid=rng.randrange(16), part=part))
        else:
            strb = STRB_ALL if rng.random() < 0.7 else rng.randrange(1, STRB_ALL)
            requests.append(env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16),
                                      part=part))
        # Paced, because the walk's ACTs wait while any host request has a row command to pick
        await env.cycles(rng.randrange(2, 9))
    await env.drain()
    await scrub_off(env)
    await env.cycles(IDLE_TIMEOUT + 64)

    scrub_reads = [command for command in columns(env, CMD_RD, first) if command.rank == 0]
    assert len(scrub_reads) >= 20, f"only {len(scrub_reads)} scrub reads beside the host traffic"

    def bank_owner(rank, bg, ba):
        return GROUP_OWNER.get(bg) if rank == 1 else None

    charges = BankCharges(bank_owner, acct.act_cost, acct.pre_cost, IDLE_TIMEOUT)
    charges.replay(env.device.trace, env.accepted, env.config.decode)
    reads, writes = handshake_counts(env.accepted)
    seen = await read_counters(env)
    wrong = []
    for part in range(NUM_PART):
        expected = {READS: reads[part], WRITES: writes[part], DRAM_TIME: charges.dram_time()[part],
                    ACTS: charges.acts()[part], CAPPED: 0}
        wrong += [(part, counter, seen[part][counter], value) for counter, value in expected.items()
                  if seen[part][counter] != value]
    cocotb.log.info("%d scrub reads, %d commands to rank 0 uncharged", len(scrub_reads), charges.unowned)
    assert not wrong, f"(partition, counter, seen, expected): {wrong[:8]}"


@cocotb.test()
async def test_scrub_with_host_traffic(dut):
    """The walk circles 64 lines that host reads and writes hit in random order, some with soft errors."""
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 2500)
    env.set_backpressure(r_ready_percent=80, b_ready_percent=80)
    base = base_line(env, row=0x60, ba=2)
    lines = list(range(base, base + 64))
    misses = [env.config.encode(0, bg, 2, 0x61, 0) for bg in range(8)]
    for line in rng.sample(lines, 12):
        soft_error(env, rng, line, rng.randrange(10))
    first = await scrub_from(env, base, 0)
    laps = {"count": 0, "stop": False}

    async def keep_walk_in_region():
        while not laps["stop"]:
            await env.cycles(40)
            if await apb_read(env, REG_SCRUB_POS) >= base + len(lines):
                await env.reg_write(REG_SCRUB_POS, base)
                laps["count"] += 1

    keeper = cocotb.start_soon(keep_walk_in_region())
    for _ in range(600):
        line = rng.choice(lines + misses)
        part = rng.randrange(4)
        if rng.random() < 0.5:
            env.read(line_addr(line), rid=rng.randrange(4), part=part)
        else:
            strb = STRB_ALL if rng.random() < 0.4 else rng.randrange(1, STRB_ALL)
            env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(4), part=part)
        while len(env.pending_ar) + len(env.pending_aw) > 6:
            await env.cycles(1)
    await env.drain()

    # One more lap after the last host write, so every line has been scrubbed or rewritten since its error
    lap = laps["count"]
    await wait_until(env, lambda: laps["count"] >= lap + 2, 20000, "two more laps of the walk")
    laps["stop"] = True
    await keeper
    await scrub_off(env)
    env.set_backpressure()
    await env.drain()
    await env.cycles(400)
    cocotb.log.info("%d laps of the walk, %d RDs since it started", laps["count"], len(columns(env, CMD_RD, first)))

    for line in lines + misses:
        key = env.config.decode(line)
        assert env.device.stored_burst(key) == ecc_ref.encode_line(env.tlm.newest(line)), \
            f"line {line:#x} in memory is not its last written contents, clean"
    reads = [env.read(line_addr(line), rid=9) for line in lines + misses]
    await env.wait(reads)
    for line, read in zip(lines + misses, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"
    assert await apb_read(env, REG_INT_STATUS) & (INT_UE | INT_POISONED_FILL) == 0
