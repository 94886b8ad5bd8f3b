import random

import cocotb

from qdc_tb import ecc_ref
from qdc_tb.device_model import CMD_RD, CMD_WR
from qdc_tb.env import INT_UE, REG_INT_STATUS, Config, TopEnv, value_of

SEED = 11

REG_ECC_CE_COUNT = 0x100
REG_ECC_CE_ADDR = 0x110
REG_ECC_CE_INFO = 0x114
REG_PERF_BASE = 0x400
PERF_DRAM_TIME = 2
PERF_ACTS = 3

HOST_PART = 3
SCRUB_WAIT = 0  # states of qdc_scrub
SCRUB_CHECK = 3
SCRUB_WRITE = 4

REG_SCRUB_CTRL = 0x120
REG_SCRUB_INTERVAL = 0x124
REG_SCRUB_POS = 0x128


async def configure(env, enable, interval=0, pos=None):
    """Programs the scrub registers, the line of the next scrub read first."""
    if pos is not None:
        await env.reg_write(REG_SCRUB_POS, pos)
    await env.reg_write(REG_SCRUB_INTERVAL, interval)
    await env.reg_write(REG_SCRUB_CTRL, int(enable))


def dram_address(key):
    rank, bg, ba, row, col = key
    return col | row << 7 | ba << 23 | bg << 25 | rank << 28


def commands_to(env, key, code, since):
    rank, bg, ba, row, col = key
    return [
        command for command in env.device.trace
        if command.code == code and command.cycle >= since and (command.rank, command.bg, command.ba) == (rank, bg, ba)
        and command.row == row and command.col >> 4 == col
    ]


async def wait_until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        await env.cycles(1)
        if env.cycle - start > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles (cycle {env.cycle})")


async def start_env(dut):
    env = TopEnv(dut, Config(), SEED)
    await env.start()
    await env.bring_up()
    return env


async def write_lines(env, rng, lines):
    data = {}
    for line in lines:
        data[line] = rng.randbytes(64)
        await env.wait([env.write(line << 6, data[line], wid=1, part=HOST_PART)])
    await env.cycles(400)
    for line in lines:
        key = env.config.decode(line)
        assert env.device.stored_burst(key) == ecc_ref.encode_line(data[line]), f"line {line:#x} not written"
    return data


def break_stored_device(env, key, device, flips):
    slices = env.device.load(key)
    slices[device] ^= flips & ecc_ref.DEVICE_MASK
    env.device.storage[key] = slices


@cocotb.test()
async def test_scrub_corrects_stored_error(dut):
    env = await start_env(dut)
    rng = random.Random(SEED)
    config = env.config
    base = config.encode(0, 0, 1, 0x155, 9)
    lines = [base + k for k in range(4)]
    data = await write_lines(env, rng, lines)
    broken = lines[1]
    key = config.decode(broken)
    break_stored_device(env, key, 3, 0x1234_5678_9ABC_DEF0)
    assert ecc_ref.decode_burst(env.device.stored_burst(key)).ce

    ce_before = await env.reg_read(REG_ECC_CE_COUNT)
    since = env.cycle
    await configure(env, True, interval=50, pos=base)
    scrub = dut.u_scrub
    await wait_until(env, lambda: value_of(scrub.pos_q) == base + 4, 20000, "scrub read of the fourth line")
    await wait_until(env, lambda: value_of(scrub.state_q) == SCRUB_WAIT, 20000, "end of the fourth scrub")
    await configure(env, False)
    await env.cycles(600)

    for line in lines:
        reads = commands_to(env, config.decode(line), CMD_RD, since)
        assert len(reads) >= 1, f"line {line:#x} was not read by the scrub"
    assert commands_to(env, key, CMD_WR, since), "corrected line was not written back"
    assert env.device.stored_burst(key) == ecc_ref.encode_line(data[broken]), "stored line not corrected"
    for line in lines:
        if line != broken:
            assert not commands_to(env, config.decode(line), CMD_WR, since), f"clean line {line:#x} written"

    # The scrub read and the fill of write entry 63 are both corrected and logged with SOURCE 2
    ce_after = await env.reg_read(REG_ECC_CE_COUNT)
    assert ce_after - ce_before == 2, f"ECC_CE_COUNT went from {ce_before} to {ce_after}"
    assert await env.reg_read(REG_ECC_CE_ADDR) == dram_address(key)
    info = await env.reg_read(REG_ECC_CE_INFO)
    assert info & 1 and (info >> 1) & 3 == 2 and (info >> 4) & 0xF == 3, f"ECC_CE_INFO {info:#x}"

    # Scrub commands are charged and counted to no partition
    for counter in (PERF_DRAM_TIME, PERF_ACTS):
        low = await env.reg_read(REG_PERF_BASE + 8 * counter)
        assert low == 0, f"partition 0 counter {counter} reads {low} with only scrub traffic on it"
    assert await env.reg_read(REG_INT_STATUS) & INT_UE == 0
    assert value_of(scrub.passes_q) == 0

    read = env.read(broken << 6, rid=2, part=HOST_PART)
    await env.wait([read])
    assert read.data == data[broken]


