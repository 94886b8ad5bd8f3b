import os
import random

import cocotb

from qdc_tb.device_model import Timing
from qdc_tb.env import REG_PART_CFG0, REG_PART_COMMIT, Config, TopEnv
from qdc_tb.part_model import AcctCfg, PartCfg
from qdc_tb.tlm import RESP_OKAY, merge
from test_liveness import configure, line_addr
from test_sched import apb_write_answer

SEED = int(os.environ.get("QDC_SEED", "1"))

QUIET_REFI = 65535
SETTLE_CYCLES = 200
REG_PERF = 0x400
PERF_CAPPED = 4
COMMIT_LIMIT = 3000  # cycles for a commit to reach a window boundary
FORWARD_BOUND = 1000  # cycles for a read forwarded from a capped partition's partial write


def capped_cycles_addr(part):
    return REG_PERF + 64 * part + 8 * PERF_CAPPED


async def start(dut, config, parts, acct):
    env = TopEnv(dut, config, SEED)
    await env.start()
    await configure(env, parts, acct)
    await env.cycles(SETTLE_CYCLES)
    return env


async def wait_read(env, read, limit, what):
    start = env.cycle
    while not read.done.is_set():
        await env.cycles(1)
        assert env.cycle - start <= limit, (
            f"{what} accepted in cycle {getattr(read, 'accept_cycle', None)} not answered in {limit} cycles")


async def wait_commit(env):
    start = env.cycle
    while await env.reg_read(REG_PART_COMMIT) & 1:
        assert env.cycle - start <= COMMIT_LIMIT, f"PART_COMMIT still pending after {COMMIT_LIMIT} cycles"


# ZERO CEILING AND ACT LIMIT


async def zero_field_refused(dut, refused):
    """PART_CFG writes in refused give PSLVERR and leave the staged word, and the partition still reads."""
    acct = AcctCfg(window_len=1000, act_window=100)
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start(dut, config, {}, acct)
    part = 1
    staged = PartCfg(ceil_pct=50, reserve=2, act_limit=100)
    assert not await apb_write_answer(env, REG_PART_CFG0 + 4 * part, staged.word()), "legal PART_CFG write refused"

    for cfg in refused:
        pslverr = await apb_write_answer(env, REG_PART_CFG0 + 4 * part, cfg.word())
        readback = PartCfg.from_word(await env.reg_read(REG_PART_CFG0 + 4 * part))
        cocotb.log.info("PART_CFG write %s: PSLVERR %d, reads back %s", cfg, pslverr, readback)
        assert pslverr, f"PART_CFG write {cfg} gave no PSLVERR"
        assert readback == staged, f"staged PART_CFG {readback} after a refused write, expected {staged}"

    # The committed word is the legal one, so a read of a closed row of the partition returns
    await env.reg_write(REG_PART_COMMIT, 1)
    await wait_commit(env)
    rng = random.Random(SEED + 3000)
    line = config.encode(1, 4, 2, 0x1234, 7)
    data = rng.randbytes(64)
    await env.wait([env.write(line_addr(line), data, wid=0x10, part=part)], limit=2 * acct.window_len)
    read = env.read(line_addr(line), rid=0x11, part=part)
    await env.wait([read], limit=2 * acct.window_len)
    assert read.responses == [RESP_OKAY] and read.data == data


@cocotb.test()
async def test_limits_zero_ceiling_refused(dut):
    await zero_field_refused(dut, [PartCfg(ceil_pct=0, reserve=2), PartCfg(ceil_pct=0, reserve=2, act_limit=0)])


@cocotb.test()
async def test_limits_zero_act_limit_refused(dut):
    await zero_field_refused(dut, [PartCfg(reserve=2, act_limit=0)])


# CAPPED WRITER, READER OF ANOTHER PARTITION


@cocotb.test()
async def test_limits_capped_partial_write_forwarded(dut):
    # The 30,000-cycle window keeps partition 1 capped for the whole test once its reads reach the 1% ceiling.
    acct = AcctCfg(window_len=30000)
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    writer, reader = 1, 5
    env = await start(dut, config, {writer: PartCfg(ceil_pct=1, reserve=2)}, acct)
    rng = random.Random(SEED + 2900)

    line = config.encode(0, 2, 1, 0x300, 5)
    base = rng.randbytes(64)
    await env.wait([env.write(line_addr(line), base, wid=0x01, part=0)], limit=500)

    # Row misses of the writer until CAPPED counts
    outstanding = []
    capped = 0
    start_cycle = env.cycle
    while not capped:
        outstanding = [read for read in outstanding if not read.done.is_set()]
        while len(outstanding) < 4:
            other = config.encode(1, 6, rng.randrange(4), rng.randrange(1 << 12), rng.randrange(128))
            outstanding.append(env.read(line_addr(other), rid=0x10 + len(outstanding), part=writer))
        capped = await env.reg_read(capped_cycles_addr(writer))
        assert env.cycle - start_cycle < 5000, "partition 1 not capped after 5,000 cycles of row misses"
    cocotb.log.info("partition 1 capped by cycle %d", env.cycle)
    await env.cycles(100)

    # Partial write on the reserve, then another partition's read of the line
    strb = 0xFFFF << 16
    partial = rng.randbytes(64)
    write = env.write(line_addr(line), partial, strb=strb, wid=0x20, part=writer)
    await env.wait([write], limit=500)
    read = env.read(line_addr(line), rid=0x50, part=reader)
    await wait_read(env, read, FORWARD_BOUND, "read of partition 5")
    latency = read.r_cycle - read.accept_cycle
    cocotb.log.info("read of partition 5 returned after %d cycles", latency)
    assert read.responses == [RESP_OKAY]
    assert read.data == merge(base, partial, strb), "read lacks the capped partition's bytes"


# ROW MISS THAT REACHES THE CEILING


@cocotb.test()
async def test_limits_capped_row_miss_completes(dut):
    # A PRE or ACT of partition 4 costs more than its whole ceiling, while partition 0 keeps the bank busy with
    # three other rows.
    acct = AcctCfg(window_len=256, act_cost=255, pre_cost=255)
    bound = 4 * acct.window_len
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    capped_part, busy_part = 4, 0
    env = await start(dut, config, {capped_part: PartCfg(ceil_pct=1, reserve=2)}, acct)
    rng = random.Random(SEED + 3100)
    bank = (0, 3, 1)
    line = config.encode(*bank, 0x40, 9)
    busy_rows = [0x41, 0x42, 0x43]
    busy = []
    done = {"stop": False}

    async def busy_reads():
        index = 0
        while not done["stop"]:
            if rng.random() < 0.3 and sum(1 for read in busy if not read.done.is_set()) < 12:
                other = config.encode(*bank, rng.choice(busy_rows), rng.randrange(128))
                busy.append(env.read(line_addr(other), rid=index % 8, part=busy_part))
                index += 1
            await env.cycles(1)

    traffic = cocotb.start_soon(busy_reads())
    await env.cycles(300)

    # Reads of one line, one at a time, each within the bound
    for index in range(4):
        read = env.read(line_addr(line), rid=0x40, part=capped_part)
        await wait_read(env, read, bound, f"read {index} of partition 4")
        latency = read.r_cycle - read.accept_cycle
        cocotb.log.info("read %d of partition 4: %d cycles", index, latency)
        assert read.responses == [RESP_OKAY]
        await env.cycles(rng.randrange(100))

    done["stop"] = True
    await traffic
    await env.drain(limit=3000)
