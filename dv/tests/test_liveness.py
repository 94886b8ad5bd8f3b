import os
import random

import cocotb

from qdc_tb import ecc_ref
from qdc_tb.device_model import CMD_ACT, CMD_PRE, CMD_RD, CMD_WR, Timing
from qdc_tb.env import REG_PART_CFG0, REG_PART_COMMIT, Config, PartitionStream, TopEnv
from qdc_tb.part_model import NUM_PART, AcctCfg, PartCfg
from qdc_tb.tlm import STRB_ALL, Tlm
from test_partition import bring_up, line_addr, random_line, row_hammer, run_until

SEED = int(os.environ.get("QDC_SEED", "1"))

STALL_LIMIT = 1000  # cycles with requests outstanding and no RD or WR
DRAIN_LIMIT = 3000
WRITE_BACK_LIMIT = 2000  # cycles from the last B until every write is in the DRAM

# Timing of the small-watermark runs
FAST_TIMING = dict(cl=39, cwl=34, t_rcd=48, t_rp=43, t_ras=53, t_rc=96, t_rfc=341, postpone_max=6)


# TRAFFIC


def small_footprint(config, rng, banks=4, rows=3, cols=4, count=30):
    """count lines drawn from banks x rows x cols locations of rank 0."""
    row_limit = 1 << config.row_bits
    bank_list = rng.sample([(bg, ba) for bg in range(8) for ba in range(4)], banks)
    row_list = rng.sample(range(row_limit), rows)
    col_list = rng.sample(range(128), cols)
    places = [(bank, row, col) for bank in bank_list for row in row_list for col in col_list]
    return [config.encode(0, bg, ba, row, col) for (bg, ba), row, col in rng.sample(places, count)]


def in_flight(env):
    return (len(env.pending_ar) + len(env.pending_aw) + len(env.presented_ar) + len(env.presented_aw)
            + env.tlm.outstanding())


def check_stall(env, since):
    """Fails once requests have been outstanding for STALL_LIMIT cycles with no RD or WR."""
    last = max(since, env.device.column_cycles[-1] if env.device.column_cycles else 0)
    if in_flight(env) and env.cycle - last > STALL_LIMIT:
        row_commands = 0
        for command in reversed(env.device.trace):
            if command.cycle <= last:
                break
            row_commands += command.code in (CMD_ACT, CMD_PRE)
        raise AssertionError(f"no RD or WR from cycle {last} to {env.cycle} with {env.tlm.outstanding()} requests "
                             f"outstanding and {row_commands} ACTs and PREs issued")


async def random_mix(env, rng, lines, cycles, read_share=0.55, partial_share=0.2, ids=6, partitions=4, depth=8):
    """Random reads and writes kept depth deep, with the stall watchdog."""
    start = env.cycle
    while env.cycle < start + cycles:
        while in_flight(env) < depth:
            line = rng.choice(lines)
            part = rng.randrange(partitions)
            tag = rng.randrange(ids)
            if rng.random() < read_share:
                env.read(line_addr(line), rid=tag, part=part)
            else:
                strb = (rng.getrandbits(64) or 1) if rng.random() < partial_share else STRB_ALL
                env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=tag, part=part)
        await env.cycles(1)
        check_stall(env, start)

    while in_flight(env):
        await env.cycles(1)
        check_stall(env, start)
        assert env.cycle - start <= cycles + DRAIN_LIMIT, f"{in_flight(env)} requests left {DRAIN_LIMIT} cycles " \
            "after traffic stopped"


def written_lines(env):
    return [line for line, state in env.tlm.lines.items() if state.accepted]


def dram_mismatches(env, lines):
    return [line for line in lines
            if env.device.stored_burst(env.config.decode(line)) != ecc_ref.encode_line(env.tlm.newest(line))]


async def writes_reach_dram(env, lines, limit=WRITE_BACK_LIMIT):
    """Waits until the DRAM holds the newest data of every line."""
    start = env.cycle
    while dram_mismatches(env, lines):
        assert env.cycle - start <= limit, (
            f"lines {[hex(line) for line in dram_mismatches(env, lines)[:4]]} not in the DRAM {limit} cycles after "
            f"their last B (cycle {env.cycle})")
        await env.cycles(10)