@cocotb.test()
async def test_scrub_keeps_host_writes(dut):
    env = await start_env(dut)
    rng = random.Random(SEED + 1)
    config = env.config
    base = config.encode(1, 0, 2, 0x2A7, 33)
    lines = [base + k for k in range(6)]
    await write_lines(env, rng, lines)

    # A device fault on two lines that every read sees
    into_entry = lines[2]  # host write lands after the write-back took entry 63
    beside_entry = lines[4]  # host write lands before the write-back is installed
    env.device.corrupt(6, "stuck", value=0xFFFF_FFFF_FFFF_FFFF, address=config.decode(into_entry))
    env.device.corrupt(9, "stuck", value=0x0123_4567_89AB_CDEF, address=config.decode(beside_entry))

    scrub = dut.u_scrub
    since = env.cycle
    await configure(env, True, interval=0, pos=base)
    writes = []

    await wait_until(
        env, lambda: value_of(scrub.line_q) == into_entry and value_of(scrub.state_q) == SCRUB_WRITE, 20000,
        "write-back of the first faulty line")
    await wait_until(env, lambda: value_of(scrub.state_q) != SCRUB_WRITE, 2000, "write-back install")
    writes.append(env.write(into_entry << 6, rng.randbytes(64), strb=0x0000_FFFF_0000_00FF, wid=4, part=HOST_PART))

    await wait_until(
        env, lambda: value_of(scrub.line_q) == beside_entry and value_of(scrub.state_q) == SCRUB_CHECK, 20000,
        "scrub read of the second faulty line")
    writes.append(env.write(beside_entry << 6, rng.randbytes(64), strb=0xFF00_0000_0000_FF00, wid=4, part=HOST_PART))

    await wait_until(env, lambda: value_of(scrub.pos_q) >= lines[-1] + 1, 20000, "scrub of the last line")
    await wait_until(env, lambda: value_of(scrub.state_q) == SCRUB_WAIT, 20000, "end of the last scrub")
    await configure(env, False)
    await env.wait(writes)
    await env.drain()
    await env.cycles(800)

    for line in (into_entry, beside_entry):
        key = config.decode(line)
        assert commands_to(env, key, CMD_WR, since), f"line {line:#x} not written"
    env.device.clear_corruptions()
    for line in lines:
        expected = env.tlm.newest(line)
        key = config.decode(line)
        assert env.device.stored_burst(key) == ecc_ref.encode_line(expected), f"line {line:#x} stored wrong"
        read = env.read(line << 6, rid=5, part=HOST_PART)
        await env.wait([read])
        assert read.data == expected, f"line {line:#x} reads wrong"
    assert await env.reg_read(REG_INT_STATUS) & INT_UE == 0


async def walk_across_end(dut, config, first):
    """Scrubs from the line `first` to the capacity and on, and returns the environment once line 1 is read."""
    env = TopEnv(dut, config, SEED + 2)
    await env.start()
    await env.bring_up()
    scrub = dut.u_scrub
    since = env.cycle
    await configure(env, True, interval=0, pos=first)
    await wait_until(env, lambda: value_of(scrub.passes_q) == 1 and value_of(scrub.pos_q) == 2, 5000, "wrap to line 1")
    await configure(env, False)
    await wait_until(env, lambda: value_of(scrub.state_q) == SCRUB_WAIT, 2000, "end of the last scrub")
    await env.cycles(50)
    for line in list(range(first, config.capacity)) + [0, 1]:
        assert commands_to(env, config.decode(line), CMD_RD, since), f"line {line:#x} was not read"
    assert value_of(scrub.passes_q) == 1
    return env


@cocotb.test()
async def test_scrub_wraps_at_capacity(dut):
    await walk_across_end(dut, Config(row_bits=10, two_ranks=False), (1 << 22) - 3)


@cocotb.test()
async def test_scrub_wraps_at_largest_capacity(dut):
    await walk_across_end(dut, Config(), (1 << 29) - 2)