async def stage(env, parts, acct):
    """Bring-up without CTRL.ENABLE, with the accounting registers and PART_CFG words committed."""
    await env.bring_up(enable=False)
    for addr, data in acct.register_writes():
        await env.reg_write(addr, data)
    for part, cfg in parts.items():
        await env.reg_write(REG_PART_CFG0 + 4 * part, cfg.word())
    await env.reg_write(REG_PART_COMMIT, 1)


async def configure(env, parts, acct):
    """Registers and CTRL.ENABLE, with the accounting registers and PART_CFG words committed before the enable."""
    await stage(env, parts, acct)
    await env.enable()


async def restart(env, parts, acct):
    """Core reset and bring-up, with the model's lines carried over from the DRAM contents."""
    kept = {line: env.tlm.newest(line) for line in written_lines(env)}
    await env.core_reset()
    env.tlm = Tlm(env.log)
    for line, data in kept.items():
        env.tlm.preload(line, data)
    await configure(env, parts, acct)


async def seed_sweep(dut, config, seeds, cycles, parts=None, acct=None, footprint=small_footprint, **mix):
    """Runs from reset for each traffic seed in turn, in one simulation."""
    parts = parts or {}
    acct = acct or AcctCfg()
    env = TopEnv(dut, config, SEED)
    await env.start()
    await configure(env, parts, acct)
    for index, seed in enumerate(seeds):
        if index:
            await restart(env, parts, acct)
        rng = random.Random(seed)
        lines = footprint(config, rng)
        first = env.cycle
        try:
            await random_mix(env, rng, lines, cycles, **mix)
        except AssertionError as error:
            raise AssertionError(f"traffic seed {seed} (run {index}, from cycle {first}): {error}") from None
        await writes_reach_dram(env, written_lines(env))
        cocotb.log.info("traffic seed %d: %d reads, %d writes, cycles %d to %d", seed, env.tlm.completed_reads,
                        env.tlm.completed_writes, first, env.cycle)


# HIT CAP AGAINST THE WRITE HOLD


@cocotb.test()
async def test_liveness_hit_cap_one(dut):
    # Short write batches often end on a row at a HIT_CAP of 1, so six traffic seeds run from reset in turn.
    config = Config(timing=Timing(t_refi=5950, pullin_max=7, **FAST_TIMING), row_bits=13, two_ranks=False,
                    wm_high=21, wm_low=7, min_wr_batch=7, hit_cap=1, idle_timeout=7, auto_precharge=True,
                    ref_same_bank=True)
    await seed_sweep(dut, config, [SEED * 1000 + 2700 + index for index in range(6)], 2500)


@cocotb.test()
async def test_liveness_hit_cap_three(dut):
    config = Config(timing=Timing(t_refi=4701, pullin_max=7, **FAST_TIMING), row_bits=13, two_ranks=False,
                    wm_high=21, wm_low=1, min_wr_batch=13, hit_cap=3, idle_timeout=40, ref_same_bank=True)
    await seed_sweep(dut, config, [SEED * 1000 + 4600 + index for index in range(6)], 2500)


# WRITE BATCHES BESIDE AN URGENT READER


def column_commands(env, code, first, end):
    return [command for command in env.device.trace if command.code == code and first <= command.cycle < end]


@cocotb.test()
async def test_liveness_writes_beside_urgent_reader(dut):
    # Partition 3's idle reserve keeps the writers below WM_HIGH, so their batches start only on the RD count,
    # while partition 0 stays urgent on row misses in one bank.
    span = 2000
    rng = random.Random(SEED + 2800)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(floor_pct=30, reserve=8)
    parts[1] = PartCfg(reserve=10)
    parts[3] = PartCfg(reserve=42)
    env = await bring_up(dut, parts)

    env.stream_map[0] = row_hammer(env, rng, 0)
    for part, groups in ((1, [0, 1]), (2, [2, 3])):
        env.stream_map[part] = PartitionStream(writes_to(env, rng, part, groups))
    first = env.cycle
    await run_until(env, first + 3 * span)

    for start in range(first, first + 3 * span, span):
        wrs = column_commands(env, CMD_WR, start, start + span)
        rds = column_commands(env, CMD_RD, start, start + span)
        cocotb.log.info("cycles %d to %d: %d RDs and %d WRs", start, start + span, len(rds), len(wrs))
        assert wrs, f"no WR in cycles {start} to {start + span} while {len(rds)} RDs went to the urgent reader"

    env.stream_map.clear()
    start = env.cycle
    while env.presented_ar or env.presented_aw or env.tlm.outstanding():
        await env.cycles(1)
        assert env.cycle - start <= DRAIN_LIMIT, f"{env.tlm.outstanding()} requests left after traffic stopped"
    await writes_reach_dram(env, written_lines(env))


def writes_to(env, rng, part, bank_groups):
    def make(cycle):
        line = random_line(env, rng, part, bank_groups=bank_groups)
        return env.new_request(True, line_addr(line), rid=16 * part + rng.randrange(16), part=part,
                               data=rng.randbytes(64))

    return make


def five_banks(config, rng):
    """30 lines in 5 banks x 3 rows of both ranks."""
    banks = rng.sample([(rank, bg, ba) for rank in range(2) for bg in range(8) for ba in range(4)], 5)
    rows = rng.sample(range(1 << config.row_bits), 3)
    places = [(bank, row) for bank in banks for row in rows]
    return [config.encode(*bank, row, rng.randrange(128)) for bank, row in (rng.choice(places) for _ in range(30))]


@cocotb.test()
async def test_liveness_forced_batch_urgent_read(dut):
    # MIN_WR_BATCH 0 and zero row costs keep partitions urgent while a read waits on an unsent write, so the
    # forced batch meets an urgent read in its first cycle.
    config = Config(timing=Timing(t_rfc=300, t_refi=640, postpone_max=7), wm_high=1, wm_low=0, min_wr_batch=0,
                    auto_precharge=True, ref_same_bank=True)
    parts = {part: PartCfg(floor_pct=10) for part in range(6)}
    await seed_sweep(dut, config, [SEED * 1000 + 5000 + index for index in range(4)], 2500, parts=parts,
                     acct=AcctCfg(act_cost=0, pre_cost=0), footprint=five_banks, partial_share=0.3, ids=8, partitions=6,
                     depth=16)


# AUTO-PRECHARGE


@cocotb.test()
async def test_liveness_auto_precharge_last_read(dut):
    config = Config(auto_precharge=True)
    env = TopEnv(dut, config, SEED)
    await env.start()
    await env.bring_up()
    rng = random.Random(SEED + 3500)
    bank, row = (1, 3, 0), 0xBD14
    lines = [config.encode(*bank, row, col >> 4) for col in (0x3C0, 0x3D0, 0x3E0, 0x3F0)]
    await env.wait([env.write(line_addr(line), rng.randbytes(64), wid=1) for line in lines], limit=500)
    await env.cycles(200)

    # Four reads of the closed row, handshaking in consecutive cycles
    mark = env.cycle
    reads = [env.read(line_addr(line), rid=2 + index) for index, line in enumerate(lines)]
    await env.wait(reads, limit=500)
    accepts = [read.accept_cycle for read in reads]
    assert accepts == list(range(accepts[0], accepts[0] + 4)), f"reads taken in cycles {accepts}"
    await env.cycles(100)

    commands = [command for command in env.device.trace
                if command.cycle >= mark and (command.rank, command.bg, command.ba) == bank]
    cocotb.log.info("row commands: %s", [str(command) for command in commands])
    acts = [command for command in commands if command.code == CMD_ACT]
    rds = [command for command in commands if command.code == CMD_RD]
    assert len(rds) == 4, f"{len(rds)} RDs for four reads"
    assert len(acts) == 1, f"{len(acts)} ACTs of row {row:#x} for four reads of it"
    early = [str(command) for command in rds[:-1] if command.ap]
    assert not early, f"RD with auto-precharge while other reads of the row were queued: {early}"
    assert rds[-1].ap, "last RD of the row lacks auto-precharge"
